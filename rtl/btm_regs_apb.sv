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

    // decode of the setup cycle, and read data of the first access cycle
    output logic        start_o,
    output logic        read_sample_o,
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
    input  logic        ram_write_busy_i,

    // test unit window, one wait state
    input  logic        ext_i,
    output logic        ext_req_o,
    input  logic [31:0] ext_rdata_i,
    input  logic        ext_error_i,

    // PTP time read, three wait states
    input  logic        time_read_i,
    output logic        time_latch_o,
    input  logic [31:0] time_data_i
);

  logic        access_q;
  logic        first_q;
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
  logic        cmd_ext_q;
  logic        ext_req_q;
  logic        ext_resp_q;
  logic        cmd_time_q;
  logic [ 3:0] time_stage_q;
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
      first_q <= 1'b0;
    end else begin
      first_q <= start_o;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_write_q     <= 1'b0;
      cmd_wdata_q     <= '0;
      cmd_strb_q      <= '0;
      cmd_ram_read_q  <= 1'b0;
      cmd_ram_write_q <= 1'b0;
      read_error_q    <= 1'b0;
    end else if (start_o) begin
      cmd_write_q     <= pwrite_i;
      cmd_wdata_q     <= pwdata_i;
      cmd_strb_q      <= pstrb_i;
      cmd_ram_read_q  <= ram_read_i & ~pwrite_i;
      cmd_ram_write_q <= ram_write_i & pwrite_i;
      read_error_q    <= read_error_i;
    end
  end

  // registers are read in the first access cycle, from the registered index, so no path runs
  // from the APB inputs into the read multiplexer
  assign read_sample_o = access_q & first_q & ~cmd_write_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else if (read_sample_o) begin
      read_data_q <= read_data_i;
    end
  end

  // group delay reads, issued from the registered channel as soon as its half is free
  assign ram_read_req_o = access_q & cmd_ram_read_q & ~ram_issued_q;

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

  // test window: request in the first access cycle, response in the second
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_ext_q  <= 1'b0;
      ext_req_q  <= 1'b0;
      ext_resp_q <= 1'b0;
    end else begin
      if (start_o) cmd_ext_q <= ext_i;
      ext_req_q  <= start_o & ext_i;
      ext_resp_q <= ext_req_q;
    end
  end

  assign ext_req_o = ext_req_q;

  // PTP time read: the latch strobe in the first access cycle, the latched time three cycles later
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_time_q   <= 1'b0;
      time_stage_q <= '0;
    end else begin
      if (start_o) cmd_time_q <= time_read_i & ~pwrite_i;
      time_stage_q <= {time_stage_q[2:0], start_o & time_read_i & ~pwrite_i};
    end
  end

  assign time_latch_o = time_stage_q[0];

  // response
  always_comb begin
    ready = cmd_write_q | ~first_q;
    if (cmd_ram_read_q) ready = ram_read_s2_q;
    if (cmd_ram_write_q) ready = ~ram_write_busy_i;
    if (cmd_ext_q) ready = ext_resp_q;
    if (cmd_time_q) ready = time_stage_q[3];
  end

  assign pready_o = access_q & ready;

  always_comb begin
    pslverr_o = 1'b0;
    if (pready_o) begin
      if (cmd_ext_q) pslverr_o = ext_error_i;
      else pslverr_o = cmd_write_q ? write_error_i : read_error_q;
    end
  end

  always_comb begin
    prdata_o = '0;
    if (pready_o && !cmd_write_q) begin
      if (cmd_ext_q) prdata_o = ext_rdata_i;
      else if (cmd_time_q) prdata_o = time_data_i;
      else prdata_o = cmd_ram_read_q ? {8'd0, ram_read_data_i} : read_data_q;
    end
  end

  assign access_o = access_q;
  assign cmd_write_o = cmd_write_q;
  assign cmd_wdata_o = cmd_wdata_q;
  assign cmd_strb_o = cmd_strb_q;

endmodule
