module btm_dfe_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 128
) (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,
    input logic [63:0] tdata,
    input logic [ 7:0] tkeep,
    input logic        tlast,
    input logic        tvalid,
    input logic        tready
);

  // on rst_n rather than the synchronized reset, so the cycles before the release are checked too
  btm_apb_chk #(
      .AddrW(12)
  ) u_apb_chk (
      .clk      (clk),
      .rst_ni   (rst_n),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pprot_i  (pprot),
      .pready_o (pready),
      .prdata_o (prdata),
      .pslverr_o(pslverr)
  );

  btm_axis_chk #(
      .RecordBeats(record_beats(NumChannels)),
      .KeepLast   ((NumChannels % 2 == 1) ? 8'h0f : 8'hff)
  ) u_axis_chk (
      .clk   (clk),
      .rst_ni(rst_n),
      .tdata (tdata),
      .tkeep (tkeep),
      .tlast (tlast),
      .tvalid(tvalid),
      .tready(tready)
  );

endmodule

bind btm_dfe btm_dfe_chk #(
    .NumChannels(NumChannels)
) u_btm_dfe_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .paddr  (paddr),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .pready (pready),
    .prdata (prdata),
    .pslverr(pslverr),
    .tdata  (tdata),
    .tkeep  (tkeep),
    .tlast  (tlast),
    .tvalid (tvalid),
    .tready (tready)
);
