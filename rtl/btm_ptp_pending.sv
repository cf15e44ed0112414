module btm_ptp_pending #(
    parameter int unsigned Width = 32
) (
    input  logic             clk,
    input  logic             rst_ni,
    input  logic             write_valid_i,
    input  logic [Width-1:0] write_i,
    input  logic             discard_i,
    input  logic             cross_i,
    output logic             pending_o,
    output logic [Width-1:0] pending_value_o,
    output logic             ready_o,
    output logic [Width-1:0] ready_value_o
);

  logic fresh_q;

  // A crossing takes the copy as it stood a cycle earlier, so only writes strobed two or more cycles
  // ahead of it. A write of the cycle before stays pending for the next crossing.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_o <= 1'b0;
      fresh_q   <= 1'b0;
    end else begin
      fresh_q <= write_valid_i && !discard_i;
      if (discard_i) begin
        pending_o <= 1'b0;
      end else if (write_valid_i) begin
        pending_o <= 1'b1;
      end else if (cross_i && !fresh_q) begin
        pending_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_value_o <= '0;
    end else if (write_valid_i) begin
      pending_value_o <= write_i;
    end
  end

  // eligible copy
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_o <= 1'b0;
      ready_value_o <= '0;
    end else begin
      ready_o <= pending_o && !discard_i && !(cross_i && !fresh_q);
      ready_value_o <= pending_value_o;
    end
  end

endmodule
