module btm_regs_group_delay #(
    parameter  int unsigned NumChannels  = 128,
    localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input  logic clk,
    input  logic rst_ni,
    output logic init_busy_o,
    input  logic apply_i,
    input  logic generation_i,

    // host side, shadow copy
    input  logic                            host_read_req_i,
    input  logic [   btm_pkg::ChannelW-1:0] host_read_channel_i,
    output logic                            host_read_grant_o,
    output logic [btm_pkg::GroupDelayW-1:0] host_read_data_o,
    input  logic                            host_write_i,
    input  logic [   btm_pkg::ChannelW-1:0] host_write_channel_i,
    input  logic [btm_pkg::GroupDelayW-1:0] host_write_data_i,

    // engine side, active copy, latency 2
    input  logic                            rd_en_i,
    input  logic [   btm_pkg::ChannelW-1:0] rd_channel_i,
    input  logic                            rd_generation_i,
    output logic [btm_pkg::GroupDelayW-1:0] rd_data_o
);

  import btm_pkg::*;

  // each channel's active value sits in half owner[c]. A host write goes to the other half and
  // marks the channel dirty; an apply flips owner of every dirty channel in one cycle. The value
  // active before the apply stays in the other half for the old generation's reads (changed[c])
  // until the channel is written again. Only half 0 is cleared after reset, because half 1 of a
  // channel is never read before it is written.
  logic [ NumChannels-1:0] owner_q;
  logic [ NumChannels-1:0] dirty_q;
  logic [ NumChannels-1:0] changed_q;
  logic [ NumChannels-1:0] write_onehot;
  logic [ NumChannels-1:0] dirty_written;
  logic                    init_q;
  logic [ChannelAddrW-1:0] init_addr_q;

  logic [ChannelAddrW-1:0] host_read_addr;
  logic [ChannelAddrW-1:0] host_write_addr;
  logic [ChannelAddrW-1:0] engine_addr;
  logic                    host_read_half;
  logic                    host_write_half;
  logic                    engine_half;

  logic [             1:0] ram_wr_en;
  logic [ChannelAddrW-1:0] ram_wr_addr      [2];
  logic [ GroupDelayW-1:0] ram_wr_data      [2];
  logic [             1:0] ram_rd_en;
  logic [ChannelAddrW-1:0] ram_rd_addr      [2];
  logic [ GroupDelayW-1:0] ram_rd_data      [2];

  logic                    host_half_s1_q;
  logic                    host_half_s2_q;
  logic                    engine_half_s1_q;
  logic                    engine_half_s2_q;
  logic                    engine_zero_s1_q;
  logic                    engine_zero_s2_q;

  // channel numbers are checked against NumChannels before they arrive here
  assign host_read_addr = host_read_channel_i[ChannelAddrW-1:0];
  assign host_write_addr = host_write_channel_i[ChannelAddrW-1:0];
  assign engine_addr = rd_channel_i[ChannelAddrW-1:0];

  logic unused_channel_bits;
  assign unused_channel_bits = ^{host_read_channel_i, host_write_channel_i, rd_channel_i};

  assign engine_half = owner_q[engine_addr] ^
                       (changed_q[engine_addr] & (rd_generation_i != generation_i));
  assign host_read_half = owner_q[host_read_addr] ^ dirty_q[host_read_addr];
  assign host_write_half = ~owner_q[host_write_addr];

  // engine reads always win; the host waits for a cycle where the engine reads the other half
  assign host_read_grant_o = host_read_req_i & ~init_q &
                             ~(rd_en_i & (engine_half == host_read_half));

  // clear sweep after reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_q      <= (32'(init_addr_q) != NumChannels - 1);
      init_addr_q <= init_addr_q + 1'b1;
    end
  end

  assign init_busy_o = init_q;

  // owner and dirty bits
  always_comb begin
    write_onehot = '0;
    write_onehot[host_write_addr] = host_write_i;
  end

  assign dirty_written = dirty_q | write_onehot;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q   <= '0;
      dirty_q   <= '0;
      changed_q <= '0;
    end else if (apply_i || host_write_i) begin
      owner_q   <= apply_i ? (owner_q ^ dirty_written) : owner_q;
      dirty_q   <= apply_i ? '0 : dirty_written;
      changed_q <= apply_i ? dirty_written : (changed_q & ~write_onehot);
    end
  end

  // RAM ports
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      ram_wr_en[half]   = host_write_i & (host_write_half == 1'(half));
      ram_wr_addr[half] = host_write_addr;
      ram_wr_data[half] = host_write_data_i;
      ram_rd_en[half]   = 1'b0;
      ram_rd_addr[half] = engine_addr;
      if (rd_en_i && engine_half == 1'(half)) begin
        ram_rd_en[half] = 1'b1;
      end else if (host_read_grant_o && host_read_half == 1'(half)) begin
        ram_rd_en[half]   = 1'b1;
        ram_rd_addr[half] = host_read_addr;
      end
    end
    if (init_q) begin
      ram_wr_en[0]   = 1'b1;
      ram_wr_addr[0] = init_addr_q;
      ram_wr_data[0] = '0;
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    btm_ram_1r1w #(
        .Depth(NumChannels),
        .Width(GroupDelayW)
    ) u_ram (
        .clk      (clk),
        .wr_en_i  (ram_wr_en[half]),
        .wr_addr_i(ram_wr_addr[half]),
        .wr_data_i(ram_wr_data[half]),
        .rd_en_i  (ram_rd_en[half]),
        .rd_addr_i(ram_rd_addr[half]),
        .rd_data_o(ram_rd_data[half])
    );
  end

  // read data selection, two cycles after the address
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      host_half_s1_q   <= 1'b0;
      host_half_s2_q   <= 1'b0;
      engine_half_s1_q <= 1'b0;
      engine_half_s2_q <= 1'b0;
      engine_zero_s1_q <= 1'b0;
      engine_zero_s2_q <= 1'b0;
    end else begin
      host_half_s1_q   <= host_read_half;
      host_half_s2_q   <= host_half_s1_q;
      engine_half_s1_q <= engine_half;
      engine_half_s2_q <= engine_half_s1_q;
      engine_zero_s1_q <= init_q;
      engine_zero_s2_q <= engine_zero_s1_q;
    end
  end

  assign host_read_data_o = ram_rd_data[host_half_s2_q];
  assign rd_data_o = engine_zero_s2_q ? '0 : ram_rd_data[engine_half_s2_q];

endmodule
