`timescale 1ns / 10ps

// behavioural stand-ins for the flops of the netlist, used only by the runs that start every flop at
// 0 or 1 (+gate_init), because the library's udp flops cannot be given a start value
module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);

  integer init;

  initial if ($value$plusargs("gate_init=%d", init)) QN = ~init[0];

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  integer init;

  initial if ($value$plusargs("gate_init=%d", init)) Q = init[0];

  always @(posedge CLK) Q <= D;

endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  integer init;

  initial if ($value$plusargs("gate_init=%d", init)) QN = ~init[0];

  always @(posedge CLK) if (RESETN && SETN) QN <= ~D;

  // set wins over reset, as in the library's model
  always @(RESETN or SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
  end

endmodule
