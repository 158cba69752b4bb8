// Store stream, head load wait and drain-policy tests, included in nh_tb_top

// Back-to-back store requests
//
// The request for a store can come from the cycle after its commit report on (interface,
// "Where requests meet"), so that is when the store counts as waiting for the port.
localparam int StoreRequestDelay = 1;
localparam longint unsigned StreamBase = 64'h0030_0000;

typedef struct {
  longint unsigned cycle;
  longint unsigned addr;
} stream_store_t;

bit stream_watch_on;
stream_store_t stream_waiting[Threads][$];
longint unsigned stream_stores;
longint unsigned stream_thread_stores[Threads];
longint unsigned stream_hits;
longint unsigned stream_thread_hits[Threads];
longint unsigned stream_run;
longint unsigned stream_longest;
longint unsigned stream_due;
longint unsigned stream_deep;
longint unsigned stream_idle;
longint unsigned stream_early;
longint unsigned stream_first_request;
longint unsigned stream_last_request;
int stream_last_thread;
longint unsigned stream_switches;

// A store is due from the cycle after its commit report until its request, and the
// port owes a request in every cycle in which a store of any thread is due
function automatic bit stream_is_due(stream_store_t store);
  return store.cycle + longint'(StoreRequestDelay) <= cycle;
endfunction

always @(posedge clk) begin
  if (rst_n && stream_watch_on) begin
    int due_count;

    // Commit reports of this cycle first, so a request in the report cycle is seen as early
    for (int s = 0; s < CommitWidth; s++) begin
      if (commit[s].valid && commit[s].is_store) begin
        stream_waiting[commit[s].thread].push_back('{
            cycle: cycle,
            addr: mem_st_addr[commit[s].sq_idx] & ~64'd7
        });
        stream_stores++;
        stream_thread_stores[commit[s].thread]++;
      end
    end

    due_count = 0;
    for (int t = 0; t < Threads; t++)
    foreach (stream_waiting[t][k]) if (stream_is_due(stream_waiting[t][k])) due_count++;
    if (due_count > 0) stream_due++;
    if (due_count > 1) stream_deep++;

    if (st_req.valid) begin
      int t;
      t = int'(st_req.thread);
      if (st_rsp.status != CACHE_HIT)
        nh_tb_log::error($sformatf("store stream: request answered %s", st_rsp.status.name()));
      if (stream_waiting[t].size() == 0) begin
        nh_tb_log::error($sformatf(
                         "store stream: request of thread %0d with no committed store waiting", t));
      end else begin
        if (!stream_is_due(stream_waiting[t][0])) begin
          stream_early++;
          if (stream_early <= 3)
            $display(
                "store stream: store of thread %0d to %h requested in cycle %0d, its report came in %0d",
                t,
                stream_waiting[t][0].addr,
                cycle,
                stream_waiting[t][0].cycle
            );
        end
        if ((64'(st_req.paddr) & ~64'd7) != stream_waiting[t][0].addr)
          nh_tb_log::error($sformatf(
                           "store stream: request to %h, the oldest waiting store of thread %0d is %h",
                           st_req.paddr,
                           t,
                           stream_waiting[t][0].addr
                           ));
        void'(stream_waiting[t].pop_front());
      end
      if (stream_hits == 0) stream_first_request = cycle;
      else if (t != stream_last_thread) stream_switches++;
      stream_last_thread = t;
      stream_last_request = cycle;
      stream_hits++;
      stream_thread_hits[t]++;
      stream_run++;
      if (stream_run > stream_longest) stream_longest = stream_run;
    end else begin
      stream_run = 0;
      if (due_count > 0) begin
        stream_idle++;
        if (stream_idle <= 3)
          for (int t = 0; t < Threads; t++)
          if (stream_waiting[t].size() > 0 && stream_is_due(stream_waiting[t][0]))
            $display(
                "store stream: no request in cycle %0d, the store of thread %0d to %h was reported in %0d",
                cycle,
                t,
                stream_waiting[t][0].addr,
                stream_waiting[t][0].cycle
            );
      end
    end
  end
