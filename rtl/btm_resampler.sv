module btm_resampler
  import btm_pkg::*;
  import btm_resampler_pkg::*;
#(
    parameter int unsigned NumChannels   = 128,
    parameter int unsigned NumModulators = 2
) (
    input  logic                             clk,
    input  logic                             rst_ni,
    input  cfg_t                             cfg_gen_i            [2],
    input  logic                             in_valid_i,
    input  stream_sample_t                   in_i,
    output logic                             in_ready_o,
    input  logic                             token_valid_i,
    input  grid_token_t                      token_i,
    output logic                             token_ready_o,
    input  logic           [           31:0] gen_start_period_i   [2],
    input  logic           [            1:0] gen_start_i,
    output logic                             gd_rd_en_o,
    output logic           [   ChannelW-1:0] gd_rd_channel_o,
    output logic                             gd_rd_generation_o,
    input  logic           [GroupDelayW-1:0] gd_rd_data_i,
    output logic                             trim_rd_en_o,
    output logic           [   ChannelW-1:0] trim_rd_channel_o,
    output logic           [  TrimTickW-1:0] trim_rd_tick_o,
    input  logic signed    [      TrimW-1:0] trim_i,
    input  logic                             coef_write_valid_i,
    input  coef_write_t                      coef_write_i,
    input  logic           [            5:0] framer_free_records_i,
    output logic                             out_valid_o,
    output grid_sample_t                     out_o,
    input  logic                             out_ready_i,
    output logic                             gen_done_o,
    output logic                             overrun_o
);

  localparam int unsigned NumStreams = NumChannels * NumModulators;
  localparam int unsigned StreamAddrW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned HistAddrW = StreamAddrW + RowW;
  localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned PrologueCycles = 4;
  localparam int unsigned FlightW = $clog2(OutFifoDepth + 1);
  localparam logic [31:0] ChainHalfPeriod = 32'h8000_0000;

  typedef enum logic [2:0] {
    PassIdle     = 3'd0,
    PassPrologue = 3'd1,
    PassIssue    = 3'd2,
    PassDrain    = 3'd3,
    PassDone     = 3'd4
  } pass_e;

  typedef struct packed {
    logic      generation;
    logic      last;
    tick_tag_t tag;
  } token_info_t;

  typedef struct packed {
    grid_sample_t sample;
    logic                 generation_end;
  } out_entry_t;

  logic                             alive_q;

  // held token
  logic                             token_valid_q;
  grid_token_t                      token_q;
  logic          [       RateW-1:0] token_cfg_rate;
  logic          [      PhaseW-1:0] token_phase_offset;
  logic          [       RateW-1:0] token_rate;
  logic          [   TrimTickW-1:0] token_tick_q;
  logic          [   TrimTickW-1:0] started_tick_q;
  logic                             started_last_q;
  logic                             started_any_q;
  logic                             run_start;

  // check pass
  pass_e                            pass_q;
  logic          [             2:0] prologue_q;
  logic          [ StreamAddrW-1:0] pass_stream_q;
  logic          [ChannelAddrW-1:0] pass_channel_q;
  logic                             pass_modulator_q;
  logic          [   StreamAddrW:0] pass_results_q;
  logic                             pass_buffer_q;
  logic                             pass_arrived_q;
  logic                             pass_incomplete_q;
  logic          [       RateW-1:0] pass_rate_q;
  logic          [            31:0] pass_offset_q;
  logic          [            31:0] pass_period_q;
  logic          [            31:0] pass_chain_q;
  logic          [        PosW-1:0] pass_position_q;
  logic          [        PosW-1:0] offset_a_q;
  logic          [        PosW-1:0] offset_b_q;
  logic                             offset_borrow_q;
  logic                             pass_count_req;
  logic                             pass_grant;
  logic                             pass_issue_last;
  logic                             pace_ok;
  logic                             start;

  // position results
  logic                             result_valid;
  logic          [ StreamAddrW-1:0] result_stream;
  setup_t                           result;
  logic                             result_arrived;
  logic                             result_incomplete;

  // count port
  count_t                           count_data;

  // generation starts
  logic          [             1:0] closed_q;
  logic          [             1:0] armed_q;

  // issue
  logic                             issue_active_q;
  logic          [ StreamAddrW-1:0] issue_stream_q;
  logic          [        TapW-1:0] issue_tap_q;
  logic                             issue_buffer_q;
  logic                             issue_token_q;
  logic                             issue_next_token_q;
  token_info_t                      token_info_q       [2];
  logic                             issue;
  logic                             room;
  logic          [     FlightW-1:0] in_flight_q;

  // setup buffers
  setup_t                           setup_rdata        [2];
  logic                             setup_buffer_s1_q;
  logic                             setup_buffer_s2_q;

  // datapath
  logic                             hist_read;
  logic          [       BankW-1:0] hist_bank;
  logic          [   HistAddrW-1:0] hist_addr;
  entry_t                           hist_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic                             coef_read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             coef_write;
  logic                             mac_valid;
  logic          [ StreamAddrW-1:0] mac_stream;
  logic                             mac_token;
  sample_t                          mac_sample;
  sample_flags_t                    mac_flags;

  // output queue
  out_entry_t                       out_push_entry;
  out_entry_t                       out_head;
  logic          [     FlightW-1:0] out_count;
  logic                             out_overrun;
  logic                             hist_overrun;
  logic                             out_full;
  logic                             unused_observed;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // history writes are always accepted
  assign in_ready_o = alive_q;

  // token register
  assign token_ready_o = alive_q && !token_valid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
    end else if (token_valid_i && token_ready_o) begin
      token_valid_q <= 1'b1;
    end else if (start) begin
      token_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid_i && token_ready_o) token_q <= token_i;
  end

  // tick index within the run, for the pair trim. A new generation whose other
  // generation is stopped follows a stop, so it starts a new run.
  assign run_start = !started_any_q || (started_last_q && !cfg_gen_i[!token_i.generation].run);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      token_tick_q   <= '0;
      started_tick_q <= '0;
      started_last_q <= 1'b0;
      started_any_q  <= 1'b0;
    end else begin
      if (token_valid_i && token_ready_o) begin
        token_tick_q <= run_start ? '0 : started_tick_q + 1'b1;
      end
      if (start) begin
        started_tick_q <= token_tick_q;
        started_last_q <= token_q.last;
        started_any_q  <= 1'b1;
      end
    end
  end

  assign token_cfg_rate     = cfg_gen_i[token_q.generation].rate;
  assign token_phase_offset = cfg_gen_i[token_q.generation].phase_offset;
  assign token_rate         = (token_cfg_rate > RateW'(MaxRate)) ? RateW'(MaxRate) : token_cfg_rate;

  // check pass: prologue of per-token constants, one stream per cycle, drain, decision
  assign pass_count_req     = (pass_q == PassIssue);
  assign pass_issue_last    = pass_grant && (pass_stream_q == StreamAddrW'(NumStreams - 1));
  assign pace_ok            = !pass_incomplete_q || (framer_free_records_i >= 6'(PaceRecords));
  assign start              = (pass_q == PassDone) && pass_arrived_q && !issue_active_q && pace_ok;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q        <= PassIdle;
      pass_buffer_q <= 1'b0;
    end else begin
      unique case (pass_q)
        PassIdle:     if (token_valid_q) pass_q <= PassPrologue;
        PassPrologue: if (prologue_q == 3'(PrologueCycles - 1)) pass_q <= PassIssue;
        PassIssue:    if (pass_issue_last) pass_q <= PassDrain;
        PassDrain:    if (pass_results_q == (StreamAddrW + 1)'(NumStreams)) pass_q <= PassDone;
        PassDone: begin
          if (start) begin
            pass_q        <= PassIdle;
            pass_buffer_q <= !pass_buffer_q;
          end else if (!pass_arrived_q || !pace_ok) begin
            pass_q <= PassPrologue;
          end
        end
        default:      pass_q <= PassIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pass_q != PassPrologue) prologue_q <= '0;
    else prologue_q <= prologue_q + 1'b1;
  end

  // Tbase = P0 2^32 + ChainOffset(r), whose high word is P0 + 1 - 512 x 2^r and low word 2^31.
  // P0 comes from across the block, so it is registered before any arithmetic, and the high word
  // of position - Tbase is formed in one sum as position + ~P0 + 512 x 2^r - borrow.
  always_ff @(posedge clk) begin
    logic [32:0] low;
    if (pass_q == PassPrologue) begin
      unique case (prologue_q)
        3'd0: begin
          pass_rate_q <= token_rate;
          pass_offset_q <= 32'(token_phase_offset) * PhaseToFrac;
          pass_period_q <= gen_start_period_i[token_q.generation];
          pass_chain_q <= (32'd512 << token_rate) - 32'(!token_q.position[31]);
          pass_position_q <= token_q.position;
        end
        3'd1: begin
          offset_a_q[31:0]  <= pass_position_q[31:0] ^ ChainHalfPeriod;
          offset_a_q[63:32] <= pass_position_q[63:32] + ~pass_period_q + pass_chain_q;
        end
        3'd2: begin
          low = {1'b0, offset_a_q[31:0]} - {1'b0, pass_offset_q};
          offset_b_q[31:0] <= low[31:0];
          offset_borrow_q  <= low[32];
        end
        default: begin
          offset_b_q[63:32] <= offset_a_q[63:32] - 32'(offset_borrow_q);
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pass_q == PassPrologue) begin
      pass_stream_q    <= '0;
      pass_channel_q   <= '0;
      pass_modulator_q <= 1'b0;
    end else if (pass_grant) begin
      pass_stream_q <= pass_stream_q + 1'b1;
      if (NumModulators == 1 || pass_modulator_q) begin
        pass_modulator_q <= 1'b0;
        pass_channel_q   <= pass_channel_q + 1'b1;
      end else begin
        pass_modulator_q <= 1'b1;
      end
    end
  end

  // A generation is closed after reset, after its token with last has started and at its start
  // strobe. The strobe arms it, and it opens with its first input after the strobe. The start
  // period of the new start is reported before that input arrives, whereas it may still hold the
  // previous value at the strobe, so opening at the strobe could place tokens on a stale period.
  for (genvar g = 0; g < 2; g++) begin : g_closed
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        closed_q[g] <= 1'b1;
        armed_q[g]  <= 1'b0;
      end else if (gen_start_i[g]) begin
        closed_q[g] <= 1'b1;
        armed_q[g]  <= 1'b1;
      end else if (armed_q[g] && in_valid_i && in_ready_o && in_i.generation == 1'(g)) begin
        closed_q[g] <= 1'b0;
        armed_q[g]  <= 1'b0;
      end else if (start && token_q.last && token_q.generation == 1'(g)) begin
        closed_q[g] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_q == PassPrologue) begin
      pass_results_q    <= '0;
      pass_arrived_q    <= !closed_q[token_q.generation];
      pass_incomplete_q <= 1'b0;
    end else if (result_valid) begin
      pass_results_q    <= pass_results_q + 1'b1;
      pass_arrived_q    <= pass_arrived_q && result_arrived;
      pass_incomplete_q <= pass_incomplete_q || result_incomplete;
    end
  end

  assign gd_rd_en_o         = pass_grant;
  assign gd_rd_channel_o    = ChannelW'(pass_channel_q);
  assign gd_rd_generation_o = token_q.generation;
  assign trim_rd_en_o       = pass_grant;
  assign trim_rd_channel_o  = ChannelW'(pass_channel_q);
  assign trim_rd_tick_o     = token_tick_q;

  btm_resampler_history #(
      .NumStreams(NumStreams)
  ) u_history (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .in_valid_i    (in_valid_i && in_ready_o),
      .in_i          (in_i),
      .start_i       (gen_start_i),
      .count_req_i   (pass_count_req),
      .count_stream_i(pass_stream_q),
      .count_grant_o (pass_grant),
      .count_o       (count_data),
      .read_en_i     (hist_read),
      .read_bank_i   (hist_bank),
      .read_addr_i   (hist_addr),
      .read_data_o   (hist_data),
      .overrun_o     (hist_overrun)
  );

  btm_resampler_position #(
      .NumStreams(NumStreams)
  ) u_position (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .issue_i        (pass_grant),
      .stream_i       (pass_stream_q),
      .modulator_b_i  (pass_modulator_q),
      .offset_a_i     (offset_a_q),
      .offset_b_i     (offset_b_q),
      .tick_length_i  (token_q.tick_length),
      .rate_i         (pass_rate_q),
      .generation_i   (token_q.generation),
      .group_delay_i  (gd_rd_data_i),
      .trim_i         (trim_i),
      .count_i        (count_data),
      .result_valid_o (result_valid),
      .result_stream_o(result_stream),
      .result_o       (result),
      .arrived_o      (result_arrived),
      .incomplete_o   (result_incomplete)
  );

  // setup buffers: the pass writes one while the datapath reads the other
  for (genvar b = 0; b < 2; b++) begin : g_setup
    logic write;
    logic read;

    assign write = result_valid && (pass_buffer_q == 1'(b));
    assign read  = issue && (issue_tap_q == '0) && (issue_buffer_q == 1'(b));

    btm_ram_sp #(
        .Depth(NumStreams),
        .Width($bits(setup_t))
    ) u_setup (
        .clk    (clk),
        .en_i   (write || read),
        .we_i   (write),
        .addr_i (write ? result_stream : issue_stream_q),
        .wdata_i(result),
        .rdata_o(setup_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    setup_buffer_s1_q <= issue_buffer_q;
    setup_buffer_s2_q <= setup_buffer_s1_q;
  end

  // issue: a stream starts only with a reserved output slot, then runs its 16 taps back to back
  assign room  = (32'(out_count) + 32'(in_flight_q)) < OutFifoDepth;
  assign issue = issue_active_q && ((issue_tap_q != '0) || room);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q     <= 1'b0;
      issue_next_token_q <= 1'b0;
      in_flight_q        <= '0;
    end else begin
      if (start) begin
        issue_active_q     <= 1'b1;
        issue_next_token_q <= !issue_next_token_q;
      end else if (issue && issue_tap_q == TapW'(Taps - 1) &&
                   issue_stream_q == StreamAddrW'(NumStreams - 1)) begin
        issue_active_q <= 1'b0;
      end
      in_flight_q <= in_flight_q + FlightW'(issue && issue_tap_q == '0) - FlightW'(mac_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      issue_stream_q <= '0;
      issue_tap_q <= '0;
      issue_buffer_q <= pass_buffer_q;
      issue_token_q <= issue_next_token_q;
      token_info_q[issue_next_token_q] <= '{
          generation: token_q.generation,
          last: token_q.last,
          tag: token_q.tag
      };
    end else if (issue) begin
      issue_tap_q <= issue_tap_q + 1'b1;
      if (issue_tap_q == TapW'(Taps - 1)) issue_stream_q <= issue_stream_q + 1'b1;
    end
  end

  assign coef_write = coef_write_valid_i && (coef_write_i.target == CoefTargetPrototype);

  btm_resampler_mac #(
      .NumStreams(NumStreams)
  ) u_mac (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .issue_i        (issue),
      .stream_i       (issue_stream_q),
      .tap_i          (issue_tap_q),
      .token_i        (issue_token_q),
      .setup_i        (setup_rdata[setup_buffer_s2_q]),
      .coef_write_i   (coef_write),
      .coef_addr_i    (coef_write_i.addr),
      .coef_data_i    (coef_write_i.data),
      .hist_read_o    (hist_read),
      .hist_bank_o    (hist_bank),
      .hist_addr_o    (hist_addr),
      .hist_data_i    (hist_data),
      .coef_read_o    (coef_read),
      .result_valid_o (mac_valid),
      .result_stream_o(mac_stream),
      .result_token_o (mac_token),
      .result_sample_o(mac_sample),
      .result_flags_o (mac_flags)
  );

  // output queue, outputs carry the tag of their token
  always_comb begin
    out_push_entry.sample.stream = StreamW'(mac_stream);
    out_push_entry.sample.sample = mac_sample;
    out_push_entry.sample.flags = mac_flags;
    out_push_entry.sample.generation = token_info_q[mac_token].generation;
    out_push_entry.sample.tag = token_info_q[mac_token].tag;
    out_push_entry.generation_end    = token_info_q[mac_token].last &&
        (mac_stream == StreamAddrW'(NumStreams - 1));
  end

  btm_hb_fifo #(
      .T    (out_entry_t),
      .Depth(OutFifoDepth)
  ) u_out (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .flush_i  (1'b0),
      .push_i   (mac_valid),
      .data_i   (out_push_entry),
      .pop_i    (out_ready_i),
      .data_o   (out_head),
      .valid_o  (out_valid_o),
      .full_o   (out_full),
      .count_o  (out_count),
      .overrun_o(out_overrun)
  );

  assign out_o = out_head.sample;
  assign unused_observed = out_full;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_done_o <= 1'b0;
      overrun_o  <= 1'b0;
    end else begin
      gen_done_o <= out_valid_o && out_ready_i && out_head.generation_end;
      overrun_o  <= hist_overrun || out_overrun;
    end
  end

endmodule
