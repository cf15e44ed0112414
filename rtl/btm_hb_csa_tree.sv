module btm_hb_csa_tree #(
    parameter  int unsigned Rows           = 8,
    parameter  int unsigned Width          = 32,
    parameter  int unsigned LevelsPerStage = 4,
    localparam int unsigned Levels         = btm_hb_pkg::csa_levels(Rows),
    localparam int unsigned Stages         = (Levels + LevelsPerStage - 1) / LevelsPerStage
) (
    input  logic              clk,
    input  logic [Stages-1:0] enable_i,
    input  logic [ Width-1:0] rows_i  [Rows],
    output logic [ Width-1:0] sum_o,
    output logic [ Width-1:0] carry_o
);

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int unsigned InRows = btm_hb_pkg::rows_after(Rows, l);
    localparam int unsigned OutRows = btm_hb_pkg::rows_after(Rows, l + 1);
    localparam int unsigned Groups = InRows / 3;
    localparam bit Registered = ((l + 1) % LevelsPerStage == 0) || (l == Levels - 1);
    localparam int unsigned Stage = l / LevelsPerStage;

    logic [Width-1:0] level_in [ InRows];
    logic [Width-1:0] level_out[OutRows];
    logic [Width-1:0] result   [OutRows];

    for (genvar r = 0; r < InRows; r++) begin : g_in
      if (l == 0) begin : g_first
        assign level_in[r] = rows_i[r];
      end else begin : g_next
        assign level_in[r] = g_level[l-1].result[r];
      end
    end

    // 3:2 compressors, carries dropped above the top column
    for (genvar g = 0; g < Groups; g++) begin : g_group
      logic [Width-1:0] a;
      logic [Width-1:0] b;
      logic [Width-1:0] c;
      logic [Width-2:0] majority;
      assign a = level_in[3*g];
      assign b = level_in[3*g+1];
      assign c = level_in[3*g+2];
      assign majority = (a[Width-2:0] & b[Width-2:0]) | (a[Width-2:0] & c[Width-2:0]) |
          (b[Width-2:0] & c[Width-2:0]);
      assign level_out[2*g] = a ^ b ^ c;
      assign level_out[2*g+1] = {majority, 1'b0};
    end

    for (genvar r = 3 * Groups; r < InRows; r++) begin : g_pass
      assign level_out[2*Groups+r-3*Groups] = level_in[r];
    end

    if (Registered) begin : g_reg
      logic [Width-1:0] level_q[OutRows];
      always_ff @(posedge clk) begin
        if (enable_i[Stage]) level_q <= level_out;
      end
      assign result = level_q;
    end else begin : g_comb
      assign result = level_out;
    end
  end

  assign sum_o   = g_level[Levels-1].result[0];
  assign carry_o = g_level[Levels-1].result[1];

endmodule