end

task automatic restart_block();
  ref_model = null;
  tso = null;
  u_fe.stop_all();
  apply_reset(3);
  nh_tb_mem::clear();
  clear_run();
endtask

// One long run of hitting stores to distinct lines per thread, six pages of 32 lines each.
// With streams below the thread count of the mode, the other threads get no program and
// offer no group. An sb_cap of 0 keeps the default SB cap of the mode for thread 0.
task automatic store_stream_run(smt_mode_e mode, drain_e policy, int stores, int streams = 0,
                                int sb_cap = 0);
  bit used[Threads];
  int threads;
  int count;
  int cap;
  bit single;
  string tag;
  threads = mode == SMT1 ? 1 : mode == SMT2 ? 2 : 4;
  count = streams > 0 && streams < threads ? streams : threads;
  single = count == 1 && threads > 1;
  cap = sb_cap > 0 ? sb_cap : int'(Cfg.sb_entries) / threads;
  tag = mode == SMT1 ? policy.name() : $sformatf("%s_%s", mode.name(), policy.name());
  if (single)
    tag = sb_cap > 0 ? $sformatf("%s_ONE_CAP%0d_%s", mode.name(), sb_cap, policy.name()) :
        $sformatf("%s_ONE_%s", mode.name(), policy.name());
  if (mode != SMT1) nh_cfg_write(NH_SMT_MODE, 32'(mode));
  if (sb_cap > 0) nh_cfg_write(NH_CAP_SB(0), 32'(sb_cap));
  if (policy != DRAIN_STRICT) for (int t = 0; t < count; t++) set_drain(t, policy);
  if (mode != SMT1 || policy != DRAIN_STRICT || sb_cap > 0) config_commit();
  if (single) begin
    nh_tb_knobs::div_lat_min = 100;
    nh_tb_knobs::div_lat_max = 100;
  end
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < count;
    if (!used[t]) continue;
    gen[t].start(t);
    for (int page = 0; page < 6; page++)
      gen[t].emit(enc_u(int'(StreamBase >> 12) + 8 * t + page, 18 + page, 'h37));

    // A lone thread reaches the head as fast as rename brings its stores, so a group with
    // the marker would show as a gap in the stream. A divide ahead of the region holds the
    // head until the SQ is full of completed stores, and the stream leaves from there.
    if (single) emit_blocker(t);
    gen[t].emit(InsnMarkerBegin);
    for (int s = 0; s < stores; s++) begin
      emit_sd(t, 1 + s % 16, 64 * (s % 32), 18 + (s / 32) % 6);
      emit_addi(t, 1 + s % 16, 1 + s % 16, 3);
    end
    gen[t].emit(InsnMarkerEnd);
    gen[t].finish();
  end

  for (int t = 0; t < Threads; t++) begin
    stream_waiting[t].delete();
    stream_thread_stores[t] = 0;
    stream_thread_hits[t] = 0;
  end
  stream_stores = 0;
  stream_hits = 0;
  stream_run = 0;
  stream_longest = 0;
  stream_due = 0;
  stream_deep = 0;
  stream_idle = 0;
  stream_early = 0;
  stream_switches = 0;
  stream_watch_on = 1;
  if (single) stall_track_start(cap);
  start_programs(used);
  wait_programs(100000);
  stream_watch_on = 0;
  stall_track_on = 0;
  finish_check();

  $display("%s: %0d stores, %0d hit requests, longest run %0d, %0d cycles with a store due", tag,
           stream_stores, stream_hits, stream_longest, stream_due);
  $display("%s: %0d cycles with two stores due, %0d due cycles without a request, %0d early",
           tag, stream_deep, stream_idle, stream_early);
  measure($sformatf("store_stream_longest_%s", tag), real'(stream_longest));
  if (mode != SMT1) begin
    measure($sformatf("store_stream_due_cycles_%s", tag), real'(stream_due));
    measure($sformatf("store_stream_requests_%s", tag), real'(stream_hits));
    measure($sformatf("store_stream_idle_due_cycles_%s", tag), real'(stream_idle));
    measure($sformatf("store_stream_deep_cycles_%s", tag), real'(stream_deep));
    measure($sformatf("store_stream_thread_switches_%s", tag), real'(stream_switches));
    if (stream_hits > 0)
      measure($sformatf("store_stream_requests_per_cycle_%s", tag),
              real'(stream_hits) / real'(stream_last_request - stream_first_request + 1));
  end
  for (int t = 0; t < count; t++)
  if (stream_thread_stores[t] != longint'(stores) || stream_thread_hits[t] != longint'(stores))
    nh_tb_log::error($sformatf(
                     "store stream: thread %0d committed %0d stores with %0d hit requests, %0d expected",
                     t,
                     stream_thread_stores[t],
                     stream_thread_hits[t],
                     stores
                     ));
  if (stream_hits != stream_stores)
    nh_tb_log::error($sformatf(
                     "store stream: %0d hit requests for %0d stores", stream_hits, stream_stores));
  if (stream_due == 0) nh_tb_log::error("store stream: no cycle had a store due");
  if (stream_early > 0)
    nh_tb_log::error(
        $sformatf(
        "store stream: %0d requests came in the cycle of their commit report", stream_early));
  if (stream_idle > 0)
    nh_tb_log::error($sformatf(
                     "store stream: %0d cycles with a store due carried no request", stream_idle));
  if (single) store_stream_single_check(tag, stores, cap);
endtask

// One streaming thread against its SB cap. The peak of the stall count's SB model is taken
// at each commit edge with the entering store in and the leaving ones still held, which is
// the number the cap bounds. A store leaves at the end of the third cycle after its commit,
// so a cap of 4 keeps one store per cycle and a cap of 3 gives three stores in four cycles.
task automatic store_stream_single_check(string tag, int stores, int cap);
  logic [31:0] counter;
  longint unsigned span;
  nh_cfg_read(NH_CNT_SB_STALL(0), counter);
  span = stream_hits > 0 ? stream_last_request - stream_first_request + 1 : 0;
  $display("%s: thread 0 SB cap %0d, peak %0d entries at a commit edge, %0d SB-full stall cycles at the ports, counter reads %0d",
           tag, cap, sb_model_peak[0], sb_stall_cycles[0], counter);
  measure($sformatf("store_stream_sb_peak_%s", tag), real'(sb_model_peak[0]));
  measure($sformatf("store_stream_sb_stalls_%s", tag), real'(sb_stall_cycles[0]));
  measure($sformatf("store_stream_request_span_%s", tag), real'(span));

  if (stall_track_lost[0]) nh_tb_log::error("store stream: the SB model lost track of thread 0");
  if (longint'(counter) != sb_stall_cycles[0])
    nh_tb_log::error($sformatf(
                     "store stream: NH_CNT_SB_STALL(0) reads %0d, the ports show %0d",
                     counter,
                     sb_stall_cycles[0]
                     ));
  if (sb_model_peak[0] != cap)
    nh_tb_log::error($sformatf(
                     "store stream: thread 0 peaked at %0d SB entries, its cap is %0d",
                     sb_model_peak[0],
                     cap
                     ));
  if (cap == 4) begin
    if (stream_longest != longint'(stores))
      nh_tb_log::error($sformatf(
                       "store stream: longest run %0d of %0d stores at SB cap %0d",
                       stream_longest,
                       stores,
                       cap
                       ));
    if (sb_stall_cycles[0] != 0)
      nh_tb_log::error($sformatf(
                       "store stream: %0d SB-full stall cycles at SB cap %0d",
                       sb_stall_cycles[0],
                       cap
                       ));
  end else if (cap == 3) begin
    if (stream_longest != 3)
      nh_tb_log::error($sformatf("store stream: longest run %0d at SB cap 3", stream_longest));
    if (span != longint'(4 * stores / 3 - 1))
      nh_tb_log::error($sformatf(
                       "store stream: %0d requests took %0d cycles at SB cap 3, %0d expected",
                       stream_hits,
                       span,
                       4 * stores / 3 - 1
                       ));
  end else begin
    nh_tb_log::error($sformatf("store stream: no expectation for SB cap %0d", cap));
  end
endtask

task automatic run_store_stream();
  longint unsigned strict_stalls;
  longint unsigned region_stalls;
  store_stream_run(SMT1, DRAIN_STRICT, 192);
  restart_block();
  store_stream_run(SMT1, DRAIN_REGION, 192);

  // SB-full stalls of the store kernel, for comparison
  restart_block();
  store_kernel_stalls(DRAIN_STRICT, strict_stalls);
  restart_block();
  store_kernel_stalls(DRAIN_REGION, region_stalls);
  measure("sb_full_stalls_strict", real'(strict_stalls));
  measure("sb_full_stalls_region", real'(region_stalls));
endtask

// Four threads stream at once, each at the SMT4 default SB cap of 4
task automatic run_store_stream_smt4();
  store_stream_run(SMT4, DRAIN_STRICT, 192);
  restart_block();
  store_stream_run(SMT4, DRAIN_REGION, 192);
endtask

// Thread 0 streams alone in SMT4, at the default SB cap of 4 and at a cap of 3
task automatic run_store_stream_smt4_one(int sb_cap);
  store_stream_run(SMT4, DRAIN_STRICT, 192, 1, sb_cap);
  restart_block();
  store_stream_run(SMT4, DRAIN_REGION, 192, 1, sb_cap);
endtask

// Head load waits
//
// Bounds for the oldest uncommitted load of a thread under head-load priority in the LQ's
// re-send and wakeup picks, counted from the cycle of its answer on ld_rsp_i. Index 0 is
// SMT1, 1 is SMT2 and 2 is SMT4. The completion is not seen at the ports, so the wakeup is measured at the issue of the load's dependent, which the
// section "Scheduling, wakeup and replay" puts no more than two cycles after the wakeup when
// it is the oldest ready uop on its port.
localparam int HeadResendBound[3] = '{4, 4, 5};
localparam int HeadCompleteBound[3] = '{1, 2, 4};
localparam int WakeupToIssue = 2;

typedef struct {
  bit open;
  lq_idx_t lq_idx;
  longint unsigned pc;
  longint unsigned answer;
  int fills;
} head_wait_t;

bit head_watch_on;
int head_mode;
longint unsigned head_loads[Threads][$];
bit head_lost[Threads];
longint unsigned head_lq_pc[64];
int head_lq_requests[64];
longint unsigned head_uop_seq[Threads][longint unsigned];
longint unsigned head_issue_at[Threads][longint unsigned];
longint unsigned head_take_seq;
head_wait_t head_resend[Threads];
head_wait_t head_wakeup[Threads];
nh_ld_req_t head_req_last[NumLoadPipes];
longint unsigned head_port_seq[NumIssuePorts][longint unsigned];
longint unsigned head_resend_cases;
longint unsigned head_wakeup_cases;
longint unsigned head_resend_max[Threads];
longint unsigned head_wakeup_max[Threads];
longint unsigned head_over;

// Cycles in the wait in which the port issued a uop taken before the dependent
function automatic int older_issues(int port, longint unsigned from_cycle,
                                    longint unsigned to_cycle, longint unsigned seq);
  int count;
  count = 0;
  for (longint unsigned c = from_cycle; c < to_cycle; c++)
  if (head_port_seq[port].exists(c) && head_port_seq[port][c] < seq) count++;
  return count;
endfunction

function automatic void head_fail(string what, int thread, head_wait_t w, longint unsigned waited,
                                  longint unsigned allowed);
  head_over++;
  if (head_over <= 5)
    nh_tb_log::error($sformatf(
                     "head load: thread %0d load at %h (LQ %0d) answered in cycle %0d waited %0d cycles for its %s, bound %0d",
                     thread,
                     w.pc,
                     w.lq_idx,
                     w.answer,
                     waited,
                     what,
                     allowed
                     ));
endfunction

always @(posedge clk) begin
  if (!rst_n || !head_watch_on) begin
    for (int t = 0; t < Threads; t++) begin
      head_loads[t].delete();
      head_resend[t].open = 0;
      head_wakeup[t].open = 0;
    end
    for (int p = 0; p < NumLoadPipes; p++) head_req_last[p] = '0;
  end else begin
    // Commit reports, so the head is the oldest load not yet reported
    for (int s = 0; s < CommitWidth; s++) begin
      if (commit[s].valid && commit[s].is_load) begin
        int t;
        t = int'(commit[s].thread);
        if (head_loads[t].size() == 0 || head_loads[t][0] != commit_tag[s]) begin
          if (!head_lost[t])
            nh_tb_log::error(
                $sformatf("head load: thread %0d committed load %h out of order", t, commit_tag[s]
                ));
          head_lost[t] = 1;
        end else begin
          void'(head_loads[t].pop_front());
        end
      end
    end

    // Requests close re-send waits
    for (int p = 0; p < NumLoadPipes; p++) begin
      if (ld_req[p].valid) begin
        int t;
        t = int'(ld_req[p].thread);
        head_lq_requests[ld_req[p].lq_idx]++;
        if (head_resend[t].open && head_resend[t].lq_idx == ld_req[p].lq_idx) begin
          longint unsigned waited;
          waited = cycle - head_resend[t].answer;
          head_resend_cases++;
          if (waited > head_resend_max[t]) head_resend_max[t] = waited;
          if (waited > longint'(HeadResendBound[head_mode]))
            head_fail("re-send", t, head_resend[t], waited, HeadResendBound[head_mode]);
          head_resend[t].open = 0;
        end
      end
    end

    // Issues close wakeup waits
    for (int p = 0; p < NumIssuePorts; p++) begin
      if (issue[p].valid) begin
        int t;
        longint unsigned pc;
        t = int'(issue[p].thread);
        pc = issue_payload[p].pc;
        head_issue_at[t][pc] = cycle;
        if (head_uop_seq[t].exists(pc)) head_port_seq[p][cycle] = head_uop_seq[t][pc];
        if (head_wakeup[t].open && pc == head_wakeup[t].pc + 4) begin
          longint unsigned waited;
          longint unsigned allowed;
          waited = cycle - head_wakeup[t].answer;
          allowed = longint'(HeadCompleteBound[head_mode] + WakeupToIssue + head_wakeup[t].fills +
                             older_issues(p, head_wakeup[t].answer + 1, cycle, head_uop_seq[t][pc]))
              ;
          head_wakeup_cases++;
          if (waited > head_wakeup_max[t]) head_wakeup_max[t] = waited;
          if (waited > allowed) head_fail("wakeup", t, head_wakeup[t], waited, allowed);
          head_wakeup[t].open = 0;
        end
        if (p == ISSUE_LD0 || p == ISSUE_LD1) begin
          head_lq_pc[issue[p].lq_idx] = pc;
          head_lq_requests[issue[p].lq_idx] = 0;
        end
      end
    end

    // Answers to the head load open new waits
    for (int p = 0; p < NumLoadPipes; p++) begin
      if (ld_rsp[p].valid && head_req_last[p].valid) begin
        int t;
        lq_idx_t idx;
        longint unsigned pc;
        t   = int'(head_req_last[p].thread);
        idx = head_req_last[p].lq_idx;
        pc  = head_lq_pc[idx];
        if (!head_lost[t] && head_loads[t].size() > 0 && head_loads[t][0] == pc) begin
          head_wait_t w;
          w.open = 1;
          w.lq_idx = idx;
          w.pc = pc;
          w.answer = cycle;
          w.fills = 0;
          if (ld_rsp[p].status == CACHE_RETRY) head_resend[t] = w;
          if (ld_rsp[p].status == CACHE_HIT && head_lq_requests[idx] > 1 &&
              !head_issue_at[t].exists(
                  pc + 4
              ))
            head_wakeup[t] = w;
        end
      end
    end
    for (int p = 0; p < NumLoadPipes; p++) head_req_last[p] = ld_req[p];

    // Miss data on the fill port holds the miss-return register in the next cycle
    if (ld_fill.valid) begin
      for (int t = 0; t < Threads; t++) if (head_wakeup[t].open) head_wakeup[t].fills++;
    end

    // Loads taken, in program order
    if (fe_take_valid) begin
      for (int i = 0; i < int'(fe_take_count); i++) begin
        head_uop_seq[fe_take_thread][fe_tag[fe_take_thread][i]] = head_take_seq++;
        if (fe_uop[fe_take_thread][i].op == OP_LOAD)
          head_loads[fe_take_thread].push_back(fe_tag[fe_take_thread][i]);
      end
    end

    // A thread flush kills every uop not committed, the loads and waits with them
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid) begin
        int t;
        t = int'(flush[f].thread);
        if (flush[f].kind == FLUSH_BRANCH) head_lost[t] = 1;
        head_loads[t].delete();
        head_resend[t].open = 0;
        head_wakeup[t].open = 0;
      end
    end
  end
end

// Pairs of a load and one dependent per thread under a retry storm, no misses and no stores
task automatic run_head_load_wait(smt_mode_e mode, int pairs, int storm_cycles);
  bit used[Threads];
  int active_threads;
  set_mode(mode);
  head_mode = mode == SMT1 ? 0 : mode == SMT2 ? 1 : 2;
  active_threads = mode == SMT1 ? 1 : mode == SMT2 ? 2 : 4;
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < active_threads;
    if (!used[t]) continue;
    gen[t].start(t);
    for (int k = 0; k < pairs; k++) begin
      int offset;
      offset = 8 * ((k * 7 + t) % 256);
      emit_ld(t, 1 + k % 12, offset, RegBase);
      emit_addi(t, 13 + k % 12, 1 + k % 12, k % 64);
    end
    gen[t].finish();
  end

  for (int t = 0; t < Threads; t++) begin
    head_lost[t] = 0;
    head_resend_max[t] = 0;
    head_wakeup_max[t] = 0;
    head_uop_seq[t].delete();
    head_issue_at[t].delete();
  end
  for (int p = 0; p < NumIssuePorts; p++) head_port_seq[p].delete();
  head_take_seq = 0;
  head_resend_cases = 0;
  head_wakeup_cases = 0;
  head_over = 0;
  head_watch_on = 1;

  nh_tb_knobs::ld_retry_pct = 85;
  start_programs(used);
  repeat (storm_cycles) @(posedge clk);
  nh_tb_knobs::ld_retry_pct = 0;
  wait_programs(200000);
  head_watch_on = 0;
  finish_check();

  for (int t = 0; t < active_threads; t++) begin
    if (head_lost[t]) nh_tb_log::error($sformatf("head load: lost track of thread %0d", t));
    measure($sformatf("head_resend_wait_t%0d", t), real'(head_resend_max[t]));
    measure($sformatf("head_wakeup_wait_t%0d", t), real'(head_wakeup_max[t]));
  end
  $display("head load: %0d re-sends and %0d wakeups measured, %0d above the bound",
           head_resend_cases, head_wakeup_cases, head_over);
  if (head_resend_cases == 0) nh_tb_log::error("head load: no re-send of a head load measured");
  if (head_wakeup_cases == 0) nh_tb_log::error("head load: no wakeup of a head load measured");
  if (head_over > 5)
    nh_tb_log::error($sformatf("head load: %0d waits above the bound in all", head_over));
endtask

// Drain-policy change held inside a region
//
// Each thread runs three regions. In A and C it is under its starting policy and in B under
// STRICT. Every change is written while the thread waits inside a region on a long load
// miss, so the stores after that load still commit under the old policy. Each region has
// two pairs of a missing store X and a hitting store Y to other lines.
localparam int PolicyRegions = 3;
localparam int PolicyPairs = 2;

longint unsigned policy_begin_pc[Threads][PolicyRegions];
longint unsigned policy_end_pc[Threads][PolicyRegions];
longint unsigned policy_wait_pc[Threads][PolicyRegions];
longint unsigned policy_x[Threads][PolicyRegions][PolicyPairs];
longint unsigned policy_y[Threads][PolicyRegions][PolicyPairs];
longint unsigned policy_reported[Threads][longint unsigned];
longint unsigned policy_performed[longint unsigned];
longint unsigned policy_slot_addr[16];
int policy_held;
bit policy_watch_on;

always @(posedge clk) begin
  if (rst_n && policy_watch_on) begin
    for (int s = 0; s < CommitWidth; s++)
    if (commit[s].valid) policy_reported[commit[s].thread][commit_tag[s]] = cycle;
    if (st_req.valid && st_rsp.status == CACHE_HIT)
      policy_performed[64'(st_req.paddr)&~64'd7] = cycle;
    if (st_req.valid && st_rsp.status == CACHE_MISS)
      policy_slot_addr[st_req.slot] = 64'(st_req.paddr) & ~64'd7;
    if (st_done.valid) policy_performed[policy_slot_addr[st_done.slot]] = cycle;
  end
end

function automatic bit policy_seen(int thread, longint unsigned pc);
  return policy_reported[thread].exists(pc);
endfunction

// Write the new policies once every used thread waits inside the given region
task automatic policy_change_in_region(int region, drain_e policy[Threads], bit used[Threads]);
  bit ready;
  longint unsigned limit;
  limit = cycle + 5000;
  do begin
    @(posedge clk);
    ready = 1;
    for (int t = 0; t < Threads; t++)
    if (used[t] && !policy_seen(t, policy_wait_pc[t][region])) ready = 0;
  end while (!ready && cycle < limit);
  if (!ready) begin
    nh_tb_log::error($sformatf("region %0d: the first stores did not commit", region));
    return;
  end

  for (int t = 0; t < Threads; t++) if (used[t]) set_drain(t, policy[t]);
  config_commit();
  for (int t = 0; t < Threads; t++) begin
    if (!used[t]) continue;
    ref_model.set_strict_next(t, policy[t] == DRAIN_STRICT);
    tso.set_drain(t, int'(policy[t]));
    if (policy_seen(t, policy_begin_pc[t][region]) && !policy_seen(t, policy_end_pc[t][region]))
      policy_held++;
    else
      nh_tb_log::error($sformatf(
                       "thread %0d was not inside region %0d when the change was done", t, region));
  end
endtask

task automatic run_drain_policy_region_end();
  bit used[Threads];
  drain_e start_policy[Threads];
  drain_e strict_policy[Threads];
  int relaxed;
  int ordered;
  set_mode(SMT2);
  start_policy[0] = DRAIN_REGION;
  start_policy[1] = DRAIN_REGION_RETAIN;
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < 2;
    strict_policy[t] = DRAIN_STRICT;
    if (used[t]) set_drain(t, start_policy[t]);
  end
  config_commit();

  // Programs
  nh_tb_knobs::st_miss_lat = 150;
  nh_tb_knobs::miss_lat_min = 400;
  nh_tb_knobs::miss_lat_max = 400;
  u_cache.steer_stores = 1;
  for (int t = 0; t < 2; t++) begin
    gen[t].start(t);
    emit_addi(t, 8, RegBase, 0);
    for (int r = 0; r < PolicyRegions; r++) begin
      int line;
      policy_begin_pc[t][r] = next_pc(t);
      gen[t].emit(InsnMarkerBegin);
      for (int k = 0; k < PolicyPairs; k++) begin
        line = 8 * r + 2 * k;
        policy_x[t][r][k] = gen[t].data_base + 64'(64 * line);
        policy_y[t][r][k] = gen[t].data_base + 64'(64 * (line + 1));
        u_cache.store_miss_mask[policy_x[t][r][k]] = 8'hFF;
        emit_addi(t, 5, 5, 1);
        emit_sd(t, 5, 64 * line, RegBase);
        emit_addi(t, 5, 5, 1);
        if (k == 0) policy_wait_pc[t][r] = next_pc(t);
        emit_sd(t, 5, 64 * (line + 1), RegBase);

        // The load that holds the thread inside the region while the change is written. Its
        // base waits on the load before, so that it is sent only once the thread is here.
        if (k == 0 && r < PolicyRegions - 1) begin
          miss_addr[gen[t].data_base+64'h700+64'(64*r)] = 1;
          emit_ld(t, 6, 'h700 + 64 * r, 8);
          gen[t].emit(enc_i(0, 6, 7, 9, 'h13));
          emit_add(t, 8, 9, RegBase);
          emit_add(t, 5, 5, 6);
        end
      end
      policy_end_pc[t][r] = next_pc(t);
      gen[t].emit(InsnMarkerEnd);
      for (int d = 0; d < 4; d++) emit_addi(t, 7 + d, 7 + d, d + 1);
    end
    gen[t].finish();
  end

  foreach (policy_reported[t]) policy_reported[t].delete();
  policy_performed.delete();
  policy_watch_on = 1;
  policy_held = 0;
  start_steering();
  start_programs(used);
  policy_change_in_region(0, strict_policy, used);
  policy_change_in_region(1, start_policy, used);
  wait_programs(100000);
  policy_watch_on = 0;
  finish_check();

  // Order of X and Y on each side of every region end
  relaxed = 0;
  ordered = 0;
  for (int t = 0; t < 2; t++) begin
    for (int r = 0; r < PolicyRegions; r++) begin
      for (int k = 0; k < PolicyPairs; k++) begin
        longint unsigned x;
        longint unsigned y;
        if (!policy_performed.exists(
                policy_x[t][r][k]
            ) || !policy_performed.exists(
                policy_y[t][r][k]
            )) begin
          nh_tb_log::error($sformatf(
                           "thread %0d region %0d pair %0d: a store never performed", t, r, k));
          continue;
        end
        x = policy_performed[policy_x[t][r][k]];
        y = policy_performed[policy_y[t][r][k]];

        // Region B runs under STRICT, so Y waits for the done of X. Under REGION and
        // REGION_RETAIN, Y is eligible at once and goes long before X's 150-cycle miss ends.
        if (r == 1) begin
          if (y <= x)
            nh_tb_log::error($sformatf(
                             "thread %0d region %0d pair %0d: Y performed in cycle %0d before X in %0d under STRICT",
                             t,
                             r,
                             k,
                             y,
                             x
                             ));
          else ordered++;
        end else begin
          if (y >= x)
            nh_tb_log::error($sformatf(
                             "thread %0d region %0d pair %0d: Y performed in cycle %0d after X in %0d under %s",
                             t,
                             r,
                             k,
                             y,
                             x,
                             start_policy[t].name()
                             ));
          else relaxed++;
        end
      end
    end
  end
  $display("drain policy: %0d changes held inside a region, %0d pairs in order, %0d passed",
           policy_held, ordered, relaxed);
  if (policy_held != 4)
    nh_tb_log::error($sformatf("%0d of 4 policy changes were written inside a region", policy_held
                     ));
endtask
