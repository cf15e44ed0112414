module btm_fir_csa_tree #(
    parameter int unsigned Inputs  = 3,
    parameter int unsigned Outputs = 2,
    parameter int unsigned Width   = 8
) (
    input  logic [Width-1:0] rows_i[ Inputs],
    output logic [Width-1:0] rows_o[Outputs]
);

  // rows left after one level of 3:2 compressors
  function automatic int unsigned next_count(input int unsigned count);
    return (count / 3) * 2 + (count % 3);
  endfunction

  function automatic int unsigned rows_at(input int unsigned level);
    int unsigned count;
    count = Inputs;
    for (int unsigned l = 0; l < level; l++) count = next_count(count);
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned count;
    int unsigned levels;
    count  = Inputs;
    levels = 0;
    while (count > Outputs) begin
      count  = next_count(count);
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();
  localparam int unsigned FinalRows = rows_at(Levels);

  if (Outputs < 2) begin : g_bad_outputs
    $error("btm_fir_csa_tree needs at least two outputs");
  end

  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Count = rows_at(l);
    logic [Width-1:0] rows[Count];

    if (l == 0) begin : g_inputs
      for (genvar r = 0; r < Count; r++) begin : g_row
        assign rows[r] = rows_i[r];
      end
    end else begin : g_reduce
      localparam int unsigned Previous = rows_at(l - 1);
      localparam int unsigned Groups = Previous / 3;

      for (genvar g = 0; g < Groups; g++) begin : g_csa
        logic [Width-1:0] a, b, c;
        assign a = g_level[l-1].rows[3*g];
        assign b = g_level[l-1].rows[3*g+1];
        assign c = g_level[l-1].rows[3*g+2];
        assign rows[2*g] = a ^ b ^ c;
        assign rows[2*g+1] = {
          ((a[Width-2:0] & b[Width-2:0]) |
                               (a[Width-2:0] & c[Width-2:0]) |
                               (b[Width-2:0] & c[Width-2:0])),
          1'b0
        };
      end

      for (genvar r = 3 * Groups; r < Previous; r++) begin : g_pass
        assign rows[2*Groups+r-3*Groups] = g_level[l-1].rows[r];
      end
    end
  end

  for (genvar o = 0; o < Outputs; o++) begin : g_output
    if (o < FinalRows) begin : g_row
      assign rows_o[o] = g_level[Levels].rows[o];
    end else begin : g_zero
      assign rows_o[o] = '0;
    end
  end

endmodule
