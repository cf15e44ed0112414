module btm_droop_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumStreams = 256
) (
    input logic                 clk,
    input logic                 rst_ni,
    input cfg_t                 cfg_i,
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

  // scheduling per stream: every output is owed, in order, with its input's generation, and none is
  // lost or late
  localparam int unsigned TagDepth = 16;
  localparam int unsigned Latency = 8;
  localparam int unsigned WaitBound = 3;
  localparam int unsigned StartBound = NumStreams + 3;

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
  logic            sched_phase_q    [NumStreams];
  logic            sched_input_take;

  always_comb begin
    sched_owed_total = 0;
    for (int s = 0; s < NumStreams; s++) sched_owed_total += sched_in_q[s] - sched_out_q[s];
  end

  assign sched_give = out_valid_o && out_ready_i;
  assign sched_input_take = in_valid_i && in_ready_o && cfg_i.run;
  assign sched_take = sched_input_take && sched_phase_q[in_i.stream];
  assign sched_out_owed = sched_in_q[out_o.stream] != sched_out_q[out_o.stream];
  assign sched_out_tag = sched_tag_q[out_o.stream][sched_out_q[out_o.stream]%TagDepth];
  assign sched_out_time = sched_time_q[out_o.stream][sched_out_q[out_o.stream]%TagDepth];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStreams; s++) begin
        sched_in_q[s] <= 0;
        sched_out_q[s] <= 0;
        sched_phase_q[s] <= 1'b0;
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
      if (out_valid_o && !out_ready_i) sched_hold_q <= sched_now_q;
      if (cfg_i.run && !sched_run_q) begin
        for (int s = 0; s < NumStreams; s++) sched_phase_q[s] <= 1'b0;
      end else if (sched_input_take) begin
        sched_phase_q[in_i.stream] <= !sched_phase_q[in_i.stream];
      end
      if (sched_take) begin
        sched_in_q[in_i.stream] <= sched_in_q[in_i.stream] + 1;
        sched_tag_q[in_i.stream][sched_in_q[in_i.stream]%TagDepth] <= in_i.generation;
        sched_time_q[in_i.stream][sched_in_q[in_i.stream]%TagDepth] <= sched_now_q;
      end
      if (sched_give) sched_out_q[out_o.stream] <= sched_out_q[out_o.stream] + 1;
      if (sched_input_take || sched_give) sched_quiet_q <= 0;
      else sched_quiet_q <= sched_quiet_q + 1;
      if (cfg_i.run && !sched_run_q) sched_running_q <= 0;
      else sched_running_q <= sched_running_q + 1;
      if (in_valid_i && !in_ready_o && cfg_i.run && sched_run_q && sched_running_q > StartBound &&
          sched_owed_total < 7)
        sched_wait_q <= sched_wait_q + 1;
      else sched_wait_q <= 0;
    end
  end

  sched_owed :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sched_give |-> sched_out_owed && out_o.generation == sched_out_tag)
  else $error("output of stream %0d not owed or out of order", out_o.stream);

  sched_credit :
  assert property (@(posedge clk) disable iff (!rst_ni) sched_owed_total <= 8)
  else $error("%0d outputs owed", sched_owed_total);

  sched_none_lost :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sched_owed_total != 0 && sched_quiet_q > Latency |-> out_valid_o)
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
  cover property (@(posedge clk) disable iff (!rst_ni) sched_owed_total == 8 && in_valid_i && !in_ready_o);

  cover_sched_wait :
  cover property (@(posedge clk) disable iff (!rst_ni) sched_wait_q == WaitBound);

  cover_sched_stall :
  cover property (@(posedge clk) disable iff (!rst_ni) out_valid_o && !out_ready_i && sched_owed_total > 1);

endmodule

bind btm_droop btm_droop_chk #(.NumStreams(NumStreams)) u_btm_droop_chk (.*);
