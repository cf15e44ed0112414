module btm_regs_time
  import btm_pkg::*;
  import btm_regs_pkg::*;
(
    input logic clk,
    input logic rst_ni,

    input  reg_index_e        index_i,
    input  logic              request_i,
    input  logic              commit_i,
    input  logic              read_sample_i,
    input  logic       [31:0] merged_i,
    input  logic       [31:0] wdata_i,
    input  logic       [31:0] byte_mask_i,
    output logic              refuse_o,

    input logic            [63:0] cycle_i,
    input logic                   pulse_valid_i,
    input btm_pkg::pulse_t        pulse_i,
    input logic                   ptp_mode_i,

    output logic [31:0] window_o,
    output logic [ 7:0] miss_limit_o,
    output logic        next_label_valid_o,
    output logic [31:0] next_label_o,

    output logic [31:0] cycle_lo_o,
    output logic [31:0] cycle_hi_o,
    output logic [31:0] timestamp_lo_o,
    output logic [31:0] timestamp_hi_o,
    output logic [31:0] last_label_o
);

  logic [      31:0] window_q;
  logic [       7:0] miss_limit_q;
  logic [      31:0] next_label_q;
  logic              next_label_valid_q;
  logic [CycleW-1:0] cycle_q;
  logic [      31:0] cycle_hi_q;
  logic [CycleW-1:0] timestamp_q;
  logic [      31:0] timestamp_hi_q;
  logic [LabelW-1:0] last_label_q;
  logic              req_window;
  logic              req_miss_limit;
  logic              req_next_label;
  logic              window_refuse;
  logic              next_label_refuse;
  logic [      31:0] merged_window;

  assign req_window = request_i & (index_i == IdxWindow);
  assign req_miss_limit = request_i & (index_i == IdxMissLimit);
  assign req_next_label = request_i & (index_i == IdxNextLabel);

  // wider windows of successive pulses could overlap, and a glitch would then pass
  assign merged_window = (window_q & ~byte_mask_i) | (wdata_i & byte_mask_i);
  assign window_refuse = merged_window > MaxWindow;

  // the generator labels the pulses in PTP mode
  assign next_label_refuse = ptp_mode_i;
  assign refuse_o = (req_window & window_refuse) | (req_next_label & next_label_refuse);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q     <= DefaultWindow;
      miss_limit_q <= DefaultMissLimit;
      next_label_q <= '0;
    end else if (commit_i) begin
      if (req_window && !window_refuse) window_q <= merged_window;
      if (req_miss_limit) miss_limit_q <= merged_i[7:0];
      if (req_next_label && !next_label_refuse) next_label_q <= merged_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      next_label_valid_q <= 1'b0;
    end else begin
      next_label_valid_q <= commit_i & req_next_label & ~next_label_refuse;
    end
  end

  // the counter one cycle late, so a read sampled in the first access cycle returns the count
  // of its setup cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_i;
    end
  end

  // a low half read latches the upper half at the same edge
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_hi_q <= '0;
    end else if (read_sample_i && index_i == IdxCycleLo) begin
      cycle_hi_q <= cycle_q[63:32];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      timestamp_hi_q <= '0;
    end else if (read_sample_i && index_i == IdxTimestampLo) begin
      timestamp_hi_q <= timestamp_q[63:32];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      timestamp_q  <= '0;
      last_label_q <= '0;
    end else if (pulse_valid_i) begin
      timestamp_q  <= pulse_i.timestamp;
      last_label_q <= pulse_i.label;
    end
  end

  assign window_o = window_q;
  assign miss_limit_o = miss_limit_q;
  assign next_label_valid_o = next_label_valid_q;
  assign next_label_o = next_label_q;
  assign cycle_lo_o = cycle_q[31:0];
  assign cycle_hi_o = cycle_hi_q;
  assign timestamp_lo_o = timestamp_q[31:0];
  assign timestamp_hi_o = timestamp_hi_q;
  assign last_label_o = last_label_q;

  // the pulse's slot fields are not shown
  logic unused_bits;
  assign unused_bits = ^{pulse_i.predicted, pulse_i.period, pulse_i.phase};

endmodule
