module btm_regs_apb (
    input  logic        clk,
    input  logic        rst_ni,
    input  logic        psel_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // register file side, sampled in the first cycle of a transfer
    output logic        start_o,
    input  logic [31:0] read_data_i,
    input  logic        read_error_i,
    input  logic        ram_read_i,
    input  logic        ram_write_i,

    // transfer in its access phase
    output logic        access_o,
    output logic        cmd_write_o,
    output logic [31:0] cmd_wdata_o,
    output logic [ 3:0] cmd_strb_o,
    input  logic        write_error_i,

    // group delay RAM
    output logic        ram_read_req_o,
    input  logic        ram_read_grant_i,
    input  logic [23:0] ram_read_data_i,
    input  logic        ram_write_busy_i
);

  logic        access_q;
  logic        cmd_write_q;
  logic [31:0] cmd_wdata_q;
  logic [ 3:0] cmd_strb_q;
  logic        cmd_ram_read_q;
  logic        cmd_ram_write_q;
  logic [31:0] read_data_q;
  logic        read_error_q;
  logic        ram_issued_q;
  logic        ram_read_s1_q;
  logic        ram_read_s2_q;
  logic        ready;

  // a transfer starts when psel is seen outside an access phase
  assign start_o = psel_i & ~access_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
    end else if (start_o || pready_o) begin
      access_q <= start_o;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_write_q     <= 1'b0;
      cmd_wdata_q     <= '0;
      cmd_strb_q      <= '0;
      cmd_ram_read_q  <= 1'b0;
      cmd_ram_write_q <= 1'b0;
      read_data_q     <= '0;
      read_error_q    <= 1'b0;
    end else if (start_o) begin
      cmd_write_q     <= pwrite_i;
      cmd_wdata_q     <= pwdata_i;
      cmd_strb_q      <= pstrb_i;
      cmd_ram_read_q  <= ram_read_i & ~pwrite_i;
      cmd_ram_write_q <= ram_write_i & pwrite_i;
      read_data_q     <= read_data_i;
      read_error_q    <= read_error_i;
    end
  end

  // group delay reads, issued as soon as the half holding the entry is free
  assign ram_read_req_o = start_o ? (ram_read_i & ~pwrite_i) :
                                    (access_q & cmd_ram_read_q & ~ram_issued_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_issued_q <= 1'b0;
    end else if ((ram_read_req_o && ram_read_grant_i) || pready_o) begin
      ram_issued_q <= ~pready_o;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_read_s1_q <= 1'b0;
      ram_read_s2_q <= 1'b0;
    end else begin
      ram_read_s1_q <= ram_read_req_o & ram_read_grant_i;
      ram_read_s2_q <= ram_read_s1_q;
    end
  end

  // response
  always_comb begin
    ready = 1'b1;
    if (cmd_ram_read_q) ready = ram_read_s2_q;
    if (cmd_ram_write_q) ready = ~ram_write_busy_i;
  end

  assign pready_o  = access_q & ready;
  assign pslverr_o = pready_o & (cmd_write_q ? write_error_i : read_error_q);

  always_comb begin
    prdata_o = '0;
    if (pready_o && !cmd_write_q) prdata_o = cmd_ram_read_q ? {8'd0, ram_read_data_i} : read_data_q;
  end

  assign access_o = access_q;
  assign cmd_write_o = cmd_write_q;
  assign cmd_wdata_o = cmd_wdata_q;
  assign cmd_strb_o = cmd_strb_q;

endmodule
