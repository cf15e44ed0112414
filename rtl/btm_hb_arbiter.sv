module btm_hb_arbiter
  import btm_pkg::*;
  import btm_hb_pkg::*;
(
    input  logic              clk,
    input  logic              rst_ni,
    input  logic              slot_i,
    input  logic              hb_enable_i,
    input  logic              h6_enable_i,
    input  logic  [RateW-1:0] rate_i,
    input  logic              generation_i,
    input  logic  [      1:0] grid_run_i,
    // queue heads
    input  logic              recirc_valid_i,
    input  job_t              recirc_i,
    input  logic              droop_valid_i,
    input  job_t              droop_i,
    input  logic              h6_valid_i,
    input  job_t              h6_i,
    // room for one more output
    input  logic              recirc_room_i,
    input  logic              local_room_i,
    input  logic              grid_room_i,
    // decision
    output logic              recirc_pop_o,
    output logic              droop_pop_o,
    output logic              h6_pop_o,
    output logic              recirc_drop_o,
    output logic              droop_drop_o,
    output logic              h6_drop_o,
    output logic              issue_valid_o,
    output job_t              issue_o,
    output dest_e             issue_dest_o
);

  logic recirc_local;
  logic droop_local;
  logic recirc_ready;
  logic droop_ready;
  logic h6_ready;
  logic grant_recirc;
  logic grant_droop;
  logic grant_h6;
  logic prefer_h6_q;

  // jobs of another generation are discarded at the head of their queue
  assign recirc_drop_o = recirc_valid_i && (recirc_i.generation != generation_i);
  assign droop_drop_o = droop_valid_i && (droop_i.generation != generation_i);
  assign h6_drop_o = h6_valid_i && !grid_run_i[h6_i.generation];

  // the last stage of the rate goes to local_o, the others come back
  assign recirc_local = (recirc_i.stage >= StageW'(rate_i));
  assign droop_local = (rate_i == '0);

  assign recirc_ready = slot_i && hb_enable_i && recirc_valid_i && !recirc_drop_o &&
      (!recirc_local || local_room_i);
  assign droop_ready = slot_i && hb_enable_i && droop_valid_i && !droop_drop_o &&
      (droop_local ? local_room_i : recirc_room_i);
  assign h6_ready = slot_i && h6_enable_i && h6_valid_i && !h6_drop_o && grid_room_i;

  // recirculated jobs first, then droop and H6 in turn
  assign grant_recirc = recirc_ready;
  assign grant_h6 = !recirc_ready && h6_ready && (!droop_ready || prefer_h6_q);
  assign grant_droop = !recirc_ready && droop_ready && !grant_h6;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_h6_q <= 1'b0;
    end else if (grant_h6 || grant_droop) begin
      prefer_h6_q <= grant_droop;
    end
  end

  assign recirc_pop_o = grant_recirc || recirc_drop_o;
  assign droop_pop_o = grant_droop || droop_drop_o;
  assign h6_pop_o = grant_h6 || h6_drop_o;

  assign issue_valid_o = grant_recirc || grant_droop || grant_h6;

  always_comb begin
    issue_o = droop_i;
    issue_dest_o = droop_local ? DestLocal : DestRecirc;
    if (grant_recirc) begin
      issue_o = recirc_i;
      issue_dest_o = recirc_local ? DestLocal : DestRecirc;
    end else if (grant_h6) begin
      issue_o = h6_i;
      issue_dest_o = DestGrid;
    end
  end

endmodule
