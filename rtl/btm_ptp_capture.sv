module btm_ptp_capture
  import btm_ptp_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_ni,
    input  logic         [    PtpEvents-1:0] event_i,
    input  logic         [    PtpEvents-1:0] enable_i,
    input  ptp_raw_t                         raw_prev_i,
    input  logic         [   PtpAddendW-1:0] addend_prev2_i,
    input  logic                             pop_i,
    output ptp_capture_t                     capture_o,
    output logic         [PtpFifoCountW-1:0] count_o,
    output logic                             captured_o,
    output logic         [    PtpEvents-1:0] lost_o
);

  localparam int unsigned EntryW = $bits(ptp_capture_t);
  localparam logic [PtpLostW-1:0] LostMax = '1;

  // one synchronizer per input, rising edges
  logic [PtpEvents-1:0] event_sync;
  logic [PtpEvents-1:0] event_sync_q;
  logic [PtpEvents-1:0] edge_s0;

  for (genvar i = 0; i < PtpEvents; i++) begin : g_sync
    btm_sync u_sync (
        .clk    (clk),
        .rst_ni (rst_ni),
        .async_i(event_i[i]),
        .sync_o (event_sync[i])
    );
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_sync_q <= '0;
    end else begin
      event_sync_q <= event_sync;
    end
  end

  assign edge_s0 = event_sync & ~event_sync_q & enable_i;

  // The input was sampled high at the edge of the previous cycle, so the stamp is that cycle's time
  // less half the addend that reached it (1 ns and half the fraction).
  ptp_time_t stamp_s2;

  btm_ptp_resolve u_stamp (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .raw_i     (raw_prev_i),
      .sub_ns_i  (1'b1),
      .sub_frac_i(addend_prev2_i >> 1),
      .time_o    (stamp_s2)
  );

  logic [PtpEvents-1:0] edge_s1_q;
  logic [PtpEvents-1:0] edge_s2_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_s1_q <= '0;
      edge_s2_q <= '0;
    end else begin
      edge_s1_q <= edge_s0;
      edge_s2_q <= edge_s1_q;
    end
  end

  // entries, input 0 first; the lost counts start again with every entry written
  logic [PtpEvents-1:0] push_ready;
  logic [PtpEvents-1:0] push;
  logic [PtpEvents-1:0] lost;
  logic [PtpLostW-1:0] lost0_q;
  logic [PtpLostW-1:0] lost1_q;
  ptp_capture_t entry[PtpEvents];
  logic [EntryW-1:0] push_data[PtpEvents];
  logic [EntryW-1:0] head;

  assign push = edge_s2_q & push_ready;
  assign lost = edge_s2_q & ~push_ready;

  always_comb begin
    for (int i = 0; i < PtpEvents; i++) begin
      entry[i].event_index = i[0];
      entry[i].lost0 = lost0_q;
      entry[i].lost1 = lost1_q;
      entry[i].sec = stamp_s2.sec;
      entry[i].ns = stamp_s2.ns;
      entry[i].frac = stamp_s2.frac[PtpFracW-1-:PtpCaptureFracW];
    end
    if (push[0]) begin
      entry[1].lost0 = '0;
      entry[1].lost1 = '0;
    end
    for (int i = 0; i < PtpEvents; i++) begin
      entry[i].lost = (entry[i].lost0 != '0) || (entry[i].lost1 != '0);
      push_data[i]  = entry[i];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lost0_q <= '0;
      lost1_q <= '0;
    end else begin
      if (push != '0) begin
        lost0_q <= '0;
      end else if (lost[0] && lost0_q != LostMax) begin
        lost0_q <= lost0_q + 1'b1;
      end
      if (push[1]) begin
        lost1_q <= '0;
      end else if (push[0]) begin
        lost1_q <= PtpLostW'(lost[1]);
      end else if (lost[1] && lost1_q != LostMax) begin
        lost1_q <= lost1_q + 1'b1;
      end
    end
  end

  btm_ptp_fifo #(
      .Width(EntryW),
      .Depth(PtpFifoDepth)
  ) u_fifo (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(edge_s2_q),
      .push_data_i (push_data),
      .push_ready_o(push_ready),
      .pop_i       (pop_i),
      .head_o      (head),
      .count_o     (count_o)
  );

  assign capture_o  = head;
  assign captured_o = (push != '0);
  assign lost_o     = lost;

endmodule
