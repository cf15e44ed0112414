module btm_resampler_mac
  import btm_pkg::*;
  import btm_resampler_pkg::*;
#(
    parameter  int unsigned NumStreams  = 256,
    localparam int unsigned StreamAddrW = (NumStreams > 1) ? $clog2(NumStreams) : 1,
    localparam int unsigned HistAddrW   = StreamAddrW + RowW
) (
    input  logic                            clk,
    input  logic                            rst_ni,
    input  logic                            issue_i,
    input  logic          [StreamAddrW-1:0] stream_i,
    input  logic          [       TapW-1:0] tap_i,
    input  logic                            token_i,
    input  setup_t                          setup_i,
    input  logic                            coef_write_i,
    input  logic          [ ProtoAddrW-1:0] coef_addr_i,
    input  logic          [      CoefW-1:0] coef_data_i,
    output logic                            hist_read_o,
    output logic          [      BankW-1:0] hist_bank_o,
    output logic          [  HistAddrW-1:0] hist_addr_o,
    input  entry_t                          hist_data_i,
    output logic                            coef_read_o,
    output logic                            result_valid_o,
    output logic          [StreamAddrW-1:0] result_stream_o,
    output logic                            result_token_o,
    output sample_t                         result_sample_o,
    output sample_flags_t                   result_flags_o
);

  localparam int unsigned DiffW = CoefW + 1;
  localparam int unsigned HalfLambdaW = LambdaW / 2;
  localparam int unsigned PartW = DiffW + HalfLambdaW;
  localparam int unsigned SumW = InterpW + 2;
  localparam int unsigned LowW = 28;
  localparam int unsigned HighW = AccW - LowW;
  localparam int unsigned YW = AccW - OutShift;
  localparam int unsigned Stages = 12;

  typedef struct packed {
    logic [StreamAddrW-1:0] stream;
    logic                   token;
    logic                   first;
    logic                   last;
    logic                   invalid;
  } ctrl_t;

  logic          [        Stages-1:0] valid_q;
  ctrl_t                              ctrl_q           [Stages];

  // tap addressing
  setup_t                             setup_hold_q;
  setup_t                             setup;
  logic          [          TapW-1:0] tap_q            [     2];
  logic          [         SlotW-1:0] slot;
  logic          [    ProtoAddrW-1:0] index;
  logic          [ProtoBankAddrW-1:0] index_next;
  logic                               tap_valid_s3_q;
  logic                               tap_valid_s4_q;
  logic                               odd_s3_q;
  logic                               odd_s4_q;
  logic                               end_s3_q;
  logic                               end_s4_q;
  logic          [       LambdaW-1:0] lambda_q         [   2:4];

  // prototype banks by index parity
  logic          [ProtoBankAddrW-1:0] even_addr;
  logic          [ProtoBankAddrW-1:0] odd_addr;
  logic          [         CoefW-1:0] even_rdata;
  logic          [         CoefW-1:0] odd_rdata;

  // coefficient interpolation
  logic signed   [         CoefW-1:0] h0;
  logic signed   [         CoefW-1:0] h1;
  logic signed   [         DiffW-1:0] diff_s5_q;
  logic signed   [         CoefW-1:0] h0_q             [   5:6];
  logic signed   [           PartW:0] part_lo_s6_q;
  logic signed   [           PartW:0] part_hi_s6_q;
  logic          [          SumW-1:0] coef_sum_s7_q;
  logic          [          SumW-1:0] coef_carry_s7_q;
  logic                               coef_cy_s7_q;
  logic signed   [       InterpW-1:0] coef_s8_q;

  // samples and flags travel beside the coefficient
  sample_t                            x_q              [   5:8];
  sample_flags_t                      flags_q          [   5:9];

  // product in four partial products, accumulated in carry-save form
  logic          [              25:0] pp_ll_s9_q;
  logic signed   [              26:0] pp_lh_s9_q;
  logic signed   [              26:0] pp_hl_s9_q;
  logic signed   [              25:0] pp_hh_s9_q;
  logic          [          AccW-1:0] acc_sum_q;
  logic          [          AccW-1:0] acc_carry_q;
  sample_flags_t                      acc_flags_q;

  // rounding and saturation
  logic          [               1:0] round_low_q;
  logic                               round_cy_q;
  logic          [         HighW-1:0] round_sum_hi_q;
  logic          [         HighW-1:0] round_carry_hi_q;
  sample_flags_t                      round_flags_q    [     2];
  logic signed   [            YW-1:0] y_q;

  // pipeline control: issue, setup and address, RAM, RAM data, then arithmetic
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], issue_i};
    end
  end

  always_ff @(posedge clk) begin
    ctrl_q[0] <= '{
        stream: stream_i,
        token: token_i,
        first: tap_i == '0,
        last: tap_i == TapW'(Taps - 1),
        invalid: 1'b0
    };
    tap_q[0] <= tap_i;
    if (valid_q[0]) tap_q[1] <= tap_q[0];
    for (int i = 1; i < Stages; i++) begin
      if (valid_q[i-1]) ctrl_q[i] <= ctrl_q[i-1];
    end
    if (valid_q[1]) ctrl_q[2].invalid <= setup.invalid;
  end

  // the setup record arrives with tap 0 and holds for the stream's 16 taps
  assign setup = ctrl_q[1].first ? setup_i : setup_hold_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) setup_hold_q <= setup;
  end

  always_comb begin
    slot        = setup.slot - SlotW'(tap_q[1]);
    index       = {tap_q[1], setup.phase};
    index_next  = index[ProtoAddrW-1:1] + 1'b1;
    even_addr   = index[0] ? index_next : index[ProtoAddrW-1:1];
    odd_addr    = index[ProtoAddrW-1:1];
    hist_read_o = valid_q[1];
    hist_bank_o = slot[BankW-1:0];
    hist_addr_o = {ctrl_q[1].stream, slot[SlotW-1:BankW]};
    coef_read_o = valid_q[1];
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      tap_valid_s3_q <= $signed({1'b0, tap_q[1]}) <= $signed(setup.last_tap);
      odd_s3_q       <= index[0];
      end_s3_q       <= index == '1;
      lambda_q[2]    <= setup.lambda;
    end
    if (valid_q[2]) begin
      tap_valid_s4_q <= tap_valid_s3_q;
      odd_s4_q       <= odd_s3_q;
      end_s4_q       <= end_s3_q;
      lambda_q[3]    <= lambda_q[2];
    end
    if (valid_q[3]) lambda_q[4] <= lambda_q[3];
  end

  // a coefficient write takes the port; the registers refuse it while the prototype is in use
  btm_ram_sp #(
      .Depth(1 << ProtoBankAddrW),
      .Width(CoefW)
  ) u_even (
      .clk    (clk),
      .en_i   (coef_read_o || (coef_write_i && !coef_addr_i[0])),
      .we_i   (coef_write_i && !coef_addr_i[0]),
      .addr_i (coef_write_i ? coef_addr_i[ProtoAddrW-1:1] : even_addr),
      .wdata_i(coef_data_i),
      .rdata_o(even_rdata)
  );

  btm_ram_sp #(
      .Depth(1 << ProtoBankAddrW),
      .Width(CoefW)
  ) u_odd (
      .clk    (clk),
      .en_i   (coef_read_o || (coef_write_i && coef_addr_i[0])),
      .we_i   (coef_write_i && coef_addr_i[0]),
      .addr_i (coef_write_i ? coef_addr_i[ProtoAddrW-1:1] : odd_addr),
      .wdata_i(coef_data_i),
      .rdata_o(odd_rdata)
  );

  // entries i and i + 1, entry 8192 reads as zero
  always_comb begin
    h0 = odd_s4_q ? odd_rdata : even_rdata;
    h1 = odd_s4_q ? even_rdata : odd_rdata;
    if (end_s4_q) h1 = '0;
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      diff_s5_q  <= DiffW'(h1) - DiffW'(h0);
      h0_q[5]    <= h0;
      x_q[5]     <= tap_valid_s4_q ? hist_data_i.sample : '0;
      flags_q[5] <= tap_valid_s4_q ? hist_data_i.flags : NoFlags;
    end
    if (valid_q[4]) begin
      h0_q[6] <= h0_q[5];
      x_q[6] <= x_q[5];
      flags_q[6] <= flags_q[5];
    end
    for (int i = 7; i <= 8; i++) begin
      if (valid_q[i-2]) begin
        x_q[i] <= x_q[i-1];
        flags_q[i] <= flags_q[i-1];
      end
    end
    if (valid_q[7]) flags_q[9] <= flags_q[8];
  end

  // (h1 - h0) x lambda in two 25 x 9 halves
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      part_lo_s6_q <= diff_s5_q * $signed({1'b0, lambda_q[4][HalfLambdaW-1:0]});
      part_hi_s6_q <= diff_s5_q * $signed({1'b0, lambda_q[4][LambdaW-1:HalfLambdaW]});
    end
  end

  // c = 16 h0 + floor(product / 2^14), the dropped low columns give one carry
  always_ff @(posedge clk) begin
    logic [SumW-1:0] a, b, c;
    if (valid_q[5]) begin
      a = SumW'(h0_q[6]) << 4;
      b = SumW'(part_hi_s6_q >>> 5);
      c = SumW'(part_lo_s6_q >>> 14);
      coef_sum_s7_q   <= a ^ b ^ c;
      coef_carry_s7_q <= ((a & b) | (a & c) | (b & c)) << 1;
      coef_cy_s7_q    <= 1'(({1'b0, part_lo_s6_q[13:0]} + {1'b0, part_hi_s6_q[4:0], 9'd0}) >> 14);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      coef_s8_q <= InterpW'(coef_sum_s7_q + coef_carry_s7_q + SumW'(coef_cy_s7_q));
    end
  end

  // c x x as four partial products: c = ch 2^14 + cl, x = xh 2^12 + xl
  always_ff @(posedge clk) begin
    logic [13:0] cl;
    logic signed [13:0] ch;
    logic [11:0] xl;
    logic signed [11:0] xh;
    if (valid_q[7]) begin
      cl = coef_s8_q[13:0];
      ch = coef_s8_q[27:14];
      xl = x_q[8][11:0];
      xh = x_q[8][23:12];
      pp_ll_s9_q <= cl * xl;
      pp_lh_s9_q <= $signed({1'b0, cl}) * xh;
      pp_hl_s9_q <= ch * $signed({1'b0, xl});
      pp_hh_s9_q <= ch * xh;
    end
  end

  // accumulate 16 taps, four products and the two accumulator vectors per cycle
  always_ff @(posedge clk) begin
    logic [AccW-1:0] t0, t1, t2, t3, t4, t5;
    logic [AccW-1:0] s1, c1, s2, c2, s3, c3, s4, c4;
    if (valid_q[8]) begin
      t0 = AccW'(pp_ll_s9_q);
      t1 = AccW'(pp_lh_s9_q) << 12;
      t2 = AccW'(pp_hl_s9_q) << 14;
      t3 = AccW'(pp_hh_s9_q) << 26;
      t4 = ctrl_q[8].first ? '0 : acc_sum_q;
      t5 = ctrl_q[8].first ? '0 : acc_carry_q;
      s1 = t0 ^ t1 ^ t2;
      c1 = ((t0 & t1) | (t0 & t2) | (t1 & t2)) << 1;
      s2 = t3 ^ t4 ^ t5;
      c2 = ((t3 & t4) | (t3 & t5) | (t4 & t5)) << 1;
      s3 = s1 ^ c1 ^ s2;
      c3 = ((s1 & c1) | (s1 & s2) | (c1 & s2)) << 1;
      s4 = s3 ^ c3 ^ c2;
      c4 = ((s3 & c3) | (s3 & c2) | (c3 & c2)) << 1;
      acc_sum_q   <= s4;
      acc_carry_q <= c4;
      acc_flags_q <= (ctrl_q[8].first ? NoFlags : acc_flags_q) | flags_q[9];
    end
  end

  // y = floor((acc + 2^25) / 2^26), low half with a registered carry
  always_ff @(posedge clk) begin
    logic [LowW:0] low;
    if (valid_q[9] && ctrl_q[9].last) begin
      low = {1'b0, acc_sum_q[LowW-1:0]} + {1'b0, acc_carry_q[LowW-1:0]} + (LowW + 1)'(1 << (OutShift - 1));
      round_low_q      <= low[LowW-1:LowW-2];
      round_cy_q       <= low[LowW];
      round_sum_hi_q   <= acc_sum_q[AccW-1:LowW];
      round_carry_hi_q <= acc_carry_q[AccW-1:LowW];
      round_flags_q[0] <= acc_flags_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[10] && ctrl_q[10].last) begin
      y_q <= {round_sum_hi_q + round_carry_hi_q + HighW'(round_cy_q), round_low_q};
      round_flags_q[1] <= round_flags_q[0];
    end
  end

  // saturation
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
    end else begin
      result_valid_o <= valid_q[11] && ctrl_q[11].last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[11] && ctrl_q[11].last) begin
      result_stream_o <= ctrl_q[11].stream;
      result_token_o <= ctrl_q[11].token;
      result_flags_o <= round_flags_q[1];
      result_flags_o.invalid <= round_flags_q[1].invalid || ctrl_q[11].invalid;
      if (y_q > YW'(SampleMax)) begin
        result_sample_o <= SampleMax;
        result_flags_o.clip <= 1'b1;
      end else if (y_q < YW'(SampleMin)) begin
        result_sample_o <= SampleMin;
        result_flags_o.clip <= 1'b1;
      end else begin
        result_sample_o <= sample_t'(y_q);
      end
    end
  end

endmodule
