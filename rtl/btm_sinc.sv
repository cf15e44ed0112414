module btm_sinc
  import btm_pkg::*;
#(
    parameter int unsigned NumStreams = 256
) (
    input  logic                        clk,
    input  logic                        rst_ni,
    input  cfg_t                        cfg_i,
    input  logic                        word_valid_i,
    input  mod_word_t                   word_i,
    output logic                        word_ready_o,
    output logic                        sample_valid_o,
    output stream_sample_t              sample_o,
    input  logic                        sample_ready_i,
    input  logic           [1:0]        inject_enable_i,
    input  logic           [1:0][255:0] inject_mask_i,
    input  sample_t        [1:0]        inject_sample_i,
    output logic                        overrun_o
);

  localparam int unsigned StreamAddrW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned History = 4;
  localparam int unsigned Stage2W = 6;
  localparam int unsigned Stage3W = 11;
  localparam int unsigned Stage4W = 16;
  localparam int unsigned BranchW = 20;
  localparam int unsigned SumW = 21;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned CountW = QueuePtrW + 1;

  // per stream state, element [History-1] of each history is the newest
  typedef struct packed {
    logic [History-1:0]              flags;
    logic [History-1:0][Stage4W-1:0] stage4;
    logic [History-1:0][Stage3W-1:0] stage3;
    logic [History-1:0][Stage2W-1:0] stage2;
    logic [History-1:0]              stage1;
  } state_t;

  localparam int unsigned StateW = $bits(state_t);

  // history of an alternating bitstream, so a cleared stream starts from zero signal
  localparam state_t IdleState = '{
      flags: '0,
      stage4: {History{16'd16384}},
      stage3: {History{11'd512}},
      stage2: {History{6'd16}},
      stage1: 4'b1010
  };

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic               unstable;
    logic               generation;
    logic               word_parity;
  } meta_t;

  // control
  logic                                          slot_q;
  logic                                          run_q;
  logic                                          run_rise;
  logic                                          clear_q;
  logic           [StreamAddrW-1:0]              sweep_addr_q;
  logic                                          sweep_write;
  logic                                          pipe_busy;
  logic                                          hazard;
  logic           [     CountW-1:0]              credit_used_q;
  logic                                          word_take;
  logic                                          word_process;
  logic                                          sample_pop;

  // pipeline
  logic                                          valid_s1_q;
  logic                                          valid_s2_q;
  logic                                          valid_s3_q;
  logic                                          valid_s4_q;
  logic                                          valid_s5_q;
  logic                                          valid_s6_q;
  logic                                          valid_s7_q;
  mod_word_t                                     word_s1_q;
  mod_word_t                                     word_s2_q;
  meta_t                                         meta_s3_q;
  meta_t                                         meta_s4_q;
  meta_t                                         meta_s5_q;
  meta_t                                         meta_s6_q;
  meta_t                                         meta_s7_q;
  state_t                                        old_s2;
  state_t                                        new_s5;
  logic           [    History-1:0][Stage2W-1:0] old_stage2_s3_q;
  logic           [    History-1:0][Stage3W-1:0] old_stage3_s3_q;
  logic           [    History-1:0][Stage3W-1:0] old_stage3_s4_q;
  logic           [    History-1:0][Stage4W-1:0] old_stage4_s3_q;
  logic           [    History-1:0][Stage4W-1:0] old_stage4_s4_q;
  logic           [    History-1:0][Stage4W-1:0] old_stage4_s5_q;
  logic           [    History-1:0]              flags_s3_q;
  logic           [    History-1:0]              flags_s4_q;
  logic           [    History-1:0]              flags_s5_q;
  logic           [    History-1:0]              stage1_hist_s3_q;
  logic           [    History-1:0]              stage1_hist_s4_q;
  logic           [    History-1:0]              stage1_hist_s5_q;
  logic           [    History-1:0][Stage2W-1:0] stage2_hist_s4_q;
  logic           [    History-1:0][Stage2W-1:0] stage2_hist_s5_q;
  logic           [    History-1:0][Stage3W-1:0] stage3_hist_s5_q;
  logic           [    Stage2W-1:0]              stage1_s2        [         8];
  logic           [    Stage2W-1:0]              stage1_s3_q      [         8];
  logic           [    Stage3W-1:0]              stage2_s3        [         4];
  logic           [    Stage3W-1:0]              stage2_s4_q      [         4];
  logic           [    Stage4W-1:0]              stage3_s4        [         2];
  logic           [    Stage4W-1:0]              stage3_s5_q      [         2];
  logic           [    BranchW-1:0]              odd_s6_q;
  logic           [    BranchW-1:0]              even_s6_q;
  logic           [       SumW-1:0]              sum_s7_q;

  // ram
  logic                                          ram_en;
  logic                                          ram_we;
  logic           [StreamAddrW-1:0]              ram_addr;
  logic           [     StateW-1:0]              ram_wdata;
  logic           [     StateW-1:0]              ram_rdata;

  // output queue
  stream_sample_t                                queue_q          [QueueDepth];
  logic           [  QueuePtrW-1:0]              queue_wr_q;
  logic           [  QueuePtrW-1:0]              queue_rd_q;
  logic           [     CountW-1:0]              queue_count_q;
  logic                                          queue_push;
  stream_sample_t                                queue_in;

  // run edge and state clear
  assign run_rise = cfg_i.run & ~run_q;
  assign pipe_busy = valid_s1_q | valid_s2_q | valid_s3_q | valid_s4_q | valid_s5_q;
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

  // a stream still in flight has not written its state back yet
  always_comb begin
    hazard = 1'b0;
    if (valid_s1_q && word_s1_q.stream == word_i.stream) hazard = 1'b1;
    if (valid_s2_q && word_s2_q.stream == word_i.stream) hazard = 1'b1;
    if (valid_s3_q && meta_s3_q.stream == word_i.stream) hazard = 1'b1;
    if (valid_s4_q && meta_s4_q.stream == word_i.stream) hazard = 1'b1;
  end

  // accept
  always_comb begin
    word_ready_o = 1'b0;
    if (!clear_q && !run_rise) begin
      if (!cfg_i.run) word_ready_o = 1'b1;
      else word_ready_o = ~slot_q & ~hazard & (credit_used_q < CountW'(QueueDepth));
    end
  end

  assign word_take = word_valid_i & word_ready_o;
  assign word_process = word_take & cfg_i.run;
  assign sample_pop = sample_valid_o & sample_ready_i;

  // every word in flight holds a queue entry, so the queue never overflows
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_used_q <= '0;
    end else if (word_process != sample_pop) begin
      credit_used_q <= word_process ? credit_used_q + 1'b1 : credit_used_q - 1'b1;
    end
  end

  // state ram, reads on even slots and write-backs on odd slots
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = word_i.stream[StreamAddrW-1:0];
    ram_wdata = new_s5;
    if (sweep_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = sweep_addr_q;
      ram_wdata = IdleState;
    end else if (valid_s5_q) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = meta_s5_q.stream[StreamAddrW-1:0];
    end else if (word_process) begin
      ram_en = 1'b1;
    end
  end

  btm_ram_sp #(
      .Depth(NumStreams),
      .Width(StateW)
  ) u_state_ram (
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
      valid_s1_q <= word_process;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
      valid_s5_q <= valid_s4_q;
      valid_s6_q <= valid_s5_q;
      valid_s7_q <= valid_s6_q;
    end
  end

  always_ff @(posedge clk) begin
    if (word_process) word_s1_q <= word_i;
    if (valid_s1_q) word_s2_q <= word_s1_q;
  end

  assign old_s2 = state_t'(ram_rdata);

  // one polyphase output of (1+z^-1)^5 /2, split into its two input phases
  function automatic logic [BranchW-1:0] branch_odd(input logic [BranchW-1:0] newest,
                                                    input logic [BranchW-1:0] middle,
                                                    input logic [BranchW-1:0] oldest);
    return newest + BranchW'(10) * middle + BranchW'(5) * oldest;
  endfunction

  function automatic logic [BranchW-1:0] branch_even(input logic [BranchW-1:0] newest,
                                                     input logic [BranchW-1:0] middle,
                                                     input logic [BranchW-1:0] oldest);
    return BranchW'(5) * newest + BranchW'(10) * middle + oldest;
  endfunction

  // stage 1, 16 bits to 8 samples
  always_comb begin
    logic [BranchW-1:0] ext[History+16];
    for (int i = 0; i < History; i++) ext[i] = BranchW'(old_s2.stage1[i]);
    for (int i = 0; i < 16; i++) ext[History+i] = BranchW'(word_s2_q.bits[i]);
    for (int j = 0; j < 8; j++) begin
      stage1_s2[j] = Stage2W'(branch_odd(ext[2*j+5], ext[2*j+3], ext[2*j+1]) +
                              branch_even(ext[2*j+4], ext[2*j+2], ext[2*j]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      meta_s3_q.stream <= word_s2_q.stream;
      meta_s3_q.generation <= word_s2_q.generation;
      meta_s3_q.word_parity <= word_s2_q.word_parity;
      meta_s3_q.unstable <= word_s2_q.unstable | (|old_s2.flags);
      old_stage2_s3_q <= old_s2.stage2;
      old_stage3_s3_q <= old_s2.stage3;
      old_stage4_s3_q <= old_s2.stage4;
      flags_s3_q <= {old_s2.flags[History-2:0], word_s2_q.unstable};
      stage1_hist_s3_q <= word_s2_q.bits[15:12];
      stage1_s3_q <= stage1_s2;
    end
  end

  // stage 2, 8 samples to 4
  always_comb begin
    logic [BranchW-1:0] ext[History+8];
    for (int i = 0; i < History; i++) ext[i] = BranchW'(old_stage2_s3_q[i]);
    for (int i = 0; i < 8; i++) ext[History+i] = BranchW'(stage1_s3_q[i]);
    for (int j = 0; j < 4; j++) begin
      stage2_s3[j] = Stage3W'(branch_odd(ext[2*j+5], ext[2*j+3], ext[2*j+1]) +
                              branch_even(ext[2*j+4], ext[2*j+2], ext[2*j]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      meta_s4_q <= meta_s3_q;
      old_stage3_s4_q <= old_stage3_s3_q;
      old_stage4_s4_q <= old_stage4_s3_q;
      flags_s4_q <= flags_s3_q;
      stage1_hist_s4_q <= stage1_hist_s3_q;
      for (int i = 0; i < History; i++) stage2_hist_s4_q[i] <= stage1_s3_q[4+i];
      stage2_s4_q <= stage2_s3;
    end
  end

  // stage 3, 4 samples to 2
  always_comb begin
    logic [BranchW-1:0] ext[History+4];
    for (int i = 0; i < History; i++) ext[i] = BranchW'(old_stage3_s4_q[i]);
    for (int i = 0; i < 4; i++) ext[History+i] = BranchW'(stage2_s4_q[i]);
    for (int j = 0; j < 2; j++) begin
      stage3_s4[j] = Stage4W'(branch_odd(ext[2*j+5], ext[2*j+3], ext[2*j+1]) +
                              branch_even(ext[2*j+4], ext[2*j+2], ext[2*j]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4_q) begin
      meta_s5_q <= meta_s4_q;
      old_stage4_s5_q <= old_stage4_s4_q;
      flags_s5_q <= flags_s4_q;
      stage1_hist_s5_q <= stage1_hist_s4_q;
      stage2_hist_s5_q <= stage2_hist_s4_q;
      for (int i = 0; i < History; i++) stage3_hist_s5_q[i] <= stage2_s4_q[i];
      stage3_s5_q <= stage3_s4;
    end
  end

  // the complete new state is written back in this stage
  always_comb begin
    new_s5.flags  = flags_s5_q;
    new_s5.stage4 = {stage3_s5_q[1], stage3_s5_q[0], old_stage4_s5_q[3], old_stage4_s5_q[2]};
    new_s5.stage3 = stage3_hist_s5_q;
    new_s5.stage2 = stage2_hist_s5_q;
    new_s5.stage1 = stage1_hist_s5_q;
  end

  // stage 4, 2 samples to 1, branches here and their sum in the next stage
  always_ff @(posedge clk) begin
    if (valid_s5_q) begin
      meta_s6_q <= meta_s5_q;
      odd_s6_q <= branch_odd(
          BranchW'(stage3_s5_q[1]), BranchW'(old_stage4_s5_q[3]), BranchW'(old_stage4_s5_q[1])
      );
      even_s6_q <= branch_even(
          BranchW'(stage3_s5_q[0]), BranchW'(old_stage4_s5_q[2]), BranchW'(old_stage4_s5_q[0])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6_q) begin
      meta_s7_q <= meta_s6_q;
      sum_s7_q  <= SumW'(odd_s6_q) + SumW'(even_s6_q);
    end
  end

  // scale by 16 around mid-scale, only a full-ones window reaches the clip value
  always_comb begin
    queue_in.stream = meta_s7_q.stream;
    queue_in.generation = meta_s7_q.generation;
    queue_in.flags = NoFlags;
    queue_in.flags.unstable = meta_s7_q.unstable;
    if (sum_s7_q[SumW-1]) begin
      queue_in.sample = SampleMax;
      queue_in.flags.clip = 1'b1;
    end else begin
      queue_in.sample = {~sum_s7_q[SumW-2], sum_s7_q[SumW-3:0], 4'b0000};
    end
    // the test unit holds two words, so a word taken late still finds its own value
    if (inject_enable_i[meta_s7_q.word_parity] &&
        inject_mask_i[meta_s7_q.word_parity][meta_s7_q.stream]) begin
      queue_in.sample = inject_sample_i[meta_s7_q.word_parity];
      queue_in.flags.clip = 1'b0;
      queue_in.flags.test = 1'b1;
    end
  end

  assign queue_push = valid_s7_q;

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
      if (sample_pop) queue_rd_q <= queue_rd_q + 1'b1;
      if (queue_push != sample_pop) begin
        queue_count_q <= queue_push ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
      end
    end
  end

  assign sample_valid_o = (queue_count_q != '0);
  assign sample_o = queue_q[queue_rd_q];
  assign overrun_o = queue_push & ~sample_pop & (queue_count_q == CountW'(QueueDepth));

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.rate, cfg_i.bank, cfg_i.phase_offset, cfg_i.pulse_period_ms,
                        cfg_i.epoch_label, cfg_i.generation};

endmodule
