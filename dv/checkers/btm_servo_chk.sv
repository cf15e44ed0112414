module btm_servo_chk
  import btm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_ni,
    input logic                 pulse_valid_i,
    input logic                 holdover_enter_i,
    input pulse_t               pulse_i,
    input logic                 late_valid_i,
    input cfg_t                 cfg_i,
    input logic                 ctx_valid_o,
    input interval_ctx_t        ctx_o,
    input servo_status_t        status_o,
    input logic                 lock_lost_o,
    input logic                 step_o,
    input logic                 inbox_valid_i,
    input logic                 take_i,
    input logic                 event_run_i,
    input logic                 lock_ready_i,
    input logic          [15:0] lock_count_i,
    input logic                 divider_busy_i,
    input logic                 inbox_late_i,
    input logic                 ptp_i,
    input logic                 event_ptp_i,
    input logic                 event_synchronized_i,
    input logic                 event_step_i,
    input servo_mode_e          servo_mode_i,
    input logic                 spacing_valid_o,
    input logic                 recip_valid_i,
    input logic          [31:0] recip_addend_i,
    input logic          [56:0] recip_i,
    input logic          [55:0] ptp_tick_i
);

  localparam int unsigned CountW = 8;
  localparam int unsigned LatencyW = 12;
  localparam logic [LatencyW-1:0] PushBound = LatencyW'(2000);
  localparam logic [31:0] AddendMin = 32'h70B0_0000;
  localparam logic [31:0] AddendMax = 32'h7150_0000;

  logic pulse_dropped;

  // reciprocal and tick length of the ptp addend, from the formulas
  function automatic logic [127:0] recip_of(input logic [31:0] addend);
    return (128'd1 << 94) / (128'd25 * {94'd0, 2'b10, addend});
  endfunction

  function automatic logic [127:0] tick_of(input logic [56:0] recip);
    return (128'd15_625 * {71'd0, recip} + (128'd1 << 15)) >> 16;
  endfunction

  logic [CountW-1:0] owed_q;
  logic [LatencyW-1:0] age_q;
  logic locked_q;
  logic late_seen_q;
  servo_mode_e mode_q;

  // events owed a context, and the age of the oldest
  // A generator pulse that finds the inbox full is dropped and owes nothing.
  assign pulse_dropped = pulse_valid_i && ptp_i && inbox_valid_i && !take_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + CountW'(pulse_valid_i && !pulse_dropped) - CountW'(ctx_valid_o);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (ctx_valid_o || (owed_q == '0)) begin
      age_q <= '0;
    end else if (!(&age_q)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // A late return changes the mode without a context. It is noted when the servo takes it, because
  // the context of the stand-in before it can still be pushed after the late strobe.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      late_seen_q <= 1'b0;
    end else if (take_i && inbox_late_i) begin
      late_seen_q <= 1'b1;
    end else if (ctx_valid_o) begin
      late_seen_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      mode_q   <= ServoIdle;
    end else if (ctx_valid_o) begin
      locked_q <= ctx_o.locked;
      mode_q   <= status_o.mode;
    end
  end

  // strobes
  pulse_not_adjacent :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (pulse_valid_i || late_valid_i) |=> !(pulse_valid_i || late_valid_i));

  late_alone :
  assert property (@(posedge clk) disable iff (!rst_ni) !(pulse_valid_i && late_valid_i));

  enter_with_stand_in :
  assert property (@(posedge clk) disable iff (!rst_ni)
    holdover_enter_i |-> (pulse_valid_i && pulse_i.predicted));

  ctx_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni) ctx_valid_o |=> !ctx_valid_o);

  lock_lost_with_ctx :
  assert property (@(posedge clk) disable iff (!rst_ni) lock_lost_o |-> (ctx_valid_o && locked_q && !ctx_o.locked));

  step_with_ctx :
  assert property (@(posedge clk) disable iff (!rst_ni) step_o == (ctx_valid_o && ctx_o.step));

  // one context per event, in time
  no_context_without_event :
  assert property (@(posedge clk) disable iff (!rst_ni) ctx_valid_o |-> (owed_q != '0));

  inbox_never_overruns :
  assert property (@(posedge clk) disable iff (!rst_ni)
    ((pulse_valid_i || late_valid_i) && inbox_valid_i && !ptp_i) |-> take_i);

  // A generator pulse may be dropped only with the data path stopped before and after it, because
  // the time base withholds it from the registers and no apply can take effect at it.
  ptp_drop_only_stopped :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pulse_dropped |-> (!cfg_i.run ##1 !cfg_i.run));

  push_in_time :
  assert property (@(posedge clk) disable iff (!rst_ni) age_q < PushBound);

  at_most_two_owed :
  assert property (@(posedge clk) disable iff (!rst_ni) owed_q <= CountW'(2));

  // context flags and modes
  locked_means_track :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (ctx_valid_o && !event_ptp_i) |-> (ctx_o.locked ==
      ((status_o.mode == ServoTrack) && !status_o.slewing && lock_ready_i)));

  return_waits_for_lock :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (ctx_valid_o && !event_ptp_i && (mode_q == ServoHoldover) && (lock_count_i != '0)) |->
      !ctx_o.locked);

  holdover_flag :
  assert property (@(posedge clk) disable iff (!rst_ni)
    ctx_valid_o |-> (ctx_o.holdover == (status_o.mode == ServoHoldover)));

  step_only_on_return :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (ctx_valid_o && !event_ptp_i && ctx_o.step) |->
      ((mode_q == ServoHoldover) && (late_seen_q || (status_o.mode == ServoTrack))));

  never_back_to_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (ctx_valid_o && !event_ptp_i) |-> (status_o.mode != ServoIdle));

  holdover_from_stand_in :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (ctx_valid_o && (status_o.mode == ServoHoldover) && (mode_q != ServoHoldover)) |->
      (mode_q != ServoIdle));

  leaves_holdover_to_track :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (ctx_valid_o && !event_ptp_i && (mode_q == ServoHoldover) && !late_seen_q) |->
      (status_o.mode inside {ServoHoldover, ServoTrack}));

  // drift per tick
  drift_tick_complete :
  assert property (@(posedge clk) disable iff (!rst_ni) ctx_valid_o |-> !divider_busy_i);

  drift_tick_sign :
  assert property (@(posedge clk) disable iff (!rst_ni)
    ctx_valid_o |-> (ctx_o.drift[DriftTickW-1] == status_o.drift[31]));

  slewing_is_unlocked :
  assert property (@(posedge clk) disable iff (!rst_ni) status_o.slewing |-> !status_o.locked);

  // ptp contexts, the loop bypassed
  ptp_context_fields :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (ctx_valid_o && event_ptp_i) |->
      ((ctx_o.drift == '0) && (ctx_o.slew == '0) && !ctx_o.holdover &&
       (ctx_o.locked == event_synchronized_i) && (ctx_o.step == event_step_i) &&
       (ctx_o.tick_length == ptp_tick_i) && recip_valid_i));

  ptp_status :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (ctx_valid_o && event_ptp_i) |->
      ((status_o.mode == ServoIdle) && !status_o.slewing && (status_o.locked == ctx_o.locked) &&
       (status_o.phase_error == '0) && (status_o.drift == '0) && (status_o.slew_remaining == '0)));

  ptp_loop_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (ctx_valid_o && event_ptp_i) |-> ((servo_mode_i == ServoIdle) && !spacing_valid_o));

  ptp_recip_exact :
  assert property (@(posedge clk) disable iff (!rst_ni)
    recip_valid_i |->
      ((128'(recip_i) == recip_of(recip_addend_i)) && (128'(ptp_tick_i) == tick_of(recip_i))));

  ptp_recip_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (recip_valid_i && (recip_addend_i >= AddendMin) && (recip_addend_i <= AddendMax)) |->
      recip_i[56]);

  // reset state of the event register
  assert property (@(posedge clk) !rst_ni |-> !inbox_valid_i && !event_run_i);


  // returns from holdover
  cover_holdover_entry :
  cover property (@(posedge clk) disable iff (!rst_ni)
    ctx_valid_o && (status_o.mode == ServoHoldover) && (mode_q != ServoHoldover));

  cover_holdover_exit :
  cover property (@(posedge clk) disable iff (!rst_ni)
    ctx_valid_o && (mode_q == ServoHoldover) && (status_o.mode != ServoHoldover));

  cover_slewed_return :
  cover property (@(posedge clk) disable iff (!rst_ni)
    ctx_valid_o && (mode_q == ServoHoldover) && (status_o.mode == ServoTrack) && status_o.slewing &&
      !step_o);

  cover_stepped_return :
  cover property (@(posedge clk) disable iff (!rst_ni)
    ctx_valid_o && (mode_q == ServoHoldover) && step_o);

  cover_late_return :
  cover property (@(posedge clk) disable iff (!rst_ni) late_valid_i && (mode_q == ServoHoldover));

  cover_ptp_step :
  cover property (@(posedge clk) disable iff (!rst_ni) ctx_valid_o && event_ptp_i && ctx_o.step);

  cover_ptp_dropped :
  cover property (@(posedge clk) disable iff (!rst_ni) pulse_dropped);
