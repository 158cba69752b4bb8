// Reorder buffer and flush arbitration unit testbench with a program-order model
module tb_rob;
  import nh_pkg::*;

  parameter bit Proof = 1'b0;
  parameter int unsigned Seed = 1;
  parameter int unsigned PhaseCycles = 4000;
  parameter int unsigned PerfCycles = 2000;

  localparam nh_cfg_t Cfg = Proof ? NhCfgProof : NhCfgFull;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned Entries = Cfg.rob_entries;
  localparam int unsigned LqEntries = Cfg.lq_entries;
  localparam int unsigned StuckLimit = 16;
  localparam int unsigned FlushLimit = 40;
  localparam int unsigned DrainLimit = 3000;
  localparam int unsigned FillCycles = 200;
  localparam int unsigned BlockLatency = 1500;
  localparam int unsigned BlockWarmup = 200;

  typedef logic [31:0] tag_t;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk = !clk;

  // Design ports
  nh_live_t live;
  logic repartition;
  logic live_change;
  nh_alloc_t alloc_drv;
  nh_alloc_t alloc;
  rob_idx_t [GroupWidth-1:0] alloc_rob_idx;
  cap_t [Threads-1:0] rob_avail;
  nh_ren_uop_t [GroupWidth-1:0] disp_uop;
  tag_t disp_tag[GroupWidth];
  nh_exec_result_t [NumExecPorts-1:0] exec_result;
  nh_complete_t [NumLoadResults-1:0] lq_complete;
  nh_complete_t sq_complete;
  logic [LqEntries-1:0] lq_redo;
  logic [LqEntries-1:0] lq_redo_snoop;
  logic [Threads-1:0] sb_can_accept;
  logic [Threads-1:0] sb_drained;
  nh_commit_t [CommitWidth-1:0] commit;
  tag_t commit_tag[CommitWidth];
  logic [Threads-1:0][GroupCntW-1:0] commit_count;
  logic [Threads-1:0] sb_stall;
  nh_flush_req_t [Threads-1:0] flush_req;
  tag_t flush_req_tag[Threads];
  nh_flush_t [NumFlushes-1:0] flush;
  tag_t flush_tag[NumFlushes];
  nh_resolve_t [NumResolves-1:0] resolve;
  logic [Threads-1:0] quiesce;
  rob_idx_t [Threads-1:0] rob_head;
  logic [Threads-1:0] rob_ord_valid;
  rob_idx_t [Threads-1:0] rob_ord_idx;
  logic [Threads-1:0] rob_empty;
  logic [Threads-1:0] rob_store_pending;

  // Rename drops a group that a flush of its thread kills in the same cycle
  always_comb begin
    alloc = alloc_drv;
    for (int unsigned s = 0; s < NumFlushes; s++) begin
      if (flush[s].valid && flush[s].thread == alloc_drv.thread) begin
        alloc.valid = 1'b0;
      end
    end
  end

  nh_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .live_i             (live),
      .repartition_i      (repartition),
      .alloc_i            (alloc),
      .alloc_rob_idx_o    (alloc_rob_idx),
      .rob_avail_o        (rob_avail),
      .disp_uop_i         (disp_uop),
      .disp_tag_i         (disp_tag),
      .exec_result_i      (exec_result),
      .lq_complete_i      (lq_complete),
      .sq_complete_i      (sq_complete),
      .lq_redo_i          (lq_redo),
      .lq_redo_snoop_i    (lq_redo_snoop),
      .sb_can_accept_i    (sb_can_accept),
      .sb_drained_i       (sb_drained),
      .commit_o           (commit),
      .commit_tag_o       (commit_tag),
      .commit_count_o     (commit_count),
      .sb_stall_o         (sb_stall),
      .flush_req_o        (flush_req),
      .flush_req_tag_o    (flush_req_tag),
      .flush_i            (flush),
      .quiesce_flush_i    (quiesce),
      .rob_head_o         (rob_head),
      .rob_ord_valid_o    (rob_ord_valid),
      .rob_ord_idx_o      (rob_ord_idx),
      .rob_empty_o        (rob_empty),
      .rob_store_pending_o(rob_store_pending)
  );

  nh_recover #(
      .Cfg(Cfg)
  ) u_recover (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .live_i         (live),
      .exec_result_i  (exec_result),
      .rob_head_i     (rob_head),
      .flush_req_i    (flush_req),
      .flush_req_tag_i(flush_req_tag),
      .flush_o        (flush),
      .flush_tag_o    (flush_tag),
      .resolve_o      (resolve)
  );

  // Reference model: every uop of a thread in program order
  typedef struct {
    tag_t tag;
    op_e op;
    rob_idx_t idx;
    areg_ref_t dst_areg;
    preg_ref_t dst;
    preg_t old_dst;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    logic marker_begin;
    logic move;
    logic fe_exc;
    cause_t fe_cause;
    logic dispatched;
    int unsigned disp_cycle;
    logic done;
    logic exc;
    cause_t cause;
    logic mispredict;
    int unsigned mispredict_cycle;
    logic flush_seen;
    ckpt_t ckpt;
    xdata_t target;
  } uop_t;

  typedef struct {
    int unsigned thread;
    tag_t tag;
    rob_idx_t idx;
    int unsigned due;
    int unsigned kind;
    int unsigned port;
  } comp_t;

  typedef struct {
    int unsigned thread;
    tag_t tag;
    ckpt_t ckpt;
  } resolve_exp_t;

  uop_t model[Threads][$];
  comp_t pending_comp[$];
  resolve_exp_t resolve_exp[$];
  int unsigned head_off[Threads];
  int unsigned tail_off[Threads];
  tag_t next_tag[Threads];
  logic [LqEntries-1:0] lq_busy;
  logic [LqEntries-1:0] redo_model;
  logic [LqEntries-1:0] snoop_model;
  bit killed_tag[tag_t];
  bit resolve_missing[tag_t];

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned commits_total = 0;
  int unsigned flushes_branch = 0;
  int unsigned flushes_thread[5];
  int unsigned cover_pending3 = 0;
  int unsigned cover_full = 0;
  int unsigned moves_committed = 0;
  int unsigned moves_behind_work = 0;
  int unsigned cover_branch_and_order = 0;
  int unsigned stuck[Threads];
  int unsigned committed_now[Threads];
  int unsigned exc_wait[Threads];
  int unsigned quiesce_wait[Threads];
  logic [Threads-1:0] quiesce_prev;

  // Stimulus controls
  bit traffic_on = 1'b0;
  bit perf_mode = 1'b0;
  bit storm_mode = 1'b0;
  bit hold_mode = 1'b0;
  int unsigned perf_commits = 0;
  int unsigned perf_cycles = 0;
  bit block_mode = 1'b0;
  bit block_open = 1'b0;
  int unsigned block_start = 0;
  int unsigned blocked_commits = 0;
  int unsigned blocked_cycles = 0;
  nh_ren_uop_t [GroupWidth-1:0] disp_next;
  tag_t disp_tag_next[GroupWidth];

  function automatic int unsigned part_size();
    return Entries >> nh_mode_shift(live.smt_mode);
  endfunction

  function automatic rob_idx_t global_idx(int unsigned t, int unsigned offset);
    return rob_idx_t'(t * part_size() + offset);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  function automatic void check(bit cond, string msg);
    checks++;
    if (!cond) begin
      fail(msg);
    end
  endfunction

  function automatic uop_t blank_uop();
    uop_t u;
    u.tag = '0;
    u.op = OP_ALU;
    u.idx = '0;
    u.dst_areg = '0;
    u.dst = '0;
    u.old_dst = '0;
    u.lq_idx = '0;
    u.sq_idx = '0;
    u.marker_begin = 1'b0;
    u.move = 1'b0;
    u.fe_exc = 1'b0;
    u.fe_cause = '0;
    u.dispatched = 1'b0;
    u.disp_cycle = 0;
    u.done = 1'b0;
    u.exc = 1'b0;
    u.cause = '0;
    u.mispredict = 1'b0;
    u.mispredict_cycle = 0;
    u.flush_seen = 1'b0;
    u.ckpt = '0;
    u.target = '0;
    return u;
  endfunction

  function automatic bit is_serial(op_e op);
    return op == OP_FENCE || op == OP_AMO || op == OP_LR || op == OP_SC;
  endfunction

  function automatic int find_tag(int unsigned t, tag_t tag);
    for (int i = 0; i < model[t].size(); i++) begin
      if (model[t][i].tag == tag) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic void kill_from(int unsigned t, int first);
    while (model[t].size() > first) begin
      uop_t u = model[t].pop_back();
      killed_tag[u.tag] = 1'b1;
      if (u.op == OP_LOAD) begin
        lq_busy[u.lq_idx] = 1'b0;
        redo_model[u.lq_idx] = 1'b0;
        snoop_model[u.lq_idx] = 1'b0;
      end
    end
    for (int i = pending_comp.size() - 1; i >= 0; i--) begin
      if (pending_comp[i].thread == t && find_tag(t, pending_comp[i].tag) < 0) begin
        pending_comp.delete(i);
      end
    end
  endfunction

  // Committable by the rules alone, ignoring slot limits
  function automatic bit head_committable(int unsigned t);
    uop_t u;
    if (model[t].size() == 0) return 1'b0;
    u = model[t][0];
    if (!u.dispatched || !u.done || u.exc) return 1'b0;
    if (u.mispredict && !u.flush_seen) return 1'b0;
    if (u.op == OP_LOAD && lq_redo[u.lq_idx]) return 1'b0;
    if (is_serial(u.op) && !sb_drained[t]) return 1'b0;
    if (u.op == OP_STORE && !sb_can_accept[t]) return 1'b0;
    if (flush_req[t].valid || quiesce[t]) return 1'b0;
    return 1'b1;
  endfunction

  // Output checks and model update at each clock edge
  always @(posedge clk) begin
    if (rst_ni) begin
      cycle++;
      if (!repartition && !live_change) check_status();
      measure_blocked();
      check_alloc();
      check_commits();
      cover_flushes();
      check_flushes();
      check_resolves();
      apply_completions();
      apply_dispatch();
      apply_alloc();
      check_progress();
      if (repartition || live_change) begin
        for (int unsigned t = 0; t < Threads; t++) begin
          head_off[t] = 0;
          tail_off[t] = 0;
        end
      end
      drive_next();
    end
  end

  task automatic check_status();
    for (int unsigned t = 0; t < Threads; t++) begin
      if (!live.active[t]) continue;
      // A full partition holds every entry, with none kept in reserve
      if (model[t].size() == part_size()) begin
        cover_full++;
        check(rob_avail[t] == '0, $sformatf("thread %0d full but avail %0d", t, rob_avail[t]));
      end
      check(rob_head[t] == global_idx(t, head_off[t]), $sformatf(
            "thread %0d head %0d, model %0d", t, rob_head[t], global_idx(t, head_off[t])));
      check(rob_empty[t] == (model[t].size() == 0), $sformatf(
            "thread %0d empty %0b with %0d uops", t, rob_empty[t], model[t].size()));
      // Store pending may be conservative but never low with a store inside
      for (int i = 0; i < model[t].size(); i++) begin
        if (model[t][i].dispatched && model[t][i].disp_cycle + 1 < cycle &&
            (model[t][i].op == OP_STORE || model[t][i].op == OP_AMO || model[t][i].op == OP_SC)) begin
          check(rob_store_pending[t], $sformatf("thread %0d store pending low", t));
          break;
        end
      end
      // The oldest incomplete ordering uop shown is never younger than the true one
      for (int i = 0; i < model[t].size(); i++) begin
        uop_t u = model[t][i];
        if (!u.dispatched || u.disp_cycle + 2 > cycle) continue;
        if ((u.op == OP_LOAD || is_serial(u.op)) && !u.done) begin
          int shown = -1;
          for (int j = 0; j < model[t].size(); j++) begin
            if (model[t][j].idx == rob_ord_idx[t]) shown = j;
          end
          check(rob_ord_valid[t] && shown >= 0 && shown <= i, $sformatf(
                "thread %0d ordering index %0d valid %0b, oldest is %0d",
                t,
                rob_ord_idx[t],
                rob_ord_valid[t],
                u.idx
                ));
          break;
        end
      end
    end
  endtask

  task automatic check_alloc();
    int unsigned n = 0;
    int unsigned t = alloc.thread;
    int unsigned taken = 0;
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      if (alloc.uop_valid[k]) n++;
      if (alloc.uop_taken[k]) taken++;
    end
    // The room takes off the R2 group as it stood before this cycle's flush
    for (int unsigned u = 0; u < Threads; u++) begin
      int unsigned used = model[u].size() + ((alloc.thread == u) ? taken : 0);
      int unsigned cap = live.cap_rob[u];
      int unsigned expect_avail = (live.active[u] && cap > used) ? cap - used : 0;
      // The ROB registers the live mode, so the first cycle after a change
      // or after reset is not compared
      if (!repartition && !live_change && cycle > 1)
        check(rob_avail[u] == cap_t'(expect_avail), $sformatf(
              "thread %0d avail %0d, model %0d", u, rob_avail[u], expect_avail));
    end
    if (alloc.valid) begin
      for (int unsigned k = 0; k < n; k++) begin
        rob_idx_t expect_idx = global_idx(t, (tail_off[t] + k) % part_size());
        check(alloc_rob_idx[k] == expect_idx, $sformatf(
              "alloc slot %0d index %0d, model %0d", k, alloc_rob_idx[k], expect_idx));
      end
    end
  endtask

  // Thread 1's commits in the cycles in which thread 0 waits on a divide at
  // its head, past the warm-up and while rename still runs
  task automatic measure_blocked();
    if (!block_mode || !traffic_on || cycle < block_start + BlockWarmup) return;
    if (model[0].size() == 0) return;
    if (model[0][0].op != OP_DIV || model[0][0].done) return;
    blocked_cycles++;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      if (commit[s].valid && commit[s].thread == thread_t'(1)) blocked_commits++;
    end
  endtask

  task automatic check_commits();
    logic [Threads-1:0][GroupCntW-1:0] counted = '0;
    logic [Threads-1:0] atomic_seen = '0;
    int unsigned stores = 0;
    int unsigned markers = 0;
    bit gap = 1'b0;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      int unsigned t;
      uop_t u;
      if (!commit[s].valid) begin
        gap = 1'b1;
        continue;
      end
      check(!gap, "commit slots not packed");
      check(markers == 0, "commit after a marker in the same cycle");
      t = commit[s].thread;
      if (model[t].size() == 0) begin
        fail($sformatf("commit slot %0d on empty thread %0d", s, t));
        continue;
      end
      check(!atomic_seen[t], $sformatf("thread %0d commits behind an AMO or SC", t));
      u = model[t].pop_front();
      if (u.op == OP_AMO || u.op == OP_SC) atomic_seen[t] = 1'b1;
      if (block_mode && t == 0 && u.op == OP_DIV) block_open = 1'b0;
      counted[t] = counted[t] + 1'b1;
      commits_total++;
      if (perf_mode) perf_commits++;
      check(commit_tag[s] == u.tag, $sformatf(
            "commit slot %0d tag %0h, model %0h", s, commit_tag[s], u.tag));
      check(
          commit[s].op == u.op && commit[s].dst == u.dst && commit[s].old_dst == u.old_dst &&
                commit[s].dst_areg == u.dst_areg && commit[s].sq_idx == u.sq_idx &&
                commit[s].marker_begin == u.marker_begin && commit[s].move == u.move &&
                commit[s].is_store == (u.op == OP_STORE) &&
                commit[s].is_load == (u.op == OP_LOAD) &&
                (u.op != OP_LOAD || commit[s].lq_idx == u.lq_idx),
          $sformatf("commit slot %0d payload of tag %0h", s, u.tag));
      check(u.dispatched && u.done && !u.exc, $sformatf("commit of incomplete tag %0h", u.tag));
      check(!resolve_missing.exists(u.tag), $sformatf(
            "branch %0h committed without a resolve", u.tag));
      check(!u.mispredict || u.flush_seen, $sformatf(
            "mispredicted branch %0h committed early", u.tag));
      check(!(u.op == OP_LOAD && lq_redo[u.lq_idx]), $sformatf("marked load %0h committed", u.tag));
      check(!is_serial(u.op) || sb_drained[t], $sformatf("serial %0h committed undrained", u.tag));
      check(!flush_req[t].valid, $sformatf("commit on thread %0d under a flush request", t));
      if (u.op == OP_STORE) begin
        stores++;
        check(sb_can_accept[t], "store committed while the SB cannot accept");
      end
      if (u.op == OP_MARKER) markers++;
      if (u.move) moves_committed++;
      if (u.op == OP_LOAD) begin
        lq_busy[u.lq_idx] = 1'b0;
        redo_model[u.lq_idx] = 1'b0;
        snoop_model[u.lq_idx] = 1'b0;
      end
      head_off[t] = (head_off[t] + 1) % part_size();
    end
    check(stores <= 1, "two stores committed in one cycle");
    for (int unsigned t = 0; t < Threads; t++) begin
      check(commit_count[t] == counted[t], $sformatf("thread %0d commit count", t));
      committed_now[t] = counted[t];
    end
  endtask

  task automatic cover_flushes();
    int unsigned pending = 0;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (u_recover.pend_q[t].valid) pending++;
    end
    if (pending >= 3) cover_pending3++;
    if (flush[0].valid && flush[1].valid && flush[0].kind != flush[1].kind &&
        (flush[0].reason == REASON_ORDER || flush[1].reason == REASON_ORDER))
      cover_branch_and_order++;
  endtask

  task automatic check_flushes();
    check(!(flush[0].valid && flush[1].valid && flush[0].thread == flush[1].thread),
          "two flushes on one thread");
    for (int unsigned s = 0; s < NumFlushes; s++) begin
      int unsigned t = flush[s].thread;
      if (!flush[s].valid) continue;
      if (flush[s].kind == FLUSH_BRANCH) begin
        int pos = -1;
        for (int i = 0; i < model[t].size(); i++) begin
          if (model[t][i].idx == flush[s].rob_idx) pos = i;
        end
        flushes_branch++;
        if (pos < 0) begin
          fail($sformatf("branch flush of thread %0d at %0d hits no uop", t, flush[s].rob_idx));
          continue;
        end
        check(
            model[t][pos].op == OP_BRANCH && model[t][pos].mispredict &&
                  !model[t][pos].flush_seen && model[t][pos].ckpt == flush[s].ckpt &&
                  model[t][pos].target == flush[s].target,
            $sformatf("branch flush of thread %0d does not match branch %0h", t, model[t][pos].tag
            ));
        model[t][pos].flush_seen = 1'b1;
        kill_from(t, pos + 1);
        tail_off[t] = (model[t][pos].idx - global_idx(t, 0) + 1) % part_size();
      end else begin
        flushes_thread[flush[s].reason]++;
        if (model[t].size() == 0) begin
          fail($sformatf("thread flush of empty thread %0d", t));
          continue;
        end
        check(flush_tag[s] == model[t][0].tag, $sformatf(
              "thread flush of %0d tag %0h, head %0h", t, flush_tag[s], model[t][0].tag));
        check(flush[s].rob_idx == model[t][0].idx, "thread flush index is not the head");
        case (flush[s].reason)
          REASON_EXCEPTION:
          check(model[t][0].done && model[t][0].exc && model[t][0].cause == flush[s].cause,
                "exception flush without an excepting head");
          REASON_ORDER:
          check(
              model[t][0].op == OP_LOAD && lq_redo[model[t][0].lq_idx] &&
                    !snoop_model[model[t][0].lq_idx],
              "order flush without an order-marked head load");
          REASON_SNOOP:
          check(
              model[t][0].op == OP_LOAD && lq_redo[model[t][0].lq_idx] &&
                    snoop_model[model[t][0].lq_idx],
              "snoop flush without a snoop-marked head load");
          REASON_RECONFIG: check(quiesce[t] || quiesce_prev[t], "reconfiguration flush unasked");
          default: fail("thread flush with a branch reason");
        endcase
        kill_from(t, 0);
        tail_off[t] = head_off[t];
        quiesce[t] <= 1'b0;
      end
    end
  endtask

  task automatic check_resolves();
    for (int unsigned p = 0; p < NumResolves; p++) begin
      int hit = -1;
      if (!resolve[p].valid) continue;
      // Checkpoint ids repeat in this stimulus, so a live branch is matched first
      for (int i = 0; i < resolve_exp.size(); i++) begin
        if (resolve_exp[i].thread == resolve[p].thread && resolve_exp[i].ckpt == resolve[p].ckpt &&
            (hit < 0 || killed_tag.exists(
                resolve_exp[hit].tag
            )))
          hit = i;
      end
      if (hit < 0) begin
        fail($sformatf(
             "unexpected resolve of thread %0d ckpt %0d", resolve[p].thread, resolve[p].ckpt));
      end else begin
        check(!killed_tag.exists(resolve_exp[hit].tag), "resolve of a killed branch");
        resolve_exp.delete(hit);
      end
    end
    // A resolve may only be missing for a branch that a flush has killed or
    // that an already pending flush will kill, so such a branch never commits
    foreach (resolve_exp[i]) begin
      if (!killed_tag.exists(resolve_exp[i].tag)) resolve_missing[resolve_exp[i].tag] = 1'b1;
    end
    resolve_exp.delete();
  endtask

  // Completions driven this cycle
  task automatic apply_completions();
    for (int unsigned p = 0; p < NumExecPorts; p++) begin
      if (exec_result[p].valid) begin
        int unsigned t = exec_result[p].thread;
        int pos = -1;
        for (int i = 0; i < model[t].size(); i++) begin
          if (model[t][i].idx == exec_result[p].rob_idx) pos = i;
        end
        if (pos >= 0) begin
          model[t][pos].done  = 1'b1;
          model[t][pos].exc   = exec_result[p].exc;
          model[t][pos].cause = exec_result[p].cause;
          if (exec_result[p].br_valid && exec_result[p].br_mispredict) begin
            model[t][pos].mispredict = 1'b1;
            model[t][pos].mispredict_cycle = cycle;
          end else if (exec_result[p].br_valid) begin
            resolve_exp.push_back('{t, model[t][pos].tag, exec_result[p].ckpt});
          end
        end
      end
    end
    for (int unsigned p = 0; p <= NumLoadResults; p++) begin
      nh_complete_t c = (p < NumLoadResults) ? lq_complete[p] : sq_complete;
      if (c.valid) begin
        int unsigned t = c.thread;
        for (int i = 0; i < model[t].size(); i++) begin
          if (model[t][i].idx == c.rob_idx) begin
            model[t][i].done  = 1'b1;
            model[t][i].exc   = c.exc;
            model[t][i].cause = c.cause;
          end
        end
      end
    end
  endtask

  task automatic apply_dispatch();
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      int unsigned t = disp_uop[k].thread;
      int pos;
      if (!disp_uop[k].valid) continue;
      pos = find_tag(t, disp_tag[k]);
      if (pos < 0) continue;
      model[t][pos].dispatched = 1'b1;
      model[t][pos].disp_cycle = cycle;
      if (model[t][pos].op == OP_MARKER || model[t][pos].fe_exc || model[t][pos].move) begin
        // A move that waits behind an older uop still in execution
        if (model[t][pos].move && pos > 0 && !model[t][pos-1].done) moves_behind_work++;
        model[t][pos].done  = 1'b1;
        model[t][pos].exc   = model[t][pos].fe_exc;
        model[t][pos].cause = model[t][pos].fe_cause;
      end else begin
        schedule_completion(t, model[t][pos]);
      end
    end
  endtask

  function automatic void schedule_completion(int unsigned t, uop_t u);
    comp_t c;
    int unsigned latency = perf_mode ? 2 + $urandom_range(
        0, 2
    ) : ($urandom_range(
        0, 9
    ) == 0 ? $urandom_range(
        10, 60
    ) : $urandom_range(
        2, 8
    ));
    if (block_mode && t == 0 && u.op == OP_DIV) latency = BlockLatency;
    c.thread = t;
    c.tag = u.tag;
    c.idx = u.idx;
    c.due = cycle + latency;
    case (u.op)
      OP_LOAD: begin
        c.kind = 1;
        c.port = $urandom_range(0, NumLoadResults - 1);
      end
      OP_STORE: begin
        c.kind = 2;
        c.port = 0;
      end
      OP_BRANCH, OP_FENCE: begin
        c.kind = 0;
        c.port = $urandom_range(0, 1);
      end
      OP_AMO, OP_LR, OP_SC, OP_MUL, OP_DIV: begin
        c.kind = 0;
        c.port = 2;
      end
      OP_FP, OP_FPDIV: begin
        c.kind = 0;
        c.port = 3;
      end
      default: begin
        c.kind = 0;
        // The streaming thread's integer uops of a group use distinct ports
        c.port = (block_mode && t == 1) ? u.tag % GroupWidth : $urandom_range(0, 2);
      end
    endcase
    pending_comp.push_back(c);
  endfunction

  task automatic apply_alloc();
    disp_next = '0;
    if (alloc.valid) begin
      int unsigned t = alloc.thread;
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        uop_t u;
        if (!alloc.uop_valid[k]) continue;
        u = new_uop(t, k == 0);
        u.idx = global_idx(t, tail_off[t]);
        tail_off[t] = (tail_off[t] + 1) % part_size();
        model[t].push_back(u);
        disp_next[k].valid = 1'b1;
        disp_next[k].thread = thread_t'(t);
        disp_next[k].op = u.op;
        disp_next[k].dst_areg = u.dst_areg;
        disp_next[k].dst = u.dst;
        disp_next[k].old_dst = u.old_dst;
        disp_next[k].lq_idx = u.lq_idx;
        disp_next[k].sq_idx = u.sq_idx;
        disp_next[k].marker_begin = u.marker_begin;
        disp_next[k].move = u.move;
        disp_next[k].fe_exc = u.fe_exc;
        disp_next[k].fe_cause = u.fe_cause;
        disp_next[k].rob_idx = u.idx;
        disp_tag_next[k] = u.tag;
      end
    end
  endtask

  function automatic uop_t new_uop(int unsigned t, bit first);
    uop_t u;
    int unsigned pick = $urandom_range(0, 99);
    u = blank_uop();
    u.tag = {t[3:0], next_tag[t][27:0]};
    next_tag[t]++;
    if (block_mode && t == 0) begin
      u.op = block_open ? OP_ALU : OP_DIV;
      block_open = 1'b1;
    end else if (block_mode) begin
      // Three integer uops and one floating-point uop per group
      u.op = (u.tag % GroupWidth == GroupWidth - 1) ? OP_FP : OP_ALU;
    end else if (perf_mode) begin
      // At most one store per group, as in the throughput kernel
      u.op = (first && pick < 40) ? OP_STORE : (pick < 75) ? OP_ALU : OP_LOAD;
    end else if (storm_mode) begin
      u.op = (pick < 60) ? OP_BRANCH : (pick < 80) ? OP_ALU : OP_LOAD;
    end else begin
      u.op = (pick < 35) ? OP_ALU : (pick < 55) ? OP_LOAD : (pick < 67) ? OP_STORE :
          (pick < 80) ? OP_BRANCH : (pick < 83) ? OP_MUL : (pick < 85) ? OP_FENCE :
          (pick < 87) ? OP_AMO : (pick < 88) ? OP_LR : (pick < 89) ? OP_SC :
          (pick < 93) ? OP_MARKER : OP_FP;
    end
    if (u.op == OP_LOAD) begin
      int found = -1;
      for (int i = 0; i < LqEntries; i++) begin
        if (!lq_busy[i] && found < 0) found = i;
      end
      if (found < 0) begin
        u.op = OP_ALU;
      end else begin
        u.lq_idx = lq_idx_t'(found);
        lq_busy[found] = 1'b1;
      end
    end
    u.dst_areg = '{valid: $urandom_range(0, 1), rclass: RC_INT, idx: areg_t'($urandom)};
    u.dst = '{valid: u.dst_areg.valid, rclass: RC_INT, idx: preg_t'($urandom)};
    u.old_dst = preg_t'($urandom);
    u.sq_idx = sq_idx_t'($urandom);
    u.marker_begin = u.op == OP_MARKER && $urandom_range(0, 1) == 1;
    u.fe_exc = !perf_mode && u.op != OP_MARKER && $urandom_range(0, 199) == 0;
    // Eliminated moves: an integer op with a destination that rename has
    // already completed, so no execution result is ever sent for it. The fill
    // phase has none, because a move at the head commits with completions held.
    if (u.op == OP_ALU && !u.fe_exc && !hold_mode && $urandom_range(0, 3) == 0) begin
      u.move = 1'b1;
      u.dst_areg.valid = 1'b1;
      u.dst.valid = 1'b1;
    end
    u.fe_cause = cause_t'($urandom);
    u.ckpt = ckpt_t'($urandom);
    u.target = {$urandom, $urandom};
    return u;
  endfunction

  // Liveness: a committable head commits, and asked-for flushes arrive
  task automatic check_progress();
    for (int unsigned t = 0; t < Threads; t++) begin
      if (!live.active[t]) continue;
      if (committed_now[t] != 0) begin
        stuck[t] = 0;
      end else if (head_committable(t)) begin
        stuck[t]++;
        check(stuck[t] < StuckLimit, $sformatf(
              "thread %0d head %0h does not commit", t, model[t][0].tag));
      end else begin
        stuck[t] = 0;
      end
      if (model[t].size() != 0 && model[t][0].done && model[t][0].exc && sb_drained[t]) begin
        exc_wait[t]++;
        check(exc_wait[t] < StuckLimit, $sformatf("thread %0d exception not flushed", t));
      end else begin
        exc_wait[t] = 0;
      end
      if (quiesce[t] && model[t].size() != 0 && !is_serial(model[t][0].op)) begin
        quiesce_wait[t]++;
        check(quiesce_wait[t] < StuckLimit, $sformatf("thread %0d quiesce not flushed", t));
      end else begin
        quiesce_wait[t] = 0;
      end
      foreach (model[t][i]) begin
        if (model[t][i].mispredict && !model[t][i].flush_seen) begin
          check(cycle - model[t][i].mispredict_cycle < FlushLimit, $sformatf(
                "mispredict of %0h never flushed", model[t][i].tag));
        end
      end
    end
  endtask

  // Next cycle's inputs
  task automatic drive_next();
    nh_alloc_t next_alloc = '0;
    nh_exec_result_t [NumExecPorts-1:0] next_exec = '0;
    nh_complete_t [NumLoadResults-1:0] next_lq = '0;
    nh_complete_t next_sq = '0;
    logic [Threads-1:0] next_accept;
    logic [Threads-1:0] next_drained;

    quiesce_prev <= quiesce;
    disp_uop <= disp_next;
    for (int unsigned k = 0; k < GroupWidth; k++) disp_tag[k] <= disp_tag_next[k];

    // Rename: one thread per cycle, whole group only if it fits
    if (traffic_on) begin
      int unsigned t = $urandom_range(0, (1 << nh_mode_shift(live.smt_mode)) - 1);
      int unsigned n = perf_mode ? GroupWidth : $urandom_range(1, GroupWidth);
      // Rename turns to the other thread when the one it picks is full
      if (block_mode && rob_avail[t] < cap_t'(n)) t = 1 - t;
      if (live.active[t] && !quiesce[t] && rob_avail[t] >= cap_t'(n) &&
          (perf_mode || $urandom_range(
              0, 3
          ) != 0)) begin
        next_alloc.valid  = 1'b1;
        next_alloc.thread = thread_t'(t);
        for (int unsigned k = 0; k < n; k++) begin
          next_alloc.uop_valid[k] = 1'b1;
          next_alloc.uop_taken[k] = 1'b1;
        end
      end
    end
    alloc_drv <= next_alloc;

    // Execution models, one result per port
    for (int i = 0; i < pending_comp.size(); i++) begin
      comp_t c = pending_comp[i];
      bit sent = 1'b0;
      if (c.due > cycle + 1 || hold_mode) continue;
      if (c.kind == 0 && !next_exec[c.port].valid) begin
        int   pos = find_tag(c.thread, c.tag);
        uop_t u = (pos >= 0) ? model[c.thread][pos] : blank_uop();
        next_exec[c.port].valid = 1'b1;
        next_exec[c.port].thread = thread_t'(c.thread);
        next_exec[c.port].rob_idx = c.idx;
        next_exec[c.port].exc = !perf_mode && $urandom_range(0, 199) == 0;
        next_exec[c.port].cause = cause_t'($urandom);
        if (u.op == OP_BRANCH) begin
          next_exec[c.port].br_valid = 1'b1;
          next_exec[c.port].br_mispredict = !perf_mode &&
              $urandom_range(0, storm_mode ? 1 : 4) == 0;
          next_exec[c.port].ckpt = u.ckpt;
          next_exec[c.port].br_target = u.target;
          if (next_exec[c.port].br_mispredict) next_exec[c.port].exc = 1'b0;
        end
        sent = 1'b1;
      end else if (c.kind == 1 && !next_lq[c.port].valid) begin
        next_lq[c.port] = '{
            1'b1,
            thread_t'(c.thread),
            c.idx,
            !perf_mode && $urandom_range(0, 199) == 0,
            cause_t'($urandom)
        };
        sent = 1'b1;
      end else if (c.kind == 2 && !next_sq.valid) begin
        next_sq = '{
            1'b1,
            thread_t'(c.thread),
            c.idx,
            !perf_mode && $urandom_range(0, 199) == 0,
            cause_t'($urandom)
        };
        sent = 1'b1;
      end
      if (sent) begin
        pending_comp.delete(i);
        i--;
      end
    end

    // An idle result still carries a thread, and at proof size it can name a
    // thread the block does not have. The thread counts up so that both branch
    // ports see every value.
    for (int unsigned p = 0; p < NumExecPorts; p++) begin
      if (!next_exec[p].valid) next_exec[p].thread = thread_t'(cycle + p);
    end
    exec_result <= next_exec;
    lq_complete <= next_lq;
    sq_complete <= next_sq;

    // Store buffer answers
    for (int unsigned t = 0; t < Threads; t++) begin
      next_accept[t]  = perf_mode ? 1'b1 : ($urandom_range(0, 4) != 0);
      next_drained[t] = perf_mode ? 1'b1 : ($urandom_range(0, 2) != 0);
    end
    sb_can_accept <= next_accept;
    sb_drained <= next_drained;

    // Mark a random dispatched load for an order or snoop flush, and ask for
    // quiesces. A load keeps the kind of its first mark, so the reason of its
    // flush is known whenever the head raises it.
    if (traffic_on && !perf_mode && $urandom_range(0, storm_mode ? 3 : 49) == 0) begin
      int unsigned t = $urandom_range(0, Threads - 1);
      if (live.active[t] && model[t].size() != 0) begin
        int i = $urandom_range(0, model[t].size() - 1);
        if (model[t][i].op == OP_LOAD && model[t][i].dispatched &&
            !redo_model[model[t][i].lq_idx]) begin
          redo_model[model[t][i].lq_idx]  = 1'b1;
          snoop_model[model[t][i].lq_idx] = $urandom_range(0, 1) == 0;
        end
      end
    end
    if (traffic_on && !perf_mode && $urandom_range(0, 299) == 0) begin
      int unsigned t = $urandom_range(0, Threads - 1);
      if (live.active[t]) quiesce[t] <= 1'b1;
    end
    // Every thread asks at once, so more flushes wait than two a cycle serve
    if (traffic_on && !perf_mode && $urandom_range(0, 499) == 0) begin
      quiesce <= live.active[Threads-1:0];
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      if (quiesce[t] && model[t].size() == 0) quiesce[t] <= 1'b0;
    end
    lq_redo <= redo_model;
    lq_redo_snoop <= redo_model & snoop_model;
  endtask

  function automatic nh_live_t make_live(smt_mode_e mode);
    nh_live_t l = '0;
    int unsigned threads = 1 << nh_mode_shift(mode);
    l.smt_mode = mode;
    for (int unsigned t = 0; t < threads; t++) begin
      int unsigned part = Entries >> nh_mode_shift(mode);
      l.active[t]  = 1'b1;
      l.cap_rob[t] = cap_t'(($urandom_range(0, 1) == 0) ? part : $urandom_range(4, part));
    end
    return l;
  endfunction

  task automatic wait_empty();
    int unsigned waited = 0;
    traffic_on = 1'b0;
    while (waited < DrainLimit) begin
      bit empty = pending_comp.size() == 0;
      for (int unsigned t = 0; t < Threads; t++) begin
        if (model[t].size() != 0) empty = 1'b0;
      end
      if (empty) break;
      @(posedge clk);
      waited++;
    end
    check(waited < DrainLimit, "threads did not drain");
    repeat (4) @(posedge clk);
  endtask

  // The controller changes the live mode while every thread is empty and
  // repartitions some cycles later, after the free lists are rebuilt. The
  // ROB must hold every pointer inside the new partitions from the change on.
  task automatic switch_mode(smt_mode_e mode);
    int unsigned gap = $urandom_range(0, 3);
    wait_empty();
    @(negedge clk);
    live = make_live(mode);
    live_change = 1'b1;
    repartition = gap == 0;
    @(negedge clk);
    live_change = 1'b0;
    repartition = 1'b0;
    if (gap != 0) begin
      repeat (gap - 1) @(negedge clk);
      repartition = 1'b1;
      @(negedge clk);
      repartition = 1'b0;
    end
  endtask

  task automatic run_phase(smt_mode_e mode, bit perf, bit storm, int unsigned cycles);
    switch_mode(mode);
    perf_mode  = perf;
    storm_mode = storm;
    if (perf) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        live.cap_rob[t] = cap_t'(Entries >> nh_mode_shift(mode));
      end
    end
    traffic_on   = 1'b1;
    perf_commits = 0;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
    if (perf) begin
      $display("PERF mode SMT%0d: %0d commits in %0d cycles, %0.2f per cycle", 1 << nh_mode_shift(
               mode), perf_commits, cycles, real'(perf_commits) / real'(cycles));
      // The rate targets hold for the full-size ROB only
      if (!Proof && mode == SMT1) begin
        check(real'(perf_commits) / real'(cycles) >= 3.9, "SMT1 commit rate");
      end else if (!Proof) begin
        check(real'(perf_commits) / real'(cycles) >= 3.6, "SMT4 commit rate");
      end
    end
    wait_empty();
    perf_mode  = 1'b0;
    storm_mode = 1'b0;
  endtask

  // SMT2 with thread 0 waiting on a long divide at its head, behind which its
  // partition fills, while thread 1 streams groups of three integer uops and
  // one floating-point uop that never meet on a port. Commit takes up to four
  // completed uops from the oldest four of each thread, so thread 1 alone
  // commits four per cycle while thread 0 waits. A new divide follows each
  // one that commits, so the blocked thread also drains and blocks again.
  task automatic blocked_phase(int unsigned cycles);
    real rate;
    switch_mode(SMT2);
    perf_mode = 1'b1;
    for (int unsigned t = 0; t < Threads; t++) begin
      live.cap_rob[t] = cap_t'(part_size());
    end
    block_mode = 1'b1;
    block_open = 1'b0;
    block_start = cycle;
    blocked_commits = 0;
    blocked_cycles = 0;
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
    wait_empty();
    rate = blocked_cycles == 0 ? 0.0 : real'(blocked_commits) / real'(blocked_cycles);
    $display("PERF SMT2 thread 0 blocked: thread 1 %0d commits in %0d cycles, %0.3f per cycle",
             blocked_commits, blocked_cycles, rate);
    check(blocked_cycles >= cycles / 4, "thread 0 was blocked too briefly to measure");
    // The rate target holds for the full-size ROB only
    if (!Proof) check(rate >= 3.9, "thread 1 commit rate with thread 0 blocked");
    block_mode = 1'b0;
    perf_mode  = 1'b0;
  endtask

  // Completions are held until every active thread has filled its whole
  // partition, then released. A full partition must take every entry, with
  // none kept in reserve, and drain in order.
  task automatic fill_phase(smt_mode_e mode);
    switch_mode(mode);
    perf_mode = 1'b1;
    hold_mode = 1'b1;
    for (int unsigned t = 0; t < Threads; t++) begin
      live.cap_rob[t] = cap_t'(part_size());
    end
    traffic_on = 1'b1;
    repeat (FillCycles) @(posedge clk);
    for (int unsigned t = 0; t < Threads; t++) begin
      if (live.active[t]) begin
        check(model[t].size() == part_size(), $sformatf(
              "thread %0d holds %0d of %0d entries with completions held",
              t,
              model[t].size(),
              part_size()
              ));
      end
    end
    hold_mode = 1'b0;
    repeat (FillCycles) @(posedge clk);
    traffic_on = 1'b0;
    wait_empty();
    perf_mode = 1'b0;
  endtask

  initial begin
    int unsigned seed = Seed;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    live = make_live(SMT1);
    repartition = 1'b0;
    live_change = 1'b0;
    alloc_drv = '0;
    disp_uop = '0;
    exec_result = '0;
    lq_complete = '0;
    sq_complete = '0;
    lq_redo = '0;
    lq_redo_snoop = '0;
    lq_busy = '0;
    redo_model = '0;
    snoop_model = '0;
    sb_can_accept = '1;
    sb_drained = '1;
    quiesce = '0;
    quiesce_prev = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      head_off[t] = 0;
      tail_off[t] = 0;
      next_tag[t] = 0;
      stuck[t] = 0;
      exc_wait[t] = 0;
      quiesce_wait[t] = 0;
    end
    foreach (flushes_thread[i]) flushes_thread[i] = 0;
    for (int unsigned k = 0; k < GroupWidth; k++) disp_tag[k] = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    run_phase(SMT1, 1'b0, 1'b0, PhaseCycles);
    run_phase(SMT2, 1'b0, 1'b0, PhaseCycles);
    if (Threads >= 4) run_phase(SMT4, 1'b0, 1'b0, PhaseCycles);

    // Mispredict storm: out-of-order branch results meet in nh_recover
    run_phase(SMT1, 1'b0, 1'b1, PhaseCycles / 2);
    run_phase(SMT2, 1'b0, 1'b1, PhaseCycles / 2);
    if (Threads >= 4) run_phase(SMT4, 1'b0, 1'b1, PhaseCycles / 2);

    fill_phase(SMT1);
    if (Threads >= 4) fill_phase(SMT4);
    else fill_phase(SMT2);

    run_phase(SMT1, 1'b1, 1'b0, PerfCycles);
    if (Threads >= 4) run_phase(SMT4, 1'b1, 1'b0, PerfCycles);
    else run_phase(SMT2, 1'b1, 1'b0, PerfCycles);
    blocked_phase(2 * BlockLatency);

    $display(
        "commits %0d, branch flushes %0d, thread flushes exc %0d order %0d snoop %0d reconfig %0d",
        commits_total, flushes_branch, flushes_thread[REASON_EXCEPTION],
        flushes_thread[REASON_ORDER], flushes_thread[REASON_SNOOP],
        flushes_thread[REASON_RECONFIG]);
    $display("cover: three or more pending flushes %0d cycles, branch and order flush together %0d",
             cover_pending3, cover_branch_and_order);
    $display("cover: full partition %0d cycles", cover_full);
    $display("cover: eliminated moves committed %0d, dispatched behind unfinished work %0d",
             moves_committed, moves_behind_work);
    check(moves_committed > 100 && moves_behind_work > 10, "too few eliminated moves");
    check(commits_total > 1000, "too few commits");
    check(cover_full > 0, "no partition was ever full");
    // The meeting cases are only frequent enough to require at full size
    if (!Proof) begin
      check(cover_pending3 > 0, "three pending flushes never seen");
      check(cover_branch_and_order > 0, "branch and order flush never met in one cycle");
    end
    check(
        flushes_branch > 10 && flushes_thread[REASON_EXCEPTION] > 5 &&
              flushes_thread[REASON_ORDER] > 2 && flushes_thread[REASON_SNOOP] > 2 &&
              flushes_thread[REASON_RECONFIG] > 2,
        "a flush kind was never exercised");
    if (errors == 0) $display("PASS tb_rob checks %0d", checks);
    else $display("FAIL tb_rob errors %0d checks %0d", errors, checks);
    $finish;
  end

endmodule
