module btm_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] macro_rdata;
  logic             read_q;

  btm_ram_core #(
      .Depth(Depth),
      .Width(Width)
  ) u_core (
      .clk    (clk),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(macro_rdata)
  );

  // output register, so no unit uses the macro output directly
  always_ff @(posedge clk) begin
    read_q <= en_i & ~we_i;
    if (read_q) rdata_o <= macro_rdata;
  end

endmodule
