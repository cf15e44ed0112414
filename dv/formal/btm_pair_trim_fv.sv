module btm_pair_trim_fv
  import btm_pkg::*;
  import btm_pair_pkg::*;
#(
    parameter int unsigned NumChannels = 1
) (
    input logic                     clk,
    input logic                     rst_ni,
    input logic                     cfg_run,
    input lms_cfg_t                 lms_cfg,
    input logic                     pair_valid,
    input logic     [ ChannelW-1:0] pair_channel,
    input sample_t                  pair_a,
    input sample_t                  pair_b,
    input logic                     pair_a_bad,
    input logic                     pair_b_bad,
    input logic     [    RateW-1:0] pair_rate,
    input logic                     trim_rd_en,
    input logic     [ ChannelW-1:0] trim_rd_channel,
    input logic     [TrimTickW-1:0] trim_rd_tick
);

  localparam int unsigned ChannelIndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned TickW = TrimTickW - 1;
  localparam int unsigned BlockW = TrimTickW - PairBlockLog - 1;

  logic                          busy;
  logic                          sweep;
  logic        [NumChannels-1:0] converged;
  logic signed [      GainW-1:0] gain;
  logic signed [      TrimW-1:0] trim;
  logic        [   ReadoutW-1:0] readout;

  // run sampled one cycle earlier and its rising edge, as the pair unit drives the estimator
  logic                          run_q;
  logic                          start;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= cfg_run;
  end

  assign start = cfg_run && !run_q;

  btm_pair_lms #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .run_i               (run_q),
      .start_i             (start),
      .lms_cfg_i           (lms_cfg),
      .pair_valid_i        (pair_valid),
      .pair_channel_i      (pair_channel),
      .pair_a_i            (pair_a),
      .pair_b_i            (pair_b),
      .pair_a_bad_i        (pair_a_bad),
      .pair_b_bad_i        (pair_b_bad),
      .pair_rate_i         (pair_rate),
      .busy_o              (busy),
      .sweep_o             (sweep),
      .converged_o         (converged),
      .gain_rd_en_i        (1'b0),
      .gain_rd_channel_i   ('0),
      .gain_o              (gain),
      .trim_rd_en_i        (trim_rd_en),
      .trim_rd_channel_i   (trim_rd_channel),
      .trim_rd_tick_i      (trim_rd_tick),
      .trim_o              (trim),
      .readout_rd_en_i     (1'b0),
      .readout_rd_channel_i('0),
      .readout_rd_select_i ('0),
      .readout_o           (readout)
  );

  // reset in the first cycle, free afterwards
  logic initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  // RUN set from reset, so every run starts with the sweep of a reset
  env_running :
  assume property (@(posedge clk) cfg_run);

  // ticks written back per channel in the run, seen at the loop state write-back
  logic                     written;
  logic [ChannelIndexW-1:0] written_channel;
  logic [    TrimTickW-1:0] done_q          [NumChannels];
  logic [  NumChannels-1:0] pending_q;
  logic [ChannelIndexW-1:0] next_channel_q;
  logic                     pair_last;

  assign written = u_dut.loop_write_due && !sweep;
  assign written_channel = ChannelIndexW'(u_dut.pipe_q[15].channel);
  assign pair_last = 32'(next_channel_q) == NumChannels - 1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) done_q[c] <= '0;
      pending_q      <= '0;
      next_channel_q <= '0;
    end else if (start || sweep) begin
      for (int c = 0; c < NumChannels; c++) done_q[c] <= '0;
      pending_q      <= '0;
      next_channel_q <= '0;
    end else begin
      if (written) done_q[written_channel] <= done_q[written_channel] + 1'b1;
      for (int c = 0; c < NumChannels; c++) begin
        if (pair_valid && 32'(pair_channel) == c) pending_q[c] <= 1'b1;
        else if (written && 32'(written_channel) == c) pending_q[c] <= 1'b0;
      end
      if (pair_valid) next_channel_q <= pair_last ? '0 : next_channel_q + 1'b1;
    end
  end

  // pairs as the combiner gives them: while running, in channel order, spaced, and a channel's
  // next pair only after its write-back
  env_pair_rules :
  assume property (@(posedge clk) !pair_valid || (run_q && !start && !sweep &&
      pair_channel == ChannelW'(next_channel_q) && !pending_q[ChannelIndexW'(pair_channel)]));

  logic pair_valid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) pair_valid_q <= 1'b0;
    else pair_valid_q <= pair_valid;
  end

  env_pairs_spaced :
  assume property (@(posedge clk) !(pair_valid && pair_valid_q));

  // publication: the value written for each block by the harness's own count
  logic                            published;
  logic        [ChannelIndexW-1:0] published_channel;
  logic                            published_slot;
  logic                            block_end;
  logic        [    TrimTickW-1:0] written_done;
  logic signed [        TrimW-1:0] value_q           [NumChannels][2];
  logic        [       BlockW-1:0] value_block_q     [NumChannels][2];
  logic                            value_valid_q     [NumChannels][2];

  assign written_done = done_q[written_channel];
  assign block_end = written && (written_done[PairBlockLog-1:0] == '1);
  assign published = !sweep && (u_dut.slot_write != 2'b00);
  assign published_channel = ChannelIndexW'(u_dut.out_addr);
  assign published_slot = u_dut.slot_write[1];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        value_valid_q[c][0] <= 1'b0;
        value_valid_q[c][1] <= 1'b0;
      end
    end else if (start || sweep) begin
      for (int c = 0; c < NumChannels; c++) begin
        value_valid_q[c][0] <= 1'b0;
        value_valid_q[c][1] <= 1'b0;
      end
    end else if (block_end) begin
      value_q[written_channel][written_done[PairBlockLog]] <= u_dut.out_trim;
      value_block_q[written_channel][written_done[PairBlockLog]] <=
          BlockW'(written_done >> PairBlockLog);
      value_valid_q[written_channel][written_done[PairBlockLog]] <= 1'b1;
    end
  end

  // the trim is cut to a free value, except that the sweep writes the start value
  env_sweep_value :
  assume property (@(posedge clk) !sweep || u_dut.out_trim == '0);

  // a slot is written exactly at the write-back of a block's last tick, into the block's parity
  trim_publish_block :
  assert property (@(posedge clk) !rst_ni || (published == block_end &&
      (!published || (published_channel == written_channel &&
                      published_slot == written_done[PairBlockLog] &&
                      u_dut.slot_write != 2'b11))));

  // reads: the resampler leads the write-backs by 0 to K ticks while running
  logic [ChannelIndexW-1:0] read_channel;
  logic [        TickW-1:0] read_lead;
  logic [       BlockW-1:0] read_block;
  logic                     read_running;
  logic                     read_slot;

  assign read_channel = ChannelIndexW'(trim_rd_channel);
  assign read_lead = TickW'(trim_rd_tick >> 1) - TickW'(done_q[read_channel]);
  assign read_block = BlockW'(trim_rd_tick >> (PairBlockLog + 1));
  assign read_running = run_q && !sweep && !start;
  assign read_slot = read_block[0];

  env_read_channel :
  assume property (@(posedge clk) !trim_rd_en || 32'(trim_rd_channel) < NumChannels);

  env_read_lead :
  assume property (@(posedge clk) !(trim_rd_en && read_running) || read_lead <= TickW'(PairBlock));

  // the value expected two cycles after a read: zero outside a run, else what the block's slot holds,
  // which must be block b - 2, or the cleared slot in blocks 0 and 1
  logic signed [TrimW-1:0] expected;
  logic                    expected_held;
  logic signed [TrimW-1:0] expected_q;
  logic signed [TrimW-1:0] expected_2q;
  logic                    read_q;
  logic                    read_2q;

  always_comb begin
    expected = '0;
    expected_held = 1'b1;
    if (read_running) begin
      if (value_valid_q[read_channel][read_slot]) begin
        expected = value_q[read_channel][read_slot];
        expected_held = value_block_q[read_channel][read_slot] == read_block - BlockW'(2);
      end else begin
        expected_held = read_block < BlockW'(2);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      read_2q <= 1'b0;
    end else begin
      read_q  <= trim_rd_en;
      read_2q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    expected_q  <= expected;
    expected_2q <= expected_q;
  end

  trim_read_published :
  assert property (@(posedge clk) !rst_ni || !trim_rd_en || expected_held);

  trim_read_value :
  assert property (@(posedge clk) !rst_ni || !read_2q || trim == expected_2q);

  // reachability: a write-back and a read within a run; a block end needs 16 ticks of about 16
  // cycles each, beyond a cover trace
  cover_write_back :
  cover property (@(posedge clk) rst_ni && written && done_q[0] == TrimTickW'(1));

  cover_read_running :
  cover property (@(posedge clk) rst_ni && read_2q && trim_rd_en && read_running &&
      done_q[0] != '0);

  // invariants for the induction at one channel
  localparam int unsigned Stages = 15;

  logic        [       1:0] published_count_q;
  logic        [BlockW-1:0] done_block;
  logic                     done_parity;
  logic        [Stages-1:0] flight;
  logic                     flight_match;
  logic signed [ TrimW-1:0] slot0_value;
  logic signed [ TrimW-1:0] slot1_value;
  logic                     slot0_ok;
  logic                     slot1_ok;
  logic                     blocks_ok;
  logic                     clean;

  // blocks published since the start, saturating at two
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) published_count_q <= '0;
    else if (start || sweep) published_count_q <= '0;
    else if (block_end && published_count_q != 2'd2) published_count_q <= published_count_q + 1'b1;
  end

  assign done_block = BlockW'(done_q[0] >> PairBlockLog);
  assign done_parity = done_block[0];
  assign slot0_value = u_dut.g_slot[0].u_slot_ram.mem[0];
  assign slot1_value = u_dut.g_slot[1].u_slot_ram.mem[0];
  assign slot0_ok = value_valid_q[0][0] ? slot0_value == value_q[0][0] : slot0_value == '0;
  assign slot1_ok = value_valid_q[0][1] ? slot1_value == value_q[0][1] : slot1_value == '0;

  // the one tick in flight is tick done_q of the run
  always_comb begin
    flight_match = 1'b1;
    for (int k = 1; k <= Stages; k++) begin
      flight[k-1] = u_dut.valid_q[k];
      if (u_dut.valid_q[k] && (u_dut.pipe_q[k].publish != (done_q[0][PairBlockLog-1:0] == '1) ||
                               u_dut.pipe_q[k].slot != done_q[0][PairBlockLog] ||
                               u_dut.pipe_q[k].channel != '0))
        flight_match = 1'b0;
    end
  end

  // the slot of the last block finished holds it after one publication, the other slot the block
  // before after two
  always_comb begin
    blocks_ok = published_count_q != 2'd3;
    if (value_valid_q[0][!done_parity] != (published_count_q != 2'd0)) blocks_ok = 1'b0;
    if (value_valid_q[0][done_parity] != (published_count_q == 2'd2)) blocks_ok = 1'b0;
    if (value_valid_q[0][!done_parity] && value_block_q[0][!done_parity] != done_block - BlockW'(1))
      blocks_ok = 1'b0;
    if (value_valid_q[0][done_parity] && value_block_q[0][done_parity] != done_block - BlockW'(2))
      blocks_ok = 1'b0;
    if (published_count_q == 2'd0 && done_q[0] >= TrimTickW'(PairBlock)) blocks_ok = 1'b0;
    if (published_count_q == 2'd1 &&
        (done_q[0] < TrimTickW'(PairBlock) || done_q[0] >= TrimTickW'(2 * PairBlock)))
      blocks_ok = 1'b0;
  end

  // the state of reset, which a start restores
  assign clean = u_dut.sweep_addr_q == '0 && flight == '0 && pending_q == '0 && done_q[0] == '0 &&
      u_dut.block_tick_q == '0 && !value_valid_q[0][0] && !value_valid_q[0][1] &&
      published_count_q == '0;

  lemma_clean :
  assert property (@(posedge clk) NumChannels != 1 || !rst_ni || ((run_q || sweep) &&
      (!sweep || clean)));

  lemma_flight_one :
  assert property (@(posedge clk) NumChannels != 1 || !rst_ni ||
      ((flight & (flight - 1'b1)) == '0 && pending_q[0] == (flight != '0)));

  lemma_flight_match :
  assert property (@(posedge clk) NumChannels != 1 || !rst_ni || (flight_match &&
      next_channel_q == '0));

  lemma_flight_tick :
  assert property (@(posedge clk) NumChannels != 1 || !rst_ni ||
      u_dut.block_tick_q == (PairBlockLog + 1)'(done_q[0] + TrimTickW'(pending_q[0])));

  lemma_slots :
  assert property (@(posedge clk) NumChannels != 1 || !rst_ni || sweep || (slot0_ok && slot1_ok));

  lemma_blocks :
  assert property (@(posedge clk) NumChannels != 1 || !rst_ni || blocks_ok);

endmodule
