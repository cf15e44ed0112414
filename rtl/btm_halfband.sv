module btm_halfband
  import btm_pkg::*;
  import btm_hb_pkg::*;
#(
    parameter int unsigned NumStreams = 256
) (
    input  logic           clk,
    input  logic           rst_ni,
    input  cfg_t           cfg_i,
    input  cfg_t           cfg_gen_i    [2],
    input  logic           droop_valid_i,
    input  stream_sample_t droop_i,
    output logic           droop_ready_o,
    output logic           local_valid_o,
    output stream_sample_t local_o,
    input  logic           local_ready_i,
    input  logic           grid_valid_i,
    input  grid_sample_t   grid_i,
    output logic           grid_ready_o,
    output logic           grid_valid_o,
    output grid_sample_t   grid_o,
    input  logic           grid_ready_i,
    output logic           overrun_o
);

  localparam int unsigned RamAddrW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned InputCountW = $clog2(InputDepth + 1);
  localparam int unsigned RecircCountW = $clog2(RecircDepth + 1);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned TagCountW = $clog2(InFlight + 1);
  localparam int unsigned FlightW = $clog2(InFlight + 2);

  typedef enum logic [1:0] {
    SweepIdle   = 2'd0,
    SweepWait   = 2'd1,
    SweepActive = 2'd2
  } sweep_e;

  typedef struct packed {
    logic [StageW-1:0]  stage;
    logic [StreamW-1:0] stream;
    logic               generation;
    dest_e              dest;
  } ctrl_t;

  // configuration as seen by this unit
  logic                              run_q;
  logic           [       RateW-1:0] rate_q;
  logic                              generation_q;
  logic           [       RateW-1:0] cfg_rate;
  logic                              epoch;
  logic                              run_rise;
  logic                              stopped;
  logic           [             1:0] grid_run;

  // sweep
  sweep_e                            sweep_q;
  logic                              sweep_full_q;
  logic           [   NumStages-1:0] sweep_mask_q;
  logic           [    RamAddrW-1:0] sweep_addr_q;
  logic                              sweep_full_busy;
  logic                              sweep_hb_busy;
  logic                              sweep_clear;
  logic           [   NumStages-1:0] epoch_mask;

  // queues
  job_t                              droop_job;
  logic                              droop_push;
  logic                              droop_pop;
  logic                              droop_drop;
  logic                              droop_valid;
  logic                              droop_full;
  job_t                              droop_head;
  logic           [ InputCountW-1:0] droop_count;
  logic                              droop_overrun;

  grid_sample_t                      h6_head_sample;
  job_t                              h6_head;
  logic                              h6_push;
  logic                              h6_pop;
  logic                              h6_drop;
  logic                              h6_valid;
  logic                              h6_full;
  logic           [ InputCountW-1:0] h6_count;
  logic                              h6_overrun;

  job_t                              recirc_job;
  logic                              recirc_push;
  logic                              recirc_pop;
  logic                              recirc_drop;
  logic                              recirc_valid;
  logic                              recirc_full;
  job_t                              recirc_head;
  logic           [RecircCountW-1:0] recirc_count;
  logic                              recirc_overrun;

  tick_tag_t                         tag_head;
  logic                              tag_push;
  logic                              tag_pop;
  logic                              tag_valid;
  logic                              tag_full;
  logic           [   TagCountW-1:0] tag_count;
  logic                              tag_overrun;

  stream_sample_t                    local_sample;
  logic                              local_push;
  logic                              local_pop;
  logic                              local_full;
  logic           [   OutCountW-1:0] local_count;
  logic                              local_overrun;

  grid_sample_t                      grid_sample;
  logic                              grid_push;
  logic                              grid_pop;
  logic                              grid_full;
  logic           [   OutCountW-1:0] grid_count;
  logic                              grid_overrun;

  // issue and pipeline
  logic                              slot_q;
  logic                              hb_enable;
  logic                              h6_enable;
  logic                              recirc_room;
  logic                              local_room;
  logic                              grid_room;
  logic                              issue_valid;
  job_t                              issue_job;
  dest_e                             issue_dest;
  ctrl_t                             issue_ctrl;
  logic                              ctrl_valid_q    [1:PipeStages];
  ctrl_t                             ctrl_q          [1:PipeStages];
  entry_t                            entry_q         [         1:2];
  logic           [     FlightW-1:0] flight_q        [           3];
  logic                              window_busy;
  logic                              window_hb_busy;
  logic                              exit_valid;
  ctrl_t                             exit_ctrl;

  operand_t                          operand;
  logic                              operand_valid;
  logic                              result_valid;
  sample_t                           result;
  sample_flags_t                     result_flags;

  // configuration
  assign cfg_rate = (cfg_i.rate > RateW'(MaxRate)) ? RateW'(MaxRate) : cfg_i.rate;
  assign epoch = (cfg_i.generation != generation_q);
  assign run_rise = cfg_i.run && !run_q;
  assign stopped = !run_q;
  assign grid_run = {cfg_gen_i[1].run, cfg_gen_i[0].run};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      rate_q       <= '0;
      generation_q <= 1'b0;
    end else begin
      run_q        <= cfg_i.run;
      rate_q       <= cfg_rate;
      generation_q <= cfg_i.generation;
    end
  end

  // sweeps: all windows after reset and at run rising, the used stages at an epoch
  assign epoch_mask = NumStages'((LocalStages + 1)'(2) << cfg_rate) - 1'b1;

  assign sweep_full_busy = (sweep_q != SweepIdle) && sweep_full_q;
  assign sweep_hb_busy = (sweep_q != SweepIdle);
  assign sweep_clear = (sweep_q == SweepActive) && (sweep_addr_q == RamAddrW'(NumStreams - 1));

  always_comb begin
    window_busy = 1'b0;
    window_hb_busy = 1'b0;
    for (int unsigned c = 1; c <= 3; c++) begin
      window_busy |= ctrl_valid_q[c];
      window_hb_busy |= ctrl_valid_q[c] && (ctrl_q[c].stage != StageH6);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= SweepWait;
      sweep_full_q <= 1'b1;
      sweep_mask_q <= '1;
      sweep_addr_q <= '0;
    end else if (run_rise) begin
      sweep_q      <= SweepWait;
      sweep_full_q <= 1'b1;
      sweep_mask_q <= '1;
      sweep_addr_q <= '0;
    end else if (epoch && run_q && cfg_i.run && !sweep_full_busy) begin
      sweep_q      <= SweepWait;
      sweep_full_q <= 1'b0;
      sweep_mask_q <= epoch_mask;
      sweep_addr_q <= '0;
    end else begin
      unique case (sweep_q)
        SweepWait: begin
          if (sweep_full_q ? !window_busy : !window_hb_busy) sweep_q <= SweepActive;
        end
        SweepActive: begin
          if (sweep_clear) sweep_q <= SweepIdle;
          sweep_addr_q <= sweep_addr_q + 1'b1;
        end
        default: ;
      endcase
    end
  end

  // droop input
  always_comb begin
    droop_job = '0;
    droop_job.stream = droop_i.stream;
    droop_job.sample = droop_i.sample;
    droop_job.flags = droop_i.flags;
    droop_job.generation = droop_i.generation;
  end

  assign droop_ready_o = !sweep_full_busy && (stopped || !droop_full);
  assign droop_push = droop_valid_i && droop_ready_o && !stopped;

  btm_hb_fifo #(
      .T    (job_t),
      .Depth(InputDepth)
  ) u_droop_fifo (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .flush_i  (stopped),
      .push_i   (droop_push),
      .data_i   (droop_job),
      .pop_i    (droop_pop),
      .data_o   (droop_head),
      .valid_o  (droop_valid),
      .full_o   (droop_full),
      .count_o  (droop_count),
      .overrun_o(droop_overrun)
  );

  // H6 input
  assign grid_ready_o = !sweep_full_busy && (stopped || !h6_full);
  assign h6_push = grid_valid_i && grid_ready_o && !stopped;

  btm_hb_fifo #(
      .T    (grid_sample_t),
      .Depth(InputDepth)
  ) u_h6_fifo (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .flush_i  (stopped),
      .push_i   (h6_push),
      .data_i   (grid_i),
      .pop_i    (h6_pop),
      .data_o   (h6_head_sample),
      .valid_o  (h6_valid),
      .full_o   (h6_full),
      .count_o  (h6_count),
      .overrun_o(h6_overrun)
  );

  always_comb begin
    h6_head = '0;
    h6_head.stage = StageH6;
    h6_head.stream = h6_head_sample.stream;
    h6_head.sample = h6_head_sample.sample;
    h6_head.flags = h6_head_sample.flags;
    h6_head.generation = h6_head_sample.generation;
  end

  // recirculated jobs
  btm_hb_fifo #(
      .T    (job_t),
      .Depth(RecircDepth)
  ) u_recirc_fifo (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .flush_i  (stopped),
      .push_i   (recirc_push),
      .data_i   (recirc_job),
      .pop_i    (recirc_pop),
      .data_o   (recirc_head),
      .valid_o  (recirc_valid),
      .full_o   (recirc_full),
      .count_o  (recirc_count),
      .overrun_o(recirc_overrun)
  );

  // room counts the outputs that jobs in flight may still deliver
  assign recirc_room = (RecircCountW + 1)'(recirc_count) + (RecircCountW + 1)'(flight_q[DestRecirc])
      < (RecircCountW + 1)'(RecircDepth);
  assign local_room = (OutCountW + 1)'(local_count) + (OutCountW + 1)'(flight_q[DestLocal])
      < (OutCountW + 1)'(OutDepth);
  assign grid_room = (OutCountW + 1)'(grid_count) + (OutCountW + 1)'(flight_q[DestGrid])
      < (OutCountW + 1)'(OutDepth);

  assign hb_enable = !stopped && !sweep_hb_busy;
  assign h6_enable = !stopped && !sweep_full_busy;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b1;
    end else begin
      slot_q <= !slot_q;
    end
  end

  btm_hb_arbiter u_arbiter (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .slot_i        (slot_q),
      .hb_enable_i   (hb_enable),
      .h6_enable_i   (h6_enable),
      .rate_i        (rate_q),
      .generation_i  (generation_q),
      .grid_run_i    (grid_run),
      .recirc_valid_i(recirc_valid),
      .recirc_i      (recirc_head),
      .droop_valid_i (droop_valid),
      .droop_i       (droop_head),
      .h6_valid_i    (h6_valid),
      .h6_i          (h6_head),
      .recirc_room_i (recirc_room),
      .local_room_i  (local_room),
      .grid_room_i   (grid_room),
      .recirc_pop_o  (recirc_pop),
      .droop_pop_o   (droop_pop),
      .h6_pop_o      (h6_pop),
      .recirc_drop_o (recirc_drop),
      .droop_drop_o  (droop_drop),
      .h6_drop_o     (h6_drop),
      .issue_valid_o (issue_valid),
      .issue_o       (issue_job),
      .issue_dest_o  (issue_dest)
  );

  // job control, one entry per pipeline stage
  always_comb begin
    issue_ctrl.stage = issue_job.stage;
    issue_ctrl.stream = issue_job.stream;
    issue_ctrl.generation = issue_job.generation;
    issue_ctrl.dest = issue_dest;
  end

  for (genvar c = 1; c <= PipeStages; c++) begin : g_ctrl
    logic  previous_valid;
    ctrl_t previous;
    if (c == 1) begin : g_first
      assign previous_valid = issue_valid;
      assign previous = issue_ctrl;
    end else begin : g_next
      assign previous_valid = ctrl_valid_q[c-1];
      assign previous = ctrl_q[c-1];
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_valid_q[c] <= 1'b0;
      end else begin
        ctrl_valid_q[c] <= previous_valid && !stopped;
      end
    end

    always_ff @(posedge clk) begin
      if (previous_valid) ctrl_q[c] <= previous;
    end
  end

  // sample and flags until the window stage
  always_ff @(posedge clk) begin
    if (issue_valid) entry_q[1] <= '{flags: issue_job.flags, sample : issue_job.sample};
    if (ctrl_valid_q[1]) entry_q[2] <= entry_q[1];
  end

  assign exit_ctrl  = ctrl_q[PipeStages];
  assign exit_valid = ctrl_valid_q[PipeStages];

  // outputs owed by jobs in flight, per destination
  for (genvar d = 0; d < 3; d++) begin : g_flight
    logic enter;
    logic leave;
    assign enter = issue_valid && (issue_dest == dest_e'(d));
    assign leave = exit_valid && (exit_ctrl.dest == dest_e'(d));

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        flight_q[d] <= '0;
      end else if (stopped) begin
        flight_q[d] <= '0;
      end else if (enter && !leave) begin
        flight_q[d] <= flight_q[d] + 1'b1;
      end else if (leave && !enter) begin
        flight_q[d] <= flight_q[d] - 1'b1;
      end
    end
  end

  btm_hb_datapath #(
      .NumStreams(NumStreams)
  ) u_datapath (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .kill_i             (stopped),
      .read_valid_i       (issue_valid),
      .read_stage_i       (issue_job.stage),
      .read_addr_i        (RamAddrW'(issue_job.stream)),
      .arrive_valid_i     (ctrl_valid_q[2]),
      .arrive_stage_i     (ctrl_q[2].stage),
      .arrive_addr_i      (RamAddrW'(ctrl_q[2].stream)),
      .arrive_entry_i     (entry_q[2]),
      .arrive_generation_i(ctrl_q[2].generation),
      .sweep_valid_i      (sweep_q == SweepActive),
      .sweep_mask_i       (sweep_mask_q),
      .sweep_addr_i       (sweep_addr_q),
      .operand_valid_o    (operand_valid),
      .operand_o          (operand)
  );

  btm_hb_filter u_filter (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .kill_i         (stopped),
      .operand_valid_i(operand_valid),
      .operand_i      (operand),
      .result_valid_o (result_valid),
      .result_o       (result),
      .result_flags_o (result_flags)
  );

  // H6 tags wait beside the pipeline, one per H6 job
  assign tag_push = issue_valid && (issue_dest == DestGrid);
  assign tag_pop  = exit_valid && (exit_ctrl.dest == DestGrid);

  btm_hb_fifo #(
      .T    (tick_tag_t),
      .Depth(InFlight)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .flush_i  (stopped),
      .push_i   (tag_push),
      .data_i   (h6_head_sample.tag),
      .pop_i    (tag_pop),
      .data_o   (tag_head),
      .valid_o  (tag_valid),
      .full_o   (tag_full),
      .count_o  (tag_count),
      .overrun_o(tag_overrun)
  );

  // results
  assign recirc_push = result_valid && !stopped && (exit_ctrl.dest == DestRecirc);
  assign local_push  = result_valid && !stopped && (exit_ctrl.dest == DestLocal);
  assign grid_push   = result_valid && !stopped && (exit_ctrl.dest == DestGrid);

  always_comb begin
    recirc_job.stage = exit_ctrl.stage + 1'b1;
    recirc_job.stream = exit_ctrl.stream;
    recirc_job.sample = result;
    recirc_job.flags = result_flags;
    recirc_job.generation = exit_ctrl.generation;

    local_sample.stream = exit_ctrl.stream;
    local_sample.sample = result;
    local_sample.flags = result_flags;
    local_sample.generation = exit_ctrl.generation;

    grid_sample.stream = exit_ctrl.stream;
    grid_sample.sample = result;
    grid_sample.flags = result_flags;
    grid_sample.generation = exit_ctrl.generation;
    grid_sample.tag = tag_head;
  end

  // output queues drain after a stop, so valid never drops before ready
  assign local_pop = local_valid_o && local_ready_i;

  btm_hb_fifo #(
      .T    (stream_sample_t),
      .Depth(OutDepth)
  ) u_local_fifo (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .flush_i  (1'b0),
      .push_i   (local_push),
      .data_i   (local_sample),
      .pop_i    (local_pop),
      .data_o   (local_o),
      .valid_o  (local_valid_o),
      .full_o   (local_full),
      .count_o  (local_count),
      .overrun_o(local_overrun)
  );

  assign grid_pop = grid_valid_o && grid_ready_i;

  btm_hb_fifo #(
      .T    (grid_sample_t),
      .Depth(OutDepth)
  ) u_grid_fifo (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .flush_i  (1'b0),
      .push_i   (grid_push),
      .data_i   (grid_sample),
      .pop_i    (grid_pop),
      .data_o   (grid_o),
      .valid_o  (grid_valid_o),
      .full_o   (grid_full),
      .count_o  (grid_count),
      .overrun_o(grid_overrun)
  );

  // status seen only by the bound checker, and configuration fields this unit ignores
  logic unused_observed;
  assign unused_observed = ^{cfg_i, droop_drop, droop_count, h6_drop, h6_count, recirc_drop,
      recirc_full, tag_valid, tag_full, tag_count, local_full, grid_full};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_o <= 1'b0;
    end else begin
      overrun_o <= droop_overrun || h6_overrun || recirc_overrun || tag_overrun ||
          local_overrun || grid_overrun;
    end
  end

endmodule
