module btm_framer_fifo
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 128,
    parameter int unsigned WritePorts = 4,
    localparam int unsigned Beats = record_beats(NumChannels),
    localparam int unsigned RingBeats = RecordsInFifo * Beats,
    localparam int unsigned RingAddrW = $clog2(RingBeats),
    localparam int unsigned RingCountW = $clog2(RingBeats + 1)
) (
    input  logic                  clk,
    input  logic                  rst_ni,
    input  logic                  reserve_i,
    input  logic                  release_i,
    input  logic                  publish_i,
    output logic                  fits_o,
    output logic [ RingAddrW-1:0] base_o,
    input  logic                  write_valid_i [WritePorts],
    input  logic [ RingAddrW-1:0] write_addr_i  [WritePorts],
    input  logic [          63:0] write_data_i  [WritePorts],
    output logic [WritePorts-1:0] write_grant_o,
    output logic [          63:0] tdata_o,
    output logic [           7:0] tkeep_o,
    output logic                  tlast_o,
    output logic                  tvalid_o,
    input  logic                  tready_i,
    output logic [           5:0] free_records_o,
    output logic                  overrun_o
);

  localparam int unsigned BankDepth = RingBeats / 2;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned BeatW = $clog2(Beats);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = 3;
  localparam logic [RingAddrW-1:0] RingLast = RingAddrW'(RingBeats - 1);
  localparam logic [RingAddrW-1:0] RecordStep = RingAddrW'(Beats);
  localparam logic [RingAddrW-1:0] LastBase = RingAddrW'(RingBeats - Beats);
  localparam logic [RingCountW-1:0] RecordBeats = RingCountW'(Beats);
  localparam logic [RingCountW-1:0] FitLimit = RingCountW'(RingBeats - Beats);
  localparam logic [BeatW-1:0] LastBeat = BeatW'(Beats - 1);
  localparam logic [7:0] KeepLast = (NumChannels % 2 == 1) ? 8'h0f : 8'hff;
  localparam int unsigned FreeW = 6;
  localparam logic [FreeW-1:0] AllFree = FreeW'(RecordsInFifo);

  typedef struct packed {
    logic [63:0] data;
    logic        last;
  } out_beat_t;

  // occupancy
  logic      [RingCountW-1:0] reserved_q;
  logic      [RingCountW-1:0] published_q;
  logic      [RingCountW-1:0] reserved_add;
  logic      [RingCountW-1:0] reserved_sub;
  logic      [ RingAddrW-1:0] base_q;
  logic      [     FreeW-1:0] free_q;
  logic                       free_add;

  // read side
  logic                       read;
  logic      [ RingAddrW-1:0] read_addr_q;
  logic      [     BeatW-1:0] read_beat_q;
  logic                       read_last;
  logic                       read_s1_q;
  logic                       read_s2_q;
  logic                       bank_s1_q;
  logic                       bank_s2_q;
  logic                       last_s1_q;
  logic                       last_s2_q;
  logic      [           2:0] inflight;
  logic                       credit_ok;

  // write side
  logic                       write;
  logic      [WritePorts-1:0] eligible;
  logic      [WritePorts-1:0] grant;
  logic      [ RingAddrW-1:0] write_addr;
  logic      [          63:0] write_data;

  // banks
  logic                       bank_en      [       2];
  logic                       bank_we      [       2];
  logic      [ BankAddrW-1:0] bank_addr    [       2];
  logic      [          63:0] bank_rdata   [       2];

  // output buffer
  out_beat_t                  out_q        [OutDepth];
  logic      [           1:0] out_wr_ptr_q;
  logic      [           1:0] out_rd_ptr_q;
  logic      [ OutCountW-1:0] out_count_q;
  logic                       out_push;
  logic                       out_pop;

  assign fits_o = (reserved_q <= FitLimit);
  assign base_o = base_q;

  // reads run ahead of the stream by at most the output buffer depth
  assign inflight = 3'(read_s1_q) + 3'(read_s2_q);
  assign credit_ok = (OutCountW'(out_count_q) + OutCountW'(inflight)) < OutCountW'(OutDepth);
  assign read = (published_q != '0) & credit_ok;
  assign read_last = (read_beat_q == LastBeat);

  // a record holds its slot from its reservation until its last beat is read
  assign free_add = release_i | (read & read_last);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= AllFree;
    end else if (free_add != reserve_i) begin
      free_q <= reserve_i ? free_q - 1'b1 : free_q + 1'b1;
    end
  end

  assign free_records_o = free_q;

  assign reserved_add   = reserve_i ? RecordBeats : '0;
  assign reserved_sub   = (release_i ? RecordBeats : '0) + RingCountW'(read);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q  <= '0;
      published_q <= '0;
      base_q      <= '0;
      read_addr_q <= '0;
      read_beat_q <= '0;
    end else begin
      reserved_q  <= reserved_q + reserved_add - reserved_sub;
      published_q <= published_q + (publish_i ? RecordBeats : '0) - RingCountW'(read);
      if (publish_i) begin
        base_q <= (base_q == LastBase) ? '0 : base_q + RecordStep;
      end
      if (read) begin
        read_addr_q <= (read_addr_q == RingLast) ? '0 : read_addr_q + 1'b1;
        read_beat_q <= read_last ? '0 : read_beat_q + 1'b1;
      end
    end
  end

  // read pipeline, data in the second cycle after the address
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_s1_q <= 1'b0;
      read_s2_q <= 1'b0;
    end else begin
      read_s1_q <= read;
      read_s2_q <= read_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      bank_s1_q <= read_addr_q[0];
      last_s1_q <= read_last;
    end
    if (read_s1_q) begin
      bank_s2_q <= bank_s1_q;
      last_s2_q <= last_s1_q;
    end
  end

  // one write per cycle, to the bank the read leaves free
  always_comb begin
    for (int k = 0; k < WritePorts; k++) begin
      eligible[k] = write_valid_i[k] & ~(read & (write_addr_i[k][0] == read_addr_q[0]));
    end
    grant = eligible & ~(eligible - 1'b1);
    write_addr = '0;
    write_data = '0;
    for (int k = 0; k < WritePorts; k++) begin
      if (grant[k]) begin
        write_addr = write_addr_i[k];
        write_data = write_data_i[k];
      end
    end
  end

  assign write = (eligible != '0);
  assign write_grant_o = grant;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic read_here;
    logic write_here;

    assign read_here = read & (read_addr_q[0] == 1'(b));
    assign write_here = write & (write_addr[0] == 1'(b));
    assign bank_en[b] = read_here | write_here;
    assign bank_we[b] = ~read_here;
    assign bank_addr[b] = read_here ? BankAddrW'(read_addr_q >> 1) : BankAddrW'(write_addr >> 1);

    btm_ram_sp #(
        .Depth(BankDepth),
        .Width(64)
    ) u_bank (
        .clk    (clk),
        .en_i   (bank_en[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(write_data),
        .rdata_o(bank_rdata[b])
    );
  end

  // output buffer, so the stream holds its beat while stalled
  assign out_push = read_s2_q;
  assign out_pop  = (out_count_q != '0) & tready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
      out_count_q  <= '0;
    end else begin
      if (out_push) out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
      if (out_pop) out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
      if (out_push != out_pop) out_count_q <= out_push ? out_count_q + 1'b1 : out_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_q[out_wr_ptr_q].data <= bank_rdata[bank_s2_q];
      out_q[out_wr_ptr_q].last <= last_s2_q;
    end
  end

  assign tvalid_o = (out_count_q != '0);
  assign tdata_o = out_q[out_rd_ptr_q].data;
  assign tlast_o = tvalid_o & out_q[out_rd_ptr_q].last;
  assign tkeep_o = tlast_o ? KeepLast : 8'hff;

  assign overrun_o = (out_push & (out_count_q == OutCountW'(OutDepth)) & ~out_pop) |
      (reserve_i & ~fits_o);

endmodule
