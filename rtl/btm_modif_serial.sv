module btm_modif_serial
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 1,
    parameter int unsigned NumModulators = 2,
    localparam int unsigned NumStreams = NumChannels * NumModulators,
    localparam int unsigned EntryW = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input  logic                          clk,
    input  logic                          rst_ni,
    input  logic                          run_i,
    // words held by the groups
    input  logic      [NumModulators-1:0] held_i,
    input  logic      [NumModulators-1:0] held_generation_i,
    input  logic      [              7:0] held_word_i,
    output logic                          consume_o,
    output logic                          read_active_o,
    output logic      [      StreamW-1:0] read_stream_o,
    // issue into the detector
    output logic                          issue_valid_o,
    output logic      [      StreamW-1:0] issue_stream_o,
    output logic                          issue_group_o,
    output logic      [       EntryW-1:0] issue_entry_o,
    output logic                          issue_generation_o,
    output logic                          issue_decay_o,
    output logic                          issue_parity_o,
    // detector results
    input  logic                          out_valid_i,
    input  mod_word_t                     out_word_i,
    // to the sinc
    output logic                          word_valid_o,
    output mod_word_t                     word_o,
    input  logic                          word_ready_i,
    output logic                          overrun_o
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = 2;
  localparam int unsigned CountW = 3;
  localparam logic [StreamW-1:0] LastStream = StreamW'(NumStreams - 1);

  logic                     slot_q;
  logic                     active_q;
  logic [      StreamW-1:0] stream_q;
  logic [NumModulators-1:0] generation_q;
  logic [              7:0] word_q;
  logic [       CountW-1:0] inflight_q;
  logic [       CountW-1:0] fill_q;
  logic                     credit;
  logic                     start;
  logic                     issue;
  logic                     push;
  logic                     pop;

  // rounds never overlap in the detector pipeline, so a stream's state is written before it is read
  assign start  = run_i && !active_q && (&held_i) && (inflight_q == '0);
  assign credit = (fill_q + inflight_q) < CountW'(Depth);
  assign issue  = run_i && active_q && !slot_q && credit;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
    end else begin
      slot_q <= ~slot_q;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      stream_q     <= '0;
      generation_q <= '0;
      word_q       <= '0;
    end else if (!run_i) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q     <= 1'b1;
      stream_q     <= '0;
      generation_q <= held_generation_i;
      word_q       <= held_word_i;
    end else if (issue) begin
      active_q <= (stream_q != LastStream);
      stream_q <= stream_q + 1'b1;
    end
  end

  assign consume_o      = start;
  assign read_active_o  = active_q;
  assign read_stream_o  = stream_q;

  assign issue_valid_o  = issue;
  assign issue_stream_o = stream_q;
  if (NumModulators > 1) begin : gen_pair
    assign issue_group_o = stream_q[0];
    assign issue_entry_o = EntryW'(stream_q[StreamW-1:1]);
  end else begin : gen_single
    assign issue_group_o = 1'b0;
    assign issue_entry_o = EntryW'(stream_q);
  end
  assign issue_generation_o = generation_q[issue_group_o];
  assign issue_decay_o      = (word_q == '0);
  assign issue_parity_o     = word_q[0];

  // output queue, sized by credits for the detector latency at one issue per two cycles
  mod_word_t            queue_q     [Depth];
  logic      [PtrW-1:0] write_ptr_q;
  logic      [PtrW-1:0] read_ptr_q;

  assign push = out_valid_i && run_i;
  assign pop  = word_valid_o && word_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q  <= '0;
      fill_q      <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      inflight_q <= inflight_q + CountW'(issue) - CountW'(out_valid_i);
      fill_q     <= fill_q + CountW'(push) - CountW'(pop);
      if (push) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '{default: '0};
    end else if (push) begin
      queue_q[write_ptr_q] <= out_word_i;
    end
  end

  assign word_valid_o = (fill_q != '0);
  assign word_o       = queue_q[read_ptr_q];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_o <= 1'b0;
    end else begin
      overrun_o <= push && !pop && (fill_q == CountW'(Depth));
    end
  end

endmodule
