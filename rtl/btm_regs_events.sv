module btm_regs_events (
    input logic clk,
    input logic rst_ni,

    input logic                              pulse_i,
    input logic                              apply_done_i,
    input logic                              apply_refused_i,
    input logic                              crc_error_i,
    input logic                              glitch_i,
    input logic                              missed_i,
    input logic                              holdover_enter_i,
    input logic                              step_i,
    input logic                              lock_lost_i,
    input logic                              instability_i,
    input logic                              pair_fallback_i,
    input logic                              gap_i,
    input logic                              record_i,
    input logic [ btm_pkg::OverrunCount-1:0] overrun_i,
    input logic                              ptp_captured_i,
    input logic [btm_ptp_pkg::PtpEvents-1:0] ptp_lost_i,
    input logic                              ptp_applied_i,

    // host writes, already qualified by the commit
    input logic [    btm_pkg::IrqCount-1:0] irq_clear_i,
    input logic                             irq_enable_write_i,
    input logic [    btm_pkg::IrqCount-1:0] irq_enable_i,
    input logic [btm_pkg::OverrunCount-1:0] error_clear_i,
    input logic                             counter_clear_i,

    output logic [    btm_pkg::IrqCount-1:0] irq_status_o,
    output logic [    btm_pkg::IrqCount-1:0] irq_enable_o,
    output logic [btm_pkg::OverrunCount-1:0] error_info_o,
    output logic [                     31:0] glitch_count_o,
    output logic [                     31:0] missed_count_o,
    output logic [                     31:0] instability_count_o,
    output logic [                     31:0] gap_count_o,
    output logic [                     31:0] config_error_count_o,
    output logic [                     31:0] record_count_o,
    output logic [                     31:0] ptp_lost0_count_o,
    output logic [                     31:0] ptp_lost1_count_o,
    output logic                             irq_o
);

  import btm_pkg::*;

  logic [    IrqCount-1:0] irq_status_q;
  logic [    IrqCount-1:0] irq_enable_q;
  logic [OverrunCount-1:0] error_info_q;
  logic [    IrqCount-1:0] irq_events;
  logic                    irq_q;

  always_comb begin
    irq_events                   = '0;
    irq_events[IrqPulse]         = pulse_i;
    irq_events[IrqApplyDone]     = apply_done_i;
    irq_events[IrqConfigError]   = apply_refused_i;
    irq_events[IrqCrcError]      = crc_error_i;
    irq_events[IrqGlitch]        = glitch_i;
    irq_events[IrqMissedPulse]   = missed_i;
    irq_events[IrqHoldover]      = holdover_enter_i;
    irq_events[IrqStep]          = step_i;
    irq_events[IrqInstability]   = instability_i;
    irq_events[IrqPairFallback]  = pair_fallback_i;
    irq_events[IrqGap]           = gap_i;
    irq_events[IrqInternalError] = |overrun_i;
    irq_events[IrqLockLost]      = lock_lost_i;
    irq_events[IrqPtpCapture]    = ptp_captured_i;
    irq_events[IrqPtpLost]       = |ptp_lost_i;
    irq_events[IrqPtpApplied]    = ptp_applied_i;
  end

  // an event in the cycle of a write-one-to-clear keeps its bit set
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      error_info_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear_i) | irq_events;
      error_info_q <= (error_info_q & ~error_clear_i) | overrun_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write_i) begin
      irq_enable_q <= irq_enable_i;
    end
  end

  // the interrupt line is registered and follows the registers one cycle later
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  btm_regs_counter #(
      .Saturate(1'b1)
  ) u_glitch (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_i),
      .event_i(glitch_i),
      .count_o(glitch_count_o)
  );

  btm_regs_counter #(
      .Saturate(1'b1)
  ) u_missed (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_i),
      .event_i(missed_i),
      .count_o(missed_count_o)
  );

  btm_regs_counter #(
      .Saturate(1'b1)
  ) u_instability (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_i),
      .event_i(instability_i),
      .count_o(instability_count_o)
  );

  btm_regs_counter #(
      .Saturate(1'b1)
  ) u_gap (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_i),
      .event_i(gap_i),
      .count_o(gap_count_o)
  );

  btm_regs_counter #(
      .Saturate(1'b1)
  ) u_config_error (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_i),
      .event_i(apply_refused_i),
      .count_o(config_error_count_o)
  );

  btm_regs_counter #(
      .Saturate(1'b0)
  ) u_record (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_i),
      .event_i(record_i),
      .count_o(record_count_o)
  );

  btm_regs_counter #(
      .Saturate(1'b1)
  ) u_ptp_lost0 (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_i),
      .event_i(ptp_lost_i[0]),
      .count_o(ptp_lost0_count_o)
  );

  btm_regs_counter #(
      .Saturate(1'b1)
  ) u_ptp_lost1 (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_i),
      .event_i(ptp_lost_i[1]),
      .count_o(ptp_lost1_count_o)
  );

  assign irq_status_o = irq_status_q;
  assign irq_enable_o = irq_enable_q;
  assign error_info_o = error_info_q;
  assign irq_o        = irq_q;

endmodule
