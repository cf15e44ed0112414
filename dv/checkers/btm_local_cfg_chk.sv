module btm_local_cfg_chk
  import btm_pkg::*;
(
    input logic              clk,
    input logic              rst_ni,
    input cfg_t              cfg_i,
    input logic [      31:0] mod_period_i,
    input logic [PhaseW-1:0] mod_phase_i,
    input logic              gen_done_i,
    input cfg_t              cfg_local_o,
    input logic              local_run_o,
    input logic [       1:0] gen_start_o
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

  logic boundary;
  logic done_seen_q;
  logic allowed;

  assign boundary = (mod_period_i % 32'd1024 == 0) && (mod_phase_i == '0);
  assign allowed = (cfg_i.generation != cfg_local_o.generation) &&
      (!cfg_local_o.run || done_seen_q || gen_done_i);

  // a done strobe counts from its own cycle until the switch that it allows
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      done_seen_q <= 1'b0;
    end else if (boundary && allowed) begin
      done_seen_q <= 1'b0;
    end else if (gen_done_i) begin
      done_seen_q <= 1'b1;
    end
  end


  local_reset_value :
  assert property (@(posedge clk) !rst_ni |-> (cfg_local_o == ResetCfg))
  else $error("cfg_local is not the reset configuration in reset");

  local_run_follows :
  assert property (@(posedge clk) local_run_o == cfg_local_o.run)
  else $error("local_run_o differs from cfg_local.run");

  local_switch_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_ni) (boundary && allowed) |=> (cfg_local_o == $past(
      cfg_i
  )))
  else $error("cfg_local did not take the active configuration at a switch point");

  local_holds_between :
  assert property (@(posedge clk) disable iff (!rst_ni) !(boundary && allowed) |=> $stable(
      cfg_local_o
  ))
  else $error("cfg_local changed away from a switch point");

  // the old generation runs until its last tick is done, and a change brings a new generation
  local_after_done :
  assert property (@(posedge clk) disable iff (!rst_ni) $changed(
      cfg_local_o
  ) && $past(
      cfg_local_o.run
  ) |-> $past(
      done_seen_q || gen_done_i
  ))
  else $error("local stages left a running generation before its last tick was done");

  local_new_generation :
  assert property (@(posedge clk) disable iff (!rst_ni) $changed(
      cfg_local_o
  ) |-> cfg_local_o.generation != $past(
      cfg_local_o.generation
  ))
  else $error("cfg_local changed without a new generation");

  // one strobe for the generation that a switch starts, in the first cycle that holds it
  local_start_strobe :
  assert property (@(posedge clk) disable iff (!rst_ni) gen_start_o == (($changed(
      cfg_local_o
  ) && cfg_local_o.run) ? 2'(1 << cfg_local_o.generation) : 2'b00))
  else $error("gen_start_o is not the strobe of a started generation");

  cover_switch_running :
  cover property (@(posedge clk) disable iff (!rst_ni) boundary && allowed && cfg_local_o.run);

  cover_done_early :
  cover property (@(posedge clk) disable iff (!rst_ni)
    boundary && allowed && cfg_local_o.run && !gen_done_i);

  cover_wait_for_done :
  cover property (@(posedge clk) disable iff (!rst_ni)
    boundary && (cfg_i.generation != cfg_local_o.generation) && !allowed);

  cover_start :
  cover property (@(posedge clk) disable iff (!rst_ni) boundary && allowed && !cfg_local_o.run &&
    cfg_i.run);

  cover_stop :
  cover property (@(posedge clk) disable iff (!rst_ni) boundary && allowed && cfg_local_o.run &&
    !cfg_i.run);

  cover_done_at_switch_point :
  cover property (@(posedge clk) disable iff (!rst_ni)
    boundary && allowed && cfg_local_o.run && gen_done_i && !done_seen_q);

endmodule

bind btm_local_cfg btm_local_cfg_chk u_local_cfg_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .cfg_i       (cfg_i),
    .mod_period_i(mod_period_i),
    .mod_phase_i (mod_phase_i),
    .gen_done_i  (gen_done_i),
    .cfg_local_o (cfg_local_o),
    .local_run_o (local_run_o),
    .gen_start_o (gen_start_o)
);
