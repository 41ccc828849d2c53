// Store engine model: takes storage tile records, checks their ring words and frees them in order.
module fire_store_model (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    flush,
    input logic          [cmb_pkg::EVT_BANK_W-1:0] ring_bank,
    input logic          [                    2:0] ring_banks_log2,
          cmb_seg_if.dma                           seg
);

  import cmb_pkg::*;
  import fire_tb_pkg::*;

  cmb_seg_t pending                                           [$];
  int       free_queue                                        [$];
  int       store_delay;
  int       free_delay;
  int       cursor;  // ring word where the next record starts
  int       free_cursor;
  int       busy;  // records taken and not yet freed

  function automatic int ring_size();
    return 256 << ring_banks_log2;
  endfunction

  function automatic void ring_location(int word, output int bank, output int addr);
    int mask;
    mask = (1 << ring_banks_log2) - 1;
    bank = int'(ring_bank) + (word & mask);
    addr = word >> ring_banks_log2;
  endfunction

  function automatic void clear();
    pending.delete();
    free_queue.delete();
    store_delay = 0;
    free_delay  = 0;
    cursor      = 0;
    free_cursor = 0;
    busy        = 0;
  endfunction

  function automatic void check_record(cmb_seg_t rec);
    exp_row exp;
    int     counts[3];
    int     word;
    int     total;
    if (expected.size() == 0) begin
      fail($sformatf("record for row %0d with no expected storage tile", rec.row));
      return;
    end
    exp = expected.pop_front();
    if (rec.chan_major != exp.rec.chan_major || rec.body_first != exp.rec.body_first
        || rec.right_first != exp.rec.right_first) begin
      fail($sformatf(
           "row %0d: channel-major %0d body %0d right %0d, expected %0d %0d %0d",
           rec.row,
           rec.chan_major,
           rec.body_first,
           rec.right_first,
           exp.rec.chan_major,
           exp.rec.body_first,
           exp.rec.right_first
           ));
    end
    if (rec.row != exp.rec.row || rec.strip != exp.rec.strip || rec.slice != exp.rec.slice
        || rec.col_base != exp.rec.col_base || rec.first_of_unit != exp.rec.first_of_unit
        || rec.last_of_unit != exp.rec.last_of_unit) begin
      fail($sformatf(
           "record row %0d strip %0d slice %0d col %0d first %0d last %0d, expected row %0d strip %0d slice %0d col %0d first %0d last %0d",
           rec.row,
           rec.strip,
           rec.slice,
           rec.col_base,
           rec.first_of_unit,
           rec.last_of_unit,
           exp.rec.row,
           exp.rec.strip,
           exp.rec.slice,
           exp.rec.col_base,
           exp.rec.first_of_unit,
           exp.rec.last_of_unit
           ));
    end
    cursor = cursor % ring_size();
    free_cursor = free_cursor % ring_size();
    if (int'(rec.start_word) != cursor) begin
      fail($sformatf(
           "row %0d starts at ring word %0d, expected %0d", rec.row, rec.start_word, cursor));
    end
    counts[0] = int'(rec.left_words);
    counts[1] = int'(rec.body_words);
    counts[2] = int'(rec.right_words);
    word = int'(rec.start_word);
    total = 0;
    if (exp.chans > 0) begin
      check_chan_major(rec, exp, counts);
      total = counts[0] + counts[1] + counts[2];
    end
    for (int s = 0; s < 3 && exp.chans == 0; s++) begin
      int n;
      n = exp.events[s].size();
      if (counts[s] != (n + EVT_PER_WORD - 1) / EVT_PER_WORD) begin
        fail($sformatf("row %0d segment %0d has %0d words for %0d events", rec.row, s, counts[s], n
             ));
      end
      for (int i = 0; i < counts[s]; i++) begin
        int bank;
        int addr;
        ring_location(word, bank, addr);
        if (!ring_written[bank][addr]) begin
          fail($sformatf("row %0d segment %0d word %0d was never written", rec.row, s, i));
        end
        for (int j = 0; j < EVT_PER_WORD; j++) begin
          cmb_event_t got;
          cmb_event_t want;
          got  = ring_mem[bank][addr][32*j+:32];
          want = (EVT_PER_WORD * i + j < n) ? exp.events[s][EVT_PER_WORD*i+j] : NULL_EVENT;
          if (got != want) begin
            fail($sformatf(
                 "row %0d segment %0d event %0d: value %0d chan %0d col %0d row %0d, expected value %0d chan %0d col %0d",
                 rec.row,
                 s,
                 EVT_PER_WORD * i + j,
                 $signed(
                     got.value
                 ),
                 got.chan,
                 got.col,
                 got.row,
                 $signed(
                     want.value
                 ),
                 want.chan,
                 want.col
                 ));
          end
        end
        word = (word + 1) % ring_size();
      end
      total += counts[s];
      events_checked += n;
    end
    if (cursor + total >= ring_size()) begin
      ring_wraps++;
    end
    cursor = (cursor + total) % ring_size();
    if (total > 0) begin
      free_queue.push_back(total);
      busy++;
    end
    records_checked++;
  endfunction

  // Each event of a channel-major row has its place: word (channel - first) ceil(w / 8) + (column -
  // segment start) / 8 of its segment, slot (column - segment start) mod 8. Other slots are null.
  function automatic void check_chan_major(cmb_seg_t rec, exp_row exp, int counts[3]);
    int word;
    word = int'(rec.start_word);
    for (int s = 0; s < 3; s++) begin
      cmb_event_t want  [];
      int         words;
      words = exp.chans * exp.seg_chunks[s];
      if (counts[s] != words) begin
        fail($sformatf(
             "row %0d segment %0d has %0d words, expected %0d", rec.row, s, counts[s], words));
        return;
      end
      want = new[words * EVT_PER_WORD];
      foreach (want[i]) want[i] = NULL_EVENT;
      for (int i = 0; i < exp.events[s].size(); i++) begin
        cmb_event_t ev;
        int         offset;
        int         chan;
        int         slot;
        ev         = exp.events[s][i];
        offset     = int'(ev.col) - exp.seg_first[s];
        chan       = int'(ev.chan) - exp.chan_first;
        slot       = EVT_PER_WORD * (chan * exp.seg_chunks[s] + offset / 8) + offset % 8;
        want[slot] = ev;
      end
      for (int i = 0; i < words; i++) begin
        int bank;
        int addr;
        ring_location(word, bank, addr);
        if (!ring_written[bank][addr]) begin
          fail($sformatf("row %0d segment %0d word %0d was never written", rec.row, s, i));
        end
        for (int j = 0; j < EVT_PER_WORD; j++) begin
          cmb_event_t got;
          got = ring_mem[bank][addr][32*j+:32];
          if (got != want[EVT_PER_WORD*i+j]) begin
            fail($sformatf(
                 "row %0d segment %0d word %0d slot %0d: value %0d chan %0d col %0d, expected value %0d chan %0d col %0d",
                 rec.row,
                 s,
                 i,
                 j,
                 $signed(
                     got.value
                 ),
                 got.chan,
                 got.col,
                 $signed(
                     want[EVT_PER_WORD*i+j].value
                 ),
                 want[EVT_PER_WORD*i+j].chan,
                 want[EVT_PER_WORD*i+j].col
                 ));
          end
        end
        word = (word + 1) % ring_size();
      end
      events_checked += exp.events[s].size();
    end
  endfunction

  initial clear();

  always @(posedge clk) begin
    seg.ready <= ($urandom_range(0, 99) < seg_ready_pct);
    seg.free_valid <= 1'b0;
    seg.free_words <= '0;
    if (!rst_n || flush) begin
      clear();
    end else begin
      if (seg.valid && seg.ready) begin
        pending.push_back(seg.rec);
      end

      if (store_delay > 0) begin
        store_delay--;
      end else if (pending.size() > 0) begin
        check_record(pending.pop_front());
        store_delay = urange(0, store_delay_max);
      end

      if (free_delay > 0) begin
        free_delay--;
      end else if (free_queue.size() > 0) begin
        int chunk;
        chunk = urange(1, free_queue[0]);
        for (int i = 0; i < chunk; i++) begin
          int bank;
          int addr;
          ring_location((free_cursor + i) % ring_size(), bank, addr);
          ring_written[bank][addr] = 1'b0;
        end
        ring_occupancy -= chunk;
        free_cursor = (free_cursor + chunk) % ring_size();
        seg.free_valid <= 1'b1;
        seg.free_words <= 12'(chunk);
        free_queue[0] -= chunk;
        if (free_queue[0] == 0) begin
          void'(free_queue.pop_front());
          busy--;
        end
        free_delay = urange(0, free_delay_max);
      end
    end
  end

  function automatic bit idle();
    return (pending.size() == 0) && (free_queue.size() == 0) && !seg.valid;
  endfunction

endmodule
