// SQ and scheduler cap tests, included in nh_tb_top

// Integer ALU uops of each thread taken and not yet issued. Every such uop
// waits in the scheduler or in rename, and both count against the cap.
int alu_waiting[Threads];
int alu_waiting_max[Threads];

always @(posedge clk) begin
  if (!rst_n || !occupancy_on) begin
    for (int t = 0; t < Threads; t++) alu_waiting[t] = 0;
  end else begin
    for (int p = 0; p < NumIssuePorts; p++) begin
      if (issue[p].valid && issue[p].op == OP_ALU) alu_waiting[issue[p].thread]--;
    end
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid) alu_waiting[flush[f].thread] = 0;
    end
    if (fe_take_valid) begin
      for (int i = 0; i < int'(fe_take_count); i++) begin
        if (fe_uop[fe_take_thread][i].op == OP_ALU) alu_waiting[fe_take_thread]++;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      if (alu_waiting[t] > alu_waiting_max[t]) alu_waiting_max[t] = alu_waiting[t];
    end
  end
end

task automatic cap_run(bit sched_fill);
  bit used[Threads];
  gen[0].start(0);
  align_group(0, 3);
  emit_blocker(0);
  for (int n = 0; n < 80; n++) begin
    if (sched_fill) emit_add(0, 1 + n % 20, RegAddr, RegAddr);
    else emit_sd(0, 1 + n % 20, 8 * n, RegBase);
  end
  gen[0].finish();
  for (int t = 0; t < Threads; t++) begin
    used[t] = t == 0;
    alu_waiting_max[t] = 0;
  end
  nh_tb_knobs::div_lat_min = 300;
  nh_tb_knobs::div_lat_max = 300;
  occupancy_start();
  start_programs_carried(used);
  wait_programs(100000);
  finish_check();
  occupancy_on = 0;
  clear_run();
endtask

task automatic cap_sq_check(logic [31:0] written, int expected);
  logic [31:0] value;
  nh_cfg_write(NH_CAP_SQ(0), written);
  config_commit();
  nh_cfg_read(NH_CAP_SQ(0), value);
  if (value != (written & 32'hFF))
    nh_tb_log::error($sformatf("NH_CAP_SQ(0) reads %0d after a write of %0d", value, written));
  cap_run(0);
  $display("SQ cap %0d: thread 0 held %0d stores", written, sq_inflight_max[0]);
  measure($sformatf("sq_cap_%0d", written), real'(sq_inflight_max[0]));
  if (sq_inflight_max[0] != expected)
    nh_tb_log::error($sformatf(
                     "thread 0 held %0d stores under NH_CAP_SQ(0) = %0d, expected %0d",
                     sq_inflight_max[0],
                     written,
                     expected
                     ));
endtask

// Room is kept for a whole group at the worst split, so the scheduler can stop
// up to three uops short of the cap, and never goes past it
task automatic cap_sched_check(logic [31:0] written, int expected);
  logic [31:0] value;
  nh_cfg_write(NH_CAP_SCHED(0), written);
  config_commit();
  nh_cfg_read(NH_CAP_SCHED(0), value);
  if (value != (written & 32'hFF))
    nh_tb_log::error($sformatf("NH_CAP_SCHED(0) reads %0d after a write of %0d", value, written));
  cap_run(1);
  $display("scheduler cap %0d: thread 0 held %0d waiting ALU uops", written, alu_waiting_max[0]);
  measure($sformatf("sched_cap_%0d", written), real'(alu_waiting_max[0]));
  if (alu_waiting_max[0] > expected || alu_waiting_max[0] < expected - 3)
    nh_tb_log::error($sformatf(
                     "thread 0 held %0d waiting uops under NH_CAP_SCHED(0) = %0d, expected %0d to %0d",
                     alu_waiting_max[0],
                     written,
                     expected - 3,
                     expected
                     ));
endtask

// SMT1: a cap inside the partition, a cap clamped up to one group, a cap
// clamped down to the partition or pool, and 0 for the mode default
task automatic run_cap_sq_sched();
  cap_sq_check(20, 20);
  cap_sq_check(1, 4);
  cap_sq_check(200, int'(Cfg.sq_entries));
  cap_sq_check(0, int'(Cfg.sq_entries));
  cap_sched_check(12, 12);
  cap_sched_check(2, 4);
  cap_sched_check(200, 2 * int'(Cfg.sched_half_entries));
  cap_sched_check(0, 2 * int'(Cfg.sched_half_entries));
endtask


// Reconfiguration flushes on flush_o per thread, and the uops the ROB mirror held at the
// last one. The mirror is read at the falling edge, before it takes the flush, and the
// thread's last commit report came at least three cycles earlier.
int reconfig_flushes[Threads];
int reconfig_flush_held[Threads];

always @(negedge clk) begin
  if (!rst_n) begin
    for (int t = 0; t < Threads; t++) begin
      reconfig_flushes[t] = 0;
      reconfig_flush_held[t] = 0;
    end
  end else begin
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid && flush[f].kind == FLUSH_THREAD && flush[f].reason == REASON_RECONFIG)
      begin
        reconfig_flushes[flush[f].thread]++;
        reconfig_flush_held[flush[f].thread] = track_on ? track_count[flush[f].thread] : -1;
      end
    end
  end
end

// Short runs of independent writes with a divide now and then, so that the ROB has often
// drained when the quiesce flush is due and sometimes still waits on the divide
function automatic void empty_rob_program(int thread, int length);
  gen[thread].start(thread);
  while (gen[thread].code.size() < length) begin
    emit_independent_run(thread, 4 + int'($urandom % 40));
    if ($urandom % 4 == 0)
      emit_div(thread, 1 + int'($urandom % 20), 21 + int'($urandom % 5), 21 + int'($urandom % 5));
  end
  gen[thread].finish();
endfunction

// One ROB cap change of thread 1, with the number of its reconfiguration flushes. A flush
// must find uops in the ROB, and a thread with none is not flushed. The mirror allows the
// larger cap until done reads back.
task automatic empty_rob_cap_change(output int flushes);
  int cap;
  int count_before;
  int other_before;
  do cap = 8 + 4 * int'($urandom % 11); while (cap == track_cap_next[1]);
  nh_cfg_write(NH_CAP_ROB(1), 32'(cap));
  wait_not_busy(200);
  if (cap > track_rob_cap[1]) track_rob_cap[1] = cap;
  track_cap_next[1] = cap;
  count_before = reconfig_flushes[1];
  other_before = reconfig_flushes[0];
  nh_cfg_write(NH_COMMIT, 1);
  wait_config_done(400);
  track_rob_cap[1] = cap;
  flushes = reconfig_flushes[1] - count_before;
  $display("cycle %0d: NH_CAP_ROB(1) = %0d done, %0d flushes of thread 1%s", cycle, cap, flushes,
           thread_done[1] ? ", program ended" : "");
  if (flushes > 1)
    nh_tb_log::error($sformatf("cap change flushed thread 1 %0d times", flushes));
  if (flushes == 1 && reconfig_flush_held[1] <= 0)
    nh_tb_log::error("reconfiguration flush of thread 1 with nothing in its ROB");
  if (reconfig_flushes[0] != other_before)
    nh_tb_log::error("cap change of thread 1 flushed thread 0");
endtask

// SMT2. ROB cap changes of thread 1 while thread 0 runs on. Thread 1 first runs a program
// that drains fast behind a sparse fetch, so that some changes find its ROB empty at the
// flush point and restart it unflushed, with its held group as the next uop. The reference model checks that it
// carries on from there. It then sits finished, and further changes must not flush it.
task automatic run_cap_change_empty_rob(int final_changes);
  bit used[Threads];
  int caps[Threads];
  int flushes;
  int running_changes;
  int running_flushed;
  int running_unflushed;
  set_mode(SMT2);
  nh_tb_knobs::pred_random_pct = 10;
  nh_tb_knobs::ld_miss_pct = 5;
  nh_tb_knobs::div_lat_min = 20;
  nh_tb_knobs::div_lat_max = 40;
  // A sparse fetch leaves the ROB empty between groups
  nh_tb_knobs::fe_bubble_pct = 85;
  mix(50, 5, 2, 15, 8, 10, 2, 0, 0, 0, 0, 0, 0);
  window(64);
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < 2;
    caps[t] = 0;
  end
  gen[0].length = 6000;
  gen[0].gen_random(0);
  empty_rob_program(1, 2500);
  track_start(SMT2, caps, caps);
  start_programs(used);

  running_changes = 0;
  running_flushed = 0;
  running_unflushed = 0;
  while (!thread_done[1] && running_changes < 40) begin
    repeat (30 + int'($urandom % 90)) @(posedge clk);
    empty_rob_cap_change(flushes);
    running_changes++;
    if (thread_done[1]) continue;
    if (flushes == 0) running_unflushed++;
    else running_flushed++;
  end
  for (int n = 0; n < 200000 && !thread_done[1]; n++) @(posedge clk);
  if (!thread_done[1]) nh_tb_log::error("thread 1 did not end");
  repeat (20) @(posedge clk);

  for (int n = 0; n < final_changes; n++) begin
    empty_rob_cap_change(flushes);
    if (flushes != 0)
      nh_tb_log::error("cap change flushed thread 1 after its program ended");
    repeat (20) @(posedge clk);
  end
  measure("cap_changes_running", real'(running_changes));
  track_require("cap_change_flushed", running_flushed);
  track_require("cap_change_unflushed_running", running_unflushed);

  wait_programs(400000);
  finish_check();
  track_report();
endtask
