module btm_pair_recip #(
    parameter  int unsigned LengthW = 16,
    parameter  int unsigned WeightW = 32,
    localparam int unsigned StepW   = WeightW + 1
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic [LengthW-1:0] length_i,
    output logic [  StepW-1:0] step_o,
    output logic               valid_o
);

  localparam int unsigned RemW = LengthW + 1;
  localparam int unsigned IterW = $clog2(WeightW + 1);

  typedef enum logic [1:0] {
    RecipStart  = 2'd0,
    RecipDivide = 2'd1,
    RecipRound  = 2'd2,
    RecipDone   = 2'd3
  } recip_state_e;

  recip_state_e               state_q;
  logic         [LengthW-1:0] length_q;
  logic         [LengthW-1:0] divisor;
  logic         [LengthW-1:0] remainder_q;
  logic         [   RemW-1:0] shifted;
  logic         [LengthW-1:0] reduced;
  logic                       fits;
  logic         [WeightW-1:0] quotient_q;
  logic         [  IterW-1:0] iteration_q;
  logic         [  StepW-1:0] step_q;
  logic                       changed;

  // a length of zero behaves as one
  assign divisor = (length_q == '0) ? LengthW'(1) : length_q;
  assign changed = (length_i != length_q);

  // restoring division of 2^32 - 1, so every dividend bit is one
  assign shifted = {remainder_q, 1'b1};
  assign fits = (shifted >= {1'b0, divisor});
  assign reduced = shifted[LengthW-1:0] - divisor;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= RecipStart;
      length_q    <= '0;
      remainder_q <= '0;
      quotient_q  <= '0;
      iteration_q <= '0;
      step_q      <= '0;
    end else if (changed) begin
      state_q  <= RecipStart;
      length_q <= length_i;
    end else begin
      unique case (state_q)
        RecipStart: begin
          remainder_q <= '0;
          quotient_q  <= '0;
          iteration_q <= '0;
          state_q     <= RecipDivide;
        end
        RecipDivide: begin
          remainder_q <= fits ? reduced : shifted[LengthW-1:0];
          quotient_q  <= {quotient_q[WeightW-2:0], fits};
          iteration_q <= iteration_q + 1'b1;
          if (iteration_q == IterW'(WeightW - 1)) state_q <= RecipRound;
        end
        RecipRound: begin
          step_q  <= {1'b0, quotient_q} + 1'b1;
          state_q <= RecipDone;
        end
        default: ;
      endcase
    end
  end

  assign step_o  = step_q;
  assign valid_o = (state_q == RecipDone) & ~changed;

endmodule
