module btm_servo_inbox
  import btm_pkg::*;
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
    output servo_cfg_t                    event_servo_cfg_o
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
  logic event_take;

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
  logic inputs_unused;

  // only the slot, label and flag of the pulse and the run, generation and period of the
  // configuration are used
  assign inputs_unused = ^{
      pulse_i.timestamp, late_i.timestamp, late_i.label, late_i.predicted, cfg_i
  };

  // inbox
  // A stand-in and a confirming return (or a late return) can arrive a few cycles apart in holdover, so
  // one event waits here while the previous one finishes. The configuration is taken one cycle after the
  // pulse, when an apply at this pulse has taken effect.
  assign event_take = inbox_valid_q && !inbox_fresh_q && idle_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inbox_valid_q <= 1'b0;
      inbox_fresh_q <= 1'b0;
    end else begin
      inbox_fresh_q <= pulse_valid_i || late_valid_i;
      if (pulse_valid_i || late_valid_i) begin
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
    end else if (late_valid_i) begin
      inbox_period_q <= late_i.period;
      inbox_phase_q <= late_i.phase;
      inbox_predicted_q <= 1'b0;
      inbox_enter_q <= 1'b0;
      inbox_late_q <= 1'b1;
    end else if (pulse_valid_i) begin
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
    end else if (inbox_fresh_q) begin
      inbox_run_q <= cfg_i.run;
      inbox_generation_q <= cfg_i.generation;
      inbox_period_ms_q <= cfg_i.pulse_period_ms;
      inbox_epoch_q <= epoch_i;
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

endmodule
