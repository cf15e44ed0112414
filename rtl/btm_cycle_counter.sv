module btm_cycle_counter
  import btm_pkg::*;
#(
    parameter logic [CycleW-1:0] StartValue = '0
) (
    input  logic              clk,
    input  logic              rst_ni,
    output logic [CycleW-1:0] cycle_o,
    output logic [PhaseW-1:0] mod_phase_o,
    output logic [      31:0] mod_period_o
);

  localparam int unsigned HalfW = CycleW / 2;
  localparam logic [HalfW-1:0] LowBeforeCarry = {{(HalfW - 1) {1'b1}}, 1'b0};
  localparam logic StartCarry = &StartValue[HalfW-1:0];
  localparam logic [PhaseW-1:0] PhaseBeforeLast = PhaseW'(CyclesPerPeriod - 2);

  logic [HalfW-1:0] cycle_low_q;
  logic [HalfW-1:0] cycle_high_q;
  logic cycle_low_full_q;
  logic [PhaseW-1:0] phase_q;
  logic phase_last_q;
  logic [31:0] period_q;

  // cycle counter halves
  // The carry into the high half is registered one cycle ahead (the low half is all ones now), so both
  // halves step on the same edge and no read sees a half-carried value.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_low_q <= StartValue[HalfW-1:0];
      cycle_low_full_q <= StartCarry;
    end else begin
      cycle_low_q <= cycle_low_q + 1'b1;
      cycle_low_full_q <= (cycle_low_q == LowBeforeCarry);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_high_q <= StartValue[CycleW-1:HalfW];
    end else if (cycle_low_full_q) begin
      cycle_high_q <= cycle_high_q + 1'b1;
    end
  end

  // modulator phase and period
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      phase_last_q <= 1'b0;
    end else begin
      phase_q <= phase_last_q ? '0 : phase_q + 1'b1;
      phase_last_q <= (phase_q == PhaseBeforeLast);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
    end else if (phase_last_q) begin
      period_q <= period_q + 1'b1;
    end
  end

  assign cycle_o = {cycle_high_q, cycle_low_q};
  assign mod_phase_o = phase_q;
  assign mod_period_o = period_q;

endmodule
