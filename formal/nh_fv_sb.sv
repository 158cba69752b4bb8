// Formal harness of the store buffer alone: store conservation and drain order
//
// The solver picks two stores of the stream to watch, A and then a younger B,
// and we mark them in their data (1 for A, 2 for B, 0 for every other store),
// so we can follow them to the cache store port without looking inside the
// SB. Because the pair is arbitrary, a property shown for it holds for every
// pair. Once both have performed, a new pair may be picked. A spec-level model of the region flag and drain policy tells us
// whether each watched store entered as a sync or a region store.
module nh_fv_sb
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgProof
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus, shaped below into what the contract allows
    input logic                                        enq_valid_i,
    input thread_t                                     enq_thread_i,
    input logic                                        enq_dword_i,
    input logic          [            1:0]             enq_mask_i,
    input logic          [CommitWidth-1:0]             commit_valid_i,
    input thread_t       [CommitWidth-1:0]             commit_thread_i,
    input op_e           [CommitWidth-1:0]             commit_op_i,
    input logic          [CommitWidth-1:0]             commit_begin_i,
    input logic          [ NumFlushes-1:0]             flush_valid_i,
    input thread_t       [ NumFlushes-1:0]             flush_thread_i,
    input flush_kind_e   [ NumFlushes-1:0]             flush_kind_i,
    input flush_reason_e [ NumFlushes-1:0]             flush_reason_i,
    input logic          [Cfg.threads-1:0]             restart_i,
    input logic          [Cfg.threads-1:0]             release_i,
    input drain_e        [Cfg.threads-1:0]             drain_i,
    input logic          [Cfg.threads-1:0][SbIdxW-1:0] cap_i,
    input cache_status_e                               st_status_i,
    input logic                                        done_valid_i,
    input sb_idx_t                                     done_slot_i,
    input logic                                        watch_a_i,
    input logic                                        watch_b_i,
    input logic                                        rearm_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned Slots = Cfg.sb_entries;
  localparam int unsigned SlotW = $clog2(Slots);

  typedef enum logic [1:0] {
    W_IDLE,
    W_QUEUED,
    W_IN_CACHE,
    W_DONE
  } watch_e;

  typedef struct packed {
    watch_e state;
    thread_t thread;
    logic dword;
    logic [1:0] mask;
    logic sync;
    logic [SlotW-1:0] slot;
  } watch_t;

  // Byte masks are drawn from four patterns that cover disjoint, partial and
  // full overlap, to keep the state space small.
  function automatic byte_mask_t mask_of(logic [1:0] code);
    case (code)
      2'd0: return 8'h0F;
      2'd1: return 8'hF0;
      2'd2: return 8'h3C;
      default: return 8'hFF;
    endcase
  endfunction

  // Unit under test
  nh_live_t live;
  nh_sb_enq_t sb_enq;
  nh_commit_t [CommitWidth-1:0] commit;
  nh_flush_t [NumFlushes-1:0] flush;
  logic [Threads-1:0] restart;
  logic [Threads-1:0] release_req;
  nh_fwd_req_t [NumLoadPipes-1:0] fwd_req;
  nh_st_rsp_t st_rsp;
  nh_st_done_t st_done;

  logic [Threads-1:0] can_accept;
  logic [Threads-1:0] drained;
  logic [Threads-1:0] empty;
  nh_fwd_rsp_t [NumLoadPipes-1:0] fwd_rsp;
  nh_st_req_t st_req;
  nh_sb_perform_t perform;

  nh_sb #(
      .Cfg(Cfg)
  ) u_sb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .live_i      (live),
      .restart_i   (restart),
      .release_i   (release_req),
      .sb_enq_i    (sb_enq),
      .commit_i    (commit),
      .flush_i     (flush),
      .atomic_wr_i ('0),
      .can_accept_o(can_accept),
      .drained_o   (drained),
      .empty_o     (empty),
      .fwd_req_i   (fwd_req),
      .fwd_rsp_o   (fwd_rsp),
      .st_req_o    (st_req),
      .st_rsp_i    (st_rsp),
      .st_done_i   (st_done),
      .perform_o   (perform)
  );

  // Harness state
  watch_t watch_a_q;
  watch_t watch_b_q;
  logic [Slots-1:0] miss_valid_q;
  logic [Threads-1:0] flag_q;
  drain_e [Threads-1:0] policy_q;

  // Environment, as the contract states it:
  // - live configuration of two active threads, SB caps in [1, Slots]
  // - a store is enqueued only when can_accept_o of its thread is high, and
  //   never for a thread being released or restarted
  // - at most one marker per cycle and it is the last slot used
  // - FENCE, AMO, LR and SC commit only when their thread's SB is drained
  // - release only for a drained thread, restart only for an empty one
  // - the cache reports done exactly once per miss, by slot
  // Stores use two doublewords and four byte-mask patterns.
  logic watch_a_now;
  logic watch_b_now;

  always_comb begin
    live = '0;
    live.smt_mode = SMT2;
    live.active = MaxThreads'((1 << Threads) - 1);
    for (int unsigned t = 0; t < Threads; t++) begin
      live.drain[t]  = drain_i[t] == 2'd3 ? DRAIN_STRICT : drain_i[t];
      live.cap_sb[t] = cap_i[t] == '0 || 32'(cap_i[t]) > Slots ? cap_t'(Slots) : cap_t'(cap_i[t]);
    end

    for (int unsigned t = 0; t < Threads; t++) begin
      release_req[t] = release_i[t] && drained[t];
      restart[t] = restart_i[t] && empty[t] && !release_req[t];
    end

    sb_enq = '0;
    sb_enq.thread = enq_thread_i & thread_t'(Threads - 1);
    sb_enq.valid = enq_valid_i && can_accept[sb_enq.thread[0]] &&
        !release_req[sb_enq.thread[0]] && !restart[sb_enq.thread[0]];
    sb_enq.paddr = paddr_t'({enq_dword_i, 3'b000});
    sb_enq.mask = mask_of(enq_mask_i);
    watch_a_now = sb_enq.valid && watch_a_i && watch_a_q.state == W_IDLE;
    watch_b_now = sb_enq.valid && watch_b_i && !watch_a_now && watch_a_q.state != W_IDLE &&
        watch_b_q.state == W_IDLE;
    sb_enq.data = xdata_t'({watch_b_now, watch_a_now});

    commit = '0;
    for (int unsigned c = 0; c < CommitWidth; c++) begin
      logic marker_before;
      marker_before = 1'b0;
      for (int unsigned k = 0; k < c; k++) begin
        if (commit[k].valid && commit[k].op == OP_MARKER) marker_before = 1'b1;
      end
      commit[c].thread = commit_thread_i[c] & thread_t'(Threads - 1);
      commit[c].op = commit_op_i[c];
      commit[c].marker_begin = commit_begin_i[c];
      commit[c].valid = commit_valid_i[c] && !marker_before;
      if (commit_op_i[c] inside {OP_FENCE, OP_AMO, OP_LR, OP_SC} && !drained[commit[c].thread[0]]) begin
        commit[c].valid = 1'b0;
      end
    end

    flush = '0;
    for (int unsigned f = 0; f < NumFlushes; f++) begin
      flush[f].valid  = flush_valid_i[f];
      flush[f].thread = flush_thread_i[f] & thread_t'(Threads - 1);
      flush[f].kind   = flush_kind_i[f];
      flush[f].reason = flush_reason_i[f];
    end
    if (flush[0].valid && flush[1].valid && flush[0].thread == flush[1].thread) begin
      flush[1].valid = 1'b0;
    end

    fwd_req = '0;
    st_rsp.status = st_status_i == 2'd3 ? CACHE_RETRY : st_status_i;
    st_done.valid = done_valid_i && 32'(done_slot_i) < Slots && miss_valid_q[done_slot_i[SlotW-1:0]];
    st_done.slot = done_slot_i;
  end

  // Spec model of the region flag and drain policy
  logic [Threads-1:0] serial_now;
  logic [Threads-1:0] begin_now;
  logic [Threads-1:0] end_now;
  logic [Threads-1:0] trap_now;
  logic [Threads-1:0] boundary;
  logic enq_sync;

  always_comb begin
    serial_now = '0;
    begin_now = '0;
    end_now = '0;
    trap_now = '0;
    for (int unsigned c = 0; c < CommitWidth; c++) begin
      if (commit[c].valid) begin
        if (commit[c].op inside {OP_FENCE, OP_AMO, OP_LR, OP_SC})
          serial_now[commit[c].thread[0]] = 1'b1;
        if (commit[c].op == OP_MARKER && commit[c].marker_begin)
          begin_now[commit[c].thread[0]] = 1'b1;
        if (commit[c].op == OP_MARKER && !commit[c].marker_begin)
          end_now[commit[c].thread[0]] = 1'b1;
      end
    end
    for (int unsigned f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid && flush[f].kind == FLUSH_THREAD && flush[f].reason == REASON_EXCEPTION) begin
        trap_now[flush[f].thread[0]] = 1'b1;
      end
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      boundary[t] = end_now[t] || serial_now[t] || trap_now[t] || restart[t];
    end

    // A store committed with a fence of the same cycle is taken as younger
    // than the fence, which only makes it stricter.
    enq_sync = !flag_q[sb_enq.thread[0]] || policy_q[sb_enq.thread[0]] == DRAIN_STRICT ||
        serial_now[sb_enq.thread[0]];
  end

  // Store port events
  logic send_a;
  logic send_b;
  logic send_hit;
  logic send_miss;
  logic done_a;
  logic done_b;

  assign send_a = st_req.valid && st_req.data == xdata_t'(1);
  assign send_b = st_req.valid && st_req.data == xdata_t'(2);
  assign send_hit = st_req.valid && st_rsp.status == CACHE_HIT;
  assign send_miss = st_req.valid && st_rsp.status == CACHE_MISS;
  assign done_a = st_done.valid && watch_a_q.state == W_IN_CACHE &&
      st_done.slot[SlotW-1:0] == watch_a_q.slot;
  assign done_b = st_done.valid && watch_b_q.state == W_IN_CACHE &&
      st_done.slot[SlotW-1:0] == watch_b_q.slot;

  function automatic watch_t watch_next(watch_t watch, logic enter, logic send, logic done);
    watch_t next;
    next = watch;
    if (enter) begin
      next.state  = W_QUEUED;
      next.thread = sb_enq.thread;
      next.dword  = enq_dword_i;
      next.mask   = enq_mask_i;
      next.sync   = enq_sync;
    end
    if (send && send_hit) next.state = W_DONE;
    if (send && send_miss) begin
      next.state = W_IN_CACHE;
      next.slot  = st_req.slot[SlotW-1:0];
    end
    if (done) next.state = W_DONE;
    return next;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_a_q <= '0;
      watch_b_q <= '0;
      miss_valid_q <= '0;
      flag_q <= '0;
      for (int unsigned t = 0; t < Threads; t++) policy_q[t] <= DRAIN_STRICT;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (trap_now[t] || restart[t]) flag_q[t] <= 1'b0;
        else if (begin_now[t]) flag_q[t] <= 1'b1;
        else if (end_now[t] || serial_now[t]) flag_q[t] <= 1'b0;
        if (!flag_q[t] || boundary[t]) policy_q[t] <= live.drain[t];
      end

      watch_a_q <= watch_next(watch_a_q, watch_a_now, send_a, done_a);
      watch_b_q <= watch_next(watch_b_q, watch_b_now, send_b, done_b);

      // A new pair may be picked once both watched stores have performed
      if (rearm_i && !watch_b_now && watch_a_q.state == W_DONE &&
          watch_b_q.state inside {W_IDLE, W_DONE}) begin
        watch_a_q.state <= W_IDLE;
        watch_b_q.state <= W_IDLE;
      end

      if (send_miss && 32'(st_req.slot) < Slots) miss_valid_q[st_req.slot[SlotW-1:0]] <= 1'b1;
      if (st_done.valid) miss_valid_q[st_done.slot[SlotW-1:0]] <= 1'b0;
    end
  end

  // Store conservation: a watched store is sent only while it is queued (not
  // before its enqueue, not while the cache holds its miss, not after it has
  // performed), with the thread, address and mask it entered with, and on a
  // slot with no miss outstanding. Nothing is sent that was never enqueued,
  // and a thread that reports its SB drained or empty has no watched store
  // left to perform.
  function automatic logic watch_ok(watch_t watch, logic send);
    logic ok;
    ok = 1'b1;
    if (send) begin
      if (watch.state != W_QUEUED) ok = 1'b0;
      if (st_req.thread != watch.thread) ok = 1'b0;
      if (st_req.paddr != paddr_t'({watch.dword, 3'b000})) ok = 1'b0;
      if (st_req.mask != mask_of(watch.mask)) ok = 1'b0;
    end
    if (watch.state inside {W_QUEUED, W_IN_CACHE} && 32'(watch.thread) < Threads &&
        (drained[watch.thread[0]] || empty[watch.thread[0]])) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  logic conservation_ok;
  always_comb begin
    conservation_ok = watch_ok(watch_a_q, send_a) && watch_ok(watch_b_q, send_b);
    if (st_req.valid) begin
      if (st_req.data > xdata_t'(2)) conservation_ok = 1'b0;
      if (32'(st_req.slot) >= Slots || miss_valid_q[st_req.slot[SlotW-1:0]]) conservation_ok = 1'b0;
    end
  end

  // Drain order: B is younger than A, so when B is sent of the same thread
  // while A has not performed, neither may be sync and their bytes may not
  // overlap.
  logic order_ok;
  always_comb begin
    order_ok = 1'b1;
    if (send_b && watch_a_q.state inside {W_QUEUED, W_IN_CACHE} &&
        watch_a_q.thread == watch_b_q.thread) begin
      if (watch_a_q.sync || watch_b_q.sync) order_ok = 1'b0;
      if (watch_a_q.dword == watch_b_q.dword && |(mask_of(
              watch_a_q.mask
          ) & mask_of(
              watch_b_q.mask
          ))) begin
        order_ok = 1'b0;
      end
    end
  end

  // Strengthening invariants for the induction. Each holds in every
  // reachable state and is proved with the property. They tie each watched
  // store to exactly one SB slot that carries its mark and its fields, keep
  // the cache's view of misses equal to the SB's, keep our region and policy
  // model equal to the SB's, and make the age order a strict order within
  // each thread, so a send is always a single slot.
  logic [Slots-1:0] live_a;
  logic [Slots-1:0] live_b;
  logic [Slots-1:0] open_slot;

  function automatic logic fields_ok(int unsigned slot, watch_t watch);
    return u_sb.slot_thread_q[slot] == watch.thread &&
        u_sb.slot_dword_q[slot] == (PaddrW - 3)'(watch.dword) &&
        u_sb.slot_mask_q[slot] == mask_of(watch.mask) && u_sb.slot_region_q[slot] == !watch.sync;
  endfunction

  function automatic logic watch_slots_ok(watch_t watch, logic [Slots-1:0] marked);
    logic ok;
    ok = $countones(marked) <= 1;
    for (int unsigned i = 0; i < Slots; i++) begin
      if (marked[i] && !fields_ok(i, watch)) ok = 1'b0;
      if (marked[i] && u_sb.slot_miss_q[i] && !(watch.state == W_IN_CACHE && watch.slot == SlotW'(i))) begin
        ok = 1'b0;
      end
      if (marked[i] && !u_sb.slot_miss_q[i] && watch.state != W_QUEUED) ok = 1'b0;
    end
    if (watch.state inside {W_QUEUED, W_IN_CACHE} && marked == '0) ok = 1'b0;
    return ok;
  endfunction

  logic inv_ok;
  always_comb begin
    inv_ok = 1'b1;
    for (int unsigned i = 0; i < Slots; i++) begin
      open_slot[i] = u_sb.slot_valid_q[i] && !u_sb.slot_performed_q[i] && !u_sb.slot_done_held_q[i];
      live_a[i] = open_slot[i] && u_sb.slot_data_q[i] == xdata_t'(1);
      live_b[i] = open_slot[i] && u_sb.slot_data_q[i] == xdata_t'(2);
    end

    // Watched stores and their slots
    if (!watch_slots_ok(watch_a_q, live_a) || !watch_slots_ok(watch_b_q, live_b)) inv_ok = 1'b0;
    if (watch_b_q.state != W_IDLE && watch_a_q.state == W_IDLE) inv_ok = 1'b0;

    for (int unsigned i = 0; i < Slots; i++) begin
      if (u_sb.slot_valid_q[i] && u_sb.slot_data_q[i] > xdata_t'(2)) inv_ok = 1'b0;
      if (u_sb.slot_valid_q[i] && 32'(u_sb.slot_thread_q[i]) >= Threads) inv_ok = 1'b0;

      // Misses held by the cache
      if (miss_valid_q[i] != (open_slot[i] && u_sb.slot_miss_q[i])) inv_ok = 1'b0;
      if (u_sb.slot_done_held_q[i] && !(u_sb.slot_valid_q[i] && u_sb.slot_performed_q[i] &&
                                        !u_sb.slot_miss_q[i])) begin
        inv_ok = 1'b0;
      end

      // Request in flight names one waiting slot and carries its fields
      if (u_sb.request_vec_q[i] != (u_sb.request_q.valid && 32'(u_sb.request_q.slot) == i)) begin
        inv_ok = 1'b0;
      end
      if (u_sb.request_vec_q[i]) begin
        if (!open_slot[i] || u_sb.slot_miss_q[i] || (u_sb.block_q[i] & u_sb.unperformed) != '0) begin
          inv_ok = 1'b0;
        end
        if (u_sb.request_q.thread != u_sb.slot_thread_q[i] ||
            u_sb.request_q.paddr != {u_sb.slot_dword_q[i], 3'b000} ||
            u_sb.request_q.mask != u_sb.slot_mask_q[i] || u_sb.request_q.data != u_sb.slot_data_q[i]) begin
          inv_ok = 1'b0;
        end
      end

      // Age order, and the blocking of B by an older unperformed A
      for (int unsigned j = 0; j < Slots; j++) begin
        if (u_sb.slot_valid_q[i] && u_sb.older_q[i][j] && !(u_sb.slot_valid_q[j] &&
                                                            u_sb.slot_thread_q[i] == u_sb.slot_thread_q[j])) begin
          inv_ok = 1'b0;
        end
        if (u_sb.slot_valid_q[i] && u_sb.slot_valid_q[j]) begin
          if (u_sb.slot_thread_q[i] == u_sb.slot_thread_q[j] &&
              u_sb.older_q[i][j] == (i == j || u_sb.older_q[j][i])) begin
            inv_ok = 1'b0;
          end
        end
        if (live_a[i] && live_b[j] && u_sb.slot_thread_q[i] == u_sb.slot_thread_q[j]) begin
          if (!u_sb.older_q[j][i]) inv_ok = 1'b0;
          if (u_sb.block_q[j][i] != (watch_a_q.sync || watch_b_q.sync ||
                                     (watch_a_q.dword == watch_b_q.dword &&
                                      |(mask_of(
                  watch_a_q.mask
              ) & mask_of(
                  watch_b_q.mask
              ))))) begin
            inv_ok = 1'b0;
          end
        end
      end
    end

    if (u_sb.request_q.valid && u_sb.request_vec_q == '0) inv_ok = 1'b0;

    // At most one held report, and no request beside it
    if ($countones(u_sb.slot_done_held_q) > 1) inv_ok = 1'b0;
    if (u_sb.slot_done_held_q != '0 && u_sb.request_q.valid) inv_ok = 1'b0;

    // Room and drain summaries that the SB holds in flops
    if (u_sb.any_free_q != |u_sb.free_slots || u_sb.any_evict_q != |u_sb.evictable) inv_ok = 1'b0;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (u_sb.own_evict_q[t] != |(u_sb.evictable & u_sb.thread_slots[t])) inv_ok = 1'b0;
      if (u_sb.drained_q[t] != !(|(u_sb.thread_slots[t] & ~u_sb.slot_performed_q))) inv_ok = 1'b0;
    end

    // Region flag and drain policy model
    for (int unsigned t = 0; t < Threads; t++) begin
      if (flag_q[t] != u_sb.region_flag_q[t]) inv_ok = 1'b0;
      if (policy_q[t] != u_sb.drain_q[t]) inv_ok = 1'b0;
      if (policy_q[t] == 2'd3) inv_ok = 1'b0;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assert (inv_ok);
`ifdef CHECK_STORE_CONSERVATION
      assert (conservation_ok);
`endif
`ifdef CHECK_SB_ORDER
      assert (order_ok);
`endif
    end
  end
`else
  a_store_conservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) conservation_ok);

  a_sb_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);

  a_sb_invariants :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ok);
`endif

endmodule
