module btm_regs_servo
  import btm_pkg::*;
  import btm_regs_pkg::*;
(
    input logic clk,
    input logic rst_ni,

    input  reg_index_e        index_i,
    input  logic              request_i,
    input  logic              commit_i,
    input  logic       [31:0] merged_i,
    input  logic       [31:0] wdata_i,
    input  logic       [31:0] byte_mask_i,
    output logic              refuse_o,

    output servo_cfg_t servo_cfg_o
);

  servo_cfg_t servo_q;
  logic [5:0] req_gain;
  logic req_settle_limit;
  logic req_settle_count;
  logic req_step_threshold;
  logic req_slew_rate;
  logic req_slew_limit;
  logic req_bias_limit;
  logic req_lock_count;
  logic slew_limit_refuse;
  logic [SlewLimitW-1:0] merged_slew_limit;

  // write requests
  assign req_gain[0] = request_i & (index_i == IdxGainTrackPhase);
  assign req_gain[1] = request_i & (index_i == IdxGainTrackFreq);
  assign req_gain[2] = request_i & (index_i == IdxGainTrackDrift);
  assign req_gain[3] = request_i & (index_i == IdxGainAcqPhase);
  assign req_gain[4] = request_i & (index_i == IdxGainAcqFreq);
  assign req_gain[5] = request_i & (index_i == IdxGainAcqDrift);
  assign req_settle_limit = request_i & (index_i == IdxSettleLimit);
  assign req_settle_count = request_i & (index_i == IdxSettleCount);
  assign req_step_threshold = request_i & (index_i == IdxStepThreshold);
  assign req_slew_rate = request_i & (index_i == IdxSlewRate);
  assign req_slew_limit = request_i & (index_i == IdxSlewLimit);
  assign req_bias_limit = request_i & (index_i == IdxBiasLimit);
  assign req_lock_count = request_i & (index_i == IdxLockCount);

  // merged off the read multiplexer, so the check does not lengthen the path to pslverr
  assign merged_slew_limit = (servo_q.slew_limit & ~byte_mask_i[SlewLimitW-1:0]) |
                             (wdata_i[SlewLimitW-1:0] & byte_mask_i[SlewLimitW-1:0]);
  assign slew_limit_refuse = merged_slew_limit > MaxSlewLimit;
  assign refuse_o = req_slew_limit & slew_limit_refuse;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      servo_q <= servo_cfg_t'{
          track_phase: DefaultTrackPhase,
          track_freq: DefaultTrackFreq,
          track_drift: DefaultTrackDrift,
          acq_phase: DefaultAcqPhase,
          acq_freq: DefaultAcqFreq,
          acq_drift: DefaultAcqDrift,
          settle_limit: DefaultSettleLimit,
          settle_count: DefaultSettleCount,
          step_threshold: DefaultStepThreshold,
          slew_rate: DefaultSlewRate,
          slew_limit: DefaultSlewLimit,
          bias_limit: DefaultBiasLimit,
          lock_count: DefaultLockCount
      };
    end else if (commit_i) begin
      if (req_gain[0]) servo_q.track_phase <= servo_gain_t'(merged_i[21:0]);
      if (req_gain[1]) servo_q.track_freq <= servo_gain_t'(merged_i[21:0]);
      if (req_gain[2]) servo_q.track_drift <= servo_gain_t'(merged_i[21:0]);
      if (req_gain[3]) servo_q.acq_phase <= servo_gain_t'(merged_i[21:0]);
      if (req_gain[4]) servo_q.acq_freq <= servo_gain_t'(merged_i[21:0]);
      if (req_gain[5]) servo_q.acq_drift <= servo_gain_t'(merged_i[21:0]);
      if (req_settle_limit) servo_q.settle_limit <= merged_i;
      if (req_settle_count) servo_q.settle_count <= merged_i[7:0];
      if (req_step_threshold) servo_q.step_threshold <= merged_i;
      if (req_slew_rate) servo_q.slew_rate <= merged_i;
      if (req_slew_limit && !slew_limit_refuse) servo_q.slew_limit <= merged_slew_limit;
      if (req_bias_limit) servo_q.bias_limit <= merged_i;
      if (req_lock_count) servo_q.lock_count <= merged_i[LockCountW-1:0];
    end
  end

  assign servo_cfg_o = servo_q;

  logic unused_bits;
  assign unused_bits = ^{wdata_i[31:SlewLimitW], byte_mask_i[31:SlewLimitW]};

endmodule
