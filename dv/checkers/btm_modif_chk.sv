module btm_modif_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumStreams = 2
) (
    input logic                       clk,
    input logic                       rst_ni,
    input logic      [    PhaseW-1:0] mod_phase_i,
    input logic                       mod_clk_a_o,
    input logic                       mod_clk_b_o,
    input logic      [    PhaseW-1:0] offset_b_q,
    input logic      [NumStreams-1:0] mod_rst_o,
    input logic                       word_valid_o,
    input mod_word_t                  word_o,
    input logic                       word_ready_i,
    input logic                       instability_o,
    input logic      [           7:0] instability_stream_o,
    input logic                       overrun_o,
    // serializer
    input logic                       serial_start,
    input logic                       serial_issue,
    input logic                       serial_push,
    input logic                       serial_pop,
    input logic                       serial_active_q,
    input logic                       serial_slot_q,
    input logic      [           2:0] serial_fill_q,
    input logic      [           2:0] serial_inflight_q,
    input logic                       serial_held_all,
    input logic      [           7:0] held_word_a,
    input logic      [           7:0] held_word_b,
    input logic                       held_generation_a,
    input logic                       held_generation_b,
    input logic                       run,
    input logic      [          27:0] start_word_q,
    input logic      [          31:0] gen_start_period_o  [2],
    // detector state RAM
    input logic                       detect_issue,
    input logic                       detect_write,
    input logic                       detect_clear
);

  localparam int unsigned CountW = 10;
  localparam logic [CountW-1:0] Half = CountW'(HalfPeriod);
  localparam logic [CountW-1:0] LongestLow = CountW'(HalfPeriod + CyclesPerPeriod - 1);

  bit expect_overrun;
  initial expect_overrun = $test$plusargs("modif_expect_overrun");

  // level lengths of the modulator clocks
  logic [CountW-1:0] a_high_q;
  logic [CountW-1:0] a_low_q;
  logic [CountW-1:0] b_high_q;
  logic [CountW-1:0] b_low_q;
  logic              a_risen_q;
  logic              b_risen_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      a_high_q  <= '0;
      a_low_q   <= '0;
      b_high_q  <= '0;
      b_low_q   <= '0;
      a_risen_q <= 1'b0;
      b_risen_q <= 1'b0;
    end else begin
      a_high_q <= mod_clk_a_o ? a_high_q + 1'b1 : '0;
      a_low_q  <= mod_clk_a_o ? '0 : a_low_q + 1'b1;
      b_high_q <= mod_clk_b_o ? b_high_q + 1'b1 : '0;
      b_low_q  <= mod_clk_b_o ? '0 : b_low_q + 1'b1;
      if (mod_clk_a_o) a_risen_q <= 1'b1;
      if (mod_clk_b_o) b_risen_q <= 1'b1;
    end
  end

  // modulator clocks
  clocks_low_in_reset :
  assert property (@(posedge clk) !rst_ni |-> (!mod_clk_a_o && !mod_clk_b_o && (mod_rst_o == '0)));

  outputs_idle_in_reset :
  assert property (@(posedge clk) !rst_ni |-> (!word_valid_o && !instability_o && !overrun_o));

  a_high_exact :
  assert property (@(posedge clk) disable iff (!rst_ni) $fell(mod_clk_a_o) |-> (a_high_q == Half));

  a_low_exact :
  assert property (@(posedge clk) disable iff (!rst_ni) ($rose(
      mod_clk_a_o
  ) && a_risen_q) |-> (a_low_q == Half));

  a_first_low :
  assert property (@(posedge clk) disable iff (!rst_ni) ($rose(
      mod_clk_a_o
  ) && !a_risen_q) |-> (a_low_q >= Half));

  a_rises_at_phase_zero :
  assert property (@(posedge clk) disable iff (!rst_ni) $rose(mod_clk_a_o) |-> (mod_phase_i == '0));

  b_high_exact :
  assert property (@(posedge clk) disable iff (!rst_ni) $fell(mod_clk_b_o) |-> (b_high_q == Half));

  b_low_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) ($rose(
      mod_clk_b_o
  ) && b_risen_q) |-> ((b_low_q >= Half) && (b_low_q <= LongestLow)));

  b_first_low :
  assert property (@(posedge clk) disable iff (!rst_ni) ($rose(
      mod_clk_b_o
  ) && !b_risen_q) |-> (b_low_q >= Half));

  b_rises_at_offset :
  assert property (@(posedge clk) disable iff (!rst_ni) $rose(
      mod_clk_b_o
  ) |-> (mod_phase_i == offset_b_q));

  // modulator resets change only at their stream's visit
  logic [NumStreams-1:0] rst_last_q;
  logic [NumStreams-1:0] rst_change;
  logic [NumStreams-1:0] rst_visit;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) rst_last_q <= '0;
    else rst_last_q <= mod_rst_o;
  end

  assign rst_change = mod_rst_o ^ rst_last_q;
  assign rst_visit = ((mod_phase_i >= PhaseW'(5)) && (mod_phase_i < PhaseW'(NumStreams + 5))) ?
      (NumStreams'(1) << (mod_phase_i - PhaseW'(5))) : '0;

  reset_changes_at_visit :
  assert property (@(posedge clk) disable iff (!rst_ni) (rst_change & ~rst_visit) == '0);

  // words to the sinc
  word_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (word_valid_o && !word_ready_i) |=> (word_valid_o && $stable(
      word_o
  )));

  word_stream_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    word_valid_o |-> ({1'b0, word_o.stream} < 9'(NumStreams)));

  instability_stream_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    instability_o |-> ({1'b0, instability_stream_o} < 9'(NumStreams)));

  no_overrun :
  assert property (@(posedge clk) disable iff (!rst_ni || expect_overrun) !overrun_o);

  // serializer
  round_starts_when_both_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
    serial_start |-> (serial_held_all && !serial_active_q && (held_word_a == held_word_b)));

  issue_in_round_on_even_slot :
  assert property (@(posedge clk) disable iff (!rst_ni)
    serial_issue |-> (serial_active_q && !serial_slot_q));

  queue_within_credit :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (3'(serial_fill_q + serial_inflight_q) <= 3'd4) && (serial_inflight_q <= 3'd3));

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (serial_push && (serial_fill_q == 3'd4)) |-> serial_pop);

  // a generation starts on the same word in both groups
  round_generation_agrees :
  assert property (@(posedge clk) disable iff (!rst_ni)
    serial_start |-> (held_generation_a == held_generation_b));

  start_word_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni) run |-> (start_word_q[5:0] == '0));

  // rounds of one run carry consecutive word numbers from the start word, so the count of a
  // stream's words since the clear has the parity of the word index
  logic       round_seen_q;
  logic [7:0] round_word_q;
  logic       round_generation_q;
  logic       round_first;
  logic       round_new_generation;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      round_seen_q       <= 1'b0;
      round_word_q       <= '0;
      round_generation_q <= 1'b0;
    end else if (!run) begin
      round_seen_q <= 1'b0;
    end else if (serial_start) begin
      round_seen_q       <= 1'b1;
      round_word_q       <= held_word_a;
      round_generation_q <= held_generation_a;
    end
  end

  assign round_first = !round_seen_q;
  assign round_new_generation = round_first || (held_generation_a != round_generation_q);

  first_round_is_start_word :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (serial_start && round_first) |-> (held_word_a == start_word_q[7:0]));

  rounds_consecutive :
  assert property (@(posedge clk) disable iff (!rst_ni || expect_overrun)
    (serial_start && !round_first) |-> (held_word_a == round_word_q + 8'd1));

  start_period_of_generation :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (serial_start && round_new_generation) |->
      (gen_start_period_o[held_generation_a][11:0] == {held_word_a, 4'd0}));

  // the detector's single-port state RAM never sees a read and a write together
  state_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_ni)
    !(detect_issue && detect_write) && !(detect_clear && (detect_issue || detect_write)));

endmodule

bind btm_modif btm_modif_chk #(
    .NumStreams(NumStreams)
) u_modif_chk (
    .clk                 (clk),
    .rst_ni              (rst_ni),
    .mod_phase_i         (mod_phase_i),
    .mod_clk_a_o         (mod_clk_a_o),
    .mod_clk_b_o         (mod_clk_b_o),
    .offset_b_q          (u_clock_b.offset_q),
    .mod_rst_o           (mod_rst_o),
    .word_valid_o        (word_valid_o),
    .word_o              (word_o),
    .word_ready_i        (word_ready_i),
    .instability_o       (instability_o),
    .instability_stream_o(instability_stream_o),
    .overrun_o           (overrun_o),
    .serial_start        (u_serial.start),
    .serial_issue        (u_serial.issue),
    .serial_push         (u_serial.push),
    .serial_pop          (u_serial.pop),
    .serial_active_q     (u_serial.active_q),
    .serial_slot_q       (u_serial.slot_q),
    .serial_fill_q       (u_serial.fill_q),
    .serial_inflight_q   (u_serial.inflight_q),
    .serial_held_all     (&held),
    .held_word_a         (held_word[0]),
    .held_word_b         (held_word[NumModulators-1]),
    .held_generation_a   (held_generation[0]),
    .held_generation_b   (held_generation[NumModulators-1]),
    .run                 (run),
    .start_word_q        (start_word_q),
    .gen_start_period_o  (gen_start_period_o),
    .detect_issue        (u_detect.issue_valid_i),
    .detect_write        (u_detect.p5_valid_q && u_detect.run_i),
    .detect_clear        (u_detect.clear_i)
);
