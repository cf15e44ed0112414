module btm_pulse_tracker
  import btm_pkg::*;
(
    input  logic              clk,
    input  logic              rst_ni,
    input  logic              hold_i,
    input  logic              edge_valid_i,
    input  logic [CycleW-1:0] edge_stamp_i,
    input  logic [      31:0] edge_period_i,
    input  logic [PhaseW-1:0] edge_phase_i,
    input  logic              edge_next_i,
    input  logic [      31:0] period_i,
    input  logic [      31:0] periods_i,
    input  logic [PhaseW-1:0] phases_i,
    input  logic [      31:0] window_i,
    input  logic [       7:0] miss_limit_i,
    output logic              event_valid_o,
    output logic [CycleW-1:0] event_stamp_o,
    output logic [      31:0] event_period_o,
    output logic [PhaseW-1:0] event_phase_o,
    output logic              event_predicted_o,
    output logic              late_valid_o,
    output logic              glitch_o,
    output logic              missed_o,
    output logic              holdover_enter_o,
    output logic              tracking_o,
    output logic              holdover_o
);

  localparam int unsigned ElapsedW = 32;
  localparam int unsigned HalfW = CycleW / 2;
  localparam logic [ElapsedW-1:0] ElapsedMax = '1;
  localparam logic [ElapsedW-1:0] WindowHighMax = ElapsedMax - 1'b1;
  localparam logic [ElapsedW-1:0] ElapsedAfterAnchor = ElapsedW'(1);
  localparam logic [PhaseW:0] PhaseWrap = (PhaseW + 1)'(CyclesPerPeriod);

  typedef logic [ElapsedW-1:0] elapsed_t;

  typedef enum logic [1:0] {
    StateAcquire  = 2'd0,
    StateTrack    = 2'd1,
    StateHoldover = 2'd2
  } state_e;

  elapsed_t period_q;
  elapsed_t window_q;
  logic [7:0] miss_limit_less_q;
  logic [ElapsedW:0] window_sum_q;
  logic [ElapsedW:0] window_diff_q;
  elapsed_t period_less_two_q;
  elapsed_t period_half_q;
  elapsed_t window_low_q;
  elapsed_t window_high_q;

  state_e state_q;
  state_e state_d;
  elapsed_t elapsed_q;
  elapsed_t elapsed_d;
  elapsed_t elapsed_stand_in_q;
  elapsed_t closed_until_q;
  logic candidate_valid_q;
  elapsed_t candidate_elapsed_q;
  logic [7:0] misses_q;
  logic [CycleW-1:0] anchor_q;
  logic [HalfW-1:0] predicted_low_q;
  logic predicted_carry_q;
  logic [HalfW-1:0] predicted_high_q;
  logic [CycleW-1:0] predicted_q;

  logic edge_seen;
  logic elapsed_early;
  logic elapsed_late;
  logic elapsed_closed;
  logic candidate_fits;
  logic candidate_late;
  logic accept;
  logic stand_in;
  logic glitch;
  logic candidate_take;
  logic enter;
  logic late;

  logic event_valid_q;
  logic [CycleW-1:0] edge_stamp_q;
  logic [CycleW-1:0] event_stamp;
  logic [31:0] periods_q;
  logic [PhaseW-1:0] phases_q;
  logic [31:0] predicted_period_sum_q;
  logic [PhaseW:0] predicted_phase_sum_q;
  logic predicted_phase_wrap;
  logic [31:0] edge_period_q;
  logic [PhaseW-1:0] edge_phase_q;
  logic [31:0] anchor_period_q;
  logic [PhaseW-1:0] anchor_phase_q;
  logic [31:0] predicted_period_q;
  logic [PhaseW-1:0] predicted_phase_q;
  logic [31:0] event_period;
  logic [PhaseW-1:0] event_phase;
  logic event_predicted_q;
  logic event_late_q;
  logic glitch_q;
  logic missed_q;
  logic holdover_enter_q;

  // settings
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
      window_q <= '0;
      miss_limit_less_q <= '0;
    end else begin
      period_q <= period_i;
      window_q <= window_i;
      miss_limit_less_q <= (miss_limit_i == '0) ? '0 : miss_limit_i - 1'b1;
    end
  end

  // window bounds
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      window_sum_q <= '0;
      window_diff_q <= '0;
      period_less_two_q <= '0;
      period_half_q <= '0;
    end else begin
      window_sum_q <= {1'b0, period_q} + {1'b0, window_q};
      window_diff_q <= {1'b0, period_q} - {1'b0, window_q};
      period_less_two_q <= period_q - ElapsedW'(2);
      period_half_q <= period_q >> 1;
    end
  end

  // The high bound stops one short of the elapsed counter's ceiling, so a late slot is always seen.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      window_low_q  <= '0;
      window_high_q <= '0;
    end else begin
      window_low_q <= window_diff_q[ElapsedW] ? '0 : window_diff_q[ElapsedW-1:0];
      window_high_q <= (window_sum_q[ElapsedW] || (&window_sum_q[ElapsedW-1:0])) ?
          WindowHighMax : window_sum_q[ElapsedW-1:0];
    end
  end

  // slot decision
  // While held the tracker stays in acquisition and takes no edge.
  assign edge_seen = edge_valid_i && !hold_i;
  assign elapsed_early = elapsed_q < window_low_q;
  assign elapsed_late = elapsed_q > window_high_q;
  assign elapsed_closed = elapsed_q <= closed_until_q;
  assign candidate_fits = candidate_valid_q && (candidate_elapsed_q >= window_low_q) &&
      (candidate_elapsed_q <= window_high_q);
  assign candidate_late = candidate_elapsed_q > window_high_q;

  always_comb begin
    unique case (state_q)
      StateAcquire: accept = edge_seen;
      StateTrack: accept = edge_seen && !elapsed_early && !elapsed_late && !elapsed_closed;
      StateHoldover: accept = edge_seen && candidate_fits;
      default: accept = 1'b0;
    endcase
  end

  // A stand-in waits one slot when the next slot holds a rising edge, so that edge is judged first
  // and two pulse strobes never fall in adjacent cycles.
  assign stand_in = !accept && !hold_i && (state_q != StateAcquire) && elapsed_late && !edge_next_i;
  assign glitch = edge_seen && (state_q == StateTrack) && !accept;
  assign candidate_take = edge_seen && (state_q == StateHoldover) && !accept;
  assign enter = stand_in && (state_q == StateTrack) && (misses_q >= miss_limit_less_q);

  // A confirmation less than half a period after a stand-in belongs to the interval that the stand-in
  // already took, so it only moves the anchor and is reported to the servo as a late return.
  assign late = accept && (state_q == StateHoldover) && event_predicted_q &&
      (elapsed_q < period_half_q);

  always_comb begin
    state_d = state_q;
    if (hold_i) begin
      state_d = StateAcquire;
    end else if (accept) begin
      state_d = StateTrack;
    end else if (enter) begin
      state_d = StateHoldover;
    end else if ((state_q != StateTrack) && (state_q != StateHoldover)) begin
      state_d = StateAcquire;
    end
  end

  always_comb begin
    if (accept) begin
      elapsed_d = ElapsedAfterAnchor;
    end else if (stand_in) begin
      elapsed_d = elapsed_stand_in_q;
    end else if (&elapsed_q) begin
      elapsed_d = elapsed_q;
    end else begin
      elapsed_d = elapsed_q + 1'b1;
    end
  end

  // A stand-in sets the elapsed count back by P - 1. The value is formed one cycle ahead from the
  // previous count, which is always one less because a stand-in follows P or more plain increments.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_stand_in_q <= '0;
    end else begin
      elapsed_stand_in_q <= elapsed_q - period_less_two_q;
    end
  end

  // tracker state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StateAcquire;
      elapsed_q <= '0;
    end else begin
      state_q   <= state_d;
      elapsed_q <= elapsed_d;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_until_q <= '0;
    end else if (accept) begin
      closed_until_q <= (state_q == StateTrack) ? window_high_q - elapsed_q : '0;
    end else if (stand_in) begin
      closed_until_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      misses_q <= '0;
    end else if (accept) begin
      misses_q <= '0;
    end else if (stand_in && !(&misses_q)) begin
      misses_q <= misses_q + 1'b1;
    end
  end

  // holdover candidate
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
    end else if (candidate_take) begin
      candidate_valid_q <= 1'b1;
    end else if (accept || candidate_late || (state_q != StateHoldover)) begin
      candidate_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_elapsed_q <= '0;
    end else if (candidate_take) begin
      candidate_elapsed_q <= ElapsedAfterAnchor;
    end else if (!(&candidate_elapsed_q)) begin
      candidate_elapsed_q <= candidate_elapsed_q + 1'b1;
    end
  end

  // predicted pulse, anchor plus period in two halves
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      predicted_carry_q <= 1'b0;
      predicted_low_q   <= '0;
      predicted_high_q  <= '0;
    end else begin
      {predicted_carry_q, predicted_low_q} <= {1'b0, anchor_q[HalfW-1:0]} + {1'b0, period_q};
      predicted_high_q <= anchor_q[CycleW-1:HalfW];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      predicted_q <= '0;
    end else begin
      predicted_q <= {predicted_high_q + HalfW'(predicted_carry_q), predicted_low_q};
    end
  end

  // pulse event
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_late_q <= 1'b0;
      glitch_q <= 1'b0;
      missed_q <= 1'b0;
      holdover_enter_q <= 1'b0;
    end else begin
      event_valid_q <= accept || stand_in;
      event_late_q <= late;
      glitch_q <= glitch;
      missed_q <= stand_in;
      holdover_enter_q <= enter;
    end
  end

  // The stamp is selected after the decision register to keep the 64-bit multiplexer off the decision
  // path. The edge stamp is copied every cycle, and the predicted stamp only changes two cycles after the
  // anchor.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_stamp_q <= '0;
    end else begin
      edge_stamp_q <= edge_stamp_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_predicted_q <= 1'b0;
    end else if (accept || stand_in) begin
      event_predicted_q <= stand_in;
    end
  end

  assign event_stamp = event_predicted_q ? predicted_q : edge_stamp_q;
  assign event_period = event_predicted_q ? predicted_period_q : edge_period_q;
  assign event_phase = event_predicted_q ? predicted_phase_q : edge_phase_q;

  // slot of a stand-in in modulator periods, the spacing's phase carried into the period
  assign predicted_phase_wrap = predicted_phase_sum_q >= PhaseWrap;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      periods_q <= '0;
      phases_q <= '0;
      edge_period_q <= '0;
      edge_phase_q <= '0;
      predicted_period_sum_q <= '0;
      predicted_phase_sum_q <= '0;
      predicted_period_q <= '0;
      predicted_phase_q <= '0;
    end else begin
      periods_q <= periods_i;
      phases_q <= phases_i;
      edge_period_q <= edge_period_i;
      edge_phase_q <= edge_phase_i;
      predicted_period_sum_q <= anchor_period_q + periods_q;
      predicted_phase_sum_q <= {1'b0, anchor_phase_q} + {1'b0, phases_q};
      predicted_period_q <= predicted_period_sum_q + 32'(predicted_phase_wrap);
      predicted_phase_q <= predicted_phase_wrap ? PhaseW'(predicted_phase_sum_q - PhaseWrap) :
          predicted_phase_sum_q[PhaseW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_period_q <= '0;
      anchor_phase_q  <= '0;
    end else if (event_valid_q) begin
      anchor_period_q <= event_period;
      anchor_phase_q  <= event_phase;
    end
  end

  // anchor, one cycle after the decision
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_q <= '0;
    end else if (event_valid_q) begin
      anchor_q <= event_stamp;
    end
  end

  assign event_valid_o = event_valid_q && !event_late_q;
  assign late_valid_o = event_late_q;
  assign event_stamp_o = event_stamp;
  assign event_period_o = event_period;
  assign event_phase_o = event_phase;
  assign event_predicted_o = event_predicted_q;
  assign glitch_o = glitch_q;
  assign missed_o = missed_q;
  assign holdover_enter_o = holdover_enter_q;
  assign tracking_o = (state_q == StateTrack);
  assign holdover_o = (state_q == StateHoldover);

endmodule
