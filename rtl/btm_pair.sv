module btm_pair
  import btm_pkg::*;
  import btm_pair_pkg::*;
#(
    parameter int unsigned NumChannels   = 128,
    parameter int unsigned NumModulators = 2,
    parameter bit          Estimator     = 1'b1
) (
    input  logic                                 clk,
    input  logic                                 rst_ni,
    input  cfg_t                                 cfg_i,
    input  cfg_t                                 cfg_gen_i           [2],
    input  pair_cfg_t                            pair_cfg_i,
    input  lms_cfg_t                             lms_cfg_i,
    input  logic            [   NumChannels-1:0] converged_i,
    input  logic                                 in_valid_i,
    input  grid_sample_t                         in_i,
    output logic                                 in_ready_o,
    output logic            [       StreamW-1:0] health_stream_o,
    input  logic            [       HealthW-1:0] health_i,
    output logic                                 out_valid_o,
    output channel_sample_t                      out_o,
    input  logic                                 out_ready_i,
    output logic                                 fallback_o,
    input  logic                                 trim_rd_en_i,
    input  logic            [      ChannelW-1:0] trim_rd_channel_i,
    input  logic            [     TrimTickW-1:0] trim_rd_tick_i,
    output logic signed     [         TrimW-1:0] trim_o,
    input  logic                                 readout_rd_en_i,
    input  logic            [      ChannelW-1:0] readout_rd_channel_i,
    input  logic            [ReadoutSelectW-1:0] readout_rd_select_i,
    output logic            [      ReadoutW-1:0] readout_o,
    output logic                                 overrun_o
);

  localparam int unsigned OutDepth = (NumModulators == 1) ? 2 : 8;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  if (NumChannels < 1 || NumChannels > MaxChannels) begin : g_bad_channels
    $error("NumChannels must be within 1..128");
  end
  if (NumModulators < 1 || NumModulators > MaxModulators) begin : g_bad_modulators
    $error("NumModulators must be 1 or 2");
  end

  logic                            run_q;
  logic                            start;
  logic                            out_push;
  channel_sample_t                 out_push_data;
  logic            [OutCountW-1:0] out_count;

  // the generation only travels with the samples here
  logic                            unused_cfg;
  assign unused_cfg = ^{cfg_gen_i[0], cfg_gen_i[1], cfg_i};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= cfg_i.run;
    end
  end

  assign start = cfg_i.run & ~run_q;

  if (NumModulators == 1) begin : g_single
    logic active_q;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= 1'b0;
      end else begin
        active_q <= 1'b1;
      end
    end

    assign in_ready_o = active_q & (~run_q | (out_count < OutCountW'(OutDepth)));
    assign trim_o = '0;
    assign readout_o = '0;
    assign out_push = in_valid_i & in_ready_o & run_q;
    assign health_stream_o = '0;
    assign fallback_o = 1'b0;

    always_comb begin
      out_push_data                    = '0;
      out_push_data.channel            = in_i.stream[ChannelW-1:0];
      out_push_data.sample             = in_i.sample;
      out_push_data.flags              = in_i.flags;
      out_push_data.pair.pair_settling = 1'b0;
      out_push_data.pair.source        = SourceA;
      out_push_data.generation         = in_i.generation;
      out_push_data.tag                = in_i.tag;
    end

    logic unused_single;
    assign unused_single = ^{
      start,
      pair_cfg_i,
      lms_cfg_i,
      converged_i,
      health_i,
      trim_rd_en_i,
      trim_rd_channel_i,
      trim_rd_tick_i,
      readout_rd_en_i,
      readout_rd_channel_i,
      readout_rd_select_i
    };
  end else begin : g_pair
    logic                          combiner_valid;
    logic                          combiner_ready;
    logic                          tick_hold_q;
    logic                          lms_busy;
    logic                          lms_sweep;
    logic                          front_busy;
    logic                          gain_rd_en;
    logic        [   ChannelW-1:0] gain_rd_channel;
    logic signed [      GainW-1:0] gain;
    logic        [NumChannels-1:0] converged;
    logic                          pair_valid;
    logic        [   ChannelW-1:0] pair_channel;
    sample_t                       pair_a;
    sample_t                       pair_b;
    logic                          pair_a_bad;
    logic                          pair_b_bad;
    logic                          pair_generation;

    // the next tick waits until the estimator has written every channel back,
    // so the gain, trim and convergence of a channel are never read stale
    assign in_ready_o = combiner_ready & ~tick_hold_q & ~lms_sweep;
    assign combiner_valid = in_valid_i & ~tick_hold_q & ~lms_sweep;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        tick_hold_q <= 1'b0;
      end else if (!run_q || start) begin
        tick_hold_q <= 1'b0;
      end else if (in_valid_i && in_ready_o && in_i.stream == StreamW'(2 * NumChannels - 1)) begin
        tick_hold_q <= Estimator;
      end else if (!front_busy && !lms_busy) begin
        tick_hold_q <= 1'b0;
      end
    end

    if (Estimator) begin : g_estimator
      btm_pair_lms #(
          .NumChannels(NumChannels)
      ) u_lms (
          .clk                 (clk),
          .rst_ni              (rst_ni),
          .run_i               (run_q),
          .start_i             (start),
          .lms_cfg_i           (lms_cfg_i),
          .pair_valid_i        (pair_valid),
          .pair_channel_i      (pair_channel),
          .pair_a_i            (pair_a),
          .pair_b_i            (pair_b),
          .pair_a_bad_i        (pair_a_bad),
          .pair_b_bad_i        (pair_b_bad),
          .pair_rate_i         (cfg_gen_i[pair_generation].rate),
          .busy_o              (lms_busy),
          .sweep_o             (lms_sweep),
          .converged_o         (converged),
          .gain_rd_en_i        (gain_rd_en),
          .gain_rd_channel_i   (gain_rd_channel),
          .gain_o              (gain),
          .trim_rd_en_i        (trim_rd_en_i),
          .trim_rd_channel_i   (trim_rd_channel_i),
          .trim_rd_tick_i      (trim_rd_tick_i),
          .trim_o              (trim_o),
          .readout_rd_en_i     (readout_rd_en_i),
          .readout_rd_channel_i(readout_rd_channel_i),
          .readout_rd_select_i (readout_rd_select_i),
          .readout_o           (readout_o)
      );

      logic unused_converged;
      assign unused_converged = ^converged_i;
    end else begin : g_fixed
      // without the estimator g is one, the trim zero and convergence comes from the port
      assign lms_busy = 1'b0;
      assign lms_sweep = 1'b0;
      assign converged = converged_i;
      assign gain = GainW'(1) <<< GainFracW;
      assign trim_o = '0;
      assign readout_o = '0;

      logic unused_fixed;
      assign unused_fixed = ^{
        lms_cfg_i,
        gain_rd_en,
        gain_rd_channel,
        pair_valid,
        pair_channel,
        pair_a,
        pair_b,
        pair_a_bad,
        pair_b_bad,
        pair_generation,
        trim_rd_en_i,
        trim_rd_channel_i,
        trim_rd_tick_i,
        readout_rd_en_i,
        readout_rd_channel_i,
        readout_rd_select_i
      };
    end

    btm_pair_combiner #(
        .NumChannels(NumChannels),
        .OutDepth   (OutDepth)
    ) u_combiner (
        .clk              (clk),
        .rst_ni           (rst_ni),
        .run_i            (run_q),
        .start_i          (start),
        .pair_cfg_i       (pair_cfg_i),
        .converged_i      (converged),
        .in_valid_i       (combiner_valid),
        .in_i             (in_i),
        .in_ready_o       (combiner_ready),
        .health_stream_o  (health_stream_o),
        .health_i         (health_i),
        .out_count_i      (out_count),
        .out_push_o       (out_push),
        .out_data_o       (out_push_data),
        .fallback_o       (fallback_o),
        .gain_rd_en_o     (gain_rd_en),
        .gain_rd_channel_o(gain_rd_channel),
        .gain_i           (gain),
        .front_busy_o     (front_busy),
        .pair_valid_o     (pair_valid),
        .pair_channel_o   (pair_channel),
        .pair_a_o         (pair_a),
        .pair_b_o         (pair_b),
        .pair_a_bad_o     (pair_a_bad),
        .pair_b_bad_o     (pair_b_bad),
        .pair_generation_o(pair_generation)
    );
  end

  btm_pair_fifo #(
      .Depth(OutDepth),
      .ItemT(channel_sample_t)
  ) u_out_fifo (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .push_i     (out_push),
      .push_data_i(out_push_data),
      .pop_i      (out_ready_i),
      .valid_o    (out_valid_o),
      .head_o     (out_o),
      .count_o    (out_count),
      .overrun_o  (overrun_o)
  );

endmodule
