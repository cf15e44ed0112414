module btm_dfe
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 128,
    parameter int unsigned NumModulators = 2,
    parameter int unsigned MaxTaps = 256,
    localparam int unsigned NumStreams = NumChannels * NumModulators
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // modulators
    output logic                   mod_clk_a_o,
    output logic                   mod_clk_b_o,
    output logic [ NumStreams-1:0] mod_rst_o,
    input  logic [NumChannels-1:0] mod_data_a_i,
    input  logic [NumChannels-1:0] mod_data_b_i,
    // time
    input  logic                   timepulse_i,
    // apb4 slave
    input  logic [      AddrW-1:0] paddr,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [           31:0] pwdata,
    input  logic [            3:0] pstrb,
    input  logic [            2:0] pprot,
    output logic                   pready,
    output logic [           31:0] prdata,
    output logic                   pslverr,
    // axi4-stream master
    output logic [           63:0] tdata,
    output logic [            7:0] tkeep,
    output logic                   tlast,
    output logic                   tvalid,
    input  logic                   tready,
    // misc
    output logic                   test_dac_o,
    output logic                   irq_o
);

  // supported builds
  if (NumChannels < 1 || NumChannels > MaxChannels || NumModulators < 1 ||
      NumModulators > MaxModulators || NumStreams > MaxStreams || MaxTaps < MinTaps ||
      MaxTaps > MaxTapsLimit || MaxTaps % 2 != 0) begin : g_bad_build
    $error(
        "btm_dfe: unsupported build %0d channels, %0d modulators, %0d taps",
        NumChannels,
        NumModulators,
        MaxTaps
    );
  end

  logic rst_sync_n;

  // time base
  logic [CycleW-1:0] timebase_regs_cycle;
  logic [PhaseW-1:0] timebase_modif_phase;
  logic [31:0] timebase_modif_period;
  logic timebase_regs_pulse_valid;
  pulse_t timebase_regs_pulse;
  logic timebase_regs_glitch;
  logic timebase_regs_missed;
  logic timebase_regs_holdover;
  logic timebase_regs_tracking;
  logic timebase_regs_holdover_enter;

  // registers
  logic [31:0] regs_timebase_window;
  logic [7:0] regs_timebase_miss_limit;
  logic regs_timebase_next_label_valid;
  logic [LabelW-1:0] regs_timebase_next_label;
  cfg_t regs_cfg;
  cfg_t regs_cfg_gen[2];
  logic regs_epoch;
  bank_cfg_t regs_bank_cfg[2];
  capture_cfg_t regs_modif_capture_cfg;
  inst_cfg_t regs_modif_inst_cfg;
  pair_cfg_t regs_pair_cfg;
  logic regs_modif_reset_pulse_valid;
  logic [StreamW-1:0] regs_modif_reset_pulse_stream;
  logic regs_fir_coef_write_valid;
  coef_write_t regs_fir_coef_write;
  logic [GroupDelayW-1:0] regs_group_delay_rd_data;

  // data path
  logic modif_sinc_valid;
  mod_word_t modif_sinc_word;
  logic sinc_modif_ready;
  logic modif_regs_instability;
  logic [StreamW-1:0] modif_regs_instability_stream;
  logic [StreamW-1:0] pair_modif_health_stream;
  logic [HealthW-1:0] modif_pair_health;

  logic sinc_droop_valid;
  stream_sample_t sinc_droop_sample;
  logic droop_sinc_ready;

  logic droop_hb_valid;
  stream_sample_t droop_hb_sample;
  logic hb_droop_ready;

  logic hb_local_valid;
  stream_sample_t hb_local_sample;
  logic hb_local_ready;
  logic hb_grid_in_valid;
  grid_sample_t hb_grid_in_sample;
  logic hb_grid_in_ready;

  logic hb_pair_valid;
  grid_sample_t hb_pair_sample;
  logic pair_hb_ready;

  logic pair_fir_valid;
  channel_sample_t pair_fir_sample;
  logic fir_pair_ready;
  logic pair_regs_fallback;

  logic fir_framer_valid;
  channel_sample_t fir_framer_sample;
  logic framer_fir_ready;

  logic framer_regs_gap;
  logic framer_regs_record;
  logic framer_regs_generation;

  logic [OverrunCount-1:0] unit_regs_overrun;

  btm_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  btm_timebase u_timebase (
      .clk               (clk),
      .rst_ni            (rst_sync_n),
      .timepulse_i       (timepulse_i),
      .cfg_i             (regs_cfg),
      .window_i          (regs_timebase_window),
      .miss_limit_i      (regs_timebase_miss_limit),
      .next_label_valid_i(regs_timebase_next_label_valid),
      .next_label_i      (regs_timebase_next_label),
      .cycle_o           (timebase_regs_cycle),
      .mod_phase_o       (timebase_modif_phase),
      .mod_period_o      (timebase_modif_period),
      .pulse_valid_o     (timebase_regs_pulse_valid),
      .pulse_o           (timebase_regs_pulse),
      .glitch_o          (timebase_regs_glitch),
      .missed_o          (timebase_regs_missed),
      .holdover_o        (timebase_regs_holdover),
      .tracking_o        (timebase_regs_tracking),
      .holdover_enter_o  (timebase_regs_holdover_enter)
  );

  btm_regs #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators),
      .MaxTaps      (MaxTaps)
  ) u_regs (
      .clk                     (clk),
      .rst_ni                  (rst_sync_n),
      .paddr_i                 (paddr),
      .psel_i                  (psel),
      .penable_i               (penable),
      .pwrite_i                (pwrite),
      .pwdata_i                (pwdata),
      .pstrb_i                 (pstrb),
      .pprot_i                 (pprot),
      .pready_o                (pready),
      .prdata_o                (prdata),
      .pslverr_o               (pslverr),
      .irq_o                   (irq_o),
      .cycle_i                 (timebase_regs_cycle),
      .pulse_valid_i           (timebase_regs_pulse_valid),
      .pulse_i                 (timebase_regs_pulse),
      .glitch_i                (timebase_regs_glitch),
      .missed_i                (timebase_regs_missed),
      .holdover_i              (timebase_regs_holdover),
      .tracking_i              (timebase_regs_tracking),
      .holdover_enter_i        (timebase_regs_holdover_enter),
      .window_o                (regs_timebase_window),
      .miss_limit_o            (regs_timebase_miss_limit),
      .next_label_valid_o      (regs_timebase_next_label_valid),
      .next_label_o            (regs_timebase_next_label),
      .cfg_o                   (regs_cfg),
      .cfg_gen_o               (regs_cfg_gen),
      .epoch_o                 (regs_epoch),
      .bank_cfg_o              (regs_bank_cfg),
      .capture_cfg_o           (regs_modif_capture_cfg),
      .inst_cfg_o              (regs_modif_inst_cfg),
      .pair_cfg_o              (regs_pair_cfg),
      .reset_pulse_valid_o     (regs_modif_reset_pulse_valid),
      .reset_pulse_stream_o    (regs_modif_reset_pulse_stream),
      .coef_write_valid_o      (regs_fir_coef_write_valid),
      .coef_write_o            (regs_fir_coef_write),
      .instability_i           (modif_regs_instability),
      .instability_stream_i    (modif_regs_instability_stream),
      .pair_fallback_i         (pair_regs_fallback),
      .gap_i                   (framer_regs_gap),
      .record_i                (framer_regs_record),
      .framer_generation_i     (framer_regs_generation),
      .overrun_i               (unit_regs_overrun),
      .group_delay_rd_en_i     (1'b0),
      .group_delay_rd_channel_i('0),
      .group_delay_rd_data_o   (regs_group_delay_rd_data)
  );

  btm_modif #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) u_modif (
      .clk                 (clk),
      .rst_ni              (rst_sync_n),
      .mod_phase_i         (timebase_modif_phase),
      .mod_period_i        (timebase_modif_period),
      .cfg_i               (regs_cfg),
      .capture_cfg_i       (regs_modif_capture_cfg),
      .inst_cfg_i          (regs_modif_inst_cfg),
      .reset_pulse_valid_i (regs_modif_reset_pulse_valid),
      .reset_pulse_stream_i(regs_modif_reset_pulse_stream),
      .mod_clk_a_o         (mod_clk_a_o),
      .mod_clk_b_o         (mod_clk_b_o),
      .mod_rst_o           (mod_rst_o),
      .mod_data_a_i        (mod_data_a_i),
      .mod_data_b_i        (mod_data_b_i),
      .word_valid_o        (modif_sinc_valid),
      .word_o              (modif_sinc_word),
      .word_ready_i        (sinc_modif_ready),
      .instability_o       (modif_regs_instability),
      .instability_stream_o(modif_regs_instability_stream),
      .health_stream_i     (pair_modif_health_stream),
      .health_o            (modif_pair_health),
      .overrun_o           (unit_regs_overrun[OverrunModif])
  );

  // the test unit will drive the injection point
  btm_sinc #(
      .NumStreams(NumStreams)
  ) u_sinc (
      .clk            (clk),
      .rst_ni         (rst_sync_n),
      .cfg_i          (regs_cfg),
      .word_valid_i   (modif_sinc_valid),
      .word_i         (modif_sinc_word),
      .word_ready_o   (sinc_modif_ready),
      .sample_valid_o (sinc_droop_valid),
      .sample_o       (sinc_droop_sample),
      .sample_ready_i (droop_sinc_ready),
      .inject_enable_i(1'b0),
      .inject_mask_i  ('0),
      .inject_sample_i('0),
      .overrun_o      (unit_regs_overrun[OverrunSinc])
  );

  btm_droop #(
      .NumStreams(NumStreams)
  ) u_droop (
      .clk        (clk),
      .rst_ni     (rst_sync_n),
      .cfg_i      (regs_cfg),
      .in_valid_i (sinc_droop_valid),
      .in_i       (sinc_droop_sample),
      .in_ready_o (droop_sinc_ready),
      .out_valid_o(droop_hb_valid),
      .out_o      (droop_hb_sample),
      .out_ready_i(hb_droop_ready),
      .overrun_o  (unit_regs_overrun[OverrunDroop])
  );

  btm_halfband #(
      .NumStreams(NumStreams)
  ) u_halfband (
      .clk          (clk),
      .rst_ni       (rst_sync_n),
      .cfg_i        (regs_cfg),
      .cfg_gen_i    (regs_cfg_gen),
      .droop_valid_i(droop_hb_valid),
      .droop_i      (droop_hb_sample),
      .droop_ready_o(hb_droop_ready),
      .local_valid_o(hb_local_valid),
      .local_o      (hb_local_sample),
      .local_ready_i(hb_local_ready),
      .grid_valid_i (hb_grid_in_valid),
      .grid_i       (hb_grid_in_sample),
      .grid_ready_o (hb_grid_in_ready),
      .grid_valid_o (hb_pair_valid),
      .grid_o       (hb_pair_sample),
      .grid_ready_i (pair_hb_ready),
      .overrun_o    (unit_regs_overrun[OverrunHalfband])
  );

  // no resampler yet: H(r+1) outputs go straight back in as H6 jobs, untagged
  assign hb_grid_in_valid = hb_local_valid;
  assign hb_local_ready   = hb_grid_in_ready;
  always_comb begin
    hb_grid_in_sample = '0;
    hb_grid_in_sample.stream = hb_local_sample.stream;
    hb_grid_in_sample.sample = hb_local_sample.sample;
    hb_grid_in_sample.flags = hb_local_sample.flags;
    hb_grid_in_sample.generation = hb_local_sample.generation;
  end

  btm_pair #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) u_pair (
      .clk            (clk),
      .rst_ni         (rst_sync_n),
      .cfg_i          (regs_cfg),
      .cfg_gen_i      (regs_cfg_gen),
      .pair_cfg_i     (regs_pair_cfg),
      .converged_i    ('0),
      .in_valid_i     (hb_pair_valid),
      .in_i           (hb_pair_sample),
      .in_ready_o     (pair_hb_ready),
      .health_stream_o(pair_modif_health_stream),
      .health_i       (modif_pair_health),
      .out_valid_o    (pair_fir_valid),
      .out_o          (pair_fir_sample),
      .out_ready_i    (fir_pair_ready),
      .fallback_o     (pair_regs_fallback),
      .overrun_o      (unit_regs_overrun[OverrunPair])
  );

  btm_final_fir #(
      .NumChannels(NumChannels),
      .MaxTaps    (MaxTaps)
  ) u_final_fir (
      .clk               (clk),
      .rst_ni            (rst_sync_n),
      .cfg_i             (regs_cfg),
      .cfg_gen_i         (regs_cfg_gen),
      .bank_cfg_i        (regs_bank_cfg),
      .coef_write_valid_i(regs_fir_coef_write_valid),
      .coef_write_i      (regs_fir_coef_write),
      .in_valid_i        (pair_fir_valid),
      .in_i              (pair_fir_sample),
      .in_ready_o        (fir_pair_ready),
      .out_valid_o       (fir_framer_valid),
      .out_o             (fir_framer_sample),
      .out_ready_i       (framer_fir_ready),
      .overrun_o         (unit_regs_overrun[OverrunFinal])
  );

  btm_framer #(
      .NumChannels(NumChannels)
  ) u_framer (
      .clk         (clk),
      .rst_ni      (rst_sync_n),
      .cfg_i       (regs_cfg),
      .cfg_gen_i   (regs_cfg_gen),
      .in_valid_i  (fir_framer_valid),
      .in_i        (fir_framer_sample),
      .in_ready_o  (framer_fir_ready),
      .tdata_o     (tdata),
      .tkeep_o     (tkeep),
      .tlast_o     (tlast),
      .tvalid_o    (tvalid),
      .tready_i    (tready),
      .gap_o       (framer_regs_gap),
      .record_o    (framer_regs_record),
      .generation_o(framer_regs_generation),
      .overrun_o   (unit_regs_overrun[OverrunFramer])
  );

  // the test unit will drive the test dac
  assign test_dac_o = 1'b0;

endmodule
