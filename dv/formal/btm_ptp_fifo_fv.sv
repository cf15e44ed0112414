module btm_ptp_fifo_fv #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 5
) (
    input logic       clk,
    input logic       rst_ni,
    input logic [1:0] push_valid,
    input logic       pop
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  // every entry carries its own number in the order of writing
  logic [Width-1:0] written_q;
  logic [Width-1:0] read_q;
  logic [Width-1:0] push_data[2];
  logic [1:0] push_ready;
  logic [1:0] push;
  logic [Width-1:0] head;
  logic [CountW-1:0] count;

  assign push = push_valid & push_ready;
  assign push_data[0] = written_q;
  assign push_data[1] = written_q + Width'(push[0]);

  btm_ptp_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_data_i (push_data),
      .push_ready_o(push_ready),
      .pop_i       (pop),
      .head_o      (head),
      .count_o     (count)
  );

  // reset in the first cycle, free afterwards
  logic initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  // counts of entries written and read
  logic popped;
  logic [CountW:0] free;

  assign popped = pop && (count != '0);
  assign free   = (CountW + 1)'(Depth) - (CountW + 1)'(count) + (CountW + 1)'(popped);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      read_q <= '0;
    end else begin
      written_q <= written_q + Width'(push[0]) + Width'(push[1]);
      read_q <= read_q + Width'(popped);
    end
  end

  // count and order
  fifo_count :
  assert property (@(posedge clk) !rst_ni || count == CountW'(written_q - read_q));

  fifo_bound :
  assert property (@(posedge clk) !rst_ni || count <= CountW'(Depth));

  fifo_head_order :
  assert property (@(posedge clk) !rst_ni || count == '0 || head == read_q);

  fifo_empty_zero :
  assert property (@(posedge clk) !rst_ni || count != '0 || head == '0);

  // an event is taken exactly when a slot is free, counting the slot of a pop and input 0 first
  fifo_ready_first :
  assert property (@(posedge clk) !rst_ni || push_ready[0] == (free != '0));

  fifo_ready_second :
  assert property (@(posedge clk) !rst_ni || push_ready[1] == (free > (CountW + 1)'(push[0])));

  // reachability
  cover_full_two :
  cover property (@(posedge clk) rst_ni && count == CountW'(Depth - 1) && push == 2'b11 && pop);

  cover_full_lost :
  cover property (@(posedge clk) rst_ni && count == CountW'(Depth) && push_valid == 2'b11 && !pop);

endmodule
