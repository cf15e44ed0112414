module btm_droop
  import btm_pkg::*;
  import btm_coef_pkg::*;
#(
    parameter int unsigned NumStreams = 256
) (
    input  logic           clk,
    input  logic           rst_ni,
    input  cfg_t           cfg_i,
    input  logic           in_valid_i,
    input  stream_sample_t in_i,
    output logic           in_ready_o,
    output logic           out_valid_o,
    output stream_sample_t out_o,
    input  logic           out_ready_i,
    output logic           overrun_o
);

  localparam int unsigned StreamAddrW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned Half = DroopTaps / 2;
  localparam int unsigned Stored = DroopTaps - 1;
  localparam int unsigned PreW = SampleW + 1;
  localparam int unsigned SumW = DroopSumW;
  localparam int unsigned Low = DroopFracBits - DroopGuardBits;
  localparam int unsigned FlagCount = $bits(sample_flags_t);
  localparam int unsigned AgeW = $clog2(DroopTaps);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned CountW = QueuePtrW + 1;
  localparam logic [PreW-1:0] SignFlip = PreW'(1) << (PreW - 1);

  function automatic int unsigned digit_count();
    int unsigned count;
    count = 0;
    for (int k = 0; k < Half; k++) begin
      for (int j = 0; j < DroopCoefW; j++)
      count += int'(DroopCsdPos[k][j]) + int'(DroopCsdNeg[k][j]);
    end
    return count;
  endfunction

  function automatic int unsigned rows_after(input int unsigned rows, input int unsigned levels);
    int unsigned count;
    count = rows;
    for (int unsigned l = 0; l < levels; l++) begin
      if (count > 2) count = (count / 3) * 2 + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned levels_to_two(input int unsigned rows);
    int unsigned levels;
    levels = 0;
    while (rows_after(rows, levels) > 2) levels++;
    return levels;
  endfunction

  // tree of every digit row plus the constant row, split over three stages
  localparam int unsigned Rows = digit_count() + 1;
  localparam int unsigned LevelsA = 4;
  localparam int unsigned LevelsB = 4;
  localparam int unsigned LevelsC = levels_to_two(Rows) - LevelsA - LevelsB;
  localparam int unsigned RowsB = rows_after(Rows, LevelsA);
  localparam int unsigned RowsC = rows_after(RowsB, LevelsB);

  // per stream window, samples[0] is the newest stored sample
  typedef struct packed {
    logic                           phase;
    logic [FlagCount-1:0][AgeW-1:0] age;
    logic [Stored-1:0][SampleW-1:0] samples;
  } window_t;

  localparam int unsigned WindowW = $bits(window_t);

  typedef struct packed {
    logic [StreamW-1:0] stream;
    sample_flags_t      flags;
    logic               generation;
    logic               output_due;
  } meta_t;

  // control
  logic                             slot_q;
  logic                             run_q;
  logic                             run_rise;
  logic                             clear_q;
  logic           [StreamAddrW-1:0] sweep_addr_q;
  logic                             sweep_write;
  logic                             pipe_busy;
  logic                             hazard;
  logic           [     CountW-1:0] credit_used_q;
  logic                             in_take;
  logic                             in_process;
  logic                             out_pop;
  logic                             drop_s7;

  // pipeline
  logic                             valid_s1_q;
  logic                             valid_s2_q;
  logic                             valid_s3_q;
  logic                             valid_s4_q;
  logic                             valid_s5_q;
  logic                             valid_s6_q;
  logic                             valid_s7_q;
  stream_sample_t                   in_s1_q;
  stream_sample_t                   in_s2_q;
  meta_t                            meta_s2;
  meta_t                            meta_s3_q;
  meta_t                            meta_s4_q;
  meta_t                            meta_s5_q;
  meta_t                            meta_s6_q;
  meta_t                            meta_s7_q;
  window_t                          old_s2;
  window_t                          new_s2;
  window_t                          new_s3_q;
  logic           [       PreW-1:0] pair_s2       [      Half];
  logic           [       PreW-1:0] pair_s3_q     [      Half];
  logic           [       SumW-1:0] rows_s3       [      Rows];
  logic           [       SumW-1:0] rows_s3_out   [     RowsB];
  logic           [       SumW-1:0] rows_s4_q     [     RowsB];
  logic           [       SumW-1:0] rows_s4_out   [     RowsC];
  logic           [       SumW-1:0] rows_s5_q     [     RowsC];
  logic           [       SumW-1:0] rows_s5_out   [         2];
  logic           [       SumW-1:0] rows_s6_q     [         2];
  logic           [       SumW-1:0] sum_s7_q;

  // ram
  logic                             ram_en;
  logic                             ram_we;
  logic           [StreamAddrW-1:0] ram_addr;
  logic           [    WindowW-1:0] ram_wdata;
  logic           [    WindowW-1:0] ram_rdata;

  // output queue
  stream_sample_t                   queue_q       [QueueDepth];
  logic           [  QueuePtrW-1:0] queue_wr_q;
  logic           [  QueuePtrW-1:0] queue_rd_q;
  logic           [     CountW-1:0] queue_count_q;
  logic                             queue_push;
  stream_sample_t                   queue_in;

  // run edge and window clear
  assign run_rise = cfg_i.run & ~run_q;
  assign pipe_busy = valid_s1_q | valid_s2_q | valid_s3_q;
  assign sweep_write = clear_q & ~run_rise & ~pipe_busy;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      slot_q <= 1'b0;
    end else begin
      run_q  <= cfg_i.run;
      slot_q <= ~slot_q;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b1;
      sweep_addr_q <= '0;
    end else if (run_rise) begin
      clear_q <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_write) begin
      clear_q <= (sweep_addr_q != StreamAddrW'(NumStreams - 1));
      sweep_addr_q <= sweep_addr_q + 1'b1;
    end
  end

  // a stream still in flight has not written its window back yet
  always_comb begin
    hazard = 1'b0;
    if (valid_s1_q && in_s1_q.stream == in_i.stream) hazard = 1'b1;
    if (valid_s2_q && in_s2_q.stream == in_i.stream) hazard = 1'b1;
  end

  // accept
  always_comb begin
    in_ready_o = 1'b0;
    if (!clear_q && !run_rise) begin
      if (!cfg_i.run) in_ready_o = 1'b1;
      else in_ready_o = ~slot_q & ~hazard & (credit_used_q < CountW'(QueueDepth));
    end
  end

  assign in_take = in_valid_i & in_ready_o;
  assign in_process = in_take & cfg_i.run;
  assign out_pop = out_valid_o & out_ready_i;
  assign drop_s7 = valid_s7_q & ~meta_s7_q.output_due;

  // every input in flight holds a queue entry until it leaves without an output or is popped
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_used_q <= '0;
    end else if (in_process || out_pop || drop_s7) begin
      credit_used_q <= credit_used_q + CountW'(in_process) - CountW'(out_pop) - CountW'(drop_s7);
    end
  end

  // window ram, reads on even slots and write-backs on odd slots
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = in_i.stream[StreamAddrW-1:0];
    ram_wdata = new_s3_q;
    if (sweep_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = sweep_addr_q;
      ram_wdata = '0;
    end else if (valid_s3_q) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = meta_s3_q.stream[StreamAddrW-1:0];
    end else if (in_process) begin
      ram_en = 1'b1;
    end
  end

  btm_ram_sp #(
      .Depth(NumStreams),
      .Width(WindowW)
  ) u_window_ram (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // valid pipe
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
      valid_s5_q <= 1'b0;
      valid_s6_q <= 1'b0;
      valid_s7_q <= 1'b0;
    end else begin
      valid_s1_q <= in_process;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
      valid_s5_q <= valid_s4_q;
      valid_s6_q <= valid_s5_q;
      valid_s7_q <= valid_s6_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_process) in_s1_q <= in_i;
    if (valid_s1_q) in_s2_q <= in_s1_q;
  end

  // shift the new sample in, pre-add symmetric pairs, age the window flags
  assign old_s2 = window_t'(ram_rdata);

  always_comb begin
    logic [SampleW-1:0] window[DroopTaps];
    window[0] = in_s2_q.sample;
    for (int k = 1; k < DroopTaps; k++) window[k] = old_s2.samples[k-1];
    for (int k = 0; k < Half; k++) begin
      pair_s2[k] = {window[k][SampleW-1], window[k]} +
                   {window[DroopTaps-1-k][SampleW-1], window[DroopTaps-1-k]};
    end
    for (int k = 0; k < Stored; k++) new_s2.samples[k] = window[k];
    new_s2.phase = ~old_s2.phase;
    meta_s2.stream = in_s2_q.stream;
    meta_s2.generation = in_s2_q.generation;
    meta_s2.output_due = old_s2.phase;
    for (int f = 0; f < FlagCount; f++) begin
      meta_s2.flags[f] = in_s2_q.flags[f] | (old_s2.age[f] != '0);
      if (in_s2_q.flags[f]) new_s2.age[f] = AgeW'(Stored);
      else if (old_s2.age[f] != '0) new_s2.age[f] = old_s2.age[f] - 1'b1;
      else new_s2.age[f] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      meta_s3_q <= meta_s2;
      new_s3_q  <= new_s2;
      pair_s3_q <= pair_s2;
    end
  end

  // one row per csd digit, sign bit inverted so no row needs sign extension
  function automatic logic [SumW-1:0] place(input logic [PreW-1:0] row, input int unsigned shift);
    if (shift >= Low) return SumW'(row) << (shift - Low);
    return SumW'(row >> (Low - shift));
  endfunction

  always_comb begin
    int unsigned row;
    row = 0;
    for (int r = 0; r < Rows; r++) rows_s3[r] = '0;
    for (int k = 0; k < Half; k++) begin
      for (int j = 0; j < DroopCoefW; j++) begin
        if (DroopCsdPos[k][j]) begin
          rows_s3[row] = place(pair_s3_q[k] ^ SignFlip, j);
          row++;
        end
        if (DroopCsdNeg[k][j]) begin
          rows_s3[row] = place(~pair_s3_q[k] ^ SignFlip, j);
          row++;
        end
      end
    end
    rows_s3[Rows-1] = DroopSumConst;
  end

  btm_droop_csa #(
      .InRows (Rows),
      .OutRows(RowsB),
      .Levels (LevelsA),
      .Width  (SumW)
  ) u_csa_a (
      .rows_i(rows_s3),
      .rows_o(rows_s3_out)
  );

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      meta_s4_q <= meta_s3_q;
      rows_s4_q <= rows_s3_out;
    end
  end

  btm_droop_csa #(
      .InRows (RowsB),
      .OutRows(RowsC),
      .Levels (LevelsB),
      .Width  (SumW)
  ) u_csa_b (
      .rows_i(rows_s4_q),
      .rows_o(rows_s4_out)
  );

  always_ff @(posedge clk) begin
    if (valid_s4_q) begin
      meta_s5_q <= meta_s4_q;
      rows_s5_q <= rows_s4_out;
    end
  end

  btm_droop_csa #(
      .InRows (RowsC),
      .OutRows(2),
      .Levels (LevelsC),
      .Width  (SumW)
  ) u_csa_c (
      .rows_i(rows_s5_q),
      .rows_o(rows_s5_out)
  );

  always_ff @(posedge clk) begin
    if (valid_s5_q) begin
      meta_s6_q <= meta_s5_q;
      rows_s6_q <= rows_s5_out;
    end
  end

  // carry-propagate add
  always_ff @(posedge clk) begin
    if (valid_s6_q) begin
      meta_s7_q <= meta_s6_q;
      sum_s7_q  <= rows_s6_q[0] + rows_s6_q[1];
    end
  end

  // drop the guard bits, saturate
  always_comb begin
    logic [SumW-DroopGuardBits-1:0] rounded;
    rounded = sum_s7_q[SumW-1:DroopGuardBits];
    queue_in.stream = meta_s7_q.stream;
    queue_in.generation = meta_s7_q.generation;
    queue_in.flags = meta_s7_q.flags;
    queue_in.sample = rounded[SampleW-1:0];
    if (rounded[SumW-DroopGuardBits-1:SampleW-1] != '0 &&
        rounded[SumW-DroopGuardBits-1:SampleW-1] != '1) begin
      queue_in.sample = rounded[SumW-DroopGuardBits-1] ? SampleMin : SampleMax;
      queue_in.flags.clip = 1'b1;
    end
  end

  assign queue_push = valid_s7_q & meta_s7_q.output_due;

  always_ff @(posedge clk) begin
    if (queue_push) queue_q[queue_wr_q] <= queue_in;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) queue_wr_q <= queue_wr_q + 1'b1;
      if (out_pop) queue_rd_q <= queue_rd_q + 1'b1;
      if (queue_push != out_pop) begin
        queue_count_q <= queue_push ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
      end
    end
  end

  assign out_valid_o = (queue_count_q != '0);
  assign out_o = queue_q[queue_rd_q];
  assign overrun_o = queue_push & ~out_pop & (queue_count_q == CountW'(QueueDepth));

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.rate, cfg_i.bank, cfg_i.phase_offset, cfg_i.pulse_period_ms,
                        cfg_i.epoch_label, cfg_i.generation, DroopCoef[0],
                        sum_s7_q[DroopGuardBits-1:0]};

endmodule
