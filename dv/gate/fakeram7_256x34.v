`timescale 1ns / 1ps

module fakeram7_256x34 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [33:0] wd_in,
    output [33:0] rd_out
);

  btm_gate_ram #(
      .Depth(256),
      .Width(34),
      .AddrW(8)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
