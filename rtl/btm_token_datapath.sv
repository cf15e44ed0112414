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
    input  logic signed [DriftTickW-1:0] job_drift_i,
    input  logic signed [     SlewW-1:0] job_slew_i,
    input  logic        [ SlewRateW-1:0] job_slew_rate_i,
    input  logic signed [     SlewW-1:0] job_tick_slew_i,
    input  logic        [ SlewRateW-1:0] job_tick_slew_rate_i,
    input  logic        [   OffsetW-1:0] job_tick_offset_i,
    input  logic        [SlewLimitW-1:0] job_slew_limit_i,
    output logic                         token_valid_o,
    output grid_token_t                  token_o
);

  localparam int unsigned Stages = 9;
  localparam int unsigned SumW = SlewW + 2;
  localparam int unsigned WideW = 96;
  localparam int unsigned HalfW = 32;
  localparam int unsigned ProductRows = FractionW + 1;
  localparam int unsigned MiddleRows = 6;
  localparam int unsigned SlewShift = 8;
  localparam int unsigned LimitW = SlewLimitW + SlewShift;
  localparam int unsigned SignStages = 3;

  // kf x drift: 70 bits, floor(p / 2^33) enters the mean tick length as s, 37 bits signed,
  // taken in a low part of 31 bits and a signed high part of 6 bits
  localparam int unsigned DriftProductW = FractionW + DriftTickW;
  localparam int unsigned DriftUpperW = DriftProductW - HalfW;
  localparam int unsigned DriftTopW = DriftProductW - 2 * HalfW;
  localparam int unsigned MeanShift = 33;
  localparam int unsigned MeanLowW = 2 * HalfW - MeanShift;
  localparam int unsigned MeanW = DriftProductW - MeanShift;
  localparam int unsigned MeanRows = MeanLowW + 3;
  localparam int unsigned TopRows = MiddleRows + DriftTopW + 2;
  localparam int unsigned LocalFracW = TickLenW - TokenTickLenW;
  localparam int unsigned LocalHighW = TickLenW - HalfW;

  logic        [         Stages:1] valid_q;
  grid_token_t                     side_q            [     Stages];
  logic        [     SignStages:1] slew_sign_q;
  logic        [     SignStages:1] tick_sign_q;

  logic        [         SumW-1:0] tick_extra;
  logic        [       LimitW-1:0] limit_scaled;
  logic signed [         SumW-1:0] tick_sum;
  logic                            slewing;
  logic signed [         SumW-1:0] slew_sum;
  logic signed [         SumW-1:0] slew_clamped;

  // operands carried to the stages that use them
  logic        [    FractionW-1:0] fraction_q        [          5];
  logic        [     TickLenW-1:0] tick_length_q     [          5];

  // kf x drift, reduced and carried out
  logic        [DriftProductW-1:0] drift_rows        [  FractionW];
  logic        [DriftProductW-1:0] drift_middle      [ MiddleRows];
  logic        [DriftProductW-1:0] drift_s1_q        [ MiddleRows];
  logic        [DriftProductW-1:0] drift_sum         [          2];
  logic        [DriftProductW-1:0] drift_s2_q        [          2];
  logic        [          HalfW:0] drift_low_sum;
  logic                            drift_carry_s3_q;
  logic        [  DriftUpperW-1:0] drift_upper_s3_q  [          2];
  logic        [          HalfW:0] drift_middle_sum;
  logic        [        HalfW-1:0] drift_middle_s4_q;
  logic                            drift_carry_s4_q;
  logic        [    DriftTopW-1:0] drift_top_s4_q    [          2];
  logic        [    DriftTopW-1:0] drift_top_s5_q;

  // mean tick length: kf x tick_length carried as rows, kf x s added in two stages
  logic        [        WideW-1:0] product_rows      [ProductRows];
  logic        [        WideW-1:0] middle_rows       [ MiddleRows];
  logic        [        WideW-1:0] middle_s1_q       [ MiddleRows];
  logic        [        WideW-1:0] sum_rows          [          2];
  logic        [        WideW-1:0] sum_s2_q          [          2];
  logic        [        WideW-1:0] sum_s3_q          [          2];
  logic        [        WideW-1:0] sum_s4_q          [          2];
  logic        [        WideW-1:0] slew_row_s4_q;
  logic        [     MeanLowW-1:0] mean_low;
  logic        [        WideW-1:0] mean_rows         [   MeanRows];
  logic        [        WideW-1:0] mean_rows_d       [ MiddleRows];
  logic        [        WideW-1:0] mean_s5_q         [ MiddleRows];
  logic        [       MeanLowW:0] wrap_low_sum;
  logic                            wrap_carry_s5_q;
  logic        [    DriftTopW-1:0] mean_high;
  logic        [      DriftTopW:0] wrap_high_sum;
  logic                            wrap_up;
  logic                            wrap_down;
  logic        [        WideW-1:0] fraction_wide;
  logic        [        WideW-1:0] top_rows          [    TopRows];
  logic        [        WideW-1:0] top_rows_d        [          2];
  logic        [        WideW-1:0] sum_s6_q          [          2];

  // local tick length, tick_length + floor(p / 2^32)
  logic        [          HalfW:0] local_low_sum;
  logic        [   LocalFracW-1:0] local_low_s5_q;
  logic                            local_carry_s5_q;
  logic        [   LocalHighW-1:0] local_high;
  logic        [TokenTickLenW-1:0] local_tick_length;

  // position carry-propagate
  logic        [          HalfW:0] low_sum;
  logic                            carry_s7_q;
  logic        [      2*HalfW-1:0] upper_s7_q        [          2];
  logic        [          HalfW:0] middle_sum;
  logic        [        HalfW-1:0] middle_s8_q;
  logic                            carry_s8_q;
  logic        [        HalfW-1:0] upper_s8_q        [          2];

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
      side_q[5].tick_length <= local_tick_length;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_i) begin
      fraction_q[0]    <= job_fraction_i;
      tick_length_q[0] <= job_tick_length_i;
      for (int unsigned s = 1; s < 5; s++) begin
        fraction_q[s]    <= fraction_q[s-1];
        tick_length_q[s] <= tick_length_q[s-1];
      end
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

  // kf x drift, signed drift rows
  always_comb begin
    for (int unsigned i = 0; i < FractionW; i++) begin
      drift_rows[i] = job_fraction_i[i] ?
          ({{(DriftProductW - DriftTickW) {job_drift_i[DriftTickW-1]}}, job_drift_i} << i) : '0;
    end
  end

  btm_fir_csa_tree #(
      .Inputs (FractionW),
      .Outputs(MiddleRows),
      .Width  (DriftProductW)
  ) u_drift_tree (
      .rows_i(drift_rows),
      .rows_o(drift_middle)
  );

  btm_fir_csa_tree #(
      .Inputs (MiddleRows),
      .Outputs(2),
      .Width  (DriftProductW)
  ) u_drift_middle_tree (
      .rows_i(drift_s1_q),
      .rows_o(drift_sum)
  );

  // kf x drift carry-propagate in three steps
  assign drift_low_sum = (HalfW + 1)'(drift_s2_q[0][HalfW-1:0]) +
      (HalfW + 1)'(drift_s2_q[1][HalfW-1:0]);
  assign drift_middle_sum = (HalfW + 1)'(drift_upper_s3_q[0][HalfW-1:0]) +
      (HalfW + 1)'(drift_upper_s3_q[1][HalfW-1:0]) + (HalfW + 1)'(drift_carry_s3_q);

  always_ff @(posedge clk) begin
    if (advance_i) begin
      drift_s1_q          <= drift_middle;
      drift_s2_q          <= drift_sum;
      drift_carry_s3_q    <= drift_low_sum[HalfW];
      drift_upper_s3_q[0] <= drift_s2_q[0][DriftProductW-1:HalfW];
      drift_upper_s3_q[1] <= drift_s2_q[1][DriftProductW-1:HalfW];
      drift_middle_s4_q   <= drift_middle_sum[HalfW-1:0];
      drift_carry_s4_q    <= drift_middle_sum[HalfW];
      drift_top_s4_q[0]   <= drift_upper_s3_q[0][DriftUpperW-1:HalfW];
      drift_top_s4_q[1]   <= drift_upper_s3_q[1][DriftUpperW-1:HalfW];
      drift_top_s5_q      <= drift_top_s4_q[0] + drift_top_s4_q[1] + DriftTopW'(drift_carry_s4_q);
    end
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

  // fraction x low part of s, with the product rows and the slew row (floor of slew / 2^8
  // at 2^32)
  assign mean_low = drift_middle_s4_q[HalfW-1:MeanShift-HalfW];

  always_comb begin
    for (int unsigned j = 0; j < MeanLowW; j++) begin
      mean_rows[j] = mean_low[j] ? (WideW'(fraction_q[3]) << j) : '0;
    end
    mean_rows[MeanLowW]   = sum_s4_q[0];
    mean_rows[MeanLowW+1] = sum_s4_q[1];
    mean_rows[MeanLowW+2] = slew_row_s4_q;
  end

  btm_fir_csa_tree #(
      .Inputs (MeanRows),
      .Outputs(MiddleRows),
      .Width  (WideW)
  ) u_mean_tree (
      .rows_i(mean_rows),
      .rows_o(mean_rows_d)
  );

  // carry of tick_length + s out of the low part, for the wrap of the mean tick length
  assign wrap_low_sum = (MeanLowW + 1)'(tick_length_q[3][MeanLowW-1:0]) + (MeanLowW + 1)'(mean_low);

  // local tick length, low word
  assign local_low_sum = (HalfW + 1)'(tick_length_q[3][HalfW-1:0]) +
      (HalfW + 1)'(drift_middle_s4_q);

  always_ff @(posedge clk) begin
    if (advance_i) begin
      sum_s2_q         <= sum_rows;
      sum_s3_q         <= sum_s2_q;
      sum_s4_q         <= sum_s3_q;
      slew_row_s4_q    <= {(2 * HalfW)'(slew_clamped >>> SlewShift), HalfW'(0)};
      mean_s5_q        <= mean_rows_d;
      wrap_carry_s5_q  <= wrap_low_sum[MeanLowW];
      local_low_s5_q   <= local_low_sum[HalfW-1:HalfW-LocalFracW];
      local_carry_s5_q <= local_low_sum[HalfW];
    end
  end

  always_ff @(posedge clk) begin
    if (advance_i) middle_s1_q <= middle_rows;
  end

  // The mean tick length wraps modulo 2^56 like the tick length, so a sum that leaves the range
  // takes fraction x 2^56 off the product again (up) or adds it (down).
  assign mean_high = drift_top_s5_q;
  assign wrap_high_sum = (DriftTopW + 1)'(tick_length_q[4][MeanW-1:MeanLowW]) +
      (DriftTopW + 1)'(mean_high) + (DriftTopW + 1)'(wrap_carry_s5_q);
  assign wrap_up = ~mean_high[DriftTopW-1] & (&tick_length_q[4][TickLenW-1:MeanW]) &
      wrap_high_sum[DriftTopW];
  assign wrap_down = mean_high[DriftTopW-1] & ~(|tick_length_q[4][TickLenW-1:MeanW]) &
      ~wrap_high_sum[DriftTopW];
  assign fraction_wide = WideW'(fraction_q[4]);

  // fraction x high part of s, the top bit negative; each negated row needs a +1
  always_comb begin
    for (int unsigned i = 0; i < MiddleRows; i++) top_rows[i] = mean_s5_q[i];
    for (int unsigned j = 0; j < DriftTopW - 1; j++) begin
      top_rows[MiddleRows+j] = mean_high[j] ? (fraction_wide << (MeanLowW + j)) : '0;
    end
    top_rows[MiddleRows+DriftTopW-1] = mean_high[DriftTopW-1] ?
        ~(fraction_wide << (MeanW - 1)) : '0;
    top_rows[MiddleRows+DriftTopW] = wrap_up ? ~(fraction_wide << TickLenW) :
        wrap_down ? (fraction_wide << TickLenW) : '0;
    top_rows[MiddleRows+DriftTopW+1] = WideW'(mean_high[DriftTopW-1]) + WideW'(wrap_up);
  end

  btm_fir_csa_tree #(
      .Inputs (TopRows),
      .Outputs(2),
      .Width  (WideW)
  ) u_top_tree (
      .rows_i(top_rows),
      .rows_o(top_rows_d)
  );

  // local tick length, high part, into the token at stage 6
  assign local_high = tick_length_q[4][TickLenW-1:HalfW] +
      {{(LocalHighW - DriftTopW) {drift_top_s5_q[DriftTopW-1]}}, drift_top_s5_q} +
      LocalHighW'(local_carry_s5_q);
  assign local_tick_length = {local_high, local_low_s5_q};

  // carry-propagate in three 32-bit steps, the low word only for its carry
  assign low_sum = (HalfW + 1)'(sum_s6_q[0][HalfW-1:0]) + (HalfW + 1)'(sum_s6_q[1][HalfW-1:0]);
  assign middle_sum = (HalfW + 1)'(upper_s7_q[0][HalfW-1:0]) +
      (HalfW + 1)'(upper_s7_q[1][HalfW-1:0]) + (HalfW + 1)'(carry_s7_q);

  always_ff @(posedge clk) begin
    if (advance_i) begin
      sum_s6_q         <= top_rows_d;
      carry_s7_q       <= low_sum[HalfW];
      upper_s7_q[0]    <= sum_s6_q[0][WideW-1:HalfW];
      upper_s7_q[1]    <= sum_s6_q[1][WideW-1:HalfW];
      middle_s8_q      <= middle_sum[HalfW-1:0];
      carry_s8_q       <= middle_sum[HalfW];
      upper_s8_q[0]    <= upper_s7_q[0][2*HalfW-1:HalfW];
      upper_s8_q[1]    <= upper_s7_q[1][2*HalfW-1:HalfW];
      token_o          <= side_q[Stages-2];
      token_o.position <= {upper_s8_q[0] + upper_s8_q[1] + HalfW'(carry_s8_q), middle_s8_q};
    end
  end

  assign token_valid_o = valid_q[Stages];

endmodule
