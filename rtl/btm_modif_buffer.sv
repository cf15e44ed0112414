module btm_modif_buffer
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 1,
    parameter int unsigned NumModulators = 2,
    parameter int unsigned Group = 0,
    localparam int unsigned EntryW = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input  logic                   clk,
    input  logic                   rst_ni,
    input  logic                   run_i,
    input  logic [           27:0] start_word_i,
    input  logic                   generation_i,
    // capture slots
    input  logic                   slot_valid_i,
    input  logic [           31:0] slot_label_i,
    input  logic                   slot_fill_i,
    input  logic [NumChannels-1:0] slot_bits_i,
    input  logic [NumChannels-1:0] slot_fill_bits_i,
    // holding bank read port
    input  logic                   rd_en_i,
    input  logic [     EntryW-1:0] rd_entry_i,
    output logic [      WordW-1:0] rd_data_o,
    // serializer
    output logic                   held_o,
    output logic                   held_generation_o,
    output logic [            7:0] held_word_o,
    input  logic                   consume_i,
    input  logic                   read_active_i,
    input  logic [    StreamW-1:0] read_stream_i,
    input  logic                   read_issue_i,
    // first word of a generation
    output logic                   first_valid_o,
    output logic [           27:0] first_word_o,
    output logic                   first_generation_o,
    output logic                   overrun_o
);

  localparam int unsigned PosW = $clog2(WordW);
  localparam logic [PosW-1:0] LastPos = PosW'(WordW - 1);
  localparam logic [EntryW-1:0] LastEntry = EntryW'(NumChannels - 1);

  logic [ WordW-1:0] pack_q            [NumChannels];
  logic              packing_q;
  logic              generation_q;
  logic              word_generation_q;
  logic [       7:0] word_number_q;
  logic              copy_busy_q;
  logic [EntryW-1:0] copy_entry_q;
  logic              defer_q;
  logic              defer_write;

  logic [  PosW-1:0] pos_new;
  logic [  PosW-1:0] pos_fill;
  logic [      27:0] word_new;
  logic              start_now;
  logic              write_new;
  logic              write_fill;
  logic              complete_new;
  logic              complete_fill;
  logic              word_begins;

  assign pos_new = slot_label_i[PosW-1:0];
  assign pos_fill = pos_new - 1'b1;
  assign word_new = slot_label_i[31:PosW];

  // packing starts at the first bit of the start word, which a fill may provide
  assign start_now = run_i && !packing_q && (word_new == start_word_i) &&
      ((pos_new == '0) || (slot_fill_i && (pos_new == PosW'(1))));

  // a fill that completes a word defers the new bit 0 until the word has been copied
  assign complete_fill = packing_q && slot_fill_i && (pos_new == '0);
  assign complete_new = (packing_q || start_now) && (pos_new == LastPos);
  assign write_new = (packing_q || start_now) && !complete_fill;
  assign write_fill = slot_fill_i && (packing_q || (start_now && (pos_new == PosW'(1))));
  assign word_begins = (write_new && (pos_new == '0)) || (write_fill && (pos_new == PosW'(1))) ||
      complete_fill;
  assign defer_write = defer_q && !copy_busy_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      packing_q <= 1'b0;
    end else if (!run_i) begin
      packing_q <= 1'b0;
    end else if (slot_valid_i && start_now) begin
      packing_q <= 1'b1;
    end
  end

  // generation of the word in packing, and of the word being copied
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q      <= 1'b0;
      word_generation_q <= 1'b0;
      word_number_q     <= '0;
    end else if (slot_valid_i) begin
      if (word_begins) generation_q <= generation_i;
      if (complete_new || complete_fill) begin
        word_generation_q <= generation_q;
        word_number_q     <= complete_fill ? word_new[7:0] - 1'b1 : word_new[7:0];
      end
    end
  end

  // a generation begins with the word whose bit 0 slot first sees it, or with the start word
  logic first_word;

  assign first_word = slot_valid_i && word_begins && (start_now || (generation_i != generation_q));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_o      <= 1'b0;
      first_word_o       <= '0;
      first_generation_o <= 1'b0;
    end else begin
      first_valid_o <= first_word;
      if (first_word) begin
        first_word_o       <= word_new;
        first_generation_o <= generation_i;
      end
    end
  end

  // packing registers, shifted down the chain into the holding bank
  logic [WordW-1:0] new_mask;
  logic [WordW-1:0] fill_mask;
  logic [WordW-1:0] defer_mask;
  logic [WordW-1:0] pack_d     [NumChannels];
  logic             pack_en;

  assign new_mask = (slot_valid_i && write_new) ? (WordW'(1) << pos_new) : '0;
  assign fill_mask = (slot_valid_i && write_fill) ? (WordW'(1) << pos_fill) : '0;
  assign defer_mask = defer_write ? WordW'(1) : '0;
  assign pack_en = copy_busy_q || defer_write || (slot_valid_i && (write_new || write_fill));

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (copy_busy_q) begin
        pack_d[ch] = (ch == NumChannels - 1) ? pack_q[ch] : pack_q[(ch+1)%NumChannels];
      end else begin
        pack_d[ch] = (pack_q[ch] & ~(new_mask | fill_mask | defer_mask)) |
            ({WordW{slot_bits_i[ch]}} & (new_mask | defer_mask)) |
            ({WordW{slot_fill_bits_i[ch]}} & fill_mask);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pack_en) pack_q <= pack_d;
  end

  // copy into the holding bank, one entry per cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_busy_q  <= 1'b0;
      copy_entry_q <= '0;
      defer_q      <= 1'b0;
    end else begin
      if (slot_valid_i && (complete_new || complete_fill)) begin
        copy_busy_q  <= 1'b1;
        copy_entry_q <= '0;
      end else if (copy_busy_q) begin
        copy_busy_q  <= (copy_entry_q != LastEntry);
        copy_entry_q <= copy_entry_q + 1'b1;
      end
      if (slot_valid_i && complete_fill) begin
        defer_q <= 1'b1;
      end else if (defer_write) begin
        defer_q <= 1'b0;
      end
    end
  end

  btm_ram_1r1w #(
      .Depth(NumChannels),
      .Width(WordW)
  ) u_hold (
      .clk      (clk),
      .wr_en_i  (copy_busy_q),
      .wr_addr_i(copy_entry_q),
      .wr_data_i(pack_q[0]),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_entry_i),
      .rd_data_o(rd_data_o)
  );

  // a word waits for its round once the copy is done
  logic copy_last;
  assign copy_last = copy_busy_q && (copy_entry_q == LastEntry);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_o            <= 1'b0;
      held_generation_o <= 1'b0;
      held_word_o       <= '0;
    end else if (!run_i) begin
      held_o <= 1'b0;
    end else if (copy_last) begin
      held_o            <= 1'b1;
      held_generation_o <= word_generation_q;
      held_word_o       <= word_number_q;
    end else if (consume_i) begin
      held_o <= 1'b0;
    end
  end

  // an entry is unread from its copy until the serializer issues its stream
  logic [StreamW:0] entry_stream;
  logic             entry_unread;

  assign entry_stream = (StreamW + 1)'(copy_entry_q) * (StreamW + 1)'(NumModulators) +
      (StreamW + 1)'(Group);
  assign entry_unread = held_o ||
      (read_active_i && ((entry_stream > (StreamW + 1)'(read_stream_i)) ||
                         ((entry_stream == (StreamW + 1)'(read_stream_i)) && !read_issue_i)));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_o <= 1'b0;
    end else begin
      overrun_o <= run_i && copy_busy_q && entry_unread;
    end
  end

endmodule
