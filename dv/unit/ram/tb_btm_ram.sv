module tb_btm_ram;
  import btm_pkg::*;

  localparam int unsigned Depth = 64;
  localparam int unsigned Width = 40;

  logic clk = 1'b0;
  logic sp_en = 1'b0;
  logic sp_we = 1'b0;
  logic [5:0] sp_addr = '0;
  logic [Width-1:0] sp_wdata = '0;
  logic [Width-1:0] sp_rdata;
  logic wr_en = 1'b0;
  logic [5:0] wr_addr = '0;
  logic [Width-1:0] wr_data = '0;
  logic rd_en = 1'b0;
  logic [5:0] rd_addr = '0;
  logic [Width-1:0] rd_data;
  logic [Width-1:0] shadow[Depth];
  int errors = 0;

  always #1.2207 clk = ~clk;

  btm_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_sp (
      .clk    (clk),
      .en_i   (sp_en),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  btm_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dp (
      .clk      (clk),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  initial begin
    for (int i = 0; i < Depth; i++) begin
      shadow[i] = {8'($urandom), $urandom};
      @(posedge clk);
      sp_en <= 1'b1;
      sp_we <= 1'b1;
      sp_addr <= 6'(i);
      sp_wdata <= shadow[i];
      wr_en <= 1'b1;
      wr_addr <= 6'(i);
      wr_data <= ~shadow[i];
    end
    @(posedge clk);
    sp_en <= 1'b0;
    sp_we <= 1'b0;
    wr_en <= 1'b0;
    for (int i = 0; i < Depth; i++) begin
      @(posedge clk);
      sp_en <= 1'b1;
      sp_addr <= 6'(i);
      rd_en <= 1'b1;
      rd_addr <= 6'(i);
      @(posedge clk);
      sp_en <= 1'b0;
      rd_en <= 1'b0;
      @(posedge clk);
      @(negedge clk);
      if (sp_rdata !== shadow[i] || rd_data !== ~shadow[i]) begin
        $display("mismatch at %0d: sp %h dp %h expected %h", i, sp_rdata, rd_data, shadow[i]);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
