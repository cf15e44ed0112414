module btm_pair_lms_mult #(
    parameter  int unsigned AW = 24,
    parameter  int unsigned BW = 24,
    localparam int unsigned PW = AW + BW
) (
    input  logic                 clk,
    input  logic        [   2:0] en_i,
    input  logic signed [AW-1:0] a_i,
    input  logic signed [BW-1:0] b_i,
    output logic signed [PW-1:0] product_o
);

  localparam int unsigned LowW = BW / 2;
  localparam int unsigned HighW = BW - LowW;
  localparam int unsigned PartLowW = AW + LowW + 1;
  localparam int unsigned PartHighW = AW + HighW;
  localparam int unsigned UpperW = PW - LowW;
  localparam int unsigned SplitW = UpperW / 2;
  localparam int unsigned TopW = UpperW - SplitW;

  logic signed [PartLowW-1:0] part_low_q;
  logic signed [PartHighW-1:0] part_high_q;
  logic signed [UpperW-1:0] shifted_low;
  logic signed [UpperW-1:0] high_wide;
  logic [SplitW:0] sum_low;
  logic [SplitW:0] sum_low_q;
  logic [TopW-1:0] high_top_q;
  logic [TopW-1:0] shifted_top_q;
  logic [LowW-1:0] bits_low_q;
  logic [LowW-1:0] bits_low_2q;
  logic [SplitW-1:0] sum_low_2q;
  logic [TopW-1:0] sum_top_q;

  // two partial products of b's halves
  always_ff @(posedge clk) begin
    if (en_i[0]) begin
      part_low_q  <= a_i * $signed({1'b0, b_i[LowW-1:0]});
      part_high_q <= a_i * $signed(b_i[BW-1:LowW]);
    end
  end

  // upper bits in two halves, the carry registered between them
  assign shifted_low = UpperW'(part_low_q >>> LowW);
  assign high_wide = UpperW'(part_high_q);
  assign sum_low = {1'b0, shifted_low[SplitW-1:0]} + {1'b0, high_wide[SplitW-1:0]};

  always_ff @(posedge clk) begin
    if (en_i[1]) begin
      sum_low_q     <= sum_low;
      high_top_q    <= high_wide[UpperW-1:SplitW];
      shifted_top_q <= shifted_low[UpperW-1:SplitW];
      bits_low_q    <= part_low_q[LowW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (en_i[2]) begin
      sum_top_q   <= high_top_q + shifted_top_q + TopW'(sum_low_q[SplitW]);
      sum_low_2q  <= sum_low_q[SplitW-1:0];
      bits_low_2q <= bits_low_q;
    end
  end

  assign product_o = {sum_top_q, sum_low_2q, bits_low_2q};

endmodule
