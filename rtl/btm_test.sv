module btm_test
  import btm_pkg::*;
#(
    parameter  int unsigned NumChannels   = 128,
    parameter  int unsigned NumModulators = 2,
    localparam int unsigned NumStreams    = NumChannels * NumModulators
) (
    input  logic                                  clk,
    input  logic                                  rst_ni,
    input  logic    [       31:0]                 mod_period_i,
    input  logic    [ PhaseW-1:0]                 mod_phase_i,
    input  logic                                  req_i,
    input  logic                                  write_i,
    input  logic    [        5:0]                 addr_i,
    input  logic    [       31:0]                 wdata_i,
    input  logic    [        3:0]                 strb_i,
    output logic    [       31:0]                 rdata_o,
    output logic                                  error_o,
    output logic    [        1:0]                 inject_enable_o,
    output logic    [        1:0][MaxStreams-1:0] inject_mask_o,
    output sample_t [        1:0]                 inject_sample_o,
    output logic                                  test_dac_o,
    input  logic                                  clip_valid_i,
    input  logic    [StreamW-1:0]                 clip_stream_i,
    input  logic                                  instability_i,
    input  logic    [StreamW-1:0]                 instability_stream_i
);

  typedef enum logic [5:0] {
    TestRegCtrl             = 6'd0,
    TestRegAmplitude        = 6'd1,
    TestRegPeriod           = 6'd2,
    TestRegFreq             = 6'd3,
    TestRegStart            = 6'd4,
    TestRegStatus           = 6'd5,
    TestRegMask0            = 6'd8,
    TestRegMask7            = 6'd15,
    TestRegDacCtrl          = 6'd16,
    TestRegCountSelect      = 6'd20,
    TestRegClipCount        = 6'd21,
    TestRegInstabilityCount = 6'd22,
    TestRegCountClear       = 6'd23,
    TestRegCountStatus      = 6'd24
  } reg_e;

  typedef struct packed {
    logic       enable;
    logic [1:0] mode;
  } test_ctrl_t;

  localparam logic [23:0] DefaultPeriodWords = 24'd64;
  localparam logic [31:0] DefaultFreq = 32'h0400_0000;
  localparam logic [MaxStreams-1:0] StreamMask = {
    {(MaxStreams - NumStreams) {1'b0}}, {NumStreams{1'b1}}
  };
  localparam logic [1:0] ModeReserved = 2'd3;

  // configuration
  test_ctrl_t                  ctrl_q;
  logic       [          22:0] amplitude_q;
  logic       [          23:0] period_words_q;
  logic       [          31:0] freq_q;
  logic       [MaxStreams-1:0] mask_q;
  logic                        dac_enable_q;
  logic       [   StreamW-1:0] count_select_q;

  // status from the engines
  logic       [          27:0] start_word;
  logic                        restart_pending;
  logic                        dac_restart_pending;
  logic                        dac_running;
  logic                        injecting;
  logic                        snapshot_load;
  logic       [          15:0] snapshot_clip_next;
  logic       [          15:0] snapshot_instability_next;
  logic       [          15:0] snapshot_clip;
  logic       [          15:0] snapshot_instability;
  logic                        clearing;
  logic                        lost;

  // register read values
  logic       [          31:0] reg_value;
  logic                        reg_mapped;
  logic                        reg_writable;
  logic       [           2:0] mask_word;

  assign mask_word = addr_i[2:0];

  always_comb begin
    reg_value = '0;
    reg_mapped = 1'b1;
    reg_writable = 1'b1;
    unique case (addr_i) inside
      TestRegCtrl: reg_value = {27'd0, ctrl_q.enable, 2'd0, ctrl_q.mode};
      TestRegAmplitude: reg_value = 32'(amplitude_q);
      TestRegPeriod: reg_value = 32'(period_words_q);
      TestRegFreq: reg_value = freq_q;
      TestRegStart: begin
        reg_value = 32'(start_word);
        reg_writable = 1'b0;
      end
      TestRegStatus: begin
        reg_value = {28'd0, dac_running, injecting, dac_restart_pending, restart_pending};
        reg_writable = 1'b0;
      end
      [TestRegMask0 : TestRegMask7]: reg_value = mask_q[32*mask_word+:32];
      TestRegDacCtrl: reg_value = {31'd0, dac_enable_q};
      TestRegCountSelect: reg_value = 32'(count_select_q);
      TestRegClipCount: begin
        reg_value = 32'(snapshot_load ? snapshot_clip_next : snapshot_clip);
        reg_writable = 1'b0;
      end
      TestRegInstabilityCount: begin
        reg_value = 32'(snapshot_load ? snapshot_instability_next : snapshot_instability);
        reg_writable = 1'b0;
      end
      TestRegCountClear: reg_value = '0;
      TestRegCountStatus: begin
        reg_value = {30'd0, lost, clearing};
        reg_writable = 1'b0;
      end
      default: begin
        reg_mapped   = 1'b0;
        reg_writable = 1'b0;
      end
    endcase
  end

  // write merge and refusal, judged in the request cycle
  logic [31:0] byte_mask;
  logic [31:0] merged;
  logic        refused;
  logic        accepted_write;

  always_comb begin
    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{strb_i[b]}};
  end

  assign merged = (addr_i == TestRegCountClear) ? (wdata_i & byte_mask) :
                  ((reg_value & ~byte_mask) | (wdata_i & byte_mask));

  always_comb begin
    refused = 1'b0;
    unique case (addr_i)
      TestRegCtrl: refused = (merged[1:0] == ModeReserved);
      TestRegPeriod: refused = (merged[23:0] == '0);
      TestRegCountSelect: refused = (32'(merged[StreamW-1:0]) >= NumStreams);
      default: refused = 1'b0;
    endcase
  end

  assign accepted_write = req_i && write_i && reg_writable && !refused && (strb_i != '0);

  // response, one cycle after the request
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_o <= '0;
      error_o <= 1'b0;
    end else begin
      rdata_o <= (req_i && !write_i && reg_mapped) ? reg_value : '0;
      error_o <= req_i && (!reg_mapped || (write_i && (!reg_writable || refused)));
    end
  end

  // an accepted write takes effect at the end of the following cycle
  logic        apply_q;
  logic [ 5:0] apply_addr_q;
  logic [31:0] apply_value_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q <= 1'b0;
      apply_addr_q <= '0;
      apply_value_q <= '0;
    end else begin
      apply_q <= accepted_write;
      if (accepted_write) begin
        apply_addr_q  <= addr_i;
        apply_value_q <= merged;
      end
    end
  end

  logic apply_ctrl;
  logic apply_dac;
  logic apply_select;
  logic apply_clear;

  assign apply_ctrl   = apply_q && (apply_addr_q == TestRegCtrl);
  assign apply_dac    = apply_q && (apply_addr_q == TestRegDacCtrl);
  assign apply_select = apply_q && (apply_addr_q == TestRegCountSelect);
  assign apply_clear  = apply_q && (apply_addr_q == TestRegCountClear);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      amplitude_q <= '0;
      period_words_q <= DefaultPeriodWords;
      freq_q <= DefaultFreq;
      mask_q <= '0;
      dac_enable_q <= 1'b0;
      count_select_q <= '0;
    end else if (apply_q) begin
      unique case (apply_addr_q) inside
        TestRegCtrl: ctrl_q <= '{enable: apply_value_q[4], mode: apply_value_q[1:0]};
        TestRegAmplitude: amplitude_q <= apply_value_q[22:0];
        TestRegPeriod: period_words_q <= apply_value_q[23:0];
        TestRegFreq: freq_q <= apply_value_q;
        [TestRegMask0 : TestRegMask7]: begin
          mask_q[32*apply_addr_q[2:0]+:32] <= apply_value_q & StreamMask[32*apply_addr_q[2:0]+:32];
        end
        TestRegDacCtrl: dac_enable_q <= apply_value_q[0];
        TestRegCountSelect: count_select_q <= apply_value_q[StreamW-1:0];
        default: ;
      endcase
    end
  end

  btm_test_signal u_signal (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .mod_period_i         (mod_period_i),
      .mod_phase_i          (mod_phase_i),
      .mode_i               (ctrl_q.mode),
      .enable_i             (ctrl_q.enable),
      .amplitude_i          (amplitude_q),
      .period_words_i       (period_words_q),
      .freq_i               (freq_q),
      .mask_i               (mask_q),
      .dac_enable_i         (dac_enable_q),
      .restart_i            (apply_ctrl),
      .dac_restart_i        (apply_dac),
      .inject_enable_o      (inject_enable_o),
      .inject_mask_o        (inject_mask_o),
      .inject_sample_o      (inject_sample_o),
      .injecting_o          (injecting),
      .test_dac_o           (test_dac_o),
      .start_word_o         (start_word),
      .restart_pending_o    (restart_pending),
      .dac_restart_pending_o(dac_restart_pending),
      .dac_running_o        (dac_running)
  );

  btm_test_count #(
      .NumStreams(NumStreams)
  ) u_count (
      .clk                        (clk),
      .rst_ni                     (rst_ni),
      .clip_valid_i               (clip_valid_i),
      .clip_stream_i              (clip_stream_i),
      .instability_i              (instability_i),
      .instability_stream_i       (instability_stream_i),
      .select_stream_i            (apply_select ? apply_value_q[StreamW-1:0] : count_select_q),
      .select_i                   (apply_select),
      .clear_selected_i           (apply_clear && apply_value_q[0] && !apply_value_q[1]),
      .clear_all_i                (apply_clear && apply_value_q[1]),
      .snapshot_load_o            (snapshot_load),
      .snapshot_clip_next_o       (snapshot_clip_next),
      .snapshot_instability_next_o(snapshot_instability_next),
      .snapshot_clip_o            (snapshot_clip),
      .snapshot_instability_o     (snapshot_instability),
      .clearing_o                 (clearing),
      .lost_o                     (lost)
  );

endmodule
