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
