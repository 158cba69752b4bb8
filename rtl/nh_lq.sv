// Load queue: load pipes, forwarding merge, miss return, ordering checks
//
// Loads take consecutive entries of their thread's partition at rename and
// run through one of two fixed load pipes. A load that misses waits here for
// its miss data, and one that fails to forward or is told to retry waits and
// is sent again through a slot we reserve three cycles ahead on its pipe. Each
// thread's oldest incomplete load goes first in the re-send and wakeup picks,
// from requests registered a cycle ahead. The entries keep what the ordering
// checks need: whether a load has searched the store queues and whether it has
// read memory, so that snoops and late store addresses can mark it for a flush
// at commit. A mark by a late store address also trains the memory-dependence
// predictor.
module nh_lq
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type ld_req_t = nh_ld_req_t,
    parameter type ld_rsp_t = nh_ld_rsp_t
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input nh_live_t live_i,
    input logic     repartition_i,

    // Scheduler and store fields of the allocation are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  nh_alloc_t                     alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lq_idx_t     [ GroupWidth-1:0] alloc_lq_idx_o,
    output cap_t        [Cfg.threads-1:0] lq_avail_o,
    output logic        [Cfg.threads-1:0] lq_empty_o,
    // Only the load fields of a dispatched uop are kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input  nh_ren_uop_t [ GroupWidth-1:0] disp_uop_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input nh_addr_result_t [NumAddrPorts-1:0] addr_result_i,

    // Cache load port
    output ld_req_t     ld_req_o [NumLoadPipes],
    input  ld_rsp_t     ld_rsp_i [NumLoadPipes],
    input  nh_ld_fill_t ld_fill_i,

    // Store-to-load forwarding search
    output nh_fwd_req_t [NumLoadPipes-1:0] fwd_req_o,
    input  nh_fwd_rsp_t [NumLoadPipes-1:0] sq_fwd_rsp_i,
    input  nh_fwd_rsp_t [NumLoadPipes-1:0] sb_fwd_rsp_i,

    // Snoop sources
    input nh_sb_perform_t                   sb_perform_i,
    input nh_inval_t                        inval_i,
    input nh_atomic_wr_t                    atomic_wr_i,
    input logic           [Cfg.threads-1:0] rob_ord_valid_i,
    input rob_idx_t       [Cfg.threads-1:0] rob_ord_idx_i,
    input rob_idx_t       [Cfg.threads-1:0] rob_head_i,

    // Results, wakeups and replay
    output nh_prf_write_t  [NumLoadResults-1:0] load_result_o,
    output nh_wakeup_t                          ld_wakeup_o,
    output nh_ld_outcome_t [  NumLoadPipes-1:0] ld_outcome_o,
    output logic           [  NumLoadPipes-1:0] ld_reserve_o,
    output nh_complete_t   [NumLoadResults-1:0] complete_o,
    output logic           [Cfg.lq_entries-1:0] redo_o,
    output logic           [Cfg.lq_entries-1:0] redo_snoop_o,

    // Predictor training
    input  pc_t           st_addr_pc_i,
    output nh_mdp_train_t mdp_train_o,

    // Only the load fields of a commit slot are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_commit_t [CommitWidth-1:0] commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input nh_flush_t  [ NumFlushes-1:0] flush_i
);

  localparam int unsigned Entries = Cfg.lq_entries;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned Ckpts = Cfg.ckpts;
  localparam int unsigned ThreadSelW = Threads > 1 ? $clog2(Threads) : 1;
  localparam int unsigned EntrySelW = $clog2(Entries);
  localparam int unsigned CkptSelW = Ckpts > 1 ? $clog2(Ckpts) : 1;
  localparam int unsigned MissPort = NumLoadResults - 1;

  typedef logic [Entries-1:0] entry_vec_t;

  typedef enum logic [2:0] {
    LD_IDLE,
    LD_WAIT,
    LD_PIPE,
    LD_MISS,
    LD_WAIT_STORE,
    LD_RESEND,
    LD_WAKE,
    LD_DONE
  } ld_state_e;

  typedef logic [LqIdxW:0] lq_pos_t;

  typedef struct packed {
    logic valid;
    lq_idx_t idx;
    thread_t thread;
    br_mask_t kills;
    xdata_t data;
  } fill_slot_t;

  // Array selects use only the low bits of an index field at reduced sizes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ThreadSelW-1:0] tsel(thread_t thread);
    return thread[ThreadSelW-1:0];
  endfunction

  function automatic logic [EntrySelW-1:0] esel(lq_idx_t index);
    return index[EntrySelW-1:0];
  endfunction

  function automatic logic [CkptSelW-1:0] csel(ckpt_t ckpt);
    return ckpt[CkptSelW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic entry_vec_t onehot_of(logic enable, lq_idx_t index);
    entry_vec_t vector;
    vector = '0;
    if (enable) vector[esel(index)] = 1'b1;
    return vector;
  endfunction

  // Entries above the lowest set entry, through a log-depth prefix OR rather
  // than an increment
  function automatic entry_vec_t above(entry_vec_t vector);
    entry_vec_t result;
    result = vector << 1;
    for (int unsigned shift = 1; shift < Entries; shift = shift << 1) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // Rotating priority: the first set entry at or above the pointer, given as
  // the mask of entries from the pointer up, and else the lowest
  function automatic entry_vec_t first_from(entry_vec_t vector, entry_vec_t upper);
    entry_vec_t ahead;
    ahead = vector & upper;
    return |ahead ? ahead & ~above(ahead) : vector & ~above(vector);
  endfunction

  function automatic lq_idx_t index_of(entry_vec_t onehot);
    lq_idx_t index;
    index = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (onehot[i]) index = index | lq_idx_t'(i);
    end
    return index;
  endfunction

  typedef logic [Threads-1:0] thread_vec_t;

  function automatic thread_vec_t threads_above(thread_vec_t vector);
    thread_vec_t result;
    result = '0;
    for (int unsigned t = 1; t < Threads; t++) result[t] = result[t-1] || vector[t-1];
    return result;
  endfunction

  function automatic thread_vec_t first_thread_from(thread_vec_t vector, thread_vec_t upper);
    thread_vec_t ahead;
    ahead = vector & upper;
    return |ahead ? ahead & ~threads_above(ahead) : vector & ~threads_above(vector);
  endfunction

  // Entries
  ld_state_e [Entries-1:0] state_q;
  thread_t [Entries-1:0] thread_q;
  entry_vec_t searched_q;
  entry_vec_t read_q;
  entry_vec_t redo_q;
  entry_vec_t snoop_q;
  entry_vec_t stale_q;
  rob_idx_t [Entries-1:0] rob_idx_q;
  preg_ref_t [Entries-1:0] dst_q;
  size_e [Entries-1:0] size_q;
  entry_vec_t unsigned_q;
  sq_idx_t [Entries-1:0] sq_idx_q;
  paddr_t [Entries-1:0] paddr_q;
  byte_mask_t [Entries-1:0] mask_q;

  ld_state_e [Entries-1:0] state_d;
  entry_vec_t stale_d;
  entry_vec_t valid;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) valid[e] = state_q[e] != LD_IDLE;
  end

  // Pointers
  logic [GroupWidth-1:0] alloc_take;
  logic [Threads-1:0][GroupCntW-1:0] release_count;
  entry_vec_t commit_free;

  // Loads carry no LQ lap. Every LQ compare is of an entry against a head or
  // a saved tail, which keep theirs.
  lq_pos_t [GroupWidth-1:0] alloc_pos;
  lq_pos_t [Threads-1:0] ring_head_pos;
  lq_idx_t [Threads-1:0] ring_head;
  lq_idx_t [Threads-1:0] ring_base;
  logic [LqIdxW:0] ring_part;
  entry_vec_t ring_kill;

  assign alloc_take = alloc_i.uop_valid & alloc_i.is_load;

  nh_lq_ring #(
      .Cfg    (Cfg),
      .Entries(Entries),
      .IdxW   (LqIdxW)
  ) u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (live_i),
      .repartition_i     (repartition_i),
      .cap_i             (live_i.cap_lq[Threads-1:0]),
      .alloc_valid_i     (alloc_i.valid),
      .alloc_thread_i    (alloc_i.thread),
      .alloc_take_i      (alloc_take),
      .alloc_kind_i      (alloc_i.is_load),
      .alloc_ckpt_valid_i(alloc_i.ckpt_valid),
      .alloc_ckpt_i      (alloc_i.ckpt),
      .alloc_ckpt_slot_i (alloc_i.ckpt_slot),
      .release_i         (release_count),
      .flush_i           (flush_i),
      .alloc_pos_o       (alloc_pos),
      .avail_o           (lq_avail_o),
      .empty_o           (lq_empty_o),
      .head_o            (ring_head_pos),
      .base_o            (ring_base),
      .part_o            (ring_part),
      .kill_o            (ring_kill)
  );

  always_comb begin
    for (int unsigned i = 0; i < GroupWidth; i++) alloc_lq_idx_o[i] = alloc_pos[i][LqIdxW-1:0];
    for (int unsigned t = 0; t < Threads; t++) ring_head[t] = ring_head_pos[t][LqIdxW-1:0];
  end

  always_comb begin
    release_count = '0;
    commit_free   = '0;
    for (int unsigned c = 0; c < CommitWidth; c++) begin
      if (commit_i[c].valid && commit_i[c].is_load) begin
        release_count[tsel(commit_i[c].thread)] = release_count[tsel(commit_i[c].thread)] + 1'b1;
        commit_free[esel(commit_i[c].lq_idx)]   = 1'b1;
      end
    end
  end

  // Checkpoints whose branch flush would remove an entry of the thread with
  // this head. An entry survives exactly when it lies between the head and the
  // checkpoint's saved tail. This stays true while the entry and the
  // checkpoint live, so the bits can be registered with the entry, except for
  // a checkpoint taken again, which every live entry is older than.
  function automatic br_mask_t ckpt_kills(lq_idx_t index, lq_pos_t head, lq_pos_t [Ckpts-1:0] snap);
    br_mask_t kills;
    kills = '0;
    for (int unsigned c = 0; c < Ckpts; c++) begin
      logic from_head;
      logic below_snap;
      from_head  = index >= head[LqIdxW-1:0];
      below_snap = index < snap[c][LqIdxW-1:0];
      if (head[LqIdxW] == snap[c][LqIdxW]) kills[c] = !(from_head && below_snap);
      else kills[c] = !(from_head || below_snap);
    end
    return kills;
  endfunction

  // Saved tails, as the ring keeps them. The branch lane takes no LQ entry,
  // so its own position is the tail after it.
  lq_pos_t [Ckpts-1:0] snap_q;
  br_mask_t ckpt_taken;

  always_comb begin
    ckpt_taken = '0;
    if (alloc_i.valid && alloc_i.ckpt_valid) ckpt_taken[alloc_i.ckpt] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else if (alloc_i.valid && alloc_i.ckpt_valid) begin
      snap_q[csel(alloc_i.ckpt)] <= alloc_pos[alloc_i.ckpt_slot];
    end
  end

  // Flush kills, by position behind the restored tail. A load with a
  // front-end exception took no entry at R2 and carries the tail as its
  // index, which is the head load's entry when the partition is full, so it
  // must write nothing.
  entry_vec_t kill;
  logic [GroupWidth-1:0] disp_write;

  always_comb begin
    kill = valid & ring_kill;
    for (int unsigned i = 0; i < GroupWidth; i++) begin
      disp_write[i] = disp_uop_i[i].valid && disp_uop_i[i].op == OP_LOAD &&
          !disp_uop_i[i].fe_exc && !ring_kill[esel(disp_uop_i[i].lq_idx)];
    end
  end

  // Priority loads, registered a cycle ahead from the next state before
  // commit, kill and dispatch. None of those can reach a load that is ready
  // or waiting, except a kill, for which the thread's flush clears its
  // requests.
  ld_state_e [Entries-1:0] state_early;
  entry_vec_t stale_early;
  entry_vec_t prio_pending;
  entry_vec_t resend_ready_next;
  entry_vec_t wake_ready_next;
  thread_vec_t prio_valid_q;
  lq_idx_t [Threads-1:0] prio_idx_q;
  thread_vec_t prio_resend_q;
  thread_vec_t prio_wake_q;
  entry_vec_t resend_mask_q;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      prio_pending[e] = valid[e] && state_q[e] != LD_DONE;
      resend_ready_next[e] = state_early[e] == LD_RESEND && !stale_early[e];
      wake_ready_next[e] = state_early[e] == LD_WAKE;
    end
  end

  nh_lq_prio #(
      .Cfg(Cfg)
  ) u_prio (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pending_i    (prio_pending),
      .thread_i     (thread_q),
      .head_i       (ring_head),
      .resend_next_i(resend_ready_next),
      .wake_next_i  (wake_ready_next),
      .flush_i      (flush_i),
      .valid_o      (prio_valid_q),
      .idx_o        (prio_idx_q),
      .resend_o     (prio_resend_q),
      .wake_o       (prio_wake_q),
      .resend_mask_o(resend_mask_q)
  );

  // Re-send picks and their slots to pipe cycle 2
  entry_vec_t resend_picked;
  logic [NumLoadPipes-1:0] resend_valid;
  lq_idx_t [NumLoadPipes-1:0] resend_idx;

  nh_lq_resend #(
      .Cfg        (Cfg),
      .state_t    (ld_state_e),
      .ResendState(LD_RESEND)
  ) u_resend (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .state_i      (state_q),
      .stale_i      (stale_q),
      .kill_i       (kill),
      .prio_idx_i   (prio_idx_q),
      .prio_resend_i(prio_resend_q),
      .resend_mask_i(resend_mask_q),
      .reserve_o    (ld_reserve_o),
      .picked_o     (resend_picked),
      .slot_valid_o (resend_valid),
      .slot_idx_o   (resend_idx)
  );

  // Load pipes
  lq_idx_t [NumLoadPipes-1:0] stage2_idx;
  logic [NumLoadPipes-1:0] search;
  logic [NumLoadPipes-1:0] read_now;
  lq_idx_t [NumLoadPipes-1:0] s3_idx;
  logic [NumLoadPipes-1:0] s4_event;
  lq_idx_t [NumLoadPipes-1:0] s4_idx;
  logic [NumLoadPipes-1:0] s4_done;
  logic [NumLoadPipes-1:0] s4_wake;
  logic [NumLoadPipes-1:0] s4_miss;
  logic [NumLoadPipes-1:0] s4_wait_store;
  logic [NumLoadPipes-1:0] s4_resend;
  logic [NumLoadPipes-1:0] s4_read;
  logic [NumLoadPipes-1:0] stale_set;
  logic [NumLoadPipes-1:0] resend_bounce;

  // The thread of a pipe's cycle-3 load is that of its store search
  br_mask_t [NumLoadPipes-1:0] s3_kills;

  always_comb begin
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      s3_kills[p] = ckpt_kills(s3_idx[p], ring_head_pos[tsel(fwd_req_o[p].thread)], snap_q);
    end
  end

  for (genvar p = 0; p < NumLoadPipes; p++) begin : gen_pipe
    assign stage2_idx[p] = addr_result_i[p].valid ? addr_result_i[p].lq_idx : resend_idx[p];

    // An address result owns cycle 2, so a re-send that meets one goes back
    assign resend_bounce[p] = addr_result_i[p].valid && resend_valid[p];

    nh_lq_pipe #(
        .Cfg     (Cfg),
        .ld_req_t(ld_req_t),
        .ld_rsp_t(ld_rsp_t)
    ) u_pipe (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .addr_i          (addr_result_i[p]),
        .resend_valid_i  (resend_valid[p] && !addr_result_i[p].valid),
        .resend_idx_i    (resend_idx[p]),
        .entry_thread_i  (thread_q[esel(stage2_idx[p])]),
        .entry_rob_idx_i (rob_idx_q[esel(stage2_idx[p])]),
        .entry_dst_i     (dst_q[esel(stage2_idx[p])]),
        .entry_size_i    (size_q[esel(stage2_idx[p])]),
        .entry_unsigned_i(unsigned_q[esel(stage2_idx[p])]),
        .entry_sq_idx_i  (sq_idx_q[esel(stage2_idx[p])]),
        .entry_paddr_i   (paddr_q[esel(stage2_idx[p])]),
        .kill_i          (kill),
        .stale_i         (stale_q),
        .flush_i         (flush_i),
        .s3_kills_i      (s3_kills[p]),
        .ckpt_taken_i    (ckpt_taken),
        .sb_perform_i    (sb_perform_i),
        .ld_req_o        (ld_req_o[p]),
        .fwd_req_o       (fwd_req_o[p]),
        .search_o        (search[p]),
        .read_o          (read_now[p]),
        .s3_idx_o        (s3_idx[p]),
        .ld_rsp_i        (ld_rsp_i[p]),
        .sq_fwd_rsp_i    (sq_fwd_rsp_i[p]),
        .sb_fwd_rsp_i    (sb_fwd_rsp_i[p]),
        .load_result_o   (load_result_o[p]),
        .s4_event_o      (s4_event[p]),
        .s4_idx_o        (s4_idx[p]),
        .s4_done_o       (s4_done[p]),
        .s4_wake_o       (s4_wake[p]),
        .s4_miss_o       (s4_miss[p]),
        .s4_wait_store_o (s4_wait_store[p]),
        .s4_resend_o     (s4_resend[p]),
        .s4_read_o       (s4_read[p]),
        .stale_set_o     (stale_set[p]),
        .outcome_o       (ld_outcome_o[p]),
        .complete_o      (complete_o[p])
    );
  end

  // Miss return. Data for an index with its stale bit set belongs to a load
  // that no longer waits for it and is dropped.
  fill_slot_t fill_q;
  logic fill_drop;
  logic fill_take;
  logic fill_out;
  lq_idx_t fill_idx;

  assign fill_drop = ld_fill_i.valid && stale_q[esel(ld_fill_i.lq_idx)];
  assign fill_take = ld_fill_i.valid && !stale_q[esel(
      ld_fill_i.lq_idx
  )] && state_q[esel(
      ld_fill_i.lq_idx
  )] == LD_MISS && !kill[esel(
      ld_fill_i.lq_idx
  )];
  assign fill_idx = fill_q.idx;

  // Like the pipes, the miss-return register and the wakeup pick take their
  // flush kill from checkpoint bits
  logic fill_kill;
  logic wake_kill;

  assign fill_kill = nh_flush_kills(fill_q.thread, fill_q.kills, flush_i);
  assign fill_out  = fill_q.valid && !fill_kill;

  // Non-speculative wakeup: miss data first, then a registered request by a
  // rotating thread pointer, then the other re-sent loads that hit by a
  // rotating entry pointer
  entry_vec_t wake_ready;
  entry_vec_t wake_rotate;
  entry_vec_t wake_head_vec;
  entry_vec_t wake_pick;
  entry_vec_t wake_upper_q;
  thread_vec_t wake_head_pick;
  thread_vec_t wake_thread_upper_q;
  logic wake_head_out;
  lq_idx_t wake_idx;
  thread_t wake_thread;
  logic wake_out;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) wake_ready[e] = state_q[e] == LD_WAKE;
    wake_head_pick = first_thread_from(prio_wake_q, wake_thread_upper_q);
    wake_head_vec  = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (wake_head_pick[t]) wake_head_vec = onehot_of(1'b1, prio_idx_q[t]);
    end
    wake_head_out = !fill_q.valid && |prio_wake_q;
    wake_rotate   = first_from(wake_ready, wake_upper_q);

    if (fill_q.valid) wake_pick = '0;
    else if (|prio_wake_q) wake_pick = wake_head_vec;
    else wake_pick = wake_rotate;
    wake_idx = index_of(wake_pick);
    wake_out = |wake_pick;
    wake_thread = thread_q[esel(wake_idx)];
    wake_kill = nh_flush_kills(
        wake_thread, ckpt_kills(wake_idx, ring_head_pos[tsel(wake_thread)], snap_q), flush_i);
  end

  always_comb begin
    load_result_o[MissPort].valid = fill_out && dst_q[esel(fill_idx)].valid;
    load_result_o[MissPort].dst = dst_q[esel(fill_idx)];
    load_result_o[MissPort].data = nh_align_load(fill_q.data, paddr_q[esel(fill_idx)][2:0], size_q[
                                                 esel(fill_idx)], unsigned_q[esel(fill_idx)]);

    ld_wakeup_o.shadow = '0;
    complete_o[MissPort].exc = 1'b0;
    complete_o[MissPort].cause = '0;
    if (fill_q.valid) begin
      ld_wakeup_o.valid = fill_out && dst_q[esel(fill_idx)].valid;
      ld_wakeup_o.dst = dst_q[esel(fill_idx)];
      complete_o[MissPort].valid = fill_out;
      complete_o[MissPort].thread = fill_q.thread;
      complete_o[MissPort].rob_idx = rob_idx_q[esel(fill_idx)];
    end else begin
      ld_wakeup_o.valid = wake_out && !wake_kill && dst_q[esel(wake_idx)].valid;
      ld_wakeup_o.dst = dst_q[esel(wake_idx)];
      complete_o[MissPort].valid = wake_out && !wake_kill;
      complete_o[MissPort].thread = wake_thread;
      complete_o[MissPort].rob_idx = rob_idx_q[esel(wake_idx)];
    end
  end

  // Ordering checks
  entry_vec_t read_vec;
  entry_vec_t searched_vec;
  entry_vec_t redo_set;
  entry_vec_t violation_set;

  always_comb begin
    read_vec = read_q | onehot_of(fill_take, ld_fill_i.lq_idx);
    searched_vec = searched_q;
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      read_vec = read_vec | onehot_of(read_now[p], s3_idx[p]) | onehot_of(s4_read[p], s4_idx[p]);
      searched_vec = searched_vec | onehot_of(search[p], s3_idx[p]);
    end
  end

  nh_lq_order #(
      .Cfg(Cfg)
  ) u_order (
      .valid_i        (valid),
      .thread_i       (thread_q),
      .rob_idx_i      (rob_idx_q),
      .paddr_i        (paddr_q),
      .mask_i         (mask_q),
      .read_i         (read_vec),
      .searched_i     (searched_vec),
      .rob_ord_valid_i(rob_ord_valid_i),
      .rob_ord_idx_i  (rob_ord_idx_i),
      .rob_head_i     (rob_head_i),
      .inval_i        (inval_i),
      .sb_perform_i   (sb_perform_i),
      .atomic_wr_i    (atomic_wr_i),
      .st_addr_i      (addr_result_i[NumAddrPorts-1]),
      .redo_set_o     (redo_set),
      .violation_set_o(violation_set)
  );

  assign redo_o = redo_q;
  assign redo_snoop_o = snoop_q;

  // Training, for the marks of live loads only
  lq_idx_t [GroupWidth-1:0] disp_idx;
  pc_t [GroupWidth-1:0] disp_pc;
  entry_vec_t train_marked;
  entry_vec_t train_pick;

  always_comb begin
    for (int unsigned i = 0; i < GroupWidth; i++) begin
      disp_idx[i] = disp_uop_i[i].lq_idx;
      disp_pc[i]  = disp_uop_i[i].pc;
    end
  end

  nh_lq_train #(
      .Cfg(Cfg)
  ) u_train (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .disp_write_i  (disp_write),
      .disp_idx_i    (disp_idx),
      .disp_pc_i     (disp_pc),
      .violation_i   (violation_set & ~kill),
      .store_thread_i(addr_result_i[NumAddrPorts-1].thread),
      .head_i        (ring_head),
      .store_pc_i    (st_addr_pc_i),
      .mdp_train_o   (mdp_train_o),
      .marked_o      (train_marked),
      .pick_o        (train_pick)
  );

  // Entry control
  entry_vec_t stale_kill;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      // Miss data arriving in the kill cycle is already accounted for
      stale_kill[e] = kill[e] && state_q[e] == LD_MISS &&
          !(ld_fill_i.valid && esel(ld_fill_i.lq_idx) == EntrySelW'(e));
    end
  end

  // Next entry state, in two steps. The early step has every change that can
  // make a live load ready for a re-send or a wakeup, and the priority
  // requests read it. Miss data, commit, kill and dispatch follow, and of
  // those only a kill can reach a load in the pipe or waiting, which the
  // requests cover by the thread's flush.
  always_comb begin
    state_early = state_q;
    stale_early = stale_q;

    // Pipe events
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      if (addr_result_i[p].valid) state_early[esel(addr_result_i[p].lq_idx)] = LD_PIPE;
      if (resend_bounce[p]) state_early[esel(resend_idx[p])] = LD_RESEND;
      if (s4_event[p]) begin
        if (s4_done[p]) state_early[esel(s4_idx[p])] = LD_DONE;
        if (s4_wake[p]) state_early[esel(s4_idx[p])] = LD_WAKE;
        if (s4_miss[p]) state_early[esel(s4_idx[p])] = LD_MISS;
        if (s4_wait_store[p]) state_early[esel(s4_idx[p])] = LD_WAIT_STORE;
        if (s4_resend[p]) state_early[esel(s4_idx[p])] = LD_RESEND;
      end
      if (stale_set[p]) stale_early[esel(s4_idx[p])] = 1'b1;
    end

    // Re-send picks and the waits that end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (resend_picked[e]) state_early[e] = LD_PIPE;
      if (state_q[e] == LD_WAIT_STORE && sb_perform_i.valid &&
          sb_perform_i.thread == thread_q[e]) begin
        state_early[e] = LD_RESEND;
      end
      if (wake_pick[e]) state_early[e] = LD_DONE;
    end
    if (fill_drop) stale_early[esel(ld_fill_i.lq_idx)] = 1'b0;

    // Miss return, commit, flush and dispatch. A stale kill never meets the
    // dropped return of its own entry.
    state_d = state_early;
    stale_d = stale_early | stale_kill;
    if (fill_take) state_d[esel(ld_fill_i.lq_idx)] = LD_DONE;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (commit_free[e] || kill[e]) state_d[e] = LD_IDLE;
    end
    for (int unsigned i = 0; i < GroupWidth; i++) begin
      if (disp_write[i]) state_d[esel(disp_uop_i[i].lq_idx)] = LD_WAIT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < Entries; e++) state_q[e] <= LD_IDLE;
      thread_q <= '0;
      searched_q <= '0;
      read_q <= '0;
      redo_q <= '0;
      snoop_q <= '0;
      stale_q <= '0;
      wake_upper_q <= '1;
      wake_thread_upper_q <= '1;
      fill_q <= '0;
    end else begin
      state_q <= state_d;
      stale_q <= stale_d;

      // Pipe events
      for (int unsigned p = 0; p < NumLoadPipes; p++) begin
        if (search[p]) searched_q[esel(s3_idx[p])] <= 1'b1;
        if (s4_event[p]) begin
          if (s4_wait_store[p] || s4_resend[p]) searched_q[esel(s4_idx[p])] <= 1'b0;
          if (s4_read[p]) read_q[esel(s4_idx[p])] <= 1'b1;
        end
      end

      // Miss return
      if (fill_take) read_q[esel(ld_fill_i.lq_idx)] <= 1'b1;
      fill_q.valid <= fill_take;
      fill_q.idx <= ld_fill_i.lq_idx;
      fill_q.thread <= thread_q[esel(ld_fill_i.lq_idx)];
      fill_q.kills <= ckpt_kills(
          ld_fill_i.lq_idx, ring_head_pos[tsel(thread_q[esel(ld_fill_i.lq_idx)])], snap_q
      ) & ~ckpt_taken;
      fill_q.data <= ld_fill_i.data;

      if (wake_head_out) wake_thread_upper_q <= threads_above(wake_head_pick);
      else if (wake_out) wake_upper_q <= above(wake_pick);

      redo_q  <= redo_q | redo_set;

      // A mark from a store-address violation outranks a snoop mark
      snoop_q <= (snoop_q | (redo_set & ~redo_q)) & ~violation_set;

      // Commit, flush and dispatch
      for (int unsigned e = 0; e < Entries; e++) begin
        if (commit_free[e] || kill[e]) begin
          redo_q[e]  <= 1'b0;
          snoop_q[e] <= 1'b0;
        end
      end
      for (int unsigned i = 0; i < GroupWidth; i++) begin
        if (disp_write[i]) begin
          thread_q[esel(disp_uop_i[i].lq_idx)] <= disp_uop_i[i].thread;
          searched_q[esel(disp_uop_i[i].lq_idx)] <= 1'b0;
          read_q[esel(disp_uop_i[i].lq_idx)] <= 1'b0;
          redo_q[esel(disp_uop_i[i].lq_idx)] <= 1'b0;
          snoop_q[esel(disp_uop_i[i].lq_idx)] <= 1'b0;
        end
      end
    end
  end

  // Entry payload, qualified by the state
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      if (addr_result_i[p].valid) begin
        paddr_q[esel(addr_result_i[p].lq_idx)] <= addr_result_i[p].paddr;
        mask_q[esel(
            addr_result_i[p].lq_idx
        )] <= nh_byte_mask(
            addr_result_i[p].size, addr_result_i[p].paddr[2:0]
        );
      end
    end
    for (int unsigned i = 0; i < GroupWidth; i++) begin
      if (disp_write[i]) begin
        rob_idx_q[esel(disp_uop_i[i].lq_idx)] <= disp_uop_i[i].rob_idx;
        dst_q[esel(disp_uop_i[i].lq_idx)] <= disp_uop_i[i].dst;
        size_q[esel(disp_uop_i[i].lq_idx)] <= disp_uop_i[i].size;
        unsigned_q[esel(disp_uop_i[i].lq_idx)] <= disp_uop_i[i].mem_unsigned;
        sq_idx_q[esel(disp_uop_i[i].lq_idx)] <= disp_uop_i[i].sq_idx;
      end
    end
  end

