module btm_resampler_fv
  import btm_pkg::*;
  import btm_resampler_pkg::*;
#(
    parameter int unsigned NumChannels   = 1,
    parameter int unsigned NumModulators = 2,
    parameter int unsigned Rate          = 0
) (
    input logic                             clk,
    input logic                             rst_ni,
    input logic                             in_valid,
    input stream_sample_t                   in_sample,
    input logic                             token_valid,
    input grid_token_t                      token,
    input logic           [           31:0] start_period0,
    input logic           [           31:0] start_period1,
    input logic           [            1:0] gen_start,
    input logic           [GroupDelayW-1:0] gd_data,
    input logic signed    [      TrimW-1:0] trim_data,
    input logic           [            5:0] free_records,
    input logic                             out_ready
);

  localparam int unsigned NumStreams = NumChannels * NumModulators;
  localparam int unsigned StreamAddrW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned HistAddrW = StreamAddrW + RowW;
  localparam int unsigned IndexW = 8;
  localparam int unsigned StartW = 2;
  localparam int unsigned StreamSlots = 1 << StreamAddrW;

  cfg_t                         cfg_gen          [2];
  logic         [         31:0] gen_start_period [2];
  logic                         in_ready;
  logic                         token_ready;
  logic                         gd_rd_en;
  logic         [ ChannelW-1:0] gd_rd_channel;
  logic                         gd_rd_generation;
  logic                         trim_rd_en;
  logic         [ ChannelW-1:0] trim_rd_channel;
  logic         [TrimTickW-1:0] trim_rd_tick;
  logic                         out_valid;
  grid_sample_t                 out_sample;
  logic                         gen_done;
  logic                         overrun;

  always_comb begin
    cfg_gen[0] = '0;
    cfg_gen[1] = '0;
    cfg_gen[0].rate = RateW'(Rate);
    cfg_gen[1].rate = RateW'(Rate);
    cfg_gen[1].generation = 1'b1;
  end

  assign gen_start_period[0] = start_period0;
  assign gen_start_period[1] = start_period1;

  btm_resampler #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) u_dut (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .cfg_gen_i            (cfg_gen),
      .in_valid_i           (in_valid),
      .in_i                 (in_sample),
      .in_ready_o           (in_ready),
      .token_valid_i        (token_valid),
      .token_i              (token),
      .token_ready_o        (token_ready),
      .gen_start_period_i   (gen_start_period),
      .gen_start_i          (gen_start),
      .gd_rd_en_o           (gd_rd_en),
      .gd_rd_channel_o      (gd_rd_channel),
      .gd_rd_generation_o   (gd_rd_generation),
      .gd_rd_data_i         (gd_data),
      .trim_rd_en_o         (trim_rd_en),
      .trim_rd_channel_o    (trim_rd_channel),
      .trim_rd_tick_o       (trim_rd_tick),
      .trim_i               (trim_data),
      .coef_write_valid_i   (1'b0),
      .coef_write_i         ('0),
      .framer_free_records_i(free_records),
      .out_valid_o          (out_valid),
      .out_o                (out_sample),
      .out_ready_i          (out_ready),
      .gen_done_o           (gen_done),
      .overrun_o            (overrun)
  );

  // reset in the first cycle, free afterwards
  logic initialized_q = 1'b0;
  logic past_ok_q = 1'b0;
  logic past_ok;

  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
    past_ok_q     <= rst_ni;
  end

  assign past_ok = rst_ni && past_ok_q;

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  // inputs at most one in two cycles, streams in range, tokens held while stalled
  logic        [1:0] in_valid_q;
  logic        [1:0] in_generation_q;
  grid_token_t       token_q;
  logic              token_wait_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= '0;
      token_wait_q <= 1'b0;
    end else begin
      in_valid_q[0] <= in_valid;
      in_valid_q[1] <= in_valid_q[0];
      token_wait_q  <= token_valid && !token_ready;
    end
  end

  always_ff @(posedge clk) begin
    in_generation_q[0] <= in_sample.generation;
    in_generation_q[1] <= in_generation_q[0];
    token_q <= token;
  end

  env_in_spacing :
  assume property (@(posedge clk) !rst_ni || !(in_valid && in_valid_q[0]));

  env_in_stream :
  assume property (@(posedge clk) !in_valid || 32'(in_sample.stream) < NumStreams);

  env_token_held :
  assume property (@(posedge clk) !token_wait_q || (token_valid && token == token_q));

  // tokens started and not yet fully output, per generation
  logic                   start;
  logic                   start_generation;
  logic                   out_take;
  logic                   out_end;
  logic [1:0]             ended_q;
  logic [1:0][       1:0] in_flight_q;
  logic [1:0][StartW-1:0] start_number_q;

  assign start = u_dut.start;
  assign start_generation = u_dut.token_q.generation;
  assign out_take = out_valid && out_ready;
  assign out_end = out_take && (32'(out_sample.stream) == NumStreams - 1);

  for (genvar g = 0; g < 2; g++) begin : g_generation
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        ended_q[g]        <= 1'b1;
        in_flight_q[g]    <= '0;
        start_number_q[g] <= '0;
      end else begin
        if (gen_start[g]) ended_q[g] <= 1'b0;
        else if (start && start_generation == 1'(g) && u_dut.token_q.last) ended_q[g] <= 1'b1;
        in_flight_q[g] <= in_flight_q[g] + 2'(start && start_generation == 1'(g)) -
            2'(out_end && out_sample.generation == 1'(g));
        if (gen_start[g]) start_number_q[g] <= start_number_q[g] + 1'b1;
      end
    end

    // A start follows reset or the output of the last token of the previous start of its
    // generation, as the local switch waits for gen_done, and never comes within two cycles
    // after an input of its own generation.
    env_start_after_end :
    assume property (@(posedge clk) !gen_start[g] || (rst_ni && ended_q == 2'b11 &&
        in_flight_q == '0 && !(in_valid_q[0] && in_generation_q[0] == 1'(g)) &&
        !(in_valid_q[1] && in_generation_q[1] == 1'(g))));
  end

  env_start_one :
  assume property (@(posedge clk) gen_start != 2'b11);

  // A stream moves to the other generation only once that generation has started after its
  // own, because the halfband delivers each stream's inputs in order and a start follows the
  // end of the previous one.
  logic                   last_started_q;
  logic [StreamSlots-1:0] stream_seen_q;
  logic [StreamSlots-1:0] stream_generation_q;
  logic [StreamAddrW-1:0] in_stream;

  assign in_stream = StreamAddrW'(in_sample.stream);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_started_q <= 1'b0;
      stream_seen_q  <= '0;
    end else begin
      if (gen_start[0]) last_started_q <= 1'b0;
      if (gen_start[1]) last_started_q <= 1'b1;
      if (in_valid) begin
        stream_seen_q[in_stream] <= 1'b1;
        stream_generation_q[in_stream] <= in_sample.generation;
      end
    end
  end

  env_in_order :
  assume property (@(posedge clk) !rst_ni || !in_valid || !stream_seen_q[in_stream] ||
      stream_generation_q[in_stream] == in_sample.generation ||
      last_started_q == in_sample.generation);

  // issue: every stream of a started token once, in order
  logic                   issue_first;
  logic                   issue_open_q;
  logic [StreamAddrW-1:0] issue_next_q;
  logic [            2:0] results_owed_q;
  logic [StreamAddrW-1:0] result_next_q;
  logic [StreamAddrW-1:0] out_next_q;

  assign issue_first = u_dut.issue && (u_dut.issue_tap_q == '0);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_open_q   <= 1'b0;
      issue_next_q   <= '0;
      results_owed_q <= '0;
      result_next_q  <= '0;
      out_next_q     <= '0;
    end else begin
      if (start) begin
        issue_open_q <= 1'b1;
        issue_next_q <= '0;
      end else if (issue_first) begin
        issue_next_q <= issue_next_q + 1'b1;
        if (32'(u_dut.issue_stream_q) == NumStreams - 1) issue_open_q <= 1'b0;
      end
      results_owed_q <= results_owed_q + 3'(issue_first) - 3'(u_dut.mac_valid);
      if (u_dut.mac_valid) begin
        result_next_q <= (32'(result_next_q) == NumStreams - 1) ? '0 : result_next_q + 1'b1;
      end
      if (out_take) begin
        out_next_q <= (32'(out_next_q) == NumStreams - 1) ? '0 : out_next_q + 1'b1;
      end
    end
  end

  issue_once :
  assert property (@(posedge clk) !rst_ni || !issue_first ||
      (issue_open_q && u_dut.issue_stream_q == issue_next_q));

  issue_complete :
  assert property (@(posedge clk) !rst_ni || !start || !issue_open_q);

  output_from_issue :
  assert property (@(posedge clk) !rst_ni || !u_dut.mac_valid ||
      (results_owed_q != '0 && u_dut.mac_stream == result_next_q));

  output_order :
  assert property (@(posedge clk) !rst_ni || !out_valid ||
      StreamAddrW'(out_sample.stream) == out_next_q);

  // window of every stream as the check pass computed it, per setup buffer
  logic                          position_valid;
  logic [  StreamAddrW-1:0]      position_stream;
  logic [       CountW-1:0]      position_n;
  logic [       CountW-1:0]      window_n_q      [2*StreamSlots];
  logic [       CountW-1:0]      window_count_q  [2*StreamSlots];
  logic                          window_mature_q [2*StreamSlots];
  logic [        RateW-1:0]      window_rate_q   [            2];
  logic [2*StreamSlots-1:0][1:0] since_check_q;

  assign position_valid  = u_dut.u_position.valid_q[9];
  assign position_stream = u_dut.u_position.ctrl_q[9].stream;
  assign position_n      = u_dut.u_position.n_index;

  // positions within the reach of the history, from 64 inputs before the start on
  env_position_near :
  assume property (@(posedge clk) !position_valid || position_n[CountW-1:6] == '0 ||
      position_n[CountW-Rate-1:6] == '1);

  // inputs written to a stream's count since the pass read it, saturating at 2
  logic                   count_write;
  logic [StreamAddrW-1:0] count_write_stream;
  logic                   grant;
  logic [StreamAddrW-1:0] grant_stream;

  assign count_write = u_dut.u_history.in_valid_s2_q;
  assign count_write_stream = u_dut.u_history.in_s2_q.stream;
  assign grant = u_dut.u_history.count_grant_o;
  assign grant_stream = u_dut.pass_stream_q;

  always_ff @(posedge clk) begin
    if (position_valid) begin
      window_n_q[{u_dut.pass_buffer_q, position_stream}] <= position_n;
      window_count_q[{u_dut.pass_buffer_q, position_stream}] <= u_dut.u_position.count_q[9];
      window_mature_q[{u_dut.pass_buffer_q, position_stream}] <= u_dut.u_position.mature_q[9];
      window_rate_q[u_dut.pass_buffer_q] <= u_dut.pass_rate_q;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    for (genvar s = 0; s < NumStreams; s++) begin : g_stream
      logic write_here;
      assign write_here = count_write && count_write_stream == StreamAddrW'(s);

      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          since_check_q[b*StreamSlots+s] <= 2'd2;
        end else if (grant && grant_stream == StreamAddrW'(s) && u_dut.pass_buffer_q == 1'(b)) begin
          since_check_q[b*StreamSlots+s] <= 2'(write_here);
        end else if (write_here && since_check_q[b*StreamSlots+s] != 2'd2) begin
          since_check_q[b*StreamSlots+s] <= since_check_q[b*StreamSlots+s] + 1'b1;
        end
      end
    end
  end

  // history slots: the input each holds, by index, generation and start
  typedef struct packed {
    logic [IndexW-1:0] index;
    logic              generation;
    logic [StartW-1:0] start;
  } slot_tag_t;

  slot_tag_t                 tag_s3_q;
  slot_tag_t                 queued_q  [StreamSlots*HistoryDepth];
  slot_tag_t                 landed_q  [StreamSlots*HistoryDepth];
  logic      [HistAddrW-1:0] push_addr;
  logic      [    BankW-1:0] push_bank;

  always_ff @(posedge clk) begin
    if (count_write) begin
      tag_s3_q <= '{
          index: IndexW'(u_dut.u_history.index),
          generation: u_dut.u_history.in_s2_q.generation,
          start: start_number_q[u_dut.u_history.in_s2_q.generation]
      };
    end
  end

  assign push_addr = u_dut.u_history.write_s3_q.addr;
  assign push_bank = u_dut.u_history.write_bank_s3_q;

  always_ff @(posedge clk) begin
    if (u_dut.u_history.write_valid_s3_q) queued_q[{push_addr, push_bank}] <= tag_s3_q;
    for (int b = 0; b < HistoryBanks; b++) begin
      if (u_dut.u_history.fifo_pop[b]) begin
        landed_q[{
          u_dut.u_history.fifo_head[b].addr, BankW'(b)
        }] <= queued_q[{
          u_dut.u_history.fifo_head[b].addr, BankW'(b)
        }];
      end
    end
  end

  // a history write waits at most two cycles for its bank and is never dropped
  logic [1:0] bank_wait_q[HistoryBanks];

  for (genvar b = 0; b < HistoryBanks; b++) begin : g_bank
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) bank_wait_q[b] <= '0;
      else if (u_dut.u_history.fifo_valid[b] && !u_dut.u_history.fifo_pop[b])
        bank_wait_q[b] <= (bank_wait_q[b] == 2'd3) ? 2'd3 : bank_wait_q[b] + 1'b1;
      else bank_wait_q[b] <= '0;
    end

    history_write_wait :
    assert property (@(posedge clk) !rst_ni || bank_wait_q[b] <= 2'd2);
  end

  history_write_kept :
  assert property (@(posedge clk) !rst_ni || !u_dut.u_history.overrun_o);

  // tap reads of the datapath
  logic                          tap_read;
  logic        [StreamAddrW-1:0] tap_stream;
  logic        [       TapW-1:0] tap;
  logic                          tap_buffer;
  logic                          tap_used;
  logic                          tap_generation;
  logic        [      SlotW-1:0] tap_slot;
  logic        [     CountW-1:0] tap_n;
  logic        [     CountW-1:0] tap_count;
  logic                          tap_mature;
  logic        [      RateW-1:0] tap_rate;
  logic signed [       CountW:0] distance;
  logic signed [       CountW:0] age;
  logic signed [       CountW:0] limit;
  logic                          used_due;
  logic        [     CountW-1:0] index_due;
  slot_tag_t                     found;

  assign tap_read = u_dut.u_mac.valid_q[1];
  assign tap_stream = u_dut.u_mac.ctrl_q[1].stream;
  assign tap = u_dut.u_mac.tap_q[1];
  assign tap_buffer = u_dut.setup_buffer_s2_q;
  assign tap_slot = u_dut.u_mac.slot;
  assign tap_used = $signed({1'b0, tap}) <= $signed(u_dut.u_mac.setup.last_tap);
  assign tap_generation = u_dut.token_info_q[u_dut.u_mac.ctrl_q[1].token].generation;
  assign tap_n = window_n_q[{tap_buffer, tap_stream}];
  assign tap_count = window_count_q[{tap_buffer, tap_stream}];
  assign tap_mature = window_mature_q[{tap_buffer, tap_stream}];
  assign tap_rate = window_rate_q[tap_buffer];
  assign found = landed_q[{tap_stream, tap_slot}];

  // The input of tap t is n + 8 - t, and its age c - 1 - (n + 8 - t) is d + t with the distance
  // d = c - 9 - n taken modulo 2^(26 - r). It is held when its age is at most 30 and its index not
  // below 0, that is, its age below the count.
  always_comb begin
    logic [CountW-1:0] raw;
    raw = tap_count - tap_n - CountW'(9);
    distance = (CountW + 1)'(signed'(raw << tap_rate) >>> tap_rate);
    age = distance + (CountW + 1)'(tap);
    limit = (tap_mature || tap_count > CountW'(HeldAge)) ? (CountW + 1)'(HeldAge) :
        (CountW + 1)'(tap_count) - 1'b1;
    used_due = (distance >= 0) && (age <= limit);
    index_due = tap_n + CountW'(8) - CountW'(tap);
  end

  window_arrived :
  assert property (@(posedge clk) !rst_ni || !tap_read || distance >= 0);

  window_slot :
  assert property (@(posedge clk) !rst_ni || !tap_read || tap_slot == SlotW'(index_due));

  window_taps :
  assert property (@(posedge clk) !rst_ni || !tap_read || tap_used == used_due);

  // A used tap finds its own input of the token's generation and current start, provided the
  // stream has had at most one input since the check, which the input pacing guarantees.
  window_input :
  assert property (@(posedge clk) !rst_ni || !tap_read || !tap_used ||
      since_check_q[{tap_buffer, tap_stream}] > 2'd1 ||
      (found.index == index_due[IndexW-1:0] && found.generation == tap_generation &&
       found.start == start_number_q[tap_generation]));

  // reachability
  cover_used_tap :
  cover property (@(posedge clk) past_ok && tap_read && tap_used && tap != '0);

endmodule
