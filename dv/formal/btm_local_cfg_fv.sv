module btm_local_cfg_fv
  import btm_pkg::*;
(
    input logic              clk,
    input logic              rst_ni,
    input cfg_t              cfg,
    input logic [      31:0] mod_period,
    input logic [PhaseW-1:0] mod_phase,
    input logic              gen_done
);

  cfg_t cfg_local;
  logic local_run;

  btm_local_cfg u_dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .mod_period_i(mod_period),
      .mod_phase_i (mod_phase),
      .gen_done_i  (gen_done),
      .cfg_local_o (cfg_local),
      .local_run_o (local_run)
  );

  localparam cfg_t ResetCfg = '{
      run: 1'b0,
      rate: '0,
      bank: 1'b0,
      phase_offset: DefaultPhaseOffset,
      pulse_period_ms: DefaultPulsePeriodMs,
      epoch_label: '0,
      generation: 1'b0
  };

  // reset in the first cycle, free afterwards
  logic initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  // history: last cycle's inputs and output, and the old generation's last tick seen
  logic switch_point;
  logic switch_point_q;
  cfg_t cfg_q;
  cfg_t cfg_local_q;
  logic done_seen_q;
  logic done_by_switch_q;
  logic started_q;
  logic [31:0] switch_period_q;

  logic allowed;

  assign switch_point = (mod_period[9:0] == '0) && (mod_phase == '0);
  assign allowed = switch_point && cfg.generation != cfg_local.generation &&
      (!cfg_local.run || done_seen_q || gen_done);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_point_q   <= 1'b0;
      cfg_q            <= ResetCfg;
      cfg_local_q      <= ResetCfg;
      done_seen_q      <= 1'b0;
      done_by_switch_q <= 1'b0;
      started_q        <= 1'b0;
      switch_period_q  <= '0;
    end else begin
      switch_point_q   <= switch_point;
      cfg_q            <= cfg;
      cfg_local_q      <= cfg_local;
      started_q        <= 1'b1;
      switch_period_q  <= mod_period;
      done_by_switch_q <= done_seen_q || gen_done;
      if (allowed) done_seen_q <= 1'b0;
      else if (gen_done) done_seen_q <= 1'b1;
    end
  end

  logic changed;
  logic generation_changed;
  logic allowed_q;

  assign changed = started_q && cfg_local != cfg_local_q;
  assign generation_changed = started_q && cfg_local.generation != cfg_local_q.generation;

  // reset value, and run visible on its own port
  local_reset_value :
  assert property (@(posedge clk) rst_ni || cfg_local == ResetCfg);

  local_run_follows :
  assert property (@(posedge clk) local_run == cfg_local.run);

  // the old generation keeps running until the resampler has finished its last tick
  local_after_done :
  assert property (@(posedge clk) !rst_ni || !changed || !cfg_local_q.run || done_by_switch_q);

  // a change only on a new generation, whole, in the cycle after a switch point
  local_at_switch_point :
  assert property (@(posedge clk) !rst_ni || !changed || switch_point_q);

  local_whole :
  assert property (@(posedge clk) !rst_ni || !changed || (generation_changed && cfg_local == cfg_q));

  // every stage starts the new generation on the same word, a multiple of 64
  local_word_block :
  assert property (@(posedge clk) !rst_ni || !changed || switch_period_q[9:0] == '0);

  // no switch missed once it is allowed
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) allowed_q <= 1'b0;
    else allowed_q <= allowed;
  end

  local_switch_taken :
  assert property (@(posedge clk) !rst_ni || !allowed_q || changed);

  // reachability
  cover_start :
  cover property (@(posedge clk) rst_ni && changed && cfg_local.run && !cfg_local_q.run);

  cover_switch_running :
  cover property (@(posedge clk) rst_ni && changed && cfg_local.run && cfg_local_q.run);

  cover_wait_for_done :
  cover property (@(posedge clk) rst_ni && switch_point && cfg_local.run &&
      cfg.generation != cfg_local.generation && !done_seen_q && !gen_done);

  cover_stop :
  cover property (@(posedge clk) rst_ni && changed && !cfg_local.run && cfg_local_q.run);

endmodule
