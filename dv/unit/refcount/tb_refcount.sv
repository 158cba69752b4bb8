// Reference-count unit testbench with a map-level model
//
// One commit stream feeds the integer and the FP instance, as at the top.
// The testbench plays the ROB's commit and the free list's rebuild walk, and
// checks every push of both instances against the frees of its own model.
module tb_refcount;
  import nh_pkg::*;
  import tb_refcount_pkg::*;

  localparam nh_cfg_t Cfg = NhCfgFull;
  localparam int Threads = Cfg.threads;
  localparam int NumRegs[Classes] = '{Cfg.int_pregs, Cfg.fp_pregs};
  localparam int NumAregs[Classes] = '{Cfg.int_aregs, Cfg.fp_aregs};
  localparam int MaxRegs = Cfg.int_pregs > Cfg.fp_pregs ? Cfg.int_pregs : Cfg.fp_pregs;
  localparam int CountW = 5;
  localparam int PushLatency = 1;
  localparam int IdleWait = 2;
  localparam int WalkCycles = (MaxRegs + GroupWidth - 1) / GroupWidth;
  localparam int MaxCycles = 400000;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk = !clk;

  // Count-stage lanes in, push stage and counts out, per class
  thread_t [Classes-1:0][CommitWidth-1:0] lane_thread;
  logic [Classes-1:0][CommitWidth-1:0] lane_inc;
  preg_t [Classes-1:0][CommitWidth-1:0] lane_inc_preg;
  logic [Classes-1:0][CommitWidth-1:0] lane_rel;
  preg_t [Classes-1:0][CommitWidth-1:0] lane_rel_preg;
  logic [Classes-1:0][CommitWidth-1:0] push;
  preg_t [Classes-1:0][CommitWidth-1:0] push_preg;
  thread_t [Classes-1:0][CommitWidth-1:0] push_thread;
  logic [Classes-1:0][CommitWidth-1:0][GroupCntW-1:0] push_rank;
  logic [Classes-1:0][Threads-1:0][GroupCntW-1:0] push_count;
  logic [Classes-1:0] walk_start;
  logic [Classes-1:0][MaxRegs-1:0] keep;
  logic [Classes-1:0] idle;
  logic [Classes-1:0][MaxRegs-1:0][CountW-1:0] count;

  for (genvar c = 0; c < Classes; c++) begin : g_class
    nh_refcount #(
        .Cfg     (Cfg),
        .Class   (rclass_e'(c)),
        .NumRegs (NumRegs[c]),
        .NumAregs(NumAregs[c])
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_ni),
        .lane_thread_i  (lane_thread[c]),
        .lane_inc_i     (lane_inc[c]),
        .lane_inc_preg_i(lane_inc_preg[c]),
        .lane_rel_i     (lane_rel[c]),
        .lane_rel_preg_i(lane_rel_preg[c]),
        .push_o         (push[c]),
        .push_preg_o    (push_preg[c]),
        .push_thread_o  (push_thread[c]),
        .push_rank_o    (push_rank[c]),
        .push_count_o   (push_count[c]),
        .walk_start_i   (walk_start[c]),
        .keep_i         (keep[c][NumRegs[c]-1:0]),
        .idle_o         (idle[c]),
        .count_o        (count[c][NumRegs[c]-1:0])
    );
  end

  refcount_model model[Classes];
  refcount_driver driver;

  // What the push register must hold in the next cycle, per class and lane,
  // and the counts the model holds after the last edge
  bit want_push[Classes][CommitWidth];
  int want_preg[Classes][CommitWidth];
  int want_thread[Classes][CommitWidth];
  int want_count[Classes][];

  int unsigned cycle;
  int errors;
  int checked_pushes;
  int checked_counts;
  int walk_clears;
  int idle_waits[$];

  task automatic check(string what, longint seen, longint want);
    if (seen != want) begin
      errors++;
      if (errors <= 30)
        $display("ERROR cycle %0d %s: seen %0d expected %0d", cycle, what, seen, want);
    end
  endtask

  task automatic require(int count, string what);
    if (count == 0) begin
      errors++;
      $display("ERROR no %s", what);
    end
  endtask

  function automatic bit want_any_push(int rclass);
    for (int s = 0; s < CommitWidth; s++) if (want_push[rclass][s]) return 1'b1;
    return 1'b0;
  endfunction

  // The push register and the stored counts, against the model
  task automatic check_outputs();
    for (int c = 0; c < Classes; c++) begin
      int ranks[MaxThreads];
      string name;
      name = c == RC_INT ? "integer" : "FP";
      if ($isunknown(push[c]) || $isunknown(idle[c])) begin
        errors++;
        $display("ERROR cycle %0d %s: unknown push or idle bits", cycle, name);
      end
      for (int p = 0; p < NumRegs[c]; p++) begin
        if ($isunknown(count[c][p])) begin
          errors++;
          $display("ERROR cycle %0d %s: unknown count of register %0d", cycle, name, p);
          break;
        end
      end
      ranks = '{default: 0};
      for (int s = 0; s < CommitWidth; s++) begin
        check($sformatf("%s push lane %0d", name, s), push[c][s], want_push[c][s]);
        if (push[c][s] && want_push[c][s]) begin
          check($sformatf("%s push lane %0d register", name, s), push_preg[c][s], want_preg[c][s]);
          check($sformatf("%s push lane %0d thread", name, s), push_thread[c][s],
                want_thread[c][s]);
          check($sformatf("%s push lane %0d rank", name, s), push_rank[c][s],
                ranks[want_thread[c][s]]);
          ranks[want_thread[c][s]]++;
          checked_pushes++;
        end
      end
      for (int t = 0; t < Threads; t++)
      check($sformatf("%s push count of thread %0d", name, t), push_count[c][t], ranks[t]);
      for (int p = 0; p < NumRegs[c]; p++) begin
        check($sformatf("%s count of register %0d", name, p), count[c][p], want_count[c][p]);
      end
      checked_counts++;
    end
  endtask

  // idle_o follows this cycle's lanes, so it is checked once they settle
  task automatic check_idle(bit pushing[Classes]);
    #1;
    for (int c = 0; c < Classes; c++) begin
      check($sformatf("class %0d idle", c), idle[c],
            !(|lane_inc[c]) && !(|lane_rel[c]) && !pushing[c]);
    end
  endtask

  task automatic drive_quiet();
    lane_thread = '0;
    lane_inc = '0;
    lane_inc_preg = '0;
    lane_rel = '0;
    lane_rel_preg = '0;
    walk_start = '0;
    keep = '0;
  endtask

  // Decode a group into each class's lanes as the free list's commit
  // register would, give it to the models, and work out the pushes due in
  // the next cycle
  task automatic drive(group_t group);
    for (int c = 0; c < Classes; c++) begin
      release_t freed[$];
      for (int s = 0; s < CommitWidth; s++) begin
        lane_t lane;
        lane = group[s];
        want_push[c][s] = 1'b0;
        lane_thread[c][s] = thread_t'(lane.thread);
        if (!lane.valid || !lane.has_dst || lane.rclass != c) continue;
        lane_inc[c][s] = lane.move && lane.dst != 0;
        lane_inc_preg[c][s] = preg_t'(lane.move ? lane.dst : 0);
        lane_rel[c][s] = lane.old_dst != 0;
        lane_rel_preg[c][s] = preg_t'(lane.old_dst);
      end
      model[c].commit(group, freed);
      // A freed register is pushed by the lowest lane that releases it
      foreach (freed[f]) begin
        int lane_found;
        lane_found = -1;
        for (int s = CommitWidth - 1; s >= 0; s--) begin
          if (lane_rel[c][s] && lane_rel_preg[c][s] == freed[f].preg) lane_found = s;
        end
        if (lane_found < 0) begin
          errors++;
          $display("ERROR cycle %0d: model freed register %0d that no lane released", cycle,
                   freed[f].preg);
          continue;
        end
        want_push[c][lane_found]   = 1'b1;
        want_preg[c][lane_found]   = freed[f].preg;
        want_thread[c][lane_found] = freed[f].thread;
        driver.give_back(c, freed[f].preg, 1 + $urandom_range(6));
      end
      model[c].counts(want_count[c]);
    end
  endtask

  task automatic no_pushes_due();
    for (int c = 0; c < Classes; c++) for (int s = 0; s < CommitWidth; s++) want_push[c][s] = 1'b0;
  endtask

  // One cycle: check what the last edge gave, then drive the next lanes
  task automatic step(group_t group);
    bit pushing[Classes];
    @(negedge clk);
    check_outputs();
    for (int c = 0; c < Classes; c++) pushing[c] = want_any_push(c);
    drive_quiet();
    drive(group);
    driver.tick();
    check_idle(pushing);
  endtask

  task automatic step_idle();
    group_t group;
    driver.idle(group);
    step(group);
  endtask

  // Rebuild. The walk may start only in a cycle that shows idle_o, which
  // must come exactly when no lane or push is left. Its start clears the
  // count of every register that no continuing map holds.
  task automatic rebuild(bit keep_thread[MaxThreads], int new_threads);
    bit walked[Classes][];
    int waited;
    group_t group;

    driver.idle(group);
    waited = 0;
    forever begin
      step(group);
      if (&idle) break;
      waited++;
      if (waited > IdleWait) begin
        errors++;
        $display("ERROR cycle %0d: idle not shown within %0d cycles", cycle, IdleWait);
        break;
      end
    end
    idle_waits.push_back(waited);

    // Start in this same cycle, the first that is idle
    for (int c = 0; c < Classes; c++) begin
      model[c].rebuild(keep_thread, walked[c]);
      model[c].counts(want_count[c]);
      walk_start[c] = 1'b1;
      for (int p = 0; p < NumRegs[c]; p++) begin
        keep[c][p] = p != 0 && !walked[c][p];
        if (p != 0 && walked[c][p]) walk_clears++;
      end
      // Bit 0 is not used, so it is driven at random
      keep[c][0] = 1'($urandom_range(1));
    end
    driver.rebuild(keep_thread, new_threads);
    no_pushes_due();

    // The rest of the walk, or sometimes none of it before the next commits
    repeat ($urandom_range(3) == 0 ? $urandom_range(2) : WalkCycles) step_idle();
  endtask

  // Directed cases

  // Two moves share a register, then its three holders go one at a time
  task automatic case_shared_release(int thread);
    group_t group;
    driver.idle(group);
    group[0] = driver.op(thread, RC_INT, 1);
    step(group);
    driver.idle(group);
    group[0] = driver.move(thread, RC_INT, 2, 1);
    group[1] = driver.move(thread, RC_INT, 3, 1);
    step(group);
    for (int a = 1; a <= 3; a++) begin
      driver.idle(group);
      group[0] = driver.op(thread, RC_INT, a);
      step(group);
    end
    repeat (PushLatency) step_idle();
  endtask

  // Two releases of one register in one group, and three in another
  task automatic case_double_release(int thread);
    group_t group;
    driver.idle(group);
    group[0] = driver.op(thread, RC_FP, 4);
    group[1] = driver.move(thread, RC_FP, 5, 4);
    group[2] = driver.move(thread, RC_FP, 6, 4);
    step(group);
    driver.idle(group);
    group[0] = driver.op(thread, RC_FP, 4);
    group[1] = driver.op(thread, RC_FP, 5);
    step(group);
    driver.idle(group);
    group[0] = driver.op(thread, RC_FP, 6);
    step(group);
    driver.idle(group);
    group[0] = driver.op(thread, RC_INT, 7);
    group[1] = driver.move(thread, RC_INT, 8, 7);
    group[2] = driver.move(thread, RC_INT, 9, 7);
    group[3] = driver.no_dst(thread);
    step(group);
    driver.idle(group);
    group[0] = driver.op(thread, RC_INT, 9);
    group[1] = driver.op(thread, RC_INT, 7);
    group[2] = driver.op(thread, RC_INT, 8);
    step(group);
    repeat (PushLatency) step_idle();
  endtask

  // Made, shared and freed inside one group
  task automatic case_free_in_group(int thread);
    group_t group;
    driver.idle(group);
    group[0] = driver.op(thread, RC_INT, 10);
    group[1] = driver.move(thread, RC_INT, 11, 10);
    group[2] = driver.op(thread, RC_INT, 10);
    group[3] = driver.op(thread, RC_INT, 11);
    step(group);
    // Moves of a register mapped to zero, which is never counted or freed
    driver.idle(group);
    group[0] = driver.move(thread, RC_INT, 12, 31);
    group[1] = driver.move(thread, RC_INT, 13, 31);
    group[2] = driver.move(thread, RC_FP, 12, 31);
    step(group);
    repeat (PushLatency) step_idle();
  endtask

  // Every areg of a class on one register, then copies of it committed,
  // four in one group, and finally every holder released
  task automatic case_all_on_one(int thread, int rclass);
    group_t group;
    int first;
    int top;
    first = driver.first_areg(rclass);
    top   = MaxAregs - 1;
    driver.idle(group);
    group[0] = driver.op(thread, rclass, first);
    step(group);
    for (int a = first + 1; a <= top; a += CommitWidth) begin
      driver.idle(group);
      for (int s = 0; s < CommitWidth; s++) begin
        if (a + s <= top) group[s] = driver.move(thread, rclass, a + s, first);
      end
      step(group);
    end
    // Copies onto itself: fsgnj.d f3, f3, f3 and mv x3, x3
    driver.idle(group);
    group[0] = driver.move(thread, rclass, 3, 3);
    step(group);
    driver.idle(group);
    for (int s = 0; s < CommitWidth; s++) group[s] = driver.move(thread, rclass, 3 + s, 7 - s);
    step(group);
    driver.idle(group);
    for (int s = 0; s < CommitWidth; s++) group[s] = driver.move(thread, rclass, 9, 9);
    step(group);
    // A release and a copy of the bound register together
    driver.idle(group);
    group[0] = driver.op(thread, rclass, 12);
    group[1] = driver.move(thread, rclass, 12, 13);
    step(group);
    for (int a = first; a <= top; a += CommitWidth) begin
      driver.idle(group);
      for (int s = 0; s < CommitWidth; s++) begin
        if (a + s <= top) group[s] = driver.op(thread, rclass, a + s);
      end
      step(group);
    end
    repeat (PushLatency) step_idle();
  endtask

  // SMT2 to SMT1. In its last commit cycle thread 0 commits a move onto a
  // shared register and a release of another shared register, and a release
  // that frees a third. The rebuild is asked for in the very next cycle.
  task automatic case_rebuild_last_cycle();
    group_t group;
    bit keep[MaxThreads];
    driver.idle(group);
    group[0] = driver.op(0, RC_INT, 1);
    group[1] = driver.move(0, RC_INT, 2, 1);
    group[2] = driver.op(0, RC_FP, 1);
    group[3] = driver.move(0, RC_FP, 2, 1);
    step(group);
    driver.idle(group);
    group[0] = driver.op(0, RC_INT, 5);
    group[1] = driver.move(0, RC_INT, 6, 5);
    group[2] = driver.op(1, RC_INT, 5);
    group[3] = driver.move(1, RC_INT, 6, 5);
    step(group);
    driver.idle(group);
    group[0] = driver.op(0, RC_INT, 20);
    group[1] = driver.move(1, RC_FP, 7, 8);
    group[2] = driver.op(1, RC_FP, 8);
    group[3] = driver.move(1, RC_FP, 9, 8);
    step(group);
    driver.idle(group);
    group[0] = driver.move(0, RC_INT, 3, 1);
    group[1] = driver.op(0, RC_INT, 5);
    group[2] = driver.move(0, RC_FP, 3, 2);
    group[3] = driver.op(0, RC_INT, 20);
    step(group);
    keep = '{1'b1, 1'b0, 1'b0, 1'b0};
    rebuild(keep, 1);
    // Thread 0 releases its shared registers one at a time
    for (int a = 1; a <= 6; a++) begin
      driver.idle(group);
      group[0] = driver.op(0, RC_INT, a);
      group[1] = driver.op(0, RC_FP, a);
      step(group);
    end
    repeat (PushLatency) step_idle();
  endtask

  // Every areg of every thread onto a new register, which releases
  // everything that is held
  task automatic drain_maps();
    group_t group;
    for (int t = 0; t < driver.threads; t++) begin
      for (int c = 0; c < Classes; c++) begin
        for (int a = driver.first_areg(c); a < MaxAregs; a += CommitWidth) begin
          driver.idle(group);
          for (int s = 0; s < CommitWidth; s++) begin
            if (a + s < MaxAregs) group[s] = driver.op(t, c, a + s);
          end
          step(group);
        end
      end
    end
    repeat (PushLatency + 8) step_idle();
  endtask

  // Random phases

  typedef struct {
    int threads;
    int cycles;
    int move;
    int fp;
    int hot;
    int converge;
    int one_thread;
  } phase_t;

  task automatic run_phase(phase_t phase);
    group_t group;
    driver.move_percent = phase.move;
    driver.fp_percent = phase.fp;
    driver.hot_aregs = phase.hot;
    driver.converge_percent = phase.converge;
    driver.one_thread_percent = phase.one_thread;
    for (int n = 0; n < phase.cycles; n++) begin
      driver.random_group(group);
      step(group);
    end
  endtask

  function automatic bit [MaxThreads-1:0] keep_mask(int from_threads, int to_threads);
    int continuing;
    continuing = from_threads < to_threads ? from_threads : to_threads;
    return MaxThreads'((1 << continuing) - 1);
  endfunction

  task automatic change_mode(int to_threads);
    bit keep[MaxThreads];
    bit [MaxThreads-1:0] mask;
    mask = keep_mask(driver.threads, to_threads);
    for (int t = 0; t < MaxThreads; t++) keep[t] = mask[t];
    rebuild(keep, to_threads);
  endtask

  // Reset in mid-traffic: every map goes back to register 0
  task automatic reset_all();
    @(negedge clk);
    check_outputs();
    rst_ni = 1'b0;
    drive_quiet();
    no_pushes_due();
    for (int c = 0; c < Classes; c++) begin
      model[c].reset();
      model[c].counts(want_count[c]);
    end
    driver.reset();
    driver.threads = 1;
    repeat (2) begin
      @(negedge clk);
      check_outputs();
    end
    rst_ni = 1'b1;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > MaxCycles) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  initial begin
    int seed;
    phase_t phases[$];
    int stimulus_errors;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    checked_pushes = 0;
    walk_clears = 0;
    checked_counts = 0;
    for (int c = 0; c < Classes; c++) begin
      model[c] = new(c, NumRegs[c], NumAregs[c]);
      model[c].counts(want_count[c]);
    end
    driver = new(NumRegs[RC_INT], NumRegs[RC_FP]);
    drive_quiet();
    no_pushes_due();
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Directed
    case_shared_release(0);
    case_double_release(0);
    case_free_in_group(0);
    case_all_on_one(0, RC_FP);
    case_all_on_one(0, RC_INT);
    change_mode(2);
    case_rebuild_last_cycle();
    change_mode(4);
    case_all_on_one(3, RC_FP);
    case_shared_release(2);
    drain_maps();

    // Random, through every mode change and a reset
    phases.push_back('{threads: 4, cycles: 3000, move: 30, fp: 40, hot: 8, converge: 0,
                     one_thread: 50});
    phases.push_back('{threads: 4, cycles: 3000, move: 60, fp: 50, hot: 4, converge: 30,
                     one_thread: 80});
    phases.push_back('{threads: 2, cycles: 3000, move: 50, fp: 40, hot: 32, converge: 50,
                     one_thread: 50});
    phases.push_back('{threads: 1, cycles: 4000, move: 85, fp: 60, hot: 32, converge: 90,
                     one_thread: 100});
    phases.push_back('{threads: 4, cycles: 3000, move: 70, fp: 50, hot: 3, converge: 20,
                     one_thread: 30});
    phases.push_back('{threads: 1, cycles: 3000, move: 40, fp: 30, hot: 6, converge: 10,
                     one_thread: 100});
    phases.push_back('{threads: 2, cycles: 3000, move: 90, fp: 50, hot: 32, converge: 95,
                     one_thread: 90});
    foreach (phases[p]) begin
      if (p == 5) reset_all();
      if (driver.threads != phases[p].threads) change_mode(phases[p].threads);
      run_phase(phases[p]);
    end
    drain_maps();
    change_mode(4);
    drain_maps();

    repeat (PushLatency + 2) step_idle();

    stimulus_errors = 0;
    for (int c = 0; c < Classes; c++) begin
      events_t ev;
      string   name;
      ev   = model[c].ev;
      name = c == RC_INT ? "integer" : "FP";
      stimulus_errors += model[c].stimulus_errors;
      require(ev.moves, {name, " move"});
      require(ev.moves_to_zero, {name, " move of register 0"});
      require(ev.double_release, {name, " two releases of one register in a group"});
      require(ev.count_at_bound, {name, " count at its bound"});
      require(ev.bound_kept, {name, " copy committed at the bound"});
      require(ev.free_after_shared, {name, " free after a shared release"});
      require(ev.shared_release_kept, {name, " shared release that frees nothing"});
      require(ev.free_in_group, {name, " register made and freed in one group"});
      require(ev.rebuild_kept_counts, {name, " rebuild keeping counts"});
      require(ev.rebuild_cleared_counts, {name, " rebuild clearing counts"});
      $display("%s: groups %0d moves %0d (to zero %0d) frees %0d double %0d four moves %0d", name,
               ev.groups, ev.moves, ev.moves_to_zero, ev.frees, ev.double_release,
               ev.four_moves_one_reg);
      $display("%s: at bound %0d kept at bound %0d shared free %0d shared kept %0d in group %0d",
               name, ev.count_at_bound, ev.bound_kept, ev.free_after_shared,
               ev.shared_release_kept, ev.free_in_group);
      $display("%s: rebuilds %0d keeping counts %0d clearing counts %0d", name, ev.rebuilds,
               ev.rebuild_kept_counts, ev.rebuild_cleared_counts);
    end
    require(model[RC_INT].ev.four_moves_one_reg, "integer four moves of one register in a group");
    require(model[RC_FP].ev.four_moves_one_reg, "FP four moves of one register in a group");
    check("stimulus errors", stimulus_errors, 0);
    $display("pushes checked %0d, count checks %0d, walk clears %0d, idle waits %p, cycles %0d",
             checked_pushes, checked_counts, walk_clears, idle_waits, cycle);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
