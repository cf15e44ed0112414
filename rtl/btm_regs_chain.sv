module btm_regs_chain
  import btm_pkg::*;
  import btm_regs_pkg::*;
#(
    parameter int unsigned NumStreams = 256
) (
    input logic clk,
    input logic rst_ni,

    input  reg_index_e        index_i,
    input  logic              request_i,
    input  logic              commit_i,
    input  logic       [31:0] merged_i,
    input  logic       [31:0] wdata_i,
    input  logic       [ 3:0] strb_i,
    input  logic       [31:0] byte_mask_i,
    input  logic              run_i,
    output logic              refuse_o,

    output capture_cfg_t                  capture_cfg_o,
    output inst_cfg_t                     inst_cfg_o,
    output pair_cfg_t                     pair_cfg_o,
    output btm_pair_pkg::lms_cfg_t        lms_cfg_o,
    output logic                          reset_pulse_valid_o,
    output logic                   [ 7:0] reset_pulse_stream_o,
    output logic                          pair_read_en_o,
    output logic                   [ 6:0] pair_read_channel_o,
    output logic                   [ 1:0] pair_read_select_o,
    input  logic                   [31:0] pair_read_data_i,
    output logic                   [31:0] pair_read_word_o,
    output logic                   [31:0] pair_read_data_word_o
);

  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(399);

  // half a period after each edge, so pad and clock-to-output delays of a few ns still land in the right period
  localparam logic [PhaseW-1:0] DefaultCapture = PhaseW'(100);

  capture_cfg_t                         capture_q;
  inst_cfg_t                            inst_q;
  pair_cfg_t                            pair_q;
  btm_pair_pkg::lms_cfg_t               lms_q;
  logic                   [StreamW-1:0] reset_stream_q;
  logic                                 reset_pulse_valid_q;
  logic                                 pair_read_q;
  logic                                 pair_read_valid_q;
  logic                   [        6:0] pair_read_channel_q;
  logic                   [        1:0] pair_read_select_q;

  logic                   [ PhaseW-1:0] merged_capture_a;
  logic                   [ PhaseW-1:0] merged_capture_b;
  logic                   [        7:0] merged_density_window;
  logic                                 capture_refuse;
  logic                                 density_window_refuse;
  logic                                 reset_pulse_refuse;

  logic                                 req_capture;
  logic                                 req_run_limit;
  logic                                 req_density_window;
  logic                                 req_density_limits;
  logic                                 req_reset_width;
  logic                                 req_blanking;
  logic                                 req_reset_ctrl;
  logic                                 req_reset_pulse;
  logic                                 req_crossfade;
  logic                                 req_disagree_limit;
  logic                                 req_disagree_time;
  logic                                 req_lms_step;
  logic                                 req_lms_energy;
  logic                                 req_lms_slope;
  logic                                 req_lms_update_limit;
  logic                                 req_lms_residual_limit;
  logic                                 req_lms_count;
  logic                                 req_pair_read;

  // write requests
  assign req_capture = request_i & (index_i == IdxCapture);
  assign req_run_limit = request_i & (index_i == IdxInstRunLimit);
  assign req_density_window = request_i & (index_i == IdxInstDensityWindow);
  assign req_density_limits = request_i & (index_i == IdxInstDensityLimits);
  assign req_reset_width = request_i & (index_i == IdxResetWidth);
  assign req_blanking = request_i & (index_i == IdxBlanking);
  assign req_reset_ctrl = request_i & (index_i == IdxResetCtrl);
  assign req_reset_pulse = request_i & strb_i[0] & (index_i == IdxResetPulse);
  assign req_crossfade = request_i & (index_i == IdxPairCrossfade);
  assign req_disagree_limit = request_i & (index_i == IdxPairDisagreeLimit);
  assign req_disagree_time = request_i & (index_i == IdxPairDisagreeTime);
  assign req_lms_step = request_i & (index_i == IdxPairLmsStep);
  assign req_lms_energy = request_i & (index_i == IdxPairLmsEnergy);
  assign req_lms_slope = request_i & (index_i == IdxPairLmsSlope);
  assign req_lms_update_limit = request_i & (index_i == IdxPairLmsUpdateLimit);
  assign req_lms_residual_limit = request_i & (index_i == IdxPairLmsResidualLimit);
  assign req_lms_count = request_i & (index_i == IdxPairLmsCount);
  assign req_pair_read = request_i & (index_i == IdxPairRead);

  // range checks on values merged off the read multiplexer
  assign merged_capture_a = (capture_q.capture_a & ~byte_mask_i[PhaseW-1:0]) |
                            (wdata_i[PhaseW-1:0] & byte_mask_i[PhaseW-1:0]);
  assign merged_capture_b = (capture_q.capture_b & ~byte_mask_i[16+:PhaseW]) |
                            (wdata_i[16+:PhaseW] & byte_mask_i[16+:PhaseW]);
  assign merged_density_window = (inst_q.density_window & ~byte_mask_i[7:0]) |
                                 (wdata_i[7:0] & byte_mask_i[7:0]);

  assign capture_refuse = run_i || (merged_capture_a > LastPhase) || (merged_capture_b > LastPhase);
  assign density_window_refuse = merged_density_window == '0;
  assign reset_pulse_refuse = 32'(wdata_i[StreamW-1:0]) >= NumStreams;

  assign refuse_o = (req_capture & capture_refuse) |
                    (req_density_window & density_window_refuse) |
                    (req_reset_pulse & reset_pulse_refuse);

  // modulator interface and combiner settings
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '{capture_a: DefaultCapture, capture_b: DefaultCapture};
      reset_stream_q <= '0;
      inst_q <= inst_cfg_t'{
          run_limit: 16'd64,
          density_window: 8'd16,
          density_low: 12'd12,
          density_high: 12'd244,
          reset_width: 16'd100,
          blanking: 16'd64,
          auto_reset: 1'b0
      };
      pair_q <= pair_cfg_t'{
          crossfade_length: 16'd64,
          disagree_limit: 24'h08_0000,
          disagree_time: 16'd256
      };
    end else if (commit_i) begin
      if (req_capture && !capture_refuse) begin
        capture_q.capture_a <= merged_capture_a;
        capture_q.capture_b <= merged_capture_b;
      end
      if (req_reset_pulse && !reset_pulse_refuse) reset_stream_q <= wdata_i[StreamW-1:0];
      if (req_run_limit) inst_q.run_limit <= merged_i[15:0];
      if (req_density_window && !density_window_refuse)
        inst_q.density_window <= merged_density_window;
      if (req_density_limits) begin
        inst_q.density_low  <= merged_i[11:0];
        inst_q.density_high <= merged_i[27:16];
      end
      if (req_reset_width) inst_q.reset_width <= merged_i[15:0];
      if (req_blanking) inst_q.blanking <= merged_i[15:0];
      if (req_reset_ctrl) inst_q.auto_reset <= merged_i[0];
      if (req_crossfade) pair_q.crossfade_length <= merged_i[15:0];
      if (req_disagree_limit) pair_q.disagree_limit <= merged_i[23:0];
      if (req_disagree_time) pair_q.disagree_time <= merged_i[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_pulse_valid_q <= 1'b0;
    end else begin
      reset_pulse_valid_q <= commit_i & req_reset_pulse & ~reset_pulse_refuse;
    end
  end

  // pair estimator settings, direct like the combiner's
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lms_q               <= btm_pair_pkg::DefaultLmsCfg;
      pair_read_channel_q <= '0;
      pair_read_select_q  <= '0;
    end else if (commit_i) begin
      if (req_lms_step) begin
        lms_q.mu_gain      <= merged_i[3:0];
        lms_q.mu_delay     <= merged_i[7:4];
        lms_q.energy_shift <= merged_i[11:8];
        lms_q.metric_shift <= merged_i[15:12];
      end
      if (req_lms_energy) lms_q.energy_threshold <= merged_i[30:0];
      if (req_lms_slope) lms_q.slope_threshold <= merged_i[30:0];
      if (req_lms_update_limit) lms_q.update_limit <= merged_i[30:0];
      if (req_lms_residual_limit) lms_q.residual_limit <= merged_i[30:0];
      if (req_lms_count) lms_q.converge_count <= merged_i[15:0];
      if (req_pair_read) begin
        pair_read_channel_q <= merged_i[6:0];
        pair_read_select_q  <= merged_i[9:8];
      end
    end
  end

  // a PAIR_READ write reads the estimator in its own access cycle, so the answer is there for
  // a read access that starts two cycles later
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_read_q       <= 1'b0;
      pair_read_valid_q <= 1'b0;
    end else begin
      pair_read_q <= pair_read_en_o;
      if (pair_read_q) pair_read_valid_q <= 1'b1;
    end
  end

  assign pair_read_en_o = commit_i & req_pair_read;
  assign pair_read_channel_o = wdata_i[6:0];
  assign pair_read_select_o = wdata_i[9:8];
  assign pair_read_word_o = {pair_read_q, 21'd0, pair_read_select_q, 1'b0, pair_read_channel_q};
  assign pair_read_data_word_o = pair_read_valid_q ? pair_read_data_i : '0;

  assign capture_cfg_o = capture_q;
  assign inst_cfg_o = inst_q;
  assign pair_cfg_o = pair_q;
  assign lms_cfg_o = lms_q;
  assign reset_pulse_valid_o = reset_pulse_valid_q;
  assign reset_pulse_stream_o = reset_stream_q;

  logic unused_bits;
  assign unused_bits = ^{merged_i[31], wdata_i[31:25], wdata_i[15:10], strb_i[3:1], byte_mask_i[31:25],
                         byte_mask_i[15:9]};

endmodule
