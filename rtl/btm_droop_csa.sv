module btm_droop_csa #(
    parameter int unsigned InRows  = 3,
    parameter int unsigned OutRows = 2,
    parameter int unsigned Levels  = 1,
    parameter int unsigned Width   = 32
) (
    input  logic [Width-1:0] rows_i[ InRows],
    output logic [Width-1:0] rows_o[OutRows]
);

  function automatic int unsigned rows_after(input int unsigned rows, input int unsigned levels);
    int unsigned count;
    count = rows;
    for (int unsigned l = 0; l < levels; l++) begin
      if (count > 2) count = (count / 3) * 2 + count % 3;
    end
    return count;
  endfunction

  if (rows_after(InRows, Levels) != OutRows) begin : g_bad_rows
    $error(
        "btm_droop_csa: %0d rows after %0d levels, not %0d",
        rows_after(
            InRows, Levels
        ),
        Levels,
        OutRows
    );
  end

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int unsigned LevelIn = rows_after(InRows, l);
    localparam int unsigned LevelOut = rows_after(InRows, l + 1);
    localparam int unsigned Groups = (LevelIn > 2) ? LevelIn / 3 : 0;

    logic [Width-1:0] level_in [ LevelIn];
    logic [Width-1:0] level_out[LevelOut];

    for (genvar r = 0; r < LevelIn; r++) begin : g_in
      if (l == 0) begin : g_first
        assign level_in[r] = rows_i[r];
      end else begin : g_next
        assign level_in[r] = g_level[l-1].level_out[r];
      end
    end

    // 3:2 compressors, the carry out of the top column is dropped (sum modulo 2^Width)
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

    for (genvar r = 3 * Groups; r < LevelIn; r++) begin : g_pass
      assign level_out[2*Groups+r-3*Groups] = level_in[r];
    end
  end

  if (Levels == 0) begin : g_wire
    assign rows_o = rows_i;
  end else begin : g_out
    assign rows_o = g_level[Levels-1].level_out;
  end

endmodule
