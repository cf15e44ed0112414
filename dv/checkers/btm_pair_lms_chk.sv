module btm_pair_lms_chk
  import btm_pkg::*;
  import btm_pair_pkg::*;
#(
    parameter int unsigned NumChannels = 128
) (
    input logic                             clk,
    input logic                             rst_ni,
    input logic                             run_i,
    input logic                             start_i,
    input logic                             pair_valid_i,
    input logic        [      ChannelW-1:0] pair_channel_i,
    input logic                             busy_o,
    input logic                             sweep_o,
    input logic        [   NumChannels-1:0] converged_o,
    input logic signed [         GainW-1:0] gain_o,
    input logic                             trim_rd_en_i,
    input logic        [      ChannelW-1:0] trim_rd_channel_i,
    input logic        [     TrimTickW-1:0] trim_rd_tick_i,
    input logic signed [         TrimW-1:0] trim_o,
    input logic                             readout_rd_en_i,
    input logic        [      ChannelW-1:0] readout_rd_channel_i,
    input logic        [ReadoutSelectW-1:0] readout_rd_select_i,
    input logic        [      ReadoutW-1:0] readout_o
);

  localparam int unsigned Last = 15;
  localparam int unsigned TickW = TrimTickW - 1;
  localparam int unsigned BlockW = TrimTickW - PairBlockLog - 1;

  logic [NumChannels-1:0] pending_q;
  logic                   loop_written;
  logic [   ChannelW-1:0] loop_written_channel;

  // a channel is pending from its pair to its loop state write-back
  assign loop_written = u_loop_ram.en_i & u_loop_ram.we_i & ~sweep_o;
  assign loop_written_channel = ChannelW'(u_loop_ram.addr_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (start_i || sweep_o) begin
      pending_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (pair_valid_i && 32'(pair_channel_i) == c) pending_q[c] <= 1'b1;
        else if (loop_written && 32'(loop_written_channel) == c) pending_q[c] <= 1'b0;
      end
    end
  end

  pair_after_write_back :
  assert property (@(posedge clk) disable iff (!rst_ni) pair_valid_i |-> !pending_q[pair_channel_i])
  else $error("pair of channel %0d before its previous write-back", pair_channel_i);

  pairs_spaced :
  assert property (@(posedge clk) disable iff (!rst_ni) pair_valid_i |=> !pair_valid_i)
  else $error("pairs in consecutive cycles");

  no_pair_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_ni) sweep_o |-> !pair_valid_i)
  else $error("pair during the clearing sweep");

  busy_while_pending :
  assert property (@(posedge clk) disable iff (!rst_ni) (pending_q != '0) |-> busy_o)
  else $error("estimator idle with a write-back outstanding");

  // the last two stages of the estimator
  logic                         held_valid;
  logic                         held_flagged;
  logic                         held_energy_ok;
  logic                         held_slope_ok;
  logic signed [GainStateW-1:0] gain_before;
  logic signed [GainStateW-1:0] gain_after;
  logic signed [TrimStateW-1:0] trim_before;
  logic signed [TrimStateW-1:0] trim_after;
  logic                         converged_after;
  logic                         final_valid;
  logic signed [GainStateW-1:0] final_gain;
  logic                         hist_defer;
  logic                         loop_defer;
  logic                         loop_read;

  assign held_valid = btm_pair_lms.valid_q[Last-1];
  assign held_flagged = btm_pair_lms.pipe_q[Last-1].flagged;
  assign held_energy_ok = btm_pair_lms.pipe_q[Last-1].energy_ok;
  assign held_slope_ok = btm_pair_lms.pipe_q[Last-1].slope_ok;
  assign gain_before = btm_pair_lms.pipe_q[Last-1].loop.gain;
  assign trim_before = btm_pair_lms.pipe_q[Last-1].loop.trim;
  assign gain_after = btm_pair_lms.next[Last].loop.gain;
  assign trim_after = btm_pair_lms.next[Last].loop.trim;
  assign converged_after = btm_pair_lms.next[Last].loop.converged;
  assign final_valid = btm_pair_lms.valid_q[Last];
  assign final_gain = btm_pair_lms.pipe_q[Last].loop.gain;
  assign hist_defer = btm_pair_lms.hist_defer_q;
  assign loop_defer = btm_pair_lms.loop_defer_q;
  assign loop_read = btm_pair_lms.loop_read;

  // one port per state RAM: a deferred write never meets a read
  history_port_free :
  assert property (@(posedge clk) disable iff (!rst_ni) !(hist_defer && pair_valid_i))
  else $error("deferred history write met a read");

  loop_port_free :
  assert property (@(posedge clk) disable iff (!rst_ni) !(loop_defer && loop_read))
  else $error("deferred loop write met a read");

  // no update from a flagged pair, below the energy threshold or with a short history
  no_update_when_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
    held_valid && (held_flagged || !held_energy_ok) |->
      gain_after == gain_before && trim_after == trim_before)
  else $error("gain or trim moved without an update");

  no_trim_without_slope :
  assert property (@(posedge clk) disable iff (!rst_ni)
    held_valid && !held_slope_ok |-> trim_after == trim_before)
  else $error("trim moved below the slope threshold");

  flagged_not_converged :
  assert property (@(posedge clk) disable iff (!rst_ni)
    held_valid && held_flagged |-> !converged_after)
  else $error("flagged pair left the channel converged");

  gain_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    final_valid |-> final_gain >= GainMin && final_gain <= GainMax)
  else $error("gain outside its limits");

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown({busy_o, sweep_o, converged_o}))
  else $error("unknown control output");

  // read ports: data is known two cycles after a read outside the sweep
  gain_known :
  assert property (@(posedge clk) disable iff (!rst_ni)
    u_gain_ram.rd_en_i && !sweep_o |=> ##1 !$isunknown(
      gain_o
  ))
  else $error("unknown gain read");

  trim_known :
  assert property (@(posedge clk) disable iff (!rst_ni) trim_rd_en_i |=> ##1 !$isunknown(trim_o))
  else $error("unknown trim read");

  readout_known :
  assert property (@(posedge clk) disable iff (!rst_ni)
    u_readout_trim_ram.rd_en_i |=> ##1 !$isunknown(
      readout_o
  ))
  else $error("unknown readout");

  // channels written by the current clearing sweep; a start clears the state of every channel
  logic [NumChannels-1:0] swept_q;
  logic                   readout_unswept;
  logic [   ReadoutW-1:0] readout_start_value;
  logic [   ReadoutW-1:0] readout_start_q     [2];
  logic                   readout_unswept_q   [2];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q <= '0;
    end else if (start_i) begin
      swept_q <= '0;
    end else if (sweep_o && u_readout_gain_ram.wr_en_i) begin
      swept_q[u_readout_gain_ram.wr_addr_i] <= 1'b1;
    end
  end

  assign readout_unswept = readout_rd_en_i && 32'(readout_rd_channel_i) < NumChannels &&
      (start_i || !swept_q[readout_rd_channel_i]);

  // trim 0, gain one in Q2.22, status 0
  always_comb begin
    unique case (readout_rd_select_i)
      2'd1: readout_start_value = 32'h0040_0000;
      default: readout_start_value = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      readout_unswept_q[0] <= 1'b0;
      readout_unswept_q[1] <= 1'b0;
    end else begin
      readout_unswept_q[0] <= readout_unswept;
      readout_unswept_q[1] <= readout_unswept_q[0];
    end
    readout_start_q[0] <= readout_start_value;
    readout_start_q[1] <= readout_start_q[0];
  end

  readout_unswept_start :
  assert property (@(posedge clk) disable iff (!rst_ni)
    readout_unswept_q[1] |-> readout_o == readout_start_q[1])
  else
    $error(
        "readout of a channel not yet swept returned %08x, start value %08x",
        readout_o,
        readout_start_q[1]
    );

  cover_readout_unswept :
  cover property (@(posedge clk) disable iff (!rst_ni) readout_unswept && sweep_o);

  // ticks written back and blocks published per channel in the run
  logic [TrimTickW-1:0] done_q        [NumChannels];
  logic [TrimTickW-1:0] published_q   [NumChannels];
  logic                 final_write;
  logic [ ChannelW-1:0] final_channel;
  logic                 final_publish;
  logic [ ChannelW-1:0] read_channel;
  logic [    TickW-1:0] read_lead;
  logic [   BlockW-1:0] read_block;
  logic [   BlockW-1:0] read_behind;
  logic                 read_checked;

  assign final_write   = btm_pair_lms.loop_write_due & ~sweep_o;
  assign final_channel = ChannelW'(btm_pair_lms.pipe_q[Last].channel);
  assign final_publish = btm_pair_lms.pipe_q[Last].publish;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        done_q[c]      <= '0;
        published_q[c] <= '0;
      end
    end else if (start_i || sweep_o) begin
      for (int c = 0; c < NumChannels; c++) begin
        done_q[c]      <= '0;
        published_q[c] <= '0;
      end
    end else if (final_write) begin
      done_q[final_channel] <= done_q[final_channel] + 1'b1;
      if (final_publish) published_q[final_channel] <= published_q[final_channel] + 1'b1;
    end
  end

  assign read_channel = (32'(trim_rd_channel_i) < NumChannels) ? trim_rd_channel_i : '0;
  // the read's tick index wraps, so pair ticks and blocks compare in its range
  assign read_lead = TickW'(trim_rd_tick_i >> 1) - TickW'(done_q[read_channel]);
  assign read_block = BlockW'(trim_rd_tick_i >> (PairBlockLog + 1));
  assign read_behind = read_block - BlockW'(published_q[read_channel]);
  assign read_checked = trim_rd_en_i && run_i && !sweep_o && !start_i &&
      32'(trim_rd_channel_i) < NumChannels;

  // the resampler never runs more than a block ahead of the write-backs
  trim_lead_bound :
  assert property (@(posedge clk) disable iff (!rst_ni)
    read_checked |-> read_lead < TickW'(PairBlock))
  else
    $error(
        "trim read of channel %0d leads the estimator by %0d ticks",
        read_channel,
        $signed(
            read_lead
        )
    );

  // block b reads slot b mod 2, so block b - 2 must be published there and block b not yet
  trim_slot_current :
  assert property (@(posedge clk) disable iff (!rst_ni) read_checked |-> read_behind <= BlockW'(1))
  else
    $error(
        "trim read of channel %0d in block %0d with %0d blocks published",
        read_channel,
        read_block,
        published_q[read_channel]
    );

  cover_lead_block :
  cover property (@(posedge clk) disable iff (!rst_ni)
    read_checked && read_lead >= TickW'(PairBlock / 2));

  cover_update :
  cover property (@(posedge clk) disable iff (!rst_ni)
    final_valid && btm_pair_lms.pipe_q[Last].slope_ok);

  cover_deferred_loop_write :
  cover property (@(posedge clk) disable iff (!rst_ni) loop_defer);

  cover_converged :
  cover property (@(posedge clk) disable iff (!rst_ni) converged_o != '0);

  // publication by the count of write-backs, and the value a read returns two cycles later
  logic signed [    TrimW-1:0] pub_value_q    [NumChannels] [2];
  logic        [   BlockW-1:0] pub_block_q    [NumChannels] [2];
  logic                        pub_valid_q    [NumChannels] [2];
  logic                        block_end;
  logic                        slot_written;
  logic        [TrimTickW-1:0] final_done;
  logic signed [    TrimW-1:0] read_expected;
  logic                        read_held;
  logic signed [    TrimW-1:0] read_expected_q[          2];
  logic                        read_pending_q [          2];

  assign final_done = done_q[final_channel];
  assign block_end = final_write && (final_done[PairBlockLog-1:0] == '1);
  assign slot_written = !sweep_o && (btm_pair_lms.slot_write != 2'b00);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        pub_valid_q[c][0] <= 1'b0;
        pub_valid_q[c][1] <= 1'b0;
      end
    end else if (start_i || sweep_o) begin
      for (int c = 0; c < NumChannels; c++) begin
        pub_valid_q[c][0] <= 1'b0;
        pub_valid_q[c][1] <= 1'b0;
      end
    end else if (block_end) begin
      pub_value_q[final_channel][final_done[PairBlockLog]] <= btm_pair_lms.out_trim;
      pub_block_q[final_channel][final_done[PairBlockLog]] <= BlockW'(final_done >> PairBlockLog);
      pub_valid_q[final_channel][final_done[PairBlockLog]] <= 1'b1;
    end
  end

  // block numbers wrap with the tick index, so a written slot must hold block b - 2 modulo 2^11, and
  // only blocks 0 and 1 before the first publication read the cleared slot
  always_comb begin
    read_expected = '0;
    read_held = 1'b1;
    if (read_checked && pub_valid_q[read_channel][read_block[0]]) begin
      read_expected = pub_value_q[read_channel][read_block[0]];
      read_held = pub_block_q[read_channel][read_block[0]] == read_block - BlockW'(2);
    end else if (read_checked) begin
      read_held = read_block < BlockW'(2);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q[0] <= 1'b0;
      read_pending_q[1] <= 1'b0;
    end else begin
      read_pending_q[0] <= trim_rd_en_i && (read_checked || !run_i || sweep_o || start_i);
      read_pending_q[1] <= read_pending_q[0];
    end
    read_expected_q[0] <= read_expected;
    read_expected_q[1] <= read_expected_q[0];
  end

  trim_publish_block :
  assert property (@(posedge clk) disable iff (!rst_ni)
    slot_written == block_end && (!slot_written || (btm_pair_lms.slot_write[1] ==
      final_done[PairBlockLog] && btm_pair_lms.slot_write != 2'b11)))
  else $error("trim slot written away from the end of a block");

  trim_read_published :
  assert property (@(posedge clk) disable iff (!rst_ni) read_checked && read_lead <= TickW'(PairBlock)
    |-> read_held)
  else
    $error(
        "trim read of channel %0d in block %0d finds no value of block b - 2",
        read_channel,
        read_block
    );

  trim_read_value :
  assert property (@(posedge clk) disable iff (!rst_ni) read_pending_q[1] |-> trim_o == read_expected_q[1])
  else $error("trim read returned %0d, expected %0d", trim_o, read_expected_q[1]);

  cover_read_at_publish :
  cover property (@(posedge clk) disable iff (!rst_ni) read_checked && block_end &&
    read_channel == final_channel);

  cover_read_block2 :
  cover property (@(posedge clk) disable iff (!rst_ni) read_checked && read_block == BlockW'(2));

endmodule

bind btm_pair_lms btm_pair_lms_chk #(
    .NumChannels(NumChannels)
) u_btm_pair_lms_chk (
    .clk                 (clk),
    .rst_ni              (rst_ni),
    .run_i               (run_i),
    .start_i             (start_i),
    .pair_valid_i        (pair_valid_i),
    .pair_channel_i      (pair_channel_i),
    .busy_o              (busy_o),
    .sweep_o             (sweep_o),
    .converged_o         (converged_o),
    .gain_o              (gain_o),
    .trim_rd_en_i        (trim_rd_en_i),
    .trim_rd_channel_i   (trim_rd_channel_i),
    .trim_rd_tick_i      (trim_rd_tick_i),
    .trim_o              (trim_o),
    .readout_rd_en_i     (readout_rd_en_i),
    .readout_rd_channel_i(readout_rd_channel_i),
    .readout_rd_select_i (readout_rd_select_i),
    .readout_o           (readout_o)
);
