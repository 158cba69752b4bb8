// Flushes close behind commits and takes, included in nh_tb_top

// A flush on flush_o in cycle N is carried out at edge N, and a commit made at edge E is
// reported in E+1. The gap of a flush is N minus the thread's last commit edge at or before
// N, so a report in N+1 gives 0, one in N gives 1 and one in N-1 gives 2. The gap is only
// known in N+1, so each flush waits a cycle before it is counted.
typedef enum int {
  EDGE_BRANCH,
  EDGE_EXCEPTION,
  EDGE_ORDER,
  EDGE_RECONFIG
} edge_source_e;

localparam int EdgeSources = 4;
localparam int EdgeGaps = 8;

bit edge_pending[Threads];
edge_source_e edge_source[Threads];
bit edge_kind_thread[Threads];
longint unsigned edge_cycle[Threads];
longint unsigned edge_last_report[Threads];

// Gap counts by source, the last column seven edges or more
longint unsigned seen_edge_gap[EdgeSources][EdgeGaps];
longint unsigned seen_reconfig_edge_dst;
longint unsigned edge_reconfig_flushes;

// Offers and takes around a flush, by kind (0 branch, 1 thread)
longint unsigned seen_offer_in_flush[2];
longint unsigned seen_offer_after_flush[2];
longint unsigned seen_take_after_flush[2];

function automatic edge_source_e edge_source_of(nh_flush_t request);
  if (request.kind == FLUSH_BRANCH) return EDGE_BRANCH;
  if (request.reason == REASON_EXCEPTION) return EDGE_EXCEPTION;
  if (request.reason == REASON_RECONFIG) return EDGE_RECONFIG;
  return EDGE_ORDER;
endfunction

always @(posedge clk) begin
  if (!rst_n || !track_on) begin
    for (int t = 0; t < Threads; t++) begin
      edge_pending[t] = 0;
      edge_last_report[t] = 0;
    end
  end else begin
    bit reported[Threads];
    bit reported_dst[Threads];
    for (int t = 0; t < Threads; t++) begin
      reported[t] = 0;
      reported_dst[t] = 0;
    end
    for (int s = 0; s < CommitWidth; s++) begin
      if (commit[s].valid) begin
        reported[commit[s].thread] = 1;
        if (commit[s].dst_areg.valid) reported_dst[commit[s].thread] = 1;
      end
    end

    // Flushes of the cycle before
    for (int t = 0; t < Threads; t++) begin
      if (edge_pending[t]) begin
        int gap;
        if (reported[t]) gap = 0;
        else if (edge_last_report[t] == 0 || edge_cycle[t] + 1 - edge_last_report[t] >= EdgeGaps - 1)
          gap = EdgeGaps - 1;
        else gap = int'(edge_cycle[t] + 1 - edge_last_report[t]);
        seen_edge_gap[edge_source[t]][gap]++;
        if (gap == 0 && edge_source[t] == EDGE_RECONFIG && reported_dst[t])
          seen_reconfig_edge_dst++;
        if (fe_valid[t]) seen_offer_after_flush[edge_kind_thread[t]]++;
        if (fe_take_valid && int'(fe_take_thread) == t) seen_take_after_flush[edge_kind_thread[t]]++;
        edge_pending[t] = 0;
      end
      if (reported[t]) edge_last_report[t] = cycle;
    end

    // Flushes of this cycle
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid) begin
        int t;
        t = int'(flush[f].thread);
        edge_pending[t] = 1;
        edge_source[t] = edge_source_of(flush[f]);
        edge_kind_thread[t] = flush[f].kind == FLUSH_THREAD;
        edge_cycle[t] = cycle;
        if (edge_source[t] == EDGE_RECONFIG) edge_reconfig_flushes++;
        if (fe_valid[t]) seen_offer_in_flush[edge_kind_thread[t]]++;
      end
    end
  end
end

// Head flushes with a commit report of their thread in one of the three cycles before
function automatic longint unsigned edge_close(edge_source_e source);
  return seen_edge_gap[source][2] + seen_edge_gap[source][3] + seen_edge_gap[source][4];
endfunction

