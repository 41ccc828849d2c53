// One requester port on the event banks.
interface cmb_ebank_if;
  import cmb_pkg::*;

  logic                  valid;
  logic                  ready;                          // granted this cycle
  logic                  write;
  logic [EVT_BANK_W-1:0] bank;
  logic [EVT_AW-1:0]     addr;
  logic [EVT_WORD_W-1:0] wdata;
  logic                  rvalid;                         // SPAD_RD_LATENCY cycles after a granted read
  logic [EVT_WORD_W-1:0] rdata;

  modport req (
    output valid, write, bank, addr, wdata,
    input  ready, rvalid, rdata
  );

  modport spad (
    input  valid, write, bank, addr, wdata,
    output ready, rvalid, rdata
  );
endinterface
