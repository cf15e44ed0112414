module btm_droop_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumStreams = 256
) (
    input logic                 clk,
    input logic                 rst_ni,
    input logic                 in_valid_i,
    input stream_sample_t       in_i,
    input logic                 in_ready_o,
    input logic                 out_valid_o,
    input stream_sample_t       out_o,
    input logic                 out_ready_i,
    input logic                 overrun_o,
    input logic                 clear_q,
    input logic                 valid_s3_q,
    input logic                 in_process,
    input logic                 sweep_write,
    input logic           [3:0] credit_used_q,
    input logic           [3:0] queue_count_q
);

  localparam int unsigned SweepBound = NumStreams + 2;

  // per stream since the clear: parity of the input count, generation of the last input
  logic pair_second_q[NumStreams];
  logic last_generation_q[NumStreams];
  logic seen_q[NumStreams];
  logic generation_mid_pair;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStreams; s++) seen_q[s] <= 1'b0;
    end else if (clear_q) begin
      for (int s = 0; s < NumStreams; s++) seen_q[s] <= 1'b0;
    end else if (in_process) begin
      seen_q[in_i.stream]            <= 1'b1;
      pair_second_q[in_i.stream]     <= seen_q[in_i.stream] ? !pair_second_q[in_i.stream] : 1'b1;
      last_generation_q[in_i.stream] <= in_i.generation;
    end
  end

  assign generation_mid_pair = in_process && seen_q[in_i.stream] && pair_second_q[in_i.stream] &&
      (in_i.generation != last_generation_q[in_i.stream]);

  int unsigned clear_cycles_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) clear_cycles_q <= 0;
    else if (clear_q) clear_cycles_q <= clear_cycles_q + 1;
    else clear_cycles_q <= 0;
  end

  // handshakes
  in_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("in_i changed or dropped while stalled");

  out_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("out_o changed or dropped while stalled");

  in_stream_range :
  assert property (@(posedge clk) disable iff (!rst_ni) in_valid_i |-> in_i.stream < NumStreams)
  else $error("input for stream %0d beyond NumStreams", in_i.stream);

  out_stream_range :
  assert property (@(posedge clk) disable iff (!rst_ni) out_valid_o |-> out_o.stream < NumStreams)
  else $error("output for stream %0d beyond NumStreams", out_o.stream);

  // the count from the clear pairs words (2i, 2i + 1) only while generations start on even words
  generation_on_pair_start :
  assert property (@(posedge clk) disable iff (!rst_ni) !generation_mid_pair)
  else $error("stream %0d changes generation on the second input of a pair", in_i.stream);

  // reset and clear
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_ni |-> !in_ready_o && !out_valid_o)
  else $error("port active in reset");

  ready_low_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_ni) clear_q |-> !in_ready_o)
  else $error("input accepted during the window clear");

  clear_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) clear_cycles_q <= SweepBound)
  else $error("window clear longer than %0d cycles", SweepBound);

  // ram port and queue
  one_ram_access :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(
      {in_process, valid_s3_q, sweep_write}
  ))
  else $error("window ram read and write in one cycle");

  no_overrun :
  assert property (@(posedge clk) disable iff (!rst_ni) !overrun_o)
  else $error("droop output queue overrun");

  queue_within_credit :
  assert property (@(posedge clk) disable iff (!rst_ni)
    queue_count_q <= credit_used_q && credit_used_q <= 4'd8)
  else $error("queue occupancy %0d beyond credit %0d", queue_count_q, credit_used_q);

endmodule

bind btm_droop btm_droop_chk #(.NumStreams(NumStreams)) u_btm_droop_chk (.*);