`ifndef SYNTHESIS
  // Commit order: each thread's committed loads start at its head
  logic [CommitWidth-1:0] commit_at_head;

  always_comb begin
    logic [Threads-1:0] seen;
    seen = '0;
    for (int unsigned c = 0; c < CommitWidth; c++) begin
      commit_at_head[c] = 1'b1;
      if (commit_i[c].valid && commit_i[c].is_load) begin
        if (!seen[tsel(commit_i[c].thread)]) begin
          commit_at_head[c] = commit_i[c].lq_idx == ring_head[tsel(commit_i[c].thread)];
        end
        seen[tsel(commit_i[c].thread)] = 1'b1;
      end
    end
  end

  a_commit_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &commit_at_head);

  // The training pick is the oldest of the loads of the store's thread that
  // its address marked, by ROB order
  function automatic logic rob_older(rob_idx_t index, rob_idx_t other, rob_idx_t head);
    logic index_wrapped;
    logic other_wrapped;
    index_wrapped = index < head;
    other_wrapped = other < head;
    if (index_wrapped == other_wrapped) return index < other;
    return other_wrapped;
  endfunction

  thread_t train_thread;

  always_ff @(posedge clk_i) begin
    train_thread <= addr_result_i[NumAddrPorts-1].thread;
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_train_checks
    a_train_live_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_marked[e] |-> valid[e] && thread_q[e] == train_thread);

    a_train_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_marked[e] && !train_pick[e] |-> rob_older(
        rob_idx_q[esel(index_of(train_pick))], rob_idx_q[e], rob_head_i[tsel(train_thread)]
    ));
  end

  // Dispatch writes the loads given an entry at R2 in the cycle before, and
  // nothing else, into entries that are free
  logic [GroupWidth-1:0] alloc_take_q;
  lq_idx_t [GroupWidth-1:0] alloc_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_take_q <= '0;
      alloc_idx_q  <= '0;
    end else begin
      alloc_take_q <= alloc_i.valid ? alloc_take : '0;
      alloc_idx_q  <= alloc_lq_idx_o;
    end
  end

  for (genvar i = 0; i < GroupWidth; i++) begin : gen_disp_checks
    a_disp_write_allocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_write[i] |-> alloc_take_q[i] && disp_uop_i[i].lq_idx == alloc_idx_q[i]);

    a_disp_load_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_uop_i[i].valid && alloc_take_q[i] && !ring_kill[esel(
        disp_uop_i[i].lq_idx
    )] |-> disp_write[i]);

    a_disp_write_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) disp_write[i] |-> state_q[esel(
        disp_uop_i[i].lq_idx
    )] == LD_IDLE);
  end

  a_snoop_mark_is_redo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (snoop_q & ~redo_q) == '0);

  for (genvar c = 0; c < CommitWidth; c++) begin : gen_commit_checks
    a_commit_completed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i[c].valid && commit_i[c].is_load |-> state_q[esel(
        commit_i[c].lq_idx
    )] == LD_DONE);
  end

  for (genvar p = 0; p < NumLoadPipes; p++) begin : gen_pipe_checks
    a_address_for_waiting_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni) addr_result_i[p].valid |-> state_q[esel(
        addr_result_i[p].lq_idx
    )] == LD_WAIT);

    a_address_in_partition :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      addr_result_i[p].valid |-> addr_result_i[p].lq_idx >= ring_base[tsel(
        addr_result_i[p].thread
    )] && {1'b0, addr_result_i[p].lq_idx} < {1'b0, ring_base[tsel(
        addr_result_i[p].thread
    )]} + ring_part);

    a_no_resend_meets_address :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !resend_bounce[p]);

    a_stale_set_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stale_set[p] |-> !stale_q[esel(
        s4_idx[p]
    )]);
  end

  a_fill_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ld_fill_i.valid |-> fill_drop || state_q[esel(
      ld_fill_i.lq_idx
  )] == LD_MISS);

  a_no_wait_on_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ld_fill_i.valid && fill_drop |-> state_q[esel(
      ld_fill_i.lq_idx
  )] != LD_MISS);

  a_stale_kill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(stale_kill & stale_q)));

  a_wake_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wake_pick));

  a_branch_lane_not_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i.valid && alloc_i.ckpt_valid |-> !alloc_take[alloc_i.ckpt_slot]);

  a_fill_kill_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q.valid |-> fill_kill == kill[esel(
      fill_idx
  )]);

  a_wake_kill_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_out |-> wake_kill == kill[esel(
      wake_idx
  )]);

  // Wakeup rotation bound. A waiting entry is passed for its wakeup in at most
  // Entries - 1 cycles with the miss-return register empty and no wakeup
  // request.
  localparam int unsigned WakeWaitMax = Entries - 1;

  int unsigned wake_wait[Entries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < Entries; e++) wake_wait[e] <= 0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (!wake_ready[e] || wake_pick[e]) wake_wait[e] <= 0;
        else if (!fill_q.valid && !(|prio_wake_q)) wake_wait[e] <= wake_wait[e] + 1;
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_pick_checks
    a_wake_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_ready[e] && !fill_q.valid && !(|prio_wake_q) && !wake_pick[e] |->
      wake_wait[e] < WakeWaitMax);
  end

  // Requests. A request bit is exactly the state of the entry it names, but
  // for a flush of the thread in the cycle before, and that entry is a live
  // load of the thread. A thread's head load, once it is ready or waiting,
  // is the entry its requests name.
  thread_vec_t flushed_q;
  entry_vec_t resend_ready;
  entry_vec_t wake_requested;
  entry_vec_t [Threads-1:0] head_onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        flushed_q[t] <= 1'b0;
        for (int unsigned f = 0; f < NumFlushes; f++) begin
          if (flush_i[f].valid && flush_i[f].thread == thread_t'(t)) flushed_q[t] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      resend_ready[e] = state_q[e] == LD_RESEND && !stale_q[e];
    end
  end

  // A thread outside the mode keeps its head at entry 0, which belongs to
  // thread 0, and it is told apart by its base, which is then 0 as well
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      head_onehot[t] = onehot_of(t == 0 || ring_base[t] != '0, ring_head[t]);
    end
    wake_requested = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      wake_requested = wake_requested | onehot_of(prio_wake_q[t], prio_idx_q[t]);
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : gen_request_checks
    a_resend_request_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      prio_resend_q[t] == (prio_valid_q[t] && !flushed_q[t] && resend_ready[esel(
        prio_idx_q[t]
    )]));

    a_wake_request_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      prio_wake_q[t] == (prio_valid_q[t] && !flushed_q[t] && wake_ready[esel(
        prio_idx_q[t]
    )]));

    a_request_own_thread :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      prio_valid_q[t] && !flushed_q[t] |-> valid[esel(
        prio_idx_q[t]
    )] && thread_q[esel(
        prio_idx_q[t]
    )] == thread_t'(t));

    a_head_is_priority :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      |(head_onehot[t] & (resend_ready | wake_ready)) && !flushed_q[t] |->
      prio_valid_q[t] && prio_idx_q[t] == ring_head[t]);
  end

  // Wakeup priority bound. A wakeup request is passed over at most once for
  // each other requesting thread.
  thread_vec_t [Threads-1:0] wake_passed_by_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_passed_by_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (!prio_wake_q[t] || (wake_head_out && wake_head_pick[t])) wake_passed_by_q[t] <= '0;
        else if (wake_head_out) wake_passed_by_q[t] <= wake_passed_by_q[t] | wake_head_pick;
      end
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : gen_priority_checks
    a_wake_request_rotates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      prio_wake_q[t] && wake_head_out && !wake_head_pick[t] |->
      !(|(wake_head_pick & wake_passed_by_q[t])));
  end

  a_wake_request_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |prio_wake_q && !fill_q.valid |-> |(wake_pick & wake_requested));
`endif

endmodule
