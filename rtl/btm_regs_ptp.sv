module btm_regs_ptp
  import btm_pkg::*;
  import btm_ptp_pkg::*;
  import btm_regs_pkg::*;
(
    input logic clk,
    input logic rst_ni,

    input  reg_index_e        index_i,
    input  logic              request_i,
    input  logic              commit_i,
    input  logic              read_sample_i,
    input  logic       [31:0] wdata_i,
    input  logic       [31:0] byte_mask_i,
    output logic              refuse_o,

    // judged on the state before the write's edge
    input logic stopped_i,
    input logic armed_i,

    input  logic [CycleW-1:0] cycle_i,
    input  logic              pulse_valid_i,
    input  logic              pulse_ptp_i,
    input  logic [CycleW-1:0] pulse_timestamp_i,
    input  logic              pulse_synchronized_i,
    output logic              apply_pulse_o,

    output logic                      set_valid_o,
    output ptp_set_t                  set_time_o,
    output logic                      step_valid_o,
    output logic     [  PtpStepW-1:0] step_o,
    output logic                      addend_valid_o,
    output logic     [PtpAddendW-1:0] addend_o,
    output logic                      sync_valid_o,
    output logic                      sync_o,
    output logic     [ PtpEvents-1:0] event_enable_o,
    output logic                      pop_o,
    output logic                      time_source_o,
    output logic                      locked_o
);

  ptp_set_t                  set_q;
  logic     [  PtpStepW-1:0] step_q;
  logic     [PtpAddendW-1:0] addend_q;
  logic                      sync_q;
  logic     [ PtpEvents-1:0] event_enable_q;
  logic                      time_source_q;
  logic                      locked_q;
  logic                      set_valid_q;
  logic                      step_valid_q;
  logic                      addend_valid_q;
  logic                      sync_valid_q;
  logic                      pop_q;
  logic     [    CycleW-1:0] set_cycle_q;
  logic                      pulse_before_set_q;
  logic                      pulse_stale;

  logic                      req_set_ns;
  logic                      req_set_sec_low;
  logic                      req_set_sec_high;
  logic                      req_command;
  logic                      req_step;
  logic                      req_addend;
  logic                      req_sync;
  logic                      req_event_enable;
  logic                      req_time_source;

  logic     [          31:0] merged_set_ns;
  logic     [          31:0] merged_set_sec_low;
  logic     [          31:0] merged_set_sec_high;
  logic     [          31:0] merged_step;
  logic     [          31:0] merged_addend;
  logic     [          31:0] merged_sync;
  logic     [          31:0] merged_event_enable;
  logic     [          31:0] merged_time_source;

  logic                      set_command;
  logic                      set_ns_refuse;
  logic                      command_refuse;
  logic                      step_refuse;
  logic                      addend_refuse;
  logic                      time_source_refuse;

  function automatic logic [31:0] merge(input logic [31:0] stored, input logic [31:0] written,
                                        input logic [31:0] mask);
    return (stored & ~mask) | (written & mask);
  endfunction

  // write requests
  assign req_set_ns = request_i & (index_i == IdxPtpSetNs);
  assign req_set_sec_low = request_i & (index_i == IdxPtpSetSecLo);
  assign req_set_sec_high = request_i & (index_i == IdxPtpSetSecHi);
  assign req_command = request_i & (index_i == IdxPtpCommand);
  assign req_step = request_i & (index_i == IdxPtpStep);
  assign req_addend = request_i & (index_i == IdxPtpAddend);
  assign req_sync = request_i & (index_i == IdxPtpSync);
  assign req_event_enable = request_i & (index_i == IdxPtpEventEnable);
  assign req_time_source = request_i & (index_i == IdxTimeSource);

  // merged directly, off the read multiplexer, to keep the range checks short
  assign merged_set_ns = merge(32'(set_q.ns), wdata_i, byte_mask_i);
  assign merged_set_sec_low = merge(set_q.sec[31:0], wdata_i, byte_mask_i);
  assign merged_set_sec_high = merge(32'(set_q.sec[PtpSecW-1:32]), wdata_i, byte_mask_i);
  assign merged_step = merge(step_q, wdata_i, byte_mask_i);
  assign merged_addend = merge(addend_q, wdata_i, byte_mask_i);
  assign merged_sync = merge(32'(sync_q), wdata_i, byte_mask_i);
  assign merged_event_enable = merge(32'(event_enable_q), wdata_i, byte_mask_i);
  assign merged_time_source = merge(32'(time_source_q), wdata_i, byte_mask_i);

  // refusals
  assign set_command = wdata_i[0] & byte_mask_i[0];
  assign set_ns_refuse = merged_set_ns > 32'(PtpNsPerSecond - 1'b1);
  // an armed apply could meet pulses of either time scale
  assign command_refuse = set_command & (~stopped_i | armed_i);
  assign step_refuse = ($signed(
      merged_step
  ) > $signed(
      PtpStepLimit
  )) || ($signed(
      merged_step
  ) < -$signed(
      PtpStepLimit
  ));
  assign addend_refuse = (merged_addend < PtpAddendMin) || (merged_addend > PtpAddendMax);
  assign time_source_refuse = ~stopped_i | armed_i;

  assign refuse_o = (req_set_ns & set_ns_refuse) | (req_command & command_refuse) |
                    (req_step & step_refuse) | (req_addend & addend_refuse) |
                    (req_time_source & time_source_refuse);

  // registers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q          <= '0;
      step_q         <= '0;
      addend_q       <= PtpAddendNominal;
      sync_q         <= 1'b0;
      event_enable_q <= '0;
      time_source_q  <= 1'b0;
    end else if (commit_i) begin
      if (req_set_ns && !set_ns_refuse) set_q.ns <= merged_set_ns[PtpNsW-1:0];
      if (req_set_sec_low) set_q.sec[31:0] <= merged_set_sec_low;
      if (req_set_sec_high) set_q.sec[PtpSecW-1:32] <= merged_set_sec_high[PtpSecW-33:0];
      if (req_step && !step_refuse) step_q <= merged_step;
      if (req_addend && !addend_refuse) addend_q <= merged_addend;
      if (req_sync) sync_q <= merged_sync[0];
      if (req_event_enable) event_enable_q <= merged_event_enable[PtpEvents-1:0];
      if (req_time_source && !time_source_refuse) time_source_q <= merged_time_source[0];
    end
  end

  // strobes to the clock in the cycle after the access cycle, with the value just stored
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      set_valid_q    <= 1'b0;
      step_valid_q   <= 1'b0;
      addend_valid_q <= 1'b0;
      sync_valid_q   <= 1'b0;
    end else begin
      set_valid_q    <= commit_i & req_command & set_command & ~command_refuse;
      step_valid_q   <= commit_i & req_step & ~step_refuse;
      addend_valid_q <= commit_i & req_addend & ~addend_refuse;
      sync_valid_q   <= commit_i & req_sync;
    end
  end

  // a capture entry is popped in the last access cycle of its PTP_CAPTURE_SEC_HI read
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q <= 1'b0;
    end else begin
      pop_q <= read_sample_i & (index_i == IdxPtpCaptureSecHi);
    end
  end

  // A generator pulse stamped before the cycle of a set's strobe carries the time before the set and
  // reaches pulse_valid_i about 11 cycles after its crossing, so it can meet an apply armed after the
  // set. The held pulse is judged a cycle ahead, since the time base passes it on a cycle later, and a
  // strobe in either of those cycles comes after its crossing.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      set_cycle_q <= '0;
      pulse_before_set_q <= 1'b0;
    end else begin
      if (set_valid_q) set_cycle_q <= cycle_i;
      pulse_before_set_q <= set_valid_q | (pulse_timestamp_i < set_cycle_q);
    end
  end

  assign pulse_stale   = pulse_ptp_i & (pulse_before_set_q | set_valid_q);

  // a pulse of the other source was on its way at a source change
  assign apply_pulse_o = pulse_valid_i & (pulse_ptp_i == time_source_q) & ~pulse_stale;

  // synchronized bit of the last generator pulse, cleared by a change of the source
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
    end else if (commit_i && req_time_source && !time_source_refuse) begin
      locked_q <= 1'b0;
    end else if (pulse_valid_i && pulse_ptp_i && time_source_q) begin
      locked_q <= pulse_synchronized_i;
    end
  end

  assign set_valid_o = set_valid_q;
  assign set_time_o = set_q;
  assign step_valid_o = step_valid_q;
  assign step_o = step_q;
  assign addend_valid_o = addend_valid_q;
  assign addend_o = addend_q;
  assign sync_valid_o = sync_valid_q;
  assign sync_o = sync_q;
  assign event_enable_o = event_enable_q;
  assign pop_o = pop_q;
  assign time_source_o = time_source_q;
  assign locked_o = locked_q;

  logic unused_bits;
  assign unused_bits = ^{
    merged_set_sec_high[31:PtpSecW-32],
    merged_sync[31:1],
    merged_event_enable[31:PtpEvents],
    merged_time_source[31:1]
  };

endmodule
