module btm_framer_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 128,
    parameter int unsigned ChannelAddrW = 7,
    parameter int unsigned RingAddrW = 12,
    parameter int unsigned RingCountW = 12
) (
    input logic                               clk,
    input logic                               rst_ni,
    input logic                               run_i,
    input logic                               in_valid_i,
    input logic                               in_ready_o,
    input channel_sample_t                    in_i,
    input logic            [ChannelAddrW-1:0] channel_i,
    input logic                               start_i,
    input logic                               fits_i,
    input logic                               reserve_i,
    input logic                               release_i,
    input logic                               publish_i,
    input logic            [   RingAddrW-1:0] base_i,
    input logic            [  RingCountW-1:0] reserved_i,
    input logic            [  RingCountW-1:0] published_i,
    input logic                               read_i,
    input logic            [   RingAddrW-1:0] read_addr_i,
    input logic                               write_i,
    input logic            [   RingAddrW-1:0] write_addr_i,
    input logic                               gap_o,
    input logic                               record_o,
    input logic            [             5:0] free_records_o,
    input logic                               overrun_o
);

  localparam int unsigned Beats = record_beats(NumChannels);
  localparam int unsigned RingBeats = RecordsInFifo * Beats;

  // a record start waits for the previous record's last writes and its publish
  localparam int unsigned ReadyLowBound = 12;

  logic        take;
  logic        written_q   [RingBeats];
  logic        readable_q  [RingBeats];
  logic        complete;
  logic        open_q;
  int unsigned ready_low_q;

  assign take = in_valid_i & in_ready_o & run_i;

  // tag of the record in progress, from its first sample
  tick_tag_t first_tag_q;

  always_ff @(posedge clk) begin
    if (take && (channel_i == '0)) first_tag_q <= in_i.tag;
  end

  // slots held by records, from the beat count: a partly read record still holds its slot
  int unsigned held;
  assign held = RecordsInFifo - 32'(free_records_o);

  // shadow of every beat: written since its slot was reserved, and published but not read
  always_comb begin
    complete = 1'b1;
    for (int i = 0; i < Beats; i++) complete &= written_q[32'(base_i)+i];
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < RingBeats; i++) begin
        written_q[i]  <= 1'b0;
        readable_q[i] <= 1'b0;
      end
      ready_low_q <= 0;
      open_q      <= 1'b0;
    end else begin
      if (reserve_i) open_q <= 1'b1;
      else if (publish_i || release_i) open_q <= 1'b0;
      if (reserve_i) begin
        for (int i = 0; i < Beats; i++) written_q[32'(base_i)+i] <= 1'b0;
      end
      if (publish_i) begin
        for (int i = 0; i < Beats; i++) begin
          written_q[32'(base_i)+i]  <= 1'b0;
          readable_q[32'(base_i)+i] <= 1'b1;
        end
      end
      if (write_i) written_q[write_addr_i] <= 1'b1;
      if (read_i) readable_q[read_addr_i] <= 1'b0;
      if (run_i && !in_ready_o) ready_low_q <= ready_low_q + 1;
      else ready_low_q <= 0;
    end
  end

  // input side
  in_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("in_i changed or dropped while stalled");

  in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
    take |-> 32'(in_i.channel) == 32'(channel_i))
  else $error("channel %0d taken where %0d was due", in_i.channel, channel_i);

  ready_low_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) ready_low_q <= ReadyLowBound)
  else $error("input ready low for %0d cycles", ready_low_q);

  same_tag_in_record :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (take && (channel_i != '0)) |-> (in_i.tag == first_tag_q))
  else $error("channel %0d carries a tag other than channel 0", channel_i);

  // record FIFO
  free_records_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni) 32'(free_records_o) <= RecordsInFifo)
  else $error("free_records_o is %0d", free_records_o);

  free_records_match :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (32'(reserved_i) <= held * Beats) && (32'(reserved_i) + Beats > held * Beats))
  else $error("free_records_o %0d with %0d beats reserved", free_records_o, reserved_i);

  fits_when_free :
  assert property (@(posedge clk) disable iff (!rst_ni) fits_i == (free_records_o != '0))
  else $error("fits %0d with %0d records free", fits_i, free_records_o);

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(reserved_i) <= RingBeats && published_i <= reserved_i)
  else $error("FIFO count out of range: reserved %0d published %0d", reserved_i, published_i);

  // only the record being written is reserved and not published
  reserved_matches :
  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(reserved_i) - 32'(published_i) == (open_q ? Beats : 0))
  else
    $error(
        "reserved %0d published %0d with a record %s",
        reserved_i,
        published_i,
        open_q ? "open" : "closed"
    );

  reserve_fits :
  assert property (@(posedge clk) disable iff (!rst_ni) reserve_i |-> fits_i)
  else $error("record reserved without room");

  publish_complete :
  assert property (@(posedge clk) disable iff (!rst_ni) publish_i |-> complete)
  else $error("record at %0d published before all its beats were written", base_i);

  read_published :
  assert property (@(posedge clk) disable iff (!rst_ni)
    read_i |-> published_i != '0 && readable_q[read_addr_i])
  else $error("read of unpublished beat %0d", read_addr_i);

  write_not_published :
  assert property (@(posedge clk) disable iff (!rst_ni) write_i |-> !readable_q[write_addr_i])
  else $error("write into published beat %0d", write_addr_i);

  gap_at_start :
  assert property (@(posedge clk) disable iff (!rst_ni) gap_o |-> $past(start_i && !fits_i))
  else $error("gap strobe without a dropped record");

  record_at_publish :
  assert property (@(posedge clk) disable iff (!rst_ni) record_o |-> $past(publish_i))
  else $error("record strobe without a publish");

  no_overrun :
  assert property (@(posedge clk) disable iff (!rst_ni) !overrun_o)
  else $error("framer overrun");

  cover_gap :
  cover property (@(posedge clk) disable iff (!rst_ni) gap_o);

  cover_release :
  cover property (@(posedge clk) disable iff (!rst_ni) release_i);

  cover_full :
  cover property (@(posedge clk) disable iff (!rst_ni) start_i && !fits_i);

endmodule

bind btm_framer btm_framer_chk #(
    .NumChannels (NumChannels),
    .ChannelAddrW(ChannelAddrW),
    .RingAddrW   (RingAddrW),
    .RingCountW  ($clog2(RingBeats + 1))
) u_btm_framer_chk (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .run_i         (cfg_i.run),
    .in_valid_i    (in_valid_i),
    .in_ready_o    (in_ready_o),
    .in_i          (in_i),
    .channel_i     (channel_q),
    .start_i       (start),
    .fits_i        (fifo_fits),
    .reserve_i     (reserve),
    .release_i     (release_record),
    .publish_i     (publish),
    .base_i        (u_fifo.base_q),
    .reserved_i    (u_fifo.reserved_q),
    .published_i   (u_fifo.published_q),
    .read_i        (u_fifo.read),
    .read_addr_i   (u_fifo.read_addr_q),
    .write_i       (u_fifo.write),
    .write_addr_i  (u_fifo.write_addr),
    .gap_o         (gap_o),
    .record_o      (record_o),
    .free_records_o(free_records_o),
    .overrun_o     (overrun_o)
);
