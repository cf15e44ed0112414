module btm_servo_divider
  import btm_pkg::*;
  import btm_servo_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  logic signed [       DriftW-1:0] drift_i,
    input  logic        [   BaseTicksW-1:0] ticks_i,
    input  logic                            recip_start_i,
    input  logic        [RecipDivisorW-1:0] recip_divisor_i,
    output logic                            done_o,
    output logic signed [   DriftTickW-1:0] quotient_o,
    output logic        [       RecipW-1:0] recip_o
);

  localparam int unsigned ScaleW = 16;
  localparam int unsigned ScaledW = DriftW + ScaleW - 1;
  localparam int unsigned Steps = DriftTickW - 1;
  localparam int unsigned StepCountW = $clog2(RecipW + 1);
  localparam int unsigned HeadW = ScaledW - Steps;
  localparam int unsigned LowW = 32;
  localparam int unsigned ShiftedW = RecipDivisorW + 1;
  localparam int unsigned HighW = ShiftedW - LowW;
  localparam logic [RecipDivisorW-1:0] RecipStart = RecipDivisorW'(1) << (RecipDivisorW - 1);

  logic                     busy_q;
  logic                     recip_q;
  logic                     second_q;
  logic [   StepCountW-1:0] count_q;
  logic                     sign_q;
  logic                     overflow_q;
  logic [RecipDivisorW-1:0] divisor_q;
  logic [RecipDivisorW-1:0] remainder_q;
  logic [        Steps-1:0] dividend_q;
  logic [       RecipW-1:0] quotient_q;
  logic [         LowW-1:0] low_q;
  logic                     borrow_q;
  logic                     done_q;

  logic [      ScaledW-1:0] scaled;
  logic [     BaseTicksW:0] shifted;
  logic [   BaseTicksW+1:0] trial;
  logic                     fits;
  logic [        Steps-1:0] magnitude;
  logic [     ShiftedW-1:0] recip_shifted;
  logic [           LowW:0] recip_low;
  logic [          HighW:0] recip_high;
  logic                     recip_fits;
  logic                     last_step;

  // A negative drift divides its complement, a x 2^16 - 1 in magnitude, and complements the
  // quotient again, which floors towards minus infinity without a correction step.
  assign scaled = {drift_i[DriftW-2:0], ScaleW'(0)} ^ {ScaledW{drift_i[DriftW-1]}};

  // restoring step, one quotient bit a cycle
  assign shifted = {remainder_q[BaseTicksW-1:0], dividend_q[Steps-1]};
  assign trial = {1'b0, shifted} - {2'b0, divisor_q[BaseTicksW-1:0]};
  assign fits = ~trial[BaseTicksW+1];

  // The reciprocal's trial subtraction is 39 bits wide, so it takes two cycles a quotient bit, the
  // low 32 bits first. The dividend 2^94 brings down only zeros after its head 2^37.
  assign recip_shifted = {remainder_q, 1'b0};
  assign recip_low = {1'b0, recip_shifted[LowW-1:0]} - {1'b0, divisor_q[LowW-1:0]};
  assign recip_high = {1'b0, recip_shifted[ShiftedW-1:LowW]} -
      {{(HighW + LowW - RecipDivisorW + 1) {1'b0}}, divisor_q[RecipDivisorW-1:LowW]} -
      (HighW + 1)'(borrow_q);
  assign recip_fits = ~recip_high[HighW];

  assign last_step = (count_q == StepCountW'(1)) && (!recip_q || second_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      recip_q  <= 1'b0;
      second_q <= 1'b0;
      count_q  <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q   <= 1'b1;
        recip_q  <= 1'b0;
        second_q <= 1'b0;
        count_q  <= StepCountW'(Steps);
      end else if (recip_start_i) begin
        busy_q   <= 1'b1;
        recip_q  <= 1'b1;
        second_q <= 1'b0;
        count_q  <= StepCountW'(RecipW);
      end else if (busy_q) begin
        second_q <= recip_q && !second_q;
        if (!recip_q || second_q) count_q <= count_q - 1'b1;
        if (last_step) begin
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
      divisor_q   <= RecipDivisorW'(ticks_i);
      remainder_q <= RecipDivisorW'(scaled[Steps+BaseTicksW-1:Steps]);
      dividend_q  <= scaled[Steps-1:0];
      quotient_q  <= '0;
    end else if (recip_start_i) begin
      divisor_q   <= recip_divisor_i;
      remainder_q <= RecipStart;
      quotient_q  <= '0;
    end else if (busy_q && !recip_q) begin
      remainder_q <= RecipDivisorW'(fits ? trial[BaseTicksW-1:0] : shifted[BaseTicksW-1:0]);
      dividend_q  <= dividend_q << 1;
      quotient_q  <= {quotient_q[RecipW-2:0], fits};
    end else if (busy_q && second_q) begin
      remainder_q <= recip_fits ? {recip_high[RecipDivisorW-LowW-1:0], low_q} :
          recip_shifted[RecipDivisorW-1:0];
      quotient_q <= {quotient_q[RecipW-2:0], recip_fits};
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q    <= '0;
      borrow_q <= 1'b0;
    end else if (busy_q && recip_q && !second_q) begin
      low_q    <= recip_low[LowW-1:0];
      borrow_q <= recip_low[LowW];
    end
  end

  // limit to the signed range, then restore the sign
  assign magnitude  = overflow_q ? {Steps{1'b1}} : quotient_q[Steps-1:0];
  assign quotient_o = {1'b0, magnitude} ^ {DriftTickW{sign_q}};
  assign recip_o    = quotient_q;
  assign done_o     = done_q;

endmodule
