module btm_ram_1r1w #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  localparam int unsigned FillW = ((Width + 31) / 32) * 32;
  localparam int unsigned MaxRegfileBits = 4096;

  // the PDK's macros are single-port, so a two-port array must stay small enough for flops
  if (Depth * Width > MaxRegfileBits) begin : g_too_large
    $error(
        "btm_ram_1r1w: %0d x %0d bits exceeds %0d bits, use btm_ram_sp banks",
        Depth,
        Width,
        MaxRegfileBits
    );
  end

  logic [Width-1:0] mem         [Depth];
  logic [Width-1:0] macro_rdata;
  logic             read_q;

`ifndef SYNTHESIS
  initial begin
    logic [FillW-1:0] fill;
    if ($test$plusargs("btm_ram_random")) begin
      for (int i = 0; i < Depth; i++) begin
        for (int b = 0; b < FillW / 32; b++) fill[b*32+:32] = $urandom;
        mem[i] = fill[Width-1:0];
      end
    end
  end
`endif

  always_ff @(posedge clk) begin
    if (wr_en_i) mem[wr_addr_i] <= wr_data_i;
    if (rd_en_i) macro_rdata <= mem[rd_addr_i];
  end

  // output register, so no unit uses the array output directly
  always_ff @(posedge clk) begin
    read_q <= rd_en_i;
    if (read_q) rd_data_o <= macro_rdata;
  end

endmodule