function automatic void edge_report();
  string names[EdgeSources] = '{"branch", "exception", "order", "reconfig"};
  for (int k = 0; k < EdgeSources; k++)
  $display("KNOB %s flush gap 0: %0d 1: %0d 2: %0d 3: %0d 4: %0d 5: %0d 6: %0d more: %0d",
           names[k], seen_edge_gap[k][0], seen_edge_gap[k][1], seen_edge_gap[k][2],
           seen_edge_gap[k][3], seen_edge_gap[k][4], seen_edge_gap[k][5], seen_edge_gap[k][6],
           seen_edge_gap[k][7]);
  $display("KNOB reconfig flush with a destination committed at its edge %0d",
           seen_reconfig_edge_dst);
  $display("KNOB offered in the flush cycle branch %0d thread %0d, in the next %0d %0d, taken %0d %0d",
           seen_offer_in_flush[0], seen_offer_in_flush[1], seen_offer_after_flush[0],
           seen_offer_after_flush[1], seen_take_after_flush[0], seen_take_after_flush[1]);
endfunction

// Programs

// Independent writes of x1 to x20 from x21 to x25, which nothing writes, so they complete
// as soon as they issue and commit back to back
function automatic void emit_independent_run(int thread, int count);
  for (int k = 0; k < count; k++)
  emit_addi(thread, 1 + int'($urandom % 20), 21 + int'($urandom % 5), int'($urandom % 1000));
endfunction

// Traps, order pairs and branches, each behind a run that commits at full rate
function automatic void edge_program(int thread, int blocks, int trap_pct, int order_pct,
                                     int branch_pct);
  gen[thread].start(thread);
  for (int b = 0; b < blocks; b++) begin
    int draw;
    emit_independent_run(thread, 2 + int'($urandom % 10));
    draw = int'($urandom % 100);
    if (draw < trap_pct) emit_trap(thread);
    else if (draw < trap_pct + order_pct) emit_order_pair(thread);
    else if (draw < trap_pct + order_pct + branch_pct) begin
      // The branch skips up to three instructions, so it must land inside its own run
      gen[thread].emit(enc_b(8 + 4 * int'($urandom % 3), 0, 1 + int'($urandom % 20),
                             int'($urandom % 2)));
      emit_independent_run(thread, 3);
    end else gen[thread].gen_segment(2 + int'($urandom % 8));
  end
  gen[thread].finish();
endfunction

// A divide that holds the head while the ROB fills behind it with independent writes and
// a few multiplies, so that commit drains the ROB in a burst once the divide is done
function automatic void commit_stream_program(int thread, int length);
  gen[thread].start(thread);
  while (gen[thread].code.size() < length) begin
    emit_div(thread, 1 + int'($urandom % 20), 21 + int'($urandom % 5), 21 + int'($urandom % 5));
    for (int k = 0; k < 24 + int'($urandom % 40); k++) begin
      if ($urandom % 8 == 0)
        gen[thread].emit(enc_r(1, 21 + int'($urandom % 5), 1 + int'($urandom % 20), 0,
                               1 + int'($urandom % 20), 'h33));
      else emit_independent_run(thread, 1);
    end
  end
  gen[thread].finish();
endfunction

// Tests

task automatic run_flush_after_commit(smt_mode_e mode, int blocks);
  bit used[Threads];
  int caps[Threads];
  int count;
  count = mode == SMT1 ? 1 : mode == SMT2 ? 2 : 4;
  nh_tb_knobs::pred_random_pct = 40;
  nh_tb_knobs::ld_miss_pct = 5;
  nh_tb_knobs::div_lat_min = 6;
  nh_tb_knobs::div_lat_max = 30;
  mix(60, 4, 1, 10, 6, 15, 2, 0, 0, 0, 0, 0, 0);
  window(64);
  if (mode != SMT1) set_mode(mode);
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < count;
    caps[t] = 0;
    if (used[t]) edge_program(t, blocks, 8, 6, 30);
  end
  track_start(mode, caps, caps);
  start_programs(used);
  wait_programs(400000);
  finish_check();
  track_report();
  edge_report();
  for (int g = 0; g < 3; g++)
    track_require($sformatf("branch_flush_gap%0d", g), seen_edge_gap[EDGE_BRANCH][g]);
  track_require("exception_flush_gap2to4", edge_close(EDGE_EXCEPTION));
  track_require("order_flush_gap2to4", edge_close(EDGE_ORDER));
endtask

// SMT4 with ROB cap changes of thread 3 alone while it commits in bursts, so that the
// reconfiguration flush meets a commit at its own edge, one edge later and two edges later.
// Threads 0 to 2 run random traffic throughout. The ROB stops a thread's commit four cycles
// or more before its thread flush, so this fails and is listed as a known issue.
task automatic run_cap_change_commit_flush(int changes);
  bit used[Threads];
  int rob_caps[Threads];
  int sched_caps[Threads];
  int cap;
  int done_changes;
  int unflushed;
  set_mode(SMT4);
  nh_tb_knobs::pred_random_pct = 10;
  nh_tb_knobs::ld_miss_pct = 5;
  nh_tb_knobs::div_lat_min = 30;
  nh_tb_knobs::div_lat_max = 60;
  mix(50, 5, 2, 15, 8, 10, 2, 0, 0, 0, 0, 0, 0);
  window(64);
  for (int t = 0; t < Threads; t++) begin
    used[t] = 1;
    rob_caps[t] = 0;
    sched_caps[t] = 0;
    gen[t].length = 3000;
    if (t < 3) gen[t].gen_random(t);
  end
  commit_stream_program(3, 14000);
  track_start(SMT4, rob_caps, sched_caps);
  start_programs(used);

  // Until the flush or, failing one, until done reads back, the mirror allows the larger
  // of the two caps, because the restart may come before the poll that sees done.
  cap = 48;
  done_changes = 0;
  unflushed = 0;
  while (done_changes < changes && !thread_done[3]) begin
    longint unsigned flushes_before;
    repeat (20 + int'($urandom % 80)) @(posedge clk);
    do cap = 8 + 4 * int'($urandom % 11); while (cap == track_cap_next[3]);
    nh_cfg_write(NH_CAP_ROB(3), 32'(cap));
    wait_not_busy(200);
    if (cap > track_rob_cap[3]) track_rob_cap[3] = cap;
    track_cap_next[3] = cap;
    flushes_before = edge_reconfig_flushes;
    nh_cfg_write(NH_COMMIT, 1);
    $display("cycle %0d: NH_CAP_ROB(3) = %0d committed", apb_access_cycle, cap);
    wait_config_done(400);
    if (edge_reconfig_flushes == flushes_before) begin
      $display("cycle %0d: cap change done without a flush of thread 3", cycle);
      unflushed++;
    end
    track_rob_cap[3] = cap;
    done_changes++;
  end
  measure("cap_changes", real'(done_changes));
  measure("cap_changes_without_flush", real'(unflushed));
  if (done_changes < changes)
    nh_tb_log::error($sformatf("thread 3 ended after %0d of %0d cap changes", done_changes, changes
                     ));
  wait_programs(400000);
  finish_check();
  track_report();
  edge_report();
  for (int g = 0; g < 3; g++)
    track_require($sformatf("reconfig_flush_gap%0d", g), seen_edge_gap[EDGE_RECONFIG][g]);
  track_require("reconfig_flush_dst_at_edge", seen_reconfig_edge_dst);
endtask

// Flushes of every kind while the front end offers the thread's next groups without
// bubbles. No group of a thread may be taken in the cycle of its flush, which the mirror
// checks, and the redirected group is offered from the next cycle.
task automatic run_flush_take_cycle();
  bit used[Threads];
  int caps[Threads];
  nh_tb_knobs::pred_random_pct = 40;
  nh_tb_knobs::fe_bubble_pct = 0;
  nh_tb_knobs::ld_miss_pct = 10;
  nh_tb_knobs::div_lat_min = 10;
  nh_tb_knobs::div_lat_max = 60;
  mix(50, 3, 0, 12, 8, 20, 3, 0, 0, 0, 0, 0, 0);
  window(64);
  set_mode(SMT2);
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < 2;
    caps[t] = 0;
  end
  dispatch_program(0, 400, 10, 8, 1, 40, 50, 50);
  edge_program(1, 600, 8, 6, 30);
  track_start(SMT2, caps, caps);
  start_programs(used);
  wait_programs(400000);
  finish_check();
  track_report();
  edge_report();
  track_require("branch_flush_offered", seen_offer_in_flush[0]);
  track_require("thread_flush_offered", seen_offer_in_flush[1]);
  track_require("branch_flush_offered_next", seen_offer_after_flush[0]);
  track_require("thread_flush_offered_next", seen_offer_after_flush[1]);
  track_require("branch_flush_taken_next", seen_take_after_flush[0]);
  track_require("thread_flush_taken_next", seen_take_after_flush[1]);
endtask
