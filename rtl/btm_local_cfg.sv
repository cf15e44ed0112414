module btm_local_cfg
  import btm_pkg::*;
(
    input  logic              clk,
    input  logic              rst_ni,
    input  cfg_t              cfg_i,
    input  logic [      31:0] mod_period_i,
    input  logic [PhaseW-1:0] mod_phase_i,
    input  logic              gen_done_i,
    output cfg_t              cfg_local_o,
    output logic              local_run_o,
    output logic [       1:0] gen_start_o
);

  // switch points are one in every 1,024 periods, so every generation starts its words at a
  // multiple of 64 and the droop and halfband phases follow from the word index
  localparam int unsigned SwitchPeriodW = 10;

  // same as the active configuration after reset
  localparam cfg_t ResetCfg = '{
      run: 1'b0,
      rate: '0,
      bank: 1'b0,
      phase_offset: DefaultPhaseOffset,
      pulse_period_ms: DefaultPulsePeriodMs,
      epoch_label: '0,
      generation: 1'b0
  };

  cfg_t cfg_local_q;
  logic start_q;
  logic done_q;
  logic boundary;
  logic done_seen;
  logic pending;
  logic switch_now;

  logic unused_period;
  assign unused_period = ^mod_period_i[31:SwitchPeriodW];

  assign boundary = (mod_period_i[SwitchPeriodW-1:0] == '0) && (mod_phase_i == '0);
  assign done_seen = done_q || gen_done_i;
  assign pending = (cfg_i.generation != cfg_local_q.generation) && (!cfg_local_q.run || done_seen);
  assign switch_now = boundary && pending;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_local_q <= ResetCfg;
    end else if (switch_now) begin
      cfg_local_q <= cfg_i;
    end
  end

  // A switch that takes a configuration with run set starts its generation. The strobe is the
  // only mark of a new start, because the start period can repeat modulo 2^32.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= switch_now && cfg_i.run;
    end
  end

  // the resampler's end of the local generation, held until the switch
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (switch_now) begin
      done_q <= 1'b0;
    end else if (gen_done_i) begin
      done_q <= 1'b1;
    end
  end

  assign cfg_local_o = cfg_local_q;
  assign local_run_o = cfg_local_q.run;
  assign gen_start_o = {start_q && cfg_local_q.generation, start_q && !cfg_local_q.generation};

endmodule
