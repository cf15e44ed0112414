module btm_hb_filter
  import btm_pkg::*;
  import btm_hb_pkg::*;
(
    input  logic          clk,
    input  logic          rst_ni,
    input  logic          kill_i,
    input  logic          operand_valid_i,
    input  operand_t      operand_i,
    output logic          result_valid_o,
    output sample_t       result_o,
    output sample_flags_t result_flags_o
);

  localparam logic [AccW-1:0] HbConstant = sum_constant(1'b0);
  localparam logic [AccW-1:0] H6Constant = sum_constant(1'b1);
  localparam int unsigned HbKeep = btm_coef_pkg::HbFracBits - GuardBits;
  localparam int unsigned H6Keep = btm_coef_pkg::H6FracBits - GuardBits;

  localparam longint HbBound = sum_bound(1'b0);
  localparam longint H6Bound = sum_bound(1'b1);
  localparam longint AccLimit = longint'(1) << (AccW - 1);

  // the exact sum must fit the accumulator, so its wrap is never seen
  if (HbBound >= AccLimit || H6Bound >= AccLimit) begin : g_range_check
    $error("halfband sum exceeds the accumulator");
  end
  if (H6Pairs < HbPairs) begin : g_pairs_check
    $error("the H6 set must have at least as many pairs as H1 to H5");
  end

  logic [AccW-1:0] rows[TreeRows];
  logic [AccW-1:0] tree_sum;
  logic [AccW-1:0] tree_carry;
  logic [TreeStages-1:0] tree_enable;
  logic [TreeStages:0] stage_valid_q;
  sample_flags_t stage_flags_q[TreeStages+1];

  logic [AccW-GuardBits-1:0] sum_q;
  logic sum_valid_q;
  sample_flags_t sum_flags_q;
  logic signed [AccW-GuardBits-1:0] rounded;
  logic too_high;
  logic too_low;

  // one row per csd digit, sign bit inverted and complemented for negative digits
  function automatic logic [AccW-1:0] row_value(input logic [PairW-1:0] operand,
                                                input int unsigned shift, input bit negative,
                                                input int unsigned keep);
    logic [PairW-1:0] bits;
    logic [AccW+PairW-1:0] placed;
    bits = {~operand[PairW-1], operand[PairW-2:0]};
    if (negative) bits = ~bits;
    placed = (AccW + PairW)'(bits) << shift;
    return AccW'(placed >> keep);
  endfunction

  for (genvar i = 0; i < TreeRows - 1; i++) begin : g_row
    localparam row_t HbInfo = row_info(1'b0, i);
    localparam row_t H6Info = row_info(1'b1, i);
    logic [AccW-1:0] hb_row;
    logic [AccW-1:0] h6_row;

    if (i < HbRows) begin : g_hb
      if (HbInfo.source == 8'(HbPairs)) begin : g_centre
        assign hb_row = row_value(operand_i.centre, int'(HbInfo.shift), HbInfo.negative, HbKeep);
      end else begin : g_pair
        assign hb_row = row_value(
            operand_i.pairs[HbInfo.source], int'(HbInfo.shift), HbInfo.negative, HbKeep
        );
      end
    end else begin : g_hb_none
      assign hb_row = '0;
    end

    if (i < H6Rows) begin : g_h6
      if (H6Info.source == 8'(H6Pairs)) begin : g_centre
        assign h6_row = row_value(operand_i.centre, int'(H6Info.shift), H6Info.negative, H6Keep);
      end else begin : g_pair
        assign h6_row = row_value(
            operand_i.pairs[H6Info.source], int'(H6Info.shift), H6Info.negative, H6Keep
        );
      end
    end else begin : g_h6_none
      assign h6_row = '0;
    end

    assign rows[i] = operand_i.h6 ? h6_row : hb_row;
  end

  assign rows[TreeRows-1] = operand_i.h6 ? H6Constant : HbConstant;

  // valid and flags follow the tree
  assign stage_valid_q[0] = operand_valid_i;
  assign stage_flags_q[0] = operand_i.flags;

  for (genvar s = 0; s < TreeStages; s++) begin : g_stage
    assign tree_enable[s] = stage_valid_q[s];

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q[s+1] <= 1'b0;
      end else begin
        stage_valid_q[s+1] <= stage_valid_q[s] && !kill_i;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid_q[s]) stage_flags_q[s+1] <= stage_flags_q[s];
    end
  end

  btm_hb_csa_tree #(
      .Rows          (TreeRows),
      .Width         (AccW),
      .LevelsPerStage(CsaLevelsPerStage)
  ) u_tree (
      .clk     (clk),
      .enable_i(tree_enable),
      .rows_i  (rows),
      .sum_o   (tree_sum),
      .carry_o (tree_carry)
  );

  // resolve the carry-save pair
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= stage_valid_q[TreeStages] && !kill_i;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[TreeStages]) begin
      sum_q       <= (AccW - GuardBits)'((tree_sum + tree_carry) >> GuardBits);
      sum_flags_q <= stage_flags_q[TreeStages];
    end
  end

  // rounding is in the constant, so dropping the guard bits rounds to nearest
  assign rounded = sum_q;
  assign too_high = (rounded > (AccW - GuardBits)'(SampleMax));
  assign too_low = (rounded < (AccW - GuardBits)'(SampleMin));

  assign result_valid_o = sum_valid_q;
  assign result_o = too_high ? SampleMax : too_low ? SampleMin : rounded[SampleW-1:0];

  always_comb begin
    result_flags_o = sum_flags_q;
    result_flags_o.clip = sum_flags_q.clip || too_high || too_low;
  end

endmodule
