module btm_regs_shadow
  import btm_pkg::*;
  import btm_regs_pkg::*;
(
    input logic clk,
    input logic rst_ni,

    input  reg_index_e        index_i,
    input  logic              request_i,
    input  logic              commit_i,
    input  logic       [31:0] wdata_i,
    input  logic       [31:0] byte_mask_i,
    output logic              refuse_o,

    output logic [      LabelW-1:0] apply_label_o,
    output logic                    run_o,
    output logic [       RateW-1:0] rate_o,
    output logic                    bank_o,
    output logic [      PhaseW-1:0] phase_o,
    output logic [PulsePeriodW-1:0] pulse_period_o,

    // the shadow copy as it stands after this cycle's write, so an apply in the same cycle
    // sees the write
    output logic [      LabelW-1:0] apply_label_next_o,
    output logic                    run_next_o,
    output logic [       RateW-1:0] rate_next_o,
    output logic                    bank_next_o,
    output logic [      PhaseW-1:0] phase_next_o,
    output logic [PulsePeriodW-1:0] pulse_period_next_o
);

  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(399);
  localparam logic [PulsePeriodW-1:0] LongestPulsePeriod = PulsePeriodW'(1000);

  logic [      LabelW-1:0] apply_label_q;
  logic                    run_q;
  logic [       RateW-1:0] rate_q;
  logic                    bank_q;
  logic [      PhaseW-1:0] phase_q;
  logic [PulsePeriodW-1:0] pulse_period_q;

  logic [            31:0] merged_label;
  logic [            31:0] merged_run;
  logic [            31:0] merged_rate;
  logic [            31:0] merged_bank;
  logic [            31:0] merged_phase;
  logic [            31:0] merged_pulse_period;
  logic                    req_apply_label;
  logic                    req_run;
  logic                    req_rate;
  logic                    req_bank;
  logic                    req_phase;
  logic                    req_pulse_period;
  logic                    phase_refuse;
  logic                    pulse_period_refuse;

  // write requests
  assign req_apply_label = request_i & (index_i == IdxApplyLabel);
  assign req_run = request_i & (index_i == IdxShRun);
  assign req_rate = request_i & (index_i == IdxShRate);
  assign req_bank = request_i & (index_i == IdxShBank);
  assign req_phase = request_i & (index_i == IdxShPhase);
  assign req_pulse_period = request_i & (index_i == IdxShPulsePeriod);

  // merged directly, off the read multiplexer, to keep the path into the apply short
  assign merged_label = (apply_label_q & ~byte_mask_i) | (wdata_i & byte_mask_i);
  assign merged_run = (32'(run_q) & ~byte_mask_i) | (wdata_i & byte_mask_i);
  assign merged_rate = (32'(rate_q) & ~byte_mask_i) | (wdata_i & byte_mask_i);
  assign merged_bank = (32'(bank_q) & ~byte_mask_i) | (wdata_i & byte_mask_i);
  assign merged_phase = (32'(phase_q) & ~byte_mask_i) | (wdata_i & byte_mask_i);
  assign merged_pulse_period = (32'(pulse_period_q) & ~byte_mask_i) | (wdata_i & byte_mask_i);

  assign phase_refuse = merged_phase[PhaseW-1:0] > LastPhase;
  assign pulse_period_refuse = (merged_pulse_period[PulsePeriodW-1:0] == '0) ||
                               (merged_pulse_period[PulsePeriodW-1:0] > LongestPulsePeriod);
  assign refuse_o = (req_phase & phase_refuse) | (req_pulse_period & pulse_period_refuse);

  always_comb begin
    apply_label_next_o  = apply_label_q;
    run_next_o          = run_q;
    rate_next_o         = rate_q;
    bank_next_o         = bank_q;
    phase_next_o        = phase_q;
    pulse_period_next_o = pulse_period_q;
    if (commit_i) begin
      if (req_apply_label) apply_label_next_o = merged_label;
      if (req_run) run_next_o = merged_run[0];
      if (req_rate) rate_next_o = merged_rate[RateW-1:0];
      if (req_bank) bank_next_o = merged_bank[0];
      if (req_phase && !phase_refuse) phase_next_o = merged_phase[PhaseW-1:0];
      if (req_pulse_period && !pulse_period_refuse) begin
        pulse_period_next_o = merged_pulse_period[PulsePeriodW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_label_q  <= '0;
      run_q          <= 1'b0;
      rate_q         <= '0;
      bank_q         <= 1'b0;
      phase_q        <= DefaultPhaseOffset;
      pulse_period_q <= DefaultPulsePeriodMs;
    end else if (commit_i) begin
      apply_label_q  <= apply_label_next_o;
      run_q          <= run_next_o;
      rate_q         <= rate_next_o;
      bank_q         <= bank_next_o;
      phase_q        <= phase_next_o;
      pulse_period_q <= pulse_period_next_o;
    end
  end

  assign apply_label_o  = apply_label_q;
  assign run_o          = run_q;
  assign rate_o         = rate_q;
  assign bank_o         = bank_q;
  assign phase_o        = phase_q;
  assign pulse_period_o = pulse_period_q;

  logic unused_bits;
  assign unused_bits = ^{merged_run[31:1], merged_rate[31:RateW], merged_bank[31:1],
                         merged_phase[31:PhaseW], merged_pulse_period[31:PulsePeriodW]};

endmodule
