// Formal harness of rename and the free lists: physical register states
//
// nh_rename and nh_freelist run together from the reset build, fed by a free
// front end. The ROB is replaced by a small in-order model that allocates,
// commits the oldest dispatched uops, resolves and flushes branches, and
// flushes whole threads, because its commit order is proved on its own. From
// the renamed uops and the commits we keep our own committed map and list of
// uops in flight, and check that every physical register other than 0 is held
// at most once (by a committed mapping, by one uop in flight or as awaiting
// release in the cycle after the commit that superseded it) and that each
// thread's free count plus what it holds is exactly its quota. The reserve
// register of each class is never handed out.
module nh_fv_regs
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgProof
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus, shaped below into what the contract allows
    input logic        [Cfg.threads-1:0]                 fe_valid_i,
    input nh_uop_t     [Cfg.threads-1:0][GroupWidth-1:0] fe_uop_i,
    input logic        [Cfg.threads-1:0][           1:0] commit_count_i,
    input logic        [Cfg.threads-1:0]                 flush_valid_i,
    input flush_kind_e [Cfg.threads-1:0]                 flush_kind_i,
    input logic        [Cfg.threads-1:0][           1:0] flush_pick_i,
    input logic                                          resolve_valid_i,
    input logic        [            2:0]                 resolve_pick_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned Entries = Cfg.rob_entries;
  localparam int unsigned Part = Entries / Threads;
  localparam int unsigned PartW = $clog2(Part);
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned Aregs = Cfg.int_aregs;
  localparam int unsigned AregSelW = $clog2(Aregs);
  localparam int unsigned Quota = (Cfg.int_pregs - 1) / Threads;

  typedef logic [PartW:0] count_t;
  typedef logic [7:0] payload_t;
  typedef logic [7:0] tag_t;

  // Reset build, as nh_reconfig runs it: rebuild, restart, then release
  typedef enum logic [1:0] {
    B_START,
    B_WAIT,
    B_RESTART,
    B_RUN
  } build_e;
  build_e build_q;

  nh_live_t live;
  logic [Threads-1:0] thread_stop;
  logic [Threads-1:0] restart;
  nh_rebuild_t rebuild;
  logic rebuild_done;

  always_comb begin
    live = '0;
    live.smt_mode = SMT2;
    live.active = MaxThreads'((1 << Threads) - 1);
    live.sched_policy = POLICY_ROUND_ROBIN;
    for (int unsigned t = 0; t < Threads; t++) begin
      live.cap_rob[t] = cap_t'(Part);
      live.cap_lq[t] = cap_t'(Cfg.lq_entries / Threads);
      live.cap_sq[t] = cap_t'(Cfg.sq_entries / Threads);
      live.cap_sched[t] = cap_t'(Cfg.sched_half_entries);
      live.cap_sb[t] = cap_t'(Cfg.sb_entries / Threads);
    end
    thread_stop = build_q == B_RUN ? '0 : '1;
    restart = build_q == B_RESTART ? '1 : '0;
    rebuild = '0;
    rebuild.start = build_q == B_START;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) build_q <= B_START;
    else if (build_q == B_START) build_q <= B_WAIT;
    else if (build_q == B_WAIT && rebuild_done) build_q <= B_RESTART;
    else if (build_q == B_RESTART) build_q <= B_RUN;
  end

  // Units under test
  nh_uop_t [Threads-1:0][GroupWidth-1:0] fe_uop;
  payload_t fe_payload[Threads][GroupWidth];
  tag_t fe_tag[Threads][GroupWidth];
  logic fe_take_valid;
  thread_t fe_take_thread;
  logic [GroupCntW-1:0] fe_take_count;
  cap_t [Threads-1:0] rob_avail;
  cap_t [Threads-1:0] big_avail;
  logic [Threads-1:0][GroupWidth-1:0] big_room;
  logic [Threads-1:0][PregW-1:0] avail_int;
  logic [Threads-1:0][PregW-1:0] avail_fp;
  logic fl_rd_valid;
  thread_t fl_rd_thread;
  preg_t [GroupWidth-1:0] free_int;
  preg_t [GroupWidth-1:0] free_fp;
  logic fl_pop_valid;
  thread_t fl_pop_thread;
  logic [GroupWidth-1:0] pop_int;
  logic [GroupWidth-1:0] pop_fp;
  nh_alloc_t alloc;
  rob_idx_t [GroupWidth-1:0] alloc_rob_idx;
  nh_ren_uop_t [GroupWidth-1:0] disp_uop;
  payload_t disp_payload[GroupWidth];
  tag_t disp_tag[GroupWidth];
  nh_commit_t [CommitWidth-1:0] commit;
  nh_flush_t [NumFlushes-1:0] flush;
  logic [Threads-1:0] flush_hit;
  logic [Threads-1:0] flush_all;
  br_mask_t [Threads-1:0] flush_kill;
  logic [GroupWidth-1:0] disp_raw_valid;
  nh_resolve_t [NumResolves-1:0] resolve;
  thread_t rmt_rd_thread;
  rclass_e rmt_rd_class;
  areg_t [GroupWidth-1:0] rmt_rd_areg;
  preg_t [GroupWidth-1:0] rmt_rd_preg;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      big_avail[t] = cap_t'(2 * GroupWidth);
      big_room[t] = '1;
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        fe_payload[t][k] = '0;
        fe_tag[t][k] = '0;
      end
    end
  end

  nh_rename #(
      .Cfg      (Cfg),
      .payload_t(payload_t),
      .fe_tag_t (tag_t)
  ) u_rename (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .live_i          (live),
      .thread_stop_i   (thread_stop),
      .restart_i       (restart),
      .fe_valid_i      (fe_valid_i),
      .fe_uop_i        (fe_uop),
      .fe_payload_i    (fe_payload),
      .fe_tag_i        (fe_tag),
      .fe_take_valid_o (fe_take_valid),
      .fe_take_thread_o(fe_take_thread),
      .fe_take_count_o (fe_take_count),
      .rob_avail_i     (rob_avail),
      .lq_avail_i      (big_avail),
      .sq_avail_i      (big_avail),
      .sched_room_a_i  (big_room),
      .sched_room_i    (big_room),
      .fl_avail_int_i  (avail_int),
      .fl_avail_fp_i   (avail_fp),
      .fl_rd_valid_o   (fl_rd_valid),
      .fl_rd_thread_o  (fl_rd_thread),
      .fl_free_int_i   (free_int),
      .fl_free_fp_i    (free_fp),
      .fl_pop_valid_o  (fl_pop_valid),
      .fl_pop_thread_o (fl_pop_thread),
      .fl_pop_int_o    (pop_int),
      .fl_pop_fp_o     (pop_fp),
      .alloc_o         (alloc),
      .alloc_rob_idx_i (alloc_rob_idx),
      .alloc_lq_idx_i  ('0),
      .alloc_sq_idx_i  ('0),
      .disp_uop_o      (disp_uop),
      .disp_raw_valid_o(disp_raw_valid),
      .disp_payload_o  (disp_payload),
      .disp_tag_o      (disp_tag),
      .commit_i        (commit),
      .flush_i         (flush),
      .flush_hit_i     (flush_hit),
      .flush_all_i     (flush_all),
      .flush_kill_i    (flush_kill),
      .resolve_i       (resolve),
      .rmt_rd_thread_i (rmt_rd_thread),
      .rmt_rd_class_i  (rmt_rd_class),
      .rmt_rd_areg_i   (rmt_rd_areg),
      .rmt_rd_preg_o   (rmt_rd_preg)
  );

  nh_freelist #(
      .Cfg(Cfg)
  ) u_freelist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (live),
      .rd_valid_i     (fl_rd_valid),
      .rd_thread_i    (fl_rd_thread),
      .free_int_o     (free_int),
      .free_fp_o      (free_fp),
      .avail_int_o    (avail_int),
      .avail_fp_o     (avail_fp),
      .pop_valid_i    (fl_pop_valid),
      .pop_thread_i   (fl_pop_thread),
      .pop_int_i      (pop_int),
      .pop_fp_i       (pop_fp),
      .alloc_i        (alloc),
      .commit_i       (commit),
      .flush_i        (flush),
      .rebuild_i      (rebuild),
      .rebuild_done_o (rebuild_done),
      .rmt_rd_thread_o(rmt_rd_thread),
      .rmt_rd_class_o (rmt_rd_class),
      .rmt_rd_areg_o  (rmt_rd_areg),
      .rmt_rd_preg_i  (rmt_rd_preg)
  );

  // ROB model: per-thread ring of Part entries at global index t * Part
  count_t [Threads-1:0] head_q;
  count_t [Threads-1:0] count_q;
  logic [Entries-1:0] disp_q;
  logic [Entries-1:0] ckpt_valid_q;
  logic [Entries-1:0] resolved_q;
  ckpt_t [Entries-1:0] ckpt_q;
  preg_ref_t [Entries-1:0] dst_q;
  preg_t [Entries-1:0] old_dst_q;
  areg_ref_t [Entries-1:0] dst_areg_q;

  // Committed map model, per thread, class and architectural register
  preg_t [Threads-1:0][1:0][Aregs-1:0] rmt_q;

  function automatic logic [EntryW-1:0] entry_of(int unsigned thread, count_t offset);
    return EntryW'(thread * Part) + EntryW'(offset[PartW-1:0]);
  endfunction

  function automatic count_t age_of(int unsigned thread, logic [EntryW-1:0] entry);
    return count_t'((count_t'(entry[PartW-1:0]) - head_q[thread]) & count_t'(Part - 1));
  endfunction

  // Environment, as the contract states it:
  // - SMT2 with both threads active, every cap at its partition size, and no
  //   LQ, SQ or scheduler limit
  // - the front end offers any uops, with a checkpoint only on a branch
  // - the ROB model commits, per thread and cycle, up to three of its oldest
  //   dispatched uops in order, and never a checkpointed branch that is not
  //   yet resolved or flushed
  // - a branch flush names a dispatched checkpointed branch not yet resolved,
  //   and a thread flush can come at any time, one flush per thread per cycle
  // - one resolve per cycle, for a dispatched checkpointed branch not flushed
  always_comb begin
    fe_uop = fe_uop_i;
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        fe_uop[t][k].valid = 1'b1;
        fe_uop[t][k].src1.idx = fe_uop_i[t][k].src1.idx & areg_t'(Aregs - 1);
        fe_uop[t][k].src2.idx = fe_uop_i[t][k].src2.idx & areg_t'(Aregs - 1);
        fe_uop[t][k].dst.idx = fe_uop_i[t][k].dst.idx & areg_t'(Aregs - 1);
        fe_uop[t][k].needs_ckpt = fe_uop_i[t][k].op == OP_BRANCH;
        if (fe_uop_i[t][k].op == OP_BRANCH) fe_uop[t][k].dst.valid = 1'b0;
      end
    end
  end

  // Commits
  logic [Threads-1:0][Part-1:0] take;
  logic [Entries-1:0] commit_entry;
  count_t [Threads-1:0] taken;
  int unsigned total;

  always_comb begin
    commit = '0;
    commit_entry = '0;
    total = 0;
    for (int unsigned t = 0; t < Threads; t++) begin
      logic stop;
      stop = build_q != B_RUN;
      taken[t] = '0;
      for (int unsigned i = 0; i < Part; i++) begin
        logic [EntryW-1:0] entry;
        entry = entry_of(t, head_q[t] + count_t'(i));
        take[t][i] = 1'b0;
        if (!stop && count_t'(i) < count_q[t] && i < 32'(commit_count_i[t]) && total < CommitWidth &&
            disp_q[entry] && (!ckpt_valid_q[entry] || resolved_q[entry])) begin
          take[t][i] = 1'b1;
          commit_entry[entry] = 1'b1;
          taken[t] = taken[t] + count_t'(1);
          total++;
        end else begin
          stop = 1'b1;
        end
      end
    end

    // Thread 0 fills the first slots, thread 1 the rest
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned i = 0; i < Part; i++) begin
        int unsigned slot;
        logic [EntryW-1:0] entry;
        slot  = (t == 0) ? i : 32'(taken[0]) + i;
        entry = entry_of(t, head_q[t] + count_t'(i));
        if (take[t][i] && slot < CommitWidth) begin
          commit[slot].valid = 1'b1;
          commit[slot].thread = thread_t'(t);
          commit[slot].op = ckpt_valid_q[entry] ? OP_BRANCH : OP_ALU;
          commit[slot].dst_areg = dst_areg_q[entry];
          commit[slot].dst = dst_q[entry];
          commit[slot].old_dst = old_dst_q[entry];
        end
      end
    end
  end

  // Flushes and resolves
  logic [Threads-1:0] flush_thread_now;
  logic [Threads-1:0] flush_branch_now;
  logic [Threads-1:0][EntryW-1:0] flush_entry;

  always_comb begin
    flush = '0;
    flush_thread_now = '0;
    flush_branch_now = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      flush_entry[t] = entry_of(t, count_t'(flush_pick_i[t]));
      flush[t].thread = thread_t'(t);
      flush[t].kind = flush_kind_i[t];
      flush[t].rob_idx = rob_idx_t'(flush_entry[t]);
      flush[t].ckpt = ckpt_q[flush_entry[t]];
      if (flush_valid_i[t] && build_q == B_RUN) begin
        if (flush_kind_i[t] == FLUSH_THREAD) begin
          flush[t].valid  = 1'b1;
          flush[t].reason = REASON_EXCEPTION;
        end else begin
          flush[t].valid = age_of(t, flush_entry[t]) < count_q[t] && disp_q[flush_entry[t]] &&
              ckpt_valid_q[flush_entry[t]] && !resolved_q[flush_entry[t]];
          flush[t].reason = REASON_MISPREDICT;
        end
      end
      flush_thread_now[t] = flush[t].valid && flush[t].kind == FLUSH_THREAD;
      flush_branch_now[t] = flush[t].valid && flush[t].kind == FLUSH_BRANCH;
    end

    resolve = '0;
    begin
      logic [EntryW-1:0] entry;
      int unsigned owner;
      entry = resolve_pick_i[EntryW-1:0];
      owner = 32'(entry) / Part;
      resolve[0].thread = thread_t'(owner);
      resolve[0].ckpt = ckpt_q[entry];
      resolve[0].valid = resolve_valid_i && build_q == B_RUN &&
          age_of(owner, entry) < count_q[owner] && disp_q[entry] && ckpt_valid_q[entry] &&
          !resolved_q[entry] && !flush[owner].valid;
    end
  end

  // Per-thread view of the flushes, as the recovery unit registers it
  always_comb begin
    flush_hit  = '0;
    flush_all  = '0;
    flush_kill = '0;
    for (int unsigned f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid) begin
        flush_hit[flush[f].thread[0]] = 1'b1;
        if (flush[f].kind == FLUSH_THREAD) begin
          flush_all[flush[f].thread[0]]  = 1'b1;
          flush_kill[flush[f].thread[0]] = '1;
        end else begin
          flush_kill[flush[f].thread[0]][flush[f].ckpt] = 1'b1;
        end
      end
    end
  end

  // Allocation answers and room, net of this cycle's allocation
  count_t alloc_count;
  always_comb begin
    alloc_count = '0;
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      alloc_rob_idx[k] = rob_idx_t'(entry_of(32'(alloc.thread[0]), head_q[alloc.thread[0]] +
                                             count_q[alloc.thread[0]] + alloc_count));
      if (alloc.uop_valid[k]) alloc_count = alloc_count + count_t'(1);
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      rob_avail[t] = cap_t'(Part) - cap_t'(count_q[t]) -
          ((alloc.valid && alloc.thread == thread_t'(t)) ? cap_t'(alloc_count) : '0);
    end
  end

  // Registers a commit releases reach the free list one cycle later, so for
  // that cycle they are held as awaiting release.
  logic [CommitWidth-1:0] release_valid_q;
  preg_ref_t [CommitWidth-1:0] release_preg_q;
  thread_t [CommitWidth-1:0] release_thread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q  <= '0;
      release_preg_q   <= '0;
      release_thread_q <= '0;
    end else begin
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        release_valid_q[s] <= commit[s].valid && commit[s].dst.valid && commit[s].old_dst != '0;
        release_preg_q[s].valid <= 1'b1;
        release_preg_q[s].rclass <= commit[s].dst.rclass;
        release_preg_q[s].idx <= commit[s].old_dst;
        release_thread_q[s] <= commit[s].thread;
      end
    end
  end

  // Register checks
  logic reg_ok;
  logic holders_ok;
  logic quota_ok;
  logic map_ok;
  logic [Threads-1:0][1:0][PregW-1:0] owned;

  typedef logic [Cfg.int_pregs-1:0] preg_vec_t;

  // Register 0 is never counted as held
  function automatic preg_vec_t onehot(logic held, preg_t preg);
    preg_vec_t vector;
    vector = '0;
    for (int unsigned p = 1; p < Cfg.int_pregs; p++) begin
      if (held && preg == preg_t'(p)) vector[p] = 1'b1;
    end
    return vector;
  endfunction

  function automatic logic live_entry(int unsigned entry);
    int unsigned owner;
    owner = entry / Part;
    return age_of(owner, EntryW'(entry)) < count_q[owner];
  endfunction

  always_comb begin
    holders_ok = 1'b1;
    quota_ok = 1'b1;
    map_ok = 1'b1;
    owned = '0;

    // Each register other than 0 is held at most once
    for (int unsigned c = 0; c < 2; c++) begin
      preg_vec_t seen;
      preg_vec_t twice;
      seen  = '0;
      twice = '0;
      for (int unsigned t = 0; t < Threads; t++) begin
        for (int unsigned a = 0; a < Aregs; a++) begin
          twice = twice | (seen & onehot(1'b1, rmt_q[t][c][a]));
          seen  = seen | onehot(1'b1, rmt_q[t][c][a]);
        end
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        logic held;
        held  = live_entry(e) && disp_q[e] && dst_q[e].valid && dst_q[e].rclass == rclass_e'(c);
        twice = twice | (seen & onehot(held, dst_q[e].idx));
        seen  = seen | onehot(held, dst_q[e].idx);
      end
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        logic held;
        held = disp_uop[k].valid && disp_uop[k].dst.valid && disp_uop[k].dst.rclass == rclass_e'(c);
        twice = twice | (seen & onehot(held, disp_uop[k].dst.idx));
        seen = seen | onehot(held, disp_uop[k].dst.idx);
      end
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        logic held;
        held  = release_valid_q[s] && release_preg_q[s].rclass == rclass_e'(c);
        twice = twice | (seen & onehot(held, release_preg_q[s].idx));
        seen  = seen | onehot(held, release_preg_q[s].idx);
      end
      if (twice != '0) holders_ok = 1'b0;
    end

    // A renamed uop never takes register 0 or one beyond the class
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      if (disp_uop[k].valid && disp_uop[k].dst.valid &&
          (disp_uop[k].dst.idx == '0 || 32'(disp_uop[k].dst.idx) >= Cfg.int_pregs)) begin
        holders_ok = 1'b0;
      end
    end

    // Free count plus held registers is the quota
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned a = 0; a < Aregs; a++) begin
          if (rmt_q[t][c][a] != '0) owned[t][c] = owned[t][c] + PregW'(1);
        end
      end
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned e = 0; e < Entries; e++) begin
          if (e / Part == t && live_entry(
                  e
              ) && disp_q[e] && dst_q[e].valid && dst_q[e].rclass == rclass_e'(c)) begin
            owned[t][c] = owned[t][c] + PregW'(1);
          end
        end
        for (int unsigned k = 0; k < GroupWidth; k++) begin
          if (disp_uop[k].valid && disp_uop[k].dst.valid && disp_uop[k].thread == thread_t'(t) &&
              disp_uop[k].dst.rclass == rclass_e'(c)) begin
            owned[t][c] = owned[t][c] + PregW'(1);
          end
        end
        for (int unsigned s = 0; s < CommitWidth; s++) begin
          if (release_valid_q[s] && release_thread_q[s] == thread_t'(t) &&
              release_preg_q[s].rclass == rclass_e'(c)) begin
            owned[t][c] = owned[t][c] + PregW'(1);
          end
        end
      end
      if (fl_pop_valid && fl_pop_thread == thread_t'(t)) begin
        for (int unsigned k = 0; k < GroupWidth; k++) begin
          owned[t][RC_INT] = owned[t][RC_INT] + PregW'(pop_int[k]);
          owned[t][RC_FP]  = owned[t][RC_FP] + PregW'(pop_fp[k]);
        end
      end
    end
    // The free count of a thread flushed in this cycle may still be net of a
    // pop that the flush cancels, so we check it again from the next cycle.
    if (build_q == B_RUN) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (!flush[t].valid && avail_int[t] + owned[t][RC_INT] != PregW'(Quota)) quota_ok = 1'b0;
        if (!flush[t].valid && avail_fp[t] + owned[t][RC_FP] != PregW'(Quota)) quota_ok = 1'b0;
      end
    end

    // The superseded register of a renamed uop is the thread's current
    // mapping, which includes older uops of the same group
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      preg_t expected;
      int unsigned t;
      logic [EntryW-1:0] entry;
      t = 32'(disp_uop[k].thread[0]);
      expected = '0;
      entry = '0;
      if (disp_uop[k].valid && disp_uop[k].dst.valid) begin
        expected = rmt_q[t][disp_uop[k].dst.rclass][disp_uop[k].dst_areg.idx[AregSelW-1:0]];
        for (int unsigned i = 0; i < Part; i++) begin
          entry = entry_of(t, head_q[t] + count_t'(i));
          if (count_t'(i) < count_q[t] && disp_q[entry] && dst_q[entry].valid &&
              dst_q[entry].rclass == disp_uop[k].dst.rclass &&
              dst_areg_q[entry].idx == disp_uop[k].dst_areg.idx) begin
            expected = dst_q[entry].idx;
          end
        end
        for (int unsigned j = 0; j < k; j++) begin
          if (disp_uop[j].valid && disp_uop[j].dst.valid &&
              disp_uop[j].dst.rclass == disp_uop[k].dst.rclass &&
              disp_uop[j].dst_areg.idx == disp_uop[k].dst_areg.idx) begin
            expected = disp_uop[j].dst.idx;
          end
        end
        if (disp_uop[k].old_dst != expected) map_ok = 1'b0;
      end
    end
    reg_ok = holders_ok && quota_ok && map_ok;
  end

  // Model state update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      count_q <= '0;
      disp_q <= '0;
      ckpt_valid_q <= '0;
      resolved_q <= '0;
      ckpt_q <= '0;
      dst_q <= '0;
      old_dst_q <= '0;
      dst_areg_q <= '0;
      rmt_q <= '0;
    end else begin
      // Commits update the committed map
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        if (commit[s].valid && commit[s].dst.valid) begin
          rmt_q[commit[s].thread[0]][commit[s].dst.rclass][commit[s].dst_areg.idx[AregSelW-1:0]] <=
              commit[s].dst.idx;
        end
      end

      // Dispatch fills allocated entries that are still live
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        if (disp_uop[k].valid && live_entry(32'(disp_uop[k].rob_idx[EntryW-1:0]))) begin
          disp_q[disp_uop[k].rob_idx[EntryW-1:0]] <= 1'b1;
          ckpt_valid_q[disp_uop[k].rob_idx[EntryW-1:0]] <= disp_uop[k].ckpt_valid;
          ckpt_q[disp_uop[k].rob_idx[EntryW-1:0]] <= disp_uop[k].ckpt;
          dst_q[disp_uop[k].rob_idx[EntryW-1:0]] <= disp_uop[k].dst;
          old_dst_q[disp_uop[k].rob_idx[EntryW-1:0]] <= disp_uop[k].old_dst;
          dst_areg_q[disp_uop[k].rob_idx[EntryW-1:0]] <= disp_uop[k].dst_areg;
        end
      end

      if (resolve[0].valid) resolved_q[resolve_pick_i[EntryW-1:0]] <= 1'b1;

      // Pointers: commit, then flush, then allocate
      for (int unsigned t = 0; t < Threads; t++) begin
        count_t count_next;
        count_next = count_q[t] - taken[t];
        if (flush_thread_now[t]) begin
          count_next = '0;
        end else if (flush_branch_now[t]) begin
          count_next = age_of(t, flush_entry[t]) + count_t'(1) - taken[t];
          resolved_q[flush_entry[t]] <= 1'b1;
        end
        if (alloc.valid && alloc.thread == thread_t'(t)) begin
          for (int unsigned k = 0; k < GroupWidth; k++) begin
            if (alloc.uop_valid[k]) disp_q[alloc_rob_idx[k][EntryW-1:0]] <= 1'b0;
          end
          count_next = count_next + alloc_count;
        end
        head_q[t]  <= (head_q[t] + taken[t]) & count_t'(Part - 1);
        count_q[t] <= count_next;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assert (reg_ok);
    end
  end
`else
  a_reg_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_ok);
`endif

endmodule
