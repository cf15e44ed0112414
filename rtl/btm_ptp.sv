module btm_ptp
  import btm_pkg::*;
  import btm_ptp_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_ni,
    input  logic         [    PtpEvents-1:0] ptp_event_i,
    input  logic         [       CycleW-1:0] cycle_i,
    input  logic         [             31:0] mod_period_i,
    input  logic         [       PhaseW-1:0] mod_phase_i,
    input  logic         [ PtpPeriodMsW-1:0] period_ms_i,
    input  logic         [ PtpPeriodMsW-1:0] shadow_period_ms_i,
    input  logic                             set_valid_i,
    input  ptp_set_t                         set_time_i,
    input  logic                             step_valid_i,
    input  logic         [     PtpStepW-1:0] step_i,
    input  logic                             addend_valid_i,
    input  logic         [   PtpAddendW-1:0] addend_i,
    input  logic                             sync_valid_i,
    input  logic                             sync_i,
    input  logic         [    PtpEvents-1:0] event_enable_i,
    input  logic                             latch_i,
    input  logic                             pop_i,
    output ptp_time_t                        time_o,
    output ptp_capture_t                     capture_o,
    output logic         [PtpFifoCountW-1:0] capture_count_o,
    output logic                             captured_o,
    output logic         [    PtpEvents-1:0] lost_o,
    output logic         [              2:0] pending_o,
    output logic         [   PtpAddendW-1:0] addend_o,
    output logic                             synchronized_o,
    output logic                             pulse_valid_o,
    output ptp_pulse_t                       pulse_o,
    output logic                             applied_o
);

  /* verilator lint_off UNUSEDSIGNAL */
  // the upper seconds are read through the delayed copy only
  ptp_raw_t raw;
  /* verilator lint_on UNUSEDSIGNAL */
  ptp_raw_t raw_prev;
  logic [PtpAddendW-1:0] addend_prev2;
  logic crossing;
  logic apply;
  logic signed [PtpStepW-1:0] apply_step;
  logic [PtpAddendW-1:0] apply_addend;
  logic apply_sync;

  // clock
  btm_ptp_clock u_clock (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .set_valid_i   (set_valid_i),
      .set_i         (set_time_i),
      .step_valid_i  (step_valid_i),
      .step_i        (step_i),
      .addend_valid_i(addend_valid_i),
      .addend_i      (addend_i),
      .sync_valid_i  (sync_valid_i),
      .sync_i        (sync_i),
      .cross_i       (crossing),
      .raw_o         (raw),
      .raw_prev_o    (raw_prev),
      .addend_prev2_o(addend_prev2),
      .pending_o     (pending_o),
      .addend_o      (addend_o),
      .synchronized_o(synchronized_o),
      .apply_o       (apply),
      .apply_step_o  (apply_step),
      .apply_addend_o(apply_addend),
      .apply_sync_o  (apply_sync)
  );

  // time read: the setup cycle's value, resolved in two stages and held
  ptp_time_t time_s2;
  logic [1:0] latch_q;

  btm_ptp_resolve u_time (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .raw_i     (raw_prev),
      .sub_ns_i  (1'b0),
      .sub_frac_i('0),
      .time_o    (time_s2)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q <= '0;
      time_o  <= '0;
    end else begin
      latch_q <= {latch_q[0], latch_i};
      if (latch_q[1]) begin
        time_o <= time_s2;
      end
    end
  end

  // event capture
  btm_ptp_capture u_capture (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .event_i       (ptp_event_i),
      .enable_i      (event_enable_i),
      .raw_prev_i    (raw_prev),
      .addend_prev2_i(addend_prev2),
      .pop_i         (pop_i),
      .capture_o     (capture_o),
      .count_o       (capture_count_o),
      .captured_o    (captured_o),
      .lost_o        (lost_o)
  );

  // pulse generator
  btm_ptp_generator u_generator (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .cycle_i           (cycle_i),
      .mod_period_i      (mod_period_i),
      .mod_phase_i       (mod_phase_i),
      .period_ms_i       (period_ms_i),
      .shadow_period_ms_i(shadow_period_ms_i),
      .set_valid_i       (set_valid_i),
      .clock_ns_i        (raw.ns),
      .clock_carry_i     (raw.ns_carry),
      .clock_frac_i      (raw.frac),
      .clock_sec_low_i   (raw.sec_low),
      .clock_sec_delta_i (raw.sec_delta),
      .apply_i           (apply),
      .apply_step_i      (apply_step),
      .apply_addend_i    (apply_addend),
      .apply_sync_i      (apply_sync),
      .cross_o           (crossing),
      .pulse_valid_o     (pulse_valid_o),
      .pulse_o           (pulse_o),
      .applied_o         (applied_o)
  );

endmodule
