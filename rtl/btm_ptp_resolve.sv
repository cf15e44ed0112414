module btm_ptp_resolve
  import btm_ptp_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_ni,
    input  ptp_raw_t                 raw_i,
    input  logic                     sub_ns_i,
    input  logic      [PtpFracW-1:0] sub_frac_i,
    output ptp_time_t                time_o
);

  localparam int unsigned WideW = PtpNsW + 2;
  localparam logic signed [WideW-1:0] Second = WideW'(PtpNsPerSecond);

  // stage 1: fraction, carries in and the lower seconds
  logic [PtpFracW-1:0] frac_s1_q;
  logic borrow_s1_q;
  logic signed [WideW-1:0] ns_s1_q;
  logic [PtpSecLowW-1:0] sec_low_s1_q;
  logic signed [1:0] sec_carry_s1_q;
  logic [PtpSecHighW-1:0] sec_high_s1_q;

  logic [PtpFracW:0] frac_diff;
  logic [PtpSecLowW:0] sec_low_sum;

  assign frac_diff = {1'b0, raw_i.frac} - {1'b0, sub_frac_i};
  assign sec_low_sum = {1'b0, raw_i.sec_low} +
      {{(PtpSecLowW - 2) {raw_i.sec_delta[2]}}, raw_i.sec_delta};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_s1_q <= '0;
      borrow_s1_q <= 1'b0;
      ns_s1_q <= '0;
      sec_low_s1_q <= '0;
      sec_carry_s1_q <= '0;
      sec_high_s1_q <= '0;
    end else begin
      frac_s1_q <= frac_diff[PtpFracW-1:0];
      borrow_s1_q <= frac_diff[PtpFracW];
      ns_s1_q <= WideW'(raw_i.ns) + WideW'(raw_i.ns_carry) - WideW'(sub_ns_i);
      sec_low_s1_q <= sec_low_sum[PtpSecLowW-1:0];
      sec_carry_s1_q <= !sec_low_sum[PtpSecLowW] ? 2'sd0 : (raw_i.sec_delta[2] ? -2'sd1 : 2'sd1);
      sec_high_s1_q <= raw_i.sec_high + {{(PtpSecHighW - 2) {raw_i.sec_carry[1]}}, raw_i.sec_carry};
    end
  end

  // stage 2: nanoseconds into 0 to 10^9 - 1, upper seconds for each carry of the lower word
  logic signed [WideW-1:0] ns_same;
  logic [PtpNsW-1:0] ns_up;
  logic signed [WideW-1:0] ns_down;
  logic [PtpSecHighW-1:0] sec_high_base;

  assign ns_same = ns_s1_q - WideW'(borrow_s1_q);
  assign ns_up = PtpNsW'(ns_s1_q) - PtpNsW'(borrow_s1_q) + PtpNsPerSecond;
  assign ns_down = ns_s1_q - WideW'(borrow_s1_q) - Second;
  assign sec_high_base = sec_high_s1_q + {{(PtpSecHighW - 2) {sec_carry_s1_q[1]}}, sec_carry_s1_q};

  logic [PtpFracW-1:0] frac_s2_q;
  logic [PtpNsW-1:0] ns_s2_q;
  logic signed [1:0] sec_delta_s2_q;
  logic [PtpSecLowW-1:0] sec_low_s2_q;
  logic [PtpSecHighW-1:0] sec_high_s2_q[3];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_s2_q <= '0;
      ns_s2_q <= '0;
      sec_delta_s2_q <= '0;
      sec_low_s2_q <= '0;
      for (int i = 0; i < 3; i++) sec_high_s2_q[i] <= '0;
    end else begin
      frac_s2_q <= frac_s1_q;
      if (ns_same[WideW-1]) begin
        ns_s2_q <= ns_up;
        sec_delta_s2_q <= -2'sd1;
      end else if (!ns_down[WideW-1]) begin
        ns_s2_q <= ns_down[PtpNsW-1:0];
        sec_delta_s2_q <= 2'sd1;
      end else begin
        ns_s2_q <= ns_same[PtpNsW-1:0];
        sec_delta_s2_q <= 2'sd0;
      end
      sec_low_s2_q <= sec_low_s1_q;
      sec_high_s2_q[0] <= sec_high_base - 1'b1;
      sec_high_s2_q[1] <= sec_high_base;
      sec_high_s2_q[2] <= sec_high_base + 1'b1;
    end
  end

  // stage 3: lower seconds, the carry picks the upper word
  logic [PtpSecLowW:0] sec_low_final;
  logic [1:0] sec_high_select;

  assign sec_low_final = {1'b0, sec_low_s2_q} +
      {{(PtpSecLowW - 1) {sec_delta_s2_q[1]}}, sec_delta_s2_q};

  always_comb begin
    if (!sec_low_final[PtpSecLowW]) begin
      sec_high_select = 2'd1;
    end else if (sec_delta_s2_q[1]) begin
      sec_high_select = 2'd0;
    end else begin
      sec_high_select = 2'd2;
    end
  end

  assign time_o.sec  = {sec_high_s2_q[sec_high_select], sec_low_final[PtpSecLowW-1:0]};
  assign time_o.ns   = ns_s2_q;
  assign time_o.frac = frac_s2_q;

endmodule
