module btm_modif_clock
  import btm_pkg::*;
(
    input  logic              clk,
    input  logic              rst_ni,
    input  logic [PhaseW-1:0] mod_phase_i,
    input  logic [PhaseW-1:0] offset_i,
    output logic              mod_clk_o,
    output logic              rise_o
);

  localparam int unsigned CountW = $clog2(HalfPeriod + 1);
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(CyclesPerPeriod - 1);
  localparam logic [CountW-1:0] HalfCount = CountW'(HalfPeriod);

  logic [PhaseW-1:0] phase_next;
  logic [PhaseW-1:0] offset_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              clock_d;
  logic              clock_n_q;
  logic              offset_load;

  assign phase_next = (mod_phase_i == LastPhase) ? '0 : mod_phase_i + 1'b1;

  // high for exactly HalfCount cycles, low for at least HalfCount cycles
  always_comb begin
    if (mod_clk_o) begin
      clock_d = (count_q != HalfCount);
    end else begin
      clock_d = (count_q == HalfCount) && (phase_next == offset_q);
    end
    if (clock_d != mod_clk_o) begin
      count_d = CountW'(1);
    end else if (count_q != HalfCount) begin
      count_d = count_q + 1'b1;
    end else begin
      count_d = count_q;
    end
  end

  // the offset is taken in the last high cycle, and in the first cycle after reset
  assign offset_load = mod_clk_o ? (count_q == HalfCount) : (count_q == '0);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else if (offset_load) begin
      offset_q <= offset_i;
    end
  end

  // the clock is held inverted so that the port is driven straight from the flop's QN. The only
  // asynchronously reset flop in the library has no true output, and an inverter after it would
  // push the port past its output window.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_n_q <= 1'b1;
      rise_o    <= 1'b0;
      count_q   <= '0;
    end else begin
      clock_n_q <= ~clock_d;
      rise_o    <= clock_d & ~mod_clk_o;
      count_q   <= count_d;
    end
  end

  assign mod_clk_o = ~clock_n_q;

endmodule
