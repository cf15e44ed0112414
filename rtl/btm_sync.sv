module btm_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk,
    input  logic             rst_ni,
    input  logic [Width-1:0] async_i,
    output logic [Width-1:0] sync_o
);

  logic [Width-1:0] meta_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_o <= ResetValue;
    end else begin
      meta_q <= async_i;
      sync_o <= meta_q;
    end
  end

endmodule
