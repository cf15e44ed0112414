module btm_hb_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              push_i,
    input  T                  data_i,
    input  logic              pop_i,
    output T                  data_o,
    output logic              valid_o,
    output logic              full_o,
    output logic [CountW-1:0] count_o,
    output logic              overrun_o
);

  T                  store_q [Depth];
  logic [  PtrW-1:0] write_q;
  logic [  PtrW-1:0] read_q;
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;

  assign valid_o = (count_q != '0);
  assign full_o = (count_q == CountW'(Depth));
  assign count_o = count_q;
  assign data_o = store_q[read_q];
  // a full queue takes a push in the cycle its head leaves
  assign pop = pop_i && valid_o;
  assign push = push_i && (!full_o || pop);
  assign overrun_o = push_i && full_o && !pop;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) write_q <= (write_q == PtrW'(Depth - 1)) ? '0 : write_q + 1'b1;
      if (pop) read_q <= (read_q == PtrW'(Depth - 1)) ? '0 : read_q + 1'b1;
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  // storage is datapath, so no reset
  always_ff @(posedge clk) begin
    if (push && !flush_i) store_q[write_q] <= data_i;
  end

endmodule
