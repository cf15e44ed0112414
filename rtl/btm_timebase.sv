module btm_timebase
  import btm_pkg::*;
  import btm_ptp_pkg::*;
#(
    // counter value at reset, nonzero only in unit tests of the half wrap
    parameter logic [CycleW-1:0] CycleStart = '0
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       timepulse_i,
    input  cfg_t                       cfg_i,
    input  logic          [      31:0] window_i,
    input  logic          [       7:0] miss_limit_i,
    input  logic                       next_label_valid_i,
    input  logic          [LabelW-1:0] next_label_i,
    input  logic                       epoch_i,
    input  servo_cfg_t                 servo_cfg_i,
    input  logic                       time_source_i,
    input  logic                       ptp_pulse_valid_i,
    input  ptp_pulse_t                 ptp_pulse_i,
    output logic          [CycleW-1:0] cycle_o,
    output logic          [PhaseW-1:0] mod_phase_o,
    output logic          [      31:0] mod_period_o,
    output logic                       pulse_valid_o,
    output pulse_t                     pulse_o,
    output logic                       pulse_ptp_o,
    output logic                       glitch_o,
    output logic                       missed_o,
    output logic                       holdover_o,
    output logic                       tracking_o,
    output logic                       holdover_enter_o,
    output logic                       ctx_valid_o,
    output interval_ctx_t              ctx_o,
    output servo_status_t              servo_status_o,
    output logic                       lock_lost_o,
    output logic                       step_o
);

  localparam int unsigned PeriodX25W = PulsePeriodW + 5;
  localparam int unsigned MsShift = 14;
  localparam int unsigned PeriodsPerMsShift = 10;
  localparam logic [PulsePeriodW-1:0] ShortestPeriodMs = PulsePeriodW'(1);

  logic [CycleW-1:0] cycle;
  logic edge_valid;
  logic [CycleW-1:0] edge_stamp;
  logic [31:0] edge_period;
  logic [PhaseW-1:0] edge_phase;
  logic edge_next;

  logic [PulsePeriodW-1:0] period_ms_q;
  logic [PeriodX25W-1:0] period_x24_q;
  logic [PulsePeriodW-1:0] period_x1_q;
  logic [PeriodX25W-1:0] period_x25_q;
  logic [PulsePeriodW-1:0] period_x1_late_q;
  logic [31:0] period_cycles;
  logic [31:0] period_periods;
  logic [PhaseW-1:0] period_phases;
  logic spacing_valid;
  logic [31:0] spacing_cycles;
  logic [31:0] spacing_periods;
  logic [PhaseW-1:0] spacing_phase;
  logic [BaseTicksW-1:0] spacing_ticks;
  logic spacing_use;

  logic event_valid;
  logic [CycleW-1:0] event_stamp;
  logic [31:0] event_period;
  logic [PhaseW-1:0] event_phase;
  logic event_predicted;
  logic event_late;
  logic late_valid_q;
  pulse_t late_pulse_q;
  logic event_glitch;
  logic event_missed;
  logic event_holdover_enter;
  logic state_tracking;
  logic state_holdover;

  logic source_q;
  logic pulse_source_q;
  logic gps_event;
  logic ptp_take;
  logic pulse_valid_q;
  logic servo_inbox_ready;
  logic ptp_accept;

  logic label_pending_q;
  logic [LabelW-1:0] label_written_q;
  logic [LabelW-1:0] label_last_q;
  logic [LabelW-1:0] label_next;

  btm_cycle_counter #(
      .StartValue(CycleStart)
  ) u_counter (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .cycle_o     (cycle),
      .mod_phase_o (mod_phase_o),
      .mod_period_o(mod_period_o)
  );

  btm_pulse_frontend u_frontend (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .timepulse_i  (timepulse_i),
      .cycle_i      (cycle),
      .mod_period_i (mod_period_o),
      .mod_phase_i  (mod_phase_o),
      .edge_valid_o (edge_valid),
      .edge_stamp_o (edge_stamp),
      .edge_period_o(edge_period),
      .edge_phase_o (edge_phase),
      .edge_next_o  (edge_next)
  );

  // nominal period, 409,600 cycles per ms is 25 x 2^14
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      period_ms_q <= ShortestPeriodMs;
      period_x24_q <= '0;
      period_x1_q <= '0;
      period_x25_q <= '0;
      period_x1_late_q <= '0;
    end else begin
      period_ms_q <= (cfg_i.pulse_period_ms == '0) ? ShortestPeriodMs : cfg_i.pulse_period_ms;
      period_x24_q <= (PeriodX25W'(period_ms_q) << 4) + (PeriodX25W'(period_ms_q) << 3);
      period_x1_q <= period_ms_q;
      period_x25_q <= period_x24_q + PeriodX25W'(period_x1_q);
      period_x1_late_q <= period_x1_q;
    end
  end

  // The servo's estimate spaces the stand-ins once it tracks, as long as it was made for the active
  // pulse period. Until then, and right after a period change, the nominal period is used.
  assign spacing_use = spacing_valid && (spacing_ticks == (BaseTicksW'(period_x1_late_q) << 4));
  assign period_cycles = spacing_use ? spacing_cycles : 32'(period_x25_q) << MsShift;
  assign period_periods = spacing_use ? spacing_periods :
      32'(period_x1_late_q) << PeriodsPerMsShift;
  assign period_phases = spacing_use ? spacing_phase : '0;

  // time source
  // The registered source holds the tracker in acquisition in ptp mode and picks the pulses that reach
  // the servo. Its second copy marks each pulse with the source it came from.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= 1'b0;
      pulse_source_q <= 1'b0;
    end else begin
      source_q <= time_source_i;
      pulse_source_q <= source_q;
    end
  end

  assign gps_event = event_valid && !source_q;
  assign ptp_take  = ptp_pulse_valid_i && source_q;

  btm_pulse_tracker u_tracker (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .hold_i           (source_q),
      .edge_valid_i     (edge_valid),
      .edge_stamp_i     (edge_stamp),
      .edge_period_i    (edge_period),
      .edge_phase_i     (edge_phase),
      .edge_next_i      (edge_next),
      .period_i         (period_cycles),
      .periods_i        (period_periods),
      .phases_i         (period_phases),
      .window_i         (window_i),
      .miss_limit_i     (miss_limit_i),
      .event_valid_o    (event_valid),
      .event_stamp_o    (event_stamp),
      .event_period_o   (event_period),
      .event_phase_o    (event_phase),
      .event_predicted_o(event_predicted),
      .late_valid_o     (event_late),
      .glitch_o         (event_glitch),
      .missed_o         (event_missed),
      .holdover_enter_o (event_holdover_enter),
      .tracking_o       (state_tracking),
      .holdover_o       (state_holdover)
  );

  // pulse label
  // A NEXT_LABEL write sampled on the same edge as the pulse goes to that pulse.
  assign label_next = next_label_valid_i ? next_label_i :
      label_pending_q ? label_written_q : label_last_q + 1'b1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      label_pending_q <= 1'b0;
      label_written_q <= '0;
      label_last_q <= '1;
    end else if (gps_event) begin
      label_pending_q <= 1'b0;
      label_last_q <= label_next;
    end else if (ptp_accept) begin
      label_pending_q <= 1'b0;
      label_last_q <= pulse_o.label;
    end else if (next_label_valid_i) begin
      label_pending_q <= 1'b1;
      label_written_q <= next_label_i;
    end
  end

  // outputs
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_valid_q <= 1'b0;
      glitch_o <= 1'b0;
      missed_o <= 1'b0;
      holdover_enter_o <= 1'b0;
      tracking_o <= 1'b0;
      holdover_o <= 1'b0;
    end else begin
      pulse_valid_q <= gps_event || ptp_take;
      glitch_o <= event_glitch && !source_q;
      missed_o <= event_missed && !source_q;
      holdover_enter_o <= event_holdover_enter && !source_q;
      tracking_o <= state_tracking && !source_q;
      holdover_o <= state_holdover && !source_q;
    end
  end

  // late return, registered like the pulse and seen only by the servo
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= 1'b0;
    end else begin
      late_valid_q <= event_late && !source_q;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      late_pulse_q <= '0;
    end else if (event_late) begin
      late_pulse_q.timestamp <= event_stamp;
      late_pulse_q.period <= event_period;
      late_pulse_q.phase <= event_phase;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_o <= '0;
    end else if (gps_event) begin
      pulse_o.label <= label_next;
      pulse_o.timestamp <= event_stamp;
      pulse_o.period <= event_period;
      pulse_o.phase <= event_phase;
      pulse_o.predicted <= event_predicted;
    end else if (ptp_take) begin
      pulse_o.label <= ptp_pulse_i.label;
      pulse_o.timestamp <= ptp_pulse_i.timestamp;
      pulse_o.period <= ptp_pulse_i.period;
      pulse_o.phase <= ptp_pulse_i.phase;
      pulse_o.predicted <= 1'b0;
    end
  end

  // A generator pulse that the servo's inbox cannot take forms no context, so it is withheld from the
  // registers and the label register as well. The inbox decides in this cycle from its own flops.
  assign ptp_accept = pulse_valid_q && pulse_source_q && servo_inbox_ready;
  assign pulse_valid_o = pulse_valid_q && (!pulse_source_q || servo_inbox_ready);

  // source of each pulse, the old one for pulses on their way at a change
  assign pulse_ptp_o = pulse_source_q;

  assign cycle_o = cycle;

  // servo, fed with the registered pulse so that an apply at this pulse is seen with it
  btm_servo u_servo (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .pulse_valid_i    (pulse_valid_q),
      .pulse_i          (pulse_o),
      .holdover_enter_i (holdover_enter_o),
      .late_valid_i     (late_valid_q),
      .late_i           (late_pulse_q),
      .cfg_i            (cfg_i),
      .epoch_i          (epoch_i),
      .servo_cfg_i      (servo_cfg_i),
      .ptp_i            (pulse_source_q),
      .ptp_pulse_i      (ptp_pulse_i),
      .ctx_valid_o      (ctx_valid_o),
      .ctx_o            (ctx_o),
      .status_o         (servo_status_o),
      .lock_lost_o      (lock_lost_o),
      .step_o           (step_o),
      .spacing_valid_o  (spacing_valid),
      .spacing_cycles_o (spacing_cycles),
      .spacing_periods_o(spacing_periods),
      .spacing_phase_o  (spacing_phase),
      .spacing_ticks_o  (spacing_ticks),
      .inbox_ready_o    (servo_inbox_ready)
  );

endmodule
