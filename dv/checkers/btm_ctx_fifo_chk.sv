module btm_ctx_fifo_chk
  import btm_pkg::*;
#(
    parameter  int unsigned SlotW = 7,
    localparam int unsigned PtrW  = SlotW + 1
) (
    input logic             clk,
    input logic             rst_ni,
    input logic             push_valid_i,
    input logic             pop_i,
    input logic             read_i,
    input logic [SlotW-1:0] read_slot_i,
    input logic             read_valid_i,
    input logic [ PtrW-1:0] head_i,
    input logic [ PtrW-1:0] tail_i,
    input logic [ PtrW-1:0] count_i,
    input logic             overrun_o
);

  logic [SlotW-1:0] read_offset;

  assign read_offset = read_slot_i - head_i[SlotW-1:0];

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_ni)
    push_valid_i |-> 32'(count_i) < ContextDepth)
  else $error("context pushed into a full FIFO");

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_ni) pop_i |-> count_i != '0)
  else $error("context popped from an empty FIFO");

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(count_i) <= ContextDepth && count_i == PtrW'(tail_i - head_i))
  else $error("FIFO count %0d out of range", count_i);

  read_present :
  assert property (@(posedge clk) disable iff (!rst_ni) read_i |-> PtrW'(read_offset) < count_i)
  else $error("read of slot %0d, which holds no context", read_slot_i);

  read_latency :
  assert property (@(posedge clk) disable iff (!rst_ni) read_i |-> ##2 read_valid_i)
  else $error("read data not returned two cycles after the grant");

  overrun_when_full :
  assert property (@(posedge clk) disable iff (!rst_ni) overrun_o |-> $past(
      push_valid_i && 32'(count_i) == ContextDepth
  ))
  else $error("overrun strobe without a push into a full FIFO");

  cover_push_pop :
  cover property (@(posedge clk) disable iff (!rst_ni) push_valid_i && pop_i);

  cover_deep :
  cover property (@(posedge clk) disable iff (!rst_ni) 32'(count_i) >= 64);

endmodule

bind btm_ctx_fifo btm_ctx_fifo_chk #(
    .SlotW(SlotW)
) u_btm_ctx_fifo_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .pop_i       (pop_i),
    .read_i      (read),
    .read_slot_i (read_slot_i),
    .read_valid_i(read_valid_o),
    .head_i      (head_q),
    .tail_i      (tail_q),
    .count_i     (count),
    .overrun_o   (overrun_o)
);
