module btm_framer
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 128
) (
    input  logic                   clk,
    input  logic                   rst_ni,
    input  cfg_t                   cfg_i,
    input  cfg_t                   cfg_gen_i     [2],
    input  logic            [ 8:0] grid_span_i   [2],
    input  logic                   in_valid_i,
    input  channel_sample_t        in_i,
    output logic                   in_ready_o,
    output logic            [63:0] tdata_o,
    output logic            [ 7:0] tkeep_o,
    output logic                   tlast_o,
    output logic                   tvalid_o,
    input  logic                   tready_i,
    output logic                   gap_o,
    output logic                   record_o,
    output logic                   generation_o,
    output logic            [ 5:0] free_records_o,
    output logic                   overrun_o
);

  localparam int unsigned Beats = record_beats(NumChannels);
  localparam int unsigned StatusBeats = (NumChannels + 7) / 8;
  localparam int unsigned RingBeats = RecordsInFifo * Beats;
  localparam int unsigned RingAddrW = $clog2(RingBeats);
  localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned WritePorts = 4;
  localparam int unsigned GapW = 16;
  localparam logic [ChannelAddrW-1:0] LastChannel = ChannelAddrW'(NumChannels - 1);
  localparam logic [RingAddrW-1:0] SampleOffset = RingAddrW'(HeaderBeats + StatusBeats);
  localparam logic [RingAddrW-1:0] StatusOffset = RingAddrW'(HeaderBeats);

  // write ports in grant priority
  localparam int unsigned PortSample = 0;
  localparam int unsigned PortStatus = 1;
  localparam int unsigned PortLabel = 2;
  localparam int unsigned PortHeader = 3;

  if (NumChannels < 1 || NumChannels > MaxChannels) begin : g_bad_channels
    $error("NumChannels must be within 1..128");
  end

  typedef struct packed {
    logic invalid;
    logic step;
    logic slewing;
    logic holdover;
    logic locked;
    logic epoch;
    logic settling;
    logic gap;
  } record_flags_t;

  logic                             active_q;
  logic                             run_q;
  logic                             running;

  // record in progress
  logic          [ChannelAddrW-1:0] channel_q;
  logic          [    ChannelW-1:0] channel;
  logic                             dropping_q;
  logic                             first_q;
  logic                             last_generation_q;
  logic          [      LabelW-1:0] label_q;
  logic          [      IndexW-1:0] index_q;
  logic                             settle_q;
  logic                             settle_open_q;
  logic          [        GapW-1:0] gap_count_q;
  record_flags_t                    flags_q;
  logic          [       RateW-1:0] rate_q;
  logic                             generation_q;
  logic          [   RingAddrW-1:0] base_q;
  logic          [            63:0] status_word_q;
  logic          [            31:0] sample_low_q;

  // pending beat writes and the publish that follows them
  logic                             pend_valid_q      [WritePorts];
  logic          [   RingAddrW-1:0] pend_addr_q       [WritePorts];
  logic          [            63:0] pend_data_q       [WritePorts];
  logic          [  WritePorts-1:0] grant;
  logic                             pend_any;
  logic                             publish_pend_q;
  logic                             publish;
  logic                             set_overrun;

  // fifo
  logic                             fifo_fits;
  logic          [   RingAddrW-1:0] fifo_base;
  logic                             reserve;
  logic                             release_record;
  logic                             fifo_overrun;

  // acceptance
  logic                             is_first;
  logic                             is_last;
  logic                             need_sample;
  logic                             need_status;
  logic                             ready_run;
  logic                             take;
  logic                             start;
  logic                             keep;

  // record start
  logic                             new_generation;
  logic                             start_generation;
  logic                             settle_open;
  logic          [             8:0] start_span;
  logic          [             8:0] span_q;
  logic                             span_pending_q;
  record_flags_t                    start_flags;

  // beats of the current sample
  record_flags_t                    cur_flags;
  logic          [       RateW-1:0] cur_rate;
  logic                             cur_generation;
  logic          [      LabelW-1:0] cur_label;
  logic          [      IndexW-1:0] cur_index;
  logic                             cur_settle_open;
  logic                             cur_span_pending;
  logic                             cur_settling;
  logic                             record_invalid;
  logic          [   RingAddrW-1:0] cur_base;
  logic          [             7:0] status_byte;
  logic          [            63:0] status_word;
  logic          [            31:0] sample_word;
  logic          [            63:0] header_beat;

  assign running = cfg_i.run;

  // channel numbers are counted here
  logic unused_fields;
  assign unused_fields = ^{cfg_i, in_i.channel, cfg_gen_i[0], cfg_gen_i[1]};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      run_q    <= 1'b0;
    end else begin
      active_q <= 1'b1;
      run_q    <= running;
    end
  end

  // acceptance
  assign channel = ChannelW'(channel_q);
  assign is_first = (channel_q == '0);
  assign is_last = (channel_q == LastChannel);
  assign need_sample = channel[0] | is_last;
  assign need_status = (channel[2:0] == 3'd7) | is_last;

  always_comb begin
    pend_any = 1'b0;
    for (int k = 0; k < WritePorts; k++) pend_any |= pend_valid_q[k];
  end

  always_comb begin
    if (is_first) begin
      ready_run = ~publish_pend_q & ~pend_any;
    end else begin
      ready_run = dropping_q |
          ((~need_sample | ~pend_valid_q[PortSample]) &
           (~need_status | ~pend_valid_q[PortStatus]) &
           (~is_last | (~pend_valid_q[PortLabel] & ~pend_valid_q[PortHeader])));
    end
  end

  assign in_ready_o = active_q & (~running | ready_run);
  assign take = in_valid_i & in_ready_o & running;
  assign start = take & is_first;
  assign keep = take & (is_first ? fifo_fits : ~dropping_q);

  // flags of a record at its first sample, settling is decided at its last
  assign start_generation = in_i.generation;
  assign new_generation = first_q | (start_generation != last_generation_q);
  assign settle_open = new_generation | settle_q;

  // records of a generation still inside the grid-side refill, dropped ones counted
  assign start_span = new_generation ? grid_span_i[start_generation] : span_q;

  always_comb begin
    start_flags          = '0;
    start_flags.gap      = (gap_count_q != '0);
    start_flags.settling = 1'b0;
    start_flags.epoch    = in_i.tag.epoch;
    start_flags.locked   = in_i.tag.locked;
    start_flags.holdover = in_i.tag.holdover;
    start_flags.slewing  = in_i.tag.slewing;
    start_flags.step     = in_i.tag.step;
    start_flags.invalid  = 1'b0;
  end

  assign reserve = start & fifo_fits;
  assign release_record = run_q & ~running & ~is_first & ~dropping_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q         <= '0;
      dropping_q        <= 1'b0;
      first_q           <= 1'b1;
      last_generation_q <= 1'b0;
      label_q           <= '0;
      index_q           <= '0;
      settle_q          <= 1'b0;
      settle_open_q     <= 1'b0;
      span_q            <= '0;
      span_pending_q    <= 1'b0;
      gap_count_q       <= '0;
      generation_q      <= 1'b0;
      gap_o             <= 1'b0;
    end else begin
      gap_o <= 1'b0;
      if (!running) begin
        channel_q  <= '0;
        dropping_q <= 1'b0;
        first_q    <= 1'b1;
      end else if (take) begin
        channel_q <= is_last ? '0 : channel_q + 1'b1;
        if (is_first) begin
          dropping_q        <= ~fifo_fits;
          first_q           <= 1'b0;
          last_generation_q <= start_generation;
          generation_q      <= start_generation;
          label_q           <= in_i.tag.label;
          index_q           <= in_i.tag.index;
          settle_open_q     <= settle_open;
          span_q            <= (start_span == '0) ? '0 : start_span - 1'b1;
          span_pending_q    <= (start_span != '0);
          if (!fifo_fits) begin
            gap_count_q <= (gap_count_q == '1) ? gap_count_q : gap_count_q + 1'b1;
            gap_o       <= 1'b1;
          end
        end
        if (is_last && keep) gap_count_q <= '0;
        if (is_last) settle_q <= cur_settling;
      end
    end
  end

  // header fields of the record in progress, invalid also for dropped records
  always_ff @(posedge clk) begin
    if (start) begin
      flags_q         <= start_flags;
      flags_q.invalid <= in_i.flags.invalid;
      rate_q          <= cfg_gen_i[start_generation].rate;
      base_q          <= fifo_base;
    end else if (take) begin
      flags_q.invalid <= flags_q.invalid | in_i.flags.invalid;
    end
    if (keep) begin
      status_word_q <= status_word;
      if (!channel[0]) sample_low_q <= sample_word;
    end
  end

  // the first sample carries the record start values
  assign cur_flags = is_first ? start_flags : flags_q;
  assign cur_rate = is_first ? cfg_gen_i[start_generation].rate : rate_q;
  assign cur_generation = is_first ? start_generation : generation_q;
  assign cur_label = is_first ? in_i.tag.label : label_q;
  assign cur_index = is_first ? in_i.tag.index : index_q;
  assign cur_settle_open = is_first ? settle_open : settle_open_q;
  assign cur_span_pending = is_first ? (start_span != '0) : span_pending_q;
  assign cur_settling = cur_settle_open & (record_invalid | cur_span_pending);
  assign record_invalid = cur_flags.invalid | in_i.flags.invalid;
  assign cur_base = is_first ? fifo_base : base_q;

  assign status_byte = {1'b0, in_i.pair, in_i.flags};
  assign sample_word = 32'($signed(in_i.sample));

  always_comb begin
    status_word = (channel[2:0] == 3'd0) ? '0 : status_word_q;
    status_word[8*channel[2:0]+:8] = status_byte;
  end

  always_comb begin
    record_flags_t flags;
    flags = cur_flags;
    flags.invalid = record_invalid;
    flags.settling = cur_settling;
    header_beat = {
      RecordFormat, 8'(NumChannels), cur_rate, cur_generation, 12'h000, gap_count_q, 8'h00, flags
    };
  end

  // pending writes
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < WritePorts; k++) pend_valid_q[k] <= 1'b0;
      publish_pend_q <= 1'b0;
    end else begin
      for (int k = 0; k < WritePorts; k++) begin
        if (grant[k]) pend_valid_q[k] <= 1'b0;
      end
      if (keep && need_sample) pend_valid_q[PortSample] <= 1'b1;
      if (keep && need_status) pend_valid_q[PortStatus] <= 1'b1;
      if (keep && is_last) begin
        pend_valid_q[PortLabel]  <= 1'b1;
        pend_valid_q[PortHeader] <= 1'b1;
        publish_pend_q           <= 1'b1;
      end
      if (publish) publish_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (keep && need_sample) begin
      pend_addr_q[PortSample] <= cur_base + SampleOffset + RingAddrW'(channel >> 1);
      pend_data_q[PortSample] <= channel[0] ? {sample_word, sample_low_q} : {32'h0, sample_word};
    end
    if (keep && need_status) begin
      pend_addr_q[PortStatus] <= cur_base + StatusOffset + RingAddrW'(channel >> 3);
      pend_data_q[PortStatus] <= status_word;
    end
    if (keep && is_last) begin
      pend_addr_q[PortLabel]  <= cur_base + 1'b1;
      pend_data_q[PortLabel]  <= {cur_label, cur_index};
      pend_addr_q[PortHeader] <= cur_base;
      pend_data_q[PortHeader] <= header_beat;
    end
  end

  assign publish = publish_pend_q & ~pend_any;

  always_comb begin
    set_overrun = 1'b0;
    if (keep && need_sample && pend_valid_q[PortSample] && !grant[PortSample]) set_overrun = 1'b1;
    if (keep && need_status && pend_valid_q[PortStatus] && !grant[PortStatus]) set_overrun = 1'b1;
    if (keep && is_last && (pend_valid_q[PortLabel] || pend_valid_q[PortHeader]))
      set_overrun = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      record_o  <= 1'b0;
      overrun_o <= 1'b0;
    end else begin
      record_o  <= publish;
      overrun_o <= set_overrun | fifo_overrun;
    end
  end

  assign generation_o = generation_q;

  btm_framer_fifo #(
      .NumChannels(NumChannels),
      .WritePorts (WritePorts)
  ) u_fifo (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .reserve_i     (reserve),
      .release_i     (release_record),
      .publish_i     (publish),
      .fits_o        (fifo_fits),
      .base_o        (fifo_base),
      .write_valid_i (pend_valid_q),
      .write_addr_i  (pend_addr_q),
      .write_data_i  (pend_data_q),
      .write_grant_o (grant),
      .tdata_o       (tdata_o),
      .tkeep_o       (tkeep_o),
      .tlast_o       (tlast_o),
      .tvalid_o      (tvalid_o),
      .tready_i      (tready_i),
      .free_records_o(free_records_o),
      .overrun_o     (fifo_overrun)
  );

endmodule
