module btm_reset_sync (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      rst_no <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      rst_no <= meta_q;
    end
  end

endmodule
