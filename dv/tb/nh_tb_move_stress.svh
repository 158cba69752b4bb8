// Random move stress with enable changes and a mode change, included in nh_tb_top

bit storm_on;
smt_mode_e storm_from_mode;
smt_mode_e storm_mode;
logic [Threads-1:0] storm_active;
bit storm_rebase[Threads];
logic [3:0] storm_enable;
move_class_e storm_classes;

// Figures of the run
longint unsigned storm_flushes[8];
longint unsigned storm_branch_kills;
longint unsigned storm_thread_kills;
longint unsigned storm_fp_moves;
longint unsigned storm_zero_moves;
longint unsigned storm_toggles;
longint unsigned storm_toggles_inflight;
longint unsigned storm_rebases;
longint unsigned storm_taken_moves[3];

// Eliminated moves the mirror holds after ROB entry rob of a thread, or from it on for a
// flush from the head. A thread flush that names no live entry counts them all.
function automatic int storm_killed(int t, int rob, bit from_head);
  int k;
  int killed;
  k = from_head ? 0 : -1;
  for (int n = move_rob[t].size() - 1; n >= 0; n--) begin
    if (move_rob[t][n].rob == rob) begin
      k = from_head ? n : n + 1;
      break;
    end
  end
  if (k < 0) return 0;
  killed = 0;
  for (int n = k; n < move_rob[t].size(); n++) if (move_rob[t][n].expect_elim == 1) killed++;
  return killed;
endfunction

