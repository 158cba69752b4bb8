// Backpressure, reconfiguration, reset, stale-index and partition tests, included in nh_tb_top

// A thread that stays active across a mode change keeps its committed registers, so a
// new reference model takes them over from the run before
task automatic start_programs_carried(bit used[Threads]);
  nh_ref_model previous;
  previous = ref_model;
  start_programs(used);
  if (previous == null) return;
  for (int t = 0; t < Threads; t++) begin
    if (used[t] && previous.started[t]) begin
      ref_model.xreg[t] = previous.xreg[t];
      ref_model.freg[t] = previous.freg[t];
    end
  end
endtask

// Random program per used thread with backpressure on every port
task automatic run_random_pressure(smt_mode_e mode, int length);
  backpressure_start();
  run_random(mode, length);
  backpressure_check();
endtask

// Load misses only when every request of the cycle comes from a thread in the mask
bit steer_thread_on;
logic [Threads-1:0] steer_thread_mask;

task automatic steer_thread_misses();
  forever begin
    @(negedge clk);
    if (steer_thread_on) begin
      bit any;
      bit all;
      any = 0;
      all = 1;
      for (int p = 0; p < NumLoadPipes; p++) begin
        if (ld_req[p].valid) begin
          any = 1;
          if (!steer_thread_mask[ld_req[p].thread]) all = 0;
        end
      end
      nh_tb_knobs::ld_miss_pct = any && all ? 100 : 0;
    end
  end
endtask

// Longest run without a commit of each watched thread, the open run at the end included.
// A thread that has committed its exit is no longer watched.
bit gap_watch_on;
logic [Threads-1:0] gap_watch_threads;
longint unsigned gap_watch_last[Threads];
longint unsigned gap_watch_max[Threads];

always @(posedge clk) begin
  if (rst_n && gap_watch_on) begin
    bit committed[Threads];
    foreach (committed[t]) committed[t] = 0;
    for (int s = 0; s < CommitWidth; s++) if (commit[s].valid) committed[commit[s].thread] = 1;
    for (int t = 0; t < Threads; t++) begin
      if (gap_watch_threads[t] && !thread_done[t]) begin
        if (cycle - gap_watch_last[t] > gap_watch_max[t])
          gap_watch_max[t] = cycle - gap_watch_last[t];
        if (committed[t]) gap_watch_last[t] = cycle;
      end
    end
  end
end

function automatic void gap_watch_start(logic [Threads-1:0] threads);
  gap_watch_threads = threads;
  for (int t = 0; t < Threads; t++) begin
    gap_watch_last[t] = cycle;
    gap_watch_max[t]  = 0;
  end
  gap_watch_on = 1;
endfunction

