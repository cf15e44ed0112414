module btm_servo_divider
  import btm_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic signed [    DriftW-1:0] drift_i,
    input  logic        [BaseTicksW-1:0] ticks_i,
    output logic                         done_o,
    output logic signed [DriftTickW-1:0] quotient_o
);

  localparam int unsigned ScaleW = 16;
  localparam int unsigned ScaledW = DriftW + ScaleW - 1;
  localparam int unsigned Steps = DriftTickW - 1;
  localparam int unsigned CountW = $clog2(Steps + 1);
  localparam int unsigned HeadW = ScaledW - Steps;

  logic                  busy_q;
  logic [    CountW-1:0] count_q;
  logic                  sign_q;
  logic                  overflow_q;
  logic [BaseTicksW-1:0] divisor_q;
  logic [BaseTicksW-1:0] remainder_q;
  logic [     Steps-1:0] dividend_q;
  logic [     Steps-1:0] quotient_q;
  logic                  done_q;

  logic [   ScaledW-1:0] scaled;
  logic [  BaseTicksW:0] shifted;
  logic [BaseTicksW+1:0] trial;
  logic                  fits;
  logic [     Steps-1:0] magnitude;

  // A negative drift divides its complement, a x 2^16 - 1 in magnitude, and complements the
  // quotient again, which floors towards minus infinity without a correction step.
  assign scaled  = {drift_i[DriftW-2:0], ScaleW'(0)} ^ {ScaledW{drift_i[DriftW-1]}};

  // restoring step, one quotient bit a cycle
  assign shifted = {remainder_q, dividend_q[Steps-1]};
  assign trial   = {1'b0, shifted} - {2'b0, divisor_q};
  assign fits    = ~trial[BaseTicksW+1];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      count_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q  <= 1'b1;
        count_q <= CountW'(Steps);
      end else if (busy_q) begin
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // a quotient of 2^39 or more shows in the head bits alone
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_q      <= 1'b0;
      overflow_q  <= 1'b0;
      divisor_q   <= '0;
      remainder_q <= '0;
      dividend_q  <= '0;
      quotient_q  <= '0;
    end else if (start_i) begin
      sign_q      <= drift_i[DriftW-1];
      overflow_q  <= scaled[ScaledW-1:Steps] >= HeadW'(ticks_i);
      divisor_q   <= ticks_i;
      remainder_q <= scaled[Steps+BaseTicksW-1:Steps];
      dividend_q  <= scaled[Steps-1:0];
      quotient_q  <= '0;
    end else if (busy_q) begin
      remainder_q <= fits ? trial[BaseTicksW-1:0] : shifted[BaseTicksW-1:0];
      dividend_q  <= dividend_q << 1;
      quotient_q  <= {quotient_q[Steps-2:0], fits};
    end
  end

  // limit to the signed range, then restore the sign
  assign magnitude  = overflow_q ? {Steps{1'b1}} : quotient_q;
  assign quotient_o = {1'b0, magnitude} ^ {DriftTickW{sign_q}};
  assign done_o     = done_q;

endmodule
