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

  // scheduling per stream: every output is owed, in order, with its input's generation, and none is
  // lost or late
  localparam int unsigned TagDepth = 16;
  localparam int unsigned Latency = 8;
  localparam int unsigned WaitBound = 5;
  localparam int unsigned StartBound = NumStreams + 5;

  logic            sched_take;
  logic            sched_give;
  logic            sched_run_q;
  int unsigned     sched_in_q       [NumStreams];
  int unsigned     sched_out_q      [NumStreams];
  logic            sched_tag_q      [NumStreams] [TagDepth];
  longint unsigned sched_time_q     [NumStreams] [TagDepth];
  longint unsigned sched_now_q;
  longint unsigned sched_hold_q;
  int unsigned     sched_owed_total;
  int unsigned     sched_quiet_q;
  int unsigned     sched_running_q;
  int unsigned     sched_wait_q;
  logic            sched_out_owed;
  logic            sched_out_tag;
  longint unsigned sched_out_time;

  always_comb begin
    sched_owed_total = 0;
    for (int s = 0; s < NumStreams; s++) sched_owed_total += sched_in_q[s] - sched_out_q[s];
  end

  assign sched_give = sample_valid_o && sample_ready_i;
  assign sched_take = word_valid_i && word_ready_o && cfg_i.run;
  assign sched_out_owed = sched_in_q[sample_o.stream] != sched_out_q[sample_o.stream];
  assign sched_out_tag = sched_tag_q[sample_o.stream][sched_out_q[sample_o.stream]%TagDepth];
  assign sched_out_time = sched_time_q[sample_o.stream][sched_out_q[sample_o.stream]%TagDepth];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStreams; s++) begin
        sched_in_q[s]  <= 0;
        sched_out_q[s] <= 0;
      end
      sched_run_q     <= 1'b0;
      sched_now_q     <= 0;
      sched_hold_q    <= 0;
      sched_quiet_q   <= 0;
      sched_running_q <= 0;
      sched_wait_q    <= 0;
    end else begin
      sched_run_q <= cfg_i.run;
      sched_now_q <= sched_now_q + 1;
      if (sample_valid_o && !sample_ready_i) sched_hold_q <= sched_now_q;
      if (sched_take) begin
        sched_in_q[word_i.stream] <= sched_in_q[word_i.stream] + 1;
        sched_tag_q[word_i.stream][sched_in_q[word_i.stream]%TagDepth] <= word_i.generation;
        sched_time_q[word_i.stream][sched_in_q[word_i.stream]%TagDepth] <= sched_now_q;
      end
      if (sched_give) sched_out_q[sample_o.stream] <= sched_out_q[sample_o.stream] + 1;
      if (sched_take || sched_give) sched_quiet_q <= 0;
      else sched_quiet_q <= sched_quiet_q + 1;
      if (cfg_i.run && !sched_run_q) sched_running_q <= 0;
      else sched_running_q <= sched_running_q + 1;
      if (word_valid_i && !word_ready_o && cfg_i.run && sched_run_q && sched_running_q > StartBound &&
          sched_owed_total < 7)
        sched_wait_q <= sched_wait_q + 1;
      else sched_wait_q <= 0;
    end
  end

  sched_owed :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sched_give |-> sched_out_owed && sample_o.generation == sched_out_tag)
  else $error("output of stream %0d not owed or out of order", sample_o.stream);

  sched_credit :
  assert property (@(posedge clk) disable iff (!rst_ni) sched_owed_total <= 8)
  else $error("%0d outputs owed", sched_owed_total);

  sched_none_lost :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sched_owed_total != 0 && sched_quiet_q > Latency |-> sample_valid_o)
  else $error("output owed but not offered");

  sched_latency :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sched_give && sched_hold_q + 2 * Latency < sched_out_time |->
      sched_now_q - sched_out_time <= Latency)
  else
    $error("output %0d cycles after its input with the output free", sched_now_q - sched_out_time);

  sched_wait :
  assert property (@(posedge clk) disable iff (!rst_ni) sched_wait_q <= WaitBound)
  else $error("input waited %0d cycles while running", sched_wait_q);

  cover_sched_full :
  cover property (@(posedge clk) disable iff (!rst_ni) sched_owed_total == 8 && word_valid_i && !word_ready_o);

  cover_sched_wait :
  cover property (@(posedge clk) disable iff (!rst_ni) sched_wait_q == WaitBound);

  cover_sched_stall :
  cover property (@(posedge clk) disable iff (!rst_ni) sample_valid_o && !sample_ready_i && sched_owed_total > 1);

endmodule

bind btm_sinc btm_sinc_chk #(.NumStreams(NumStreams)) u_btm_sinc_chk (.*);
