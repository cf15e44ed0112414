module btm_framer_fv_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 128,
    parameter int unsigned RingAddrW   = 12
) (
    input logic                 clk,
    input logic                 rst_ni,
    input cfg_t                 cfg_i,
    input logic                 in_valid_i,
    input logic                 in_ready_o,
    input logic                 gap_o,
    input logic                 record_o,
    input logic                 ram_write,
    input logic [RingAddrW-1:0] ram_write_addr,
    input logic [         31:0] ram_write_data,
    input logic                 ram_read,
    input logic [RingAddrW-1:0] ram_read_addr
);

  localparam int unsigned Beats = record_beats(NumChannels);
  localparam int unsigned RingBeats = RecordsInFifo * Beats;
  localparam int unsigned CountW = $clog2(RingBeats + 8);
  localparam int unsigned ChannelCountW = $clog2(NumChannels + 1);
  localparam int unsigned GapW = 16;
  localparam int unsigned PublishBound = 12;
  localparam logic [CountW-1:0] DropAbove = CountW'((RecordsInFifo - 1) * Beats);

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

  assign take = in_valid_i && in_ready_o && cfg_i.run;
  assign start = take && (channel_q == '0);
  assign last_sample = take && (channel_q == ChannelCountW'(NumChannels - 1));

  // the fit rule: beats reserved and not yet read from the RAM, at the first sample
  assign fits = (reserved_q <= DropAbove);
  assign kept = start && fits;
  assign abandon = open_q && !cfg_i.run && (channel_q != '0);
  assign complete = last_sample && (open_q || kept);

  // slot of the record in progress, which moves on one cycle after a publish
  assign slot = record_o ? ring_add(slot_q, Beats) : slot_q;
  assign published = published_q + (record_o ? CountW'(Beats) : '0);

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
      drops_q        <= '0;
      header_gap_q   <= '0;
      reserved_q     <= '0;
      published_q    <= '0;
      slot_q         <= '0;
      read_next_q    <= '0;
      slot_written_q <= '0;
    end else begin
      if (!cfg_i.run || last_sample) channel_q <= '0;
      else if (take) channel_q <= channel_q + 1'b1;

      dropped_q <= start && !fits;
      open_q <= (open_q || kept) && !abandon && !complete;

      reserved_q <= reserved_q + (kept ? CountW'(Beats) : '0) -
          (abandon ? CountW'(Beats) : '0) - CountW'(ram_read);
      published_q <= published - CountW'(ram_read);
      if (record_o) slot_q <= slot;
      if (ram_read) read_next_q <= ring_add(read_next_q, 1);
      slot_written_q <= (kept ? '0 : slot_written_q) | write_offset;

      // a completed record is published next
      if (complete) publish_due_q <= 1'b1;
      else if (record_o) publish_due_q <= 1'b0;
      if (publish_due_q && !record_o) publish_wait_q <= publish_wait_q + 1'b1;
      else publish_wait_q <= '0;

      // records lost since the last one completed
      if (start && !fits && drops_q != '1) drops_q <= drops_q + 1'b1;
      if (complete) begin
        drops_q      <= '0;
        header_gap_q <= drops_q;
      end

    end
  end

  // a record is dropped, and strobed, exactly when it does not fit
  record_drop_strobe :
  assert property (@(posedge clk) disable iff (!rst_ni) gap_o == dropped_q);

  // the next record written reports the records lost before it
  record_drop_count :
  assert property (@(posedge clk) disable iff (!rst_ni) ram_write && ram_write_addr == slot |->
      ram_write_data[31:16] == header_gap_q && ram_write_data[0] == (header_gap_q != '0));

  // a kept record's slot holds no unread beat
  record_slot_free :
  assert property (@(posedge clk) disable iff (!rst_ni)
      kept |-> published <= CountW'(RingBeats - Beats));

  // every write lands once, inside the slot of the record in progress
  record_write_once :
  assert property (@(posedge clk) disable iff (!rst_ni) ram_write |-> write_offset != '0 &&
      (!(open_q || publish_due_q) || (write_offset & slot_written_q) == '0));

  // a record is published only when every beat is written, only after its last sample, and soon
  record_publish_complete :
  assert property (@(posedge clk) disable iff (!rst_ni) record_o |-> &slot_written_q);

  record_publish_after_last :
  assert property (@(posedge clk) disable iff (!rst_ni) record_o |-> publish_due_q);

  record_publish_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) publish_wait_q <= 5'(PublishBound));

  // reads take published beats only, in ring order
  record_read_published :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ram_read |-> published != '0 && ram_read_addr == read_next_q);

endmodule

bind btm_framer btm_framer_fv_chk #(
    .NumChannels(NumChannels),
    .RingAddrW  (RingAddrW)
) u_fv_chk (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .in_valid_i    (in_valid_i),
    .in_ready_o    (in_ready_o),
    .gap_o         (gap_o),
    .record_o      (record_o),
    .ram_write     (u_fifo.write),
    .ram_write_addr(u_fifo.write_addr),
    .ram_write_data(u_fifo.write_data[31:0]),
    .ram_read      (u_fifo.read),
    .ram_read_addr (u_fifo.read_addr_q)
);
