module btm_pulse_frontend
  import btm_pkg::*;
(
    input  logic              clk,
    input  logic              rst_ni,
    input  logic              timepulse_i,
    input  logic [CycleW-1:0] cycle_i,
    input  logic [      31:0] mod_period_i,
    input  logic [PhaseW-1:0] mod_phase_i,
    output logic              edge_valid_o,
    output logic [CycleW-1:0] edge_stamp_o,
    output logic [      31:0] edge_period_o,
    output logic [PhaseW-1:0] edge_phase_o,
    output logic              edge_next_o
);

  logic timepulse_sync;
  logic timepulse_level_q;
  logic timepulse_rise;
  logic [CycleW-1:0] cycle_prev_q;
  logic [31:0] period_prev_q;
  logic [PhaseW-1:0] phase_prev_q;
  logic [31:0] edge_period_q;
  logic [PhaseW-1:0] edge_phase_q;
  logic edge_valid_q;
  logic [CycleW-1:0] edge_stamp_q;

  // The synchronizer and the level flop reset high, so a timepulse that is already high when reset ends
  // is not taken for a rising edge.
  btm_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_sync (
      .clk    (clk),
      .rst_ni (rst_ni),
      .async_i(timepulse_i),
      .sync_o (timepulse_sync)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      timepulse_level_q <= 1'b1;
    end else begin
      timepulse_level_q <= timepulse_sync;
    end
  end

  assign timepulse_rise = timepulse_sync && !timepulse_level_q;

  // stamp of the first sampling edge
  // The synchronizer output rises one edge after the sampling edge, so the counter value one cycle back
  // is the timestamp and no subtraction is needed.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_prev_q  <= '0;
      period_prev_q <= '0;
      phase_prev_q  <= '0;
    end else begin
      cycle_prev_q  <= cycle_i;
      period_prev_q <= mod_period_i;
      phase_prev_q  <= mod_phase_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_valid_q <= 1'b0;
    end else begin
      edge_valid_q <= timepulse_rise;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_stamp_q  <= '0;
      edge_period_q <= '0;
      edge_phase_q  <= '0;
    end else if (timepulse_rise) begin
      edge_stamp_q  <= cycle_prev_q;
      edge_period_q <= period_prev_q;
      edge_phase_q  <= phase_prev_q;
    end
  end

  assign edge_valid_o  = edge_valid_q;
  assign edge_stamp_o  = edge_stamp_q;
  assign edge_period_o = edge_period_q;
  assign edge_phase_o  = edge_phase_q;
  assign edge_next_o   = timepulse_rise;

endmodule
