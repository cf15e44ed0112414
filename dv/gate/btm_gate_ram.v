`timescale 1ns / 1ps

module btm_gate_ram #(
    parameter Depth = 64,
    parameter Width = 256,
    parameter AddrW = 6
) (
    input                  clk,
    input                  ce_in,
    input                  we_in,
    input      [AddrW-1:0] addr_in,
    input      [Width-1:0] wd_in,
    output reg [Width-1:0] rd_out
);

  reg     [Width-1:0] mem  [0:Depth-1];
  integer             init;
  integer             i;

  // x at power-up unless +gate_init=0 or 1 asks for every state bit at that value
  initial begin
    if ($value$plusargs("gate_init=%d", init)) begin
      rd_out = {Width{init[0]}};
      for (i = 0; i < Depth; i = i + 1) mem[i] = {Width{init[0]}};
    end
  end

  // the liberty view defines the output only after a read, so a write or an unknown enable
  // leaves it at x; a write with an unknown enable or address spoils what it may have hit
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= (^addr_in === 1'bx) ? {Width{1'bx}} : mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= {Width{1'bx}};
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (i = 0; i < Depth; i = i + 1) mem[i] <= {Width{1'bx}};
        end else if (ce_in === 1'b1 && we_in === 1'b1) begin
          mem[addr_in] <= wd_in;
        end else begin
          mem[addr_in] <= {Width{1'bx}};
        end
      end
    end
  end

endmodule
