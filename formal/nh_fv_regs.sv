// Formal harness of rename and the free lists: physical register states
//
// nh_rename and nh_freelist run together from the reset build, fed by a free
// front end that marks moves, with the move enables free per thread. The ROB
// is replaced by a small in-order model, because its commit order is proved
// on its own. From the renamed uops and the commits we keep our own committed
// map, the uops in flight and the count and push stages, and check that every
// register other than 0 is in exactly one of four states (free, in flight,
// committed, awaiting its push), that its reference count agrees with that
// state, and that each thread's free count plus the distinct registers it
// holds is its quota. Whether a free register is in its list is checked
// apart (free_ok).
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
    input logic        [            2:0]                 resolve_pick_i,
    input logic                                          move_write_i,
    input logic        [Cfg.threads-1:0]                 move_enable_i,
    input move_class_e                                   move_classes_i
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
  // Each lane carries its move source and whether R1 may eliminate it
  typedef struct packed {
    logic eligible;
    areg_ref_t src;
  } payload_t;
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
  nh_move_ctrl_t move_ctrl_q;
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
    live.move = move_ctrl_q;
    thread_stop = build_q == B_RUN ? '0 : '1;
    restart = build_q == B_RESTART ? '1 : '0;
    rebuild = '0;
    rebuild.start = build_q == B_START;
  end

  // NH_MOVE_CTRL as NH_COMMIT applies it: reset clears it, and once the
  // threads run it can change in any cycle. Class 3 is refused on write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_ctrl_q <= '0;
    end else if (build_q == B_RUN && move_write_i && move_classes_i != move_class_e'(2'd3)) begin
      move_ctrl_q.enable  <= MaxThreads'(move_enable_i);
      move_ctrl_q.classes <= move_classes_i;
    end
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
  logic [Threads-1:0] r1_select;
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
      for (int unsigned k = 0; k < GroupWidth; k++) fe_tag[t][k] = '0;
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
      .r1_select_o     (r1_select),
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
  logic [Entries-1:0] move_q;
  logic [Entries-1:0][AregSelW-1:0] src_q;

  // Committed map model, per thread, class and architectural register
  preg_t [Threads-1:0][1:0][Aregs-1:0] rmt_q;

  function automatic logic [EntryW-1:0] entry_of(int unsigned thread, count_t offset);
    return EntryW'(thread * Part) + EntryW'(offset[PartW-1:0]);
  endfunction

  function automatic count_t age_of(int unsigned thread, logic [EntryW-1:0] entry);
    return count_t'((count_t'(entry[PartW-1:0]) - head_q[thread]) & count_t'(Part - 1));
  endfunction

  function automatic logic move_enabled(nh_move_ctrl_t ctrl, int unsigned thread, rclass_e rclass);
    return ctrl.enable[thread] && (ctrl.classes == MOVE_CLASS_BOTH ||
                                   (ctrl.classes == MOVE_CLASS_INT && rclass == RC_INT) ||
                                   (ctrl.classes == MOVE_CLASS_FP && rclass == RC_FP));
  endfunction

  // Environment, as the contract states it:
  // - SMT2 with both threads active, every cap at its partition size, and no
  //   LQ, SQ or scheduler limit
  // - the front end offers any uops, with a checkpoint only on a branch, and
  //   marks moves as it must (one source in src1, never to integer x0)
  // - NH_MOVE_CTRL changes in any cycle once the threads run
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

        // A marked move copies src1 within its class and never writes x0
        fe_uop[t][k].is_move = fe_uop_i[t][k].is_move && fe_uop_i[t][k].dst.valid &&
            !(fe_uop_i[t][k].dst.rclass == RC_INT && fe_uop[t][k].dst.idx == '0);
        if (fe_uop[t][k].is_move) begin
          fe_uop[t][k].op = fe_uop_i[t][k].dst.rclass == RC_INT ? OP_ALU : OP_FP;
          fe_uop[t][k].needs_ckpt = 1'b0;
          fe_uop[t][k].dst.valid = 1'b1;
          fe_uop[t][k].src1.valid = 1'b1;
          fe_uop[t][k].src1.rclass = fe_uop_i[t][k].dst.rclass;
          fe_uop[t][k].src2.valid = 1'b0;
          fe_uop[t][k].marker_begin = 1'b0;
        end

        fe_payload[t][k].src = fe_uop[t][k].src1;
        fe_payload[t][k].eligible = fe_uop[t][k].is_move && !fe_uop[t][k].fe_exc &&
            move_enabled(live.move, t, fe_uop[t][k].dst.rclass);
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
          commit[slot].move = move_q[entry];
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

  // A commit's release, and an eliminated move's increment, spend the next
  // cycle in the count stage. A release that leaves its register in no
  // committed entry frees it, and the lowest lane that frees it holds it in
  // the push stage for one more cycle, after which it is in the free count.
  localparam int unsigned EntryCntW = $clog2(Threads * Aregs + 1);

  logic [CommitWidth-1:0] release_valid_q;
  preg_ref_t [CommitWidth-1:0] release_preg_q;
  thread_t [CommitWidth-1:0] release_thread_q;
  logic [CommitWidth-1:0] inc_valid_q;
  preg_ref_t [CommitWidth-1:0] inc_preg_q;
  logic [CommitWidth-1:0] release_frees;
  logic [CommitWidth-1:0] push_valid_q;
  preg_ref_t [CommitWidth-1:0] push_preg_q;
  thread_t [CommitWidth-1:0] push_thread_q;

  function automatic logic [EntryCntW-1:0] entries_of(preg_ref_t preg);
    logic [EntryCntW-1:0] entries;
    entries = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned a = 0; a < Aregs; a++) begin
        if (rmt_q[t][preg.rclass][a] == preg.idx) entries = entries + EntryCntW'(1);
      end
    end
    return entries;
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      release_frees[s] = release_valid_q[s] && entries_of(release_preg_q[s]) == '0;
      for (int unsigned j = 0; j < s; j++) begin
        if (release_valid_q[j] && release_preg_q[j].rclass == release_preg_q[s].rclass &&
            release_preg_q[j].idx == release_preg_q[s].idx) begin
          release_frees[s] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q  <= '0;
      release_preg_q   <= '0;
      release_thread_q <= '0;
      inc_valid_q      <= '0;
      inc_preg_q       <= '0;
      push_valid_q     <= '0;
      push_preg_q      <= '0;
      push_thread_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        release_valid_q[s] <= commit[s].valid && commit[s].dst.valid && commit[s].old_dst != '0;
        release_preg_q[s].valid <= 1'b1;
        release_preg_q[s].rclass <= commit[s].dst.rclass;
        release_preg_q[s].idx <= commit[s].old_dst;
        release_thread_q[s] <= commit[s].thread;
        inc_valid_q[s] <= commit[s].valid && commit[s].move && commit[s].dst.valid &&
            commit[s].dst.idx != '0;
        inc_preg_q[s] <= commit[s].dst;
      end
      push_valid_q  <= release_frees;
      push_preg_q   <= release_preg_q;
      push_thread_q <= release_thread_q;
    end
  end

  function automatic logic live_entry(int unsigned entry);
    int unsigned owner;
    owner = entry / Part;
    return age_of(owner, EntryW'(entry)) < count_q[owner];
  endfunction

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
      move_q <= '0;
      src_q <= '0;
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
          resolved_q[disp_uop[k].rob_idx[EntryW-1:0]] <= 1'b0;
          ckpt_q[disp_uop[k].rob_idx[EntryW-1:0]] <= disp_uop[k].ckpt;
          dst_q[disp_uop[k].rob_idx[EntryW-1:0]] <= disp_uop[k].dst;
          old_dst_q[disp_uop[k].rob_idx[EntryW-1:0]] <= disp_uop[k].old_dst;
          dst_areg_q[disp_uop[k].rob_idx[EntryW-1:0]] <= disp_uop[k].dst_areg;
          move_q[disp_uop[k].rob_idx[EntryW-1:0]] <= disp_uop[k].move;
          src_q[disp_uop[k].rob_idx[EntryW-1:0]] <= disp_payload[k].src.idx[AregSelW-1:0];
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

  // Strengthening invariants for the induction, over rename, the free lists
  // and our ROB model. In program order a thread holds its committed map,
  // then its live ROB entries, then the D group, and the R2 group pops next.
  // From its committed head each list holds the registers of last cycle's
  // commits (the advance it has yet to apply), then those of the uops in
  // flight in that order, then the free registers. The releases of last
  // cycle's commits are in the count stage and those of the cycle before in
  // the push stage. During the reset build we pin the walk to the values it
  // takes from reset.
  localparam int unsigned Regs = Cfg.int_pregs;
  localparam int unsigned Slots = Regs - 1;
  localparam int unsigned Ckpts = Cfg.ckpts;
  localparam int unsigned WalkSteps = (Regs + GroupWidth - 2) / GroupWidth;
  localparam int unsigned CountW = $clog2(Aregs);

  // Encodings of the rebuild states of nh_freelist
  localparam logic [1:0] RebuildIdle = 2'd0;
  localparam logic [1:0] RebuildLaunch = 2'd2;
  localparam logic [1:0] RebuildWalk = 2'd3;

  typedef logic [PregW:0] seq_t;
  typedef logic [1:0] holders_t;

  // Last cycle's commits and thread flushes
  nh_commit_t [CommitWidth-1:0] commit_q;
  logic [Threads-1:0] thread_flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
      thread_flush_q <= '0;
    end else begin
      commit_q <= commit;
      thread_flush_q <= flush_thread_now;
    end
  end

  // Free-list state of both classes, indexed by class
  preg_t [1:0] fl_quota;
  preg_t [1:0][Threads-1:0] fl_base;
  preg_t [1:0][Threads-1:0] fl_limit;
  logic [1:0][Threads-1:0] fl_part;
  preg_t [1:0][Threads-1:0] fl_head;
  preg_t [1:0][Threads-1:0] fl_head_now;
  preg_t [1:0][Threads-1:0] fl_commit_head;
  preg_t [1:0][Threads-1:0] fl_tail;
  logic [1:0][Threads-1:0][PregW-1:0] fl_count;
  logic [1:0][Threads-1:0][PregW-1:0] fl_count_now;
  seq_t [1:0][Threads-1:0] fl_pop_seq;
  seq_t [1:0][Threads-1:0] fl_pop_seq_now;
  seq_t [1:0][Threads-1:0] fl_commit_seq;
  logic [1:0][Threads-1:0] fl_follow;
  logic [1:0][Threads-1:0][GroupCntW-1:0] fl_adv_count;
  logic [1:0][CommitWidth-1:0] fl_rel_slot;
  thread_t [1:0][CommitWidth-1:0] fl_rel_thread;
  preg_t [1:0][CommitWidth-1:0] fl_rel_data;
  logic [1:0][Threads-1:0][GroupCntW-1:0] fl_push_count;
  logic [1:0][CommitWidth-1:0] fl_push_slot;
  logic [1:0][CommitWidth-1:0][GroupCntW-1:0] fl_push_rank;
  thread_t [1:0][CommitWidth-1:0] fl_push_thread;
  preg_t [1:0][CommitWidth-1:0] fl_push_data;
  logic [1:0][CommitWidth-1:0] fl_inc_slot;
  preg_t [1:0][CommitWidth-1:0] fl_inc_data;
  logic [1:0][Regs-1:0][CountW-1:0] fl_ref_count;
  preg_t [1:0][Ckpts-1:0] fl_snap_head;
  seq_t [1:0][Ckpts-1:0] fl_snap_seq;
  preg_t [1:0][Threads-1:0][GroupWidth-1:0] fl_head_ahead;
  logic [1:0] fl_rd_idx;
  preg_t [1:0][Slots-1:0] fl_list;
  logic [1:0] fl_walking;
  logic [1:0][PregW:0] fl_walk_reg;
  logic [1:0] fl_filling;
  logic [1:0][ThreadW:0] fl_fill_thread;
  preg_t [1:0] fl_fill_pos;
  preg_t [1:0] fl_fill_end;
  logic [1:0][Regs-1:0] fl_owned;
  logic [1:0][Threads-1:0][PregW-1:0] fl_owned_count;
  logic [1:0] fl_mark_valid;
  logic [1:0][GroupWidth-1:0] fl_mark_mapped;

  // Checkpointed maps, indexed by checkpoint, class and register
  preg_t [Ckpts-1:0][1:0][Aregs-1:0] ckpt_map;

  always_comb begin
    fl_quota[RC_INT] = u_freelist.u_int.quota_q;
    fl_quota[RC_FP] = u_freelist.u_fp.quota_q;
    fl_base[RC_INT] = u_freelist.u_int.base_q;
    fl_base[RC_FP] = u_freelist.u_fp.base_q;
    fl_limit[RC_INT] = u_freelist.u_int.limit_q;
    fl_limit[RC_FP] = u_freelist.u_fp.limit_q;
    fl_part[RC_INT] = u_freelist.u_int.part_q;
    fl_part[RC_FP] = u_freelist.u_fp.part_q;
    fl_head[RC_INT] = u_freelist.u_int.head_q;
    fl_head[RC_FP] = u_freelist.u_fp.head_q;
    fl_head_now[RC_INT] = u_freelist.u_int.head_now;
    fl_head_now[RC_FP] = u_freelist.u_fp.head_now;
    fl_commit_head[RC_INT] = u_freelist.u_int.commit_head_q;
    fl_commit_head[RC_FP] = u_freelist.u_fp.commit_head_q;
    fl_tail[RC_INT] = u_freelist.u_int.tail_q;
    fl_tail[RC_FP] = u_freelist.u_fp.tail_q;
    fl_count[RC_INT] = u_freelist.u_int.count_q;
    fl_count[RC_FP] = u_freelist.u_fp.count_q;
    fl_count_now[RC_INT] = u_freelist.u_int.count_now;
    fl_count_now[RC_FP] = u_freelist.u_fp.count_now;
    fl_pop_seq[RC_INT] = u_freelist.u_int.pop_seq_q;
    fl_pop_seq[RC_FP] = u_freelist.u_fp.pop_seq_q;
    fl_pop_seq_now[RC_INT] = u_freelist.u_int.pop_seq_now;
    fl_pop_seq_now[RC_FP] = u_freelist.u_fp.pop_seq_now;
    fl_commit_seq[RC_INT] = u_freelist.u_int.commit_seq_q;
    fl_commit_seq[RC_FP] = u_freelist.u_fp.commit_seq_q;
    fl_follow[RC_INT] = u_freelist.u_int.follow_q;
    fl_follow[RC_FP] = u_freelist.u_fp.follow_q;
    fl_adv_count[RC_INT] = u_freelist.u_int.adv_count_q;
    fl_adv_count[RC_FP] = u_freelist.u_fp.adv_count_q;
    fl_rel_slot[RC_INT] = u_freelist.u_int.u_refcount.lane_rel_i;
    fl_rel_slot[RC_FP] = u_freelist.u_fp.u_refcount.lane_rel_i;
    fl_rel_thread[RC_INT] = u_freelist.u_int.u_refcount.lane_thread_i;
    fl_rel_thread[RC_FP] = u_freelist.u_fp.u_refcount.lane_thread_i;
    fl_rel_data[RC_INT] = u_freelist.u_int.u_refcount.lane_rel_preg_i;
    fl_rel_data[RC_FP] = u_freelist.u_fp.u_refcount.lane_rel_preg_i;
    fl_inc_slot[RC_INT] = u_freelist.u_int.u_refcount.lane_inc_i;
    fl_inc_slot[RC_FP] = u_freelist.u_fp.u_refcount.lane_inc_i;
    fl_inc_data[RC_INT] = u_freelist.u_int.u_refcount.lane_inc_preg_i;
    fl_inc_data[RC_FP] = u_freelist.u_fp.u_refcount.lane_inc_preg_i;
    fl_ref_count[RC_INT] = u_freelist.u_int.u_refcount.count_o;
    fl_ref_count[RC_FP] = u_freelist.u_fp.u_refcount.count_o;
    fl_push_count[RC_INT] = u_freelist.u_int.u_refcount.push_count_q;
    fl_push_count[RC_FP] = u_freelist.u_fp.u_refcount.push_count_q;
    fl_push_slot[RC_INT] = u_freelist.u_int.u_refcount.push_q;
    fl_push_slot[RC_FP] = u_freelist.u_fp.u_refcount.push_q;
    fl_push_rank[RC_INT] = u_freelist.u_int.u_refcount.push_rank_q;
    fl_push_rank[RC_FP] = u_freelist.u_fp.u_refcount.push_rank_q;
    fl_push_thread[RC_INT] = u_freelist.u_int.u_refcount.push_thread_q;
    fl_push_thread[RC_FP] = u_freelist.u_fp.u_refcount.push_thread_q;
    fl_push_data[RC_INT] = u_freelist.u_int.u_refcount.push_preg_q;
    fl_push_data[RC_FP] = u_freelist.u_fp.u_refcount.push_preg_q;
    fl_snap_head[RC_INT] = u_freelist.u_int.snap_head_q;
    fl_snap_head[RC_FP] = u_freelist.u_fp.snap_head_q;
    fl_snap_seq[RC_INT] = u_freelist.u_int.snap_seq_q;
    fl_snap_seq[RC_FP] = u_freelist.u_fp.snap_seq_q;
    fl_head_ahead[RC_INT] = u_freelist.u_int.head_ahead_q;
    fl_head_ahead[RC_FP] = u_freelist.u_fp.head_ahead_q;
    fl_rd_idx[RC_INT] = u_freelist.u_int.rd_idx_q;
    fl_rd_idx[RC_FP] = u_freelist.u_fp.rd_idx_q;
    fl_walking[RC_INT] = u_freelist.u_int.u_walk.walking_q;
    fl_walking[RC_FP] = u_freelist.u_fp.u_walk.walking_q;
    fl_walk_reg[RC_INT] = u_freelist.u_int.u_walk.walk_reg_q;
    fl_walk_reg[RC_FP] = u_freelist.u_fp.u_walk.walk_reg_q;
    fl_filling[RC_INT] = u_freelist.u_int.u_walk.filling_q;
    fl_filling[RC_FP] = u_freelist.u_fp.u_walk.filling_q;
    fl_fill_thread[RC_INT] = u_freelist.u_int.u_walk.fill_thread_q;
    fl_fill_thread[RC_FP] = u_freelist.u_fp.u_walk.fill_thread_q;
    fl_fill_pos[RC_INT] = u_freelist.u_int.u_walk.fill_pos_q;
    fl_fill_pos[RC_FP] = u_freelist.u_fp.u_walk.fill_pos_q;
    fl_fill_end[RC_INT] = u_freelist.u_int.u_walk.fill_end_q;
    fl_fill_end[RC_FP] = u_freelist.u_fp.u_walk.fill_end_q;
    fl_owned[RC_INT] = u_freelist.u_int.u_walk.owned_q;
    fl_owned[RC_FP] = u_freelist.u_fp.u_walk.owned_q;
    fl_owned_count[RC_INT] = u_freelist.u_int.u_walk.owned_count_q;
    fl_owned_count[RC_FP] = u_freelist.u_fp.u_walk.owned_count_q;
    fl_mark_valid[RC_INT] = u_freelist.u_int.u_walk.mark_valid_q;
    fl_mark_valid[RC_FP] = u_freelist.u_fp.u_walk.mark_valid_q;
    fl_mark_mapped[RC_INT] = u_freelist.u_int.u_walk.mark_mapped_q;
    fl_mark_mapped[RC_FP] = u_freelist.u_fp.u_walk.mark_mapped_q;
    for (int unsigned p = 0; p < Slots; p++) begin
      fl_list[RC_INT][p] = u_freelist.u_int.list_q[p];
      fl_list[RC_FP][p]  = u_freelist.u_fp.list_q[p];
    end
    for (int unsigned k = 0; k < Ckpts; k++) begin
      for (int unsigned a = 0; a < Aregs; a++) begin
        ckpt_map[k][RC_INT][a] = u_rename.u_map.ckpt_int_q[k][a];
        ckpt_map[k][RC_FP][a]  = u_rename.u_map.ckpt_fp_q[k][a];
      end
    end
  end

  // Position in a thread's list a number of steps past a pointer
  function automatic preg_t wrap(int unsigned thread, preg_t ptr, seq_t step);
    logic [PregW+1:0] sum;
    sum = (PregW + 2)'(ptr) + (PregW + 2)'(step);
    if (sum >= (PregW + 2)'((thread + 1) * Quota)) sum = sum - (PregW + 2)'(Quota);
    return sum[PregW-1:0];
  endfunction

  // Steps from a pointer to a position of the same thread's list
  function automatic seq_t steps(preg_t position, preg_t from);
    if (position >= from) return seq_t'(position - from);
    return seq_t'(position + preg_t'(Quota) - from);
  endfunction

  // A uop as the environment above shapes it
  function automatic logic shaped(nh_uop_t uop);
    logic ok;
    ok = 32'(uop.src1.idx) < Aregs && 32'(uop.src2.idx) < Aregs && 32'(uop.dst.idx) < Aregs;
    if (uop.is_move) begin
      ok = ok && uop.dst.valid && !(uop.dst.rclass == RC_INT && uop.dst.idx == '0) &&
          uop.op == (uop.dst.rclass == RC_INT ? OP_ALU : OP_FP) && !uop.needs_ckpt &&
          uop.src1.valid && uop.src1.rclass == uop.dst.rclass && !uop.src2.valid && !uop.marker_begin;
    end else begin
      ok = ok && uop.needs_ckpt == (uop.op == OP_BRANCH) && !(uop.op == OP_BRANCH && uop.dst.valid);
    end
    return ok;
  endfunction

  function automatic logic legal(preg_t preg);
    return preg != '0 && 32'(preg) < Regs;
  endfunction

  // Register states
  logic reg_ok;
  logic states_ok;
  logic quota_ok;
  logic map_ok;
  logic [Threads-1:0][1:0][PregW-1:0] owned;
  logic [Threads-1:0][1:0][PregW-1:0] committed_regs;
  logic [Threads-1:0][1:0][PregW-1:0] releasing_regs;
  logic [1:0][Slots-1:0] list_free;
  logic [1:0][Regs-1:0] held;

  typedef logic signed [EntryCntW+1:0] sum_t;

  always_comb begin
    states_ok = 1'b1;
    owned = '0;
    committed_regs = '0;
    releasing_regs = '0;
    held = '0;

    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned a = 0; a < Aregs; a++) begin
          if (32'(rmt_q[t][c][a]) >= Regs) states_ok = 1'b0;
        end
      end
    end

    // Free slots of each list, from the pop head after a pending follow
    list_free = '0;
    for (int unsigned c = 0; c < 2; c++) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        for (int unsigned p = t * Quota; p < (t + 1) * Quota; p++) begin
          list_free[c][p] = 32'(steps(preg_t'(p), fl_head_now[c][t])) < 32'(fl_count_now[c][t]);
          if (list_free[c][p] && !legal(fl_list[c][p])) states_ok = 1'b0;
        end
      end
    end

    for (int unsigned c = 0; c < 2; c++) begin
      for (int unsigned p = 1; p < Regs; p++) begin
        logic [EntryCntW-1:0] entries;
        logic [GroupCntW-1:0] incs;
        logic [GroupCntW-1:0] rels;
        logic [Threads-1:0] map_threads;
        logic [Threads-1:0] flight_threads;
        logic [Threads-1:0] release_threads;
        logic [Threads-1:0] push_threads;
        logic flight;
        logic reserve;
        logic pushed;
        logic twice;
        logic committed;
        logic releasing;
        logic [2:0] states;
        sum_t sum;
        entries = '0;
        incs = '0;
        rels = '0;
        map_threads = '0;
        flight_threads = '0;
        release_threads = '0;
        push_threads = '0;
        flight = 1'b0;
        reserve = 32'(p) > Threads * Quota;
        pushed = 1'b0;
        twice = 1'b0;

        // Committed entries
        for (int unsigned t = 0; t < Threads; t++) begin
          for (int unsigned a = 0; a < Aregs; a++) begin
            if (rmt_q[t][c][a] == preg_t'(p)) begin
              entries = entries + EntryCntW'(1);
              map_threads[t] = 1'b1;
            end
          end
        end

        // Popped by a live ROB entry or a D lane. An eliminated move pops nothing.
        for (int unsigned e = 0; e < Entries; e++) begin
          if (live_entry(e) && disp_q[e] && dst_q[e].valid && !move_q[e] &&
              dst_q[e].rclass == rclass_e'(c) && dst_q[e].idx == preg_t'(p)) begin
            twice = twice || flight;
            flight = 1'b1;
            flight_threads[e/Part] = 1'b1;
          end
        end
        for (int unsigned j = 0; j < GroupWidth; j++) begin
          if (disp_raw_valid[j] && disp_uop[j].dst.valid && !disp_uop[j].move &&
              disp_uop[j].dst.rclass == rclass_e'(c) && disp_uop[j].dst.idx == preg_t'(p)) begin
            twice = twice || flight;
            flight = 1'b1;
            flight_threads[disp_uop[j].thread[0]] = 1'b1;
          end
        end

        // Count and push stages
        for (int unsigned s = 0; s < CommitWidth; s++) begin
          if (inc_valid_q[s] && inc_preg_q[s].rclass == rclass_e'(c) && inc_preg_q[s].idx == preg_t'(p))
            incs = incs + GroupCntW'(1);
          if (release_valid_q[s] && release_preg_q[s].rclass == rclass_e'(c) &&
              release_preg_q[s].idx == preg_t'(p)) begin
            rels = rels + GroupCntW'(1);
            release_threads[release_thread_q[s][0]] = 1'b1;
          end
          if (push_valid_q[s] && push_preg_q[s].rclass == rclass_e'(c) &&
              push_preg_q[s].idx == preg_t'(p)) begin
            twice = twice || pushed;
            pushed = 1'b1;
            push_threads[push_thread_q[s][0]] = 1'b1;
          end
        end

        // At most one state other than free, and one thread. The reserve
        // register counts as free.
        committed = entries != '0;
        releasing = rels != '0 && entries == '0;
        states = 3'(committed) + 3'(flight) + 3'(releasing) + 3'(pushed) + 3'(reserve);
        held[c][p] = states != '0;
        if (states > 3'd1 || twice) states_ok = 1'b0;
        if ($countones(map_threads | flight_threads | (releasing ? release_threads : '0) | push_threads) > 1)
          states_ok = 1'b0;
        if (rels != '0 && $countones(release_threads) > 1) states_ok = 1'b0;

        // The count agrees with the state
        sum = sum_t'(fl_ref_count[c][p]) + sum_t'(incs) - sum_t'(rels);
        if (committed) begin
          if (sum != sum_t'(entries) - sum_t'(1)) states_ok = 1'b0;
        end else if (releasing) begin
          if (sum != -sum_t'(1)) states_ok = 1'b0;
        end else if (fl_ref_count[c][p] != '0 || incs != '0 || rels != '0) begin
          states_ok = 1'b0;
        end

        // Distinct registers held per thread
        for (int unsigned t = 0; t < Threads; t++) begin
          if (map_threads[t] || flight_threads[t] || (releasing && release_threads[t]) ||
              push_threads[t]) begin
            owned[t][c] = owned[t][c] + PregW'(1);
          end
          if (map_threads[t]) committed_regs[t][c] = committed_regs[t][c] + PregW'(1);
          if (releasing && release_threads[t]) releasing_regs[t][c] = releasing_regs[t][c] + PregW'(1);
        end
      end

      // Register 0 is never counted, freed or popped
      if (fl_ref_count[c][0] != '0) states_ok = 1'b0;
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        if ((fl_inc_slot[c][s] && !legal(fl_inc_data[c][s])) ||
            (fl_rel_slot[c][s] && !legal(fl_rel_data[c][s])) ||
            (fl_push_slot[c][s] && !legal(fl_push_data[c][s]))) begin
          states_ok = 1'b0;
        end
      end
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (live_entry(e) && disp_q[e] && dst_q[e].valid && (move_q[e] ? 32'(dst_q[e].idx) >= Regs :
                                                           !legal(dst_q[e].idx))) begin
        states_ok = 1'b0;
      end
    end
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      if (disp_raw_valid[j] && disp_uop[j].dst.valid &&
          (disp_uop[j].move ? 32'(disp_uop[j].dst.idx) >= Regs : !legal(disp_uop[j].dst.idx))) begin
        states_ok = 1'b0;
      end
    end
    if (build_q != B_RUN) states_ok = 1'b1;
  end

  // The free slots of the lists hold exactly the registers in no other
  // state, each once. Following the list contents is the costly part of the
  // bounded proof, and yices could not do it at depth 16 in 20 minutes.
  logic free_ok;

  always_comb begin
    free_ok = 1'b1;
    for (int unsigned c = 0; c < 2; c++) begin
      for (int unsigned p = 1; p < Regs; p++) begin
        logic listed;
        logic twice;
        listed = 1'b0;
        twice  = 1'b0;
        for (int unsigned q = 0; q < Threads * Quota; q++) begin
          if (list_free[c][q] && fl_list[c][q] == preg_t'(p)) begin
            twice  = twice || listed;
            listed = 1'b1;
          end
        end
        if (twice || listed == held[c][p]) free_ok = 1'b0;
      end
    end
    if (build_q != B_RUN) free_ok = 1'b1;
  end

  // Free count plus the distinct registers held is the quota. The free count
  // of a thread flushed in this cycle may still be net of a pop that the
  // flush cancels, so we check it again from the next cycle.
  always_comb begin
    quota_ok = 1'b1;
    for (int unsigned t = 0; t < Threads; t++) begin
      logic [PregW-1:0] pops_int;
      logic [PregW-1:0] pops_fp;
      pops_int = '0;
      pops_fp  = '0;
      if (fl_pop_valid && fl_pop_thread == thread_t'(t)) begin
        for (int unsigned k = 0; k < GroupWidth; k++) begin
          pops_int = pops_int + PregW'(pop_int[k]);
          pops_fp  = pops_fp + PregW'(pop_fp[k]);
        end
      end
      if (build_q == B_RUN && !flush[t].valid) begin
        if (avail_int[t] + pops_int + owned[t][RC_INT] != PregW'(Quota)) quota_ok = 1'b0;
        if (avail_fp[t] + pops_fp + owned[t][RC_FP] != PregW'(Quota)) quota_ok = 1'b0;
      end
    end
  end

  // A thread's mapping of a register before D lane k, over its committed
  // map, its live ROB entries and the older lanes of the D group
  function automatic preg_t mapping(int unsigned thread, rclass_e rclass, logic [AregSelW-1:0] areg,
                                    int unsigned lane);
    preg_t preg;
    preg = rmt_q[thread][rclass][areg];
    for (int unsigned i = 0; i < Part; i++) begin
      logic [EntryW-1:0] entry;
      entry = entry_of(thread, head_q[thread] + count_t'(i));
      if (count_t'(i) < count_q[thread] && disp_q[entry] && dst_q[entry].valid &&
          dst_q[entry].rclass == rclass && dst_areg_q[entry].idx[AregSelW-1:0] == areg) begin
        preg = dst_q[entry].idx;
      end
    end
    for (int unsigned j = 0; j < lane; j++) begin
      if (disp_uop[j].valid && disp_uop[j].dst.valid && disp_uop[j].dst.rclass == rclass &&
          disp_uop[j].dst_areg.idx[AregSelW-1:0] == areg) begin
        preg = disp_uop[j].dst.idx;
      end
    end
    return preg;
  endfunction

  // The superseded register of a renamed uop is its destination's mapping.
  // An eliminated move must have been eligible in R1 and shares its source's
  // mapping.
  always_comb begin
    map_ok = 1'b1;
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      int unsigned t;
      t = 32'(disp_uop[k].thread[0]);
      if (disp_uop[k].valid && disp_uop[k].dst.valid &&
          disp_uop[k].old_dst != mapping(
              t, disp_uop[k].dst.rclass, disp_uop[k].dst_areg.idx[AregSelW-1:0], k
          )) begin
        map_ok = 1'b0;
      end
      if (disp_uop[k].valid && disp_uop[k].move) begin
        if (!disp_payload[k].eligible || !disp_uop[k].dst.valid ||
            disp_uop[k].dst.rclass != disp_payload[k].src.rclass ||
            disp_uop[k].dst.idx != mapping(
                t, disp_payload[k].src.rclass, disp_payload[k].src.idx[AregSelW-1:0], k
            )) begin
          map_ok = 1'b0;
        end
      end
    end
  end

  assign reg_ok = states_ok && quota_ok && map_ok;

  logic build_ok;
  logic list_ok;
  logic group_ok;
  logic order_ok;
  logic ckpt_ok;

  // Reset build and commit bookkeeping
  always_comb begin
    build_ok = 1'b1;

    // Nothing renames, commits or flushes before the threads start
    if (build_q != B_RUN) begin
      if (count_q != '0 || rmt_q != '0 || release_valid_q != '0 || push_valid_q != '0 ||
          thread_flush_q != '0) begin
        build_ok = 1'b0;
      end
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        if (commit_q[s].valid) build_ok = 1'b0;
      end
      if (u_rename.r2_valid_q || u_rename.ckpt_busy_q != '0 || u_rename.ckpt_used_q != '0 ||
          u_rename.u_map.map_int_q != '0 || u_rename.u_map.map_fp_q != '0 ||
          u_rename.u_map.rmt_int_q != '0 || u_rename.u_map.rmt_fp_q != '0) begin
        build_ok = 1'b0;
      end
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        if (u_rename.disp_q[j].valid) build_ok = 1'b0;
      end
    end

    // Rebuild sequence of the free lists
    case (build_q)
      B_START: if (u_freelist.state_q != RebuildIdle || u_freelist.built_q) build_ok = 1'b0;
      B_WAIT: begin
        if (!(u_freelist.state_q inside {RebuildLaunch, RebuildWalk}) || u_freelist.built_q) begin
          build_ok = 1'b0;
        end
      end
      default: if (u_freelist.state_q != RebuildIdle || !u_freelist.built_q) build_ok = 1'b0;
    endcase

    for (int unsigned c = 0; c < 2; c++) begin
      logic launched;
      launched = build_q != B_START && !(build_q == B_WAIT && u_freelist.state_q == RebuildLaunch);
      if (build_q != B_RUN && (fl_rel_slot[c] != '0 || fl_push_slot[c] != '0 ||
                               fl_push_count[c] != '0 || fl_adv_count[c] != '0 ||
                               fl_follow[c] != '0)) begin
        build_ok = 1'b0;
      end
      if (build_q != B_RUN && (fl_owned[c] != '0 || fl_owned_count[c] != '0)) build_ok = 1'b0;
      // No thread continues through a rebuild here, so the mark never runs
      if (fl_mark_valid[c] || fl_mark_mapped[c] != '0) build_ok = 1'b0;
      if (fl_walking[c] && !(build_q == B_WAIT && u_freelist.state_q == RebuildWalk)) begin
        build_ok = 1'b0;
      end

      // Geometry of SMT2, set by the clear
      if (build_q != B_START) begin
        if (fl_quota[c] != preg_t'(Quota)) build_ok = 1'b0;
        for (int unsigned t = 0; t < Threads; t++) begin
          if (fl_base[c][t] != preg_t'(t * Quota) || fl_limit[c][t] != preg_t'((t + 1) * Quota) ||
              !fl_part[c][t]) begin
            build_ok = 1'b0;
          end
        end
      end

      // The walk writes register r at position r - 1, four a cycle, and the
      // last register is left out as the reserve
      if (fl_walking[c]) begin
        if (fl_walk_reg[c][1:0] != 2'd1 || 32'(fl_walk_reg[c]) > 1 + GroupWidth * (WalkSteps - 1) ||
            !fl_filling[c] || 32'(fl_fill_pos[c]) != 32'(fl_walk_reg[c]) - 1 ||
            32'(fl_fill_thread[c]) != (32'(fl_walk_reg[c]) > Quota ? 1 : 0) ||
            32'(fl_fill_end[c]) != (32'(fl_fill_thread[c]) + 1) * Quota) begin
          build_ok = 1'b0;
        end
      end
      for (int unsigned p = 0; p < Slots; p++) begin
        if (launched && build_q != B_RUN && (!fl_walking[c] || p + 1 < 32'(fl_walk_reg[c])) &&
            p < Threads * Quota && fl_list[c][p] != preg_t'(p + 1)) begin
          build_ok = 1'b0;
        end
      end
      if (launched && build_q != B_RUN) begin
        for (int unsigned t = 0; t < Threads; t++) begin
          if (fl_head[c][t] != preg_t'(t * Quota) || fl_commit_head[c][t] != preg_t'(t * Quota) ||
              fl_tail[c][t] != preg_t'(t * Quota) || fl_count[c][t] != PregW'(Quota) ||
              fl_pop_seq[c][t] != '0 || fl_commit_seq[c][t] != '0) begin
            build_ok = 1'b0;
          end
        end
      end
    end

    // The releases, increments and advance pending in the lists are last
    // cycle's commits, and the pushes are the releases of the cycle before
    // that freed their register. An eliminated move advances nothing.
    for (int unsigned c = 0; c < 2; c++) begin
      logic [Threads-1:0][GroupCntW-1:0] pushes;
      logic [Threads-1:0][GroupCntW-1:0] advances;
      pushes   = '0;
      advances = '0;
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        logic written;
        logic advance;
        logic release_now;
        logic increment;
        written = commit_q[s].valid && commit_q[s].dst.valid && commit_q[s].dst.rclass == rclass_e'(c);
        advance = written && !commit_q[s].move;
        release_now = written && commit_q[s].old_dst != '0;
        increment = written && commit_q[s].move && commit_q[s].dst.idx != '0;
        if (commit_q[s].valid && 32'(commit_q[s].thread) >= Threads) build_ok = 1'b0;
        if (fl_rel_slot[c][s] != release_now || fl_inc_slot[c][s] != increment) build_ok = 1'b0;
        if ((release_now || increment) && fl_rel_thread[c][s] != commit_q[s].thread) build_ok = 1'b0;
        if (release_now && fl_rel_data[c][s] != commit_q[s].old_dst) build_ok = 1'b0;
        if (increment && fl_inc_data[c][s] != commit_q[s].dst.idx) build_ok = 1'b0;
        if (advance) begin
          advances[commit_q[s].thread[0]] = advances[commit_q[s].thread[0]] + GroupCntW'(1);
        end
      end
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        logic push;
        push = push_valid_q[s] && push_preg_q[s].rclass == rclass_e'(c);
        if (push_valid_q[s] && 32'(push_thread_q[s]) >= Threads) build_ok = 1'b0;
        if (fl_push_slot[c][s] != push) build_ok = 1'b0;
        if (push && (fl_push_data[c][s] != push_preg_q[s].idx ||
                     fl_push_thread[c][s] != push_thread_q[s] ||
                     fl_push_rank[c][s] != pushes[push_thread_q[s][0]])) begin
          build_ok = 1'b0;
        end
        if (push) pushes[push_thread_q[s][0]] = pushes[push_thread_q[s][0]] + GroupCntW'(1);
      end
      if (fl_push_count[c] != pushes || fl_adv_count[c] != advances) build_ok = 1'b0;
      if (fl_follow[c] != thread_flush_q) build_ok = 1'b0;
      if (build_q != B_RUN && fl_ref_count[c] != '0) build_ok = 1'b0;
    end
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      logic release_now;
      logic increment;
      release_now = commit_q[s].valid && commit_q[s].dst.valid && commit_q[s].old_dst != '0;
      increment = commit_q[s].valid && commit_q[s].move && commit_q[s].dst.valid &&
          commit_q[s].dst.idx != '0;
      if (release_valid_q[s] != release_now || inc_valid_q[s] != increment) build_ok = 1'b0;
      if (release_now && (release_preg_q[s].rclass != commit_q[s].dst.rclass ||
                          release_preg_q[s].idx != commit_q[s].old_dst ||
                          release_thread_q[s] != commit_q[s].thread)) begin
        build_ok = 1'b0;
      end
      if (increment && inc_preg_q[s] != commit_q[s].dst) build_ok = 1'b0;
      if (commit_q[s].valid && commit_q[s].move && !commit_q[s].dst.valid) build_ok = 1'b0;
    end
    if (build_q != B_RUN && move_ctrl_q != '0) build_ok = 1'b0;
  end

  // List pointers and counts
  always_comb begin
    list_ok = 1'b1;
    begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned t = 0; t < Threads; t++) begin
          seq_t in_flight;
          seq_t in_flight_now;
          in_flight = fl_pop_seq[c][t] - fl_commit_seq[c][t];
          in_flight_now = fl_pop_seq_now[c][t] - fl_commit_seq[c][t];
          if (fl_head[c][t] < preg_t'(t * Quota) || fl_head[c][t] >= preg_t'((t + 1) * Quota) ||
              fl_commit_head[c][t] < preg_t'(t * Quota) ||
              fl_commit_head[c][t] >= preg_t'((t + 1) * Quota) ||
              fl_tail[c][t] < preg_t'(t * Quota) || fl_tail[c][t] >= preg_t'((t + 1) * Quota)) begin
            list_ok = 1'b0;
          end
          if (32'(in_flight) > Quota || 32'(fl_count[c][t]) > Quota ||
              32'(in_flight_now) + 32'(fl_count_now[c][t]) > Quota ||
              32'(in_flight_now) < 32'(fl_adv_count[c][t])) begin
            list_ok = 1'b0;
          end
          if (fl_head[c][t] != wrap(
                  t, fl_commit_head[c][t], in_flight
              ) || fl_tail[c][t] != wrap(
                  t, fl_head[c][t], seq_t'(fl_count[c][t])
              )) begin
            list_ok = 1'b0;
          end
          if (32'(in_flight_now) - 32'(fl_adv_count[c][t]) + 32'(fl_count_now[c][t]) +
              32'(releasing_regs[t][c]) + 32'(fl_push_count[c][t]) + 32'(committed_regs[t][c]) !=
              Quota) begin
            list_ok = 1'b0;
          end
          for (int unsigned k = 0; k < GroupWidth; k++) begin
            if (fl_head_ahead[c][t][k] != wrap(t, fl_head[c][t], seq_t'(k))) list_ok = 1'b0;
          end
        end
        if (u_rename.r2_valid_q && fl_rd_idx[c] != u_rename.r2_thread_q[0]) list_ok = 1'b0;
      end
    end
    if (build_q != B_RUN) list_ok = 1'b1;
  end

  // ROB model, D group and R2 group
  always_comb begin
    int unsigned group_thread;
    count_t group_size;
    logic open;
    int unsigned r2_thread;
    logic [GroupCntW-1:0] lanes;
    logic [GroupCntW-1:0] int_rank;
    logic [GroupCntW-1:0] fp_rank;
    logic r2_ok;
    logic [GroupWidth-1:0] r2_move;
    logic [GroupWidth-1:0] r2_write;
    group_ok = 1'b1;

    for (int unsigned t = 0; t < Threads; t++) begin
      if (32'(head_q[t]) >= Part || 32'(count_q[t]) > Part) group_ok = 1'b0;
      if (thread_flush_q[t] && count_q[t] != '0) group_ok = 1'b0;
    end

    // The D group is a prefix of lanes of one thread, in the youngest
    // entries of its partition, which are exactly the undispatched ones
    group_thread = 32'(u_rename.disp_q[0].thread);
    group_size = '0;
    open = 1'b1;
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      if (u_rename.disp_q[j].valid) begin
        if (!open || 32'(u_rename.disp_q[j].thread) != group_thread) group_ok = 1'b0;
        group_size = group_size + count_t'(1);
      end else begin
        open = 1'b0;
      end
    end
    if (group_size != '0) begin
      if (group_thread >= Threads || thread_flush_q[group_thread[0]] ||
          group_size > count_q[group_thread[0]]) begin
        group_ok = 1'b0;
      end
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        if (u_rename.disp_q[j].valid && u_rename.disp_q[j].rob_idx != rob_idx_t'(entry_of(
                32'(group_thread[0]),
                head_q[group_thread[0]] + count_q[group_thread[0]] - group_size + count_t'(j)
            ))) begin
          group_ok = 1'b0;
        end
      end
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned i = 0; i < Part; i++) begin
        logic [EntryW-1:0] entry;
        logic in_group;
        entry = entry_of(t, head_q[t] + count_t'(i));
        in_group = group_size != '0 && group_thread == t && count_t'(i) >= count_q[t] - group_size;
        if (count_t'(i) < count_q[t] && disp_q[entry] == in_group) group_ok = 1'b0;
      end
    end

    // The R2 group: a prefix of lanes that fits in the ROB and the free
    // lists, with eliminated moves, ranks and destination bypass as R1 worked
    // them out. A move is not eliminated when its source comes from an older
    // eliminated move of the group, that is, when the youngest older lane
    // that writes its source is one.
    r2_thread = 32'(u_rename.r2_thread_q);
    r2_move = '0;
    r2_write = '0;
    lanes = '0;
    int_rank = '0;
    fp_rank = '0;
    open = 1'b1;
    r2_ok = 1'b1;
    if (r2_thread >= Threads || thread_flush_q[r2_thread[0]] || !u_rename.r2_uop_q[0].valid)
      r2_ok = 1'b0;
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      nh_uop_t uop;
      logic want_int;
      logic want_fp;
      logic writes;
      logic [GroupWidth-1:0] bypass;
      uop = u_rename.r2_uop_q[j];
      if (uop.valid && !open) r2_ok = 1'b0;
      if (!uop.valid) open = 1'b0;
      if (uop.valid) lanes = lanes + GroupCntW'(1);
      writes = uop.valid && uop.dst.valid && !(uop.dst.rclass == RC_INT && uop.dst.idx == '0);
      r2_write[j] = writes;
      r2_move[j] = uop.valid && u_rename.r2_payload_q[j].eligible;
      for (int unsigned i = 0; i < j; i++) begin
        if (r2_write[i] && u_rename.r2_uop_q[i].dst.rclass == u_rename.r2_payload_q[j].src.rclass &&
            u_rename.r2_uop_q[i].dst.idx == u_rename.r2_payload_q[j].src.idx) begin
          r2_move[j] = uop.valid && u_rename.r2_payload_q[j].eligible && !r2_move[i];
        end
      end
      if (u_rename.r2_elim_q[j] != r2_move[j]) r2_ok = 1'b0;
      want_int = writes && uop.dst.rclass == RC_INT && !r2_move[j];
      want_fp = writes && uop.dst.rclass == RC_FP && !r2_move[j];
      if (u_rename.r2_pop_int_q[j] != want_int || u_rename.r2_pop_fp_q[j] != want_fp) r2_ok = 1'b0;
      if (writes && 32'(uop.dst.idx) >= Aregs) r2_ok = 1'b0;
      if (u_rename.r2_int_rank_q[j] != int_rank[1:0] || u_rename.r2_fp_rank_q[j] != fp_rank[1:0]) begin
        r2_ok = 1'b0;
      end
      int_rank = int_rank + GroupCntW'(want_int);
      fp_rank  = fp_rank + GroupCntW'(want_fp);
      bypass   = '0;
      for (int unsigned i = 0; i < j; i++) begin
        if ((u_rename.r2_pop_int_q[i] || u_rename.r2_pop_fp_q[i] || r2_move[i]) &&
            u_rename.r2_uop_q[i].dst.rclass == uop.dst.rclass &&
            u_rename.r2_uop_q[i].dst.idx == uop.dst.idx) begin
          bypass = GroupWidth'(1) << i;
        end
      end
      if (!writes) bypass = '0;
      if (u_rename.r2_bypass_q[j][2] != bypass) r2_ok = 1'b0;

      // Source bypass and the payload, which an eliminated move copies
      for (int unsigned f = 0; f < 2; f++) begin
        areg_ref_t field;
        logic [GroupWidth-1:0] source_bypass;
        field = (f == 0) ? uop.src1 : uop.src2;
        source_bypass = '0;
        for (int unsigned i = 0; i < j; i++) begin
          if (r2_write[i] && field.valid && u_rename.r2_uop_q[i].dst.rclass == field.rclass &&
              u_rename.r2_uop_q[i].dst.idx == field.idx) begin
            source_bypass = GroupWidth'(1) << i;
          end
        end
        if (u_rename.r2_bypass_q[j][f] != source_bypass) r2_ok = 1'b0;
      end
      if (!shaped(uop)) r2_ok = 1'b0;
      if (u_rename.r2_payload_q[j].src != uop.src1 ||
          (u_rename.r2_payload_q[j].eligible && (!uop.is_move || uop.fe_exc))) begin
        r2_ok = 1'b0;
      end
    end
    if (u_rename.r2_ckpt_valid_q && (!u_rename.r2_uop_q[u_rename.r2_ckpt_slot_q].valid ||
                                     32'(u_rename.r2_ckpt_q) >= Ckpts)) begin
      r2_ok = 1'b0;
    end
    if (32'(count_q[r2_thread[0]]) + 32'(lanes) > Part) r2_ok = 1'b0;
    if (32'(int_rank) > 32'(fl_count_now[RC_INT][r2_thread[0]]) ||
        32'(fp_rank) > 32'(fl_count_now[RC_FP][r2_thread[0]])) begin
      r2_ok = 1'b0;
    end
    if (u_rename.r2_valid_q && !r2_ok) group_ok = 1'b0;
  end

  // Program order per thread: the list holds the destinations in flight
  // from its committed head past the pending advance, and the old
  // destination, checkpointed map, list snapshot and branch mask of each uop
  // are those of the uops before it
  holders_t [Ckpts-1:0] ckpt_holders;
  logic [GroupWidth-1:0] d_move;

  always_comb begin
    order_ok = 1'b1;
    ckpt_ok = 1'b1;
    ckpt_holders = '0;

    // The D group's eliminated moves, by the rule of R1
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      d_move[j] = u_rename.disp_q[j].valid && disp_payload[j].eligible;
      for (int unsigned i = 0; i < j; i++) begin
        if (u_rename.disp_q[i].valid && u_rename.disp_q[i].dst.valid &&
            u_rename.disp_q[i].dst.rclass == disp_payload[j].src.rclass &&
            u_rename.disp_q[i].dst_areg.idx == disp_payload[j].src.idx) begin
          d_move[j] = u_rename.disp_q[j].valid && disp_payload[j].eligible && !d_move[i];
        end
      end
    end

    for (int unsigned t = 0; t < Threads; t++) begin
      preg_t [1:0][Aregs-1:0] expected;
      seq_t [1:0] rank;
      br_mask_t older;
      expected = rmt_q[t];
      rank = '0;
      older = '0;

      for (int unsigned i = 0; i < Part + GroupWidth; i++) begin
        logic in_rob;
        logic in_group;
        logic [EntryW-1:0] entry;
        preg_ref_t dst;
        areg_ref_t dst_areg;
        preg_t old_dst;
        logic branch;
        logic move;
        logic [AregSelW-1:0] source;
        ckpt_t ckpt;
        logic [AregSelW-1:0] areg;
        int unsigned lane;
        lane = (i >= Part) ? i - Part : 0;
        entry = entry_of(t, head_q[t] + count_t'(i));
        in_rob = i < Part && count_t'(i) < count_q[t] && disp_q[entry];
        in_group = i >= Part && u_rename.disp_q[lane].valid &&
            32'(u_rename.disp_q[lane].thread) == t;
        if (i < Part) begin
          dst = dst_q[entry];
          dst_areg = dst_areg_q[entry];
          old_dst = old_dst_q[entry];
          move = move_q[entry];
          source = src_q[entry];
          branch = ckpt_valid_q[entry] && !resolved_q[entry];
          ckpt = ckpt_q[entry];
        end else begin
          dst = u_rename.disp_q[lane].dst;
          dst_areg = u_rename.disp_q[lane].dst_areg;
          old_dst = u_rename.disp_q[lane].old_dst;
          move = u_rename.disp_q[lane].move;
          source = disp_payload[lane].src.idx[AregSelW-1:0];
          branch = u_rename.disp_q[lane].ckpt_valid;
          ckpt = u_rename.disp_q[lane].ckpt;
          if (in_group && u_rename.disp_q[lane].br_mask != older) ckpt_ok = 1'b0;
        end
        areg = dst_areg.idx[AregSelW-1:0];

        if (in_group && move != d_move[lane]) order_ok = 1'b0;
        if ((in_rob || in_group) && move && !dst.valid) order_ok = 1'b0;

        // A popped destination is the next one in the list, and an
        // eliminated move shares its source's mapping
        if ((in_rob || in_group) && dst.valid) begin
          if (!dst_areg.valid || dst_areg.rclass != dst.rclass || 32'(dst_areg.idx) >= Aregs ||
              (dst.rclass == RC_INT && dst_areg.idx == '0) ||
              (move ? 32'(dst.idx) >= Regs : !legal(dst.idx))) begin
            order_ok = 1'b0;
          end
          if (old_dst != expected[dst.rclass][areg]) order_ok = 1'b0;
          if (move) begin
            if (dst.idx != expected[dst.rclass][source]) order_ok = 1'b0;
          end else begin
            if (fl_list[dst.rclass][wrap(
                    t,
                    fl_commit_head[dst.rclass][t],
                    seq_t'(fl_adv_count[dst.rclass][t])+rank[dst.rclass]
                )] != dst.idx) begin
              order_ok = 1'b0;
            end
            rank[dst.rclass] = rank[dst.rclass] + seq_t'(1);
          end
          expected[dst.rclass][areg] = dst.idx;
        end

        if ((in_rob || in_group) && branch) begin
          if (32'(ckpt) >= Ckpts) begin
            ckpt_ok = 1'b0;
          end else begin
            ckpt_holders[ckpt[1:0]] = ckpt_holders[ckpt[1:0]] + holders_t'(1);
            if (!u_rename.ckpt_busy_q[ckpt[1:0]] || 32'(u_rename.ckpt_owner_q[ckpt[1:0]]) != t ||
                u_rename.ckpt_mask_q[ckpt[1:0]] != older || ckpt_map[ckpt[1:0]] != expected) begin
              ckpt_ok = 1'b0;
            end
            for (int unsigned c = 0; c < 2; c++) begin
              if (fl_snap_seq[c][ckpt[1:0]] != fl_commit_seq[c][t] + seq_t'(fl_adv_count[c][t]) + rank[c] ||
                  fl_snap_head[c][ckpt[1:0]] != wrap(
                      t, fl_commit_head[c][t], seq_t'(fl_adv_count[c][t]) + rank[c]
                  )) begin
                ckpt_ok = 1'b0;
              end
            end
            older[ckpt] = 1'b1;
          end
        end
      end

      // The speculative map is that of the youngest uop, and the list holds
      // exactly the uops in flight past the advance
      if (build_q == B_RUN) begin
        if (u_rename.u_map.map_int_q[t] != expected[RC_INT] ||
            u_rename.u_map.map_fp_q[t] != expected[RC_FP] ||
            u_rename.u_map.rmt_int_q[t] != rmt_q[t][RC_INT] ||
            u_rename.u_map.rmt_fp_q[t] != rmt_q[t][RC_FP] || rmt_q[t][RC_INT][0] != '0) begin
          order_ok = 1'b0;
        end
        for (int unsigned c = 0; c < 2; c++) begin
          if (fl_pop_seq_now[c][t] - fl_commit_seq[c][t] != seq_t'(fl_adv_count[c][t]) + rank[c]) begin
            order_ok = 1'b0;
          end
        end
      end

      // The R2 group comes after all of them
      if (u_rename.r2_valid_q && 32'(u_rename.r2_thread_q) == t) begin
        if (u_rename.r2_mask_q != older) ckpt_ok = 1'b0;
        if (u_rename.r2_ckpt_valid_q && 32'(u_rename.r2_ckpt_q) < Ckpts) begin
          ckpt_holders[u_rename.r2_ckpt_q[1:0]] = ckpt_holders[u_rename.r2_ckpt_q[1:0]] + holders_t'(1);
          if (!u_rename.ckpt_busy_q[u_rename.r2_ckpt_q[1:0]] ||
              32'(u_rename.ckpt_owner_q[u_rename.r2_ckpt_q[1:0]]) != t ||
              u_rename.ckpt_mask_q[u_rename.r2_ckpt_q[1:0]] != older) begin
            ckpt_ok = 1'b0;
          end
        end
      end
    end

    // A checkpoint is busy exactly while one branch in flight holds it
    for (int unsigned k = 0; k < Ckpts; k++) begin
      if (ckpt_holders[k] > holders_t'(1) || u_rename.ckpt_busy_q[k] != (ckpt_holders[k] != '0)) begin
        ckpt_ok = 1'b0;
      end
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      logic [GroupCntW-1:0] used;
      used = '0;
      for (int unsigned k = 0; k < Ckpts; k++) begin
        if (u_rename.ckpt_busy_q[k] && 32'(u_rename.ckpt_owner_q[k]) == t)
          used = used + GroupCntW'(1);
      end
      if (32'(u_rename.ckpt_used_q[t]) != 32'(used)) ckpt_ok = 1'b0;
    end
  end

  // The invariants make the bounded run several times slower, so sby asserts
  // them only when NH_FV_REG_INVARIANTS is set, for an induction attempt.
  // The Verilator run checks them and the free lists in every cycle.
`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assert (reg_ok);
      assert (free_ok);
`ifdef NH_FV_REG_INVARIANTS
      assert (build_ok);
      assert (list_ok);
      assert (group_ok);
      assert (order_ok);
      assert (ckpt_ok);
`endif
    end
  end
`else
  a_reg_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_ok);

  a_reg_state_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_ok);

  a_reg_state_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni) build_ok);

  a_reg_state_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_ok);

  a_reg_state_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_ok);

  a_reg_state_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);

  a_reg_state_ckpt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_ok);
`endif

endmodule