endmodule

bind btm_servo btm_servo_chk u_servo_chk (
    .clk                 (clk),
    .rst_ni              (rst_ni),
    .pulse_valid_i       (pulse_valid_i),
    .holdover_enter_i    (holdover_enter_i),
    .pulse_i             (pulse_i),
    .late_valid_i        (late_valid_i),
    .cfg_i               (cfg_i),
    .ctx_valid_o         (ctx_valid_o),
    .ctx_o               (ctx_o),
    .status_o            (status_o),
    .lock_lost_o         (lock_lost_o),
    .step_o              (step_o),
    .inbox_valid_i       (u_inbox.inbox_valid_q),
    .take_i              (event_take),
    .event_run_i         (event_run_q),
    .lock_ready_i        (lock_ready),
    .lock_count_i        (event_servo_cfg_q.lock_count),
    .divider_busy_i      (u_divider.busy_q),
    .inbox_late_i        (u_inbox.inbox_late_q),
    .ptp_i               (ptp_i),
    .event_ptp_i         (event_ptp_q),
    .event_synchronized_i(event_synchronized_q),
    .event_step_i        (event_step_q),
    .servo_mode_i        (mode_q),
    .spacing_valid_o     (spacing_valid_o),
    .recip_valid_i       (recip_valid_q),
    .recip_addend_i      (recip_addend_q),
    .recip_i             (recip),
    .ptp_tick_i          (ptp_tick_q)
);
