module btm_resampler_position
  import btm_pkg::*;
  import btm_resampler_pkg::*;
#(
    parameter  int unsigned NumStreams  = 256,
    localparam int unsigned StreamAddrW = (NumStreams > 1) ? $clog2(NumStreams) : 1
) (
    input  logic                            clk,
    input  logic                            rst_ni,
    input  logic                            issue_i,
    input  logic        [  StreamAddrW-1:0] stream_i,
    input  logic                            modulator_b_i,
    input  logic        [         PosW-1:0] offset_a_i,
    input  logic        [         PosW-1:0] offset_b_i,
    input  logic        [TokenTickLenW-1:0] tick_length_i,
    input  logic        [        RateW-1:0] rate_i,
    input  logic                            generation_i,
    input  logic        [  GroupDelayW-1:0] group_delay_i,
    input  logic signed [        TrimW-1:0] trim_i,
    input  count_t                          count_i,
    output logic                            result_valid_o,
    output logic        [  StreamAddrW-1:0] result_stream_o,
    output setup_t                          result_o,
    output logic                            arrived_o,
    output logic                            incomplete_o
);

  localparam int unsigned Stages = 11;
  localparam int unsigned LowW = 32;
  localparam int unsigned HighW = PosW - LowW;

  typedef struct packed {
    logic [StreamAddrW-1:0] stream;
    logic                   modulator_b;
  } ctrl_t;

  logic        [        Stages-1:0] valid_q;
  ctrl_t                            ctrl_q                [Stages];

  logic        [   GroupDelayW-1:0] gd_s3_q;

  // partial products of gd x tick length
  logic        [  GroupDelayW+13:0] product_lo_s4_q;
  logic        [  GroupDelayW+12:0] product_mid_s4_q;
  logic        [  GroupDelayW+12:0] product_hi_s4_q;

  // product resolved in two halves
  logic        [          PosW-1:0] product_sum_s5_q;
  logic        [          PosW-1:0] product_carry_s5_q;
  logic        [          LowW-1:0] product_low_s6_q;
  logic                             product_cy_s6_q;
  logic        [         HighW-1:0] product_sum_hi_s6_q;
  logic        [         HighW-1:0] product_carry_hi_s6_q;
  logic        [          PosW-1:0] product_s7_q;

  // u = offset + Tgd + trim term
  logic        [          PosW-1:0] u_sum_s8_q;
  logic        [          PosW-1:0] u_carry_s8_q;
  logic        [          LowW-1:0] u_low_s9_q;
  logic                             u_cy_s9_q;
  logic        [         HighW-1:0] u_sum_hi_s9_q;
  logic        [         HighW-1:0] u_carry_hi_s9_q;
  logic        [          PosW-1:0] u_s10_q;

  // window offset
  logic        [        CountW-1:0] distance_s11_q;
  logic        [         SlotW-1:0] slot_s11_q;
  logic        [        PhaseW-1:0] phase_s11_q;
  logic        [       LambdaW-1:0] lambda_s11_q;

  // counts and trims travel beside the arithmetic
  logic        [        CountW-1:0] count_q               [Stages];
  logic                             mature_q              [Stages];
  logic signed [         TrimW-1:0] trim_q                [Stages];

  logic        [          PosW-1:0] tgd;
  logic        [          PosW-1:0] trim_term;
  logic        [          PosW-1:0] offset;
  logic        [LambdaW+PhaseW-1:0] u_shifted_phase;
  logic        [        CountW-1:0] n_index;
  logic        [            LowW:0] low_sum;

  // pipeline control
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], issue_i};
    end
  end

  always_ff @(posedge clk) begin
    ctrl_q[0] <= '{stream: stream_i, modulator_b: modulator_b_i};
    for (int i = 1; i < Stages; i++) begin
      if (valid_q[i-1]) ctrl_q[i] <= ctrl_q[i-1];
    end
    for (int i = 3; i < Stages; i++) begin
      if (valid_q[i-1]) begin
        count_q[i]  <= count_q[i-1];
        mature_q[i] <= mature_q[i-1];
        trim_q[i]   <= trim_q[i-1];
      end
    end
  end

  // read data arrives two cycles after the issue; other generations have no inputs yet
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      gd_s3_q   <= group_delay_i;
      trim_q[2] <= trim_i;
      if (count_i.generation == generation_i) begin
        count_q[2]  <= count_i.count;
        mature_q[2] <= count_i.mature;
      end else begin
        count_q[2]  <= '0;
        mature_q[2] <= 1'b0;
      end
    end
  end

  // gd x tick length in three partial products
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      product_lo_s4_q  <= gd_s3_q * tick_length_i[13:0];
      product_mid_s4_q <= gd_s3_q * tick_length_i[26:14];
      product_hi_s4_q  <= gd_s3_q * tick_length_i[39:27];
    end
  end

  // carry-save sum of the partial products
  always_ff @(posedge clk) begin
    logic [PosW-1:0] a, b, c;
    if (valid_q[3]) begin
      a = PosW'(product_lo_s4_q);
      b = PosW'(product_mid_s4_q) << 14;
      c = PosW'(product_hi_s4_q) << 27;
      product_sum_s5_q   <= a ^ b ^ c;
      product_carry_s5_q <= ((a & b) | (a & c) | (b & c)) << 1;
    end
  end

  // low half with registered carry, then high half
  assign low_sum = {1'b0, product_sum_s5_q[LowW-1:0]} + {1'b0, product_carry_s5_q[LowW-1:0]};

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      product_low_s6_q      <= low_sum[LowW-1:0];
      product_cy_s6_q       <= low_sum[LowW];
      product_sum_hi_s6_q   <= product_sum_s5_q[PosW-1:LowW];
      product_carry_hi_s6_q <= product_carry_s5_q[PosW-1:LowW];
    end
    if (valid_q[5]) begin
      product_s7_q <= {
        product_sum_hi_s6_q + product_carry_hi_s6_q + HighW'(product_cy_s6_q), product_low_s6_q
      };
    end
  end

  // Tgd = gd x tick length x 2^r / 2^16, then the three terms of u in carry-save form
  always_comb begin
    tgd = product_s7_q >> (16 - 32'(rate_i));
    trim_term = ctrl_q[6].modulator_b ? (PosW'(trim_q[6]) << 8) : '0;
    offset = ctrl_q[6].modulator_b ? offset_b_i : offset_a_i;
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      u_sum_s8_q   <= offset ^ tgd ^ trim_term;
      u_carry_s8_q <= ((offset & tgd) | (offset & trim_term) | (tgd & trim_term)) << 1;
    end
  end

  always_ff @(posedge clk) begin
    logic [LowW:0] sum;
    if (valid_q[7]) begin
      sum = {1'b0, u_sum_s8_q[LowW-1:0]} + {1'b0, u_carry_s8_q[LowW-1:0]};
      u_low_s9_q      <= sum[LowW-1:0];
      u_cy_s9_q       <= sum[LowW];
      u_sum_hi_s9_q   <= u_sum_s8_q[PosW-1:LowW];
      u_carry_hi_s9_q <= u_carry_s8_q[PosW-1:LowW];
    end
    if (valid_q[8]) begin
      u_s10_q <= {u_sum_hi_s9_q + u_carry_hi_s9_q + HighW'(u_cy_s9_q), u_low_s9_q};
    end
  end

  // n, phase and lambda; distance = count - 9 - n is the age of the window's newest input
  always_comb begin
    u_shifted_phase = (LambdaW + PhaseW)'(u_s10_q >> (11 + 32'(rate_i)));
    n_index         = CountW'(u_s10_q >> (NShift + 32'(rate_i)));
  end

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      distance_s11_q <= count_q[9] - n_index - CountW'(9);
      slot_s11_q     <= n_index[SlotW-1:0] + SlotW'(8);
      lambda_s11_q   <= u_shifted_phase[LambdaW-1:0];
      phase_s11_q    <= u_shifted_phase[LambdaW+:PhaseW];
    end
  end

  // n and the count are compared modulo 2^(26 - r)
  function automatic logic signed [CountW-1:0] sign_extend(input logic [CountW-1:0] value,
                                                           input logic [RateW-1:0] rate);
    logic signed [CountW-1:0] shifted;
    shifted = signed'(value << rate);
    return shifted >>> rate;
  endfunction

  logic signed [CountW-1:0] distance;
  logic                     behind;
  logic                     far;
  logic        [ SlotW-1:0] distance_low;
  logic signed [       7:0] limit;
  logic signed [       7:0] last_tap;
  logic                     incomplete;

  always_comb begin
    distance     = sign_extend(distance_s11_q, rate_i);
    behind       = distance < 0;
    far          = distance > CountW'(HeldAge);
    distance_low = distance_s11_q[SlotW-1:0];
    if (mature_q[10] || count_q[10] > CountW'(HeldAge)) limit = 8'(HeldAge);
    else limit = 8'(count_q[10]) - 8'sd1;
    last_tap = limit - 8'(distance_low);
    if (far || last_tap < -8'sd1) last_tap = -8'sd1;
    if (last_tap > 8'sd15) last_tap = 8'sd15;
    incomplete = !mature_q[10] && (far || (8'(count_q[10]) < 8'(distance_low) + 8'(2 * Taps + 1)));
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
    end else begin
      result_valid_o <= valid_q[10];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      result_stream_o   <= ctrl_q[10].stream;
      result_o.slot     <= slot_s11_q;
      result_o.last_tap <= SlotW'(last_tap);
      result_o.invalid  <= far || (distance > CountW'(Taps - 1)) || incomplete;
      result_o.phase    <= phase_s11_q;
      result_o.lambda   <= lambda_s11_q;
      arrived_o         <= !behind;
      incomplete_o      <= incomplete;
    end
  end

endmodule
