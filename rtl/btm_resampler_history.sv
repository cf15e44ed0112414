module btm_resampler_history
  import btm_pkg::*;
  import btm_resampler_pkg::*;
#(
    parameter  int unsigned NumStreams  = 256,
    localparam int unsigned StreamAddrW = (NumStreams > 1) ? $clog2(NumStreams) : 1,
    localparam int unsigned HistAddrW   = StreamAddrW + RowW,
    localparam int unsigned BankDepth   = NumStreams * (HistoryDepth / HistoryBanks),
    localparam int unsigned BankAddrW   = $clog2(BankDepth),
    localparam int unsigned CountBits   = NumStreams * $bits(count_t),
    localparam int unsigned CountParts  = (CountBits + 4095) / 4096,
    localparam int unsigned CountPartW  = ($bits(count_t) + CountParts - 1) / CountParts
) (
    input  logic                             clk,
    input  logic                             rst_ni,
    input  logic                             in_valid_i,
    input  stream_sample_t                   in_i,
    input  logic           [            1:0] start_i,
    input  logic                             count_req_i,
    input  logic           [StreamAddrW-1:0] count_stream_i,
    output logic                             count_grant_o,
    output count_t                           count_o,
    input  logic                             read_en_i,
    input  logic           [      BankW-1:0] read_bank_i,
    input  logic           [  HistAddrW-1:0] read_addr_i,
    output entry_t                           read_data_o,
    output logic                             overrun_o
);

  typedef struct packed {
    logic [HistAddrW-1:0] addr;
    entry_t               entry;
  } hist_write_t;

  typedef struct packed {
    logic [StreamAddrW-1:0] stream;
    logic                   generation;
    entry_t                 entry;
  } input_t;

  // input pipeline, count read in stage 0 and written in stage 2
  logic                                    in_valid_s1_q;
  logic                                    in_valid_s2_q;
  input_t                                  in_s1_q;
  input_t                                  in_s2_q;
  logic                                    write_valid_s3_q;
  hist_write_t                             write_s3_q;
  logic        [                      1:0] write_bank_s3_q;

  // the two most recent count writes, for inputs whose read missed them
  logic                                    recent_valid_q     [           2];
  logic        [          StreamAddrW-1:0] recent_stream_q    [           2];
  count_t                                  recent_count_q     [           2];

  // streams counting from the current start of each generation
  logic        [           NumStreams-1:0] started_q          [           2];
  logic        [CountParts*CountPartW-1:0] count_wide;
  logic        [CountParts*CountPartW-1:0] count_rd_wide;
  logic                                    count_rd_en;
  logic        [          StreamAddrW-1:0] count_rd_addr;
  count_t                                  count_rd_data;
  logic                                    grant_s1_q;
  logic        [                      1:0] grant_started_s1_q;
  logic        [                      1:0] grant_started_s2_q;

  count_t                                  previous;
  logic                                    restart;
  logic        [               CountW-1:0] index;
  count_t                                  next_count;

  // bank write queues
  logic        [         HistoryBanks-1:0] fifo_valid;
  logic        [         HistoryBanks-1:0] fifo_pop;
  logic        [         HistoryBanks-1:0] fifo_overrun;
  logic        [         HistoryBanks-1:0] fifo_full;
  logic        [                      2:0] fifo_count         [HistoryBanks];
  logic                                    unused_observed;
  hist_write_t                             fifo_head          [HistoryBanks];
  entry_t                                  bank_rdata         [HistoryBanks];
  logic        [                BankW-1:0] read_bank_s1_q;
  logic        [                BankW-1:0] read_bank_s2_q;

  // count port: inputs first, the check pass when no input arrives
  assign count_grant_o = count_req_i && !in_valid_i;
  assign count_rd_en   = in_valid_i || count_req_i;
  assign count_rd_addr = in_valid_i ? StreamAddrW'(in_i.stream) : count_stream_i;

  // counts in flop arrays small enough for the two-port wrapper
  for (genvar p = 0; p < CountParts; p++) begin : g_count
    logic [CountPartW-1:0] rd_data;

    btm_ram_1r1w #(
        .Depth(NumStreams),
        .Width(CountPartW)
    ) u_count (
        .clk      (clk),
        .wr_en_i  (in_valid_s2_q),
        .wr_addr_i(in_s2_q.stream),
        .wr_data_i(count_wide[p*CountPartW+:CountPartW]),
        .rd_en_i  (count_rd_en),
        .rd_addr_i(count_rd_addr),
        .rd_data_o(rd_data)
    );

    assign count_rd_wide[p*CountPartW+:CountPartW] = rd_data;
  end

  assign count_wide    = (CountParts * CountPartW)'(next_count);
  assign count_rd_data = count_rd_wide[$bits(count_t)-1:0];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_s1_q    <= 1'b0;
      in_valid_s2_q    <= 1'b0;
      grant_s1_q       <= 1'b0;
      write_valid_s3_q <= 1'b0;
      recent_valid_q   <= '{default: 1'b0};
    end else begin
      in_valid_s1_q     <= in_valid_i;
      in_valid_s2_q     <= in_valid_s1_q;
      grant_s1_q        <= count_grant_o;
      write_valid_s3_q  <= in_valid_s2_q;
      recent_valid_q[0] <= in_valid_s2_q;
      recent_valid_q[1] <= recent_valid_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      in_s1_q.stream     <= StreamAddrW'(in_i.stream);
      in_s1_q.generation <= in_i.generation;
      in_s1_q.entry      <= '{flags: in_i.flags, sample : in_i.sample};
    end
    if (in_valid_s1_q) in_s2_q <= in_s1_q;
    if (count_grant_o)
      grant_started_s1_q <= {started_q[1][count_stream_i], started_q[0][count_stream_i]};
    if (grant_s1_q) grant_started_s2_q <= grant_started_s1_q;
    if (in_valid_s2_q) begin
      write_s3_q.addr <= {in_s2_q.stream, index[SlotW-1:BankW]};
      write_s3_q.entry <= in_s2_q.entry;
      write_bank_s3_q <= index[BankW-1:0];
      recent_stream_q[0] <= in_s2_q.stream;
      recent_count_q[0] <= next_count;
    end
    if (recent_valid_q[0]) begin
      recent_stream_q[1] <= recent_stream_q[0];
      recent_count_q[1]  <= recent_count_q[0];
    end
  end

  // A start strobe of a generation is a new start even when the generation bit and the start
  // period are the same as before a stop, so every stream of that generation restarts its count
  // at its next input. The clear wins over a set in the same cycle, and the checker asserts that
  // the two never meet.
  for (genvar g = 0; g < 2; g++) begin : g_start
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        started_q[g] <= '0;
      end else if (start_i[g]) begin
        started_q[g] <= '0;
      end else if (in_valid_s2_q && in_s2_q.generation == 1'(g)) begin
        started_q[g][in_s2_q.stream] <= 1'b1;
      end
    end
  end

  // count update, the index restarts at the first input of a new generation start
  always_comb begin
    previous = count_rd_data;
    if (recent_valid_q[1] && recent_stream_q[1] == in_s2_q.stream) previous = recent_count_q[1];
    if (recent_valid_q[0] && recent_stream_q[0] == in_s2_q.stream) previous = recent_count_q[0];
    restart = !started_q[in_s2_q.generation][in_s2_q.stream] ||
        (previous.generation != in_s2_q.generation);
    index = restart ? '0 : previous.count;
    next_count.generation = in_s2_q.generation;
    next_count.count = index + 1'b1;
    next_count.mature = (!restart && previous.mature) || (index >= CountW'(MatureCount - 1));
  end

  // a stream that has not restarted since its generation's new start counts nothing yet
  always_comb begin
    count_o = count_rd_data;
    if (!grant_started_s2_q[count_rd_data.generation]) count_o = '0;
  end

  // write queues and banks; a queue writes whenever the datapath leaves its bank alone
  for (genvar b = 0; b < HistoryBanks; b++) begin : g_bank
    logic bank_read;

    assign bank_read   = read_en_i && (read_bank_i == BankW'(b));
    assign fifo_pop[b] = fifo_valid[b] && !bank_read;

    btm_hb_fifo #(
        .T    (hist_write_t),
        .Depth(BankFifoDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_ni   (rst_ni),
        .flush_i  (1'b0),
        .push_i   (write_valid_s3_q && (write_bank_s3_q == BankW'(b))),
        .data_i   (write_s3_q),
        .pop_i    (fifo_pop[b]),
        .data_o   (fifo_head[b]),
        .valid_o  (fifo_valid[b]),
        .full_o   (fifo_full[b]),
        .count_o  (fifo_count[b]),
        .overrun_o(fifo_overrun[b])
    );

    btm_ram_sp #(
        .Depth(BankDepth),
        .Width($bits(entry_t))
    ) u_ram (
        .clk    (clk),
        .en_i   (bank_read || fifo_pop[b]),
        .we_i   (fifo_pop[b]),
        .addr_i (BankAddrW'(fifo_pop[b] ? fifo_head[b].addr : read_addr_i)),
        .wdata_i(fifo_head[b].entry),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    read_bank_s1_q <= read_bank_i;
    read_bank_s2_q <= read_bank_s1_q;
  end

  assign read_data_o = bank_rdata[read_bank_s2_q];
  assign overrun_o = |fifo_overrun;

  // queue levels are watched by the bound checker
  assign unused_observed = ^{fifo_full, fifo_count[0], fifo_count[1], fifo_count[2], fifo_count[3]};

endmodule
