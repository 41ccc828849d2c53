module cmb_apb_bfm (
  input  logic        clk,
  input  logic        rst_n,

  output logic        psel,
  output logic        penable,
  output logic        pwrite,
  output logic [11:0] paddr,
  output logic [31:0] pwdata,
  output logic [3:0]  pstrb,
  output logic [2:0]  pprot,
  input  logic        pready,
  input  logic [31:0] prdata,
  input  logic        pslverr
);

  // SETTINGS
  int unsigned timeout_cycles = 1000;      // access phase cycles before a transfer is abandoned
  logic [2:0]  prot           = 3'b000;

  // RESULTS
  int unsigned transfers;                  // completed with PREADY
  bit          last_aborted;               // the last transfer was cut short by reset or timeout

  // VIOLATION LOG
  bit          expect_violations;
  int unsigned violations;
  string       violation_log[$];

  function automatic void report(string message);
    violations++;
    if (expect_violations) begin
      violation_log.push_back(message);
      $display("%t %m: expected violation: %s", $time, message);
    end else begin
      $error("%m: %s", message);
    end
  endfunction

  function automatic bit saw(string message);
    foreach (violation_log[i])
      if (violation_log[i] == message) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void clear_log();
    violation_log.delete();
  endfunction

  function automatic void set_timeout(int unsigned cycles);
    timeout_cycles = cycles;
  endfunction

  function automatic void set_prot(logic [2:0] value);
    prot = value;
  endfunction

  // DRIVER
  // One clocked process owns the pins and the tasks queue requests for it,
  // because nonblocking updates made by two task calls in one time step are
  // not applied in call order by every simulator.
  typedef struct packed {
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    logic [2:0]  prot;
  } request_t;

  request_t    requests[$];
  int unsigned tickets_issued;
  int unsigned tickets_done;
  logic [31:0] result_data    [int unsigned];
  bit          result_error   [int unsigned];
  bit          result_aborted [int unsigned];
  bit          busy;
  int unsigned waited;

  function automatic void finish(logic [31:0] rdata, bit slverr, bit aborted);
    result_data[tickets_done]    = rdata;
    result_error[tickets_done]   = slverr;
    result_aborted[tickets_done] = aborted;
    tickets_done++;
  endfunction

  always @(posedge clk) begin
    request_t request;

    if (rst_n !== 1'b1) begin
      if (busy) finish('x, 1'b1, 1'b1);
      while (requests.size() != 0) begin
        void'(requests.pop_front());
        finish('x, 1'b1, 1'b1);
      end
      busy = 1'b0;
      psel    <= 1'b0;
      penable <= 1'b0;
    end else begin
      if (busy && penable) begin
        if (pready === 1'b1) begin
          finish(prdata, pslverr, 1'b0);
          transfers++;
          busy = 1'b0;
        end else if (++waited >= timeout_cycles) begin
          report($sformatf("PREADY low for %0d cycles at address %h", waited, paddr));
          finish('x, 1'b1, 1'b1);
          busy = 1'b0;
        end
      end else if (busy) begin
        penable <= 1'b1;
      end

      if (!busy && requests.size() != 0) begin
        request = requests.pop_front();
        busy    = 1'b1;
        waited  = 0;
        psel    <= 1'b1;
        penable <= 1'b0;
        pwrite  <= request.write;
        paddr   <= request.addr;
        pwdata  <= request.wdata;
        pstrb   <= request.strb;
        pprot   <= request.prot;
      end else if (!busy) begin
        psel    <= 1'b0;
        penable <= 1'b0;
      end
    end
  end

  // TRANSFER
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int unsigned ticket;

    while (rst_n !== 1'b1) @(posedge clk);
    ticket = tickets_issued++;
    requests.push_back('{write, addr, write ? wdata : 32'h0, write ? strb : 4'h0, prot});
    wait (tickets_done > ticket);

    rdata        = result_data[ticket];
    slverr       = result_error[ticket];
    last_aborted = result_aborted[ticket];
    result_data.delete(ticket);
    result_error.delete(ticket);
    result_aborted.delete(ticket);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output bit slverr,
                           input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    transfer(1'b0, addr, '0, 4'h0, data, slverr);
  endtask

  // SUBORDINATE ANSWERS
  a_pready_known: assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable |-> !$isunknown(pready))
    else report("X on PREADY in the access phase");

  a_pslverr_known: assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready |-> !$isunknown(pslverr))
    else report("X on PSLVERR with PREADY");

  a_prdata_known: assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite |-> !$isunknown(prdata))
    else report("X on PRDATA with PREADY");

  // OWN REQUESTS
  a_reset_idle: assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !psel && !penable)
    else report("PSEL high in reset");

  a_enable_with_select: assert property (@(posedge clk) disable iff (!rst_n)
    penable |-> psel)
    else report("PENABLE without PSEL");

  a_setup_then_access: assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable |=> psel && penable)
    else report("setup phase not followed by access phase");

  a_access_stable: assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=>
      psel && penable && $stable({pwrite, paddr, pwdata, pstrb, pprot}))
    else report("request changed while PREADY low");

  a_read_strobe: assert property (@(posedge clk) disable iff (!rst_n)
    psel && !pwrite |-> pstrb == 4'h0)
    else report("PSTRB not zero on a read");

endmodule
