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
  localparam int PushLatency = 2;
  localparam int IdleWait = 4;
  localparam int WalkWidth = GroupWidth;
  localparam int MaxCycles = 400000;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk = !clk;

  // Unit ports
  nh_commit_t [CommitWidth-1:0] commit;
  logic [CommitWidth-1:0] commit_move;
  logic [Classes-1:0][CommitWidth-1:0] push;
  preg_t [Classes-1:0][CommitWidth-1:0] push_preg;
  thread_t [Classes-1:0][CommitWidth-1:0] push_thread;
  logic [Classes-1:0] idle;
  logic [Classes-1:0][WalkWidth-1:0] clear_valid;
  preg_t [Classes-1:0][WalkWidth-1:0] clear_preg;

  for (genvar c = 0; c < Classes; c++) begin : g_class
    nh_refcount #(
        .Cfg    (Cfg),
        .Class  (rclass_e'(c)),
        .NumRegs(NumRegs[c])
    ) u_dut (
        .clk_i        (clk),
        .rst_ni       (rst_ni),
        .commit_i     (commit),
        .commit_move_i(commit_move),
        .push_o       (push[c]),
        .push_preg_o  (push_preg[c]),
        .push_thread_o(push_thread[c]),
        .idle_o       (idle[c]),
        .clear_valid_i(clear_valid[c]),
        .clear_preg_i (clear_preg[c])
    );
  end

  refcount_model model[Classes];
  refcount_driver driver;

  // Pushes the model expects, by the cycle they must be seen in
  typedef struct {
    int cycle;
    int rclass;
    int preg;
    int thread;
  } expect_t;

  expect_t expected[$];
  int unsigned cycle;
  int errors;
  int checked_pushes;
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

  // Last cycle a group with a destination of the class was driven
  int last_commit[Classes];

  function automatic bit stages_busy(int rclass);
    return last_commit[rclass] >= 0 && cycle <= last_commit[rclass] + PushLatency;
  endfunction

  // Pushes seen in this cycle against the model's, as sets per class
  task automatic check_pushes();
    for (int c = 0; c < Classes; c++) begin
      for (int s = 0; s < CommitWidth; s++) begin
        int found;
        if (push[c][s] !== 1'b1) continue;
        found = -1;
        foreach (expected[e]) begin
          if (found < 0 && expected[e].cycle == cycle && expected[e].rclass == c &&
              expected[e].preg == push_preg[c][s])
            found = e;
        end
        if (found < 0) begin
          errors++;
          if (errors <= 30)
            $display("ERROR cycle %0d class %0d lane %0d: push of register %0d not expected", cycle,
                     c, s, push_preg[c][s]);
        end else begin
          check($sformatf("class %0d push of register %0d thread", c, push_preg[c][s]),
                push_thread[c][s], expected[found].thread);
          expected.delete(found);
          checked_pushes++;
        end
      end
    end
    for (int e = expected.size() - 1; e >= 0; e--) begin
      if (expected[e].cycle <= cycle) begin
        errors++;
        if (errors <= 30)
          $display("ERROR cycle %0d class %0d: register %0d of thread %0d not pushed", cycle,
                   expected[e].rclass, expected[e].preg, expected[e].thread);
        expected.delete(e);
      end
    end
  endtask

  // Drive a group for the next edge and give it to the models
  task automatic drive(group_t group);
    commit = '0;
    commit_move = '0;
    for (int s = 0; s < CommitWidth; s++) begin
      lane_t lane;
      lane = group[s];
      if (!lane.valid) continue;
      commit[s].valid = 1'b1;
      commit[s].thread = thread_t'(lane.thread);
      commit[s].op = lane.has_dst && lane.rclass == RC_FP ? OP_FP : OP_ALU;
      if (lane.has_dst) begin
        commit[s].dst_areg = '{valid: 1'b1, rclass: rclass_e'(lane.rclass), idx: areg_t'(lane.areg)};
        commit[s].dst = '{valid: 1'b1, rclass: rclass_e'(lane.rclass), idx: preg_t'(lane.dst)};
        commit[s].old_dst = preg_t'(lane.old_dst);
        commit_move[s] = lane.move;
      end else begin
        commit[s].op = OP_STORE;
        commit[s].is_store = 1'b1;
      end
    end
    for (int s = 0; s < CommitWidth; s++) begin
      if (group[s].valid && group[s].has_dst) last_commit[group[s].rclass] = cycle;
    end
    for (int c = 0; c < Classes; c++) begin
      release_t freed[$];
      model[c].commit(group, freed);
      foreach (freed[f]) begin
        expected.push_back('{cycle: cycle + PushLatency, rclass: c, preg: freed[f].preg,
                             thread: freed[f].thread});
        driver.give_back(c, freed[f].preg, PushLatency + $urandom_range(6));
      end
    end
  endtask

  task automatic drive_idle();
    commit = '0;
    commit_move = '0;
    clear_valid = '0;
    clear_preg = '0;
  endtask

  // One cycle: check what the unit shows, then drive the next inputs
  task automatic step(group_t group);
    @(negedge clk);
    check_pushes();
    drive_idle();
    drive(group);
    driver.tick();
  endtask

  task automatic step_idle();
    group_t group;
    driver.idle(group);
    step(group);
  endtask

  // Rebuild. The walk starts only when both instances show idle, which must
  // be exactly when the model has no push left in flight. It then clears
  // the count of every register that goes into a list.
  task automatic rebuild(bit keep[MaxThreads], int new_threads);
    bit walked[Classes][];
    int waited;
    group_t group;

    driver.idle(group);
    waited = 0;
    forever begin
      @(negedge clk);
      check_pushes();
      drive_idle();
      driver.tick();
      for (int c = 0; c < Classes; c++) check($sformatf("class %0d idle", c), idle[c], !stages_busy(c));
      if (&idle) break;
      waited++;
      if (waited > IdleWait) begin
        errors++;
        $display("ERROR cycle %0d: idle not shown within %0d cycles", cycle, IdleWait);
        break;
      end
    end
    idle_waits.push_back(waited);

    for (int c = 0; c < Classes; c++) model[c].rebuild(keep, walked[c]);
    driver.rebuild(keep, new_threads);

    for (int base = 1; base < NumRegs[RC_INT] || base < NumRegs[RC_FP]; base += WalkWidth) begin
      @(negedge clk);
      check_pushes();
      drive_idle();
      driver.tick();
      for (int c = 0; c < Classes; c++) begin
        for (int k = 0; k < WalkWidth; k++) begin
          int preg;
          preg = base + k;
          clear_preg[c][k] = preg_t'(preg);
          clear_valid[c][k] = preg < NumRegs[c] && walked[c][preg];
          if (clear_valid[c][k]) walk_clears++;
        end
      end
    end
    @(negedge clk);
    check_pushes();
    drive_idle();
    driver.tick();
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
    top = MaxAregs - 1;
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
    repeat (PushLatency) step_idle();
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
    rst_ni = 1'b0;
    drive_idle();
    expected.delete();
    for (int c = 0; c < Classes; c++) model[c].reset();
    driver.reset();
    driver.threads = 1;
    repeat (2) @(negedge clk);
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
    for (int c = 0; c < Classes; c++) begin
      model[c] = new(c, NumRegs[c], MaxAregs);
      last_commit[c] = -1;
    end
    driver = new(NumRegs[RC_INT], NumRegs[RC_FP]);
    drive_idle();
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
    require(expected.size() == 0, "push left over");

    stimulus_errors = 0;
    for (int c = 0; c < Classes; c++) begin
      events_t ev;
      string name;
      ev = model[c].ev;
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
    $display("pushes checked %0d, walk clears %0d, idle waits %p, cycles %0d", checked_pushes,
             walk_clears, idle_waits, cycle);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
