module btm_final_fir_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels  = 128,
    parameter int unsigned MaxTaps      = 256,
    parameter int unsigned CountW       = 8,
    parameter int unsigned SlotCountW   = 2,
    parameter int unsigned ChannelAddrW = 7
) (
    input logic                               clk,
    input logic                               rst_ni,
    input logic                               run_i,
    input cfg_t                               cfg_gen_i      [2],
    input bank_cfg_t                          bank_cfg_i     [2],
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

  // scheduling: from the end of a sweep that finds no result pending, every output is owed, in the
  // order of the odd inputs, with its input's channel, generation and tag, and none is lost
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic                generation;
    tick_tag_t           tag;
    int unsigned         steps;
  } sched_job_t;

  sched_job_t      sched_owed_q          [          $];
  logic            sched_parity_q        [NumChannels];
  logic            sched_armed_q;
  logic            sched_taken_q;
  logic            sched_sweeping_q;
  logic            sched_run_q;
  int unsigned     sched_quiet_q;
  logic            sched_keep;
  logic            sched_give;
  int unsigned     sched_gap_bound;
  int unsigned     sched_steps;
  longint unsigned sched_now_q;
  longint unsigned sched_tick_start_q;
  int unsigned     sched_tick_steps_q;
  logic            sched_tick_armed_q;
  logic            sched_tick_clean_q;
  int unsigned     sched_tick_inputs_q;
  logic            sched_first_pending_q;

  function automatic int unsigned fir_steps(input bank_cfg_t bank);
    int unsigned length;
    length = 32'(bank.length) & ~32'd1;
    if (length < MinTaps) length = MinTaps;
    if (length > MaxTaps) length = MaxTaps;
    return (bank.mode == ModeMinimum) ? length : length / 2;
  endfunction

  assign sched_keep = in_valid_i && in_ready_o && run_i && sched_run_q;
  assign sched_give = out_valid_o && out_ready_i;
  assign sched_gap_bound = 2 * NumChannels + MaxTaps + 12;
  assign sched_steps = fir_steps(bank_cfg_i[cfg_gen_i[in_i.generation].bank]);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_owed_q.delete();
      for (int c = 0; c < NumChannels; c++) sched_parity_q[c] <= 1'b0;
      sched_armed_q         <= 1'b0;
      sched_taken_q         <= 1'b0;
      sched_sweeping_q      <= 1'b1;
      sched_run_q           <= 1'b0;
      sched_quiet_q         <= 0;
      sched_now_q           <= 0;
      sched_tick_armed_q    <= 1'b0;
      sched_tick_clean_q    <= 1'b0;
      sched_tick_inputs_q   <= 0;
      sched_first_pending_q <= 1'b0;
    end else begin
      sched_run_q      <= run_i;
      sched_sweeping_q <= sweeping_i;
      sched_now_q      <= sched_now_q + 1;
      if (sched_keep || sched_give) sched_quiet_q <= 0;
      else sched_quiet_q <= sched_quiet_q + 1;

      if (sweeping_i || abort_i) begin
        sched_owed_q.delete();
        for (int c = 0; c < NumChannels; c++) sched_parity_q[c] <= 1'b0;
        sched_armed_q      <= 1'b0;
        sched_taken_q      <= 1'b0;
        sched_tick_armed_q <= 1'b0;
      end else begin
        if (sched_sweeping_q && slot_reserved_i == '0 && !out_valid_o) sched_armed_q <= 1'b1;

        // an odd tick whose first sample meets an idle lane, offered back to back with the output
        // free, gives its first output within K + 12 cycles and its last within C x K + 12; this
        // comes before the queue update, whose push and pop act at once
        if (sched_keep && sched_armed_q && in_i.channel == '0 && sched_parity_q[0] &&
            sched_owed_q.size() == 0 && sched_quiet_q >= 2 * NumChannels + 8) begin
          sched_tick_start_q    <= sched_now_q;
          sched_tick_steps_q    <= sched_steps;
          sched_tick_armed_q    <= 1'b1;
          sched_tick_clean_q    <= 1'b1;
          sched_tick_inputs_q   <= 1;
          sched_first_pending_q <= 1'b1;
        end else begin
          if (sched_give) sched_first_pending_q <= 1'b0;
          if (sched_give && 32'(out_o.channel) == NumChannels - 1) sched_tick_armed_q <= 1'b0;
          if (sched_keep && sched_tick_inputs_q < NumChannels)
            sched_tick_inputs_q <= sched_tick_inputs_q + 1;
          // the rest of the tick must be offered without a gap, as in the proof
          if (!out_ready_i || (sched_tick_armed_q && sched_tick_inputs_q < NumChannels && !in_valid_i))
            sched_tick_clean_q <= 1'b0;
        end

        if (sched_keep) begin
          sched_taken_q <= 1'b1;
          sched_parity_q[in_i.channel] <= !sched_parity_q[in_i.channel];
          if (sched_parity_q[in_i.channel]) begin
            sched_owed_q.push_back('{in_i.channel, in_i.generation, in_i.tag, sched_steps});
          end
        end
        if (sched_give && sched_owed_q.size() > 0) void'(sched_owed_q.pop_front());
      end
    end
  end

  sched_owed :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sched_armed_q && sched_give |-> sched_owed_q.size() > 0 &&
      out_o.channel == sched_owed_q[0].channel && out_o.generation == sched_owed_q[0].generation &&
      out_o.tag == sched_owed_q[0].tag)
  else $error("output of channel %0d not owed or out of order", out_o.channel);

  sched_none_lost :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sched_armed_q && sched_owed_q.size() > 0 && sched_quiet_q > sched_gap_bound |-> out_valid_o)
  else $error("output owed but not offered after %0d quiet cycles", sched_quiet_q);

  sched_first_bound :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sched_first_pending_q && sched_tick_clean_q && out_ready_i |->
      sched_now_q - sched_tick_start_q <= sched_tick_steps_q + 12)
  else $error("first output of a tick later than K + 12 cycles");

  sched_tick_bound :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sched_tick_armed_q && sched_tick_clean_q && out_ready_i |->
      sched_now_q - sched_tick_start_q <= NumChannels * sched_tick_steps_q + 12)
  else $error("last output of a tick later than C x K + 12 cycles");

  cover_sched_bank0_linear :
  cover property (@(posedge clk) disable iff (!rst_ni)
    sched_armed_q && sched_give && bank_cfg_i[cfg_gen_i[out_o.generation].bank].mode == ModeLinear &&
      cfg_gen_i[out_o.generation].bank == 1'b0);

  cover_sched_bank0_minimum :
  cover property (@(posedge clk) disable iff (!rst_ni)
    sched_armed_q && sched_give && bank_cfg_i[cfg_gen_i[out_o.generation].bank].mode == ModeMinimum &&
      cfg_gen_i[out_o.generation].bank == 1'b0);

  cover_sched_bank1_linear :
  cover property (@(posedge clk) disable iff (!rst_ni)
    sched_armed_q && sched_give && bank_cfg_i[cfg_gen_i[out_o.generation].bank].mode == ModeLinear &&
      cfg_gen_i[out_o.generation].bank == 1'b1);

  cover_sched_bank1_minimum :
  cover property (@(posedge clk) disable iff (!rst_ni)
    sched_armed_q && sched_give && bank_cfg_i[cfg_gen_i[out_o.generation].bank].mode == ModeMinimum &&
      cfg_gen_i[out_o.generation].bank == 1'b1);

  cover_sched_tick_clean :
  cover property (@(posedge clk) disable iff (!rst_ni)
    sched_tick_armed_q && sched_tick_clean_q && sched_give && 32'(out_o.channel) == NumChannels - 1);

  cover_sched_input_stall :
  cover property (@(posedge clk) disable iff (!rst_ni) sched_armed_q && in_valid_i && !in_ready_o);

endmodule

bind btm_final_fir btm_final_fir_chk #(
    .NumChannels (NumChannels),
    .MaxTaps     (MaxTaps),
    .CountW      (BufferCountW),
    .SlotCountW  (SlotCountW),
    .ChannelAddrW(ChannelAddrW)
) u_btm_final_fir_chk (
    .clk            (clk),
    .rst_ni         (rst_ni),
    .run_i          (cfg_i.run),
    .cfg_gen_i      (cfg_gen_i),
    .bank_cfg_i     (bank_cfg_i),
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
