module btm_ptp_divide
  import btm_ptp_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic [    PtpStepW-1:0] dividend_i,
    input  logic [      PtpNsW-1:0] divisor_i,
    input  logic [   PtpRecipW-1:0] recip_i,
    output logic                    valid_o,
    output logic [PtpQuotientW-1:0] quotient_o,
    output logic [      PtpNsW-1:0] remainder_o
);

  // The caller holds the divisor and its reciprocal for the whole operation. The estimate from the
  // reciprocal, floor(2^40 / divisor), is the quotient or one below it, so one correction is enough.
  localparam int unsigned Stages = 6;
  localparam int unsigned HalfW = 11;
  localparam int unsigned ProductW = HalfW + PtpRecipW;
  localparam int unsigned DropW = 10;
  localparam int unsigned PartW = 15;
  localparam int unsigned PartProductW = PtpQuotientW + PartW;

  logic [  Stages-1:0] valid_q;
  logic [PtpStepW-1:0] dividend_q[3];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk) begin
    dividend_q[0] <= dividend_i;
    for (int i = 1; i < 3; i++) dividend_q[i] <= dividend_q[i-1];
  end

  // estimate from the upper 22 bits of the dividend
  logic [ProductW-1:0] upper_s1_q;
  logic [ProductW-1:0] lower_s1_q;
  logic [PtpQuotientW-1:0] estimate_s2_q;
  logic [ProductW-1:0] estimate_sum;

  assign estimate_sum = upper_s1_q + (lower_s1_q >> HalfW);

  always_ff @(posedge clk) begin
    upper_s1_q <= ProductW'(dividend_i[PtpStepW-1-:HalfW]) * ProductW'(recip_i);
    lower_s1_q <= ProductW'(dividend_i[DropW+:HalfW]) * ProductW'(recip_i);
    estimate_s2_q <= PtpQuotientW'(estimate_sum >> (PtpRecipShift - DropW - HalfW));
  end

  // remainder of the estimate
  logic [PartProductW-1:0] low_s3_q;
  logic [PartProductW-1:0] high_s3_q;
  logic [PtpQuotientW-1:0] estimate_s3_q;
  logic [PtpStepW-1:0] remainder_s4_q;
  logic [PtpQuotientW-1:0] estimate_s4_q;

  always_ff @(posedge clk) begin
    low_s3_q <= PartProductW'(estimate_s2_q) * PartProductW'(divisor_i[PartW-1:0]);
    high_s3_q <= PartProductW'(estimate_s2_q) * PartProductW'(divisor_i[PtpNsW-1:PartW]);
    estimate_s3_q <= estimate_s2_q;
    remainder_s4_q <= dividend_q[2] - PtpStepW'(low_s3_q) - (PtpStepW'(high_s3_q) << PartW);
    estimate_s4_q <= estimate_s3_q;
  end

  // one correction
  logic [PtpStepW:0] over_s5_q;
  logic [PtpNsW-1:0] remainder_s5_q;
  logic [PtpQuotientW-1:0] estimate_s5_q;

  always_ff @(posedge clk) begin
    over_s5_q <= {1'b0, remainder_s4_q} - (PtpStepW + 1)'(divisor_i);
    remainder_s5_q <= remainder_s4_q[PtpNsW-1:0];
    estimate_s5_q <= estimate_s4_q;
    if (over_s5_q[PtpStepW]) begin
      quotient_o  <= estimate_s5_q;
      remainder_o <= remainder_s5_q;
    end else begin
      quotient_o  <= estimate_s5_q + 1'b1;
      remainder_o <= over_s5_q[PtpNsW-1:0];
    end
  end

  assign valid_o = valid_q[Stages-1];

endmodule
