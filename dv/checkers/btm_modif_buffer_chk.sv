module btm_modif_buffer_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 1,
    parameter int unsigned EntryW = 1
) (
    input logic              clk,
    input logic              rst_ni,
    input logic              run_i,
    input logic              slot_valid_i,
    input logic [      31:0] slot_label_i,
    input logic              packing_q,
    input logic              copy_busy_q,
    input logic [EntryW-1:0] copy_entry_q,
    input logic              defer_q,
    input logic              rd_en_i,
    input logic [EntryW-1:0] rd_entry_i,
    input logic              overrun_o
);

  bit expect_overrun;
  initial expect_overrun = $test$plusargs("modif_expect_overrun");

  // entries written by a copy and not yet read by the serializer
  logic [NumChannels-1:0] unread_q;
  logic                   write_unread;
  logic [           31:0] last_label_q;

  assign write_unread = run_i && copy_busy_q && unread_q[copy_entry_q] &&
      !(rd_en_i && (rd_entry_i == copy_entry_q));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q <= '0;
    end else if (!run_i) begin
      unread_q <= '0;
    end else begin
      unread_q <= (unread_q & ~(rd_en_i ? (NumChannels'(1) << rd_entry_i) : '0)) |
          (copy_busy_q ? (NumChannels'(1) << copy_entry_q) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_label_q <= '0;
    end else if (slot_valid_i) begin
      last_label_q <= slot_label_i;
    end
  end

  // holding bank
  hold_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_ni || expect_overrun) !write_unread);

  hold_overrun_reported :
  assert property (@(posedge clk) disable iff (!rst_ni) write_unread |=> overrun_o);

  hold_overrun_exact :
  assert property (@(posedge clk) disable iff (!rst_ni) overrun_o |-> $past(write_unread));

  hold_read_once :
  assert property (@(posedge clk) disable iff (!rst_ni || expect_overrun)
    (run_i && rd_en_i) |-> unread_q[rd_entry_i]);

  // packing
  no_slot_during_copy :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (run_i && slot_valid_i) |-> (!copy_busy_q && !defer_q));

  labels_step_by_one_or_two :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (run_i && packing_q && slot_valid_i) |->
      (((slot_label_i - last_label_q) == 32'd1) || ((slot_label_i - last_label_q) == 32'd2)));

endmodule

bind btm_modif_buffer btm_modif_buffer_chk #(
    .NumChannels(NumChannels),
    .EntryW     (EntryW)
) u_buffer_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .run_i       (run_i),
    .slot_valid_i(slot_valid_i),
    .slot_label_i(slot_label_i),
    .packing_q   (packing_q),
    .copy_busy_q (copy_busy_q),
    .copy_entry_q(copy_entry_q),
    .defer_q     (defer_q),
    .rd_en_i     (rd_en_i),
    .rd_entry_i  (rd_entry_i),
    .overrun_o   (overrun_o)
);
