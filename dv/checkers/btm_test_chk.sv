module btm_test_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels   = 128,
    parameter int unsigned NumModulators = 2
) (
    input logic                                  clk,
    input logic                                  rst_ni,
    input logic    [       31:0]                 mod_period_i,
    input logic    [ PhaseW-1:0]                 mod_phase_i,
    input logic                                  req_i,
    input logic                                  write_i,
    input logic    [        5:0]                 addr_i,
    input logic    [       31:0]                 rdata_o,
    input logic                                  error_o,
    input logic    [        1:0]                 inject_enable_o,
    input logic    [        1:0][MaxStreams-1:0] inject_mask_o,
    input sample_t [        1:0]                 inject_sample_o,
    input logic                                  test_dac_o,
    input logic                                  clip_valid_i,
    input logic    [StreamW-1:0]                 clip_stream_i,
    input logic                                  instability_i,
    input logic    [StreamW-1:0]                 instability_stream_i,
    input logic                                  lost,
    input logic                                  clearing,
    input logic                                  count_clear_all,
    input logic                                  count_host_port,
    input logic                                  count_visit_read,
    input logic                                  count_visit_write,
    input logic                                  count_visit_waits,
    input logic                                  count_select,
    input logic    [StreamW-1:0]                 count_select_stream,
    input logic                                  sine_inject_request,
    input logic                                  sine_dac_request,
    input logic                                  dac_sample_cycle,
    input logic                                  dac_loop_idle
);

  localparam int unsigned NumStreams = NumChannels * NumModulators;
  localparam logic [MaxStreams-1:0] StreamMask = {
    {(MaxStreams - NumStreams) {1'b0}}, {NumStreams{1'b1}}
  };

  logic inject_edge;
  logic dac_edge;
  int unsigned clear_cycles_q;

  // cycles whose ending edge may change the outputs
  assign inject_edge = (mod_period_i[3:0] == 4'd14) && (mod_phase_i == 9'(CyclesPerPeriod - 1));
  assign dac_edge = (mod_phase_i == 9'(CyclesPerPeriod - 1));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) clear_cycles_q <= 0;
    else if (count_clear_all) clear_cycles_q <= 0;
    else if (clearing) clear_cycles_q <= clear_cycles_q + 1;
    else clear_cycles_q <= 0;
  end

  // register port
  response_only_after_request :
  assert property (@(posedge clk) disable iff (!rst_ni) !$past(
      req_i
  ) |-> (rdata_o == '0) && !error_o)
  else $error("register response without a request");

  no_read_data_for_write :
  assert property (@(posedge clk) disable iff (!rst_ni) $past(req_i && write_i) |-> rdata_o == '0)
  else $error("read data returned for a write");

  // injection outputs, slot p changes only at the load edge of a word k with k mod 2 = p
  for (genvar p = 0; p < 2; p++) begin : gen_slot
    inject_changes_at_word_edge :
    assert property (@(posedge clk) disable iff (!rst_ni) !$past(
        inject_edge && (mod_period_i[4] == 1'(p))
    ) |-> $stable(
        inject_enable_o[p]
    ) && $stable(
        inject_mask_o[p]
    ) && $stable(
        inject_sample_o[p]
    ))
    else $error("injection slot %0d changed away from its word edge", p);

    inject_mask_in_range :
    assert property (@(posedge clk) disable iff (!rst_ni) (inject_mask_o[p] & ~StreamMask) == '0)
    else $error("injection mask of slot %0d selects a stream beyond NumStreams", p);

    inject_off_is_quiet :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !inject_enable_o[p] |-> (inject_mask_o[p] == '0) && (inject_sample_o[p] == '0))
    else $error("mask or sample of slot %0d driven while injection is off", p);
  end

  // test dac
  dac_changes_at_period_edge :
  assert property (@(posedge clk) disable iff (!rst_ni) !$past(dac_edge) |-> $stable(test_dac_o))
  else $error("test_dac_o changed away from phase 0");

  outputs_low_in_reset :
  assert property (@(posedge clk) !rst_ni |-> !test_dac_o && (inject_enable_o == '0) && (rdata_o == '0) && !error_o)
  else $error("output active in reset");

  // counters
  clip_stream_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni) clip_valid_i |-> clip_stream_i < NumStreams)
  else $error("clip event for stream %0d beyond NumStreams", clip_stream_i);

  instability_stream_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    instability_i |-> instability_stream_i < NumStreams)
  else $error("instability event for stream %0d beyond NumStreams", instability_stream_i);

  clear_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_ni) clear_cycles_q <= NumStreams)
  else $error("clear sweep longer than %0d cycles", NumStreams);

  one_counter_ram_access :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(
      {clearing, count_host_port, count_visit_read, count_visit_write}
  ))
  else $error("two accesses to the counter ram in one cycle");

  visit_waits_for_host :
  assert property (@(posedge clk) disable iff (!rst_ni)
    count_visit_waits && count_host_port |=> count_visit_waits)
  else $error("visit write not held while the host used the ram");

  no_event_lost :
  assert property (@(posedge clk) disable iff (!rst_ni) !lost)
  else $error("pending count full, an event was lost");

  select_stream_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    count_select |-> count_select_stream < NumStreams)
  else $error("count select beyond NumStreams");

  // shared sine: the injection and the dac requests never meet
  one_sine_request :
  assert property (@(posedge clk) disable iff (!rst_ni) !(sine_inject_request && sine_dac_request))
  else $error("injection and dac sine requests in one cycle");

  dac_loop_done_in_period :
  assert property (@(posedge clk) disable iff (!rst_ni) dac_sample_cycle |-> dac_loop_idle)
  else $error("dac loop update still running at the next sample");


  // saturated counts, seen in a snapshot read
  localparam logic [5:0] CountClipIndex = 6'h15;
  localparam logic [5:0] CountInstabilityIndex = 6'h16;

  logic read_clip_q;
  logic read_instability_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_clip_q <= 1'b0;
      read_instability_q <= 1'b0;
    end else begin
      read_clip_q <= req_i && !write_i && (addr_i == CountClipIndex);
      read_instability_q <= req_i && !write_i && (addr_i == CountInstabilityIndex);
    end
  end

  cover_clip_saturated :
  cover property (@(posedge clk) disable iff (!rst_ni) read_clip_q && (rdata_o[15:0] == 16'hFFFF));

  cover_instability_saturated :
  cover property (@(posedge clk) disable iff (!rst_ni)
    read_instability_q && (rdata_o[15:0] == 16'hFFFF));
endmodule

bind btm_test btm_test_chk #(
    .NumChannels  (NumChannels),
    .NumModulators(NumModulators)
) u_btm_test_chk (
    .count_clear_all    (u_count.clear_all_i),
    .count_host_port    (u_count.host_port),
    .count_visit_read   (u_count.visit_read),
    .count_visit_write  (u_count.visit_write),
    .count_visit_waits  (u_count.visit_q == 2'd3),
    .count_select       (u_count.select_i),
    .count_select_stream(u_count.select_stream_i),
    .sine_inject_request(u_signal.word_compute_q && (u_signal.word_mode_q == 2'd2)),
    .sine_dac_request   (u_signal.dac_compute_q),
    .dac_sample_cycle   (u_signal.dac_sample_cycle),
    .dac_loop_idle      (u_signal.loop_step_q == 2'd0),
    .*
);
