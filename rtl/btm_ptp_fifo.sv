module btm_ptp_fifo #(
    parameter  int unsigned Width  = 112,
    parameter  int unsigned Depth  = 16,
    localparam int unsigned SlotW  = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_ni,
    input  logic [       1:0] push_valid_i,
    input  logic [ Width-1:0] push_data_i [2],
    output logic [       1:0] push_ready_o,
    input  logic              pop_i,
    output logic [ Width-1:0] head_o,
    output logic [CountW-1:0] count_o
);

  localparam logic [CountW-1:0] Full = CountW'(Depth);
  localparam logic [SlotW-1:0] LastSlot = SlotW'(Depth - 1);

  logic [Width-1:0] entry_q[Depth];
  logic [SlotW-1:0] head_q;
  logic [SlotW-1:0] tail_q;
  logic [CountW-1:0] count_q;

  logic pop;
  logic [CountW:0] free;
  logic [1:0] push;
  logic [SlotW-1:0] second_slot;

  function automatic logic [SlotW-1:0] next_slot(input logic [SlotW-1:0] slot);
    return (slot == LastSlot) ? '0 : slot + 1'b1;
  endfunction

  // a pop in the same cycle frees its slot for a push, input 0 goes first
  assign pop = pop_i && (count_q != '0);
  assign free = (CountW + 1)'(Full - count_q) + (CountW + 1)'(pop);
  assign push_ready_o[0] = (free != '0);
  assign push_ready_o[1] = push[0] ? (free > (CountW + 1)'(1)) : (free != '0);
  assign push = push_valid_i & push_ready_o;
  assign second_slot = push[0] ? next_slot(tail_q) : tail_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= next_slot(head_q);
      end
      if (push[1]) begin
        tail_q <= next_slot(second_slot);
      end else if (push[0]) begin
        tail_q <= next_slot(tail_q);
      end
      count_q <= count_q + CountW'(push[0]) + CountW'(push[1]) - CountW'(pop);
    end
  end

  // the entries hold no control state, so they take no reset
  always_ff @(posedge clk) begin
    for (int i = 0; i < Depth; i++) begin
      if (push[0] && (tail_q == SlotW'(i))) begin
        entry_q[i] <= push_data_i[0];
      end else if (push[1] && (second_slot == SlotW'(i))) begin
        entry_q[i] <= push_data_i[1];
      end
    end
  end

  assign head_o  = (count_q != '0) ? entry_q[head_q] : '0;
  assign count_o = count_q;

endmodule
