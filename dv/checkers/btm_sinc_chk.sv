module btm_sinc_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumStreams = 256
) (
    input logic                 clk,
    input logic                 rst_ni,
    input cfg_t                 cfg_i,
    input logic                 word_valid_i,
    input mod_word_t            word_i,
    input logic                 word_ready_o,
    input logic                 sample_valid_o,
    input stream_sample_t       sample_o,
    input logic                 sample_ready_i,
    input logic                 overrun_o,
    input logic                 clear_q,
    input logic                 valid_s5_q,
    input logic                 word_process,
    input logic                 sweep_write,
    input logic           [3:0] credit_used_q,
    input logic           [3:0] queue_count_q
);

  localparam int unsigned SweepBound = NumStreams + 4;

  int unsigned clear_cycles_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) clear_cycles_q <= 0;
    else if (clear_q) clear_cycles_q <= clear_cycles_q + 1;
    else clear_cycles_q <= 0;
  end

  // handshakes
  word_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    word_valid_i && !word_ready_o |=> word_valid_i && $stable(
      word_i
  ))
  else $error("word_i changed or dropped while stalled");

  sample_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sample_valid_o && !sample_ready_i |=> sample_valid_o && $stable(
      sample_o
  ))
  else $error("sample_o changed or dropped while stalled");

  word_stream_range :
  assert property (@(posedge clk) disable iff (!rst_ni) word_valid_i |-> word_i.stream < NumStreams)
  else $error("word for stream %0d beyond NumStreams", word_i.stream);

  sample_stream_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sample_valid_o |-> sample_o.stream < NumStreams)
  else $error("sample for stream %0d beyond NumStreams", sample_o.stream);

  // reset and clear
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_ni |-> !word_ready_o && !sample_valid_o)
  else $error("port active in reset");

  ready_low_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_ni) clear_q |-> !word_ready_o)
  else $error("word accepted during the state clear");

  clear_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) clear_cycles_q <= SweepBound)
  else $error("state clear longer than %0d cycles", SweepBound);

  // ram port and queue
  one_ram_access :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(
      {word_process, valid_s5_q, sweep_write}
  ))
  else $error("state ram read and write in one cycle");

  no_overrun :
  assert property (@(posedge clk) disable iff (!rst_ni) !overrun_o)
  else $error("sinc output queue overrun");

  queue_within_credit :
  assert property (@(posedge clk) disable iff (!rst_ni)
    queue_count_q <= credit_used_q && credit_used_q <= 4'd8)
  else $error("queue occupancy %0d beyond credit %0d", queue_count_q, credit_used_q);

endmodule

bind btm_sinc btm_sinc_chk #(.NumStreams(NumStreams)) u_btm_sinc_chk (.*);
