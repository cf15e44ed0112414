module btm_hb_datapath
  import btm_pkg::*;
  import btm_hb_pkg::*;
#(
    parameter  int unsigned NumStreams = 256,
    localparam int unsigned RamAddrW   = (NumStreams > 1) ? $clog2(NumStreams) : 1
) (
    input  logic                     clk,
    input  logic                     rst_ni,
    input  logic                     kill_i,
    // window read in the issue cycle
    input  logic                     read_valid_i,
    input  logic     [   StageW-1:0] read_stage_i,
    input  logic     [ RamAddrW-1:0] read_addr_i,
    // the same job two cycles later, when its window arrives
    input  logic                     arrive_valid_i,
    input  logic     [   StageW-1:0] arrive_stage_i,
    input  logic     [ RamAddrW-1:0] arrive_addr_i,
    input  entry_t                   arrive_entry_i,
    input  logic                     arrive_generation_i,
    // clearing sweep
    input  logic                     sweep_valid_i,
    input  logic     [NumStages-1:0] sweep_mask_i,
    input  logic     [ RamAddrW-1:0] sweep_addr_i,
    // pairs of an output job
    output logic                     operand_valid_o,
    output operand_t                 operand_o
);

  localparam int unsigned HbWindowW = $bits(hb_window_t);
  localparam int unsigned H6WindowW = $bits(h6_window_t);

  // window stage, one cycle after arrival
  logic                       window_valid_q;
  logic                       window_held_q;
  logic       [   StageW-1:0] window_stage_q;
  logic       [ RamAddrW-1:0] window_addr_q;
  logic                       window_generation_q;
  h6_window_t                 window_base_q;
  entry_t                     window_entry_q;
  h6_window_t                 window_next;
  hb_window_t                 window_next_hb;
  logic                       window_h6;

  logic       [NumStages-1:0] ram_en;
  logic       [NumStages-1:0] ram_we;
  logic       [NumStages-1:0] ram_write;
  logic       [NumStages-1:0] ram_sweep;
  logic       [ RamAddrW-1:0] ram_addr            [  NumStages];
  logic       [HbWindowW-1:0] hb_wdata;
  logic       [H6WindowW-1:0] h6_wdata;
  logic       [HbWindowW-1:0] hb_rdata            [LocalStages];
  logic       [H6WindowW-1:0] h6_rdata;

  h6_window_t                 arrive_ram;
  h6_window_t                 arrive_base;
  logic                       arrive_forward;
  logic                       arrive_h6;

  operand_t                   operand;
  logic                       operand_load;

  function automatic h6_window_t widen(input hb_window_t narrow);
    h6_window_t wide;
    wide = '0;
    wide.half = narrow.half;
    for (int unsigned k = 0; k < HbPairs; k++) wide.line0[k] = narrow.line0[k];
    for (int unsigned i = 0; i < HbLine1; i++) wide.line1[i] = narrow.line1[i];
    return wide;
  endfunction

  function automatic logic [PairW-1:0] pre_add(input sample_t newer, input sample_t older);
    return {newer[SampleW-1], newer} + {older[SampleW-1], older};
  endfunction

  // ram access, a write or sweep never meets a read
  assign window_h6 = (window_stage_q == StageH6);

  for (genvar s = 0; s < NumStages; s++) begin : g_access
    assign ram_write[s] = window_valid_q && (window_stage_q == StageW'(s));
    assign ram_sweep[s] = sweep_valid_i && sweep_mask_i[s];
    assign ram_we[s] = ram_write[s] || ram_sweep[s];
    assign ram_en[s] = ram_we[s] || (read_valid_i && (read_stage_i == StageW'(s)));
    assign ram_addr[s] = ram_sweep[s] ? sweep_addr_i : ram_write[s] ? window_addr_q : read_addr_i;
  end

  // write data
  always_comb begin
    window_next_hb.half = window_next.half;
    for (int unsigned k = 0; k < HbPairs; k++) window_next_hb.line0[k] = window_next.line0[k];
    for (int unsigned i = 0; i < HbLine1; i++) window_next_hb.line1[i] = window_next.line1[i];
  end

  // a sweep of H1 to H5 never meets an H1 to H5 job, but H6 jobs go on beside it
  assign hb_wdata = sweep_valid_i ? '0 : HbWindowW'(window_next_hb);
  assign h6_wdata = ram_sweep[StageH6] ? '0 : H6WindowW'(window_next);

  for (genvar s = 0; s < LocalStages; s++) begin : g_hb_ram
    btm_ram_sp #(
        .Depth(NumStreams),
        .Width(HbWindowW)
    ) u_ram (
        .clk    (clk),
        .en_i   (ram_en[s]),
        .we_i   (ram_we[s]),
        .addr_i (ram_addr[s]),
        .wdata_i(hb_wdata),
        .rdata_o(hb_rdata[s])
    );
  end

  btm_ram_sp #(
      .Depth(NumStreams),
      .Width(H6WindowW)
  ) u_h6_ram (
      .clk    (clk),
      .en_i   (ram_en[StageH6]),
      .we_i   (ram_we[StageH6]),
      .addr_i (ram_addr[StageH6]),
      .wdata_i(h6_wdata),
      .rdata_o(h6_rdata)
  );

  // window of the arriving job
  assign arrive_h6 = (arrive_stage_i == StageH6);

  always_comb begin
    arrive_ram = h6_window_t'(h6_rdata);
    for (int unsigned s = 0; s < LocalStages; s++) begin
      if (arrive_stage_i == StageW'(s)) arrive_ram = widen(hb_window_t'(hb_rdata[s]));
    end
  end

  // the window stage holds the newest state of its window until a sweep, and a job two
  // cycles behind reads its window before that state is written back
  assign arrive_forward = window_held_q && (window_stage_q == arrive_stage_i) &&
      (window_addr_q == arrive_addr_i);

  always_comb begin
    arrive_base = arrive_forward ? window_next : arrive_ram;
    if (arrive_h6 && (arrive_base.generation != arrive_generation_i)) arrive_base = '0;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= 1'b0;
      window_held_q  <= 1'b0;
    end else begin
      window_valid_q <= arrive_valid_i && !kill_i;
      if (sweep_valid_i) window_held_q <= 1'b0;
      else if (arrive_valid_i) window_held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_valid_i) begin
      window_stage_q      <= arrive_stage_i;
      window_addr_q       <= arrive_addr_i;
      window_generation_q <= arrive_generation_i;
      window_base_q       <= arrive_base;
      window_entry_q      <= arrive_entry_i;
    end
  end

  // shift the sample in
  always_comb begin
    window_next = window_base_q;
    window_next.generation = window_generation_q;
    window_next.half = !window_base_q.half;
    if (!window_base_q.half) begin
      window_next.line0 = {window_base_q.line0[H6Pairs-2:0], window_entry_q};
    end else begin
      window_next.line1 = {window_base_q.line1[H6Line1-2:0], window_entry_q};
    end
  end

  // pre-added pairs, pair k taken 2k + 1 inputs either side of the centre
  always_comb begin
    sample_t newer;
    sample_t older;
    entry_t  centre;
    operand = '0;
    operand.h6 = window_h6;
    operand.flags = window_entry_q.flags;
    if (window_h6) begin
      for (int unsigned k = 0; k < H6Pairs; k++) begin
        if (k == H6Pairs - 1) newer = window_entry_q.sample;
        else newer = window_base_q.line1[H6Pairs-2-k].sample;
        older = window_base_q.line1[H6Pairs-1+k].sample;
        operand.pairs[k] = pre_add(newer, older);
      end
      for (int unsigned i = 0; i < H6Line1; i++) begin
        operand.flags |= window_base_q.line1[i].flags;
      end
      centre = window_base_q.line0[H6Pairs-1];
    end else begin
      for (int unsigned k = 0; k < HbPairs; k++) begin
        if (k == HbPairs - 1) newer = window_entry_q.sample;
        else newer = window_base_q.line1[HbPairs-2-k].sample;
        older = window_base_q.line1[HbPairs-1+k].sample;
        operand.pairs[k] = pre_add(newer, older);
      end
      for (int unsigned i = 0; i < HbLine1; i++) begin
        operand.flags |= window_base_q.line1[i].flags;
      end
      centre = window_base_q.line0[HbPairs-1];
    end
    operand.centre = {centre.sample[SampleW-1], centre.sample};
    operand.flags |= centre.flags;
  end

  // only the second input of a pair computes an output
  assign operand_load = window_valid_q && window_base_q.half;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_o <= 1'b0;
    end else begin
      operand_valid_o <= operand_load && !kill_i;
    end
  end

  always_ff @(posedge clk) begin
    if (operand_load) operand_o <= operand;
  end

endmodule
