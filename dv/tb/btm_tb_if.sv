interface btm_apb_if (
    input logic clk
);
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
endinterface

interface btm_axis_if (
    input logic clk
);
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic        tvalid;
  logic        tready;
endinterface
