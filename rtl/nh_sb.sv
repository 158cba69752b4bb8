// Region-relaxed committed store buffer
//
// Committed stores enter any free slot of one shared pool and leave in program
// order per thread, which a slot-by-slot age matrix tracks. At entry a store
// copies its thread's committed region flag into a mode bit, and we also record
// which older entries of its thread must perform first: all of them for a sync
// store, only the sync and byte-overlapping ones for a region store. Under
// REGION_RETAIN a performed region entry stays as a forwarding source until a
// committing store needs its slot, the region ends, the thread is released or
// an AMO or SC of the thread writes the cache.
// The cache request leaves from a register: we choose it a cycle ahead, and the
// answer to the request in flight only selects among picks made ready for it.
module nh_sb
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type st_req_t = nh_st_req_t,
    parameter type st_rsp_t = nh_st_rsp_t
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the SB caps and drain policies of live_i are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_live_t                   live_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [Cfg.threads-1:0] restart_i,
    input logic     [Cfg.threads-1:0] release_i,

    input nh_sb_enq_t                      sb_enq_i,
    input nh_commit_t    [CommitWidth-1:0] commit_i,
    input nh_flush_t     [ NumFlushes-1:0] flush_i,
    // Only the thread of an atomic write is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_atomic_wr_t                   atomic_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [Cfg.threads-1:0] can_accept_o,
    output logic [Cfg.threads-1:0] drained_o,
    output logic [Cfg.threads-1:0] empty_o,

    input  nh_fwd_req_t [NumLoadPipes-1:0] fwd_req_i,
    output nh_fwd_rsp_t [NumLoadPipes-1:0] fwd_rsp_o,

    // Cache store port
    output st_req_t        st_req_o,
    input  st_rsp_t        st_rsp_i,
    input  nh_st_done_t    st_done_i,
    output nh_sb_perform_t perform_o
);

  localparam int unsigned Slots = Cfg.sb_entries;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned DwordW = PaddrW - 3;
  localparam int unsigned CountW = SbIdxW + 1;

  localparam int unsigned ThreadSelW = Threads > 1 ? $clog2(Threads) : 1;
  localparam int unsigned SlotSelW = $clog2(Slots);

  typedef logic [Slots-1:0] slot_vec_t;
  typedef logic [DwordW-1:0] dword_t;
  typedef logic [CountW-1:0] count_t;

  function automatic count_t slot_count(logic [Cfg.sb_entries-1:0] slots);
    count_t total;
    total = '0;
    for (int unsigned i = 0; i < Cfg.sb_entries; i++) total = total + count_t'(slots[i]);
    return total;
  endfunction

  // Slot state
  slot_vec_t slot_valid_q;
  slot_vec_t slot_region_q;
  slot_vec_t slot_retain_q;
  slot_vec_t slot_performed_q;
  slot_vec_t slot_miss_q;
  slot_vec_t slot_done_held_q;
  slot_vec_t slot_stale_q;
  thread_t [Slots-1:0] slot_thread_q;
  dword_t [Slots-1:0] slot_dword_q;
  byte_mask_t [Slots-1:0] slot_mask_q;
  xdata_t [Slots-1:0] slot_data_q;

  // Row i holds the valid older entries of the same thread (older_q) and the older
  // entries that must perform before slot i may be sent (block_q).
  slot_vec_t [Slots-1:0] older_q;
  slot_vec_t [Slots-1:0] block_q;

  // Thread state
  logic [Threads-1:0] region_flag_q;
  drain_e [Threads-1:0] drain_q;
  count_t [Threads-1:0] count_q;
  thread_t rr_q;
  nh_sb_perform_t perform_q;
  nh_fwd_rsp_t [NumLoadPipes-1:0] fwd_rsp_q;

  function automatic logic drain_is_region(drain_e policy);
    return policy == DRAIN_REGION || policy == DRAIN_REGION_RETAIN;
  endfunction

  // Index the thread and slot arrays, which may be narrower than the fields.
  // At reduced sizes the upper bits are always zero (see the range checks).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ThreadSelW-1:0] tsel(thread_t thread);
    return thread[ThreadSelW-1:0];
  endfunction

  function automatic logic [SlotSelW-1:0] ssel(sb_idx_t slot);
    return slot[SlotSelW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic sb_idx_t slot_index(slot_vec_t onehot);
    sb_idx_t index;
    index = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      if (onehot[i]) index = index | sb_idx_t'(i);
    end
    return index;
  endfunction

  // One OR per bit rather than an add, to keep a ripple carry chain out of
  // the slot picks
  function automatic slot_vec_t lowest_set(slot_vec_t vector);
    slot_vec_t lowest;
    for (int unsigned i = 0; i < Slots; i++) begin
      lowest[i] = vector[i] && !(|(vector & ((slot_vec_t'(1) << i) - slot_vec_t'(1))));
    end
    return lowest;
  endfunction

  function automatic slot_vec_t oldest_of(slot_vec_t candidates, slot_vec_t [Slots-1:0] older);
    slot_vec_t oldest;
    for (int unsigned i = 0; i < Slots; i++) begin
      oldest[i] = candidates[i] && !(|(older[i] & candidates));
    end
    return oldest;
  endfunction

  // Per-slot views
  slot_vec_t [Threads-1:0] thread_slots;
  slot_vec_t head;
  slot_vec_t unperformed;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned i = 0; i < Slots; i++) begin
        thread_slots[t][i] = slot_valid_q[i] && slot_thread_q[i] == thread_t'(t);
      end
    end

    unperformed = slot_valid_q & ~slot_performed_q;
    for (int unsigned i = 0; i < Slots; i++) begin
      head[i] = slot_valid_q[i] && !(|older_q[i]);
    end
  end

  // Region flag and drain policy
  logic   [Threads-1:0] begin_now;
  logic   [Threads-1:0] end_marker_now;
  logic   [Threads-1:0] serial_now;
  logic   [Threads-1:0] trap_now;
  logic   [Threads-1:0] atomic_now;
  logic   [Threads-1:0] region_end;
  logic   [Threads-1:0] retain_clear;
  logic   [Threads-1:0] region_flag_d;
  drain_e [Threads-1:0] drain_d;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      begin_now[t] = 1'b0;
      end_marker_now[t] = 1'b0;
      serial_now[t] = 1'b0;
      trap_now[t] = 1'b0;
      for (int unsigned c = 0; c < CommitWidth; c++) begin
        if (commit_i[c].valid && commit_i[c].thread == thread_t'(t)) begin
          if (commit_i[c].op == OP_MARKER) begin
            begin_now[t] = begin_now[t] | commit_i[c].marker_begin;
            end_marker_now[t] = end_marker_now[t] | !commit_i[c].marker_begin;
          end
          if (commit_i[c].op inside {OP_FENCE, OP_AMO, OP_LR, OP_SC}) serial_now[t] = 1'b1;
        end
      end
      for (int unsigned f = 0; f < NumFlushes; f++) begin
        if (flush_i[f].valid && flush_i[f].thread == thread_t'(t) &&
            flush_i[f].kind == FLUSH_THREAD && flush_i[f].reason == REASON_EXCEPTION) begin
          trap_now[t] = 1'b1;
        end
      end

      // The atomic write comes before the AMO or SC commits and ends the
      // region. Its thread's entries lose their retain bits at the write.
      atomic_now[t]   = atomic_wr_i.valid && atomic_wr_i.thread == thread_t'(t);
      region_end[t]   = end_marker_now[t] || serial_now[t] || trap_now[t] || restart_i[t];
      retain_clear[t] = region_end[t] || release_i[t] || atomic_now[t];

      if (trap_now[t] || restart_i[t]) region_flag_d[t] = 1'b0;
      else if (begin_now[t]) region_flag_d[t] = 1'b1;
      else if (end_marker_now[t] || serial_now[t]) region_flag_d[t] = 1'b0;
      else region_flag_d[t] = region_flag_q[t];

      // The pending policy is taken only outside a region or as one ends
      if (!region_flag_q[t] || region_end[t]) drain_d[t] = live_i.drain[t];
      else drain_d[t] = drain_q[t];
    end
  end

  // Entry and eviction
  thread_t enq_thread;
  slot_vec_t free_slots;
  slot_vec_t evictable;
  slot_vec_t plain_done;
  slot_vec_t natural_leave;
  slot_vec_t free_pick;
  slot_vec_t any_evict_pick;
  slot_vec_t [Threads-1:0] target;
  logic [Threads-1:0] target_evicts;
  slot_vec_t [Threads-1:0] target_older;
  logic [Threads-1:0] target_region;
  logic [Threads-1:0] target_retain;
  thread_t [Threads-1:0] target_owner;
  count_t [Threads-1:0] count_kept;
  count_t [Threads-1:0] count_up;
  count_t [Threads-1:0] count_down;
  logic enq_take;
  logic enq_evicts;
  logic enq_region;
  logic enq_retain;
  slot_vec_t alloc_vec;
  slot_vec_t evict_vec;
  slot_vec_t leave_vec;
  slot_vec_t enq_older;
  slot_vec_t enq_block;

  assign enq_thread = sb_enq_i.thread;
  assign free_slots = ~slot_valid_q;
  assign evictable  = head & slot_performed_q & slot_retain_q;

  // A performed entry that is not retained leaves together with every older
  // entry of its thread that leaves, all in one cycle. Held back even one
  // cycle, it could still forward data that another core has since replaced.
  assign plain_done = slot_valid_q & slot_performed_q & ~slot_retain_q;
  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      natural_leave[i] = plain_done[i] && !(|(older_q[i] & ~plain_done));
    end
  end

  // Everything a store of each thread would need on entry is prepared from
  // the slot state alone. The store arrives late in the cycle behind the
  // commit pick, so it only selects its thread's row here.
  assign free_pick = lowest_set(free_slots);
  assign any_evict_pick = lowest_set(evictable);

  // Whether any slot is free or releasable, and each thread's releasable
  // head, come from flops that hold them for this cycle (see below). The
  // commit pick waits on can_accept_o.
  logic any_free_q;
  logic any_evict_q;
  logic [Threads-1:0] own_evict_q;
  logic [Threads-1:0] drained_q;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      logic under_cap;
      slot_vec_t own_evict;
      under_cap = cap_t'(count_q[t]) < live_i.cap_sb[t];
      own_evict = evictable & thread_slots[t];
      can_accept_o[t] = (under_cap && (any_free_q || any_evict_q)) || own_evict_q[t];
      drained_o[t] = drained_q[t];
      empty_o[t] = !(|thread_slots[t]);

      if (under_cap && any_free_q) begin
        target[t] = free_pick;
        target_evicts[t] = 1'b0;
      end else if (own_evict_q[t]) begin
        target[t] = own_evict;
        target_evicts[t] = 1'b1;
      end else begin
        target[t] = any_evict_pick;
        target_evicts[t] = 1'b1;
      end
      target_older[t] = slot_valid_q & ~natural_leave & thread_slots[t] & ~target[t];
      target_owner[t] = own_evict_q[t] ? thread_t'(t) :
          slot_thread_q[ssel(slot_index(any_evict_pick))];
      count_kept[t] = count_q[t] - slot_count(natural_leave & thread_slots[t]);
      count_up[t] = count_kept[t] + count_t'(1);
      count_down[t] = count_kept[t] - count_t'(1);

      // A store committed behind a fence or atomic of the same cycle has left
      // the region, so we enter it as sync.
      target_region[t] = region_flag_q[t] && !serial_now[t] && drain_is_region(drain_q[t]);
      target_retain[t] = target_region[t] && drain_q[t] == DRAIN_REGION_RETAIN && !retain_clear[t];
    end
  end

  always_comb begin
    enq_take   = sb_enq_i.valid && can_accept_o[tsel(enq_thread)];
    enq_evicts = enq_take && target_evicts[tsel(enq_thread)];
    alloc_vec  = enq_take ? target[tsel(enq_thread)] : '0;
    evict_vec  = enq_evicts ? target[tsel(enq_thread)] : '0;
    leave_vec  = natural_leave | evict_vec;

    enq_region = target_region[tsel(enq_thread)];
    enq_retain = target_retain[tsel(enq_thread)];
    enq_older  = target_older[tsel(enq_thread)];
    for (int unsigned j = 0; j < Slots; j++) begin
      logic overlap;
      overlap = slot_dword_q[j] == sb_enq_i.paddr[PaddrW-1:3] && |(slot_mask_q[j] & sb_enq_i.mask);
      enq_block[j] = enq_older[j] && (!enq_region || !slot_region_q[j] || overlap);
    end
  end

  // Store port
  st_req_t request_q;
  slot_vec_t request_vec_q;
  logic request_hit;
  logic request_miss;
  slot_vec_t wait_blocked;
  slot_vec_t behind_request;
  slot_vec_t ready_if_hit;
  slot_vec_t ready_if_wait;
  slot_vec_t oldest_if_hit;
  slot_vec_t oldest_if_miss;
  slot_vec_t oldest_if_wait;
  logic [Threads-1:0] other_ready;
  logic other_any;
  thread_t other_thread;
  slot_vec_t other_pick;
  slot_vec_t own_slots;

  assign request_hit  = request_q.valid && st_rsp_i.status == CACHE_HIT;
  assign request_miss = request_q.valid && st_rsp_i.status == CACHE_MISS;
  assign st_req_o     = request_q;

  // Picks from the slot state. Whether the request in flight performs is
  // only known late, so readiness is worked out both ways.
  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      wait_blocked[i]   = |(block_q[i] & unperformed & ~request_vec_q);
      behind_request[i] = |(block_q[i] & request_vec_q);
      ready_if_hit[i]   = unperformed[i] && !slot_miss_q[i] && !wait_blocked[i];
      ready_if_wait[i]  = ready_if_hit[i] && !behind_request[i];
    end
    oldest_if_hit  = oldest_of(ready_if_hit & ~request_vec_q, older_q);
    oldest_if_miss = oldest_of(ready_if_wait & ~request_vec_q, older_q);
    oldest_if_wait = oldest_of(ready_if_wait, older_q);

    // Round robin from rr_q, which names the thread after the request in
    // flight. That thread comes last, so the other threads never wait on the
    // answer.
    for (int unsigned t = 0; t < Threads; t++) begin
      other_ready[t] = |(ready_if_wait & thread_slots[t]) &&
          !(request_q.valid && request_q.thread == thread_t'(t));
    end
    other_any = 1'b0;
    other_thread = rr_q;
    for (int unsigned k = Threads; k > 0; k--) begin
      thread_t candidate;
      candidate = (rr_q + thread_t'(k - 1)) & thread_t'(Threads - 1);
      if (other_ready[tsel(candidate)]) begin
        other_any = 1'b1;
        other_thread = candidate;
      end
    end
    other_pick = oldest_if_wait & thread_slots[tsel(other_thread)];
    own_slots  = request_q.valid ? thread_slots[tsel(request_q.thread)] : '0;
  end

  // Perform reports, one per cycle
  slot_vec_t hit_vec;
  slot_vec_t miss_vec;
  slot_vec_t done_vec;
  slot_vec_t report_vec;
  slot_vec_t done_held_d;
  sb_idx_t   report_slot;
  logic      hold_report;

  always_comb begin
    hit_vec  = request_hit ? request_vec_q : '0;
    miss_vec = request_miss ? request_vec_q : '0;
    done_vec = '0;
    if (st_done_i.valid) done_vec[ssel(st_done_i.slot)] = 1'b1;

    // A done that meets a hit or a held report waits one cycle for its
    // report. Its slot still counts as performed at once.
    if (|hit_vec) begin
      report_vec  = hit_vec;
      done_held_d = done_vec;
    end else if (|slot_done_held_q) begin
      report_vec  = slot_done_held_q;
      done_held_d = done_vec;
    end else begin
      report_vec  = done_vec;
      done_held_d = '0;
    end
    report_slot = slot_index(report_vec);
    hold_report = |done_held_d;
  end

  // Next request, selected late by the answer
  slot_vec_t pick_vec;
  slot_vec_t request_vec_d;
  st_req_t   request_d;

  always_comb begin
    if (other_any) pick_vec = other_pick;
    else if (request_hit) pick_vec = oldest_if_hit & own_slots;
    else if (request_miss) pick_vec = oldest_if_miss & own_slots;
    else pick_vec = oldest_if_wait & own_slots;

    // No request goes out in a cycle that reports a held done, so that no
    // hit can meet it. The pick is simply made again.
    request_vec_d = hold_report ? '0 : pick_vec;

    request_d = '0;
    request_d.valid = |request_vec_d;
    request_d.slot = slot_index(pick_vec);
    for (int unsigned i = 0; i < Slots; i++) begin
      if (pick_vec[i]) begin
        request_d.thread = request_d.thread | slot_thread_q[i];
        request_d.paddr  = request_d.paddr | {slot_dword_q[i], 3'b000};
        request_d.mask   = request_d.mask | slot_mask_q[i];
        request_d.data   = request_d.data | slot_data_q[i];
      end
    end
  end

  // Summaries for the next cycle, from the next slot state. The committing
  // store arrives too late to build that state from, so we prepare both
  // outcomes per thread and let the store pick. A released entry is always
  // its thread's head, and a thread with a retained head has no other entry
  // leaving, so a release only hands the head over to the second entry.
  slot_vec_t performed_next;
  slot_vec_t stay_head;
  slot_vec_t second;
  slot_vec_t free_after;
  logic free_two;
  logic [Threads-1:0] own_stay;
  logic [Threads-1:0] own_moved;
  logic [Threads-1:0][Threads-1:0] own_if_store;
  logic [Threads-1:0] free_if_store;
  logic [Threads-1:0] drained_next;
  logic any_free_d;
  logic any_evict_d;
  logic [Threads-1:0] own_evict_d;
  logic [Threads-1:0] drained_d;

  always_comb begin
    performed_next = slot_performed_q | hit_vec | done_vec;
    free_after = free_slots | natural_leave;
    free_two = |(free_after & ~lowest_set(free_after));
    for (int unsigned i = 0; i < Slots; i++) begin
      stay_head[i] = slot_valid_q[i] && !natural_leave[i] && !(|(older_q[i] & ~natural_leave));
      second[i] = slot_valid_q[i] && !head[i] && !(|(older_q[i] & ~head));
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      own_stay[t] = |(stay_head & performed_next & slot_retain_q & thread_slots[t]);
      own_moved[t] = |(second & performed_next & slot_retain_q & thread_slots[t]);
      drained_next[t] = !(|(thread_slots[t] & ~performed_next));
      free_if_store[t] = free_two || (|free_after && target_evicts[t]);
      for (int unsigned u = 0; u < Threads; u++) begin
        own_if_store[t][u] = target_evicts[u] && target_owner[u] == thread_t'(t) ?
            own_moved[t] : own_stay[t];
      end
    end
  end

  // The store is taken here without its room check, which it passed
  // upstream (see a_enq_room), so that only its valid bit and thread reach
  // these flops. The region end also comes from this cycle's commit, so it is
  // applied last.
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      logic own_with_store;
      own_with_store = own_if_store[t][tsel(enq_thread)];
      own_evict_d[t] = (sb_enq_i.valid ? own_with_store : own_stay[t]) && !retain_clear[t];
      drained_d[t]   = drained_next[t] && !(sb_enq_i.valid && enq_thread == thread_t'(t));
    end
    any_evict_d = |own_evict_d;
    any_free_d  = sb_enq_i.valid ? free_if_store[tsel(enq_thread)] : |free_after;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_free_q  <= 1'b1;
      any_evict_q <= 1'b0;
      own_evict_q <= '0;
      drained_q   <= '1;
    end else begin
      any_free_q  <= any_free_d;
      any_evict_q <= any_evict_d;
      own_evict_q <= own_evict_d;
      drained_q   <= drained_d;
    end
  end

  // Forwarding search, pipe cycle 3
  nh_fwd_rsp_t [NumLoadPipes-1:0] fwd_rsp_d;

  always_comb begin
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      slot_vec_t match;
      slot_vec_t youngest;
      slot_vec_t covers;
      for (int unsigned i = 0; i < Slots; i++) begin
        match[i] = fwd_req_i[p].valid && slot_valid_q[i] && !slot_stale_q[i] &&
            slot_thread_q[i] == fwd_req_i[p].thread &&
            slot_dword_q[i] == fwd_req_i[p].paddr[PaddrW-1:3] &&
            |(slot_mask_q[i] & fwd_req_i[p].mask);
        covers[i] = (slot_mask_q[i] & fwd_req_i[p].mask) == fwd_req_i[p].mask;
      end
      for (int unsigned i = 0; i < Slots; i++) begin
        logic younger_match;
        younger_match = 1'b0;
        for (int unsigned j = 0; j < Slots; j++) begin
          younger_match = younger_match | (match[j] & older_q[j][i]);
        end
        youngest[i] = match[i] && !younger_match;
      end

      fwd_rsp_d[p].overlap = |match;
      fwd_rsp_d[p].full = |(youngest & covers);
      fwd_rsp_d[p].performed = !(|(match & ~slot_performed_q));
      fwd_rsp_d[p].data = '0;
      for (int unsigned i = 0; i < Slots; i++) begin
        if (youngest[i]) fwd_rsp_d[p].data = fwd_rsp_d[p].data | slot_data_q[i];
      end

      // An atomic write of the thread in this cycle makes its performed
      // entries stale, a cycle before slot_stale_q marks them. We drop them
      // from the finished answer, which keeps the atomic write off the search.
      // Only an unperformed entry can then still overlap, and the load waits.
      if (atomic_wr_i.valid && atomic_wr_i.thread == fwd_req_i[p].thread) begin
        fwd_rsp_d[p].overlap = !fwd_rsp_d[p].performed;
        fwd_rsp_d[p].full = 1'b0;
      end
    end
  end

  assign fwd_rsp_o = fwd_rsp_q;
  assign perform_o = perform_q;

  // Slot control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_region_q <= '0;
      slot_retain_q <= '0;
      slot_performed_q <= '0;
      slot_miss_q <= '0;
      slot_done_held_q <= '0;
      slot_stale_q <= '0;
      slot_thread_q <= '0;
      older_q <= '0;
      block_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (leave_vec[i]) slot_valid_q[i] <= 1'b0;
        if (retain_clear[tsel(slot_thread_q[i])]) slot_retain_q[i] <= 1'b0;
        if (slot_performed_q[i] && atomic_now[tsel(slot_thread_q[i])]) slot_stale_q[i] <= 1'b1;
        if (miss_vec[i]) slot_miss_q[i] <= 1'b1;
        if (hit_vec[i] || done_vec[i]) begin
          slot_performed_q[i] <= 1'b1;
          slot_miss_q[i] <= 1'b0;
        end

        if (alloc_vec[i]) begin
          slot_valid_q[i] <= 1'b1;
          slot_thread_q[i] <= enq_thread;
          slot_region_q[i] <= enq_region;
          slot_retain_q[i] <= enq_retain;
          slot_performed_q[i] <= 1'b0;
          slot_miss_q[i] <= 1'b0;
          slot_stale_q[i] <= 1'b0;
          older_q[i] <= enq_older;
          block_q[i] <= enq_block;
        end

        // A new entry is younger than every other, and a leaving one is no
        // longer older than anything. Rows then name valid slots only, which
        // keeps the valid bits off the head and can-accept paths.
        for (int unsigned j = 0; j < Slots; j++) begin
          if ((alloc_vec[j] || leave_vec[j]) && i != j) older_q[i][j] <= 1'b0;
          if (alloc_vec[j] && i != j) block_q[i][j] <= 1'b0;
        end
      end
      slot_done_held_q <= done_held_d;
    end
  end

  // Slot payload, qualified by slot_valid_q
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Slots; i++) begin
      if (alloc_vec[i]) begin
        slot_dword_q[i] <= sb_enq_i.paddr[PaddrW-1:3];
        slot_mask_q[i]  <= sb_enq_i.mask;
        slot_data_q[i]  <= sb_enq_i.data;
      end
    end
  end

  // Thread control, port pointer and registered outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_flag_q <= '0;
      for (int unsigned t = 0; t < Threads; t++) drain_q[t] <= DRAIN_STRICT;
      count_q <= '0;
      rr_q <= '0;
      perform_q <= '0;
      fwd_rsp_q <= '0;
      request_q <= '0;
      request_vec_q <= '0;
    end else begin
      region_flag_q <= region_flag_d;
      drain_q <= drain_d;
      for (int unsigned t = 0; t < Threads; t++) begin
        logic entered;
        logic evicted;
        entered = enq_take && enq_thread == thread_t'(t);
        evicted = enq_evicts && target_owner[tsel(enq_thread)] == thread_t'(t);
        if (entered && !evicted) count_q[t] <= count_up[t];
        else if (evicted && !entered) count_q[t] <= count_down[t];
        else count_q[t] <= count_kept[t];
      end
      if (request_d.valid) rr_q <= (request_d.thread + thread_t'(1)) & thread_t'(Threads - 1);
      request_q <= request_d;
      request_vec_q <= request_vec_d;

      perform_q.valid <= |report_vec;
      perform_q.thread <= slot_thread_q[ssel(report_slot)];
      perform_q.slot <= report_slot;
      perform_q.line <= slot_dword_q[ssel(report_slot)][DwordW-1-:LineW];
      fwd_rsp_q <= fwd_rsp_d;
    end
  end

`ifndef SYNTHESIS
  // Independent age per thread: entry and leave sequence numbers
  localparam int unsigned SeqW = CountW + 1;
  typedef logic [SeqW-1:0] seq_t;
  seq_t [Threads-1:0] enter_seq_q;
  seq_t [Threads-1:0] leave_seq_q;
  seq_t [  Slots-1:0] slot_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enter_seq_q <= '0;
      leave_seq_q <= '0;
      slot_seq_q  <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (enq_take && enq_thread == thread_t'(t)) enter_seq_q[t] <= enter_seq_q[t] + seq_t'(1);
        leave_seq_q[t] <= leave_seq_q[t] + seq_t'(slot_count(leave_vec & thread_slots[t]));
      end
      for (int unsigned i = 0; i < Slots; i++) begin
        if (alloc_vec[i]) slot_seq_q[i] <= enter_seq_q[tsel(enq_thread)];
      end
    end
  end

  function automatic seq_t slot_age(int unsigned i);
    return slot_seq_q[i] - leave_seq_q[tsel(slot_thread_q[i])];
  endfunction

  // Older unperformed entries of the slot being sent, by sequence number
  sb_idx_t request_slot;
  logic send_sync_violation;
  logic send_overlap_violation;
  always_comb begin
    request_slot = request_q.slot;
    send_sync_violation = 1'b0;
    send_overlap_violation = 1'b0;
    for (int unsigned j = 0; j < Slots; j++) begin
      if (request_q.valid && unperformed[j] && slot_thread_q[j] == request_q.thread && slot_age(
              j
          ) < slot_age(
              32'(request_slot)
          )) begin
        if (!slot_region_q[ssel(request_slot)]) send_sync_violation = 1'b1;
        if (slot_dword_q[j] == slot_dword_q[ssel(
                request_slot
            )] && |(slot_mask_q[j] & slot_mask_q[ssel(
                request_slot
            )])) begin
          send_overlap_violation = 1'b1;
        end
      end
    end
  end

  // Eligibility from the state alone, and the oldest slot that a hit of the
  // request in flight lets go next, by sequence number
  slot_vec_t check_eligible;
  slot_vec_t check_after_hit;
  logic check_other_eligible;
  logic check_hold;
  logic check_older_found;
  sb_idx_t check_next_slot;
  always_comb begin
    check_other_eligible = 1'b0;
    check_older_found = 1'b0;
    check_next_slot = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      check_eligible[i] = unperformed[i] && !slot_miss_q[i] && (block_q[i] & unperformed) == '0;
      check_after_hit[i] = unperformed[i] && !slot_miss_q[i] && request_q.valid &&
          i != 32'(request_slot) && slot_thread_q[i] == request_q.thread &&
          (block_q[i] & unperformed & ~(slot_vec_t'(1) << request_slot)) == '0;
      if (check_eligible[i] && !(request_q.valid && slot_thread_q[i] == request_q.thread)) begin
        check_other_eligible = 1'b1;
      end
    end
    for (int unsigned i = 0; i < Slots; i++) begin
      check_older_found = 1'b0;
      for (int unsigned j = 0; j < Slots; j++) begin
        if (check_after_hit[j] && slot_age(j) < slot_age(i)) check_older_found = 1'b1;
      end
      if (check_after_hit[i] && !check_older_found) check_next_slot = sb_idx_t'(i);
    end
    check_hold = st_done_i.valid &&
        ((st_req_o.valid && st_rsp_i.status == CACHE_HIT) || |slot_done_held_q);
  end

  // Entries present at an atomic write of their thread, and searches that
  // find only such entries, by an own compare
  slot_vec_t check_written;
  slot_vec_t check_written_q;
  logic [NumLoadPipes-1:0] check_written_only;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      check_written[i] = slot_valid_q[i] &&
          (check_written_q[i] || (atomic_wr_i.valid && atomic_wr_i.thread == slot_thread_q[i]));
    end
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      logic found_written;
      logic found_other;
      found_written = 1'b0;
      found_other   = 1'b0;
      for (int unsigned i = 0; i < Slots; i++) begin
        if (fwd_req_i[p].valid && slot_valid_q[i] && slot_thread_q[i] == fwd_req_i[p].thread &&
            slot_dword_q[i] == fwd_req_i[p].paddr[PaddrW-1:3] &&
            (slot_mask_q[i] & fwd_req_i[p].mask) != '0) begin
          if (check_written[i]) found_written = 1'b1;
          else found_other = 1'b1;
        end
      end
      check_written_only[p] = found_written && !found_other;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_written_q <= '0;
    else check_written_q <= check_written & ~leave_vec & ~alloc_vec;
  end

  a_enq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_enq_i.valid |-> can_accept_o[tsel(
      enq_thread
  )]);

  a_enq_thread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_enq_i.valid |-> live_i.active[enq_thread]);

  a_sync_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !send_sync_violation);

  a_overlap_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !send_overlap_violation);

  a_done_for_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_done_i.valid |-> slot_valid_q[ssel(
      st_done_i.slot
  )] && slot_miss_q[ssel(
      st_done_i.slot
  )]);

  a_request_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    request_vec_q == (request_q.valid ? slot_vec_t'(1) << request_q.slot : '0));

  a_request_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_q.valid |-> check_eligible[ssel(
      request_q.slot
  )]);

  a_request_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    request_q.valid |-> request_q.thread == slot_thread_q[ssel(
      request_q.slot
  )] && request_q.paddr == {slot_dword_q[ssel(
      request_q.slot
  )], 3'b000} && request_q.mask == slot_mask_q[ssel(
      request_q.slot
  )] && request_q.data == slot_data_q[ssel(
      request_q.slot
  )]);

  a_request_needs_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_eligible == '0 |-> !request_q.valid);

  a_request_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (check_eligible & ~request_vec_q) != '0 && !check_hold |=> request_q.valid);

  a_hit_followed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    request_q.valid && st_rsp_i.status == CACHE_HIT && !check_other_eligible && !check_hold &&
        check_after_hit != '0 |=> request_q.valid && request_q.slot == $past(
      check_next_slot
  ));

  a_held_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_done_held_q != '0 |-> $onehot(
      slot_done_held_q
  ) && !request_q.valid && (slot_done_held_q & ~(slot_valid_q & slot_performed_q)) == '0);

  a_held_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_hold |=> slot_done_held_q != '0);

  a_atomic_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) atomic_wr_i.valid |-> drained_q[tsel(
      atomic_wr_i.thread
  )]);

  for (genvar p = 0; p < NumLoadPipes; p++) begin : gen_pipe_checks
    a_no_forward_after_atomic :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_written_only[p] |=> !fwd_rsp_o[p].overlap);
  end

  a_one_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc_vec));

  for (genvar i = 0; i < Slots; i++) begin : gen_slot_checks
    a_no_double_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_vec[i] |-> !slot_valid_q[i] || leave_vec[i]);

    a_leave_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) leave_vec[i] |-> slot_age(
        i
    ) < seq_t'(slot_count(
        leave_vec & thread_slots[tsel(slot_thread_q[i])]
    )));

    a_atomic_leaves :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q[i] && atomic_wr_i.valid && atomic_wr_i.thread == slot_thread_q[i] &&
          !leave_vec[i] |=> leave_vec[i]);

    a_leave_performed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) leave_vec[i] |-> slot_performed_q[i]);

    a_retain_under_policy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q[i] && slot_retain_q[i] |->
          drain_q[tsel(
        slot_thread_q[i]
    )] == DRAIN_REGION_RETAIN && region_flag_q[tsel(
        slot_thread_q[i]
    )] && slot_region_q[i]);

    a_older_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q[i] |-> (older_q[i] & ~(slot_valid_q & thread_slots[tsel(
        slot_thread_q[i]
    )])) == '0);

    a_thread_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q[i] |-> int'(slot_thread_q[i]) < int'(Threads));
  end

  a_free_summary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_free_q == |free_slots);

  a_evict_summary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_evict_q == |evictable);

  for (genvar t = 0; t < Threads; t++) begin : gen_thread_checks
    a_own_evict_summary :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      own_evict_q[t] == |(evictable & thread_slots[t]));

    a_drained_summary :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      drained_q[t] == !(|(thread_slots[t] & ~slot_performed_q)));

    a_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q[t]) == $countones(
        thread_slots[t]
    ));

    a_policy_at_boundary :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      region_flag_q[t] && !region_end[t] |=> drain_q[t] == $past(
        drain_q[t]
    ));
  end
`endif

endmodule
