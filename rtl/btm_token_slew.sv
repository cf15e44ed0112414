module btm_token_slew
  import btm_pkg::*;
#(
    parameter  int unsigned OffsetW = 14,
    localparam int unsigned SumW    = SlewW + 2
) (
    input  logic                        clk,
    input  logic                        advance_i,
    input  logic signed [    SlewW-1:0] slew_i,
    input  logic        [SlewRateW-1:0] slew_rate_i,
    input  logic        [  OffsetW-1:0] offset_i,
    input  logic        [     SumW-1:0] extra_i,
    output logic signed [     SumW-1:0] sum_o
);

  localparam int unsigned LowW = 32;
  localparam int unsigned HighW = SumW - LowW;
  localparam int unsigned Rows = OffsetW + 3;

  logic             subtract;
  logic [ SumW-1:0] rows       [Rows];
  logic [ SumW-1:0] rows_d     [   2];
  logic [ SumW-1:0] rows_s1_q  [   2];
  logic [ LowW-1:0] low_s2_q;
  logic             carry_s2_q;
  logic [HighW-1:0] high_s2_q  [   2];
  logic [   LowW:0] low_sum;

  // slew plus or minus offset x rate, towards zero, with the caller's row added;
  // each negated product row needs a +1, which the constant row collects
  assign subtract = ~slew_i[SlewW-1];

  always_comb begin
    rows[0] = SumW'(slew_i);
    for (int unsigned i = 0; i < OffsetW; i++) begin
      rows[i+1] = (offset_i[i] ? (SumW'(slew_rate_i) << i) : '0) ^ {SumW{subtract}};
    end
    rows[OffsetW+1] = extra_i;
    rows[OffsetW+2] = subtract ? SumW'(OffsetW) : '0;
  end

  btm_fir_csa_tree #(
      .Inputs (Rows),
      .Outputs(2),
      .Width  (SumW)
  ) u_tree (
      .rows_i(rows),
      .rows_o(rows_d)
  );

  // carry-propagate over two stages, low word first
  assign low_sum = (LowW + 1)'(rows_s1_q[0][LowW-1:0]) + (LowW + 1)'(rows_s1_q[1][LowW-1:0]);

  always_ff @(posedge clk) begin
    if (advance_i) begin
      rows_s1_q    <= rows_d;
      low_s2_q     <= low_sum[LowW-1:0];
      carry_s2_q   <= low_sum[LowW];
      high_s2_q[0] <= rows_s1_q[0][SumW-1:LowW];
      high_s2_q[1] <= rows_s1_q[1][SumW-1:LowW];
      sum_o        <= {high_s2_q[0] + high_s2_q[1] + HighW'(carry_s2_q), low_s2_q};
    end
  end

endmodule