// Completion of a reconfiguration against its bound. The status poll that reads done is at
// most a few cycles after the restart, and stores performed after the last poll that read
// busy are left out, so both ends err towards a longer measured time.
task automatic finish_reconfig_of(longint unsigned begin_cycle, logic [Threads-1:0] affected,
                                  string name);
  logic [31:0] status;
  longint unsigned busy_seen;
  longint unsigned done_seen;
  longint unsigned last_store;
  busy_seen = begin_cycle;
  do begin
    nh_cfg_read(NH_STATUS, status);
    if (!status[StatusDoneBit]) busy_seen = apb_access_cycle;
  end while (!status[StatusDoneBit] && cycle - begin_cycle < 20000);
  if (!status[StatusDoneBit]) begin
    nh_tb_log::error($sformatf("%s did not finish", name));
    return;
  end
  done_seen  = apb_access_cycle;
  last_store = begin_cycle;
  foreach (sb_perform_log[k]) begin
    if (affected[sb_perform_log[k].thread] && sb_perform_log[k].cycle <= busy_seen &&
        sb_perform_log[k].cycle > last_store)
      last_store = sb_perform_log[k].cycle;
  end
  $display("%s: NH_COMMIT in cycle %0d, last affected store %0d, done read in cycle %0d", name,
           begin_cycle, last_store, done_seen);
  target_max($sformatf("%s_cycles", name), real'(done_seen - last_store), 256.0);
endtask

task automatic finish_reconfig(longint unsigned begin_cycle);
  finish_reconfig_of(begin_cycle, '1, "mode_change");
endtask

// SMT4 traffic, a cap change of thread 3 alone, then SMT4 to SMT2
task automatic run_reconfig_smt4_to_smt2();
  bit used[Threads];
  longint unsigned begin_cycle;
  set_mode(SMT4);
  set_drain(2, DRAIN_REGION_RETAIN);
  set_drain(3, DRAIN_REGION);
  config_commit();
  nh_tb_knobs::pred_random_pct = 20;
  nh_tb_knobs::miss_lat_min = 150;
  nh_tb_knobs::miss_lat_max = 150;
  mix(40, 5, 2, 15, 12, 8, 2, 5, 1, 1, 1, 4, 1);
  for (int t = 0; t < Threads; t++) begin
    used[t] = 1;
    gen[t].length = 5000;
    gen[t].gen_random(t);
  end

  // Only thread 3 misses while its cap changes, so the others always have ready work
  steer_thread_mask = 4'b1000;
  steer_thread_on   = 1;
  fork
    steer_thread_misses();
  join_none
  backpressure_start();
  start_programs(used);
  repeat (300) @(posedge clk);

  nh_cfg_write(NH_CAP_ROB(3), 32'd24);
  nh_cfg_write(NH_CAP_SQ(3), 32'd6);
  wait_not_busy(200);
  nh_cfg_write(NH_COMMIT, 1);
  begin_cycle = apb_access_cycle;
  gap_watch_start(4'b0111);
  finish_reconfig_of(begin_cycle, 4'b1000, "cap_change");
  gap_watch_on = 0;
  for (int t = 0; t < 3; t++) begin
    if (thread_done[t])
      nh_tb_log::error($sformatf("thread %0d ended before the cap change did", t));
    target_max($sformatf("commit_gap_t%0d", t), real'(gap_watch_max[t]), 32.0);
  end

  // Misses on every thread, then the mode change
  steer_thread_on = 0;
  nh_tb_knobs::ld_miss_pct = 10;
  nh_tb_knobs::miss_lat_min = 20;
  nh_tb_knobs::miss_lat_max = 60;
  nh_tb_knobs::st_miss_pct = 15;
  nh_tb_knobs::st_miss_lat = 150;
  nh_tb_knobs::inval_rate = 10;
  repeat (300) @(posedge clk);
  nh_cfg_write(NH_SMT_MODE, 32'(SMT2));
  wait_not_busy(200);
  for (int t = 0; t < Threads; t++)
    if (thread_done[t]) nh_tb_log::error($sformatf("thread %0d ended before the mode change", t));
  nh_cfg_write(NH_COMMIT, 1);
  begin_cycle = apb_access_cycle;
  gap_watch_start(4'b0011);
  finish_reconfig_of(begin_cycle, '1, "mode_change");
  gap_watch_on = 0;

  // A mode change affects every thread, so this gap is reported but has no target
  measure("commit_gap_mode_change",
          real'(gap_watch_max[0] > gap_watch_max[1] ? gap_watch_max[0] : gap_watch_max[1]));
  for (int t = 2; t < Threads; t++) begin
    thread_used[t] = 0;
    ref_model.stop_thread(t);
  end
  wait_programs(200000);
  backpressure_check();
  finish_check();
endtask

bit stall_poll_run;
bit stall_poll_idle;

// Store kernel under one drain policy. The SB-full stall cycles are counted from the ports
// and compared with the block's own counter.
task automatic store_kernel_stalls(drain_e policy, output longint unsigned stalls);
  bit used[Threads];
  logic [31:0] value;
  nh_tb_knobs::st_miss_every = 5;
  nh_tb_knobs::st_miss_lat   = 150;
  if (policy != DRAIN_STRICT) begin
    set_drain(0, policy);
    config_commit();
  end
  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  gen[0].gen_store_kernel(0, 40, 10);
  stall_track_start(int'(Cfg.sb_entries));
  start_programs(used);

  // The counter is also read while the kernel runs, so a difference shows where it starts
  stall_poll_run  = 1;
  stall_poll_idle = 0;
  fork
    begin
      int shown;
      shown = 0;
      while (stall_poll_run) begin
        longint unsigned low;
        longint unsigned high;
        low = sb_stall_cycles[0];
        nh_cfg_read(NH_CNT_SB_STALL(0), value);
        high = sb_stall_cycles[0];
        if (trace)
          $display("%0d sbcounter %0d ports %0d to %0d", apb_access_cycle, value, low, high);
        if ((longint'(value) + 1 < low || longint'(value) > high) && shown < 5) begin
          $display("stall count: counter %0d in cycle %0d, ports %0d to %0d", value,
                   apb_access_cycle, low, high);
          shown++;
        end
      end
      stall_poll_idle = 1;
    end
  join_none
  wait_programs(200000);
  stall_poll_run = 0;
  wait (stall_poll_idle);
  finish_check();
  stall_track_on = 0;
  nh_cfg_read(NH_CNT_SB_STALL(0), value);
  stalls = sb_stall_cycles[0];
  if (stall_track_lost[0]) nh_tb_log::error("the stall count lost track of thread 0");
  $display("%s: %0d SB-full stall cycles in %0d episodes counted at the ports, counter reads %0d",
           policy.name(), stalls, sb_stall_episodes[0], value);
  $display("%s: %0d store dones came in a cycle with a store request", policy.name(),
           done_with_request);

  // Both count the cycles in which the oldest uop is a completed store that finds no slot
  if (longint'(value) != stalls)
    nh_tb_log::error(
        $sformatf(
        "%s: NH_CNT_SB_STALL(0) reads %0d, the ports show %0d", policy.name(), value, stalls));
endtask

// SB-full stall cycles of the store kernel under STRICT and then REGION, against the target
task automatic run_sb_stall_region();
  longint unsigned strict_stalls;
  longint unsigned region_stalls;
  store_kernel_stalls(DRAIN_STRICT, strict_stalls);
  ref_model = null;
  tso = null;
  u_fe.stop_all();
  apply_reset(3);
  nh_tb_mem::clear();
  clear_run();
  store_kernel_stalls(DRAIN_REGION, region_stalls);
  measure("sb_full_stalls_strict", real'(strict_stalls));
  measure("sb_full_stalls_region", real'(region_stalls));
  if (strict_stalls == 0) nh_tb_log::error("store kernel saw no SB-full stall under STRICT");
  target_max("sb_full_stall_ratio",
             real'(region_stalls) / real'(strict_stalls > 0 ? strict_stalls : 1), 0.5);
endtask

// Reset with traffic everywhere. The assertion lands in a cycle with miss data or a store
// done on the ports, the next program is offered from inside the reset, and the first cycle
// after the release carries an APB access.
task automatic reset_in_traffic(bit at_return);
  longint unsigned waited;
  apb_noise_stop();
  waited = 0;
  while (at_return && !(ld_fill.valid || st_done.valid) && waited < 2000) begin
    @(negedge clk);
    waited++;
  end
  if (at_return && !(ld_fill.valid || st_done.valid))
    nh_tb_log::error("no miss return came to put the reset against");
  if (at_return)
    $display(
        "reset asserted in cycle %0d with fill %0d done %0d", cycle, ld_fill.valid, st_done.valid
    );
  ref_model = null;
  tso = null;
  u_fe.stop_all();

  // Mid-cycle the reset falls at once. At a clock edge it falls after the edge, so the
  // monitors of that edge still see the last cycle before it.
  if (at_return) rst_n = 1'b0;
  else rst_n <= 1'b0;
  psel <= 1'b0;
  penable <= 1'b0;
  for (int t = 0; t < Threads; t++) drain_policy[t] = DRAIN_STRICT;
  repeat (3) @(posedge clk);
  nh_tb_mem::clear();
  clear_run();
endtask

// The last reset cycle holds the setup phase, the release and the access phase follow. The
// reset value or the stored value is then checked, and NH_STATUS reads busy through the
// build while the offered group waits.
task automatic release_with_access(bit write, apb_addr_t addr, logic [31:0] wdata,
                                   logic [31:0] expected);
  logic [31:0] value;
  longint unsigned busy_seen;
  longint unsigned idle_seen;
  apb_bus.get(1);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= write;
  paddr <= addr;
  pwdata <= wdata;
  @(posedge clk);
  rst_n   <= 1'b1;
  penable <= 1'b1;
  @(posedge clk);
  if (cycle != reset_release_cycle)
    nh_tb_log::error($sformatf(
                     "access phase in cycle %0d, release in %0d", cycle, reset_release_cycle));
  if (!pready) nh_tb_log::error("PREADY low in the first cycle after reset");
  if (pslverr) nh_tb_log::error("PSLVERR in the first cycle after reset");
  if (!write && prdata != expected)
    nh_tb_log::error(
        $sformatf(
        "read of %03h in the first cycle after reset returned %h, not %h", addr, prdata, expected));
  psel <= 1'b0;
  penable <= 1'b0;
  @(posedge clk);
  apb_bus.put(1);
  if (write) begin
    nh_cfg_read(addr, value);
    if (value != expected)
      nh_tb_log::error($sformatf(
                       "write of %03h in the first cycle after reset reads back %h", addr, value));
  end

  // Build after reset
  nh_cfg_read(NH_CNT_COMMIT(0), value);
  if (value != 0) nh_tb_log::error($sformatf("NH_CNT_COMMIT(0) reads %0d after reset", value));
  busy_seen = 0;
  idle_seen = 0;
  do begin
    nh_cfg_read(NH_STATUS, value);
    if (value[StatusBusyBit]) busy_seen = apb_access_cycle;
    else idle_seen = apb_access_cycle;
  end while (value[StatusBusyBit] && cycle - reset_release_cycle < 2000);
  if (busy_seen == 0) nh_tb_log::error("NH_STATUS never read busy during the build");
  if (idle_seen == 0) nh_tb_log::error("the build after reset did not end");
  if (value[6:4] != 3'(SMT1)) nh_tb_log::error($sformatf("live mode %0d after reset", value[6:4]));
  wait (first_take_cycle != '1 || cycle > idle_seen + 200);
  $display(
      "reset released in cycle %0d, busy read in %0d, idle in %0d, first output %0d, first take %0d",
      reset_release_cycle, busy_seen, idle_seen, first_active_cycle, first_take_cycle);
  if (first_active_cycle <= busy_seen)
    nh_tb_log::error("an output was active during the build after reset");
  if (first_take_cycle == '1) nh_tb_log::error("the offered group was never taken");
  else if (first_take_cycle > idle_seen)
    nh_tb_log::error($sformatf(
                     "the group offered through the build was taken in cycle %0d, after %0d",
                     first_take_cycle,
                     idle_seen
                     ));
endtask

// Random program on thread 0 offered from inside the reset, so the first cycle after the
// release already has a group waiting
task automatic offer_during_reset(int length);
  bit used[Threads];
  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  gen[0].length = length;
  gen[0].gen_random(0);
  u_fe.offer_in_reset = 1;
  start_programs(used);
endtask

// SMT4 traffic with region stores in the SB and misses out, reset as miss data arrives
task automatic run_reset_smt4_regions();
  bit used[Threads];
  bit region_queued;
  longint unsigned begin_cycle;
  set_mode(SMT4);
  for (int t = 0; t < Threads; t++) set_drain(t, t % 2 == 0 ? DRAIN_REGION : DRAIN_REGION_RETAIN);
  config_commit();
  nh_tb_knobs::ld_miss_pct  = 30;
  nh_tb_knobs::miss_lat_min = 40;
  nh_tb_knobs::miss_lat_max = 120;
  nh_tb_knobs::st_miss_pct  = 40;
  nh_tb_knobs::st_miss_lat  = 150;
  mix(30, 3, 1, 20, 25, 6, 1, 0, 0, 0, 0, 10, 0);
  for (int t = 0; t < Threads; t++) begin
    used[t] = 1;
    gen[t].length = 3000;
    gen[t].gen_random(t);
  end
  start_programs(used);

  // Region stores waiting in the SB and misses of both kinds outstanding
  begin_cycle = cycle;
  do begin
    @(negedge clk);
    region_queued = 0;
    for (int t = 0; t < Threads; t++)
    foreach (ref_model.pending[t][k]) if (ref_model.pending[t][k].region) region_queued = 1;
  end while (!(region_queued && u_cache.load_misses.size() > 0 &&
               u_cache.store_misses.size() > 0) && cycle - begin_cycle < 20000);
  if (!region_queued) nh_tb_log::error("no region store was waiting in the SB at the reset");
  if (u_cache.load_misses.size() == 0 || u_cache.store_misses.size() == 0)
    nh_tb_log::error("load and store misses were not both outstanding at the reset");
  $display("reset with %0d load and %0d store misses outstanding", u_cache.load_misses.size(),
           u_cache.store_misses.size());
  reset_in_traffic(1);
  offer_during_reset(800);
  release_with_access(0, NH_SMT_MODE, '0, 32'(SMT1));
  u_fe.offer_in_reset = 0;
  wait_programs(100000);
  finish_check();

  // A second run in SMT4 starts from the reset state as well
  clear_run();
  nh_tb_knobs::ld_miss_pct = 10;
  nh_tb_knobs::st_miss_pct = 10;
  set_mode(SMT4);
  for (int t = 0; t < Threads; t++) begin
    used[t] = 1;
    gen[t].length = 800;
    gen[t].gen_random(t);
  end
  start_programs_carried(used);
  wait_programs(100000);
  finish_check();
endtask

// Reset in mid-traffic, a write in the first cycle after it, NH_COMMIT refused during the
// build, then a clean run
task automatic run_reset_midtraffic();
  bit used[Threads];
  logic [31:0] value;
  bit err;
  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  nh_tb_knobs::ld_miss_pct = 20;
  nh_tb_knobs::st_miss_pct = 20;
  gen[0].length = 600;
  gen[0].gen_random(0);
  start_programs(used);
  repeat (150 + $urandom % 200) @(posedge clk);

  reset_in_traffic(0);
  offer_during_reset(600);
  fork
    release_with_access(1, NH_SCHED_POLICY, 32'(POLICY_OCCUPANCY), 32'(POLICY_OCCUPANCY));
    begin
      // NH_COMMIT during the build is refused and sets the error bit
      wait (rst_n);
      repeat (4) @(posedge clk);
      nh_cfg_read(NH_STATUS, value);
      if (!value[StatusBusyBit]) nh_tb_log::error("the build had ended before NH_COMMIT was tried");
      apb_transfer(1, NH_COMMIT, 32'd1, value, err);
      if (!err) nh_tb_log::error("NH_COMMIT during the build was accepted");
      nh_cfg_read(NH_STATUS, value);
      if (!value[StatusErrorBit]) nh_tb_log::error("a refused NH_COMMIT left NH_STATUS.error clear");
    end
  join
  u_fe.offer_in_reset = 0;
  wait_programs(100000);
  finish_check();
endtask

// Wrong-path loads that miss, behind branches that resolve one cycle later each time, so
// that some miss return meets the flush that kills its load
task automatic run_miss_return_on_kill();
  bit used[Threads];
  nh_tb_knobs::ld_miss_pct  = 100;
  nh_tb_knobs::miss_lat_min = 12;
  nh_tb_knobs::miss_lat_max = 12;
  gen[0].start(0);
  for (int k = 0; k < 48; k++) begin
    int skip;
    emit_addi(0, 5, 0, 1);
    for (int d = 0; d < k; d++) emit_add(0, 5, 5, 0);
    skip = 4 * 5;
    gen[0].emit(enc_b(skip, 5, 5, 0));
    emit_ld(0, 6, 8 * (k % 16), RegBase);
    emit_ld(0, 7, 8 * (k % 16) + 128, RegBase);
    emit_add(0, 8, 6, 7);
    emit_add(0, 9, 8, 8);
    emit_ld(0, 10, 8 * (k % 16) + 256, RegBase);
    emit_add(0, 11, 11, 10);
  end
  for (int k = 0; k < 80; k++) emit_ld(0, 12 + k % 8, 8 * (k % 32), RegBase);
  gen[0].finish();
  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  start_programs(used);
  wait_programs(100000);
  finish_check();
  measure("kill_cycle_returns", real'(kill_cycle_returns));
  measure("kill_cycle_index_reuses", real'(kill_cycle_reuses));
  measure("stale_returns", real'(stale_returns));
  measure("stale_holds", real'(stale_holds));
  if (kill_cycle_returns == 0) nh_tb_log::error("no miss return came in its load's kill cycle");
  if (kill_cycle_reuses == 0)
    nh_tb_log::error("no load reused an index whose return came in the kill cycle");
  if (stale_returns == 0 || stale_holds == 0)
    nh_tb_log::error("no stale return held a later load, so the hold check was not exercised");
endtask

// Back-to-back APB transfers with no idle cycle between them
task automatic apb_burst(input bit write[], input apb_addr_t addr[], input logic [31:0] wdata[],
                         output logic [31:0] rdata[], output bit err[],
                         output longint unsigned access[]);
  int count;
  count = write.size();
  rdata = new[count];
  err = new[count];
  access = new[count];
  apb_bus.get(1);
  psel <= 1'b1;
  for (int i = 0; i < count; i++) begin
    penable <= 1'b0;
    pwrite  <= write[i];
    paddr   <= addr[i];
    pwdata  <= wdata[i];
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    rdata[i] = prdata;
    err[i] = pslverr;
    access[i] = cycle;
  end
  psel <= 1'b0;
  penable <= 1'b0;
  @(posedge clk);
  apb_bus.put(1);
endtask

// Uops of each thread taken and not yet committed, by structure
bit occupancy_on;
int rob_inflight[Threads];
int lq_inflight[Threads];
int sq_inflight[Threads];
int rob_inflight_max[Threads];
int lq_inflight_max[Threads];
int sq_inflight_max[Threads];
bit lq_index_seen[Threads][64];
bit sq_index_seen[Threads][64];

always @(posedge clk) begin
  if (!rst_n || !occupancy_on) begin
    for (int t = 0; t < Threads; t++) begin
      rob_inflight[t] = 0;
      lq_inflight[t]  = 0;
      sq_inflight[t]  = 0;
    end
  end else begin
    for (int s = 0; s < CommitWidth; s++) begin
      if (commit[s].valid) begin
        rob_inflight[commit[s].thread]--;
        if (commit[s].is_load) lq_inflight[commit[s].thread]--;
        if (commit[s].is_store) sq_inflight[commit[s].thread]--;
      end
    end
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid) begin
        if (flush[f].kind != FLUSH_THREAD)
          nh_tb_log::error("occupancy count: unexpected branch flush");
        rob_inflight[flush[f].thread] = 0;
        lq_inflight[flush[f].thread]  = 0;
        sq_inflight[flush[f].thread]  = 0;
      end
    end
    if (fe_take_valid) begin
      for (int i = 0; i < int'(fe_take_count); i++) begin
        rob_inflight[fe_take_thread]++;
        if (fe_uop[fe_take_thread][i].op == OP_LOAD) lq_inflight[fe_take_thread]++;
        if (fe_uop[fe_take_thread][i].op == OP_STORE) sq_inflight[fe_take_thread]++;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      if (rob_inflight[t] > rob_inflight_max[t]) rob_inflight_max[t] = rob_inflight[t];
      if (lq_inflight[t] > lq_inflight_max[t]) lq_inflight_max[t] = lq_inflight[t];
      if (sq_inflight[t] > sq_inflight_max[t]) sq_inflight_max[t] = sq_inflight[t];
    end
    for (int p = ISSUE_LD0; p <= ISSUE_LD1; p++)
    if (issue[p].valid) lq_index_seen[issue[p].thread][issue[p].lq_idx] = 1;
    if (issue[ISSUE_ST].valid) sq_index_seen[issue[ISSUE_ST].thread][issue[ISSUE_ST].sq_idx] = 1;
  end
end

function automatic void occupancy_start();
  for (int t = 0; t < Threads; t++) begin
    rob_inflight_max[t] = 0;
    lq_inflight_max[t]  = 0;
    sq_inflight_max[t]  = 0;
    foreach (lq_index_seen[t][i]) lq_index_seen[t][i] = 0;
    foreach (sq_index_seen[t][i]) sq_index_seen[t][i] = 0;
  end
  occupancy_on = 1;
endfunction

function automatic void emit_nop(int thread);
  emit_addi(thread, 0, 0, 0);
endfunction

// Pads with NOPs until the next instruction sits at the given place in its group of four.
// Straight-line code from the entry is taken in groups of exactly four.
function automatic void align_group(int thread, int lane);
  while (gen[thread].code.size() % GroupWidth != lane) emit_nop(thread);
endfunction

// A divide that takes 400 cycles holds the head while the structure behind it fills
function automatic void emit_blocker(int thread);
  gen[thread].emit(enc_r(1, 2, 1, 4, RegAddr, 'h33));
endfunction

// Fill the SQ, then the LQ, then the ROB of every thread of a mode behind missing loads
task automatic full_partitions_mode(smt_mode_e mode);
  bit used[Threads];
  int count;
  int rob_part;
  int lq_part;
  int sq_part;
  count = mode == SMT1 ? 1 : mode == SMT2 ? 2 : 4;
  rob_part = int'(Cfg.rob_entries) / count;
  lq_part = int'(Cfg.lq_entries) / count;
  sq_part = int'(Cfg.sq_entries) / count;
  if (mode != SMT1) set_mode(mode);
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < count;
    if (!used[t]) continue;
    gen[t].start(t);

    // Stores behind the head, in whole groups from lane 0
    align_group(t, 3);
    emit_blocker(t);
    for (int s = 0; s < sq_part + 8; s++) emit_sd(t, 1 + s % 20, 8 * s, RegBase);

    // Loads, in whole groups from lane 0
    align_group(t, 3);
    emit_blocker(t);
    for (int l = 0; l < lq_part + 8; l++) emit_ld(t, 1 + l % 20, 8 * l, RegBase);

    // NOPs, with the blocker as the first uop
    align_group(t, 0);
    emit_blocker(t);
    for (int n = 0; n < rob_part + 8; n++) emit_nop(t);
    gen[t].finish();
  end
  nh_tb_knobs::div_lat_min = 400;
  nh_tb_knobs::div_lat_max = 400;
  occupancy_start();
  start_programs_carried(used);
  wait_programs(100000);
  finish_check();
  occupancy_on = 0;
  for (int t = 0; t < count; t++) begin
    int lq_indices;
    int sq_indices;
    lq_indices = 0;
    sq_indices = 0;
    foreach (lq_index_seen[t][i]) lq_indices += int'(lq_index_seen[t][i]);
    foreach (sq_index_seen[t][i]) sq_indices += int'(sq_index_seen[t][i]);
    $display(
        "%s thread %0d: ROB %0d of %0d, LQ %0d of %0d (%0d indices), SQ %0d of %0d (%0d indices)",
        mode.name(), t, rob_inflight_max[t], rob_part, lq_inflight_max[t], lq_part, lq_indices,
        sq_inflight_max[t], sq_part, sq_indices);
    if (rob_inflight_max[t] != rob_part)
      nh_tb_log::error($sformatf(
                       "%s thread %0d: ROB held %0d uops, partition %0d",
                       mode.name(),
                       t,
                       rob_inflight_max[t],
                       rob_part
                       ));
    if (lq_inflight_max[t] != lq_part)
      nh_tb_log::error($sformatf(
                       "%s thread %0d: LQ held %0d loads, partition %0d",
                       mode.name(),
                       t,
                       lq_inflight_max[t],
                       lq_part
                       ));
    if (sq_inflight_max[t] != sq_part)
      nh_tb_log::error($sformatf(
                       "%s thread %0d: SQ held %0d stores, partition %0d",
                       mode.name(),
                       t,
                       sq_inflight_max[t],
                       sq_part
                       ));
    if (lq_indices != lq_part)
      nh_tb_log::error($sformatf(
                       "%s thread %0d: loads used %0d LQ indices, partition %0d",
                       mode.name(),
                       t,
                       lq_indices,
                       lq_part
                       ));
    if (sq_indices != sq_part)
      nh_tb_log::error($sformatf(
                       "%s thread %0d: stores used %0d SQ indices, partition %0d",
                       mode.name(),
                       t,
                       sq_indices,
                       sq_part
                       ));
  end
  clear_run();
endtask

task automatic run_full_partitions();
  full_partitions_mode(SMT1);
  full_partitions_mode(SMT2);
  full_partitions_mode(SMT4);
endtask

// NH_COMMIT samples the shadow registers between the write just before it and the write
// just after it, both issued back to back with it
task automatic commit_sample_pair(apb_addr_t addr, logic [31:0] early, logic [31:0] late);
  bit write[] = '{1, 1, 1};
  apb_addr_t addrs[] = '{addr, NH_COMMIT, addr};
  logic [31:0] data[] = '{early, 32'd1, late};
  logic [31:0] rdata[];
  bit err[];
  longint unsigned access[];
  logic [31:0] value;
  wait_not_busy(200);
  apb_burst(write, addrs, data, rdata, err, access);
  foreach (err[i])
    if (err[i])
      nh_tb_log::error($sformatf("burst access %0d to %03h answered PSLVERR", i, addrs[i]));
  if (access[1] != access[0] + 2 || access[2] != access[1] + 2)
    nh_tb_log::error("burst accesses were not back to back");
  wait_config_done(400);
  nh_cfg_read(addr, value);
  if (value != late)
    nh_tb_log::error($sformatf(
                     "shadow %03h reads %h, the write after NH_COMMIT was %h", addr, value, late));
endtask

// Thread 0 program that fills its ROB behind a missing load, for a ROB cap check
task automatic rob_cap_run(int expected_cap);
  bit used[Threads];
  gen[0].start(0);
  align_group(0, 0);
  emit_blocker(0);
  for (int n = 0; n < expected_cap + 16; n++) emit_nop(0);
  gen[0].finish();
  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  nh_tb_knobs::div_lat_min = 300;
  nh_tb_knobs::div_lat_max = 300;
  occupancy_start();
  start_programs_carried(used);
  wait_programs(100000);
  finish_check();
  occupancy_on = 0;
  $display("ROB cap %0d: thread 0 held %0d uops", expected_cap, rob_inflight_max[0]);
  if (rob_inflight_max[0] != expected_cap)
    nh_tb_log::error(
        $sformatf("thread 0 held %0d uops under a ROB cap of %0d", rob_inflight_max[0], expected_cap
        ));
  clear_run();
endtask

task automatic run_commit_sample_cycle();
  logic [31:0] status;

  // Mode: SMT2 written just before NH_COMMIT is applied, SMT4 just after is held
  commit_sample_pair(NH_SMT_MODE, 32'(SMT2), 32'(SMT4));
  nh_cfg_read(NH_STATUS, status);
  if (status[6:4] != 3'(SMT2))
    nh_tb_log::error($sformatf("live mode %0d after NH_COMMIT, expected SMT2", status[6:4]));
  if (active != 4'b0011) nh_tb_log::error($sformatf("active threads %b in SMT2", active));
  config_commit();
  nh_cfg_read(NH_STATUS, status);
  if (status[6:4] != 3'(SMT4))
    nh_tb_log::error($sformatf("live mode %0d after the second NH_COMMIT", status[6:4]));

  // ROB cap of thread 0: 24 just before, 8 just after
  commit_sample_pair(NH_CAP_ROB(0), 32'd24, 32'd8);
  rob_cap_run(24);
  config_commit();
  rob_cap_run(8);
endtask
