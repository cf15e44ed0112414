module btm_fir_input_buffer #(
    parameter  int unsigned Depth  = 128,
    parameter  int unsigned Width  = 32,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              push_i,
    input  logic [ Width-1:0] push_data_i,
    output logic [CountW-1:0] count_o,
    output logic              head_valid_o,
    output logic [ Width-1:0] head_o,
    input  logic              pop_i
);

  // an even number of slots, so consecutive words always sit in opposite banks
  localparam int unsigned BankDepth = (Depth + 1) / 2;
  localparam int unsigned SlotW = $clog2(2 * BankDepth);
  localparam int unsigned BankAddrW = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam logic [SlotW-1:0] LastSlot = SlotW'(2 * BankDepth - 1);

  logic [ SlotW-1:0] write_slot_q;
  logic [ SlotW-1:0] read_slot_q;
  logic [CountW-1:0] count_q;
  logic              fetch_s1_q;
  logic              head_valid_q;
  logic              head_bank_q;
  logic              head_bypass_q;
  logic [ Width-1:0] bypass_data_q;
  logic              next_loaded_q;
  logic              write_q;
  logic [ SlotW-1:0] write_addr_q;
  logic [ Width-1:0] write_data_q;
  logic              unread;
  logic              bank_busy;
  logic              bypass;
  logic              read;
  logic              fetch;
  logic [ Width-1:0] bank_rdata    [2];

  // the write reaches the banks a cycle after the push, so no input port drives a RAM pin
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= push_i & ~flush_i;
    end
  end

  always_ff @(posedge clk) begin
    if (push_i) begin
      write_addr_q <= write_slot_q;
      write_data_q <= push_data_i;
    end
  end

  // read and fetch
  // the next word is read into the other bank's output register before the head is popped, so the
  // RAM pins depend on no pop or flush; a slot still under write comes from the write register
  assign unread = (count_q > 1) | ((count_q != '0) & ~head_valid_q);
  assign bypass = write_q & (write_addr_q == read_slot_q);
  assign bank_busy = write_q & (write_addr_q[0] == read_slot_q[0]) & ~bypass;
  assign read = ~fetch_s1_q & unread & ~bank_busy & ~bypass & ~next_loaded_q;
  assign fetch     = ~flush_i & ~fetch_s1_q & (~head_valid_q | pop_i) & unread &
                     (next_loaded_q | bypass | ~bank_busy);

  always_ff @(posedge clk) begin
    if (fetch && bypass) bypass_data_q <= write_data_q;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q  <= '0;
      read_slot_q   <= '0;
      count_q       <= '0;
      fetch_s1_q    <= 1'b0;
      head_valid_q  <= 1'b0;
      head_bank_q   <= 1'b0;
      head_bypass_q <= 1'b0;
      next_loaded_q <= 1'b0;
    end else if (flush_i) begin
      write_slot_q  <= '0;
      read_slot_q   <= '0;
      count_q       <= '0;
      fetch_s1_q    <= 1'b0;
      head_valid_q  <= 1'b0;
      next_loaded_q <= 1'b0;
    end else begin
      if (push_i) write_slot_q <= (write_slot_q == LastSlot) ? '0 : write_slot_q + 1'b1;
      if (fetch) begin
        read_slot_q   <= (read_slot_q == LastSlot) ? '0 : read_slot_q + 1'b1;
        head_bank_q   <= read_slot_q[0];
        head_bypass_q <= bypass;
      end
      if (push_i != pop_i) count_q <= push_i ? count_q + 1'b1 : count_q - 1'b1;
      fetch_s1_q <= fetch;
      if (fetch_s1_q || pop_i) head_valid_q <= fetch_s1_q;
      next_loaded_q <= (next_loaded_q | read) & ~fetch;
    end
  end

  // the head stays in the bank's output register until it is popped
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                 write_here;
    logic                 read_here;
    logic [BankAddrW-1:0] addr;

    assign write_here = write_q & (write_addr_q[0] == b[0]);
    assign read_here  = read & (read_slot_q[0] == b[0]);

    if (BankDepth > 1) begin : g_addr
      assign addr = write_here ? write_addr_q[SlotW-1:1] : read_slot_q[SlotW-1:1];
    end else begin : g_one_row
      assign addr = '0;
    end

    btm_ram_sp #(
        .Depth(BankDepth),
        .Width(Width)
    ) u_ram (
        .clk    (clk),
        .en_i   (write_here | read_here),
        .we_i   (write_here),
        .addr_i (addr),
        .wdata_i(write_data_q),
        .rdata_o(bank_rdata[b])
    );
  end

  assign head_o       = head_bypass_q ? bypass_data_q : bank_rdata[head_bank_q];
  assign count_o      = count_q;
  assign head_valid_o = head_valid_q;

endmodule
