module btm_test_sine
  import btm_pkg::*;
#(
    parameter int unsigned TagW = 1
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               req_valid_i,
    input  logic    [    31:0] req_phase_i,
    input  logic    [    22:0] req_amplitude_i,
    input  logic    [TagW-1:0] req_tag_i,
    output logic               result_valid_o,
    output logic    [TagW-1:0] result_tag_o,
    output sample_t            result_o
);

  localparam int unsigned Stages = 10;
  localparam int unsigned AmplitudeW = 23;
  localparam int unsigned QuarterW = 31;
  localparam int unsigned FracW = 22;
  localparam int unsigned ValueW = 27;
  localparam int unsigned SlopeW = 19;
  localparam int unsigned CurveW = 15;

  typedef struct packed {
    logic [TagW-1:0]       tag;
    logic                  negative;
    logic [AmplitudeW-1:0] amplitude;
  } carry_t;

  logic   [Stages-1:0] valid_q;
  carry_t              carry_q [Stages];

  // valid and passenger fields
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Stages-2:0], req_valid_i};
  end

  always_ff @(posedge clk) begin
    if (req_valid_i) begin
      carry_q[0] <= '{tag: req_tag_i, negative: req_phase_i[31], amplitude: req_amplitude_i};
    end
    for (int s = 1; s < Stages; s++) begin
      if (valid_q[s-1]) carry_q[s] <= carry_q[s-1];
    end
  end

  // stage 1: fold the phase into the first quarter
  logic [QuarterW-1:0] quarter_s1_q;

  always_ff @(posedge clk) begin
    if (req_valid_i) begin
      if (req_phase_i[30]) quarter_s1_q <= (QuarterW'(1) << 30) - QuarterW'(req_phase_i[29:0]);
      else quarter_s1_q <= QuarterW'(req_phase_i[29:0]);
    end
  end

  // stage 2: table look-up
  logic [ValueW-1:0] table_value;
  logic [SlopeW-1:0] table_slope;
  logic [CurveW-1:0] table_curve;
  logic [ValueW-1:0] value_s2_q;
  logic [SlopeW-1:0] slope_s2_q;
  logic [CurveW-1:0] curve_s2_q;
  logic [FracW-1:0] frac_s2_q;
  logic [11:0] top_s2_q;
  logic [12:0] top_rest_s2_q;

  btm_test_sine_table u_table (
      .index_i(quarter_s1_q[QuarterW-1:FracW]),
      .value_o(table_value),
      .slope_o(table_slope),
      .curve_o(table_curve)
  );

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      value_s2_q <= table_value;
      slope_s2_q <= table_slope;
      curve_s2_q <= table_curve;
      frac_s2_q <= quarter_s1_q[FracW-1:0];
      top_s2_q <= quarter_s1_q[FracW-1:FracW-12];
      top_rest_s2_q <= 13'd4096 - 13'(quarter_s1_q[FracW-1:FracW-12]);
    end
  end

  // stage 3: slope products and the curvature weight
  logic [ValueW-1:0] value_s3_q;
  logic [CurveW-1:0] curve_s3_q;
  logic [29:0] slope_low_s3_q;
  logic [29:0] slope_high_s3_q;
  logic [24:0] weight_s3_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      value_s3_q <= value_s2_q;
      curve_s3_q <= curve_s2_q;
      slope_low_s3_q <= 30'(slope_s2_q) * 30'(frac_s2_q[10:0]);
      slope_high_s3_q <= 30'(slope_s2_q) * 30'(frac_s2_q[21:11]);
      weight_s3_q <= 25'(top_s2_q) * 25'(top_rest_s2_q);
    end
  end

  // stage 4: linear term and curvature product
  logic [ValueW-1:0] value_s4_q;
  logic [SlopeW-1:0] linear_s4_q;
  logic [39:0] curve_s4_q;
  logic [29:0] linear_sum;

  assign linear_sum = slope_high_s3_q + (slope_low_s3_q >> 11);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      value_s4_q  <= value_s3_q;
      linear_s4_q <= SlopeW'(linear_sum >> 11);
      curve_s4_q  <= 40'(curve_s3_q) * 40'(weight_s3_q);
    end
  end

  // stages 5 and 6: interpolated magnitude, 2^26 is one
  logic [ValueW-1:0] partial_s5_q;
  logic [11:0] correction_s5_q;
  logic [ValueW-1:0] magnitude_s6_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      partial_s5_q <= value_s4_q + ValueW'(linear_s4_q);
      correction_s5_q <= 12'(curve_s4_q >> 28);
    end
    if (valid_q[4]) magnitude_s6_q <= partial_s5_q + ValueW'(correction_s5_q);
  end

  // stage 7: amplitude products on the two halves of the magnitude
  logic [35:0] product_high_s7_q;
  logic [22:0] product_low_s7_q;
  logic [36:0] product_low_full;

  assign product_low_full = 37'(carry_q[5].amplitude) * 37'(magnitude_s6_q[13:0]);

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      product_high_s7_q <= 36'(carry_q[5].amplitude) * 36'(magnitude_s6_q[ValueW-1:14]);
      product_low_s7_q  <= 23'(product_low_full >> 14);
    end
  end

  // stages 8 and 9: round to the sample lsb, the low bits only give a carry
  logic [23:0] high_s8_q;
  logic [10:0] low_carry_high_s8_q;
  logic [ 1:0] low_carry_s8_q;
  logic [ 1:0] low_carry;
  logic [23:0] magnitude_s9_q;

  // the two low halves and the rounding half carry up to 2 into bit 12
  assign low_carry = 2'((14'(product_high_s7_q[11:0]) + 14'(product_low_s7_q[11:0]) + 14'd2048) >> 12);

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      high_s8_q <= product_high_s7_q[35:12];
      low_carry_high_s8_q <= product_low_s7_q[22:12];
      low_carry_s8_q <= low_carry;
    end
    if (valid_q[7]) begin
      magnitude_s9_q <= high_s8_q + 24'(low_carry_high_s8_q) + 24'(low_carry_s8_q);
    end
  end

  // stage 10: sign of the lower half turn
  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      if (carry_q[8].negative) result_o <= -sample_t'(magnitude_s9_q);
      else result_o <= sample_t'(magnitude_s9_q);
    end
  end

  assign result_valid_o = valid_q[Stages-1];
  assign result_tag_o   = carry_q[Stages-1].tag;

endmodule
