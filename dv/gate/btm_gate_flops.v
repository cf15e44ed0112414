`timescale 1ns / 10ps

// stand-ins for the flops of the netlist, used only by the runs that start every flop at 0 or 1
// (BTM_GATE_INIT), because the library's udp flops start at x; each is a udp with a start value

primitive btm_gate_dff (q, clk, d);
  output q;
  reg q;
  input clk, d;

  initial q = `BTM_GATE_INIT;

  table
    // clk  d : q : next
    (01) 0 : ? : 0;
    (01) 1 : ? : 1;
    (0x) 0 : 0 : 0;
    (0x) 1 : 1 : 1;
    (x1) 0 : 0 : 0;
    (x1) 1 : 1 : 1;
    (?0) ? : ? : -;
    (1x) ? : ? : -;
    ? * : ? : -;
  endtable
endprimitive

// q is the stored bit; set wins over reset, as in the library's model
primitive btm_gate_dff_sr (q, clk, d, reset_n, set_n);
  output q;
  reg q;
  input clk, d, reset_n, set_n;

  initial q = `BTM_GATE_INIT;

  table
    // clk  d  reset_n  set_n : q : next
    ? ? ? 0 : ? : 1;
    ? ? 0 1 : ? : 0;
    (01) 0 1 1 : ? : 0;
    (01) 1 1 1 : ? : 1;
    (0x) 0 1 1 : 0 : 0;
    (0x) 1 1 1 : 1 : 1;
    (x1) 0 1 1 : 0 : 0;
    (x1) 1 1 1 : 1 : 1;
    (?0) ? ? ? : ? : -;
    (1x) ? ? ? : ? : -;
    ? * ? ? : ? : -;
    ? ? (?1) ? : ? : -;
    ? ? ? (?1) : ? : -;
  endtable
endprimitive

module DFFHQNx1_ASAP7_75t_R (
    output QN,
    input  D,
    input  CLK
);

  wire stored;

  btm_gate_dff u_flop (stored, CLK, D);
  not (QN, stored);

endmodule

module DFFHQx4_ASAP7_75t_R (
    output Q,
    input  D,
    input  CLK
);

  btm_gate_dff u_flop (Q, CLK, D);

endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    output QN,
    input  D,
    input  RESETN,
    input  SETN,
    input  CLK
);

  wire stored;

  btm_gate_dff_sr u_flop (stored, CLK, D, RESETN, SETN);
  not (QN, stored);

endmodule
