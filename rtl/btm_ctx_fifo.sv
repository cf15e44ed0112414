module btm_ctx_fifo
  import btm_pkg::*;
#(
    localparam int unsigned SlotW = $clog2(ContextDepth),
    localparam int unsigned PtrW  = SlotW + 1
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic                           push_valid_i,
    input  interval_ctx_t                  push_ctx_i,
    input  logic          [     RateW-1:0] push_rate_i,
    input  logic          [BankDelayW-1:0] push_delay_i,
    input  logic          [     TapsW-1:0] push_length_i,
    input  logic                           pop_i,
    input  logic                           read_req_i,
    input  logic                           read_target_i,
    input  logic          [     SlotW-1:0] read_slot_i,
    output logic                           read_grant_o,
    output logic                           read_valid_o,
    output logic                           read_target_o,
    output interval_ctx_t                  read_ctx_o,
    output logic          [     RateW-1:0] read_rate_o,
    output logic          [BankDelayW-1:0] read_delay_o,
    output logic          [     TapsW-1:0] read_length_o,
    input  logic          [     SlotW-1:0] epoch_slot_i,
    output logic                           epoch_o,
    output logic          [      PtrW-1:0] head_o,
    output logic          [      PtrW-1:0] count_o,
    output logic                           overrun_o
);

  // each context is stored with the rate and bank settings of its generation at the push
  typedef struct packed {
    interval_ctx_t         ctx;
    logic [RateW-1:0]      rate;
    logic [BankDelayW-1:0] delay;
    logic [TapsW-1:0]      length;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);
  localparam logic [PtrW-1:0] Full = PtrW'(ContextDepth);

  logic   [        PtrW-1:0] head_q;
  logic   [        PtrW-1:0] tail_q;
  logic   [        PtrW-1:0] count;
  logic                      full;
  logic                      write;
  logic                      read;
  logic                      read_s1_q;
  logic                      read_s2_q;
  logic                      target_s1_q;
  logic                      target_s2_q;
  logic   [ContextDepth-1:0] epoch_q;
  logic                      ram_en;
  logic   [       SlotW-1:0] ram_addr;
  entry_t                    ram_wdata;
  entry_t                    ram_rdata;

  assign count = tail_q - head_q;
  assign full = (count == Full);

  // a push never waits, so it takes the port and a read retries next cycle
  assign write = push_valid_i & ~full;
  assign read = read_req_i & ~write;
  assign read_grant_o = read;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      tail_q    <= '0;
      overrun_o <= 1'b0;
    end else begin
      if (write) tail_q <= tail_q + 1'b1;
      if (pop_i) head_q <= head_q + 1'b1;
      overrun_o <= push_valid_i & full;
    end
  end

  // epoch flags in flops, for the last flag of the interval before
  always_ff @(posedge clk) begin
    if (write) epoch_q[tail_q[SlotW-1:0]] <= push_ctx_i.epoch;
  end

  assign epoch_o = epoch_q[epoch_slot_i];

  // read data two cycles after the grant
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_s1_q <= 1'b0;
      read_s2_q <= 1'b0;
    end else begin
      read_s1_q <= read;
      read_s2_q <= read_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read) target_s1_q <= read_target_i;
    if (read_s1_q) target_s2_q <= target_s1_q;
  end

  assign ram_wdata = '{
          ctx: push_ctx_i,
          rate: push_rate_i,
          delay: push_delay_i,
          length: push_length_i
      };
  assign ram_en = write | read;
  assign ram_addr = write ? tail_q[SlotW-1:0] : read_slot_i;

  btm_ram_sp #(
      .Depth(ContextDepth),
      .Width(EntryW)
  ) u_ram (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign read_valid_o  = read_s2_q;
  assign read_target_o = target_s2_q;
  assign read_ctx_o    = ram_rdata.ctx;
  assign read_rate_o   = ram_rdata.rate;
  assign read_delay_o  = ram_rdata.delay;
  assign read_length_o = ram_rdata.length;
  assign head_o        = head_q;
  assign count_o       = count;

endmodule
