module btm_modif
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 128,
    parameter int unsigned NumModulators = 2,
    localparam int unsigned NumStreams = NumChannels * NumModulators
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic         [     PhaseW-1:0] mod_phase_i,
    input  logic         [           31:0] mod_period_i,
    input  cfg_t                           cfg_i,
    input  capture_cfg_t                   capture_cfg_i,
    input  inst_cfg_t                      inst_cfg_i,
    input  logic                           reset_pulse_valid_i,
    input  logic         [            7:0] reset_pulse_stream_i,
    output logic                           mod_clk_a_o,
    output logic                           mod_clk_b_o,
    output logic         [ NumStreams-1:0] mod_rst_o,
    input  logic         [NumChannels-1:0] mod_data_a_i,
    input  logic         [NumChannels-1:0] mod_data_b_i,
    output logic                           word_valid_o,
    output mod_word_t                      word_o,
    input  logic                           word_ready_i,
    output logic                           instability_o,
    output logic         [            7:0] instability_stream_o,
    input  logic         [            7:0] health_stream_i,
    output logic         [            3:0] health_o,
    output logic         [           31:0] gen_start_period_o  [2],
    output logic                           overrun_o
);

  localparam int unsigned SlotW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned EntryW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam logic [SlotW-1:0] LastIndex = SlotW'(NumStreams - 1);
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(CyclesPerPeriod - 1);

  typedef enum logic [1:0] {
    StateClear = 2'd0,
    StateIdle  = 2'd1,
    StateRun   = 2'd2
  } state_e;

  state_e state_q;
  logic [SlotW-1:0] clear_index_q;
  logic [27:0] start_word_q;
  logic run;
  logic clear;
  logic rise_a;
  logic rise_b;
  logic clocks_seen;
  logic clock_a_seen_q;
  logic clock_b_seen_q;

  // both modulator clocks run before the first start word, so every group has an edge in it
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_a_seen_q <= 1'b0;
      clock_b_seen_q <= 1'b0;
    end else begin
      if (rise_a) clock_a_seen_q <= 1'b1;
      if (rise_b) clock_b_seen_q <= 1'b1;
    end
  end

  assign clocks_seen = clock_a_seen_q && clock_b_seen_q;

  // run control: clear sweep after reset and at every start
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StateClear;
      clear_index_q <= '0;
      start_word_q  <= '0;
    end else begin
      unique case (state_q)
        StateClear: begin
          if (clear_index_q != LastIndex) begin
            clear_index_q <= clear_index_q + 1'b1;
          end else if (clocks_seen) begin
            state_q      <= cfg_i.run ? StateRun : StateIdle;
            start_word_q <= {mod_period_i[31:10] + 1'b1, 6'd0};
          end
        end
        StateIdle: begin
          clear_index_q <= '0;
          if (cfg_i.run) state_q <= StateClear;
        end
        default: begin
          if (!cfg_i.run) state_q <= StateIdle;
        end
      endcase
    end
  end

  assign run   = (state_q == StateRun);
  assign clear = (state_q == StateClear);

  // only run, phase offset and generation are used here
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.rate, cfg_i.bank, cfg_i.pulse_period_ms, cfg_i.epoch_label};

  // pulsed marks are kept from the first period of the start word, so no mark of an earlier
  // period is left in a parity that a later word reads
  logic marking_q;
  logic start_word_now;
  logic mark_enable;

  assign start_word_now = (mod_period_i[31:4] == start_word_q);

  assign mark_enable = run && (marking_q || start_word_now);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      marking_q <= 1'b0;
    end else if (!run) begin
      marking_q <= 1'b0;
    end else if (start_word_now) begin
      marking_q <= 1'b1;
    end
  end

  // settings out of range act as the last phase
  logic [PhaseW-1:0] offset;
  logic [PhaseW-1:0] capture_a_q;
  logic [PhaseW-1:0] capture_b_q;

  assign offset = (cfg_i.phase_offset > LastPhase) ? LastPhase : cfg_i.phase_offset;

  // capture cycles are held while running
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_a_q <= '0;
      capture_b_q <= '0;
    end else if (!run) begin
      capture_a_q <= (capture_cfg_i.capture_a > LastPhase) ? LastPhase : capture_cfg_i.capture_a;
      capture_b_q <= (capture_cfg_i.capture_b > LastPhase) ? LastPhase : capture_cfg_i.capture_b;
    end
  end

  // modulator clocks
  btm_modif_clock u_clock_a (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .mod_phase_i(mod_phase_i),
      .offset_i   ('0),
      .mod_clk_o  (mod_clk_a_o),
      .rise_o     (rise_a)
  );

  btm_modif_clock u_clock_b (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .mod_phase_i(mod_phase_i),
      .offset_i   (offset),
      .mod_clk_o  (mod_clk_b_o),
      .rise_o     (rise_b)
  );

  // capture and packing per group
  logic [NumModulators-1:0] held;
  logic [NumModulators-1:0] held_generation;
  logic [              7:0] held_word        [NumModulators];
  logic [NumModulators-1:0] group_overrun;
  logic [NumModulators-1:0] first_valid;
  logic [             27:0] first_word       [NumModulators];
  logic [NumModulators-1:0] first_generation;
  logic [        WordW-1:0] bank_data        [            2];
  logic [NumModulators-1:0] bank_read;
  logic                     consume;
  logic                     read_active;
  logic [      StreamW-1:0] read_stream;
  logic                     issue_valid;
  logic [      StreamW-1:0] issue_stream;
  logic                     issue_group;
  logic [       EntryW-1:0] issue_entry;
  logic                     issue_generation;
  logic                     issue_decay;
  logic                     issue_parity;

  for (genvar g = 0; g < NumModulators; g++) begin : gen_group
    logic                   rise;
    logic [     PhaseW-1:0] capture;
    logic [NumChannels-1:0] data;
    logic                   slot_valid;
    logic [           31:0] slot_label;
    logic                   slot_fill;
    logic [NumChannels-1:0] slot_bits;
    logic [NumChannels-1:0] slot_fill_bits;

    assign rise = (g == 0) ? rise_a : rise_b;
    assign capture = (g == 0) ? capture_a_q : capture_b_q;
    assign data = (g == 0) ? mod_data_a_i : mod_data_b_i;
    assign bank_read[g] = issue_valid && (issue_group == 1'(g));

    btm_modif_capture #(
        .NumChannels(NumChannels)
    ) u_capture (
        .clk             (clk),
        .rst_ni          (rst_ni),
        .rise_i          (rise),
        .mod_period_i    (mod_period_i),
        .capture_i       (capture),
        .mod_data_i      (data),
        .slot_valid_o    (slot_valid),
        .slot_label_o    (slot_label),
        .slot_fill_o     (slot_fill),
        .slot_bits_o     (slot_bits),
        .slot_fill_bits_o(slot_fill_bits)
    );

    btm_modif_buffer #(
        .NumChannels  (NumChannels),
        .NumModulators(NumModulators),
        .Group        (g)
    ) u_buffer (
        .clk               (clk),
        .rst_ni            (rst_ni),
        .run_i             (run),
        .start_word_i      (start_word_q),
        .generation_i      (cfg_i.generation),
        .slot_valid_i      (slot_valid),
        .slot_label_i      (slot_label),
        .slot_fill_i       (slot_fill),
        .slot_bits_i       (slot_bits),
        .slot_fill_bits_i  (slot_fill_bits),
        .rd_en_i           (bank_read[g]),
        .rd_entry_i        (issue_entry),
        .rd_data_o         (bank_data[g]),
        .held_o            (held[g]),
        .held_generation_o (held_generation[g]),
        .held_word_o       (held_word[g]),
        .consume_i         (consume),
        .read_active_i     (read_active),
        .read_stream_i     (read_stream),
        .read_issue_i      (issue_valid),
        .first_valid_o     (first_valid[g]),
        .first_word_o      (first_word[g]),
        .first_generation_o(first_generation[g]),
        .overrun_o         (group_overrun[g])
    );
  end

  // start period of each generation, from group A because B starts on the same word
  logic [31:0] gen_start_period_q[2];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_start_period_q[0] <= '0;
      gen_start_period_q[1] <= '0;
    end else if (first_valid[0]) begin
      gen_start_period_q[first_generation[0]] <= {first_word[0], 4'd0};
    end
  end

  assign gen_start_period_o = gen_start_period_q;

  // group B reports the same first words, which the checker compares through the rounds
  logic unused_first_b;
  assign unused_first_b = ^{first_valid[NumModulators-1], first_word[NumModulators-1],
                            first_generation[NumModulators-1]};

  // without group B its clock still runs and its inputs are ignored
  if (NumModulators == 1) begin : gen_no_b
    logic unused_b;
    assign unused_b = ^{mod_data_b_i, capture_b_q};
    assign bank_data[1] = '0;
  end

  // rounds of words in stream order
  logic      serial_overrun;
  logic      out_valid;
  mod_word_t out_word;

  btm_modif_serial #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) u_serial (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .run_i             (run),
      .held_i            (held),
      .held_generation_i (held_generation),
      .held_word_i       (held_word[0]),
      .consume_o         (consume),
      .read_active_o     (read_active),
      .read_stream_o     (read_stream),
      .issue_valid_o     (issue_valid),
      .issue_stream_o    (issue_stream),
      .issue_group_o     (issue_group),
      .issue_entry_o     (issue_entry),
      .issue_generation_o(issue_generation),
      .issue_decay_o     (issue_decay),
      .issue_parity_o    (issue_parity),
      .out_valid_i       (out_valid),
      .out_word_i        (out_word),
      .word_valid_o      (word_valid_o),
      .word_o            (word_o),
      .word_ready_i      (word_ready_i),
      .overrun_o         (serial_overrun)
  );

  // instability detection
  logic               mark_read;
  logic [StreamW-1:0] mark_stream;
  logic               mark_parity;
  logic               mark;
  logic               request_valid;
  logic [StreamW-1:0] request_stream;

  btm_modif_detect #(
      .NumStreams(NumStreams)
  ) u_detect (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .run_i               (run),
      .clear_i             (clear),
      .clear_index_i       (clear_index_q),
      .inst_cfg_i          (inst_cfg_i),
      .issue_valid_i       (issue_valid),
      .issue_stream_i      (issue_stream),
      .issue_group_i       (issue_group),
      .issue_generation_i  (issue_generation),
      .issue_decay_i       (issue_decay),
      .issue_parity_i      (issue_parity),
      .bank_a_i            (bank_data[0]),
      .bank_b_i            (bank_data[1]),
      .mark_read_o         (mark_read),
      .mark_stream_o       (mark_stream),
      .mark_parity_o       (mark_parity),
      .mark_i              (mark),
      .out_valid_o         (out_valid),
      .out_word_o          (out_word),
      .instability_o       (instability_o),
      .instability_stream_o(instability_stream_o),
      .request_valid_o     (request_valid),
      .request_stream_o    (request_stream),
      .health_stream_i     (health_stream_i),
      .health_o            (health_o)
  );

  // modulator reset pulses
  btm_modif_pulse #(
      .NumStreams(NumStreams)
  ) u_pulse (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .mod_phase_i    (mod_phase_i),
      .period_parity_i(mod_period_i[4]),
      .mark_enable_i  (mark_enable),
      .reset_width_i  (inst_cfg_i.reset_width),
      .host_valid_i   (reset_pulse_valid_i),
      .host_stream_i  (reset_pulse_stream_i),
      .auto_valid_i   (request_valid),
      .auto_stream_i  (request_stream),
      .mark_clear_i   (clear),
      .mark_read_i    (mark_read),
      .mark_stream_i  (mark_stream),
      .mark_parity_i  (mark_parity),
      .mark_o         (mark),
      .mod_rst_o      (mod_rst_o)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_o <= 1'b0;
    end else begin
      overrun_o <= (|group_overrun) || serial_overrun;
    end
  end

endmodule
