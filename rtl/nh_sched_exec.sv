// Result booking, variable-latency slot grant and wakeup of one execution port
//
// A fixed-latency uop selected in cycle S books result cycle S+L and wakes
// its dependents in cycle S+L-1. A pending slot request is granted the next
// cycle when nothing is booked, and the grant blocks a latency-1 select in
// the cycle it is decided. Every wakeup leaves one cycle ahead of its result,
// so one bus per port is enough. The latency-1 wakeup itself is sent by the
// half that selects, and this unit sends the delayed and granted ones.
module nh_sched_exec
  import nh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Uop selected on this port in this cycle
    input logic      select_valid_i,
    input lat_e      select_lat_i,
    input preg_ref_t select_dst_i,
    input shadow_t   select_shadow_i,
    input thread_t   select_thread_i,
    input br_mask_t  select_mask_i,

    // Latencies that may be selected in this cycle, from registered state,
    // and the late block of latency 1 by a slot grant
    output logic [3:0] lat_ok_o,
    output logic       lat1_block_o,

    input  nh_slot_req_t slot_req_i,
    output logic         slot_gnt_o,

    input shadow_t                       confirm_i,
    input shadow_t                       poison_i,
    input nh_flush_t   [ NumFlushes-1:0] flush_i,
    input nh_resolve_t [NumResolves-1:0] resolve_i,

    output nh_wakeup_t wakeup_o
);

  localparam int unsigned Depth = 3;

  typedef struct packed {
    logic valid;
    preg_ref_t dst;
    shadow_t shadow;
    thread_t thread;
    br_mask_t mask;
  } pending_t;

  // booked_q[k] marks result cycle now+k, for k = 1 to Depth
  logic [Depth:1] booked_q;
  logic [Depth:1] booked_d;
  pending_t [Depth-1:0] pending_q;
  pending_t [Depth-1:0] pending_d;
  logic grant_d;
  logic grant_q;
  logic select_killed;
  logic slot_wait_q;

  // A request is not taken again in the cycle its grant is out
  assign grant_d = slot_req_i.valid && !grant_q && !booked_q[1];
  assign slot_gnt_o = grant_q;

  // A request still waiting from the last cycle holds back new bookings, so
  // a steady stream of multiplies cannot keep every future cycle booked and
  // starve a divide. The request port arrives late, so the hold starts in
  // the request's second cycle.
  always_comb begin
    lat_ok_o = '0;
    lat_ok_o[LAT_1] = !booked_q[1];
    lat_ok_o[LAT_3] = !booked_q[3] && !slot_wait_q;
    lat_ok_o[LAT_4] = !slot_wait_q;
    lat_ok_o[LAT_VAR] = 1'b1;
  end
  assign lat1_block_o = grant_d;

  // Booking shift
  always_comb begin
    booked_d = {1'b0, booked_q[Depth:2]};
    if (select_valid_i && select_lat_i == LAT_3) booked_d[2] = 1'b1;
    if (select_valid_i && select_lat_i == LAT_4) booked_d[3] = 1'b1;
  end

  // Delayed wakeups of latency-3 and latency-4 uops
  assign select_killed = nh_flush_kills(
      select_thread_i, select_mask_i, flush_i
  ) || (|(select_shadow_i & poison_i));

  always_comb begin
    for (int unsigned k = 0; k < Depth; k++) begin
      pending_d[k] = (k + 1 < Depth) ? pending_q[k+1] : '0;
      if (pending_d[k].valid && (nh_flush_kills(
              pending_d[k].thread, pending_d[k].mask, flush_i
          ) || (|(pending_d[k].shadow & poison_i)))) begin
        pending_d[k].valid = 1'b0;
      end
      pending_d[k].shadow = pending_d[k].shadow & ~confirm_i;
      pending_d[k].mask   = nh_mask_resolve(pending_d[k].thread, pending_d[k].mask, resolve_i);
    end
    if (select_valid_i && select_dst_i.valid && !select_killed &&
        (select_lat_i == LAT_3 || select_lat_i == LAT_4)) begin
      pending_d[(select_lat_i==LAT_3)?1 : 2] = '{
          valid: 1'b1,
          dst: select_dst_i,
          shadow: select_shadow_i & ~confirm_i,
          thread: select_thread_i,
          mask: nh_mask_resolve(select_thread_i, select_mask_i, resolve_i)
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      booked_q    <= '0;
      pending_q   <= '0;
      grant_q     <= 1'b0;
      slot_wait_q <= 1'b0;
    end else begin
      booked_q    <= booked_d;
      pending_q   <= pending_d;
      grant_q     <= grant_d;
      slot_wait_q <= slot_req_i.valid && !grant_d;
    end
  end

  // Delayed wakeup or slot grant. Fields stay zero unless valid, so the
  // latency-1 wakeup of the half can be merged in with an OR.
  always_comb begin
    wakeup_o = '0;
    if (pending_q[0].valid) begin
      if (!(|(pending_q[0].shadow & poison_i))) begin
        wakeup_o.valid  = 1'b1;
        wakeup_o.dst    = pending_q[0].dst;
        wakeup_o.shadow = pending_q[0].shadow & ~confirm_i;
      end
    end else if (grant_d && slot_req_i.dst.valid) begin
      wakeup_o.valid = 1'b1;
      wakeup_o.dst   = slot_req_i.dst;
    end
  end

`ifndef SYNTHESIS
  // A result never lands on a booked cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_valid_i |-> lat_ok_o[select_lat_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(select_valid_i && select_lat_i == LAT_1 && grant_d));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_wait_q && select_valid_i) |-> select_lat_i inside {LAT_1, LAT_VAR});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(select_valid_i && select_lat_i == LAT_1 && pending_q[0].valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant_d && pending_q[0].valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q[0].valid |-> booked_q[1]);
  // Variable-latency uops never carry a speculative source
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (select_valid_i && select_lat_i == LAT_VAR) |-> (select_shadow_i == '0));
`endif

endmodule
