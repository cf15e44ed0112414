module btm_token_datapath
  import btm_pkg::*;
#(
    parameter int unsigned FractionW = 30,
    parameter int unsigned OffsetW   = 14
) (
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         advance_i,
    input  logic                         job_valid_i,
    input  grid_token_t                  job_token_i,
    input  logic        [ FractionW-1:0] job_fraction_i,
    input  logic        [  GridPosW-1:0] job_position_i,
    input  logic        [  TickLenW-1:0] job_tick_length_i,
    input  logic signed [     SlewW-1:0] job_slew_i,
    input  logic        [ SlewRateW-1:0] job_slew_rate_i,
    input  logic signed [     SlewW-1:0] job_tick_slew_i,
    input  logic        [ SlewRateW-1:0] job_tick_slew_rate_i,
    input  logic        [   OffsetW-1:0] job_tick_offset_i,
    input  logic        [SlewLimitW-1:0] job_slew_limit_i,
    output logic                         token_valid_o,
    output grid_token_t                  token_o
);

  localparam int unsigned Stages = 7;
  localparam int unsigned SumW = SlewW + 2;
  localparam int unsigned WideW = 96;
  localparam int unsigned HalfW = 32;
  localparam int unsigned ProductRows = FractionW + 1;
  localparam int unsigned MiddleRows = 6;
  localparam int unsigned SlewShift = 8;
  localparam int unsigned LimitW = SlewLimitW + SlewShift;
  localparam int unsigned SignStages = 3;

  logic        [    Stages:1] valid_q;
  grid_token_t                side_q       [     Stages];
  logic        [SignStages:1] slew_sign_q;
  logic        [SignStages:1] tick_sign_q;

  logic        [    SumW-1:0] tick_extra;
  logic        [  LimitW-1:0] limit_scaled;
  logic signed [    SumW-1:0] tick_sum;
  logic                       slewing;
  logic signed [    SumW-1:0] slew_sum;
  logic signed [    SumW-1:0] slew_clamped;

  logic        [   WideW-1:0] product_rows [ProductRows];
  logic        [   WideW-1:0] middle_rows  [ MiddleRows];
  logic        [   WideW-1:0] middle_s1_q  [ MiddleRows];
  logic        [   WideW-1:0] sum_rows     [          2];
  logic        [   WideW-1:0] sum_s2_q     [          2];
  logic        [   WideW-1:0] sum_s3_q     [          2];
  logic        [   WideW-1:0] merge_rows   [          3];
  logic        [   WideW-1:0] merge_rows_d [          2];
  logic        [   WideW-1:0] sum_s4_q     [          2];
  logic        [     HalfW:0] low_sum;
  logic                       carry_s5_q;
  logic        [ 2*HalfW-1:0] upper_s5_q   [          2];
  logic        [     HalfW:0] middle_sum;
  logic        [   HalfW-1:0] middle_s6_q;
  logic                       carry_s6_q;
  logic        [   HalfW-1:0] upper_s6_q   [          2];

  // every stage moves together, held while the output is stalled
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance_i) begin
      valid_q <= {valid_q[Stages-1:1], job_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    if (advance_i) begin
      side_q[0]   <= job_token_i;
      slew_sign_q <= {slew_sign_q[SignStages-1:1], job_slew_i[SlewW-1]};
      tick_sign_q <= {tick_sign_q[SignStages-1:1], job_tick_slew_i[SlewW-1]};
      for (int unsigned s = 1; s < Stages; s++) side_q[s] <= side_q[s-1];
      side_q[3].tag.slewing <= slewing;
      side_q[3].tag.locked  <= side_q[2].tag.locked & ~slewing;
    end
  end

  // tick slewing: for a positive slew the sum is slew - k x rate - limit - 1, which is
  // non-negative when slewing; for a negative slew it is slew + k x rate + limit, negative
  assign limit_scaled = LimitW'(job_slew_limit_i) << SlewShift;
  assign tick_extra   = job_tick_slew_i[SlewW-1] ? SumW'(limit_scaled) : ~SumW'(limit_scaled);

  btm_token_slew #(
      .OffsetW(OffsetW)
  ) u_tick_slew (
      .clk        (clk),
      .advance_i  (advance_i),
      .slew_i     (job_tick_slew_i),
      .slew_rate_i(job_tick_slew_rate_i),
      .offset_i   (job_tick_offset_i),
      .extra_i    (tick_extra),
      .sum_o      (tick_sum)
  );

  assign slewing = tick_sign_q[SignStages] ? tick_sum[SumW-1] : ~tick_sum[SumW-1];

  // projected slew, clamped where it would cross zero
  btm_token_slew #(
      .OffsetW(OffsetW)
  ) u_slew (
      .clk        (clk),
      .advance_i  (advance_i),
      .slew_i     (job_slew_i),
      .slew_rate_i(job_slew_rate_i),
      .offset_i   (job_fraction_i[FractionW-1:FractionW-OffsetW]),
      .extra_i    ('0),
      .sum_o      (slew_sum)
  );

  always_comb begin
    slew_clamped = slew_sum;
    if (slew_sign_q[SignStages] != slew_sum[SumW-1]) slew_clamped = '0;
  end

  // fraction x tick length plus the position at 2^32, in carry-save form
  always_comb begin
    for (int unsigned i = 0; i < FractionW; i++) begin
      product_rows[i] = job_fraction_i[i] ? (WideW'(job_tick_length_i) << i) : '0;
    end
    product_rows[FractionW] = WideW'(job_position_i) << HalfW;
  end

  btm_fir_csa_tree #(
      .Inputs (ProductRows),
      .Outputs(MiddleRows),
      .Width  (WideW)
  ) u_product_tree (
      .rows_i(product_rows),
      .rows_o(middle_rows)
  );

  btm_fir_csa_tree #(
      .Inputs (MiddleRows),
      .Outputs(2),
      .Width  (WideW)
  ) u_middle_tree (
      .rows_i(middle_s1_q),
      .rows_o(sum_rows)
  );

  // slew row, floor of slew / 2^8 at 2^32
  assign merge_rows[0] = sum_s3_q[0];
  assign merge_rows[1] = sum_s3_q[1];
  assign merge_rows[2] = {(2 * HalfW)'(slew_clamped >>> SlewShift), HalfW'(0)};

  btm_fir_csa_tree #(
      .Inputs (3),
      .Outputs(2),
      .Width  (WideW)
  ) u_merge_tree (
      .rows_i(merge_rows),
      .rows_o(merge_rows_d)
  );

  // carry-propagate in three 32-bit steps, the low word only for its carry
  assign low_sum = (HalfW + 1)'(sum_s4_q[0][HalfW-1:0]) + (HalfW + 1)'(sum_s4_q[1][HalfW-1:0]);
  assign middle_sum = (HalfW + 1)'(upper_s5_q[0][HalfW-1:0]) +
      (HalfW + 1)'(upper_s5_q[1][HalfW-1:0]) + (HalfW + 1)'(carry_s5_q);

  always_ff @(posedge clk) begin
    if (advance_i) begin
      middle_s1_q      <= middle_rows;
      sum_s2_q         <= sum_rows;
      sum_s3_q         <= sum_s2_q;
      sum_s4_q         <= merge_rows_d;
      carry_s5_q       <= low_sum[HalfW];
      upper_s5_q[0]    <= sum_s4_q[0][WideW-1:HalfW];
      upper_s5_q[1]    <= sum_s4_q[1][WideW-1:HalfW];
      middle_s6_q      <= middle_sum[HalfW-1:0];
      carry_s6_q       <= middle_sum[HalfW];
      upper_s6_q[0]    <= upper_s5_q[0][2*HalfW-1:HalfW];
      upper_s6_q[1]    <= upper_s5_q[1][2*HalfW-1:HalfW];
      token_o          <= side_q[Stages-2];
      token_o.position <= {upper_s6_q[0] + upper_s6_q[1] + HalfW'(carry_s6_q), middle_s6_q};
    end
  end

  assign token_valid_o = valid_q[Stages];

endmodule
