module btm_ptp_table
  import btm_ptp_pkg::*;
(
    input  logic        [PtpPeriodMsW-1:0] period_ms_i,
    output ptp_period_t                    period_o
);

  localparam logic [PtpNsW-1:0] NsPerMs = 30'd1_000_000;

  function automatic ptp_period_t entry(
      input logic [PtpPeriodMsW-1:0] period_ms, input logic [PtpIndexW-1:0] per_second,
      input logic [PtpRecipW-1:0] recip_ns, input logic [PtpRecipW-1:0] recip_ms);
    ptp_period_t value;
    value.valid = 1'b1;
    value.period_ms = period_ms;
    value.per_second = per_second;
    value.period_ns = PtpNsW'(period_ms * NsPerMs);
    value.half_ns = value.period_ns >> 1;
    value.split_offset = PtpStepW'(value.half_ns) + PtpStepW'(PtpNsPerSecond);
    value.split_advance = PtpStepW'(value.period_ns) + PtpStepW'(value.half_ns);
    value.recip_ns = recip_ns;
    value.recip_ms = recip_ms;
    return value;
  endfunction

  // recip_ns = floor(2^40 / period_ns), recip_ms = ceil(2^20 / period_ms)
  always_comb begin
    case (period_ms_i)
      10'd1:    period_o = entry(10'd1, 10'd1000, 21'd1_099_511, 21'd1_048_576);
      10'd2:    period_o = entry(10'd2, 10'd500, 21'd549_755, 21'd524_288);
      10'd4:    period_o = entry(10'd4, 10'd250, 21'd274_877, 21'd262_144);
      10'd5:    period_o = entry(10'd5, 10'd200, 21'd219_902, 21'd209_716);
      10'd8:    period_o = entry(10'd8, 10'd125, 21'd137_438, 21'd131_072);
      10'd10:   period_o = entry(10'd10, 10'd100, 21'd109_951, 21'd104_858);
      10'd20:   period_o = entry(10'd20, 10'd50, 21'd54_975, 21'd52_429);
      10'd25:   period_o = entry(10'd25, 10'd40, 21'd43_980, 21'd41_944);
      10'd40:   period_o = entry(10'd40, 10'd25, 21'd27_487, 21'd26_215);
      10'd50:   period_o = entry(10'd50, 10'd20, 21'd21_990, 21'd20_972);
      10'd100:  period_o = entry(10'd100, 10'd10, 21'd10_995, 21'd10_486);
      10'd125:  period_o = entry(10'd125, 10'd8, 21'd8_796, 21'd8_389);
      10'd200:  period_o = entry(10'd200, 10'd5, 21'd5_497, 21'd5_243);
      10'd250:  period_o = entry(10'd250, 10'd4, 21'd4_398, 21'd4_195);
      10'd500:  period_o = entry(10'd500, 10'd2, 21'd2_199, 21'd2_098);
      10'd1000: period_o = entry(10'd1000, 10'd1, 21'd1_099, 21'd1_049);
      default:  period_o = '0;
    endcase
  end

endmodule
