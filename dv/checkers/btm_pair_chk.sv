module btm_pair_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels   = 128,
    parameter int unsigned NumModulators = 2,
    parameter int unsigned OutDepth      = 8,
    parameter int unsigned OutCountW     = 4
) (
    input logic                            clk,
    input logic                            rst_ni,
    input logic                            run_i,
    input logic                            in_valid_i,
    input logic                            in_ready_o,
    input grid_sample_t                    in_i,
    input logic                            out_valid_o,
    input logic                            out_ready_i,
    input channel_sample_t                 out_o,
    input logic            [OutCountW-1:0] out_count_i,
    input logic                            fallback_o,
    input logic                            overrun_o
);

  localparam int unsigned NumStreams = NumChannels * NumModulators;
  localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1;

  // longest ready-low stretch with the sink ready: the reciprocal after a crossfade
  // length change (35 cycles) or the clearing sweep, plus the turnaround and pipeline
  localparam int unsigned ReadyLowBound = ((NumChannels + 2 > 36) ? NumChannels + 2 : 36) + 8;

  logic                       take;
  logic        [ StreamW-1:0] stream_q;
  logic        [ChannelW-1:0] out_channel_q;
  int unsigned                ready_low_q;

  assign take = in_valid_i & in_ready_o & run_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q      <= '0;
      out_channel_q <= '0;
      ready_low_q   <= 0;
    end else begin
      if (!run_i) stream_q <= '0;
      else if (take) stream_q <= (32'(stream_q) == NumStreams - 1) ? '0 : stream_q + 1'b1;
      if (!run_i && !out_valid_o) out_channel_q <= '0;
      else if (out_valid_o && out_ready_i) begin
        out_channel_q <= (32'(out_channel_q) == NumChannels - 1) ? '0 : out_channel_q + 1'b1;
      end
      if (run_i && !in_ready_o && out_ready_i) ready_low_q <= ready_low_q + 1;
      else ready_low_q <= 0;
    end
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

  out_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(
      {in_ready_o, out_valid_o, fallback_o, overrun_o}
  ))
  else $error("control output unknown");

  // sampled between edges from the second cycle of a reset on
  logic in_reset_q;

  always @(negedge clk) begin
    if (!rst_ni && in_reset_q) begin
      no_ready_in_reset :
      assert (!in_ready_o && !out_valid_o)
      else $error("handshake active in reset");
    end
    in_reset_q <= !rst_ni;
  end

  // order: streams in, channels out
  in_order :
  assert property (@(posedge clk) disable iff (!rst_ni) take |-> in_i.stream == stream_q)
  else $error("stream %0d taken where %0d was due", in_i.stream, stream_q);

  out_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
    out_valid_o && out_ready_i |-> out_o.channel == out_channel_q)
  else $error("channel %0d sent where %0d was due", out_o.channel, out_channel_q);

  ready_low_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) ready_low_q <= ReadyLowBound)
  else $error("input ready low for %0d cycles", ready_low_q);

  no_overrun :
  assert property (@(posedge clk) disable iff (!rst_ni) !overrun_o && 32'(out_count_i) <= OutDepth)
  else $error("output queue overrun");

  if (NumModulators == 1) begin : g_one
    single_source :
    assert property (@(posedge clk) disable iff (!rst_ni)
      out_valid_o |-> out_o.pair.source == SourceA && !out_o.pair.pair_settling)
    else $error("single modulator output not marked as A alone");

    single_no_fallback :
    assert property (@(posedge clk) disable iff (!rst_ni) !fallback_o)
    else $error("fallback without a partner stream");
  end else begin : g_two
    logic [ NumChannels-1:0] pending_q;
    logic [ChannelAddrW-1:0] write_addr;

    // channels whose state is read and not yet written back
    assign write_addr = g_pair.u_combiner.state_ram_addr;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= '0;
      end else begin
        for (int c = 0; c < NumChannels; c++) begin
          if (!run_i) pending_q[c] <= 1'b0;
          else if (g_pair.u_combiner.state_rd_en && 32'(g_pair.u_combiner.state_rd_addr) == c)
            pending_q[c] <= 1'b1;
          else if (g_pair.u_combiner.state_write && 32'(write_addr) == c) pending_q[c] <= 1'b0;
        end
      end
    end

    state_no_hazard :
    assert property (@(posedge clk) disable iff (!rst_ni)
      g_pair.u_combiner.state_rd_en |-> !pending_q[g_pair.u_combiner.state_rd_addr])
    else $error("state of channel %0d read before its write-back", g_pair.u_combiner.state_rd_addr);

    state_port_free :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !(g_pair.u_combiner.state_rd_en && g_pair.u_combiner.state_defer_q))
    else $error("deferred state write met a read");

    state_reads_spaced :
    assert property (@(posedge clk) disable iff (!rst_ni)
      g_pair.u_combiner.state_rd_en |=> !g_pair.u_combiner.state_rd_en)
    else $error("state reads in consecutive cycles");

    no_take_in_sweep :
    assert property (@(posedge clk) disable iff (!rst_ni) g_pair.u_combiner.sweep_q |-> !take)
    else $error("sample taken during the clearing sweep");

    mix_in_range :
    assert property (@(posedge clk) disable iff (!rst_ni)
      g_pair.u_combiner.u_mix.c6_valid_q && g_pair.u_combiner.u_mix.c6_status_q.source == SourceCrossfade |->
      g_pair.u_combiner.u_mix.c6_mix[SampleW+1:SampleW-1] inside {3'b000, 3'b111})
    else $error("crossfade result out of range");

    credit_bound :
    assert property (@(posedge clk) disable iff (!rst_ni)
      32'(out_count_i) + 32'(g_pair.u_combiner.inflight) <= OutDepth)
    else $error("more outputs in flight than the output queue holds");

    cover_fallback :
    cover property (@(posedge clk) disable iff (!rst_ni) fallback_o);

    cover_crossfade :
    cover property (@(posedge clk) disable iff (!rst_ni)
      out_valid_o && out_ready_i && out_o.pair.source == SourceCrossfade);

    cover_deferred_write :
    cover property (@(posedge clk) disable iff (!rst_ni) g_pair.u_combiner.state_defer_q);
  end


  // source of each channel's previous output, for the crossfade and fallback cover points
  if (NumModulators == 2) begin : g_cover
    pair_source_e last_source_q[NumChannels];
    logic         out_take;
    pair_source_e last_source;

    assign out_take = out_valid_o && out_ready_i;
    assign last_source = last_source_q[out_channel_q];

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int c = 0; c < NumChannels; c++) last_source_q[c] <= SourceA;
      end else if (out_take) begin
        last_source_q[out_channel_q] <= out_o.pair.source;
      end
    end

    cover_crossfade_from_a :
    cover property (@(posedge clk) disable iff (!rst_ni)
      out_take && (out_o.pair.source == SourceCrossfade) && (last_source == SourceA));

    cover_crossfade_from_b :
    cover property (@(posedge clk) disable iff (!rst_ni)
      out_take && (out_o.pair.source == SourceCrossfade) && (last_source == SourceB));

    cover_average_to_a :
    cover property (@(posedge clk) disable iff (!rst_ni)
      out_take && (out_o.pair.source == SourceA) && (last_source == SourceAverage));

    cover_average_to_b :
    cover property (@(posedge clk) disable iff (!rst_ni)
      out_take && (out_o.pair.source == SourceB) && (last_source == SourceAverage));
  end
endmodule

bind btm_pair btm_pair_chk #(
    .NumChannels  (NumChannels),
    .NumModulators(NumModulators),
    .OutDepth     (OutDepth),
    .OutCountW    (OutCountW)
) u_btm_pair_chk (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .run_i      (run_q),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_i       (in_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_o      (out_o),
    .out_count_i(out_count),
    .fallback_o (fallback_o),
    .overrun_o  (overrun_o)
);