// Sampled at the falling edge, so the mirror holds what the rising edge will act on.
// A mode change restarts every thread at the base of its new partition, so the mirror
// takes the new geometry at each thread's first take after the active mask changes.
// The maps of the threads that leave are cleared at that change too. NH_STATUS.done is
// read a few cycles after the restart, and a register they held can be issued again by
// then.
always @(negedge clk) begin
  if (rst_n && storm_on) begin
    if (active != storm_active) begin
      storm_active = active;
      foreach (storm_rebase[t]) storm_rebase[t] = 1;
      if (storm_mode != storm_from_mode) move_mode_change(storm_from_mode, storm_mode);
      if (trace) $display("%0d storm active %b", cycle, active);
    end

    for (int f = 0; f < NumFlushes; f++) begin
      int t;
      if (!flush[f].valid) continue;
      t = int'(flush[f].thread);
      storm_flushes[flush[f].reason]++;
      if (flush[f].kind == FLUSH_BRANCH) begin
        if (storm_killed(t, int'(flush[f].rob_idx), 0) > 0) storm_branch_kills++;
      end else if (storm_killed(t, int'(flush[f].rob_idx), 1) > 0) begin
        storm_thread_kills++;
      end
    end

    for (int s = 0; s < CommitWidth; s++) begin
      if (commit[s].valid && commit[s].move) begin
        if (commit[s].dst_areg.rclass == RC_FP) storm_fp_moves++;
        if (commit[s].dst.idx == 0) storm_zero_moves++;
      end
    end

    // Marked moves by the decision the mirror expects, -1 being too close to an enable change
    if (fe_take_valid) begin
      int t;
      t = int'(fe_take_thread);
      for (int i = 0; i < int'(fe_take_count); i++) begin
        move_insn_t m;
        m = move_decode(fe_payload[t][i].insn);
        if (m.is_move && !fe_uop[t][i].fe_exc)
          storm_taken_moves[move_enabled(t, m.rclass, cycle)+1]++;
      end
    end

    if (fe_take_valid && storm_rebase[fe_take_thread]) begin
      int t;
      int count;
      t = int'(fe_take_thread);
      count = mode_threads(storm_mode);
      if (move_rob[t].size() != 0)
        move_lose(t, $sformatf("%0d uops left in the mirror at the restart", move_rob[t].size()));
      move_size = int'(Cfg.rob_entries) / count;
      move_base[t] = t * move_size;
      move_tail[t] = move_base[t];
      storm_rebase[t] = 0;
      storm_rebases++;
      if (trace) $display("%0d storm rebase t%0d base %0d", cycle, t, move_base[t]);
    end
  end
end

// One thread's enable flipped, and now and then a new class field
task automatic storm_toggle();
  int t;
  logic [3:0] enable;
  move_class_e classes;
  t = int'($urandom % mode_threads(storm_mode));
  enable = storm_enable ^ (4'b1 << t);
  classes = storm_classes;
  if ($urandom % 4 == 0) classes = move_class_e'($urandom % 3);
  if (storm_killed(t, -1, 1) > 0) storm_toggles_inflight++;
  move_ctrl(enable, classes);
  storm_enable  = enable;
  storm_classes = classes;
  storm_toggles++;
endtask

// A phase ends once threads 0 and 1 have each committed target uops, or with a target of 0
// once every program is done. A thread that ends early also ends the phase.
function automatic bit storm_phase_over(int target);
  bit all_done;
  all_done = 1;
  for (int t = 0; t < Threads; t++) if (thread_used[t] && !thread_done[t]) all_done = 0;
  if (all_done || target == 0) return all_done;
  return (commits[0] >= longint'(target) && commits[1] >= longint'(target)) || thread_done[0] ||
      thread_done[1];
endfunction

task automatic storm_toggles_until(int target, int spacing_min, int spacing_max);
  forever begin
    repeat (spacing_min + int'($urandom % (spacing_max - spacing_min + 1))) begin
      @(posedge clk);
      if (storm_phase_over(target)) return;
    end
    storm_toggle();
  end
endtask

// SMT4 to SMT2 or SMT2 to SMT4 partway through programs rich in copies, under random
// mispredicts, traps, order and snoop flushes, with one thread's enable flipped every few
// hundred cycles. Going up, threads 2 and 3 start their programs after the change.
task automatic run_move_storm(smt_mode_e from_mode, smt_mode_e to_mode, int length, int change_at,
                              int spacing_min, int spacing_max);
  bit used[Threads];
  logic [Threads-1:0] running;
  int from_count;
  int to_count;
  from_count = mode_threads(from_mode);
  to_count   = mode_threads(to_mode);
  $display("move_storm: %s to %s", from_mode.name(), to_mode.name());
  set_mode(from_mode);
  storm_from_mode = from_mode;
  storm_mode = from_mode;
  nh_tb_knobs::pred_random_pct = 35;
  nh_tb_knobs::ld_miss_pct = 25;
  nh_tb_knobs::st_miss_pct = 10;
  nh_tb_knobs::inval_rate = 10;
  nh_tb_knobs::div_lat_min = 6;
  nh_tb_knobs::div_lat_max = 40;
  mix(30, 4, 4, 14, 10, 14, 2, 8, 1, 1, 1, 1, 4);
  move_mix(30);
  pair_loops(PairLoopPct);
  for (int t = 0; t < Threads; t++) begin
    used[t] = 1;
    running[t] = 1;
    gen[t].length = length;
    gen[t].gen_random(t);
  end

  storm_enable  = 4'hF;
  storm_classes = MOVE_CLASS_BOTH;
  move_ctrl(storm_enable, storm_classes);
  move_start(from_mode, 1);
  storm_active = active;
  storm_on = 1;
  backpressure_start();
  start_programs(used);
  for (int t = from_count; t < Threads; t++) u_fe.running[t] = 0;

  storm_toggles_until(change_at, spacing_min, spacing_max);
  measure("commits_at_change_t0", real'(commits[0]));
  measure("commits_at_change_t1", real'(commits[1]));
  for (int t = 0; t < from_count; t++)
    if (thread_done[t]) nh_tb_log::error($sformatf("thread %0d ended before the mode change", t));
  storm_mode = to_mode;
  nh_cfg_write(NH_SMT_MODE, 32'(to_mode));
  wait_not_busy(400);
  nh_cfg_write(NH_COMMIT, 1);
  finish_reconfig(apb_access_cycle);
  measure("mode_change_cycle", real'(cycle));
  for (int t = to_count; t < Threads; t++) begin
    thread_used[t] = 0;
    ref_model.stop_thread(t);
  end

  // Enable bits above the thread count are ignored on write, so the started threads'
  // bits are written again before they fetch
  if (to_count > from_count) begin
    move_ctrl(storm_enable, storm_classes);
    for (int t = from_count; t < to_count; t++) u_fe.start(t, start_pc[t], exit_pc[t]);
  end

  storm_toggles_until(0, spacing_min, spacing_max);
  wait_programs(400000);
  backpressure_check();
  finish_check();
  move_test_counter_check();
  move_counter_check(running, 1);

  measure("cycles", real'(cycle));
  measure("committed_uops", real'(committed_uops));
  measure("renamed_uops", real'(renamed_uops));
  measure("branch_flushes", real'(storm_flushes[REASON_MISPREDICT]));
  measure("exception_flushes", real'(storm_flushes[REASON_EXCEPTION]));
  measure("order_flushes", real'(storm_flushes[REASON_ORDER]));
  measure("snoop_flushes", real'(storm_flushes[REASON_SNOOP]));
  measure("reconfig_flushes", real'(storm_flushes[REASON_RECONFIG]));
  measure("executed_marked_moves",
          real'(move_marked_commits[0] + move_marked_commits[1] + move_marked_commits[2] +
                move_marked_commits[3] - move_elim_commits[0] - move_elim_commits[1] -
                move_elim_commits[2] - move_elim_commits[3]));
  measure("mirror_rebases", real'(storm_rebases));
  measure("moves_taken_to_eliminate", real'(storm_taken_moves[2]));
  measure("moves_taken_to_execute", real'(storm_taken_moves[1]));
  measure("moves_taken_unchecked", real'(storm_taken_moves[0]));
  move_require("enable_changes", storm_toggles);
  move_require("enable_change_with_eliminated_move_in_flight", storm_toggles_inflight);
  move_require("branch_flush_kills_eliminated_move", storm_branch_kills);
  move_require("thread_flush_kills_eliminated_move", storm_thread_kills);
  move_require("fp_moves_eliminated", storm_fp_moves);
  move_require("moves_of_register_0", storm_zero_moves);
  move_require("chain_cuts", seen_move_chain_cut);
  move_require("shared_releases", seen_move_shared_release);
  move_require("two_releases_one_cycle", seen_move_two_releases);
endtask

function automatic bit is_move_stress_test(string name);
  return name == "move_storm";
endfunction

task automatic run_move_stress_test(string name, output bit found);
  found = 1;
  window(256);
  unique case (name)
    "move_storm": begin
      if ($urandom % 2 == 0)
        run_move_storm(SMT4, SMT2, 3000, 1200 + int'($urandom % 801), 150, 400);
      else run_move_storm(SMT2, SMT4, 3000, 1200 + int'($urandom % 801), 150, 400);
    end
    default: found = 0;
  endcase
endtask
