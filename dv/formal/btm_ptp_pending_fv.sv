module btm_ptp_pending_fv #(
    parameter int unsigned Width = 4
) (
    input logic clk,
    input logic rst_ni,
    input logic write_valid,
    input logic discard,
    input logic crossing
);

  // every write carries its own number, so an application names the write it took
  logic [Width-1:0] written_q;
  logic pending;
  logic [Width-1:0] pending_value;
  logic ready;
  logic [Width-1:0] ready_value;

  btm_ptp_pending #(
      .Width(Width)
  ) u_dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .write_valid_i  (write_valid),
      .write_i        (written_q),
      .discard_i      (discard),
      .cross_i        (crossing),
      .pending_o      (pending),
      .pending_value_o(pending_value),
      .ready_o        (ready),
      .ready_value_o  (ready_value)
  );

  // reset in the first cycle, free afterwards
  logic initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) written_q <= '0;
    else if (write_valid) written_q <= written_q + 1'b1;
  end

  // Reference: the latest write strobed two or more cycles ago and not yet applied, and the write of
  // the cycle before. A crossing applies the first and keeps the second.
  logic due_valid_q;
  logic [Width-1:0] due_q;
  logic young_valid_q;
  logic [Width-1:0] young_q;
  logic applied_q;
  logic due_valid_after;

  assign due_valid_after = due_valid_q && !crossing;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      due_valid_q <= 1'b0;
      due_q <= '0;
      young_valid_q <= 1'b0;
      young_q <= '0;
      applied_q <= 1'b0;
    end else begin
      if (discard) begin
        due_valid_q   <= 1'b0;
        young_valid_q <= 1'b0;
      end else begin
        due_valid_q <= young_valid_q || due_valid_after;
        if (young_valid_q) due_q <= young_q;
        young_valid_q <= write_valid;
        if (write_valid) young_q <= written_q;
      end
      if (crossing && ready) applied_q <= 1'b1;
    end
  end

  // A crossing applies exactly the due write. The reference drops a write once applied, so no write
  // is applied twice.
  pending_apply_due :
  assert property (@(posedge clk) !rst_ni || !crossing || ready == due_valid_q);

  pending_apply_value :
  assert property (@(posedge clk) !rst_ni || !crossing || !ready || ready_value == due_q);

  // the status shows exactly the writes not yet applied or discarded
  pending_status :
  assert property (@(posedge clk) !rst_ni || pending == (due_valid_q || young_valid_q));

  pending_status_value :
  assert property (@(posedge clk) !rst_ni || !pending ||
      pending_value == (young_valid_q ? young_q : due_q));

  // reachability
  cover_apply_keep_young :
  cover property (@(posedge clk) rst_ni && crossing && ready && young_valid_q);

  cover_two_crossings :
  cover property (@(posedge clk) rst_ni && crossing && ready && applied_q);

endmodule
