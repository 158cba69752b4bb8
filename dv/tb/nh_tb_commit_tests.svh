// Atomics behind retained stores, quiesce flushes against store commits, SMT2 commit rate

function automatic bit quiesce_store_op(op_e op);
  return op inside {OP_STORE, OP_AMO, OP_SC};
endfunction

// Retained store, an atomic of its own thread to the same doubleword, then a younger load of
// it whose address waits on a divide and a run of adds. The load's search cycles, the atomic
// write and the atomic's commit report are taken from the ports.
localparam int AtomicOffset = 'h140;
localparam int AtomicNops = 12;
localparam int AtomicAddsMin = 2;
localparam int AtomicAddsMax = 8;
localparam int AtomicDivMin = 6;
localparam int AtomicDivMax = 14;
localparam int AtomicDivStep = 2;

bit atomic_watch;
longint unsigned atomic_pc;
longint unsigned atomic_load_pc;
longint unsigned atomic_dword;
longint atomic_write_cycle;
longint atomic_commit_cycle;
longint atomic_searches[$];
bit atomic_load_committed;
xdata_t atomic_load_value;

always @(negedge clk) begin
  if (atomic_watch && rst_n) begin
    if (atomic_wr.valid && atomic_wr.thread == 0 && 64'(atomic_wr.line) == line_of(atomic_dword) &&
        atomic_write_cycle < 0)
      atomic_write_cycle = longint'(cycle);
    for (int p = 0; p < NumLoadPipes; p++)
    if (ld_req[p].valid && ld_req[p].thread == 0 &&
        (64'(ld_req[p].paddr) & ~64'd7) == atomic_dword)
      atomic_searches.push_back(longint'(cycle));
    for (int s = 0; s < CommitWidth; s++) begin
      if (!commit[s].valid || commit[s].thread != 0) continue;
      if (commit_tag[s] == atomic_pc) atomic_commit_cycle = longint'(cycle);
      if (commit_tag[s] == atomic_load_pc) begin
        atomic_load_committed = 1;
        atomic_load_value = committed_value(s);
      end
    end
  end
end

// x1 = 0x1234567, x4 = x6 = A, x5 = 1. The SC form takes its reservation ahead of the region
// and writes x10 = 2 * x1, so that the old and new bytes differ as with the AMO.
function automatic void atomic_program(bit use_sc, int adds);
  gen[0].start(0);
  gen[0].emit(enc_u('h1234, 1, 'h37));
  emit_addi(0, 1, 1, 'h567);
  emit_addi(0, 6, RegBase, AtomicOffset);
  emit_addi(0, 4, RegBase, AtomicOffset);
  emit_addi(0, 5, 0, 1);
  if (use_sc) begin
    emit_add(0, 10, 1, 1);
    gen[0].emit(enc_amo('b00010, 0, 6, 1, 8));
  end
  gen[0].emit(InsnMarkerBegin);
  emit_sd(0, 1, 0, 6);
  for (int n = 0; n < AtomicNops; n++) emit_addi(0, 0, 0, 0);
  emit_div(0, 3, 4, 5);
  atomic_pc = next_pc(0);
  if (use_sc) gen[0].emit(enc_amo('b00011, 10, 6, 1, 9));
  else gen[0].emit(enc_amo('b00000, 1, 6, 1, 2));
  for (int n = 0; n < adds; n++) emit_addi(0, 3, 3, 8);
  atomic_load_pc = next_pc(0);
  emit_ld(0, 2, -8 * adds, 3);
  emit_add(0, 7, 2, 2);
  gen[0].finish();
endfunction

// The load's value from the reference model run alone over the program
function automatic xdata_t atomic_expected_load();
  nh_ref_model solo;
  nh_ref_step_t step;
  int steps;
  solo = new(Threads);
  solo.load_image(0, write_image(), gen[0].entry);
  steps = 0;
  do begin
    solo.step(0, 0, 0, step);
    steps++;
  end while (step.pc != atomic_load_pc && !step.finished && steps < 10000);
  if (step.pc != atomic_load_pc || solo.errors() != 0)
    nh_tb_log::error($sformatf("reference run did not reach the load at %h", atomic_load_pc));
  return step.value;
endfunction

task automatic run_retain_after_atomic(bit use_sc);
  string name;
  int points;
  int window_points;
  int wrong_points;
  name = use_sc ? "retain_after_sc" : "retain_after_amo";
  points = 0;
  window_points = 0;
  wrong_points = 0;

  for (int latency = AtomicDivMin; latency <= AtomicDivMax; latency += AtomicDivStep) begin
    for (int adds = AtomicAddsMin; adds <= AtomicAddsMax; adds++) begin
      bit used[Threads];
      bit in_window;
      string searches;
      xdata_t expected;
      xdata_t stale;

      // Fresh block, retaining drain, one divide latency
      if (points > 0) restart_block();
      set_drain(0, DRAIN_REGION_RETAIN);
      config_commit();
      nh_tb_knobs::div_lat_min = latency;
      nh_tb_knobs::div_lat_max = latency;
      atomic_program(use_sc, adds);
      expected = atomic_expected_load();
      stale = 64'h0123_4567;
      if (expected == stale)
        nh_tb_log::error($sformatf("%s: the atomic leaves the retained value %h", name, stale));

      atomic_dword = gen[0].data_base + 64'(AtomicOffset);
      atomic_write_cycle = -1;
      atomic_commit_cycle = -1;
      atomic_searches.delete();
      atomic_load_committed = 0;
      atomic_load_value = '0;
      atomic_watch = 1;
      for (int t = 0; t < Threads; t++) used[t] = t == 0;
      start_programs(used);
      wait_programs(20000);
      atomic_watch = 0;
      finish_check();

      // A search from the write cycle up to the atomic's commit report. A search in the write
      // cycle is in pipe cycle 3 when the write comes, so it counts too.
      in_window = 0;
      searches = "";
      foreach (atomic_searches[k]) begin
        searches = $sformatf("%s %0d", searches, atomic_searches[k]);
        if (atomic_write_cycle >= 0 && atomic_searches[k] >= atomic_write_cycle &&
            atomic_searches[k] <= atomic_commit_cycle)
          in_window = 1;
      end
      if (in_window) window_points++;
      $display("%s: adds %0d divide %0d: write %0d, commit report %0d, searches%s, load %h%s",
               name, adds, latency, atomic_write_cycle, atomic_commit_cycle, searches,
               atomic_load_value, in_window ? ", in the window" : "");

      if (atomic_write_cycle < 0)
        nh_tb_log::error($sformatf("%s: adds %0d divide %0d: no atomic write of A reported", name,
                                   adds, latency));
      if (atomic_commit_cycle < 0 || atomic_searches.size() == 0 || !atomic_load_committed) begin
        nh_tb_log::error($sformatf(
                         "%s: adds %0d divide %0d: atomic commit %0d, %0d searches, load committed %0b",
                         name,
                         adds,
                         latency,
                         atomic_commit_cycle,
                         atomic_searches.size(),
                         atomic_load_committed
                         ));
      end else if (atomic_load_value != expected) begin
        wrong_points++;
        nh_tb_log::error($sformatf("%s: adds %0d divide %0d: ld of A committed %h, expected %h",
                                   name, adds, latency, atomic_load_value, expected));
      end
      points++;
    end
  end

  measure($sformatf("%s_points", name), real'(points));
  measure($sformatf("%s_window_points", name), real'(window_points));
  measure($sformatf("%s_wrong_points", name), real'(wrong_points));
  if (window_points == 0)
    nh_tb_log::error($sformatf("%s: no load searched from the atomic write to its commit report",
                               name));
endtask

// Quiesce flushes against store commits. Per thread we follow the uops taken and not yet
// committed or flushed, the store commit reports and the SB performs. A flush is judged in
// the cycle after it, once the commits made at its own edge have been reported.
typedef struct {
  longint unsigned pc;
  bit store;
  bit atomic;
} quiesce_uop_t;

typedef struct {
  int thread;
  bit reconfig;
  longint flush_cycle;
  bit drained;
} quiesce_flush_t;

bit quiesce_watch;
bit quiesce_active[Threads];
quiesce_uop_t quiesce_rob[Threads][$];
bit quiesce_lost[Threads];
longint quiesce_store_report[Threads];
longint unsigned quiesce_sb_stores[Threads];
longint unsigned quiesce_performs[Threads];
int quiesce_slot_thread[16];
bit quiesce_ready_last[Threads];
bit quiesce_decided_last[Threads];
quiesce_flush_t quiesce_pending[$];
longint unsigned quiesce_flushes;
longint unsigned quiesce_commit_cases;
longint unsigned quiesce_atomic_cases;
longint unsigned quiesce_store_flushes;
longint quiesce_miss_addr;
bit quiesce_miss_committed;

function automatic void quiesce_clear();
  for (int t = 0; t < Threads; t++) begin
    quiesce_active[t] = 0;
    quiesce_rob[t].delete();
    quiesce_lost[t] = 0;
    quiesce_store_report[t] = -1;
    quiesce_sb_stores[t] = 0;
    quiesce_performs[t] = 0;
    quiesce_ready_last[t] = 0;
    quiesce_decided_last[t] = 0;
  end
  quiesce_pending.delete();
  quiesce_miss_committed = 0;
endfunction

function automatic bit quiesce_holds_store(int thread);
  foreach (quiesce_rob[thread][k]) if (quiesce_rob[thread][k].store) return 1;
  return 0;
endfunction

always @(negedge clk) begin
  if (!rst_n) begin
    quiesce_clear();
  end else if (quiesce_watch) begin
    quiesce_flush_t judged[$];

    // Commit reports, oldest first
    for (int s = 0; s < CommitWidth; s++) begin
      int t;
      if (!commit[s].valid) continue;
      t = int'(commit[s].thread);
      if (quiesce_rob[t].size() == 0 || quiesce_rob[t][0].pc != commit_tag[s]) begin
        if (!quiesce_lost[t])
          nh_tb_log::error($sformatf("quiesce watch: thread %0d committed %h out of order", t,
                                     commit_tag[s]));
        quiesce_lost[t] = 1;
      end else begin
        void'(quiesce_rob[t].pop_front());
      end
      if (commit[s].op == OP_STORE) quiesce_sb_stores[t]++;
      if (quiesce_store_op(commit[s].op)) begin
        if (quiesce_decided_last[t]) quiesce_commit_cases++;
        quiesce_store_report[t] = longint'(cycle);
      end
      if (commit[s].op == OP_STORE && !quiesce_active[t] &&
          committed_store_addr(s) == 64'(quiesce_miss_addr))
        quiesce_miss_committed = 1;
    end

    // Flushes of the cycle before. With a store, AMO or SC left in the ROB the flush must come
    // at least 15 cycles after the last such commit report, with every SB entry performed.
    // Otherwise it may come four cycles after that commit, which is a report plus three.
    judged = quiesce_pending;
    quiesce_pending.delete();
    foreach (judged[k]) begin
      int t;
      longint last;
      bit held;
      t = judged[k].thread;
      last = quiesce_store_report[t];
      held = quiesce_holds_store(t);
      if (!judged[k].reconfig) begin
        quiesce_rob[t].delete();
        quiesce_lost[t] = 0;
        continue;
      end
      quiesce_flushes++;
      if (held) quiesce_store_flushes++;
      if (quiesce_lost[t]) begin
        // lost track, reported when it happened
      end else if (held && last >= 0 && judged[k].flush_cycle < last + 15) begin
        nh_tb_log::error($sformatf(
                         "REASON_RECONFIG flush of thread %0d in cycle %0d with a store in its ROB, %0d cycles after the commit report of a store, AMO or SC in cycle %0d (at least 15)",
                         t,
                         judged[k].flush_cycle,
                         judged[k].flush_cycle - last,
                         last
                         ));
      end else if (!held && last >= 0 && judged[k].flush_cycle < last + 3) begin
        nh_tb_log::error($sformatf(
                         "REASON_RECONFIG flush of thread %0d in cycle %0d, %0d cycles after the commit report of a store, AMO or SC in cycle %0d (at least 3)",
                         t,
                         judged[k].flush_cycle,
                         judged[k].flush_cycle - last,
                         last
                         ));
      end
      if (held && !judged[k].drained)
        nh_tb_log::error($sformatf(
                         "REASON_RECONFIG flush of thread %0d in cycle %0d with a store in its ROB and a committed store not yet performed",
                         t,
                         judged[k].flush_cycle
                         ));
      quiesce_rob[t].delete();
      quiesce_lost[t] = 0;
    end

    // Decision conditions at the start of this cycle: a store left in the ROB, no store
    // commit for 16 cycles and the SB drained. The first such cycle is the decision cycle.
    for (int t = 0; t < Threads; t++) begin
      bit ready;
      bit decided;
      bit quiet;
      quiet = quiesce_store_report[t] < 0 || longint'(cycle) - quiesce_store_report[t] + 1 >= 16;
      ready = quiesce_active[t] && quiet && quiesce_performs[t] == quiesce_sb_stores[t] &&
          quiesce_holds_store(t);
      decided = ready && !quiesce_ready_last[t];
      if (decided && quiesce_rob[t].size() > 0 && quiesce_rob[t][0].atomic) quiesce_atomic_cases++;
      quiesce_ready_last[t]   = ready;
      quiesce_decided_last[t] = decided;
    end

    // Flushes of this cycle, judged in the next
    for (int f = 0; f < NumFlushes; f++) begin
      int t;
      if (!flush[f].valid) continue;
      t = int'(flush[f].thread);
      if (flush[f].kind == FLUSH_BRANCH) begin
        if (!quiesce_lost[t])
          nh_tb_log::error($sformatf("quiesce watch: branch flush of thread %0d", t));
        quiesce_lost[t] = 1;
      end else begin
        quiesce_pending.push_back('{
            thread: t,
            reconfig: flush[f].reason == REASON_RECONFIG,
            flush_cycle: longint'(cycle),
            drained: quiesce_performs[t] == quiesce_sb_stores[t]
        });
      end
    end

    // Performs of this cycle, which count from the next
    if (st_req.valid && st_rsp.status == CACHE_HIT) quiesce_performs[st_req.thread]++;
    if (st_req.valid && st_rsp.status == CACHE_MISS)
      quiesce_slot_thread[st_req.slot] = int'(st_req.thread);
    if (st_done.valid) quiesce_performs[quiesce_slot_thread[st_done.slot]]++;

    // Takes of this cycle. A take in a flush cycle goes in and is killed in the next.
    if (fe_take_valid) begin
      for (int i = 0; i < int'(fe_take_count); i++)
      quiesce_rob[fe_take_thread].push_back('{
          pc: fe_tag[fe_take_thread][i],
          store: quiesce_store_op(fe_uop[fe_take_thread][i].op),
          atomic: fe_uop[fe_take_thread][i].op inside {OP_AMO, OP_SC}
      });
    end
  end
end

// Thread 1 runs rounds of a store to A that misses for 40 cycles, a divide, a store to B of
// the quotient (or an AMO to B), and eleven adds
localparam int QuiesceRounds = 6;
localparam int QuiesceDivBase = 30;
localparam int QuiesceDelayMin = 0;
localparam int QuiesceDelayMax = 24;
localparam int QuiesceMissLatency = 40;

function automatic void quiesce_program(int thread, bit use_amo);
  gen[thread].start(thread);
  emit_addi(thread, 7, RegBase, 64);
  for (int r = 0; r < QuiesceRounds; r++) begin
    emit_sd(thread, 1, 0, RegBase);
    emit_div(thread, 2, 3, 4);
    if (use_amo) gen[thread].emit(enc_amo('b00000, 2, 7, 1, 5));
    else emit_sd(thread, 2, 64, RegBase);
    for (int n = 0; n < 11; n++) emit_addi(thread, 11 + n, 11 + n, n + 1);
  end
  gen[thread].finish();
endfunction

task automatic run_reconfig_flush_commit(bit use_amo);
  string name;
  int case_points;
  int changes;
  name = use_amo ? "reconfig_flush_amo_head" : "reconfig_flush_commit_cycle";
  case_points = 0;
  changes = 0;
  quiesce_flushes = 0;
  quiesce_store_flushes = 0;

  for (int delay = QuiesceDelayMin; delay <= QuiesceDelayMax; delay++) begin
    bit used[Threads];
    bit cap_low;
    longint unsigned cases_before;
    longint unsigned first_cases;
    longint unsigned begin_cycle;
    int rounds;

    // Fresh block in SMT2, thread 1 alone
    if (delay > QuiesceDelayMin) restart_block();
    set_mode(SMT2);
    nh_tb_knobs::st_miss_lat = QuiesceMissLatency;
    nh_tb_knobs::div_lat_min = QuiesceDivBase + delay;
    nh_tb_knobs::div_lat_max = QuiesceDivBase + delay;
    quiesce_program(1, use_amo);
    quiesce_miss_addr = longint'(gen[1].data_base);
    u_cache.steer_stores = 1;
    u_cache.store_miss_mask.delete();
    u_cache.store_miss_mask[gen[1].data_base] = 8'hFF;
    quiesce_clear();
    quiesce_watch = 1;
    cases_before = use_amo ? quiesce_atomic_cases : quiesce_commit_cases;
    for (int t = 0; t < Threads; t++) used[t] = t == 1;
    start_programs(used);

    // A ROB cap change of thread 1 after each store to A that commits outside a change
    begin_cycle = cycle;
    cap_low = 1;
    rounds = 0;
    first_cases = 0;
    while (!thread_done[1] && cycle < begin_cycle + 20000) begin
      @(posedge clk);
      if (!quiesce_miss_committed) continue;
      nh_cfg_write(NH_CAP_ROB(1), cap_low ? 32'd40 : 32'd0);
      cap_low = !cap_low;
      wait_not_busy(200);
      quiesce_active[1] = 1;
      nh_cfg_write(NH_COMMIT, 1);
      wait_config_done(400);
      quiesce_active[1] = 0;
      quiesce_miss_committed = 0;
      rounds++;
      if (rounds == 1)
        first_cases = (use_amo ? quiesce_atomic_cases : quiesce_commit_cases) - cases_before;
    end
    wait_programs(20000);
    quiesce_watch = 0;
    finish_check();
    u_cache.steer_stores = 0;
    u_cache.store_miss_mask.delete();

    changes += rounds;
    if ((use_amo ? quiesce_atomic_cases : quiesce_commit_cases) > cases_before) case_points++;
    $display("%s: divide %0d: %0d cap changes, %0d cases, %0d at the first change", name,
             QuiesceDivBase + delay, rounds,
             (use_amo ? quiesce_atomic_cases : quiesce_commit_cases) - cases_before, first_cases);
    if (rounds == 0)
      nh_tb_log::error($sformatf("%s: divide %0d: no cap change was made", name,
                                 QuiesceDivBase + delay));
  end

  measure($sformatf("%s_changes", name), real'(changes));
  measure($sformatf("%s_flushes", name), real'(quiesce_flushes));
  measure($sformatf("%s_flushes_with_store", name), real'(quiesce_store_flushes));
  measure($sformatf("%s_case_points", name), real'(case_points));
  if (case_points == 0)
    nh_tb_log::error($sformatf(use_amo ? "%s: no AMO was at the ROB head at a decision" :
                                   "%s: no store committed in a decision cycle", name));
endtask

// SMT2 commit rate of a streaming thread while the other waits at its ROB head on a long
// divide or load miss, with its dependents behind it
localparam int BlockedDivLatency = 4000;
localparam int BlockedMissLatency = 2500;
localparam int BlockedGroups = 1000;
localparam real BlockedMinRate = 3.9;
localparam int BlockedDepths[3] = '{4, 12, 20};

function automatic void blocked_program(bit by_miss, int depth);
  gen[0].start(0);
  if (by_miss) emit_ld(0, 5, 0, RegBase);
  else emit_div(0, 5, 6, 7);
  for (int n = 0; n < depth; n++) emit_addi(0, 5, 5, n + 1);
  gen[0].finish();
endfunction

// Three independent integer uops and one independent FP add per group. Nothing writes x25
// or f1 to f9.
function automatic void blocked_stream_program(int groups);
  gen[1].use_fp = 1;
  gen[1].start(1);
  for (int g = 0; g < groups; g++) begin
    for (int i = 0; i < 3; i++)
    gen[1].emit(enc_i(gen[1].rand_range(-2048, 2047), NumOperandRegs, i == 1 ? 4 : 0,
                      1 + (g * 3 + i) % 20, 'h13));
    gen[1].emit(enc_r('h01, 1 + (g + 4) % 9, 1 + g % 9, 0, 10 + g % 20, 'h53));
  end
  gen[1].finish();
  gen[1].use_fp = 0;
endfunction

task automatic run_smt2_commit_blocked(bit by_miss);
  string name;
  real lowest;
  name = by_miss ? "smt2_commit_blocked_miss" : "smt2_commit_blocked_div";
  lowest = 0.0;

  foreach (BlockedDepths[d]) begin
    bit used[Threads];
    int blocked_uops;
    longint unsigned stream_uops;
    longint unsigned begin_cycle;
    longint unsigned window_begin;
    longint unsigned window_end;
    longint unsigned blocked_commits;
    longint unsigned stream_begin;
    real rate;

    // Fresh block in SMT2 under ROUND_ROBIN with the default caps
    if (d > 0) restart_block();
    nh_cfg_write(NH_SCHED_POLICY, 32'(POLICY_ROUND_ROBIN));
    set_mode(SMT2);
    nh_tb_knobs::div_lat_min = BlockedDivLatency;
    nh_tb_knobs::div_lat_max = BlockedDivLatency;
    blocked_program(by_miss, BlockedDepths[d]);
    blocked_stream_program(BlockedGroups);
    u_cache.load_miss_set.delete();
    u_cache.load_miss_latency.delete();
    u_cache.steer_loads = by_miss;
    if (by_miss) begin
      u_cache.load_miss_set[gen[0].data_base] = 1;
      u_cache.load_miss_latency[gen[0].data_base] = BlockedMissLatency;
    end
    blocked_uops = int'((gen[0].exit_pc - gen[0].code_base) / 4) + 1;
    stream_uops = longint'((gen[1].exit_pc - gen[1].code_base) / 4) + 1;
    for (int t = 0; t < Threads; t++) used[t] = t < 2;
    start_programs(used);

    // Window over the middle of thread 1's program, with every uop of thread 0 taken
    begin_cycle = cycle;
    wait ((u_fe.taken_uops[0] >= blocked_uops && commits[1] >= stream_uops / 5) ||
          cycle > begin_cycle + 20000);
    window_begin = cycle;
    stream_begin = commits[1];
    blocked_commits = commits[0];
    wait (commits[1] >= stream_uops * 4 / 5 || commits[0] != blocked_commits ||
          cycle > begin_cycle + 20000);
    window_end = cycle;
    rate = real'(commits[1] - stream_begin) / real'(window_end > window_begin ?
                                                       window_end - window_begin : 1);
    $display("%s: depth %0d: window %0d to %0d, thread 1 committed %0d", name, BlockedDepths[d],
             window_begin, window_end, commits[1] - stream_begin);
    if (u_fe.taken_uops[0] < blocked_uops)
      nh_tb_log::error($sformatf("%s: depth %0d: thread 0 had %0d of %0d uops taken", name,
                                 BlockedDepths[d], u_fe.taken_uops[0], blocked_uops));
    if (commits[0] != blocked_commits)
      nh_tb_log::error($sformatf("%s: depth %0d: thread 0 committed inside the window", name,
                                 BlockedDepths[d]));
    if (window_end < window_begin + 200)
      nh_tb_log::error($sformatf("%s: depth %0d: window of %0d cycles", name, BlockedDepths[d],
                                 window_end - window_begin));
    target_min($sformatf("%s_t1_commits_per_cycle_depth%0d", name, BlockedDepths[d]), rate,
               BlockedMinRate);
    if (d == 0 || rate < lowest) lowest = rate;

    // The blocker commits long after thread 0's last commit, past the hang limit of the
    // program wait, so we wait for it here first
    wait (commits[0] != blocked_commits || cycle > window_end + 2 * BlockedDivLatency);
    if (commits[0] == blocked_commits)
      nh_tb_log::error($sformatf("%s: depth %0d: thread 0's blocker never committed", name,
                                 BlockedDepths[d]));
    wait_programs(20000);
    finish_check();
    u_cache.steer_loads = 0;
    u_cache.load_miss_set.delete();
    u_cache.load_miss_latency.delete();
  end
  measure($sformatf("%s_t1_commits_per_cycle", name), lowest);
endtask

task automatic run_commit_test(input string name, output bit found);
  found = 1;
  unique case (name)
    "retain_after_amo": run_retain_after_atomic(0);
    "retain_after_sc": run_retain_after_atomic(1);
    "reconfig_flush_commit_cycle": run_reconfig_flush_commit(0);
    "reconfig_flush_amo_head": run_reconfig_flush_commit(1);
    "smt2_commit_blocked_div": run_smt2_commit_blocked(0);
    "smt2_commit_blocked_miss": run_smt2_commit_blocked(1);
    default: found = 0;
  endcase
endtask
