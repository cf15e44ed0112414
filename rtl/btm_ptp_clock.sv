module btm_ptp_clock
  import btm_ptp_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         set_valid_i,
    input  ptp_set_t                     set_i,
    input  logic                         step_valid_i,
    input  logic signed [  PtpStepW-1:0] step_i,
    input  logic                         addend_valid_i,
    input  logic        [PtpAddendW-1:0] addend_i,
    input  logic                         sync_valid_i,
    input  logic                         sync_i,
    input  logic                         cross_i,
    output ptp_raw_t                     raw_o,
    output ptp_raw_t                     raw_prev_o,
    output logic        [PtpAddendW-1:0] addend_prev2_o,
    output logic        [           2:0] pending_o,
    output logic        [PtpAddendW-1:0] addend_o,
    output logic                         synchronized_o,
    output logic                         apply_o,
    output logic signed [  PtpStepW-1:0] apply_step_o,
    output logic        [PtpAddendW-1:0] apply_addend_o,
    output logic                         apply_sync_o
);

  localparam int unsigned SumW = PtpStepW;
  localparam int unsigned Candidates = 4;
  localparam logic [PtpNsW-1:0] NsStep = PtpNsW'(PtpAddendWhole);
  localparam logic [PtpNsW-1:0] NsWrapStep = NsStep - PtpNsPerSecond;
  localparam logic [PtpNsW-1:0] NearSecond = PtpNsPerSecond - 30'd4;
  localparam logic signed [SumW-1:0] Second = SumW'(PtpNsPerSecond);
  localparam logic signed [SumW-1:0] StepBig = Second - SumW'(2);

  // pending copies
  logic step_pending;
  logic step_ready;
  logic addend_ready;
  logic sync_ready;
  logic signed [PtpStepW-1:0] step_pending_value;
  logic signed [PtpStepW-1:0] step_ready_value;
  logic [PtpAddendW-1:0] addend_ready_value;
  logic sync_ready_value;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the step's pending value is read early
  logic [PtpAddendW-1:0] addend_pending_value;
  logic sync_pending_value;
  /* verilator lint_on UNUSEDSIGNAL */

  btm_ptp_pending #(
      .Width(PtpStepW)
  ) u_step (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .write_valid_i  (step_valid_i),
      .write_i        (step_i),
      .discard_i      (set_valid_i),
      .cross_i        (cross_i),
      .pending_o      (step_pending),
      .pending_value_o(step_pending_value),
      .ready_o        (step_ready),
      .ready_value_o  (step_ready_value)
  );

  btm_ptp_pending #(
      .Width(PtpAddendW)
  ) u_addend (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .write_valid_i  (addend_valid_i),
      .write_i        (addend_i),
      .discard_i      (1'b0),
      .cross_i        (cross_i),
      .pending_o      (pending_o[1]),
      .pending_value_o(addend_pending_value),
      .ready_o        (addend_ready),
      .ready_value_o  (addend_ready_value)
  );

  btm_ptp_pending #(
      .Width(1)
  ) u_sync (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .write_valid_i  (sync_valid_i),
      .write_i        (sync_i),
      .discard_i      (1'b0),
      .cross_i        (cross_i),
      .pending_o      (pending_o[2]),
      .pending_value_o(sync_pending_value),
      .ready_o        (sync_ready),
      .ready_value_o  (sync_ready_value)
  );

  assign pending_o[0] = step_pending;

  // The nanoseconds of a step are normalized by four adds in parallel, one per change of the seconds
  // (-1 to +2). Their constant parts are formed a cycle ahead, beside the eligible copy.
  logic signed [SumW-1:0] step_sum_q[Candidates];
  logic step_big_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < Candidates; j++) step_sum_q[j] <= '0;
      step_big_q <= 1'b0;
    end else begin
      for (int j = 0; j < Candidates; j++) begin
        step_sum_q[j] <= step_pending_value + SumW'(PtpAddendWhole) - Second * (j - 1);
      end
      step_big_q <= (step_pending_value >= StepBig);
    end
  end

  // clock state
  logic [PtpFracW-1:0] frac_q;
  logic ns_carry_q;
  logic [PtpNsW-1:0] ns_q;
  logic near2_q;
  logic near3_q;
  logic [PtpSecLowW-1:0] sec_low_q;
  logic signed [2:0] sec_delta_q;
  logic signed [1:0] sec_carry_q;
  logic [PtpSecHighW-1:0] sec_high_q;
  logic [PtpAddendW-1:0] addend_q;
  logic sync_q;

  logic apply_step;
  logic apply_addend;
  logic [PtpAddendW-1:0] addend_used;

  assign apply_step   = cross_i && step_ready;
  assign apply_addend = cross_i && addend_ready;
  assign addend_used  = apply_addend ? addend_ready_value : addend_q;

  // fraction, its carry reaches the nanoseconds a cycle later
  logic [PtpFracW-1:0] frac_d;
  logic ns_carry_d;

  assign {ns_carry_d, frac_d} = {1'b0, frac_q} + {1'b0, addend_used};

  // nanoseconds, the rollover was decided a cycle ahead
  logic wrap;
  logic [PtpNsW-1:0] ns_normal;

  assign wrap = ns_carry_q ? near3_q : near2_q;
  assign ns_normal = ns_q + (wrap ? NsWrapStep : NsStep) + PtpNsW'(ns_carry_q);

  logic signed [SumW-1:0] step_candidate[Candidates];
  logic [1:0] step_select;

  always_comb begin
    for (int j = 0; j < Candidates; j++) begin
      step_candidate[j] = SumW'(ns_q) + step_sum_q[j] + SumW'(ns_carry_q);
    end
    if (step_candidate[1][SumW-1]) begin
      step_select = 2'd0;
    end else if (step_candidate[2][SumW-1]) begin
      step_select = 2'd1;
    end else if (!step_big_q || step_candidate[3][SumW-1]) begin
      step_select = 2'd2;
    end else begin
      step_select = 2'd3;
    end
  end

  logic [PtpNsW-1:0] ns_d;
  logic signed [2:0] sec_delta_d;
  logic near_top;

  always_comb begin
    if (set_valid_i) begin
      ns_d = set_i.ns;
      sec_delta_d = '0;
    end else if (apply_step) begin
      ns_d = step_candidate[step_select][PtpNsW-1:0];
      sec_delta_d = $signed({1'b0, step_select}) - 3'sd1;
    end else begin
      ns_d = ns_normal;
      sec_delta_d = {2'b00, wrap};
    end
  end

  // the next rollover: within 3 ns of the second, where ns_d is always below 10^9
  assign near_top = (ns_d[PtpNsW-1:2] == NearSecond[PtpNsW-1:2]);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_q <= '0;
      ns_carry_q <= 1'b0;
      ns_q <= '0;
      near2_q <= 1'b0;
      near3_q <= 1'b0;
      sec_delta_q <= '0;
    end else begin
      frac_q <= set_valid_i ? '0 : frac_d;
      ns_carry_q <= set_valid_i ? 1'b0 : ns_carry_d;
      ns_q <= ns_d;
      near2_q <= near_top && ns_d[1];
      near3_q <= near_top && (ns_d[1:0] != 2'd0);
      sec_delta_q <= sec_delta_d;
    end
  end

  // seconds, each delta and carry one cycle behind
  logic [PtpSecLowW:0] sec_low_sum;
  logic signed [1:0] sec_carry_d;

  assign sec_low_sum = {1'b0, sec_low_q} + {{(PtpSecLowW - 2) {sec_delta_q[2]}}, sec_delta_q};
  assign sec_carry_d = !sec_low_sum[PtpSecLowW] ? 2'sd0 : (sec_delta_q[2] ? -2'sd1 : 2'sd1);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_low_q   <= '0;
      sec_carry_q <= '0;
      sec_high_q  <= '0;
    end else if (set_valid_i) begin
      sec_low_q   <= set_i.sec[PtpSecLowW-1:0];
      sec_carry_q <= '0;
      sec_high_q  <= set_i.sec[PtpSecW-1:PtpSecLowW];
    end else begin
      sec_low_q   <= sec_low_sum[PtpSecLowW-1:0];
      sec_carry_q <= sec_carry_d;
      sec_high_q  <= sec_high_q + {{(PtpSecHighW - 2) {sec_carry_q[1]}}, sec_carry_q};
    end
  end

  // in force from the crossing on
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      addend_q <= PtpAddendNominal;
      sync_q   <= 1'b0;
    end else begin
      addend_q <= addend_used;
      if (cross_i && sync_ready) begin
        sync_q <= sync_ready_value;
      end
    end
  end

  assign raw_o.sec_high = sec_high_q;
  assign raw_o.sec_carry = sec_carry_q;
  assign raw_o.sec_low = sec_low_q;
  assign raw_o.sec_delta = sec_delta_q;
  assign raw_o.ns = ns_q;
  assign raw_o.ns_carry = ns_carry_q;
  assign raw_o.frac = frac_q;

  // history for reads and stamps
  logic [PtpAddendW-1:0] addend_prev_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_prev_o <= '0;
      addend_prev_q <= PtpAddendNominal;
      addend_prev2_o <= PtpAddendNominal;
    end else begin
      raw_prev_o <= raw_o;
      addend_prev_q <= addend_used;
      addend_prev2_o <= addend_prev_q;
    end
  end

  assign addend_o = addend_q;
  assign synchronized_o = sync_q;
  assign apply_o = cross_i && (step_ready || addend_ready || sync_ready);
  assign apply_step_o = apply_step ? step_ready_value : '0;
  assign apply_addend_o = addend_used;
  assign apply_sync_o = (cross_i && sync_ready) ? sync_ready_value : sync_q;

endmodule
