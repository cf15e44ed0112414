module btm_modif_fv_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumStreams = 2
) (
    input logic                    clk,
    input logic                    rst_ni,
    input logic                    run_i,
    input logic                    consume_o,
    input logic                    read_active_o,
    input logic                    issue_valid_o,
    input logic      [StreamW-1:0] issue_stream_o,
    input logic                    word_valid_o,
    input mod_word_t               word_o,
    input logic                    word_ready_i
);

  localparam logic [StreamW-1:0] LastStream = StreamW'(NumStreams - 1);

  // issues of the current round, and whether the previous one was cut short by a stop
  logic [StreamW:0] round_issues_q;
  logic             round_open_q;
  logic             cut_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      round_issues_q <= '0;
      round_open_q   <= 1'b0;
      cut_q          <= 1'b0;
    end else begin
      if (!run_i && round_open_q) cut_q <= 1'b1;
      if (consume_o) begin
        round_issues_q <= '0;
        round_open_q   <= 1'b1;
        cut_q          <= 1'b0;
      end else if (issue_valid_o) begin
        round_issues_q <= round_issues_q + 1'b1;
        if (issue_stream_o == LastStream) round_open_q <= 1'b0;
      end
    end
  end

  // a round issues every stream once, in stream order, and ends before the next starts
  round_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      issue_valid_o |-> (StreamW + 1)'(issue_stream_o) == round_issues_q && read_active_o);

  round_complete :
  assert property (@(posedge clk) disable iff (!rst_ni)
      consume_o |-> !round_open_q || cut_q || !run_i);

  // words reach the sinc in stream order; after a stop the next round starts again at stream 0
  logic [StreamW-1:0] next_stream_q;
  logic               stop_seen_q;
  logic               take;

  assign take = word_valid_o && word_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      next_stream_q <= '0;
      stop_seen_q   <= 1'b0;
    end else begin
      if (take) begin
        next_stream_q <= (word_o.stream == LastStream) ? '0 : word_o.stream + 1'b1;
        if (run_i && word_o.stream == LastStream) stop_seen_q <= 1'b0;
      end
      if (!run_i) stop_seen_q <= 1'b1;
    end
  end

  word_stream_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      word_valid_o |-> word_o.stream == next_stream_q || (stop_seen_q && word_o.stream == '0));

endmodule

bind btm_modif_serial btm_modif_fv_chk #(
    .NumStreams(NumStreams)
) u_fv_chk (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .run_i         (run_i),
    .consume_o     (consume_o),
    .read_active_o (read_active_o),
    .issue_valid_o (issue_valid_o),
    .issue_stream_o(issue_stream_o),
    .word_valid_o  (word_valid_o),
    .word_o        (word_o),
    .word_ready_i  (word_ready_i)
);
