module btm_timebase_chk
  import btm_pkg::*;
  import btm_ptp_pkg::*;
(
    input logic                    clk,
    input logic                    rst_ni,
    input logic       [CycleW-1:0] cycle_o,
    input logic       [PhaseW-1:0] mod_phase_o,
    input logic       [      31:0] mod_period_o,
    input logic                    pulse_valid_o,
    input pulse_t                  pulse_o,
    input logic                    pulse_ptp_o,
    input logic                    glitch_o,
    input logic                    missed_o,
    input logic                    holdover_o,
    input logic                    tracking_o,
    input logic                    holdover_enter_o,
    input logic                    late_valid_i,
    input pulse_t                  late_i,
    input logic       [      31:0] period_i,
    input logic       [      31:0] periods_i,
    input logic       [PhaseW-1:0] phases_i,
    input logic       [      31:0] window_low_i,
    input logic       [      31:0] window_high_i,
    input logic                    time_source_i,
    input logic                    source_i,
    input logic                    pulse_source_i,
    input logic                    ptp_pulse_valid_i,
    input ptp_pulse_t              ptp_pulse_i,
    input logic                    ptp_write_i,
    input logic                    servo_pulse_valid_i,
    input logic                    ctx_valid_o,
    input logic                    ctx_ptp_i
);

  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(CyclesPerPeriod - 1);
  localparam logic [CycleW-1:0] PulseLatency = CycleW'(4);
  localparam int unsigned OwedW = 4;
  localparam int unsigned AgeW = 12;
  localparam logic [AgeW-1:0] PushBound = AgeW'(2000);

  // ptp contexts owed, counted from the servo's inbox one cycle after the generator pulse
  logic [OwedW-1:0] ptp_owed_q;
  logic [ AgeW-1:0] ptp_age_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ptp_owed_q <= '0;
    end else begin
      ptp_owed_q <= ptp_owed_q + OwedW'(ptp_write_i) - OwedW'(ctx_valid_o && ctx_ptp_i);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ptp_age_q <= '0;
    end else if ((ctx_valid_o && ctx_ptp_i) || (ptp_owed_q == '0)) begin
      ptp_age_q <= '0;
    end else if (!(&ptp_age_q)) begin
      ptp_age_q <= ptp_age_q + 1'b1;
    end
  end

  // history
  logic [2:0] settled_q;
  logic last_valid_q;
  logic last_predicted_q;
  logic [CycleW-1:0] last_stamp_q;
  logic [31:0] last_period_q;
  logic [PhaseW-1:0] last_phase_q;
  logic [PhaseW:0] advanced_phase;
  logic [31:0] advanced_period;
  logic [CycleW-1:0] spacing;
  logic [CycleW-1:0] late_spacing;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (settled_q != 3'd7) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_predicted_q <= 1'b0;
      last_stamp_q <= '0;
    end else if (late_valid_i) begin
      last_predicted_q <= 1'b0;
      last_stamp_q <= late_i.timestamp;
    end else if (pulse_valid_o) begin
      last_valid_q <= 1'b1;
      last_predicted_q <= pulse_o.predicted;
      last_stamp_q <= pulse_o.timestamp;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_period_q <= '0;
      last_phase_q  <= '0;
    end else if (late_valid_i) begin
      last_period_q <= late_i.period;
      last_phase_q  <= late_i.phase;
    end else if (pulse_valid_o) begin
      last_period_q <= pulse_o.period;
      last_phase_q  <= pulse_o.phase;
    end
  end

  // slot of a stand-in, the predecessor advanced by the spacing
  assign advanced_phase = {1'b0, last_phase_q} + {1'b0, phases_i};
  assign advanced_period = last_period_q + periods_i +
      32'(advanced_phase > (PhaseW + 1)'(LastPhase));

  assign spacing = pulse_o.timestamp - last_stamp_q;
  assign late_spacing = late_i.timestamp - last_stamp_q;

  // counters
  counter_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_ni) (settled_q != '0) |-> (cycle_o == $past(
      cycle_o
  ) + 1'b1));

  phase_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni) mod_phase_o <= LastPhase);

  phase_steps :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (settled_q != '0) |->
      (mod_phase_o == (($past(
      mod_phase_o
  ) == LastPhase) ? '0 : $past(
      mod_phase_o
  ) + 1'b1)));

  period_steps_on_wrap :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (settled_q != '0) |->
      (mod_period_o == $past(
      mod_period_o
  ) + (($past(
      mod_phase_o
  ) == LastPhase) ? 32'd1 : 32'd0)));

  // strobes
  pulse_strobe_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni) pulse_valid_o |=> !pulse_valid_o);

  glitch_strobe_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni) glitch_o |=> !glitch_o);

  missed_strobe_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni) missed_o |=> !missed_o);

  enter_strobe_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni) holdover_enter_o |=> !holdover_enter_o);

  missed_is_predicted_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni)
    missed_o == (pulse_valid_o && pulse_o.predicted));

  // states
  states_exclusive :
  assert property (@(posedge clk) disable iff (!rst_ni) !(holdover_o && tracking_o));

  enter_starts_holdover :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (settled_q != '0) |-> (holdover_enter_o == (holdover_o && !$past(
      holdover_o
  ))));

  enter_with_missed :
  assert property (@(posedge clk) disable iff (!rst_ni) holdover_enter_o |-> missed_o);

  glitch_only_while_tracking :
  assert property (@(posedge clk) disable iff (!rst_ni) glitch_o |-> ((settled_q != '0) && $past(
      tracking_o
  )));

  holdover_leaves_on_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) ((settled_q != '0) && !$past(
      source_i
  ) && $past(
      holdover_o
  ) && !holdover_o) |-> (((pulse_valid_o && !pulse_o.predicted) || late_valid_i) && tracking_o));

  // a late return leaves holdover less than half a period after a stand-in
  late_after_stand_in :
  assert property (@(posedge clk) disable iff (!rst_ni)
    late_valid_i |-> (last_valid_q && last_predicted_q && $past(
      holdover_o
  ) && tracking_o && !pulse_valid_o && (late_spacing < CycleW'($past(
      period_i, 2
  ) >> 1))));

  // one pulse per interval
  accepted_pulse_latency :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (pulse_valid_o && !pulse_o.predicted && !pulse_source_i) |->
      (cycle_o == pulse_o.timestamp + PulseLatency));

  stamps_increase :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (pulse_valid_o && last_valid_q) |-> ((spacing != '0) && !spacing[CycleW-1]));

  accepted_inside_window :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (pulse_valid_o && !pulse_o.predicted && !pulse_source_i && last_valid_q && (settled_q > 3'd2) &&
     $past(
      tracking_o
  )) |-> ((spacing >= CycleW'($past(
      window_low_i, 2
  ))) && (spacing <= CycleW'($past(
      window_high_i, 2
  )))));

  stand_in_slot_advanced :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (pulse_valid_o && pulse_o.predicted && (settled_q > 3'd2)) |->
      ((pulse_o.period == advanced_period) && (pulse_o.phase == ((advanced_phase > (PhaseW + 1)'(
      LastPhase
  )) ? PhaseW'(advanced_phase - (PhaseW + 1)'(CyclesPerPeriod)) : advanced_phase[PhaseW-1:0]))));

  stand_in_one_period :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (pulse_valid_o && pulse_o.predicted && (settled_q > 3'd2)) |->
      (last_valid_q && (spacing == CycleW'($past(
      period_i, 2
  )))));


  // ptp mode
  ptp_pulse_forwarded :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (source_i && ptp_pulse_valid_i) |=>
      (servo_pulse_valid_i && pulse_source_i && !pulse_o.predicted &&
       (pulse_o.label == $past(
      ptp_pulse_i.label
  )) && (pulse_o.timestamp == $past(
      ptp_pulse_i.timestamp
  )) && (pulse_o.period == $past(
      ptp_pulse_i.period
  )) && (pulse_o.phase == $past(
      ptp_pulse_i.phase
  ))));

  // the registers see exactly the generator pulses that the servo's inbox takes
  ptp_pulse_taken_by_servo :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pulse_source_i |-> (pulse_valid_o == ptp_write_i));

  gps_pulse_unqualified :
  assert property (@(posedge clk) disable iff (!rst_ni)
    !pulse_source_i |-> (pulse_valid_o == servo_pulse_valid_i));

  ptp_pulses_only :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (pulse_valid_o && pulse_source_i) |-> ($past(
      ptp_pulse_valid_i
  ) && $past(
      source_i
  )));

  // the source that took the pulse, registered twice from time_source_i
  pulse_ptp_from_source :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (pulse_valid_o && (settled_q > 3'd1)) |-> (pulse_ptp_o == $past(
      time_source_i, 2
  )));

  ptp_front_end_held :
  assert property (@(posedge clk) disable iff (!rst_ni) ((settled_q != '0) && $past(
      source_i
  )) |->
      (!glitch_o && !missed_o && !holdover_enter_o && !tracking_o && !holdover_o && !late_valid_i));

  ptp_push_in_time :
  assert property (@(posedge clk) disable iff (!rst_ni) ptp_age_q < (PushBound - 1'b1));

  ptp_no_context_unowed :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (ctx_valid_o && ctx_ptp_i) |-> (ptp_owed_q != '0));

  // holdover
  cover_holdover_entry :
  cover property (@(posedge clk) disable iff (!rst_ni) holdover_enter_o);

  cover_holdover_exit :
  cover property (@(posedge clk) disable iff (!rst_ni) $fell(holdover_o));

  cover_late_return :
  cover property (@(posedge clk) disable iff (!rst_ni) late_valid_i);

  // pulses of the old source after a change of time_source_i
  cover_ptp_pulse_after_change :
  cover property (@(posedge clk) disable iff (!rst_ni)
    pulse_valid_o && pulse_ptp_o && !time_source_i);

  cover_gps_pulse_after_change :
  cover property (@(posedge clk) disable iff (!rst_ni)
    pulse_valid_o && !pulse_ptp_o && time_source_i);
endmodule

bind btm_timebase btm_timebase_chk u_timebase_chk (
    .clk                (clk),
    .rst_ni             (rst_ni),
    .cycle_o            (cycle_o),
    .mod_phase_o        (mod_phase_o),
    .mod_period_o       (mod_period_o),
    .pulse_valid_o      (pulse_valid_o),
    .pulse_o            (pulse_o),
    .pulse_ptp_o        (pulse_ptp_o),
    .glitch_o           (glitch_o),
    .missed_o           (missed_o),
    .holdover_o         (holdover_o),
    .tracking_o         (tracking_o),
    .holdover_enter_o   (holdover_enter_o),
    .late_valid_i       (late_valid_q),
    .late_i             (late_pulse_q),
    .period_i           (u_tracker.period_q),
    .periods_i          (u_tracker.periods_q),
    .phases_i           (u_tracker.phases_q),
    .window_low_i       (u_tracker.window_low_q),
    .window_high_i      (u_tracker.window_high_q),
    .time_source_i      (time_source_i),
    .source_i           (source_q),
    .pulse_source_i     (pulse_source_q),
    .ptp_pulse_valid_i  (ptp_pulse_valid_i),
    .ptp_pulse_i        (ptp_pulse_i),
    .ptp_write_i        (u_servo.u_inbox.ptp_write),
    .servo_pulse_valid_i(pulse_valid_q),
    .ctx_valid_o        (ctx_valid_o),
    .ctx_ptp_i          (u_servo.event_ptp_q)
);
