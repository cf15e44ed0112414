module btm_framer_fv
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 3
) (
    input logic            clk,
    input logic            rst_ni,
    input cfg_t            cfg,
    input cfg_t            cfg_gen0,
    input cfg_t            cfg_gen1,
    input logic            in_valid,
    input channel_sample_t in_sample,
    input logic            tready
);

  localparam int unsigned Beats = record_beats(NumChannels);
  localparam int unsigned RingBeats = RecordsInFifo * Beats;
  localparam int unsigned RingAddrW = $clog2(RingBeats);
  localparam int unsigned CountW = $clog2(RingBeats + 8);
  localparam int unsigned ChannelCountW = $clog2(NumChannels + 1);
  localparam int unsigned GapW = 16;
  localparam int unsigned ReadyLowBound = 12;
  localparam logic [CountW-1:0] DropAbove = CountW'((RecordsInFifo - 1) * Beats);

  cfg_t        cfg_gen      [2];
  logic        in_ready;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic        tvalid;
  logic        gap;
  logic        record;
  logic        generation;
  logic [ 5:0] free_records;
  logic        overrun;

  assign cfg_gen[0] = cfg_gen0;
  assign cfg_gen[1] = cfg_gen1;

  btm_framer #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .cfg_gen_i     (cfg_gen),
      .grid_span_i   ('{9'd0, 9'd0}),
      .in_valid_i    (in_valid),
      .in_i          (in_sample),
      .in_ready_o    (in_ready),
      .tdata_o       (tdata),
      .tkeep_o       (tkeep),
      .tlast_o       (tlast),
      .tvalid_o      (tvalid),
      .tready_i      (tready),
      .gap_o         (gap),
      .record_o      (record),
      .generation_o  (generation),
      .free_records_o(free_records),
      .overrun_o     (overrun)
  );

  // reset in the first cycle, free afterwards
  logic initialized_q = 1'b0;
  logic checked_q = 1'b0;

  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
    checked_q     <= rst_ni;
  end

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  // input stream rules
  logic            in_wait_q;
  channel_sample_t in_sample_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wait_q <= 1'b0;
    end else begin
      in_wait_q <= in_valid && !in_ready;
    end
  end

  always_ff @(posedge clk) begin
    in_sample_q <= in_sample;
  end

  env_in_held :
  assume property (@(posedge clk) !rst_ni || !in_wait_q || (in_valid && in_sample == in_sample_q));

  // RAM ports of the record FIFO
  logic                 ram_write;
  logic [RingAddrW-1:0] ram_write_addr;
  logic [         31:0] ram_write_data;
  logic                 ram_read;
  logic [RingAddrW-1:0] ram_read_addr;

  assign ram_write      = u_dut.u_fifo.write;
  assign ram_write_addr = u_dut.u_fifo.write_addr;
  assign ram_write_data = u_dut.u_fifo.write_data[31:0];
  assign ram_read       = u_dut.u_fifo.read;
  assign ram_read_addr  = u_dut.u_fifo.read_addr_q;

  function automatic logic [RingAddrW-1:0] ring_add(input logic [RingAddrW-1:0] addr,
                                                    input int unsigned offset);
    logic [RingAddrW:0] sum;
    sum = (RingAddrW + 1)'(addr) + (RingAddrW + 1)'(offset);
    return (sum >= (RingAddrW + 1)'(RingBeats)) ? RingAddrW'(sum - (RingAddrW + 1)'(RingBeats)) :
        RingAddrW'(sum);
  endfunction

  function automatic logic [Beats-1:0] offset_mask(input logic [RingAddrW-1:0] base,
                                                   input logic [RingAddrW-1:0] addr);
    logic [Beats-1:0] mask;
    for (int k = 0; k < Beats; k++) mask[k] = (addr == ring_add(base, k));
    return mask;
  endfunction

  // beats of a record that its first n samples produce
  function automatic logic [Beats-1:0] produced_mask(input int unsigned taken);
    localparam int unsigned StatusBeats = (NumChannels + 7) / 8;
    logic [Beats-1:0] mask;
    for (int k = 0; k < Beats; k++) begin
      if (k < HeaderBeats) begin
        mask[k] = (taken == NumChannels);
      end else if (k < HeaderBeats + StatusBeats) begin
        mask[k] = taken >= ((8 * (k - HeaderBeats) + 8 < NumChannels) ?
            8 * (k - HeaderBeats) + 8 : NumChannels);
      end else begin
        mask[k] = taken >= ((2 * (k - HeaderBeats - StatusBeats) + 2 < NumChannels) ?
            2 * (k - HeaderBeats - StatusBeats) + 2 : NumChannels);
      end
    end
    return mask;
  endfunction

  // records as seen from the ports
  logic [ChannelCountW-1:0] channel_q;
  logic                     take;
  logic                     start;
  logic                     last_sample;
  logic                     fits;
  logic                     kept;
  logic                     dropped_q;
  logic                     open_q;
  logic                     abandon;
  logic                     complete;
  logic                     publish_due_q;
  logic [              4:0] publish_wait_q;
  logic [              4:0] ready_low_q;
  logic [         GapW-1:0] drops_q;
  logic [         GapW-1:0] header_gap_q;
  logic [       CountW-1:0] reserved_q;
  logic [       CountW-1:0] published_q;
  logic [       CountW-1:0] published;
  logic [    RingAddrW-1:0] slot_q;
  logic [    RingAddrW-1:0] slot;
  logic [    RingAddrW-1:0] read_next_q;
  logic [        Beats-1:0] slot_written_q;
  logic [        Beats-1:0] write_offset;

  assign take = in_valid && in_ready && cfg.run;
  assign start = take && (channel_q == '0);
  assign last_sample = take && (channel_q == ChannelCountW'(NumChannels - 1));

  // the fit rule: beats reserved and not yet read from the RAM, at the first sample
  assign fits = (reserved_q <= DropAbove);
  assign kept = start && fits;
  assign abandon = open_q && !cfg.run && (channel_q != '0);
  assign complete = last_sample && (open_q || kept);

  // slot of the record in progress, which moves on one cycle after a publish
  assign slot = record ? ring_add(slot_q, Beats) : slot_q;
  assign published = published_q + (record ? CountW'(Beats) : '0);

  always_comb begin
    write_offset = ram_write ? offset_mask(slot, ram_write_addr) : '0;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q      <= '0;
      dropped_q      <= 1'b0;
      open_q         <= 1'b0;
      publish_due_q  <= 1'b0;
      publish_wait_q <= '0;
      ready_low_q    <= '0;
      drops_q        <= '0;
      header_gap_q   <= '0;
      reserved_q     <= '0;
      published_q    <= '0;
      slot_q         <= '0;
      read_next_q    <= '0;
      slot_written_q <= '0;
    end else begin
      if (!cfg.run || last_sample) channel_q <= '0;
      else if (take) channel_q <= channel_q + 1'b1;

      dropped_q <= start && !fits;
      open_q <= (open_q || kept) && !abandon && !complete;

      reserved_q <= reserved_q + (kept ? CountW'(Beats) : '0) -
          (abandon ? CountW'(Beats) : '0) - CountW'(ram_read);
      published_q <= published - CountW'(ram_read);
      if (record) slot_q <= slot;
      if (ram_read) read_next_q <= ring_add(read_next_q, 1);
      slot_written_q <= (kept ? '0 : slot_written_q) | write_offset;

      // a completed record is published next
      if (complete) publish_due_q <= 1'b1;
      else if (record) publish_due_q <= 1'b0;
      if (publish_due_q && !record) publish_wait_q <= publish_wait_q + 1'b1;
      else publish_wait_q <= '0;

      // records lost since the last one completed
      if (start && !fits && drops_q != '1) drops_q <= drops_q + 1'b1;
      if (complete) begin
        drops_q      <= '0;
        header_gap_q <= drops_q;
      end

      if (cfg.run && !in_ready) ready_low_q <= ready_low_q + 1'b1;
      else ready_low_q <= '0;
    end
  end

  logic past_ok;
  assign past_ok = rst_ni && checked_q;

  // a record is dropped, and strobed, exactly when it does not fit
  record_drop_strobe :
  assert property (@(posedge clk) !past_ok || gap == dropped_q);

  // the next record written reports the records lost before it
  record_drop_count :
  assert property (@(posedge clk) !rst_ni || !(ram_write && ram_write_addr == slot) ||
      (ram_write_data[31:16] == header_gap_q && ram_write_data[0] == (header_gap_q != '0)));

  // a kept record's slot holds no unread beat
  record_slot_free :
  assert property (@(posedge clk) !rst_ni || !kept || published <= CountW'(RingBeats - Beats));

  // every write lands once, inside the slot of the record in progress
  record_write_once :
  assert property (@(posedge clk) !rst_ni || !ram_write || ((write_offset != '0) &&
      (!(open_q || publish_due_q) || ((write_offset & slot_written_q) == '0))));

  // a record is published only when every beat is written, and only after its last sample
  record_publish_complete :
  assert property (@(posedge clk) !past_ok || !record || (&slot_written_q));

  record_publish_after_last :
  assert property (@(posedge clk) !past_ok || !record || publish_due_q);

  record_publish_bound :
  assert property (@(posedge clk) !rst_ni || publish_wait_q <= 5'(ReadyLowBound));

  // reads take published beats only, in ring order
  record_read_published :
  assert property (@(posedge clk) !rst_ni || !ram_read ||
      (published != '0 && ram_read_addr == read_next_q));

  flow_no_overrun :
  assert property (@(posedge clk) !rst_ni || !overrun);

  flow_ready_low_bound :
  assert property (@(posedge clk) !rst_ni || ready_low_q <= 5'(ReadyLowBound));


  // reachability
  cover_publish :
  cover property (@(posedge clk) past_ok && record);

  cover_abandon :
  cover property (@(posedge clk) past_ok && abandon);

  // invariants that tie the model to the design's own state, for the induction
  localparam int unsigned PortSample = 0;
  localparam int unsigned PortStatus = 1;
  localparam int unsigned PortLabel = 2;
  localparam int unsigned PortHeader = 3;

  localparam int unsigned StatusBeatsAll = (NumChannels + 7) / 8;
  localparam logic [Beats-1:0] StatusOffsets = ((Beats'(1) << StatusBeatsAll) - 1'b1) << HeaderBeats;
  localparam logic [Beats-1:0] SampleOffsets = ~(StatusOffsets | Beats'(3));

  logic        [Beats-1:0] pending_mask;
  logic                    slot_aligned;
  logic        [Beats-1:0] pending_outside;
  logic        [Beats-1:0] expect_written;
  int unsigned             taken;

  always_comb begin
    pending_mask = '0;
    pending_outside = '0;
    for (int p = 0; p < 4; p++) begin
      if (u_dut.pend_valid_q[p]) begin
        pending_mask |= offset_mask(slot, u_dut.pend_addr_q[p]);
        pending_outside[0] |= (offset_mask(slot, u_dut.pend_addr_q[p]) == '0);
      end
    end
    taken = open_q ? 32'(channel_q) : NumChannels;
    slot_aligned = 1'b0;
    for (int r = 0; r < RecordsInFifo; r++) slot_aligned |= (slot_q == RingAddrW'(r * Beats));
    expect_written = produced_mask(taken) & ~pending_mask;
  end

  lemma_channel :
  assert property (@(posedge clk) !rst_ni ||
      (32'(channel_q) == 32'(u_dut.channel_q) && 32'(channel_q) < NumChannels));

  lemma_open :
  assert property (@(posedge clk) !rst_ni ||
      open_q == (u_dut.channel_q != '0 && !u_dut.dropping_q));

  lemma_due :
  assert property (@(posedge clk) !past_ok || publish_due_q == (u_dut.publish_pend_q || record));

  lemma_counts :
  assert property (@(posedge clk) !rst_ni || (reserved_q == CountW'(u_dut.u_fifo.reserved_q) &&
      published == CountW'(u_dut.u_fifo.published_q) && published <= reserved_q &&
      reserved_q <= CountW'(RingBeats) && !(open_q && publish_due_q) &&
      reserved_q - published == (((open_q || (publish_due_q && !record)) ? CountW'(Beats) : '0))));

  lemma_ring :
  assert property (@(posedge clk) !rst_ni || (slot == u_dut.u_fifo.base_q &&
      read_next_q == u_dut.u_fifo.read_addr_q && ring_add(
      read_next_q, 32'(published)
  ) == slot && slot_aligned && 32'(read_next_q) < RingBeats));

  lemma_written :
  assert property (@(posedge clk) !past_ok || !(open_q || publish_due_q) ||
      (slot_written_q == expect_written && (pending_mask & ~produced_mask(
      taken
  )) == '0));

  lemma_pending :
  assert property (@(posedge clk) !rst_ni || (pending_outside == '0 &&
      (!u_dut.pend_valid_q[PortHeader] || u_dut.pend_addr_q[PortHeader] == slot) &&
      (!u_dut.pend_valid_q[PortLabel] || u_dut.pend_addr_q[PortLabel] == ring_add(
      slot, 1
  )) && (!u_dut.pend_valid_q[PortStatus] || (offset_mask(
      slot, u_dut.pend_addr_q[PortStatus]
  ) & ~StatusOffsets) == '0) && (!u_dut.pend_valid_q[PortSample] || (offset_mask(
      slot, u_dut.pend_addr_q[PortSample]
  ) & ~SampleOffsets) == '0) && (!publish_due_q || record || channel_q == '0) &&
      (!(open_q || (publish_due_q && !record)) || u_dut.base_q == slot)));

  lemma_gap :
  assert property (@(posedge clk) !rst_ni || (drops_q == u_dut.gap_count_q &&
      (!open_q || u_dut.flags_q.gap == (drops_q != '0)) &&
      (!u_dut.pend_valid_q[PortHeader] ||
       (u_dut.pend_data_q[PortHeader][31:16] == header_gap_q &&
        u_dut.pend_data_q[PortHeader][0] == (header_gap_q != '0)))));

  lemma_buffer :
  assert property (@(posedge clk) !rst_ni || (32'(u_dut.u_fifo.out_count_q) +
      32'(u_dut.u_fifo.read_s1_q) + 32'(u_dut.u_fifo.read_s2_q) <= 4));

endmodule
