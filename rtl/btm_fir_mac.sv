module btm_fir_mac
  import btm_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_ni,
    input  logic                      abort_i,
    input  logic                      tap_valid_i,
    input  logic                      tap_first_i,
    input  logic                      tap_last_i,
    input  sample_t                   tap_odd_i,
    input  sample_t                   tap_even_i,
    input  sample_flags_t             tap_flags_i,
    input  logic signed   [CoefW-1:0] tap_coef_i,
    output logic                      result_valid_o,
    output sample_t                   result_o,
    output sample_flags_t             result_flags_o
);

  localparam int unsigned PairW = SampleW + 1;
  localparam int unsigned AccW = 56;
  localparam int unsigned ProductRows = PairW;
  localparam int unsigned MiddleRows = 6;
  localparam int unsigned LowW = 28;
  localparam int unsigned HighW = AccW - LowW;
  localparam int unsigned FracW = CoefW - 1;
  localparam int unsigned ResultW = AccW - FracW;
  localparam logic [AccW-1:0] RoundHalf = AccW'(1) << (FracW - 1);

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } tap_ctrl_t;

  tap_ctrl_t                   ctrl_s1_q;
  logic signed   [  PairW-1:0] pair_s1_q;
  logic signed   [  CoefW-1:0] coef_s1_q;
  logic signed   [    CoefW:0] coef_neg_s1_q;
  sample_flags_t               flags_s1_q;

  logic          [   AccW-1:0] product_rows           [ProductRows];
  logic          [   AccW-1:0] middle_rows            [ MiddleRows];
  tap_ctrl_t                   ctrl_s2_q;
  logic          [   AccW-1:0] middle_s2_q            [ MiddleRows];
  sample_flags_t               flags_s2_q;

  logic          [   AccW-1:0] product_rows_d         [          2];
  tap_ctrl_t                   ctrl_s3_q;
  logic          [   AccW-1:0] product_s3_q           [          2];
  sample_flags_t               flags_s3_q;

  logic          [   AccW-1:0] accumulate_rows        [          4];
  logic          [   AccW-1:0] accumulate_rows_d      [          2];
  logic          [   AccW-1:0] acc_s4_q               [          2];
  sample_flags_t               acc_flags_s4_q;
  logic                        done_s4_q;

  logic                        resolve_low_valid_s5_q;
  logic          [     LowW:0] resolve_low_s5_q;
  logic          [  HighW-1:0] resolve_high_s5_q      [          2];
  sample_flags_t               resolve_flags_s5_q;

  logic                        resolve_valid_s6_q;
  logic signed   [ResultW-1:0] resolve_sum_s6_q;
  sample_flags_t               resolve_flags_s6_q;
  logic                        result_fits;

  // pair sum in 25 bits, never saturated
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_s1_q <= '0;
    end else begin
      ctrl_s1_q.valid <= tap_valid_i & ~abort_i;
      if (tap_valid_i) begin
        ctrl_s1_q.first <= tap_first_i;
        ctrl_s1_q.last  <= tap_last_i;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tap_valid_i) begin
      pair_s1_q <= PairW'(tap_odd_i) + PairW'(tap_even_i);
      coef_s1_q <= tap_coef_i;
      coef_neg_s1_q <= -(CoefW + 1)'(tap_coef_i);
      flags_s1_q <= tap_flags_i;
    end
  end

  // 24 rows for the low pair bits and one for its sign, reduced to six
  always_comb begin
    for (int unsigned j = 0; j < ProductRows - 1; j++) begin
      product_rows[j] = pair_s1_q[j] ? (AccW'(coef_s1_q) << j) : '0;
    end
    product_rows[ProductRows-1] = pair_s1_q[PairW-1] ?
        (AccW'(coef_neg_s1_q) << (ProductRows - 1)) : '0;
  end

  btm_fir_csa_tree #(
      .Inputs (ProductRows),
      .Outputs(MiddleRows),
      .Width  (AccW)
  ) u_product_tree (
      .rows_i(product_rows),
      .rows_o(middle_rows)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_s2_q <= '0;
    end else begin
      ctrl_s2_q.valid <= ctrl_s1_q.valid & ~abort_i;
      if (ctrl_s1_q.valid) begin
        ctrl_s2_q.first <= ctrl_s1_q.first;
        ctrl_s2_q.last  <= ctrl_s1_q.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_s1_q.valid) begin
      middle_s2_q <= middle_rows;
      flags_s2_q  <= flags_s1_q;
    end
  end

  // product in carry-save form
  btm_fir_csa_tree #(
      .Inputs (MiddleRows),
      .Outputs(2),
      .Width  (AccW)
  ) u_middle_tree (
      .rows_i(middle_s2_q),
      .rows_o(product_rows_d)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_s3_q <= '0;
    end else begin
      ctrl_s3_q.valid <= ctrl_s2_q.valid & ~abort_i;
      if (ctrl_s2_q.valid) begin
        ctrl_s3_q.first <= ctrl_s2_q.first;
        ctrl_s3_q.last  <= ctrl_s2_q.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_s2_q.valid) begin
      product_s3_q <= product_rows_d;
      flags_s3_q   <= flags_s2_q;
    end
  end

  // carry-save accumulator, seeded with the rounding half on the first tap
  always_comb begin
    accumulate_rows[0] = product_s3_q[0];
    accumulate_rows[1] = product_s3_q[1];
    accumulate_rows[2] = ctrl_s3_q.first ? RoundHalf : acc_s4_q[0];
    accumulate_rows[3] = ctrl_s3_q.first ? '0 : acc_s4_q[1];
  end

  btm_fir_csa_tree #(
      .Inputs (4),
      .Outputs(2),
      .Width  (AccW)
  ) u_accumulate_tree (
      .rows_i(accumulate_rows),
      .rows_o(accumulate_rows_d)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      done_s4_q <= 1'b0;
    end else begin
      done_s4_q <= ctrl_s3_q.valid & ctrl_s3_q.last & ~abort_i;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_s3_q.valid) begin
      acc_s4_q <= accumulate_rows_d;
      acc_flags_s4_q <= ctrl_s3_q.first ? flags_s3_q : (acc_flags_s4_q | flags_s3_q);
    end
  end

  // resolve the sum over two stages, low half first
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_low_valid_s5_q <= 1'b0;
      resolve_valid_s6_q <= 1'b0;
    end else begin
      resolve_low_valid_s5_q <= done_s4_q & ~abort_i;
      resolve_valid_s6_q <= resolve_low_valid_s5_q & ~abort_i;
    end
  end

  always_ff @(posedge clk) begin
    if (done_s4_q) begin
      resolve_low_s5_q <= (LowW + 1)'(acc_s4_q[0][LowW-1:0]) + (LowW + 1)'(acc_s4_q[1][LowW-1:0]);
      resolve_high_s5_q[0] <= acc_s4_q[0][AccW-1:LowW];
      resolve_high_s5_q[1] <= acc_s4_q[1][AccW-1:LowW];
      resolve_flags_s5_q <= acc_flags_s4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (resolve_low_valid_s5_q) begin
      resolve_sum_s6_q <= {
        resolve_high_s5_q[0] + resolve_high_s5_q[1] + HighW'(resolve_low_s5_q[LowW]),
        resolve_low_s5_q[LowW-1:FracW]
      };
      resolve_flags_s6_q <= resolve_flags_s5_q;
    end
  end

  // saturate to 24 bits
  assign result_fits = (resolve_sum_s6_q[ResultW-1:SampleW-1] == '0) ||
                       (resolve_sum_s6_q[ResultW-1:SampleW-1] == '1);

  always_comb begin
    result_valid_o = resolve_valid_s6_q;
    result_flags_o = resolve_flags_s6_q;
    if (result_fits) begin
      result_o = resolve_sum_s6_q[SampleW-1:0];
    end else begin
      result_o = resolve_sum_s6_q[ResultW-1] ? SampleMin : SampleMax;
      result_flags_o.clip = 1'b1;
    end
  end

endmodule
