module btm_apb_chk #(
    parameter int unsigned AddrW   = 12,
    parameter int unsigned MaxWait = 4096
) (
    input logic             clk,
    input logic             rst_ni,
    input logic [AddrW-1:0] paddr_i,
    input logic             psel_i,
    input logic             penable_i,
    input logic             pwrite_i,
    input logic [     31:0] pwdata_i,
    input logic [      3:0] pstrb_i,
    input logic [      2:0] pprot_i,
    input logic             pready_o,
    input logic [     31:0] prdata_o,
    input logic             pslverr_o
);

  logic [31:0] wait_count_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
    end else if (psel_i && penable_i && !pready_o) begin
      wait_count_q <= wait_count_q + 1'b1;
    end else begin
      wait_count_q <= '0;
    end
  end

  // slave held quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_ni |-> !pready_o && !pslverr_o && prdata_o == '0);

  // master side
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_ni) penable_i |-> psel_i);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_ni) psel_i && !penable_i |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ) && $stable(
      pprot_i
  ));

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ) && $stable(
      pprot_i
  ));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_ni)
      psel_i && penable_i && pready_o |=> !penable_i);

  a_read_strobes_low :
  assert property (@(posedge clk) disable iff (!rst_ni) psel_i && !pwrite_i |-> pstrb_i == '0);

  // slave side
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_ni) pslverr_o |-> pready_o);

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(
      pready_o
  ) && !$isunknown(
      pslverr_o
  ));

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_ni) pready_o && !pwrite_i |-> !$isunknown(
      prdata_o
  ));

  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) wait_count_q < MaxWait);

endmodule

bind btm_regs btm_apb_chk #(
    .AddrW(12)
) u_apb_chk (
    .clk      (clk),
    .rst_ni   (rst_ni),
    .paddr_i  (paddr_i),
    .psel_i   (psel_i),
    .penable_i(penable_i),
    .pwrite_i (pwrite_i),
    .pwdata_i (pwdata_i),
    .pstrb_i  (pstrb_i),
    .pprot_i  (pprot_i),
    .pready_o (pready_o),
    .prdata_o (prdata_o),
    .pslverr_o(pslverr_o)
);
