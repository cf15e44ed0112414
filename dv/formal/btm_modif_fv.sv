module btm_modif_fv
  import btm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_ni,
    input logic      [PhaseW-1:0] slot_phase_a,
    input logic      [PhaseW-1:0] slot_phase_b,
    input logic                   b_late,
    input logic                   bit_a,
    input logic                   bit_b,
    input logic                   word_ready,
    input logic                   mark,
    input inst_cfg_t              inst_cfg,
    input logic      [       7:0] health_stream
);

  localparam int unsigned NumChannels = 1;
  localparam int unsigned NumModulators = 2;
  localparam int unsigned NumStreams = NumChannels * NumModulators;
  localparam int unsigned EntryW = 1;
  localparam int unsigned CountW = 8;
  localparam int unsigned StallW = 13;
  localparam logic [27:0] StartWord = 28'd1;
  // stalls per round that the interface tolerates at M = 2
  localparam int unsigned StallBudget = 5100 - 2 * NumStreams;

  // slots of the two groups, one per modulator period at a fixed capture phase each
  logic [     PhaseW-1:0] phase_q;
  logic [     CountW-1:0] count_q              [2];
  logic [     CountW-1:0] periods_q;
  logic [            5:0] elapsed_q;
  logic                   slot                 [2];
  logic [           31:0] slot_label           [2];
  logic [NumChannels-1:0] slot_bits            [2];
  logic [     PhaseW-1:0] slot_phase_a_q;
  logic [     PhaseW-1:0] slot_phase_b_q;
  logic                   b_late_q;
  logic                   initialized_q = 1'b0;
  logic                   checked_q = 1'b0;

  always_ff @(posedge clk) begin
    initialized_q  <= 1'b1;
    checked_q      <= rst_ni;
    slot_phase_a_q <= slot_phase_a;
    slot_phase_b_q <= slot_phase_b;
    b_late_q       <= b_late;
  end

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  env_phases :
  assume property (@(posedge clk) slot_phase_a < PhaseW'(CyclesPerPeriod) &&
      slot_phase_b < PhaseW'(CyclesPerPeriod) && (!initialized_q ||
      (slot_phase_a == slot_phase_a_q && slot_phase_b == slot_phase_b_q && b_late == b_late_q)));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q    <= '0;
      periods_q  <= '0;
      elapsed_q  <= '0;
      count_q[0] <= '0;
      count_q[1] <= '0;
    end else begin
      phase_q <= (phase_q == PhaseW'(CyclesPerPeriod - 1)) ? '0 : phase_q + 1'b1;
      if (phase_q == PhaseW'(CyclesPerPeriod - 1)) periods_q <= periods_q + 1'b1;
      if (phase_q == PhaseW'(CyclesPerPeriod - 1) && elapsed_q != '1) elapsed_q <= elapsed_q + 1'b1;
      for (int g = 0; g < 2; g++) if (slot[g]) count_q[g] <= count_q[g] + 1'b1;
    end
  end

  always_comb begin
    slot[0] = (phase_q == slot_phase_a);
    slot[1] = (phase_q == slot_phase_b);
    slot_label[0] = 32'(count_q[0]);
    slot_label[1] = 32'(count_q[1]) - 32'(b_late);
    slot_bits[0] = bit_a;
    slot_bits[1] = bit_b;
  end

  // units under proof: both holding buffers, the serializer and the detector between them
  logic      [        1:0] held;
  logic      [        1:0] held_generation;
  logic      [        7:0] held_word          [2];
  logic      [        1:0] group_overrun;
  logic      [  WordW-1:0] bank_data          [2];
  logic      [        1:0] bank_read;
  logic                    consume;
  logic                    read_active;
  logic      [StreamW-1:0] read_stream;
  logic                    issue_valid;
  logic      [StreamW-1:0] issue_stream;
  logic                    issue_group;
  logic      [ EntryW-1:0] issue_entry;
  logic                    issue_generation;
  logic                    issue_decay;
  logic                    issue_parity;
  logic                    out_valid;
  mod_word_t               out_word;
  logic                    word_valid;
  mod_word_t               word;
  logic                    serial_overrun;
  logic                    mark_read;
  logic      [StreamW-1:0] mark_stream;
  logic                    mark_parity;
  logic                    instability;
  logic      [StreamW-1:0] instability_stream;
  logic                    request_valid;
  logic      [StreamW-1:0] request_stream;
  logic      [HealthW-1:0] health;

  // first words of a generation are not part of these proofs
  logic      [        1:0] first_valid;
  logic      [       27:0] first_word         [2];
  logic      [        1:0] first_generation;

  for (genvar g = 0; g < 2; g++) begin : g_group
    assign bank_read[g] = issue_valid && (issue_group == 1'(g));

    btm_modif_buffer #(
        .NumChannels  (NumChannels),
        .NumModulators(NumModulators),
        .Group        (g)
    ) u_buffer (
        .clk               (clk),
        .rst_ni            (rst_ni),
        .run_i             (1'b1),
        .start_word_i      (StartWord),
        .generation_i      (1'b0),
        .slot_valid_i      (slot[g]),
        .slot_label_i      (slot_label[g]),
        .slot_fill_i       (1'b0),
        .slot_bits_i       (slot_bits[g]),
        .slot_fill_bits_i  ('0),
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

  btm_modif_serial #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) u_serial (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .run_i             (1'b1),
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
      .word_valid_o      (word_valid),
      .word_o            (word),
      .word_ready_i      (word_ready),
      .overrun_o         (serial_overrun)
  );

  btm_modif_detect #(
      .NumStreams(NumStreams)
  ) u_detect (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .run_i               (1'b1),
      .clear_i             (1'b0),
      .clear_index_i       ('0),
      .inst_cfg_i          (inst_cfg),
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
      .instability_o       (instability),
      .instability_stream_o(instability_stream),
      .request_valid_o     (request_valid),
      .request_stream_o    (request_stream),
      .health_stream_i     (health_stream),
      .health_o            (health)
  );

  // stalls beyond the sinc's own pace of one word per two cycles, counted per round
  logic              take;
  logic              take_q;
  logic [StallW-1:0] stall_q;
  logic              stall;

  assign take  = word_valid && word_ready;
  assign stall = !word_ready && !take_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q  <= 1'b0;
      stall_q <= '0;
    end else begin
      take_q <= take;
      if (consume) stall_q <= StallW'(stall);
      else if (stall && stall_q != '1) stall_q <= stall_q + 1'b1;
    end
  end

  env_stall_budget :
  assume property (@(posedge clk) !rst_ni || 32'(stall_q) <= StallBudget);

  // stream expected on the sinc side
  logic [StreamW-1:0] expect_stream_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_stream_q <= '0;
    end else if (take) begin
      expect_stream_q <= (expect_stream_q == StreamW'(NumStreams - 1)) ? '0 : expect_stream_q + 1'b1;
    end
  end

  logic past_ok;
  assign past_ok = rst_ni && checked_q;

  // time since the last round start and since each group's last word was copied
  localparam int unsigned TimeW = 14;
  localparam int unsigned WordCycles = 16 * CyclesPerPeriod;
  localparam int unsigned HeldLimit = 2 * CyclesPerPeriod + 16;
  localparam int unsigned OtherWordGap = WordCycles - 2 * CyclesPerPeriod - 16;
  localparam int unsigned RoundSlack = 2 * (4 + 2 * NumStreams) + 2;

  logic [TimeW-1:0] since_consume_q;
  logic [      3:0] round_pops_q;
  logic [      3:0] round_pushes_q;
  logic [      2:0] round_fill_q;
  logic [TimeW-1:0] since_copy_q     [2];
  logic [      1:0] copied_q;
  logic [      1:0] started_q;
  logic             consumed_q;
  logic [      1:0] copy_start;
  logic [TimeW-1:0] since_slot       [2];
  logic [TimeW-1:0] expect_since_copy[2];
  logic [      3:0] periods          [2];
  logic [TimeW-1:0] elapsed          [2];

  assign copy_start[0] = slot[0] && slot_label[0][3:0] == 4'hf && g_group[0].u_buffer.packing_q;
  assign copy_start[1] = slot[1] && slot_label[1][3:0] == 4'hf && g_group[1].u_buffer.packing_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      since_consume_q <= '0;
      round_pops_q    <= '0;
      round_pushes_q  <= '0;
      round_fill_q    <= '0;
      since_copy_q[0] <= '0;
      since_copy_q[1] <= '0;
      copied_q        <= '0;
      started_q       <= '0;
      consumed_q      <= 1'b0;
    end else begin
      if (consume) consumed_q <= 1'b1;
      since_consume_q <= consume ? '0 : (since_consume_q == '1) ? since_consume_q : since_consume_q + 1'b1;
      if (consume) begin
        round_pops_q   <= 4'(take);
        round_pushes_q <= 4'(out_valid);
        round_fill_q   <= u_serial.fill_q;
      end else begin
        if (take && round_pops_q != '1) round_pops_q <= round_pops_q + 1'b1;
        if (out_valid && round_pushes_q != '1) round_pushes_q <= round_pushes_q + 1'b1;
      end
      for (int g = 0; g < 2; g++) begin
        if (copy_start[g]) since_copy_q[g] <= '0;
        else if (since_copy_q[g] != '1) since_copy_q[g] <= since_copy_q[g] + 1'b1;
        if (copy_start[g]) copied_q[g] <= 1'b1;
        if (slot[g] && slot_label[g][31:4] == StartWord && slot_label[g][3:0] == '0)
          started_q[g] <= 1'b1;
      end
    end
  end

  // cycles since the slot with nibble 15, from the slot count and the phase
  always_comb begin
    for (int g = 0; g < 2; g++) begin
      since_slot[g] = TimeW'((g == 0) ? ((phase_q >= slot_phase_a) ? phase_q - slot_phase_a :
          phase_q + PhaseW'(CyclesPerPeriod) - slot_phase_a) :
          ((phase_q >= slot_phase_b) ? phase_q - slot_phase_b :
          phase_q + PhaseW'(CyclesPerPeriod) - slot_phase_b));
      periods[g] = (since_slot[g] == '0) ? slot_label[g][3:0] + 1'b1 : slot_label[g][3:0];
      elapsed[g] = TimeW'(32'(periods[g]) * CyclesPerPeriod) + since_slot[g];
      expect_since_copy[g] = (elapsed[g] == '0) ? TimeW'(WordCycles - 1) : elapsed[g] - 1'b1;
    end
  end

  // invariants that tie the model to the units' own state, for the induction
  lemma_sync :
  assert property (@(posedge clk) !rst_ni || (phase_q < PhaseW'(CyclesPerPeriod) &&
      (!copied_q[0] || g_group[0].u_buffer.packing_q) && (!copied_q[1] || g_group[1].u_buffer.packing_q) &&
      (!copied_q[0] || since_copy_q[0] == expect_since_copy[0]) &&
       (!copied_q[1] || since_copy_q[1] == expect_since_copy[1])));

  lemma_round :
  assert property (@(posedge clk) !rst_ni || !u_serial.active_q ||
      (32'(since_consume_q) <= 32'(stall_q) + 2 * (32'(round_pops_q) + 32'(u_serial.stream_q)) + 2 &&
       32'(round_pops_q) + 32'(u_serial.fill_q) == 32'(round_fill_q) + 32'(round_pushes_q) &&
       32'(round_pushes_q) + 32'(u_serial.inflight_q) == 32'(u_serial.stream_q) &&
       32'(round_fill_q) <= 4 && 32'(since_consume_q) <= 32'(stall_q) + RoundSlack &&
       32'(since_copy_q[0]) <= 32'(since_consume_q) + HeldLimit &&
       32'(since_copy_q[1]) <= 32'(since_consume_q) + HeldLimit));

  logic [2:0] detect_count;
  assign detect_count = 3'(u_detect.p1_valid_q) + 3'(u_detect.p2_valid_q) +
      3'(u_detect.p3_valid_q) + 3'(u_detect.p4_valid_q) + 3'(u_detect.p5_valid_q);

  lemma_serial :
  assert property (@(posedge clk) !rst_ni ||
      (u_serial.inflight_q == detect_count && 32'(u_serial.fill_q) + 32'(u_serial.inflight_q) <= 4 &&
       u_serial.write_ptr_q - u_serial.read_ptr_q == u_serial.fill_q[1:0] &&
       32'(u_serial.stream_q) <= NumStreams && (!u_serial.active_q || 32'(u_serial.stream_q) < NumStreams) &&
       (!u_detect.p1_valid_q || u_serial.slot_q) &&
       (!u_detect.p2_valid_q || !u_serial.slot_q) && (!u_detect.p3_valid_q || u_serial.slot_q) &&
       (!u_detect.p4_valid_q || !u_serial.slot_q) && (!u_detect.p5_valid_q || u_serial.slot_q)));

  lemma_start :
  assert property (@(posedge clk) !rst_ni ||
      (count_q[0] == periods_q + CountW'(phase_q > slot_phase_a) &&
       count_q[1] == periods_q + CountW'(phase_q > slot_phase_b) &&
       (elapsed_q == '1 || CountW'(elapsed_q) == periods_q) &&
       (started_q[0] == (32'(count_q[0]) > 16 || elapsed_q > 6'd17)) &&
       (started_q[1] == (32'(count_q[1]) > 16 + 32'(b_late) || elapsed_q > 6'd18)) &&
       (copied_q[0] == (32'(count_q[0]) > 31 || elapsed_q > 6'd32)) &&
       (copied_q[1] == (32'(count_q[1]) > 31 + 32'(b_late) || elapsed_q > 6'd33)) &&
       g_group[0].u_buffer.packing_q == started_q[0] && g_group[1].u_buffer.packing_q == started_q[1] &&
       (!held[0] || copied_q[0]) && (!held[1] || copied_q[1]) &&
       (!u_serial.active_q || (copied_q == 2'b11 && held == 2'b00)) && (!g_group[0].u_buffer.copy_busy_q || copied_q[0]) &&
       (!g_group[1].u_buffer.copy_busy_q || copied_q[1])));

  lemma_held :
  assert property (@(posedge clk) !rst_ni ||
      ((!(copied_q[0] && since_copy_q[0] < since_consume_q) || held[0] ||
        g_group[0].u_buffer.copy_busy_q) &&
       (!(copied_q[1] && since_copy_q[1] < since_consume_q) || held[1] ||
        g_group[1].u_buffer.copy_busy_q) &&
       (!held[0] || since_copy_q[0] < since_consume_q) &&
       (!held[1] || since_copy_q[1] < since_consume_q) &&
       (consumed_q || (!u_serial.active_q && u_serial.inflight_q == '0 && u_serial.fill_q == '0 &&
        (since_consume_q == '1 || 32'(since_consume_q) == 32'(elapsed_q) * CyclesPerPeriod +
         32'(phase_q)))) &&
       (!consumed_q || copied_q == 2'b11) &&
       g_group[0].u_buffer.copy_busy_q == (copied_q[0] && since_copy_q[0] == '0) &&
       g_group[1].u_buffer.copy_busy_q == (copied_q[1] && since_copy_q[1] == '0) &&
       !g_group[0].u_buffer.defer_q && !g_group[1].u_buffer.defer_q &&
       (!consumed_q || (32'(since_copy_q[0]) <= 32'(since_consume_q) + HeldLimit &&
                        32'(since_copy_q[1]) <= 32'(since_consume_q) + HeldLimit)) &&
       (!held[0] || 32'(since_copy_q[0]) <= HeldLimit) &&
       (!held[1] || 32'(since_copy_q[1]) <= HeldLimit) &&
       (!(held[0] && !held[1]) || !copied_q[1] ||
        32'(since_copy_q[1]) > 32'(since_copy_q[0]) + OtherWordGap ||
        g_group[1].u_buffer.copy_busy_q) &&
       (!(held[1] && !held[0]) || !copied_q[0] ||
        32'(since_copy_q[0]) > 32'(since_copy_q[1]) + OtherWordGap ||
        g_group[0].u_buffer.copy_busy_q)));

  // words in flight, counted from reset, so each one has its place in the stream order
  logic [2:0] issued_q;
  logic [2:0] popped_q;
  logic [1:0] unread_q;
  logic [2:0] stage_younger[6];
  logic [5:1] stage_valid;
  logic [StreamW-1:0] stage_stream[6];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      popped_q <= '0;
      unread_q <= '0;
    end else begin
      if (issue_valid) issued_q <= issued_q + 1'b1;
      if (take) popped_q <= popped_q + 1'b1;
      for (int g = 0; g < 2; g++) begin
        if (copy_start[g]) unread_q[g] <= 1'b1;
        else if (bank_read[g]) unread_q[g] <= 1'b0;
      end
    end
  end

  always_comb begin
    stage_valid = {
      u_detect.p5_valid_q,
      u_detect.p4_valid_q,
      u_detect.p3_valid_q,
      u_detect.p2_valid_q,
      u_detect.p1_valid_q
    };
    stage_stream[0] = '0;
    stage_stream[1] = u_detect.p1_info_q.stream;
    stage_stream[2] = u_detect.p2_info_q.stream;
    stage_stream[3] = u_detect.p3_info_q.stream;
    stage_stream[4] = u_detect.p4_info_q.stream;
    stage_stream[5] = out_word.stream;
    stage_younger[0] = '0;
    for (int k = 1; k <= 5; k++) stage_younger[k] = stage_younger[k-1] + 3'(stage_valid[k]);
  end

  logic order_ok;
  always_comb begin
    order_ok = (issued_q - popped_q == u_serial.fill_q + u_serial.inflight_q);
    for (int k = 1; k <= 5; k++) begin
      if (stage_valid[k])
        order_ok &= (stage_stream[k] == StreamW'(issued_q[0] ^ stage_younger[k][0]));
    end
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < u_serial.fill_q) begin
        order_ok &= (u_serial.queue_q[u_serial.read_ptr_q + 2'(i)].stream == StreamW'(popped_q[0] ^ 1'(i)));
      end
    end
    order_ok &= (!u_serial.active_q || u_serial.stream_q == StreamW'(issued_q[0]));
    order_ok &= (u_serial.active_q || issued_q[0] == 1'b0);
    order_ok &= (expect_stream_q == StreamW'(popped_q[0]));
    for (int g = 0; g < 2; g++) begin
      order_ok &= (unread_q[g] == (held[g] || since_copy_q[g] == '0 && copied_q[g] ||
          (u_serial.active_q && 32'(u_serial.stream_q) <= g)));
    end
  end

  lemma_order :
  assert property (@(posedge clk) !rst_ni || order_ok);

  // each copied word is read once, before the next copy into its entry
  hold_read_once :
  assert property (@(posedge clk) !past_ok ||
      ((!bank_read[0] || unread_q[0]) && (!bank_read[1] || unread_q[1]) &&
       (!copy_start[0] || !unread_q[0]) && (!copy_start[1] || !unread_q[1])));

  // a round issues every stream once, in stream order
  round_in_order :
  assert property (@(posedge clk) !past_ok ||
      ((!issue_valid || issue_stream == StreamW'(issued_q[0])) &&
       (!consume || issued_q[0] == 1'b0)));

  // words reach the sinc in stream order
  word_stream_order :
  assert property (@(posedge clk) !past_ok || !word_valid || word.stream == expect_stream_q);

  hold_not_overwritten :
  assert property (@(posedge clk) !past_ok || (group_overrun == '0 && !serial_overrun));

endmodule
