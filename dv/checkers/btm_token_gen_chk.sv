module btm_token_gen_chk
  import btm_pkg::*;
#(
    parameter  int unsigned SlotW = 7,
    localparam int unsigned PtrW  = SlotW + 1
) (
    input logic                         clk,
    input logic                         rst_ni,
    input logic                         token_valid_o,
    input grid_token_t                  token_o,
    input logic                         token_ready_i,
    input logic                         overrun_o,
    input logic                         issue_i,
    input logic                         tick_last_i,
    input logic                         tick_capture_i,
    input logic                         tick_has_ticks_i,
    input logic        [BaseTicksW-1:0] read_ticks_i,
    input logic                         tick_valid_i,
    input logic                         proj_valid_i,
    input logic        [      PtrW-1:0] proj_ptr_i,
    input logic        [      PtrW-1:0] head_i,
    input logic        [      PtrW-1:0] count_i,
    input logic                         push_write_i,
    input logic        [     SlotW-1:0] push_slot_i,
    input logic                         push_run_i,
    input logic        [BaseTicksW-1:0] push_ticks_i,
    input logic                         pop_i,
    input grid_token_t                  job_token_i
);

  logic                  accept;
  logic [BaseTicksW-1:0] ticks_q;
  logic [BaseTicksW-1:0] issued_q;
  logic                  out_open_q;
  logic [    IndexW-1:0] out_index_q;
  logic [           2:0] out_group_q;
  logic                  index_same;
  logic                  index_next;
  logic                  index_restart;
  logic                  index_ok;

  assign accept = token_valid_o & token_ready_i;

  // ticks issued for the interval on the tick side
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ticks_q  <= '0;
      issued_q <= '0;
    end else if (tick_capture_i && tick_has_ticks_i) begin
      ticks_q  <= read_ticks_i;
      issued_q <= '0;
    end else if (issue_i) begin
      issued_q <= issued_q + 1'b1;
    end
  end

  // indices at the output come in groups of four, and restart at zero only after a full group
  assign index_same = out_open_q && token_o.tag.index == out_index_q && out_group_q < 3'd4;
  assign index_next = out_open_q && token_o.tag.index == out_index_q + 1'b1 && out_group_q == 3'd4;
  assign index_restart = token_o.tag.index == '0 && (!out_open_q || out_group_q == 3'd4);
  assign index_ok = index_same || index_next || index_restart;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q  <= 1'b0;
      out_index_q <= '0;
      out_group_q <= '0;
    end else if (accept) begin
      out_open_q  <= 1'b1;
      out_index_q <= token_o.tag.index;
      out_group_q <= index_same ? out_group_q + 1'b1 : 3'd1;
    end
  end

  token_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    token_valid_o && !token_ready_i |=> token_valid_o && $stable(
      token_o
  ))
  else $error("token changed or dropped while stalled");

  no_overrun :
  assert property (@(posedge clk) disable iff (!rst_ni) !overrun_o)
  else $error("context pushed into a full FIFO");

  index_contiguous :
  assert property (@(posedge clk) disable iff (!rst_ni) accept |-> index_ok)
  else
    $error(
        "index %0d after index %0d (%0d in its group)", token_o.tag.index, out_index_q, out_group_q
    );

  ticks_per_interval :
  assert property (@(posedge clk) disable iff (!rst_ni)
    issue_i && tick_last_i |-> issued_q + 1'b1 == ticks_q)
  else $error("interval closed after %0d ticks, %0d due", issued_q + 1'b1, ticks_q);

  no_tick_beyond_interval :
  assert property (@(posedge clk) disable iff (!rst_ni) issue_i |-> issued_q < ticks_q)
  else $error("tick %0d issued in an interval of %0d ticks", issued_q, ticks_q);

  last_sees_next :
  assert property (@(posedge clk) disable iff (!rst_ni) issue_i && tick_last_i |-> count_i >= 2)
  else $error("last tick issued before the next context was pushed");

  projected_present :
  assert property (@(posedge clk) disable iff (!rst_ni)
    tick_valid_i && proj_valid_i |-> PtrW'(proj_ptr_i - head_i) < count_i)
  else $error("projected context %0d is not held", proj_ptr_i);

  cover_last :
  cover property (@(posedge clk) disable iff (!rst_ni) accept && token_o.last);

  cover_step :
  cover property (@(posedge clk) disable iff (!rst_ni) accept && token_o.tag.step);

  cover_slewing :
  cover property (@(posedge clk) disable iff (!rst_ni) accept && token_o.tag.slewing);

  cover_stall :
  cover property (@(posedge clk) disable iff (!rst_ni) token_valid_o && !token_ready_i);

  // what each FIFO slot was pushed with
  logic [BaseTicksW-1:0] pushed_ticks[2**SlotW];
  logic pushed_run[2**SlotW];
  logic [SlotW-1:0] head_slot;
  logic running_q;

  assign head_slot = head_i[SlotW-1:0];

  always_ff @(posedge clk) begin
    if (rst_ni && push_write_i) begin
      pushed_ticks[push_slot_i] <= push_ticks_i;
      pushed_run[push_slot_i]   <= push_run_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else if (tick_capture_i && tick_has_ticks_i) running_q <= 1'b1;
    else if (issue_i && tick_last_i) running_q <= 1'b0;
  end

  tick_capture_run :
  assert property (@(posedge clk) disable iff (!rst_ni)
    tick_capture_i |-> tick_has_ticks_i == (pushed_run[head_slot] && pushed_ticks[head_slot] != '0))
  else $error("context %0d taken with the wrong run or tick count", head_slot);

  tick_running :
  assert property (@(posedge clk) disable iff (!rst_ni)
    issue_i |-> running_q && pushed_run[head_slot])
  else $error("tick issued for a context pushed without run");

  tick_index :
  assert property (@(posedge clk) disable iff (!rst_ni)
    issue_i |-> job_token_i.tag.index == IndexW'(issued_q >> 2))
  else $error("tick %0d issued with index %0d", issued_q, job_token_i.tag.index);

  pop_after_last :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pop_i |-> (issue_i && tick_last_i) || (tick_capture_i && !tick_has_ticks_i))
  else $error("context popped before its last tick");

  pop_not_projected :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pop_i && tick_valid_i && proj_valid_i |-> proj_ptr_i != head_i)
  else $error("context popped while the projected side holds it");

  // one token per issued tick, in issue order
  typedef struct packed {
    logic [IndexW-1:0] index;
    logic              generation;
    logic              last;
  } flight_t;

  flight_t flight_q[$];
  flight_t flight_head;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q.delete();
    end else begin
      if (accept && flight_q.size() != 0) void'(flight_q.pop_front());
      if (issue_i) begin
        flight_q.push_back('{index: job_token_i.tag.index, generation: job_token_i.generation,
                           last: job_token_i.last});
      end
    end
  end

  assign flight_head = (flight_q.size() != 0) ? flight_q[0] : '0;

  token_from_tick :
  assert property (@(posedge clk) disable iff (!rst_ni) token_valid_o |-> flight_q.size() != 0)
  else $error("token without an issued tick");

  token_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
    token_valid_o |-> token_o.tag.index == flight_head.index &&
        token_o.generation == flight_head.generation && token_o.last == flight_head.last)
  else $error("token index %0d, issued %0d", token_o.tag.index, flight_head.index);

  // the walks hold no context in reset
  assert property (@(posedge clk) !rst_ni |-> !tick_valid_i && !proj_valid_i);

endmodule

bind btm_token_gen btm_token_gen_chk #(
    .SlotW(SlotW)
) u_btm_token_gen_chk (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .token_valid_o   (token_valid_o),
    .token_o         (token_o),
    .token_ready_i   (token_ready_i),
    .overrun_o       (overrun_o),
    .issue_i         (issue),
    .tick_last_i     (tick_last),
    .tick_capture_i  (tick_capture),
    .tick_has_ticks_i(tick_has_ticks),
    .read_ticks_i    (read_ticks),
    .tick_valid_i    (tick_valid_q),
    .proj_valid_i    (proj_valid_q),
    .proj_ptr_i      (proj_ptr_q),
    .head_i          (head),
    .count_i         (count),
    .push_write_i    (u_fifo.write),
    .push_slot_i     (u_fifo.tail_q[SlotW-1:0]),
    .push_run_i      (ctx_i.run),
    .push_ticks_i    (ctx_i.base_ticks >> cfg_gen_i[ctx_i.generation].rate),
    .pop_i           (fifo_pop),
    .job_token_i     (job_token)
);
