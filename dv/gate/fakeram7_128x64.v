`timescale 1ns / 1ps

module fakeram7_128x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 6:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  btm_gate_ram #(
      .Depth(128),
      .Width(64),
      .AddrW(7)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
