module btm_pair_fifo #(
    parameter int unsigned Depth = 8,
    parameter type ItemT = logic,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk,
    input  logic              rst_ni,
    input  logic              push_i,
    input  ItemT              push_data_i,
    input  logic              pop_i,
    output logic              valid_o,
    output ItemT              head_o,
    output logic [CountW-1:0] count_o,
    output logic              overrun_o
);

  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  ItemT              items_q     [Depth];
  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic              full;
  logic              do_push;
  logic              do_pop;

  assign full = (count_q == CountW'(Depth));
  assign do_pop = pop_i & (count_q != '0);
  assign do_push = push_i & ~full;

  // pointers and count
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (do_push) write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      if (do_pop) read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      if (do_push != do_pop) count_q <= do_push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (do_push) items_q[write_ptr_q] <= push_data_i;
  end

  assign valid_o = (count_q != '0);
  assign head_o = items_q[read_ptr_q];
  assign count_o = count_q;
  assign overrun_o = push_i & full;

endmodule
