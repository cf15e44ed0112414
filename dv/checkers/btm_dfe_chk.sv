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
    input logic        tready,

    // the time base's pulse as the register unit sees it
    input logic                    rst_sync_n,
    input logic                    regs_pulse_valid,
    input pulse_t                  regs_pulse,
    input logic                    regs_pulse_ptp,
    input btm_ptp_pkg::ptp_pulse_t regs_ptp_pulse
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

  // the register unit judges a generator pulse from ptp_pulse_i of the cycle before pulse_valid_i
  regs_ptp_pulse_held :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      regs_pulse_valid && regs_pulse_ptp |-> $stable(regs_ptp_pulse));

  regs_ptp_pulse_shown :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      regs_pulse_valid && regs_pulse_ptp |->
      regs_ptp_pulse.label == regs_pulse.label && regs_ptp_pulse.timestamp == regs_pulse.timestamp);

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
    .tready (tready),

    .rst_sync_n      (rst_sync_n),
    .regs_pulse_valid(timebase_regs_pulse_valid),
    .regs_pulse      (timebase_regs_pulse),
    .regs_pulse_ptp  (timebase_regs_pulse_ptp),
    .regs_ptp_pulse  (ptp_timebase_pulse)
);
