// Free lists with committed moves and rebuilds after heavy sharing
//
// The testbench plays rename, commit and the rebuild around nh_freelist. It
// keeps its own speculative and committed maps, eliminates moves by pointing
// the destination at the source's register, and checks every pop, the free
// counts at each quiet point and the lists after each rebuild against the
// distinct registers that its maps hold.
module tb_freelist_move;
  import nh_pkg::*;

  localparam nh_cfg_t Cfg = NhCfgFull;
  localparam int Threads = Cfg.threads;
  localparam int Classes = 2;
  localparam int Aregs = 32;
  localparam int NumRegs[Classes] = '{Cfg.int_pregs, Cfg.fp_pregs};
  localparam int CommitDelay = 2;
  localparam int SettleCycles = 4;
  localparam int RebuildTimeout = 400;
  localparam int MaxCycles = 300000;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk = !clk;

  nh_live_t live;
  logic rd_valid;
  thread_t rd_thread;
  preg_t [GroupWidth-1:0] free_int;
  preg_t [GroupWidth-1:0] free_fp;
  logic [Threads-1:0][PregW-1:0] avail_int;
  logic [Threads-1:0][PregW-1:0] avail_fp;
  logic pop_valid;
  thread_t pop_thread;
  logic [GroupWidth-1:0] pop_int;
  logic [GroupWidth-1:0] pop_fp;
  nh_alloc_t alloc;
  nh_commit_t [CommitWidth-1:0] commit;
  nh_flush_t [NumFlushes-1:0] flush;
  nh_rebuild_t rebuild;
  logic rebuild_done;
  thread_t rmt_rd_thread;
  rclass_e rmt_rd_class;
  areg_t [GroupWidth-1:0] rmt_rd_areg;
  preg_t [GroupWidth-1:0] rmt_rd_preg;

  nh_freelist #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .live_i         (live),
      .rd_valid_i     (rd_valid),
      .rd_thread_i    (rd_thread),
      .free_int_o     (free_int),
      .free_fp_o      (free_fp),
      .avail_int_o    (avail_int),
      .avail_fp_o     (avail_fp),
      .pop_valid_i    (pop_valid),
      .pop_thread_i   (pop_thread),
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

  // Testbench maps, indexed by class, thread and areg
  int spec_map  [Classes][Threads][Aregs];
  int commit_map[Classes][Threads][Aregs];

  typedef struct {
    int cycle;
    bit has_dst;
    int rclass;
    int areg;
    int dst;
    int old_dst;
    bit move;
  } uop_t;

  uop_t in_flight[Threads][$];

  always_comb begin
    for (int k = 0; k < GroupWidth; k++) begin
      rmt_rd_preg[k] = preg_t'(commit_map[rmt_rd_class][rmt_rd_thread][rmt_rd_areg[k]]);
    end
  end

  int unsigned cycle;
  int errors;
  int active_threads;
  int pops;
  int moves_renamed;
  int moves_committed;
  int moves_to_zero;
  int quiet_checks;
  int rebuild_checks;
  int max_shared[Classes];
  int max_kept_saved[Classes];
  int move_percent;
  int converge_percent;
  int hot_aregs;
  bit renaming;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MaxCycles) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic int first_areg(int rclass);
    return rclass == RC_INT ? 1 : 0;
  endfunction

  function automatic int quota(int rclass);
    int shift;
    shift = active_threads == 4 ? 2 : active_threads == 2 ? 1 : 0;
    return (NumRegs[rclass] - 1) >> shift;
  endfunction

  // Distinct registers and map entries that a committed map holds
  function automatic int distinct_held(int rclass, int t);
    bit seen[int];
    for (int a = first_areg(rclass); a < Aregs; a++) begin
      if (commit_map[rclass][t][a] != 0) seen[commit_map[rclass][t][a]] = 1'b1;
    end
    return seen.num();
  endfunction

  function automatic int entries_held(int rclass, int t);
    int n;
    n = 0;
    for (int a = first_areg(rclass); a < Aregs; a++) n += commit_map[rclass][t][a] != 0;
    return n;
  endfunction

  // A popped register is held by no map and no uop in flight
  function automatic bit held_anywhere(int rclass, int preg);
    for (int t = 0; t < Threads; t++) begin
      for (int a = 0; a < Aregs; a++) begin
        if (spec_map[rclass][t][a] == preg || commit_map[rclass][t][a] == preg) return 1'b1;
      end
      foreach (in_flight[t][i]) begin
        if (in_flight[t][i].has_dst && in_flight[t][i].rclass == rclass &&
            in_flight[t][i].dst == preg)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int available(int rclass, int t);
    return rclass == RC_INT ? int'(avail_int[t]) : int'(avail_fp[t]);
  endfunction

  function automatic int pick_areg(int rclass);
    int first;
    first = first_areg(rclass);
    if ($urandom_range(99) < 70) return first + $urandom_range(hot_aregs - 1);
    return $urandom_range(Aregs - 1, first);
  endfunction

  // Areg of the thread that holds its most shared register
  function automatic int busiest_areg(int rclass, int t);
    int refs [int];
    int best;
    best = first_areg(rclass);
    for (int a = first_areg(rclass); a < Aregs; a++) begin
      int preg;
      preg = spec_map[rclass][t][a];
      refs[preg] = refs.exists(preg) ? refs[preg] + 1 : 1;
      if (refs[preg] > refs[spec_map[rclass][t][best]]) best = a;
    end
    return best;
  endfunction

  task automatic drive_quiet();
    rd_valid = 1'b0;
    rd_thread = '0;
    pop_valid = 1'b0;
    pop_thread = '0;
    pop_int = '0;
    pop_fp = '0;
    commit = '0;
    rebuild = '0;
  endtask

  // Commit up to four of the oldest uops old enough, from one or two threads
  task automatic drive_commit();
    int slot;
    int first_thread;
    slot = 0;
    first_thread = $urandom_range(active_threads - 1);
    for (int n = 0; n < active_threads && slot < CommitWidth; n++) begin
      int t;
      int take;
      t = (first_thread + n) % active_threads;
      take = $urandom_range(CommitWidth - slot);
      while (take > 0 && in_flight[t].size() > 0 && in_flight[t][0].cycle + CommitDelay <= cycle)
      begin
        uop_t uop;
        uop = in_flight[t].pop_front();
        commit[slot].valid = 1'b1;
        commit[slot].thread = thread_t'(t);
        commit[slot].dst.valid = uop.has_dst;
        commit[slot].dst.rclass = rclass_e'(uop.rclass);
        commit[slot].dst.idx = preg_t'(uop.dst);
        commit[slot].dst_areg.valid = uop.has_dst;
        commit[slot].dst_areg.rclass = rclass_e'(uop.rclass);
        commit[slot].dst_areg.idx = areg_t'(uop.areg);
        commit[slot].old_dst = preg_t'(uop.old_dst);
        commit[slot].move = uop.move;
        if (uop.has_dst) begin
          if (commit_map[uop.rclass][t][uop.areg] != uop.old_dst)
            fail($sformatf(
                 "thread %0d commits old mapping %0d of areg %0d, map holds %0d",
                 t,
                 uop.old_dst,
                 uop.areg,
                 commit_map[uop.rclass][t][uop.areg]
                 ));
          commit_map[uop.rclass][t][uop.areg] = uop.dst;
        end
        moves_committed += uop.move;
        slot++;
        take--;
      end
    end
  endtask

  // Rename one group of the thread whose heads were read in the last cycle
  task automatic drive_rename(int t);
    int used  [Classes];
    int room  [Classes];
    int lanes;
    used = '{0, 0};
    for (int c = 0; c < Classes; c++) room[c] = available(c, t);
    lanes = $urandom_range(GroupWidth, 1);
    pop_thread = thread_t'(t);
    for (int j = 0; j < lanes; j++) begin
      uop_t uop;
      int   rclass;
      uop = '{
          cycle: cycle,
          has_dst: 1'b1,
          rclass: 0,
          areg: 0,
          dst: 0,
          old_dst: 0,
          move: 1'b0
      };
      if ($urandom_range(99) < 10) begin
        uop.has_dst = 1'b0;
        in_flight[t].push_back(uop);
        continue;
      end
      rclass = $urandom_range(1);
      uop.rclass = rclass;
      uop.areg = pick_areg(rclass);
      uop.old_dst = spec_map[rclass][t][uop.areg];
      if ($urandom_range(99) < move_percent) begin
        int source;
        source = $urandom_range(99) < converge_percent ? busiest_areg(rclass, t) :
            pick_areg(rclass);
        uop.move = 1'b1;
        uop.dst = spec_map[rclass][t][source];
        moves_renamed++;
        moves_to_zero += uop.dst == 0;
      end else begin
        if (used[rclass] >= room[rclass]) break;
        uop.dst = pop_one(rclass, used[rclass]);
        used[rclass]++;
      end
      spec_map[rclass][t][uop.areg] = uop.dst;
      in_flight[t].push_back(uop);
    end
    pop_valid = pop_int != '0 || pop_fp != '0;
  endtask

  function automatic int pop_one(int rclass, int rank);
    int preg;
    preg = rclass == RC_INT ? int'(free_int[rank]) : int'(free_fp[rank]);
    if (preg == 0 || held_anywhere(rclass, preg))
      fail($sformatf("class %0d pop of register %0d, which is not free", rclass, preg));
    if (rclass == RC_INT) pop_int[rank] = 1'b1;
    else pop_fp[rank] = 1'b1;
    pops++;
    return preg;
  endfunction

  // One cycle. The pops of the group read in the last cycle and the commits
  // are driven together, and the next group's read is set up beside them.
  task automatic step(int read_next, int rename_now);
    @(negedge clk);
    drive_quiet();
    #1;
    if (rename_now >= 0) drive_rename(rename_now);
    drive_commit();
    if (read_next >= 0) begin
      rd_valid  = 1'b1;
      rd_thread = thread_t'(read_next);
    end
  endtask

  function automatic int anything_in_flight();
    int n;
    n = 0;
    for (int t = 0; t < Threads; t++) n += in_flight[t].size();
    return n;
  endfunction

  // Commit everything, let the pushes land, and compare every free count with
  // the quota less the distinct registers the thread holds
  // Each running thread's free count against its quota less the distinct
  // registers it holds
  function automatic void check_free_counts(string when);
    for (int t = 0; t < active_threads; t++) begin
      for (int c = 0; c < Classes; c++) begin
        int want;
        want = quota(c) - distinct_held(c, t);
        if (available(c, t) != want)
          fail($sformatf("%s: thread %0d class %0d has %0d free, expected %0d (%0d entries, %0d distinct)",
                         when, t, c, available(c, t), want, entries_held(c, t),
                         distinct_held(c, t)));
      end
    end
  endfunction

  task automatic settle();
    int guard;
    guard = 0;
    while (anything_in_flight() > 0 && guard < 1000) begin
      step(-1, -1);
      guard++;
    end
    repeat (SettleCycles) step(-1, -1);
    @(negedge clk);
    drive_quiet();
    #1;
    check_free_counts("at rest");
    for (int t = 0; t < active_threads; t++) begin
      for (int c = 0; c < Classes; c++) begin
        if (entries_held(c, t) - distinct_held(c, t) > max_shared[c])
          max_shared[c] = entries_held(c, t) - distinct_held(c, t);
      end
    end
    quiet_checks++;
  endtask

  // Mode change right after the last commit, so the rebuild starts with the
  // last releases still in the count and push stages
  task automatic change_mode(int to_threads);
    logic [MaxThreads-1:0] keep;
    int waited;
    int guard;
    guard = 0;
    while (anything_in_flight() > 0 && guard < 1000) begin
      step(-1, -1);
      guard++;
    end
    keep = '0;
    for (int t = 0; t < Threads; t++) keep[t] = t < active_threads && t < to_threads;
    for (int c = 0; c < Classes; c++) begin
      for (int t = 0; t < Threads; t++) begin
        if (keep[t] && entries_held(c, t) - distinct_held(c, t) > max_kept_saved[c])
          max_kept_saved[c] = entries_held(c, t) - distinct_held(c, t);
      end
    end
    @(negedge clk);
    drive_quiet();
    live.smt_mode = to_threads == 4 ? SMT4 : to_threads == 2 ? SMT2 : SMT1;
    live.active   = nh_active_mask(live.smt_mode);
    rebuild.start = 1'b1;
    rebuild.keep  = keep;
    @(negedge clk);
    drive_quiet();
    for (int c = 0; c < Classes; c++) begin
      for (int t = 0; t < Threads; t++) begin
        if (keep[t]) continue;
        for (int a = 0; a < Aregs; a++) begin
          spec_map[c][t][a]   = 0;
          commit_map[c][t][a] = 0;
        end
      end
    end
    waited = 0;
    while (!rebuild_done && waited < RebuildTimeout) begin
      @(negedge clk);
      waited++;
    end
    if (!rebuild_done) fail($sformatf("rebuild to %0d threads did not finish", to_threads));
    active_threads = to_threads;
    repeat (2) @(negedge clk);
    #1;
    check_free_counts("after rebuild");
    rebuild_checks++;
  endtask

  // Every areg of a class of the thread onto one new register, four moves
  // per cycle
  task automatic share_all(int t, int rclass);
    int   first;
    uop_t uop;
    first = first_areg(rclass);
    step(t, -1);
    @(negedge clk);
    drive_quiet();
    #1;
    uop = '{
        cycle: cycle,
        has_dst: 1'b1,
        rclass: rclass,
        areg: first,
        dst: 0,
        old_dst: spec_map[rclass][t][first],
        move: 1'b0
    };
    pop_thread = thread_t'(t);
    uop.dst = pop_one(rclass, 0);
    pop_valid = 1'b1;
    spec_map[rclass][t][first] = uop.dst;
    in_flight[t].push_back(uop);
    drive_commit();
    for (int a = first + 1; a < Aregs; a += GroupWidth) begin
      @(negedge clk);
      drive_quiet();
      #1;
      for (int k = 0; k < GroupWidth && a + k < Aregs; k++) begin
        uop = '{
            cycle: cycle,
            has_dst: 1'b1,
            rclass: rclass,
            areg: a + k,
            dst: spec_map[rclass][t][first],
            old_dst: spec_map[rclass][t][a+k],
            move: 1'b1
        };
        spec_map[rclass][t][a+k] = uop.dst;
        in_flight[t].push_back(uop);
        moves_renamed++;
      end
      drive_commit();
    end
  endtask

  task automatic run_random(int cycles);
    int next;
    int now;
    now = -1;
    for (int n = 0; n < cycles; n++) begin
      next = $urandom_range(99) < 85 ? $urandom_range(active_threads - 1) : -1;
      step(next, now);
      now = next;
    end
    step(-1, now);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    pops = 0;
    moves_renamed = 0;
    moves_committed = 0;
    moves_to_zero = 0;
    quiet_checks = 0;
    rebuild_checks = 0;
    max_shared = '{0, 0};
    max_kept_saved = '{0, 0};
    move_percent = 40;
    converge_percent = 30;
    hot_aregs = 8;
    foreach (spec_map[c, t, a]) begin
      spec_map[c][t][a]   = 0;
      commit_map[c][t][a] = 0;
    end
    live  = '0;
    alloc = '0;
    flush = '0;
    drive_quiet();
    active_threads = 0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Build after reset, as nh_reconfig asks for it
    change_mode(1);

    // Every FP areg and every integer areg of thread 0 on one register, then
    // SMT1 to SMT2 with thread 0 continuing
    share_all(0, RC_FP);
    share_all(0, RC_INT);
    settle();
    change_mode(2);
    settle();
    share_all(1, RC_FP);
    settle();
    change_mode(4);
    settle();

    // Random traffic with moves through every mode change
    for (int phase = 0; phase < 12; phase++) begin
      move_percent = $urandom_range(80, 10);
      converge_percent = $urandom_range(90);
      hot_aregs = $urandom_range(31, 2);
      run_random(1500);
      if (phase % 3 == 2) settle();
      change_mode(phase % 4 == 0 ? 1 : phase % 4 == 1 ? 4 : phase % 4 == 2 ? 2 : 4);
    end
    settle();

    for (int c = 0; c < Classes; c++) begin
      if (max_kept_saved[c] < 20)
        fail(
            $sformatf(
            "class %0d: largest sharing kept through a rebuild is %0d entries", c, max_kept_saved[c]
            ));
    end
    if (moves_committed == 0 || moves_to_zero == 0) fail("no moves, or none of register 0");
    $display("pops %0d, moves renamed %0d committed %0d (to register 0 %0d)", pops, moves_renamed,
             moves_committed, moves_to_zero);
    $display("quiet checks %0d, rebuild checks %0d, most shared entries %p, kept %p, cycles %0d",
             quiet_checks, rebuild_checks, max_shared, max_kept_saved, cycle);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
