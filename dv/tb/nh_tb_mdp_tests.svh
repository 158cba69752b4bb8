// Memory-dependence tests, included in nh_tb_top

// Order and snoop flushes per thread, and issues of one load address per thread
bit mdp_count_on;
longint unsigned mdp_order_flushes[Threads];
longint unsigned mdp_snoop_flushes[Threads];
longint unsigned mdp_watch_pc;
longint unsigned mdp_watch_issues[Threads];

always @(posedge clk) begin
  if (rst_n && mdp_count_on) begin
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid && flush[f].reason == REASON_ORDER) mdp_order_flushes[flush[f].thread]++;
      if (flush[f].valid && flush[f].reason == REASON_SNOOP) mdp_snoop_flushes[flush[f].thread]++;
    end
    for (int p = ISSUE_LD0; p <= ISSUE_LD1; p++) begin
      if (issue[p].valid && issue_payload[p].pc == mdp_watch_pc)
        mdp_watch_issues[issue[p].thread]++;
    end
  end
end

// The predictor is asked for with +MDP_ENABLE=1 and is off by default. The block has no
// predictor and no register to enable one yet, so a run that asks for it fails rather
// than run without it.
function automatic bit mdp_enable_requested();
  int value;
  if (!$value$plusargs("MDP_ENABLE=%d", value)) return 0;
  return value != 0;
endfunction

task automatic mdp_configure(output bit ready);
  ready = !mdp_enable_requested();
  if (!ready) nh_tb_log::error("+MDP_ENABLE=1: the block has no predictor enable register");
  else $display("mdp: predictor off");
endtask

// Long divides, so the store address comes in well after the load has read
function automatic void mdp_knobs();
  nh_tb_knobs::div_lat_min = 30;
  nh_tb_knobs::div_lat_max = 40;
endfunction

// Run the generated kernels and report flushes and commits per cycle. The window ends at
// the last commit of any used thread, ahead of the exit trap and the store drain.
task automatic mdp_run(bit used[Threads]);
  longint unsigned begin_cycle;
  longint unsigned end_cycle;
  longint unsigned committed_begin;
  longint unsigned total_order;
  for (int t = 0; t < Threads; t++) begin
    mdp_order_flushes[t] = 0;
    mdp_snoop_flushes[t] = 0;
    mdp_watch_issues[t]  = 0;
  end
  mdp_count_on = 1;
  committed_begin = committed_uops;
  start_programs(used);
  begin_cycle = cycle;
  wait_programs(400000);
  mdp_count_on = 0;
  finish_check();

  end_cycle   = begin_cycle + 1;
  total_order = 0;
  for (int t = 0; t < Threads; t++) begin
    if (!used[t]) continue;
    if (last_commit_cycle[t] > end_cycle) end_cycle = last_commit_cycle[t];
    total_order += mdp_order_flushes[t];
    measure($sformatf("order_flushes_t%0d", t), real'(mdp_order_flushes[t]));
    measure($sformatf("snoop_flushes_t%0d", t), real'(mdp_snoop_flushes[t]));
    measure($sformatf("committed_uops_t%0d", t), real'(commits[t]));
    if (last_commit_cycle[t] >= begin_cycle)
      measure($sformatf("commits_per_cycle_t%0d", t),
              real'(commits[t]) / real'(last_commit_cycle[t] - begin_cycle + 1));
  end
  measure("order_flushes", real'(total_order));
  measure("kernel_cycles", real'(end_cycle - begin_cycle));
  measure("commits_per_cycle",
          real'(committed_uops - committed_begin) / real'(end_cycle - begin_cycle));
endtask

// Every thread runs its own alias kernel
task automatic run_mdp_alias(smt_mode_e mode, int iterations);
  bit used  [Threads];
  bit ready;
  int count;
  count = mode == SMT1 ? 1 : mode == SMT2 ? 2 : 4;
  if (mode != SMT1) set_mode(mode);
  mdp_configure(ready);
  if (!ready) return;
  mdp_knobs();
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < count;
    if (used[t]) gen[t].gen_alias(t, iterations, AliasLoadOffset);
  end
  mdp_run(used);
  for (int t = 0; t < count; t++) begin
    if (mdp_order_flushes[t] == 0)
      nh_tb_log::error($sformatf("thread %0d: the alias kernel raised no order flush", t));
  end
endtask

// Threads 0 and 1 run one loop at the same addresses. Only thread 0's store and load
// alias, thread 1 stores 8 bytes above its load.
task automatic run_mdp_isolation(int iterations);
  bit used  [Threads];
  bit ready;
  set_mode(SMT2);
  mdp_configure(ready);
  if (!ready) return;
  mdp_knobs();
  gen[0].gen_alias(0, iterations, AliasLoadOffset);
  gen[1].gen_alias_entry(1, iterations, AliasLoadOffset + 8, gen[0].alias_loop_pc, gen[0].exit_pc);
  for (int t = 0; t < Threads; t++) used[t] = t < 2;
  mdp_watch_pc = gen[0].alias_load_pc;
  mdp_run(used);
  for (int t = 0; t < 2; t++) begin
    measure($sformatf("shared_load_issues_t%0d", t), real'(mdp_watch_issues[t]));
    if (mdp_watch_issues[t] < longint'(iterations))
      nh_tb_log::error($sformatf(
                       "thread %0d issued the load at %h %0d times in %0d iterations",
                       t,
                       mdp_watch_pc,
                       mdp_watch_issues[t],
                       iterations
                       ));
  end
  if (mdp_order_flushes[0] == 0)
    nh_tb_log::error("thread 0: the alias kernel raised no order flush");
  if (mdp_order_flushes[1] != 0)
    nh_tb_log::error($sformatf("thread 1: %0d order flushes without an alias", mdp_order_flushes[1]
                     ));
  if (mdp_snoop_flushes[1] != 0)
    nh_tb_log::error($sformatf(
                     "thread 1: %0d snoop flushes without a snoop source", mdp_snoop_flushes[1]));
endtask
