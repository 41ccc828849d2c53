// Event bank model for the dispatcher testbench: one read port with random grant gaps.
module cmb_dispatch_tb_ebank
  import cmb_pkg::*;
(
  input logic             clk,
  input logic             rst_n,
        cmb_ebank_if.spad port
);

  // SETTINGS
  int unsigned gap_percent = 0;  // cycles a request is not granted

  // STORAGE
  logic [EVT_WORD_W-1:0] mem[EVT_BANKS][EVT_DEPTH];

  // The two input buffers of the layer, checked on every request.
  int unsigned buffer_first_bank[2] = '{0, 0};
  int unsigned buffer_banks[2] = '{EVT_BANKS, EVT_BANKS};
  int unsigned buffer_words[2] = '{EVT_BANKS * EVT_DEPTH, EVT_BANKS * EVT_DEPTH};

  int unsigned reads;
  int unsigned errors;

  task automatic write_word(int unsigned bank, int unsigned addr, logic [EVT_WORD_W-1:0] data);
    mem[bank][addr] = data;
  endtask

  task automatic set_buffer(bit index, int unsigned first_bank, int unsigned banks, int unsigned words);
    buffer_first_bank[index] = first_bank;
    buffer_banks[index]      = banks;
    buffer_words[index]      = words;
  endtask

  function automatic bit in_buffer(bit index, int unsigned bank, int unsigned addr);
    int unsigned offset;
    if (bank < buffer_first_bank[index] || bank >= buffer_first_bank[index] + buffer_banks[index]) begin
      return 1'b0;
    end
    offset = bank - buffer_first_bank[index];
    return (addr * buffer_banks[index] + offset) < buffer_words[index];
  endfunction

  // GRANT
  logic gap_q;

  always @(posedge clk) begin
    gap_q <= ($urandom_range(99) < gap_percent);
  end

  assign port.ready = rst_n && port.valid && !gap_q;

  // READ RETURN
  logic [SPAD_RD_LATENCY-1:0]                 pipe_valid;
  logic [SPAD_RD_LATENCY-1:0][EVT_WORD_W-1:0] pipe_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid[0] <= port.valid && port.ready;
      pipe_data[0]  <= mem[port.bank][port.addr];
      for (int i = 1; i < SPAD_RD_LATENCY; i++) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_data[i]  <= pipe_data[i-1];
      end
    end
  end

  assign port.rvalid = pipe_valid[SPAD_RD_LATENCY-1];
  assign port.rdata  = pipe_data[SPAD_RD_LATENCY-1];

  // REQUEST CHECKS
  always @(posedge clk) begin
    if (rst_n && port.valid && port.ready) begin
      reads++;
      if (port.write || port.wdata != '0) begin
        errors++;
        $error("ebank: the dispatcher wrote bank %0d", port.bank);
      end
      if (!in_buffer(
              1'b0, int'(port.bank), int'(port.addr)
          ) && !in_buffer(
              1'b1, int'(port.bank), int'(port.addr)
          )) begin
        errors++;
        $error("ebank: read of bank %0d word %0d outside the input buffers", port.bank, port.addr);
      end
    end
  end

endmodule
