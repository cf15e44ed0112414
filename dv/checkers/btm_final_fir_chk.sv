module btm_final_fir_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels  = 128,
    parameter int unsigned CountW       = 8,
    parameter int unsigned SlotCountW   = 2,
    parameter int unsigned ChannelAddrW = 7
) (
    input logic                               clk,
    input logic                               rst_ni,
    input logic                               run_i,
    input logic                               sweeping_i,
    input logic                               abort_i,
    input logic                               in_valid_i,
    input logic                               in_ready_o,
    input channel_sample_t                    in_i,
    input logic                               out_valid_o,
    input logic                               out_ready_i,
    input channel_sample_t                    out_o,
    input logic                               overrun_o,
    input logic                               buffer_push_i,
    input logic                               buffer_full_i,
    input logic            [      CountW-1:0] buffer_count_i,
    input logic                               head_valid_i,
    input logic            [ChannelAddrW-1:0] head_channel_i,
    input logic                               consume_i,
    input logic                               coef_write_i   [2],
    input logic                               coef_read_i    [2],
    input logic                               hist_write_i   [2],
    input logic                               hist_read_i    [2],
    input logic            [  SlotCountW-1:0] slot_reserved_i,
    input logic            [  SlotCountW-1:0] slot_filled_i,
    input logic                               result_valid_i
);

  logic [NumChannels-1:0] held_q;

  // channels held in the input buffer
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (abort_i) begin
      held_q <= '0;
    end else begin
      if (consume_i) held_q[head_channel_i] <= 1'b0;
      if (buffer_push_i) held_q[in_i.channel[ChannelAddrW-1:0]] <= 1'b1;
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
      {out_valid_o, in_ready_o, overrun_o}
  ))
  else $error("control output unknown");

  in_channel_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    in_valid_i |-> 32'(in_i.channel) < NumChannels)
  else $error("input channel %0d out of range", in_i.channel);

  no_ready_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_ni) sweeping_i |-> !in_ready_o)
  else $error("input ready during the clearing sweep");

  // input buffer
  buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) 32'(buffer_count_i) <= NumChannels)
  else $error("input buffer count %0d above its depth", buffer_count_i);

  buffer_no_overfill :
  assert property (@(posedge clk) disable iff (!rst_ni) buffer_push_i |-> !buffer_full_i)
  else $error("push into a full input buffer");

  buffer_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_ni) consume_i |-> head_valid_i)
  else $error("job started without a buffered sample");

  buffer_head_known :
  assert property (@(posedge clk) disable iff (!rst_ni) buffer_count_i == '0 |-> !head_valid_i)
  else $error("head valid in an empty buffer");

  buffer_one_per_channel :
  assert property (@(posedge clk) disable iff (!rst_ni)
    buffer_push_i && held_q[in_i.channel[ChannelAddrW-1:0]] &&
    !(consume_i && head_channel_i == in_i.channel[ChannelAddrW-1:0]) |-> 1'b0)
  else $error("second sample of channel %0d in the input buffer", in_i.channel);

  buffer_ready_full :
  assert property (@(posedge clk) disable iff (!rst_ni)
    run_i && !sweeping_i && !in_ready_o |-> buffer_full_i)
  else $error("input ready low with room in the buffer");

  // RAM ports
  for (genvar b = 0; b < 2; b++) begin : g_bank
    coef_no_collision :
    assert property (@(posedge clk) disable iff (!rst_ni) !(coef_write_i[b] && coef_read_i[b]))
    else $error("coefficient write to bank %0d while it is read", b);

    hist_no_collision :
    assert property (@(posedge clk) disable iff (!rst_ni) !(hist_write_i[b] && hist_read_i[b]))
    else $error("history bank %0d written and read in one cycle", b);
  end

  // output slots
  slot_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
    slot_filled_i <= slot_reserved_i && slot_reserved_i <= SlotCountW'(2))
  else $error("output slot counts out of order");

  slot_fill_reserved :
  assert property (@(posedge clk) disable iff (!rst_ni)
    result_valid_i |-> slot_filled_i < slot_reserved_i)
  else $error("result without a reserved slot");

  no_overrun :
  assert property (@(posedge clk) disable iff (!rst_ni) !overrun_o)
  else $error("final filter overrun");

  cover_full_buffer :
  cover property (@(posedge clk) disable iff (!rst_ni) buffer_full_i && in_valid_i);

  cover_output_stall :
  cover property (@(posedge clk) disable iff (!rst_ni) out_valid_o && !out_ready_i);

endmodule

bind btm_final_fir btm_final_fir_chk #(
    .NumChannels (NumChannels),
    .CountW      (BufferCountW),
    .SlotCountW  (SlotCountW),
    .ChannelAddrW(ChannelAddrW)
) u_btm_final_fir_chk (
    .clk            (clk),
    .rst_ni         (rst_ni),
    .run_i          (cfg_i.run),
    .sweeping_i     (sweeping),
    .abort_i        (abort),
    .in_valid_i     (in_valid_i),
    .in_ready_o     (in_ready_o),
    .in_i           (in_i),
    .out_valid_o    (out_valid_o),
    .out_ready_i    (out_ready_i),
    .out_o          (out_o),
    .overrun_o      (overrun_o),
    .buffer_push_i  (buffer_push),
    .buffer_full_i  (buffer_full),
    .buffer_count_i (buffer_count),
    .head_valid_i   (head_valid),
    .head_channel_i (head_channel),
    .consume_i      (consume),
    .coef_write_i   (coef_write),
    .coef_read_i    (coef_read),
    .hist_write_i   (hist_we),
    .hist_read_i    (hist_read),
    .slot_reserved_i(slot_reserved_q),
    .slot_filled_i  (slot_filled_q),
    .result_valid_i (result_valid)
);
