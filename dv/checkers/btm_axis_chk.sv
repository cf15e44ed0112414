module btm_axis_chk #(
    parameter int unsigned RecordBeats = 82,
    parameter logic [7:0] KeepLast = 8'hff
) (
    input logic        clk,
    input logic        rst_ni,
    input logic [63:0] tdata,
    input logic [ 7:0] tkeep,
    input logic        tlast,
    input logic        tvalid,
    input logic        tready
);

  int unsigned beat_q;
  logic        in_reset_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 0;
    end else if (tvalid && tready) begin
      beat_q <= tlast ? 0 : beat_q + 1;
    end
  end

  stall_stable :
  assert property (@(posedge clk) disable iff (!rst_ni) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ))
  else $error("stream beat changed or withdrawn while stalled");

  last_at_record_end :
  assert property (@(posedge clk) disable iff (!rst_ni)
    tvalid |-> tlast == (beat_q == RecordBeats - 1))
  else $error("tlast %b on beat %0d of a %0d-beat record", tlast, beat_q, RecordBeats);

  // the beats of one record follow each other whenever the sink takes them
  no_bubble :
  assert property (@(posedge clk) disable iff (!rst_ni) tvalid && tready && !tlast |=> tvalid)
  else $error("gap in the middle of a record");

  keep_pattern :
  assert property (@(posedge clk) disable iff (!rst_ni)
    tvalid |-> tkeep == (tlast ? KeepLast : 8'hff))
  else $error("tkeep %h on beat %0d", tkeep, beat_q);

  control_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(
      tvalid
  ) && (!tvalid || !$isunknown(
      {tlast, tkeep}
  )))
  else $error("stream control unknown");

  // sampled between edges from the second cycle of a reset on
  always @(negedge clk) begin
    if (!rst_ni && in_reset_q) begin
      quiet_in_reset :
      assert (!tvalid && !tlast)
      else $error("tvalid or tlast high in reset");
    end
    in_reset_q <= !rst_ni;
  end

  cover_stall :
  cover property (@(posedge clk) disable iff (!rst_ni) tvalid && !tready);

  cover_record :
  cover property (@(posedge clk) disable iff (!rst_ni) tvalid && tready && tlast);

endmodule

bind btm_framer btm_axis_chk #(
    .RecordBeats(btm_pkg::record_beats(NumChannels)),
    .KeepLast   ((NumChannels % 2 == 1) ? 8'h0f : 8'hff)
) u_btm_axis_chk (
    .clk   (clk),
    .rst_ni(rst_ni),
    .tdata (tdata_o),
    .tkeep (tkeep_o),
    .tlast (tlast_o),
    .tvalid(tvalid_o),
    .tready(tready_i)
);
