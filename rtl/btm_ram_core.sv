module btm_ram_core #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned MaxFlopBits = 4096;

`ifdef BTM_ASAP7
  localparam bit MapToMacros = 1'b1;
`else
  localparam bit MapToMacros = 1'b0;
`endif
  localparam bit UseMacro = MapToMacros && (Depth * Width > MaxFlopBits);

  // macro kinds of the asap7 platform, all single-port without a write mask
  typedef enum int unsigned {
    Macro64x256,
    Macro128x64,
    Macro256x34,
    Macro256x256,
    Macro2048x39
  } macro_e;

  localparam macro_e Kind = (Depth <= 64) ? Macro64x256 :
                            (Depth <= 128) ? Macro128x64 :
                            (Depth <= 256) ? ((Width >= 128) ? Macro256x256 : Macro256x34) :
                            Macro2048x39;
  localparam int unsigned MacroDepth = (Kind == Macro64x256) ? 64 :
                                       (Kind == Macro128x64) ? 128 :
                                       (Kind == Macro2048x39) ? 2048 : 256;
  localparam int unsigned MacroWidth = (Kind == Macro64x256) ? 256 :
                                       (Kind == Macro128x64) ? 64 :
                                       (Kind == Macro256x34) ? 34 :
                                       (Kind == Macro256x256) ? 256 : 39;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  if (UseMacro) begin : g_macro
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row_sel;
    logic [RowW-1:0] row_sel_q;
    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] rdata_row[Rows];

    assign macro_addr = MacroAddrW'(addr_i);
    if (Rows > 1) begin : g_rows
      assign row_sel = RowW'(addr_i >> MacroAddrW);
    end else begin : g_one_row
      assign row_sel = '0;
    end
    assign wdata_wide = (Cols * MacroWidth)'(wdata_i);

    // the row of a read is remembered for the output mux
    always_ff @(posedge clk) begin
      if (en_i && !we_i) row_sel_q <= row_sel;
    end
    assign rdata_o = Width'(rdata_row[row_sel_q]);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_en;
      assign row_en = en_i && (row_sel == RowW'(r));
      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] col_rdata;
        assign rdata_row[r][c*MacroWidth+:MacroWidth] = col_rdata;
        if (Kind == Macro64x256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (col_rdata)
          );
        end else if (Kind == Macro128x64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (col_rdata)
          );
        end else if (Kind == Macro256x34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (col_rdata)
          );
        end else if (Kind == Macro256x256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (col_rdata)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (col_rdata)
          );
        end
      end
    end
  end else begin : g_array
    localparam int unsigned FillW = ((Width + 31) / 32) * 32;

    logic [Width-1:0] mem[Depth];

`ifndef SYNTHESIS
    // random contents at time zero, so nothing relies on initial values
    initial begin
      logic [FillW-1:0] fill;
      if ($test$plusargs("btm_ram_random")) begin
        for (int i = 0; i < Depth; i++) begin
          for (int b = 0; b < FillW / 32; b++) fill[b*32+:32] = $urandom;
          mem[i] = fill[Width-1:0];
        end
      end
    end
`endif

    always_ff @(posedge clk) begin
      if (en_i) begin
        if (we_i) mem[addr_i] <= wdata_i;
        else rdata_o <= mem[addr_i];
      end
    end
  end

endmodule
