// APB4 subordinate bundle between the top-level ports and the register file.
interface cmb_apb_if;
  import cmb_pkg::*;

  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [APB_AW-1:0] paddr;
  logic [APB_DW-1:0] pwdata;
  logic [3:0]        pstrb;
  logic [2:0]        pprot;
  logic              pready;
  logic [APB_DW-1:0] prdata;
  logic              pslverr;

  modport mgr (
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
    input  pready, prdata, pslverr
  );

  modport sub (
    input  psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
    output pready, prdata, pslverr
  );
endinterface
