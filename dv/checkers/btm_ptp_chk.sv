module btm_ptp_chk
  import btm_ptp_pkg::*;
(
    input logic                             clk,
    input logic                             rst_ni,
    input ptp_time_t                        time_o,
    input ptp_capture_t                     capture_o,
    input logic         [PtpFifoCountW-1:0] capture_count_o,
    input logic                             pop_i,
    input logic         [    PtpEvents-1:0] push_i,
    input logic         [       PtpNsW-1:0] clock_ns_i,
    input logic                             crossing_i,
    input logic                             set_valid_i,
    input logic                             step_valid_i,
    input logic                             addend_valid_i,
    input logic                             sync_valid_i,
    input logic         [              2:0] ready_i,
    input logic         [              2:0] pending_o,
    input logic                             pulse_valid_o,
    input logic                             applied_o,
    input logic                             realign_stage_i,
    input logic                             realign_divided_i,
    input logic                             latch_i,
    input logic         [ PtpPeriodMsW-1:0] shadow_period_ms_i,
    input logic                             rollover_i,
    input logic                             step_apply_i,
    input logic         [              1:0] step_select_i,
    input logic                             realign_i,
    input logic                             realign_start_i,
    input logic         [ PtpPeriodMsW-1:0] period_ms_i,
    input logic         [ PtpPeriodMsW-1:0] period_seen_i,
    input logic                             realign_busy_i,
    input logic                             armed_i,
    input logic                             reach0_i,
    input logic                             reach1_i,
    input logic                             clock_carry_i,
    input logic                             cross_target_i,
    input logic         [    PtpEvents-1:0] edge_i,
    input logic         [    PtpEvents-1:0] lost_i,
    input logic         [     PtpLostW-1:0] lost0_i,
    input logic         [     PtpLostW-1:0] lost1_i
);

  localparam int unsigned PulseLatency = 10;
  localparam logic [PtpFifoCountW-1:0] Depth = PtpFifoCountW'(PtpFifoDepth);

  // FIFO: never beyond its depth, and every count change is the entries written less the one popped
  fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) capture_count_o <= Depth);

  fifo_count_step :
  assert property (@(posedge clk) disable iff (!rst_ni) ##1 capture_count_o == $past(
      capture_count_o
  ) + PtpFifoCountW'($past(
      push_i[0]
  )) + PtpFifoCountW'($past(
      push_i[1]
  )) - PtpFifoCountW'($past(
      pop_i
  ) && $past(
      capture_count_o
  ) != '0));

  fifo_empty_zero :
  assert property (@(posedge clk) disable iff (!rst_ni) capture_count_o != '0 || capture_o == '0);

  // resolved values only
  clock_ns_below_second :
  assert property (@(posedge clk) disable iff (!rst_ni) clock_ns_i < PtpNsPerSecond);

  time_ns_below_second :
  assert property (@(posedge clk) disable iff (!rst_ni) time_o.ns < PtpNsPerSecond);

  capture_ns_below_second :
  assert property (@(posedge clk) disable iff (!rst_ni) capture_o.ns < PtpNsPerSecond);

  // one pulse per crossing
  pulse_after_crossing :
  assert property (@(posedge clk) disable iff (!rst_ni) crossing_i |-> ##PulseLatency pulse_valid_o);

  pulse_from_crossing :
  assert property (@(posedge clk) disable iff (!rst_ni) pulse_valid_o |-> $past(
      crossing_i, PulseLatency
  ));

  crossing_not_at_set :
  assert property (@(posedge clk) disable iff (!rst_ni) !(crossing_i && set_valid_i));

  // the divider's own valid agrees with the stage bits of the latest realignment
  realign_divided_in_step :
  assert property (@(posedge clk) disable iff (!rst_ni) realign_stage_i |-> realign_divided_i);

  // Pending adjustments, per kind: the write due (strobed two or more cycles ago, not applied) and the
  // write of the cycle before. A crossing applies the due one, a set drops a pending step.
  logic [2:0] write;
  logic [2:0] due_q;
  logic [2:0] young_q;
  logic [2:0] applied_kind;

  assign write = {sync_valid_i, addend_valid_i, step_valid_i};
  assign applied_kind = crossing_i ? ready_i : '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q   <= '0;
      young_q <= '0;
    end else begin
      for (int i = 0; i < 3; i++) begin
        if (i == 0 && set_valid_i) begin
          due_q[i]   <= 1'b0;
          young_q[i] <= 1'b0;
        end else begin
          due_q[i]   <= young_q[i] || (due_q[i] && !crossing_i);
          young_q[i] <= write[i];
        end
      end
    end
  end

  pending_apply_due :
  assert property (@(posedge clk) disable iff (!rst_ni) !crossing_i || ready_i == due_q);

  pending_status :
  assert property (@(posedge clk) disable iff (!rst_ni) pending_o == (due_q | young_q));

  applied_with_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) applied_o == (pulse_valid_o && $past(
      applied_kind != '0, PulseLatency
  )));

  // reachability
  cover_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_ni) capture_count_o == Depth);

  cover_two_written :
  cover property (@(posedge clk) disable iff (!rst_ni) push_i == 2'b11);

  cover_apply_step :
  cover property (@(posedge clk) disable iff (!rst_ni) applied_kind[0]);

  cover_apply_keeps_young :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && ready_i != '0 && young_q != '0);

  // a crossing that a set or a realignment suppresses, and a realignment for a new period
  logic target_due;
  logic realign_period;

  assign target_due = armed_i && (reach0_i || (reach1_i && clock_carry_i));
  assign realign_period = !realign_start_i && (period_ms_i != period_seen_i);

  // set meeting a rollover, a crossing and a read (the read's setup cycle is the one before latch_i)
  cover_set_rollover :
  cover property (@(posedge clk) disable iff (!rst_ni) set_valid_i && rollover_i);

  cover_set_crossing :
  cover property (@(posedge clk) disable iff (!rst_ni) set_valid_i && target_due && !realign_i);

  cover_set_latch :
  cover property (@(posedge clk) disable iff (!rst_ni) latch_i && $past(set_valid_i));

  cover_set_step_pending :
  cover property (@(posedge clk) disable iff (!rst_ni) set_valid_i && (due_q[0] || young_q[0]));

  cover_set_addend_pending :
  cover property (@(posedge clk) disable iff (!rst_ni) set_valid_i && (due_q[2:1] != '0));

  // adjustments strobed 0 to 3 cycles ahead of a crossing, each kind
  cover_step_lead0 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && step_valid_i);

  cover_step_lead1 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && $past(step_valid_i));

  cover_step_lead2 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && $past(step_valid_i, 2));

  cover_step_lead3 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && $past(step_valid_i, 3));

  cover_addend_lead0 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && addend_valid_i);

  cover_addend_lead1 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && $past(addend_valid_i));

  cover_addend_lead2 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && $past(addend_valid_i, 2));

  cover_addend_lead3 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && $past(addend_valid_i, 3));

  cover_sync_lead0 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && sync_valid_i);

  cover_sync_lead1 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && $past(sync_valid_i));

  cover_sync_lead2 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && $past(sync_valid_i, 2));

  cover_sync_lead3 :
  cover property (@(posedge clk) disable iff (!rst_ni) crossing_i && $past(sync_valid_i, 3));

  cover_apply_step_addend :
  cover property (@(posedge clk) disable iff (!rst_ni) applied_kind[1:0] == 2'b11);

  cover_apply_all :
  cover property (@(posedge clk) disable iff (!rst_ni) applied_kind == 3'b111);

  // A due write of a kind replaced by a later one, before the crossing that applies the later
  logic [2:0] replaced_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      replaced_q <= '0;
    end else begin
      for (int i = 0; i < 3; i++) begin
        if ((i == 0 && set_valid_i) || applied_kind[i]) begin
          replaced_q[i] <= 1'b0;
        end else if (young_q[i] && due_q[i]) begin
          replaced_q[i] <= 1'b1;
        end
      end
    end
  end

  cover_step_replaced :
  cover property (@(posedge clk) disable iff (!rst_ni) applied_kind[0] && replaced_q[0]);

  cover_addend_replaced :
  cover property (@(posedge clk) disable iff (!rst_ni) applied_kind[1] && replaced_q[1]);

  cover_sync_replaced :
  cover property (@(posedge clk) disable iff (!rst_ni) applied_kind[2] && replaced_q[2]);

  // steps that move the seconds by -1, +1 and +2
  cover_step_second_back :
  cover property (@(posedge clk) disable iff (!rst_ni) step_apply_i && step_select_i == 2'd0);

  cover_step_second_on :
  cover property (@(posedge clk) disable iff (!rst_ni) step_apply_i && step_select_i == 2'd2);

  cover_step_second_two :
  cover property (@(posedge clk) disable iff (!rst_ni) step_apply_i && step_select_i == 2'd3);

  // reads whose setup cycle is a crossing, a stepped crossing or a rollover
  cover_latch_crossing :
  cover property (@(posedge clk) disable iff (!rst_ni) latch_i && $past(crossing_i));

  cover_latch_step :
  cover property (@(posedge clk) disable iff (!rst_ni) latch_i && $past(applied_kind[0]));

  cover_latch_rollover :
  cover property (@(posedge clk) disable iff (!rst_ni) latch_i && $past(rollover_i));

  // first edges stamped on the new scale, Z_k of k = c + 1 after a step, an addend change or a set
  cover_capture_step :
  cover property (@(posedge clk) disable iff (!rst_ni) edge_i != '0 && $past(applied_kind[0], 2));

  cover_capture_addend :
  cover property (@(posedge clk) disable iff (!rst_ni) edge_i != '0 && $past(applied_kind[1], 2));

  cover_capture_set :
  cover property (@(posedge clk) disable iff (!rst_ni) edge_i != '0 && $past(set_valid_i, 2));

  // fifo: pops meeting writes, losses on each input
  cover_pop_push :
  cover property (@(posedge clk) disable iff (!rst_ni) pop_i && push_i != '0 && capture_count_o != '0);

  cover_pop_push_full :
  cover property (@(posedge clk) disable iff (!rst_ni) pop_i && push_i != '0 && capture_count_o == Depth);

  cover_pop_empty :
  cover property (@(posedge clk) disable iff (!rst_ni) pop_i && capture_count_o == '0);

  cover_lost0 :
  cover property (@(posedge clk) disable iff (!rst_ni) lost_i[0]);

  cover_lost1 :
  cover property (@(posedge clk) disable iff (!rst_ni) lost_i[1]);

  cover_last_slot_lost1 :
  cover property (@(posedge clk) disable iff (!rst_ni) push_i[0] && lost_i[1]);

  cover_lost_both :
  cover property (@(posedge clk) disable iff (!rst_ni) lost0_i != '0 && lost1_i != '0 && push_i != '0);

  cover_lost0_saturated :
  cover property (@(posedge clk) disable iff (!rst_ni) lost_i[0] && lost0_i == '1);

  cover_lost1_saturated :
  cover property (@(posedge clk) disable iff (!rst_ni) lost_i[1] && lost1_i == '1);

  // realignments: a period change, one that drops a crossing, one that restarts a realignment in
  // flight and one between a crossing and its next target
  cover_period_realign :
  cover property (@(posedge clk) disable iff (!rst_ni) realign_period);

  cover_period_crossing :
  cover property (@(posedge clk) disable iff (!rst_ni) realign_period && target_due);

  cover_realign_restart :
  cover property (@(posedge clk) disable iff (!rst_ni) realign_i && realign_busy_i);

  cover_realign_after_crossing :
  cover property (@(posedge clk) disable iff (!rst_ni) realign_i && cross_target_i);

  // shadow period changed between a crossing and its pulse
  logic [PulseLatency-2:0] crossed_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      crossed_q <= '0;
    end else begin
      crossed_q <= {crossed_q[PulseLatency-3:0], crossing_i};
    end
  end

  cover_shadow_in_flight :
  cover property (@(posedge clk) disable iff (!rst_ni) crossed_q != '0 && $changed(
      shadow_period_ms_i
  ));
endmodule

bind btm_ptp btm_ptp_chk u_ptp_chk (
    .clk               (clk),
    .rst_ni            (rst_ni),
    .time_o            (time_o),
    .capture_o         (capture_o),
    .capture_count_o   (capture_count_o),
    .pop_i             (pop_i),
    .push_i            (u_capture.push),
    .clock_ns_i        (u_clock.ns_q),
    .crossing_i        (crossing),
    .set_valid_i       (set_valid_i),
    .step_valid_i      (step_valid_i),
    .addend_valid_i    (addend_valid_i),
    .sync_valid_i      (sync_valid_i),
    .ready_i           ({u_clock.sync_ready, u_clock.addend_ready, u_clock.step_ready}),
    .pending_o         (pending_o),
    .pulse_valid_o     (pulse_valid_o),
    .applied_o         (applied_o),
    .realign_stage_i   (u_generator.realign_stage_q[u_generator.RealignDivided]),
    .realign_divided_i (u_generator.realign_divided),
    .latch_i           (latch_i),
    .shadow_period_ms_i(shadow_period_ms_i),
    .rollover_i        (u_clock.wrap),
    .step_apply_i      (u_clock.apply_step),
    .step_select_i     (u_clock.step_select),
    .realign_i         (u_generator.realign),
    .realign_start_i   (u_generator.start_q),
    .period_ms_i       (period_ms_i),
    .period_seen_i     (u_generator.period_seen_q),
    .realign_busy_i    (u_generator.realign_stage_q != '0),
    .armed_i           (u_generator.armed_q),
    .reach0_i          (u_generator.reach0_q),
    .reach1_i          (u_generator.reach1_q),
    .clock_carry_i     (u_clock.ns_carry_q),
    .cross_target_i    (u_generator.cross_target_q),
    .edge_i            (u_capture.edge_s0),
    .lost_i            (u_capture.lost),
    .lost0_i           (u_capture.lost0_q),
    .lost1_i           (u_capture.lost1_q)
);
