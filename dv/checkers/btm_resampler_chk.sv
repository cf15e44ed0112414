module btm_resampler_chk
  import btm_pkg::*;
  import btm_resampler_pkg::*;
#(
    parameter int unsigned NumStreams  = 256,
    parameter int unsigned StreamAddrW = 8,
    parameter int unsigned FlightW     = 3
) (
    input logic                              clk,
    input logic                              rst_ni,
    input logic                              alive_i,
    input logic                              in_valid_i,
    input logic                              in_ready_o,
    input stream_sample_t                    in_i,
    input logic                              token_valid_i,
    input logic                              token_ready_o,
    input grid_token_t                       token_i,
    input logic                              out_valid_o,
    input logic                              out_ready_i,
    input grid_sample_t                      out_o,
    input logic                              out_generation_end_i,
    input logic                              gen_done_o,
    input logic                              overrun_o,
    input logic                              start_i,
    input logic                              pass_arrived_i,
    input logic                              pass_incomplete_i,
    input logic           [   StreamAddrW:0] pass_results_i,
    input logic                              pass_buffer_i,
    input logic           [             5:0] framer_free_records_i,
    input logic                              result_valid_i,
    input logic           [ StreamAddrW-1:0] result_stream_i,
    input logic           [      CountW-1:0] result_count_i,
    input logic           [      CountW-1:0] result_distance_i,
    input logic                              count_write_i,
    input logic           [ StreamAddrW-1:0] count_write_stream_i,
    input logic           [      CountW-1:0] count_write_index_i,
    input logic                              tap_read_i,
    input logic           [ StreamAddrW-1:0] tap_stream_i,
    input logic           [        TapW-1:0] tap_i,
    input setup_t                            tap_setup_i,
    input logic                              tap_buffer_i,
    input logic           [HistoryBanks-1:0] bank_waiting_i,
    input logic                              coef_write_i,
    input logic                              coef_read_i,
    input logic           [     FlightW-1:0] out_count_i,
    input logic           [     FlightW-1:0] in_flight_i,
    input logic           [             1:0] gen_start_i,
    input logic                              token_last_i,
    input logic                              token_generation_i,
    input logic                              in_valid_s1_i,
    input logic                              in_generation_s1_i,
    input logic                              in_generation_s2_i,
    input logic                              count_grant_i,
    input logic           [ StreamAddrW-1:0] count_grant_stream_i,
    input count_t                            count_i,
    input logic                              issue_i,
    input logic           [        TapW-1:0] issue_tap_i,
    input logic           [ StreamAddrW-1:0] issue_stream_i,
    input logic                              mac_valid_i,
    input logic           [ StreamAddrW-1:0] mac_stream_i,
    input logic                              position_valid_i,
    input logic           [ StreamAddrW-1:0] position_stream_i,
    input logic           [      CountW-1:0] position_n_i,
    input logic           [      CountW-1:0] position_count_i,
    input logic                              position_mature_i,
    input logic           [       RateW-1:0] pass_rate_i,
    input logic           [       SlotW-1:0] tap_slot_i,
    input logic                              tap_generation_i
);

  int unsigned expected_stream_q;
  int unsigned bank_wait_q[HistoryBanks];
  logic [CountW-1:0] newest[2][NumStreams];
  logic [CountW-1:0] written[NumStreams][HistoryDepth];
  logic written_generation[NumStreams][HistoryDepth];
  logic [31:0] written_start[NumStreams][HistoryDepth];
  logic done_due_q;

  // generation starts as "Grid time" defines them, kept apart from the design's own flags
  logic [31:0] start_count_q[2];
  logic [1:0] closed_q;
  logic [1:0] armed_q;
  logic seen_q[NumStreams];
  logic generation_q[NumStreams];
  logic [31:0] start_q[NumStreams];
  logic [CountW-1:0] index_q[NumStreams];
  logic new_start;
  logic [CountW-1:0] index_due;
  logic grant_valid_q[2];
  logic [CountW-1:0] grant_count_q[2];
  logic grant_generation_q[2];

  // handshakes
  in_ready_alive :
  assert property (@(posedge clk) disable iff (!rst_ni) in_ready_o == alive_i)
  else $error("in_ready_o low outside reset");

  in_spacing :
  assert property (@(posedge clk) disable iff (!rst_ni) in_valid_i |=> !in_valid_i)
  else $error("inputs in consecutive cycles, beyond the halfband's rate");

  in_stream_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    in_valid_i |-> 32'(in_i.stream) < NumStreams)
  else $error("input stream %0d out of range", in_i.stream);

  token_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    token_valid_i && !token_ready_o |=> token_valid_i && $stable(
      token_i
  ))
  else $error("token changed or dropped while stalled");

  out_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("out_o changed or dropped while stalled");

  out_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(
      {out_valid_o, in_ready_o, token_ready_o, gen_done_o, overrun_o}
  ))
  else $error("control output unknown");

  no_overrun :
  assert property (@(posedge clk) disable iff (!rst_ni) !overrun_o)
  else $error("queue overrun");

  // outputs of a token in stream order
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_stream_q <= 0;
    end else if (out_valid_o && out_ready_i) begin
      expected_stream_q <= (expected_stream_q == NumStreams - 1) ? 0 : expected_stream_q + 1;
    end
  end

  out_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
    out_valid_o |-> 32'(out_o.stream) == expected_stream_q)
  else $error("output stream %0d, expected %0d", out_o.stream, expected_stream_q);

  // gen_done follows the last output of a token with last set
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) done_due_q <= 1'b0;
    else done_due_q <= out_valid_o && out_ready_i && out_generation_end_i;
  end

  gen_done_exact :
  assert property (@(posedge clk) disable iff (!rst_ni) gen_done_o == done_due_q)
  else $error("gen_done_o does not follow the generation's last output");

  // wait rule and pacing at the start of a token
  start_all_checked :
  assert property (@(posedge clk) disable iff (!rst_ni)
    start_i |-> pass_arrived_i && 32'(pass_results_i) == NumStreams)
  else $error("token started before every stream had input n + 8");

  start_paced :
  assert property (@(posedge clk) disable iff (!rst_ni)
    start_i && pass_incomplete_i |-> framer_free_records_i >= 6'(PaceRecords))
  else $error("incomplete token started with %0d free records", framer_free_records_i);

  // every output has its queue entry reserved
  out_reserved :
  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(out_count_i) + 32'(in_flight_i) <= OutFifoDepth)
  else $error("output queue over-reserved");

  // a bank write waits at most two cycles for its bank
  for (genvar b = 0; b < HistoryBanks; b++) begin : g_bank
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) bank_wait_q[b] <= 0;
      else if (bank_waiting_i[b]) bank_wait_q[b] <= bank_wait_q[b] + 1;
      else bank_wait_q[b] <= 0;
    end

    bank_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_ni) bank_wait_q[b] <= 2)
    else $error("bank %0d write waited %0d cycles", b, bank_wait_q[b]);
  end

  prototype_idle_on_write :
  assert property (@(posedge clk) disable iff (!rst_ni) !(coef_write_i && coef_read_i))
  else $error("prototype written while the datapath reads it");

  // input counts restart at every start strobe, and a generation opens with its first input after it
  for (genvar g = 0; g < 2; g++) begin : g_period
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        start_count_q[g] <= '0;
        closed_q[g] <= 1'b1;
        armed_q[g] <= 1'b0;
      end else if (gen_start_i[g]) begin
        start_count_q[g] <= start_count_q[g] + 1'b1;
        closed_q[g] <= 1'b1;
        armed_q[g] <= 1'b1;
      end else if (armed_q[g] && in_valid_i && in_ready_o && in_i.generation == 1'(g)) begin
        closed_q[g] <= 1'b0;
        armed_q[g]  <= 1'b0;
      end else if (start_i && token_last_i && token_generation_i == 1'(g)) begin
        closed_q[g] <= 1'b1;
      end
    end

    start_apart :
    assert property (@(posedge clk) disable iff (!rst_ni)
      gen_start_i[g] |-> !(in_valid_s1_i && in_generation_s1_i == 1'(g)) &&
          !(count_write_i && in_generation_s2_i == 1'(g)))
    else $error("start of generation %0d signalled within two cycles after its input", g);

    start_after_new_start :
    assert property (@(posedge clk) disable iff (!rst_ni)
      start_i && token_generation_i == 1'(g) |-> !closed_q[g])
    else $error("token of generation %0d started before the first input of its new start", g);
  end

  always_comb begin
    new_start = !seen_q[count_write_stream_i] ||
        generation_q[count_write_stream_i] != in_generation_s2_i ||
        start_q[count_write_stream_i] != start_count_q[in_generation_s2_i];
    index_due = new_start ? '0 : index_q[count_write_stream_i] + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '{default: 1'b0};
    end else if (count_write_i) begin
      seen_q[count_write_stream_i]       <= 1'b1;
      generation_q[count_write_stream_i] <= in_generation_s2_i;
      start_q[count_write_stream_i]      <= start_count_q[in_generation_s2_i];
      index_q[count_write_stream_i]      <= count_write_index_i;
    end
  end

  count_restart :
  assert property (@(posedge clk) disable iff (!rst_ni)
    count_write_i |-> count_write_index_i == index_due)
  else
    $error(
        "stream %0d input written as index %0d, expected %0d",
        count_write_stream_i,
        count_write_index_i,
        index_due
    );

  // the check pass sees the count of the stream's current start, or none
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= '{default: 1'b0};
    end else begin
      grant_valid_q[0] <= count_grant_i;
      grant_valid_q[1] <= grant_valid_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (count_grant_i) begin
      grant_count_q[0] <= '0;
      grant_generation_q[0] <= generation_q[count_grant_stream_i];
      if (seen_q[count_grant_stream_i] && start_q[count_grant_stream_i] ==
          start_count_q[generation_q[count_grant_stream_i]]) begin
        grant_count_q[0] <= index_q[count_grant_stream_i] + 1'b1;
      end
    end
    grant_count_q[1] <= grant_count_q[0];
    grant_generation_q[1] <= grant_generation_q[0];
  end

  count_of_current_start :
  assert property (@(posedge clk) disable iff (!rst_ni)
    grant_valid_q[1] |-> count_i.count == grant_count_q[1] &&
        (grant_count_q[1] == '0 || count_i.generation == grant_generation_q[1]))
  else $error("check pass read count %0d, expected %0d", count_i.count, grant_count_q[1]);

  // no history overrun: every tap read finds the input its check pass found
  always_ff @(posedge clk) begin
    if (rst_ni && result_valid_i) begin
      newest[pass_buffer_i][result_stream_i] <= result_count_i - result_distance_i - 1'b1;
    end
    if (rst_ni && count_write_i) begin
      written[count_write_stream_i][count_write_index_i[SlotW-1:0]] <= count_write_index_i;
      written_generation[count_write_stream_i][count_write_index_i[SlotW-1:0]] <=
          in_generation_s2_i;
      written_start[count_write_stream_i][count_write_index_i[SlotW-1:0]] <=
          start_count_q[in_generation_s2_i];
    end
  end

  always_ff @(posedge clk) begin
    logic [ SlotW-1:0] slot;
    logic [CountW-1:0] want;
    if (rst_ni && tap_read_i && ($signed({1'b0, tap_i}) <= $signed(tap_setup_i.last_tap))) begin
      slot = tap_setup_i.slot - SlotW'(tap_i);
      want = newest[tap_buffer_i][tap_stream_i] - CountW'(tap_i);
      // the pass compares indices modulo 2^(26 - r)
      tap_held :
      assert (written[tap_stream_i][slot][CountW-MaxRate-1:0] == want[CountW-MaxRate-1:0])
      else
        $error(
            "stream %0d tap %0d: history slot holds input %0d, the window needs %0d",
            tap_stream_i,
            tap_i,
            written[tap_stream_i][slot],
            want
        );
    end
  end

  // every stream of a started token is issued once, in order, and gives one output
  logic                          issue_first;
  logic                          issue_open_q;
  logic        [StreamAddrW-1:0] issue_next_q;
  int unsigned                   results_owed_q;
  int unsigned                   result_next_q;

  assign issue_first = issue_i && issue_tap_i == '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_open_q   <= 1'b0;
      issue_next_q   <= '0;
      results_owed_q <= 0;
      result_next_q  <= 0;
    end else begin
      if (start_i) begin
        issue_open_q <= 1'b1;
        issue_next_q <= '0;
      end else if (issue_first) begin
        issue_next_q <= issue_next_q + 1'b1;
        if (32'(issue_stream_i) == NumStreams - 1) issue_open_q <= 1'b0;
      end
      results_owed_q <= results_owed_q + 32'(issue_first) - 32'(mac_valid_i);
      if (mac_valid_i) result_next_q <= (result_next_q == NumStreams - 1) ? 0 : result_next_q + 1;
    end
  end

  issue_once :
  assert property (@(posedge clk) disable iff (!rst_ni)
    issue_first |-> issue_open_q && issue_stream_i == issue_next_q)
  else $error("stream %0d issued out of turn", issue_stream_i);

  issue_complete :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> !issue_open_q)
  else $error("token started before every stream of the previous one was issued");

  output_from_issue :
  assert property (@(posedge clk) disable iff (!rst_ni)
    mac_valid_i |-> results_owed_q != 0 && 32'(mac_stream_i) == result_next_q)
  else $error("output of stream %0d without its issue", mac_stream_i);

  // the window of each stream as its check pass computed it
  logic [CountW-1:0] window_n_q[2][NumStreams];
  logic [CountW-1:0] window_count_q[2][NumStreams];
  logic window_mature_q[2][NumStreams];
  logic [RateW-1:0] window_rate_q[2];

  always_ff @(posedge clk) begin
    if (rst_ni && position_valid_i) begin
      window_n_q[pass_buffer_i][position_stream_i] <= position_n_i;
      window_count_q[pass_buffer_i][position_stream_i] <= position_count_i;
      window_mature_q[pass_buffer_i][position_stream_i] <= position_mature_i;
      window_rate_q[pass_buffer_i] <= pass_rate_i;
    end
  end

  logic                     tap_used;
  logic signed [  CountW:0] window_distance;
  logic signed [  CountW:0] window_limit;
  logic                     window_used_due;
  logic        [CountW-1:0] window_index_due;

  // tap t reads input n + 8 - t, held when its age d + t is at most 30 and below the count
  always_comb begin
    logic [CountW-1:0] raw;
    logic [CountW-1:0] count;
    logic [ RateW-1:0] rate;
    count = window_count_q[tap_buffer_i][tap_stream_i];
    rate = window_rate_q[tap_buffer_i];
    raw = count - window_n_q[tap_buffer_i][tap_stream_i] - CountW'(9);
    window_distance = (CountW + 1)'(signed'(raw << rate) >>> rate);
    window_limit = (window_mature_q[tap_buffer_i][tap_stream_i] || count > CountW'(HeldAge)) ?
        (CountW + 1)'(HeldAge) : (CountW + 1)'(count) - 1'b1;
    window_used_due = window_distance >= 0 &&
        window_distance + $signed((CountW + 1)'(tap_i)) <= window_limit;
    window_index_due = window_n_q[tap_buffer_i][tap_stream_i] + CountW'(8) - CountW'(tap_i);
    tap_used = $signed({1'b0, tap_i}) <= $signed(tap_setup_i.last_tap);
  end

  window_arrived :
  assert property (@(posedge clk) disable iff (!rst_ni) tap_read_i |-> window_distance >= 0)
  else $error("stream %0d read before input n + 8 arrived", tap_stream_i);

  window_slot :
  assert property (@(posedge clk) disable iff (!rst_ni)
    tap_read_i |-> tap_slot_i == SlotW'(window_index_due))
  else $error("stream %0d tap %0d reads slot %0d", tap_stream_i, tap_i, tap_slot_i);

  window_taps :
  assert property (@(posedge clk) disable iff (!rst_ni) tap_read_i |-> tap_used == window_used_due)
  else
    $error(
        "stream %0d tap %0d used %0d, due %0d (d %0d, limit %0d, last tap %0d)",
        tap_stream_i,
        tap_i,
        tap_used,
        window_used_due,
        window_distance,
        window_limit,
        $signed(
            tap_setup_i.last_tap
        )
    );

  // A used tap finds its own input, of the token's generation and current start. The proof
  // states this for a stream with at most one input since its check, which the input pacing of
  // the benches always gives, so it is asserted here without that condition.
  window_input :
  assert property (@(posedge clk) disable iff (!rst_ni)
    tap_read_i && tap_used |->
        written[tap_stream_i][tap_slot_i][CountW-MaxRate-1:0] ==
            window_index_due[CountW-MaxRate-1:0] &&
        written_generation[tap_stream_i][tap_slot_i] == tap_generation_i &&
        written_start[tap_stream_i][tap_slot_i] == start_count_q[tap_generation_i])
  else $error("stream %0d tap %0d: slot %0d holds another input", tap_stream_i, tap_i, tap_slot_i);

  // a tick that consumes two inputs and one that consumes none, as at a rate change
  logic [CountW-1:0] consumed_n_q[NumStreams];
  logic consumed_seen_q[NumStreams];
  logic consumed_generation_q[NumStreams];
  logic [CountW-1:0] consumed;
  logic consumed_known;

  assign consumed = window_n_q[tap_buffer_i][tap_stream_i] - consumed_n_q[tap_stream_i];
  assign consumed_known = tap_read_i && tap_i == '0 && consumed_seen_q[tap_stream_i] &&
      consumed_generation_q[tap_stream_i] == tap_generation_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      consumed_seen_q <= '{default: 1'b0};
    end else if (tap_read_i && tap_i == '0) begin
      consumed_n_q[tap_stream_i] <= window_n_q[tap_buffer_i][tap_stream_i];
      consumed_seen_q[tap_stream_i] <= 1'b1;
      consumed_generation_q[tap_stream_i] <= tap_generation_i;
    end
  end

  cover_consume_two :
  cover property (@(posedge clk) disable iff (!rst_ni) consumed_known && consumed == CountW'(2));

  cover_consume_none :
  cover property (@(posedge clk) disable iff (!rst_ni) consumed_known && consumed == '0);

endmodule

bind btm_resampler btm_resampler_chk #(
    .NumStreams (NumStreams),
    .StreamAddrW(StreamAddrW),
    .FlightW    (FlightW)
) u_btm_resampler_chk (
    .clk                  (clk),
    .rst_ni               (rst_ni),
    .alive_i              (alive_q),
    .in_valid_i           (in_valid_i),
    .in_ready_o           (in_ready_o),
    .in_i                 (in_i),
    .token_valid_i        (token_valid_i),
    .token_ready_o        (token_ready_o),
    .token_i              (token_i),
    .out_valid_o          (out_valid_o),
    .out_ready_i          (out_ready_i),
    .out_o                (out_o),
    .out_generation_end_i (out_head.generation_end),
    .gen_done_o           (gen_done_o),
    .overrun_o            (overrun_o),
    .start_i              (start),
    .pass_arrived_i       (pass_arrived_q),
    .pass_incomplete_i    (pass_incomplete_q),
    .pass_results_i       (pass_results_q),
    .pass_buffer_i        (pass_buffer_q),
    .framer_free_records_i(framer_free_records_i),
    .result_valid_i       (u_position.valid_q[10]),
    .result_stream_i      (u_position.ctrl_q[10].stream),
    .result_count_i       (u_position.count_q[10]),
    .result_distance_i    (u_position.distance_s11_q),
    .count_write_i        (u_history.in_valid_s2_q),
    .count_write_stream_i (u_history.in_s2_q.stream),
    .count_write_index_i  (u_history.index),
    .tap_read_i           (u_mac.valid_q[1]),
    .tap_stream_i         (u_mac.ctrl_q[1].stream),
    .tap_i                (u_mac.tap_q[1]),
    .tap_setup_i          (u_mac.setup),
    .tap_buffer_i         (setup_buffer_s2_q),
    .bank_waiting_i       (u_history.fifo_valid & ~u_history.fifo_pop),
    .coef_write_i         (coef_write),
    .coef_read_i          (coef_read),
    .out_count_i          (out_count),
    .in_flight_i          (in_flight_q),
    .gen_start_i          (gen_start_i),
    .token_last_i         (token_q.last),
    .token_generation_i   (token_q.generation),
    .in_valid_s1_i        (u_history.in_valid_s1_q),
    .in_generation_s1_i   (u_history.in_s1_q.generation),
    .in_generation_s2_i   (u_history.in_s2_q.generation),
    .count_grant_i        (u_history.count_grant_o),
    .count_grant_stream_i (pass_stream_q),
    .count_i              (u_history.count_o),
    .issue_i              (issue),
    .issue_tap_i          (issue_tap_q),
    .issue_stream_i       (issue_stream_q),
    .mac_valid_i          (mac_valid),
    .mac_stream_i         (mac_stream),
    .position_valid_i     (u_position.valid_q[9]),
    .position_stream_i    (u_position.ctrl_q[9].stream),
    .position_n_i         (u_position.n_index),
    .position_count_i     (u_position.count_q[9]),
    .position_mature_i    (u_position.mature_q[9]),
    .pass_rate_i          (pass_rate_q),
    .tap_slot_i           (u_mac.slot),
    .tap_generation_i     (token_info_q[u_mac.ctrl_q[1].token].generation)
);
