module btm_servo_inbox
  import btm_pkg::*;
  import btm_ptp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_ni,
    input  logic                          pulse_valid_i,
    input  pulse_t                        pulse_i,
    input  logic                          holdover_enter_i,
    input  logic                          late_valid_i,
    input  pulse_t                        late_i,
    input  cfg_t                          cfg_i,
    input  logic                          epoch_i,
    input  servo_cfg_t                    servo_cfg_i,
    input  logic                          ptp_i,
    input  ptp_pulse_t                    ptp_pulse_i,
    input  logic                          idle_i,
    output logic                          take_o,
    output logic       [      LabelW-1:0] event_label_o,
    output logic       [            31:0] event_period_o,
    output logic       [      PhaseW-1:0] event_phase_o,
    output logic                          event_predicted_o,
    output logic                          event_enter_o,
    output logic                          event_late_o,
    output logic                          event_run_o,
    output logic                          event_generation_o,
    output logic       [PulsePeriodW-1:0] event_period_ms_o,
    output logic                          event_epoch_o,
    output servo_cfg_t                    event_servo_cfg_o,
    output logic                          event_ptp_o,
    output logic       [      LabelW-1:0] event_epoch_label_o,
    output logic       [   PtpDeltaW-1:0] event_delta_o,
    output logic       [     PtpRemW-1:0] event_remainder_o,
    output logic       [  PtpAddendW-1:0] event_addend_o,
    output logic                          event_step_o,
    output logic                          event_synchronized_o,
    output logic                          other_waiting_o,
    output logic                          ready_o
);

  // event inbox
  logic inbox_valid_q;
  logic inbox_fresh_q;
  logic [LabelW-1:0] inbox_label_q;
  logic [31:0] inbox_period_q;
  logic [PhaseW-1:0] inbox_phase_q;
  logic inbox_predicted_q;
  logic inbox_enter_q;
  logic inbox_late_q;
  logic inbox_run_q;
  logic inbox_generation_q;
  logic [PulsePeriodW-1:0] inbox_period_ms_q;
  logic inbox_epoch_q;
  logic inbox_ptp_q;
  logic [LabelW-1:0] inbox_epoch_label_q;
  logic [PtpDeltaW-1:0] inbox_delta_q;
  logic [PtpRemW-1:0] inbox_remainder_q;
  logic [PtpAddendW-1:0] inbox_addend_q;
  logic inbox_step_q;
  logic inbox_synchronized_q;
  logic event_take;
  logic inbox_ready;
  logic pulse_write;
  logic ptp_write;

  // working event
  logic [LabelW-1:0] event_label_q;
  logic [31:0] event_period_q;
  logic [PhaseW-1:0] event_phase_q;
  logic event_predicted_q;
  logic event_enter_q;
  logic event_late_q;
  logic event_run_q;
  logic event_generation_q;
  logic [PulsePeriodW-1:0] event_period_ms_q;
  logic event_epoch_q;
  servo_cfg_t event_servo_cfg_q;
  logic event_ptp_q;
  logic [LabelW-1:0] event_epoch_label_q;
  logic [PtpDeltaW-1:0] event_delta_q;
  logic [PtpRemW-1:0] event_remainder_q;
  logic [PtpAddendW-1:0] event_addend_q;
  logic event_step_q;
  logic event_synchronized_q;
  logic inputs_unused;

  // only the slot, label and flag of the pulse and the run, generation, period and epoch label of
  // the configuration are used
  assign inputs_unused = ^{
      pulse_i.timestamp,
      late_i.timestamp,
      late_i.label,
      late_i.predicted,
      cfg_i,
      ptp_pulse_i.label,
      ptp_pulse_i.grid_ok,
      ptp_pulse_i.grid_label,
      ptp_pulse_i.grid_period,
      ptp_pulse_i.timestamp,
      ptp_pulse_i.period,
      ptp_pulse_i.phase
  };

  // inbox
  // A stand-in and a confirming return (or a late return) can arrive a few cycles apart in holdover, so
  // one event waits here while the previous one finishes. The configuration is taken one cycle after the
  // pulse, when an apply at this pulse has taken effect.
  assign event_take = inbox_valid_q && !inbox_fresh_q && idle_i;

  // A generator pulse that finds the inbox full is dropped, and the waiting one keeps its
  // configuration. The time base withholds a dropped pulse from the registers with ready_o.
  assign inbox_ready = !inbox_valid_q || event_take;
  assign ptp_write = pulse_valid_i && ptp_i && inbox_ready;
  assign pulse_write = ptp_i ? ptp_write : (pulse_valid_i || late_valid_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inbox_valid_q <= 1'b0;
      inbox_fresh_q <= 1'b0;
    end else begin
      inbox_fresh_q <= pulse_write;
      if (pulse_write) begin
        inbox_valid_q <= 1'b1;
      end else if (event_take) begin
        inbox_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inbox_label_q <= '0;
      inbox_period_q <= '0;
      inbox_phase_q <= '0;
      inbox_predicted_q <= 1'b0;
      inbox_enter_q <= 1'b0;
      inbox_late_q <= 1'b0;
    end else if (late_valid_i && !ptp_i) begin
      inbox_period_q <= late_i.period;
      inbox_phase_q <= late_i.phase;
      inbox_predicted_q <= 1'b0;
      inbox_enter_q <= 1'b0;
      inbox_late_q <= 1'b1;
    end else if (pulse_write) begin
      inbox_label_q <= pulse_i.label;
      inbox_period_q <= pulse_i.period;
      inbox_phase_q <= pulse_i.phase;
      inbox_predicted_q <= pulse_i.predicted;
      inbox_enter_q <= holdover_enter_i;
      inbox_late_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inbox_run_q <= 1'b0;
      inbox_generation_q <= 1'b0;
      inbox_period_ms_q <= '0;
      inbox_epoch_q <= 1'b0;
      inbox_epoch_label_q <= '0;
    end else if (inbox_fresh_q) begin
      inbox_run_q <= cfg_i.run;
      inbox_generation_q <= cfg_i.generation;
      inbox_period_ms_q <= cfg_i.pulse_period_ms;
      inbox_epoch_q <= epoch_i;
      inbox_epoch_label_q <= cfg_i.epoch_label;
    end
  end

  // generator pulse, held by the time base until this cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inbox_ptp_q <= 1'b0;
      inbox_delta_q <= '0;
      inbox_remainder_q <= '0;
      inbox_addend_q <= '0;
      inbox_step_q <= 1'b0;
      inbox_synchronized_q <= 1'b0;
    end else if (pulse_write) begin
      inbox_ptp_q <= ptp_i;
      inbox_delta_q <= ptp_pulse_i.delta;
      inbox_remainder_q <= ptp_pulse_i.remainder;
      inbox_addend_q <= ptp_pulse_i.addend;
      inbox_step_q <= ptp_pulse_i.step;
      inbox_synchronized_q <= ptp_pulse_i.synchronized;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_label_q <= '0;
      event_period_q <= '0;
      event_phase_q <= '0;
      event_predicted_q <= 1'b0;
      event_enter_q <= 1'b0;
      event_late_q <= 1'b0;
      event_run_q <= 1'b0;
      event_generation_q <= 1'b0;
      event_period_ms_q <= '0;
      event_epoch_q <= 1'b0;
      event_servo_cfg_q <= '0;
      event_ptp_q <= 1'b0;
      event_epoch_label_q <= '0;
      event_delta_q <= '0;
      event_remainder_q <= '0;
      event_addend_q <= '0;
      event_step_q <= 1'b0;
      event_synchronized_q <= 1'b0;
    end else if (event_take) begin
      event_label_q <= inbox_label_q;
      event_period_q <= inbox_period_q;
      event_phase_q <= inbox_phase_q;
      event_predicted_q <= inbox_predicted_q;
      event_enter_q <= inbox_enter_q;
      event_late_q <= inbox_late_q;
      event_run_q <= inbox_run_q;
      event_generation_q <= inbox_generation_q;
      event_period_ms_q <= inbox_period_ms_q;
      event_epoch_q <= inbox_epoch_q;
      event_servo_cfg_q <= servo_cfg_i;
      event_ptp_q <= inbox_ptp_q;
      event_epoch_label_q <= inbox_epoch_label_q;
      event_delta_q <= inbox_delta_q;
      event_remainder_q <= inbox_remainder_q;
      event_addend_q <= inbox_addend_q;
      event_step_q <= inbox_step_q;
      event_synchronized_q <= inbox_synchronized_q;
    end
  end

  assign take_o = event_take;
  assign event_label_o = event_label_q;
  assign event_period_o = event_period_q;
  assign event_phase_o = event_phase_q;
  assign event_predicted_o = event_predicted_q;
  assign event_enter_o = event_enter_q;
  assign event_late_o = event_late_q;
  assign event_run_o = event_run_q;
  assign event_generation_o = event_generation_q;
  assign event_period_ms_o = event_period_ms_q;
  assign event_epoch_o = event_epoch_q;
  assign event_servo_cfg_o = event_servo_cfg_q;
  assign event_ptp_o = event_ptp_q;
  assign event_epoch_label_o = event_epoch_label_q;
  assign event_delta_o = event_delta_q;
  assign event_remainder_o = event_remainder_q;
  assign event_addend_o = event_addend_q;
  assign event_step_o = event_step_q;
  assign event_synchronized_o = event_synchronized_q;
  assign other_waiting_o = inbox_valid_q && (inbox_ptp_q != ptp_i);
  assign ready_o = inbox_ready;

endmodule
