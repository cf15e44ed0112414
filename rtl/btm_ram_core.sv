module btm_ram_core #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned FillW = ((Width + 31) / 32) * 32;

  logic [Width-1:0] mem[Depth];

`ifndef SYNTHESIS
  // random contents at time zero, so nothing relies on initial values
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
    if (en_i) begin
      if (we_i) mem[addr_i] <= wdata_i;
      else rdata_o <= mem[addr_i];
    end
  end

endmodule
