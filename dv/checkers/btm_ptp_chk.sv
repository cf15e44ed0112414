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
    input logic                             realign_divided_i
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
endmodule

bind btm_ptp btm_ptp_chk u_ptp_chk (
    .clk              (clk),
    .rst_ni           (rst_ni),
    .time_o           (time_o),
    .capture_o        (capture_o),
    .capture_count_o  (capture_count_o),
    .pop_i            (pop_i),
    .push_i           (u_capture.push),
    .clock_ns_i       (u_clock.ns_q),
    .crossing_i       (crossing),
    .set_valid_i      (set_valid_i),
    .step_valid_i     (step_valid_i),
    .addend_valid_i   (addend_valid_i),
    .sync_valid_i     (sync_valid_i),
    .ready_i          ({u_clock.sync_ready, u_clock.addend_ready, u_clock.step_ready}),
    .pending_o        (pending_o),
    .pulse_valid_o    (pulse_valid_o),
    .applied_o        (applied_o),
    .realign_stage_i  (u_generator.realign_stage_q[u_generator.RealignDivided]),
    .realign_divided_i(u_generator.realign_divided)
);
