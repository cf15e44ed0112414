module btm_regs_counter #(
    parameter bit Saturate = 1'b1
) (
    input  logic        clk,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        event_i,
    output logic [31:0] count_o
);

  logic [31:0] count_q;
  logic        hold;

  // an event in the clearing cycle is counted after the clear
  assign hold = Saturate & (&count_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= {31'd0, event_i};
    end else if (event_i && !hold) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign count_o = count_q;

endmodule
