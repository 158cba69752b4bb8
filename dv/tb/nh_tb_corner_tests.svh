// Directed corner cases and races, each counted at the ports so that it must happen

function automatic void emit_lw(int thread, int rd, int offset, int base);
  gen[thread].emit(enc_i(offset, base, 2, rd, 'h03));
endfunction

function automatic void emit_sw(int thread, int rs, int offset, int base);
  gen[thread].emit(enc_s(offset, rs, base, 2, 'h23));
endfunction

function automatic void emit_div(int thread, int rd, int rs1, int rs2);
  gen[thread].emit(enc_r(1, rs2, rs1, 4, rd, 'h33));
endfunction

function automatic void emit_alu_filler(int thread, int count);
  for (int d = 0; d < count; d++) emit_addi(thread, 21 + d % 4, 21 + d % 4, d + 1);
endfunction

function automatic longint unsigned line_of(longint unsigned addr);
  return addr >> LineOffsetW;
endfunction

// Loads as seen at the cache and commit ports, by LQ index
typedef struct {
  bit live;
  int thread;
  longint unsigned addr;
  longint read_cycle;
  bit missed;
  bit raced_own;
  bit raced_other;
} corner_load_t;

corner_load_t corner_load[64];
nh_ld_req_t corner_last_req[NumLoadPipes];

// Counters of the races
int atomic_confirmed_other;
int atomic_confirmed_own;

always @(negedge clk) begin
  if (!rst_n) begin
    foreach (corner_load[i]) corner_load[i].live = 0;
    for (int p = 0; p < NumLoadPipes; p++) corner_last_req[p] = '0;
  end else begin
    // Answers to the requests of the cycle before
    for (int p = 0; p < NumLoadPipes; p++) begin
      if (corner_last_req[p].valid && ld_rsp[p].valid) begin
        int i;
        i = int'(corner_last_req[p].lq_idx);
        if (ld_rsp[p].status == CACHE_HIT) corner_load[i].read_cycle = longint'(cycle) - 1;
        else if (ld_rsp[p].status == CACHE_MISS) corner_load[i].missed = 1;
      end
    end
    if (ld_fill.valid && corner_load[ld_fill.lq_idx].live && corner_load[ld_fill.lq_idx].missed)
    begin
      corner_load[ld_fill.lq_idx].read_cycle = longint'(cycle);
      corner_load[ld_fill.lq_idx].missed = 0;
    end

    // A raced load is confirmed when it commits or a memory-order flush takes it. Both
    // reasons are taken, because a raced load can also overlap an older store address of its
    // own thread. A commit is reported the cycle after the block commits, so it is taken
    // before this cycle's atomic write.
    for (int s = 0; s < CommitWidth; s++) begin
      if (commit[s].valid && commit[s].is_load && corner_load[commit[s].lq_idx].live) begin
        if (corner_load[commit[s].lq_idx].raced_other) atomic_confirmed_other++;
        if (corner_load[commit[s].lq_idx].raced_own) atomic_confirmed_own++;
        corner_load[commit[s].lq_idx].live = 0;
      end
    end

    // Atomic writes against loads that have read the line and are still in flight
    if (atomic_wr.valid) begin
      foreach (corner_load[i]) begin
        if (corner_load[i].live && corner_load[i].read_cycle >= 0 &&
            corner_load[i].read_cycle < longint'(cycle) &&
            line_of(corner_load[i].addr) == 64'(atomic_wr.line)) begin
          if (corner_load[i].thread == int'(atomic_wr.thread)) corner_load[i].raced_own = 1;
          else corner_load[i].raced_other = 1;
        end
      end
    end

    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid && flush[f].kind == FLUSH_THREAD) begin
        bit order_flush;
        order_flush = flush[f].reason inside {REASON_SNOOP, REASON_ORDER};
        foreach (corner_load[i]) begin
          if (corner_load[i].live && corner_load[i].thread == int'(flush[f].thread)) begin
            if (order_flush && corner_load[i].raced_other) atomic_confirmed_other++;
            if (order_flush && corner_load[i].raced_own) atomic_confirmed_own++;
            corner_load[i].live = 0;
          end
        end
      end
    end

    // Requests of this cycle, a resend included, start a fresh read
    for (int p = 0; p < NumLoadPipes; p++) begin
      if (ld_req[p].valid) begin
        int i;
        i = int'(ld_req[p].lq_idx);
        corner_load[i].live = 1;
        corner_load[i].thread = int'(ld_req[p].thread);
        corner_load[i].addr = 64'(ld_req[p].paddr);
        corner_load[i].read_cycle = -1;
        corner_load[i].missed = 0;
        corner_load[i].raced_own = 0;
        corner_load[i].raced_other = 0;
      end
      corner_last_req[p] = ld_req[p];
    end
  end
end

function automatic xdata_t committed_value(int slot);
  if (!commit[slot].dst.valid) return '0;
  return u_exec.prf[commit[slot].dst.rclass][commit[slot].dst.idx];
endfunction

function automatic longint unsigned committed_store_addr(int slot);
  return mem_st_addr[commit[slot].sq_idx] & ~64'd7;
endfunction

// Region end with an older region store missing and a younger sync store ready
localparam int SyncRounds = 4;

task automatic run_region_end_sync_order();
  bit used[Threads];
  longint unsigned miss_store[2][SyncRounds];
  longint unsigned hit_store[2][SyncRounds];
  longint unsigned sync_store[2][SyncRounds];
  bit miss_sent[2][SyncRounds];
  longint miss_done[2][SyncRounds];
  sb_idx_t miss_slot[2][SyncRounds];
  longint sync_commit[2][SyncRounds];
  longint sync_sent[2][SyncRounds];
  int ends_seen[2];
  int end_while_miss[2];
  int sync_wait_cycles[2];
  int relaxed_performs;

  set_mode(SMT2);
  set_drain(0, DRAIN_REGION);
  set_drain(1, DRAIN_REGION_RETAIN);
  config_commit();
  nh_tb_knobs::st_miss_lat = 150;
  nh_tb_knobs::div_lat_min = 40;
  nh_tb_knobs::div_lat_max = 40;
  u_cache.steer_stores = 1;

  // A divide holds the end marker back until the region store has been sent and missed.
  // It waits on an AMO at the end of the round before, which runs only once the buffer
  // has drained, so the divide cannot finish early.
  for (int t = 0; t < 2; t++) begin
    gen[t].start(t);
    zero_dword(gen[t].data_base + 64'd2040);
    emit_addi(t, RegAddr, RegBase, 2040);
    for (int k = 0; k < SyncRounds; k++) begin
      miss_store[t][k] = gen[t].data_base + 64'(256 * k);
      hit_store[t][k] = miss_store[t][k] + 64;
      sync_store[t][k] = miss_store[t][k] + 128;
      zero_dword(miss_store[t][k]);
      zero_dword(hit_store[t][k]);
      zero_dword(sync_store[t][k]);
      u_cache.store_miss_mask[miss_store[t][k]] = 8'hFF;
      miss_sent[t][k] = 0;
      miss_done[t][k] = -1;
      sync_commit[t][k] = -1;
      sync_sent[t][k] = -1;

      gen[t].emit(InsnMarkerBegin);
      emit_sd(t, 1 + k, 256 * k, RegBase);
      emit_sd(t, 5 + k, 256 * k + 64, RegBase);
      emit_div(t, 25, 26, 4);
      gen[t].emit(InsnMarkerEnd);
      emit_sd(t, 9 + k, 256 * k + 128, RegBase);
      emit_alu_filler(t, 8);
      gen[t].emit(enc_amo('b00000, 0, RegAddr, 1, 26));
    end
    gen[t].finish();
    ends_seen[t] = 0;
    end_while_miss[t] = 0;
    sync_wait_cycles[t] = 0;
  end
  relaxed_performs = 0;

  fork
    forever begin
      @(negedge clk);
      for (int s = 0; s < CommitWidth; s++) begin
        int t;
        t = int'(commit[s].thread);
        if (!commit[s].valid || t > 1) continue;
        if (commit[s].op == OP_MARKER && !commit[s].marker_begin && ends_seen[t] < SyncRounds) begin
          if (u_cache.store_miss_pending(miss_store[t][ends_seen[t]])) end_while_miss[t]++;
          ends_seen[t]++;
        end
        if (commit[s].is_store) begin
          for (int k = 0; k < SyncRounds; k++)
          if (committed_store_addr(s) == sync_store[t][k] && sync_commit[t][k] < 0)
            sync_commit[t][k] = longint'(cycle);
        end
      end

      if (st_done.valid) begin
        for (int t = 0; t < 2; t++)
        for (int k = 0; k < SyncRounds; k++)
        if (miss_sent[t][k] && miss_done[t][k] < 0 && miss_slot[t][k] == st_done.slot)
          miss_done[t][k] = longint'(cycle);
      end

      if (st_req.valid && st_rsp.status != CACHE_RETRY && int'(st_req.thread) < 2) begin
        int t;
        longint unsigned addr;
        t = int'(st_req.thread);
        addr = 64'(st_req.paddr) & ~64'd7;
        for (int k = 0; k < SyncRounds; k++) begin
          if (addr == miss_store[t][k] && st_rsp.status == CACHE_MISS) begin
            miss_sent[t][k] = 1;
            miss_slot[t][k] = st_req.slot;
          end
          if (addr == hit_store[t][k] && miss_sent[t][k] && miss_done[t][k] < 0)
            relaxed_performs++;
          if (addr == sync_store[t][k] && sync_sent[t][k] < 0) begin
            sync_sent[t][k] = longint'(cycle);
            if (miss_done[t][k] < 0 || miss_done[t][k] >= longint'(cycle))
              nh_tb_log::error($sformatf(
                               "thread %0d: sync store to %h sent in cycle %0d before the region store to %h had performed",
                               t,
                               addr,
                               cycle,
                               miss_store[t][k]
                               ));
          end
        end
      end

      for (int t = 0; t < 2; t++)
      for (int k = 0; k < SyncRounds; k++)
      if (sync_commit[t][k] >= 0 && sync_sent[t][k] < 0 &&
          u_cache.store_miss_pending(miss_store[t][k]))
        sync_wait_cycles[t]++;
    end
  join_none

  for (int t = 0; t < Threads; t++) used[t] = t < 2;
  start_programs(used);
  wait_programs(100000);
  finish_check();
  for (int t = 0; t < 2; t++) begin
    measure($sformatf("region_end_while_miss_t%0d", t), real'(end_while_miss[t]));
    measure($sformatf("sync_wait_cycles_t%0d", t), real'(sync_wait_cycles[t]));
    if (end_while_miss[t] == 0)
      nh_tb_log::error($sformatf("thread %0d: no region end committed while its store missed", t));
    if (sync_wait_cycles[t] == 0)
      nh_tb_log::error($sformatf(
                       "thread %0d: the sync store never waited behind an outstanding miss", t));
  end
  measure("region_stores_past_miss", real'(relaxed_performs));
endtask

// A load forwarding from a retained entry while a store to the same doubleword misses
localparam int RetainRounds = 6;

task automatic run_retained_forward_miss();
  bit used[Threads];
  longint unsigned dword[RetainRounds];
  byte unsigned kept_mask[RetainRounds];
  longint unsigned load_pc[RetainRounds];
  longint kept_performed[RetainRounds];
  longint load_request[RetainRounds];
  int forwarded[2];
  int committed_loads;

  set_drain(0, DRAIN_REGION_RETAIN);
  config_commit();
  nh_tb_knobs::st_miss_lat = 300;
  nh_tb_knobs::div_lat_min = 40;
  nh_tb_knobs::div_lat_max = 40;
  u_cache.steer_stores = 1;
  u_cache.steer_loads = 1;

  // Variant 0: sd D (kept) then sw D+4 (miss), variant 1: sw D+4 (miss) then sw D (kept).
  // The lw of D must take the kept bytes while D+4 still misses and its own read misses.
  // Its address waits on a divide of the previous round's load value, so that the stores
  // of its round have committed and performed by then.
  gen[0].start(0);
  for (int k = 0; k < RetainRounds; k++) begin
    int offset;
    offset = 128 * k;
    dword[k] = gen[0].data_base + 64'(offset);
    zero_dword(dword[k]);
    u_cache.store_miss_mask[dword[k]] = 8'hF0;
    u_cache.load_miss_set[dword[k]] = 1;
    u_cache.load_miss_latency[dword[k]] = 300;
    kept_performed[k] = -1;
    load_request[k] = -1;

    gen[0].emit(InsnMarkerBegin);
    if (k % 2 == 0) begin
      kept_mask[k] = 8'hFF;
      emit_sd(0, 1 + k, offset, RegBase);
      emit_sw(0, 9 + k, offset + 4, RegBase);
    end else begin
      kept_mask[k] = 8'h0F;
      emit_sw(0, 9 + k, offset + 4, RegBase);
      emit_sw(0, 1 + k, offset, RegBase);
    end
    emit_div(0, 20, 13, 4);
    gen[0].emit(enc_i(0, 20, 7, 20, 'h13));
    emit_add(0, 20, 20, RegBase);
    load_pc[k] = next_pc(0);
    emit_lw(0, 12, offset, 20);
    emit_add(0, 13, 13, 12);
    emit_alu_filler(0, 4);
    gen[0].emit(InsnMarkerEnd);
  end
  gen[0].finish();
  forwarded[0] = 0;
  forwarded[1] = 0;
  committed_loads = 0;

  fork
    forever begin
      @(negedge clk);
      if (st_req.valid && st_rsp.status == CACHE_HIT) begin
        for (int k = 0; k < RetainRounds; k++)
        if ((64'(st_req.paddr) & ~64'd7) == dword[k] && st_req.mask == kept_mask[k] &&
            kept_performed[k] < 0)
          kept_performed[k] = longint'(cycle);
      end
      for (int p = 0; p < NumLoadPipes; p++) begin
        if (ld_req[p].valid) begin
          for (int k = 0; k < RetainRounds; k++)
          if ((64'(ld_req[p].paddr) & ~64'd7) == dword[k] && load_request[k] < 0)
            load_request[k] = longint'(cycle);
        end
      end
      for (int s = 0; s < CommitWidth; s++) begin
        if (!commit[s].valid || commit[s].thread != 0 || !commit[s].is_load) continue;
        for (int k = 0; k < RetainRounds; k++) begin
          if (commit_tag[s] != load_pc[k]) continue;
          committed_loads++;
          // Committed with its own miss still out, so the data came from the buffer
          if (u_cache.load_miss_pending(commit[s].lq_idx) &&
              (u_cache.load_miss_addr(commit[s].lq_idx) & ~64'd7) == dword[k] &&
              u_cache.store_miss_pending(dword[k]) && kept_performed[k] >= 0 &&
              kept_performed[k] < load_request[k])
            forwarded[k%2]++;
        end
      end
    end
  join_none

  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  start_programs(used);
  wait_programs(100000);
  finish_check();
  measure("retained_forward_kept_older", real'(forwarded[0]));
  measure("retained_forward_miss_older", real'(forwarded[1]));
  if (committed_loads < RetainRounds)
    nh_tb_log::error($sformatf("%0d of %0d watched loads committed", committed_loads, RetainRounds));
  if (forwarded[0] == 0)
    nh_tb_log::error(
        "no load forwarded from a retained entry while a store to its doubleword missed");
  if (forwarded[1] == 0)
    nh_tb_log::error("no load forwarded from a performed entry past an older missing store");
endtask

// Region stores that fill the buffer, retained, then an optional load miss with a dependent
// and a loop of independent work
function automatic void retained_program(int thread, bit with_miss, int loop_count);
  gen[thread].start(thread);
  gen[thread].emit(InsnMarkerBegin);
  for (int s = 0; s < 4; s++) emit_sd(thread, 1 + s, 8 * s, RegBase);
  if (with_miss) begin
    zero_dword(gen[thread].data_base + 64'd512);
    u_cache.load_miss_set[gen[thread].data_base+64'd512] = 1;
    u_cache.load_miss_latency[gen[thread].data_base+64'd512] = 200;
    emit_ld(thread, 10, 512, RegBase);
    emit_add(thread, 11, 10, 10);
  end
  emit_addi(thread, RegLoop, 0, loop_count);
  for (int i = 0; i < 3; i++) emit_addi(thread, 5 + i, 5 + i, i + 1);
  emit_addi(thread, RegLoop, RegLoop, -1);
  gen[thread].emit(enc_b(-16, 0, RegLoop, 1));
  gen[thread].emit(InsnMarkerEnd);
  gen[thread].finish();
endfunction

// Region state per thread from the commit and store ports
int region_open[MaxThreads];
int region_performed[MaxThreads];
bit region_watch;

always @(negedge clk) begin
  if (region_watch && rst_n) begin
    for (int s = 0; s < CommitWidth; s++) begin
      if (commit[s].valid && commit[s].op == OP_MARKER) begin
        region_open[commit[s].thread] = commit[s].marker_begin ? 1 : 0;
        region_performed[commit[s].thread] = 0;
      end
    end
    if (st_req.valid && st_rsp.status == CACHE_HIT && region_open[st_req.thread] != 0)
      region_performed[st_req.thread]++;
  end
end

function automatic int retained_total();
  int total;
  total = 0;
  for (int t = 0; t < Threads; t++) if (region_open[t] != 0) total += region_performed[t];
  return total;
endfunction

// Longest commit gap of the listed threads over a window, as long as they have work
int gap_last[MaxThreads];
int gap_max[MaxThreads];
bit gap_watch[MaxThreads];

always @(negedge clk) begin
  for (int t = 0; t < Threads; t++) begin
    if (gap_watch[t]) begin
      bit committed;
      committed = 0;
      for (int s = 0; s < CommitWidth; s++)
      if (commit[s].valid && int'(commit[s].thread) == t) committed = 1;
      if (committed) gap_last[t] = int'(cycle);
      else if (int'(cycle) - gap_last[t] > gap_max[t]) gap_max[t] = int'(cycle) - gap_last[t];
    end
  end
end

task automatic wait_config_bound(longint unsigned commit_cycle, int affected_mask, string name);
  logic [31:0] status;
  longint unsigned last_store;
  do begin
    nh_cfg_read(NH_STATUS, status);
  end while (!status[StatusDoneBit] && cycle - commit_cycle < 20000);
  if (!status[StatusDoneBit]) nh_tb_log::error($sformatf("%s: reconfiguration did not finish", name));
  last_store = commit_cycle;
  for (int t = 0; t < Threads; t++)
  if (affected_mask[t] && u_cache.last_perform_cycle[t] > last_store)
    last_store = u_cache.last_perform_cycle[t];
  target_max($sformatf("%s_cycles", name), real'(cycle - last_store), 256.0);
endtask

// SMT4 to SMT1 with a load replay pending and the buffer full of retained stores. A cap
// change of thread 3 alone comes first, so that the unaffected threads' commit gap is measured
task automatic run_smt4_to_smt1_replay_retained();
  bit used[Threads];
  longint unsigned begin_cycle;
  int retained;
  int pending;

  // Cap change with thread 3 waiting on a miss
  set_mode(SMT4);
  for (int t = 0; t < Threads; t++) set_drain(t, DRAIN_REGION_RETAIN);
  config_commit();
  u_cache.steer_loads = 1;
  for (int t = 0; t < Threads; t++) begin
    retained_program(t, t == 3, t == 3 ? 20 : 400);
    used[t] = 1;
    region_open[t] = 0;
    region_performed[t] = 0;
  end
  region_watch = 1;
  nh_cfg_write(NH_CAP_ROB(3), 32'd40);
  start_programs(used);
  begin_cycle = cycle;
  do @(negedge clk);
  while (!(retained_total() >= 16 && u_cache.load_misses_of(3) > 0) && cycle < begin_cycle + 2000);
  retained = retained_total();
  pending = u_cache.load_misses_of(3);
  measure("cap_change_retained_entries", real'(retained));
  if (retained < 16 || pending == 0)
    nh_tb_log::error($sformatf(
                     "cap change: %0d retained entries and %0d thread 3 misses at the request",
                     retained,
                     pending
                     ));
  for (int t = 0; t < 3; t++) begin
    gap_last[t] = int'(cycle);
    gap_max[t]  = 0;
    gap_watch[t] = 1;
  end
  wait_not_busy(200);
  nh_cfg_write(NH_COMMIT, 1);
  begin_cycle = cycle;
  wait_config_bound(begin_cycle, 'b1000, "cap_change");
  for (int t = 0; t < 3; t++) begin
    gap_watch[t] = 0;
    if (thread_done[t])
      nh_tb_log::error($sformatf("thread %0d ran out of work during the cap change", t));
    target_max($sformatf("commit_gap_unaffected_t%0d", t), real'(gap_max[t]), 32.0);
  end
  wait_programs(100000);
  finish_check();

  // Mode change with every thread waiting on a miss, from a fresh reset so that the
  // programs start from zeroed registers
  ref_model = null;
  tso = null;
  u_fe.stop_all();
  apply_reset(3);
  nh_tb_mem::clear();
  clear_run();
  set_mode(SMT4);
  for (int t = 0; t < Threads; t++) set_drain(t, DRAIN_REGION_RETAIN);
  config_commit();
  u_cache.load_miss_set.delete();
  for (int t = 0; t < Threads; t++) begin
    retained_program(t, 1, 60);
    region_open[t] = 0;
    region_performed[t] = 0;
  end
  nh_cfg_write(NH_SMT_MODE, 32'(SMT1));
  start_programs(used);
  begin_cycle = cycle;
  do @(negedge clk);
  while (!(retained_total() >= 16 && u_cache.load_misses_of(0) > 0 &&
           u_cache.load_misses_of(1) > 0 && u_cache.load_misses_of(2) > 0 &&
           u_cache.load_misses_of(3) > 0) && cycle < begin_cycle + 2000);
  retained = retained_total();
  pending = 0;
  for (int t = 0; t < Threads; t++) if (u_cache.load_misses_of(t) > 0) pending++;
  measure("mode_change_retained_entries", real'(retained));
  if (retained < 16 || pending < 4)
    nh_tb_log::error($sformatf(
                     "mode change: %0d retained entries and %0d threads with a miss at the request",
                     retained,
                     pending
                     ));
  gap_last[0] = int'(cycle);
  gap_max[0] = 0;
  gap_watch[0] = 1;
  wait_not_busy(200);
  nh_cfg_write(NH_COMMIT, 1);
  begin_cycle = cycle;
  wait_config_bound(begin_cycle, 'b1111, "smt4_to_smt1");
  gap_watch[0] = 0;
  measure("smt4_to_smt1_gap_t0", real'(gap_max[0]));
  region_watch = 0;
  for (int t = 1; t < Threads; t++) begin
    thread_used[t] = 0;
    ref_model.stop_thread(t);
  end
  wait_programs(100000);
  finish_check();
endtask

// Mispredicts on two threads and order violations on the other two
task automatic run_dual_flush_threads();
  bit used[Threads];
  int dual_cycles;
  int mispredicts;
  int violations;
  set_mode(SMT4);
  nh_tb_knobs::pred_random_pct = 60;
  nh_tb_knobs::div_lat_min = 2;
  nh_tb_knobs::div_lat_max = 30;
  for (int t = 0; t < Threads; t++) begin
    if (t < 2) begin
      mix(40, 0, 2, 15, 10, 30, 3, 0, 0, 0, 0, 0, 0);
      gen[t].addr_window = 256;
    end else begin
      mix(20, 5, 15, 30, 30, 0, 0, 0, 0, 0, 0, 0, 0);
      gen[t].addr_window = 16;
    end
    gen[t].length = 1500;
    gen[t].gen_random(t);
    used[t] = 1;
  end
  dual_cycles = 0;
  mispredicts = 0;
  violations = 0;
  fork
    forever begin
      bit branch_flush;
      bit order_flush;
      thread_t branch_thread;
      thread_t order_thread;
      @(negedge clk);
      branch_flush = 0;
      order_flush = 0;
      for (int f = 0; f < NumFlushes; f++) begin
        if (!flush[f].valid) continue;
        if (flush[f].kind == FLUSH_BRANCH) begin
          branch_flush = 1;
          branch_thread = flush[f].thread;
          mispredicts++;
        end else if (flush[f].reason == REASON_ORDER) begin
          order_flush = 1;
          order_thread = flush[f].thread;
          violations++;
        end
      end
      if (branch_flush && order_flush && branch_thread != order_thread) dual_cycles++;
    end
  join_none
  start_programs(used);
  wait_programs(200000);
  finish_check();
  measure("branch_flushes", real'(mispredicts));
  measure("order_flushes", real'(violations));
  measure("dual_flush_cycles", real'(dual_cycles));
  if (dual_cycles == 0)
    nh_tb_log::error("no cycle had a branch flush and an order flush on different threads");
endtask

// Invalidations of completed loads. With only an older store queued TSO holds and nothing is
// done; with an older load still missing the load must be flushed and read the new value.
localparam int InvalRounds = 9;

task automatic run_inval_completed_load();
  bit used[Threads];
  longint unsigned shared_addr[InvalRounds];
  longint unsigned store_addr[InvalRounds];
  longint unsigned older_load_addr[InvalRounds];
  longint unsigned load_pc[InvalRounds];
  longint unsigned new_value[InvalRounds];
  bit triggered[InvalRounds];
  bit store_missed[InvalRounds];
  sb_idx_t store_slot[InvalRounds];
  bit store_performed[InvalRounds];
  bit load_committed[InvalRounds];
  bit older_filled[InvalRounds];
  bit counted[InvalRounds];
  bit inval_seen[InvalRounds];
  bit snooped[InvalRounds];
  int hits[3];

  nh_tb_knobs::st_miss_lat = 150;
  nh_tb_knobs::div_lat_min = 40;
  nh_tb_knobs::div_lat_max = 40;
  u_cache.steer_stores = 1;
  u_cache.steer_loads = 1;

  // Variant 0: the store waits in the SQ for its data. Variant 1: the store misses in the SB
  // while a divide holds the load back from commit. Variant 2: an older load misses. Each
  // round starts from the values of the round before, so rounds do not overlap.
  gen[0].start(0);
  emit_addi(0, 5, 0, 0);
  emit_addi(0, 7, 0, 0);
  emit_addi(0, 8, 0, 0);
  for (int k = 0; k < InvalRounds; k++) begin
    shared_addr[k] = SharedBase + 64'h100 + 64'(64 * k);
    store_addr[k] = gen[0].data_base + 64'(64 * k);
    older_load_addr[k] = gen[0].data_base + 64'h800 + 64'(64 * k);
    new_value[k] = 64'h5A5A_0000_0000_0000 | 64'(k + 1);
    zero_dword(shared_addr[k]);
    triggered[k] = 0;
    store_missed[k] = 0;
    store_performed[k] = 0;
    load_committed[k] = 0;
    older_filled[k] = 0;
    counted[k] = 0;
    inval_seen[k] = 0;
    snooped[k] = 0;

    emit_add(0, 20, 7, 8);
    emit_add(0, 20, 20, 5);
    emit_div(0, 20, 20, 1);
    gen[0].emit(enc_i(0, 20, 7, 20, 'h13));
    emit_add(0, 21, 20, RegShared);
    emit_add(0, 22, 20, RegBase);
    unique case (k % 3)
      0: begin
        emit_div(0, 5, 22, 4);
        emit_sd(0, 5, 64 * k, 22);
      end
      1: begin
        u_cache.store_miss_mask[store_addr[k]] = 8'hFF;
        emit_sd(0, 6, 64 * k, 22);
        emit_div(0, 5, 22, 4);
      end
      default: begin
        u_cache.load_miss_set[older_load_addr[k]] = 1;
        u_cache.load_miss_latency[older_load_addr[k]] = 100;
        emit_ld(0, 7, 'h800 + 64 * k, 22);
      end
    endcase
    load_pc[k] = next_pc(0);
    emit_ld(0, 8, 'h100 + 64 * k, 21);
    emit_alu_filler(0, 4);
  end
  gen[0].finish();
  hits[0] = 0;
  hits[1] = 0;
  hits[2] = 0;

  fork
    forever begin
      @(negedge clk);
      #1;

      // Commits and flushes of the watched loads, and the older stores and loads
      for (int s = 0; s < CommitWidth; s++) begin
        if (!commit[s].valid || commit[s].thread != 0) continue;
        for (int k = 0; k < InvalRounds; k++) begin
          if (commit_tag[s] == load_pc[k]) begin
            load_committed[k] = 1;
            if (k % 3 == 2 && counted[k] && committed_value(s) != new_value[k])
              nh_tb_log::error($sformatf(
                               "load of %h behind a missing load committed %h, expected the new value %h",
                               shared_addr[k],
                               committed_value(s),
                               new_value[k]
                               ));
          end
        end
      end

      // A commit is reported the cycle after it is made, so an invalidation counts only once
      // the next cycle's reports show that the load did not commit in the invalidation's cycle
      for (int k = 0; k < InvalRounds; k++) begin
        if (inval_seen[k] && !load_committed[k]) begin
          counted[k] = 1;
          hits[k%3]++;
        end
        inval_seen[k] = 0;
      end

      // The watched loads share no bytes with the stores, so their flushes are snoop flushes
      for (int f = 0; f < NumFlushes; f++) begin
        if (flush[f].valid && flush[f].thread == 0 && flush[f].kind == FLUSH_THREAD &&
            flush[f].reason inside {REASON_SNOOP, REASON_ORDER}) begin
          for (int k = 0; k < InvalRounds; k++) begin
            if (flush_tag[f] != load_pc[k]) continue;
            snooped[k] = 1;
            if (flush[f].reason != REASON_SNOOP)
              nh_tb_log::error($sformatf("load of %h flushed with reason %s, expected REASON_SNOOP",
                                         shared_addr[k], flush[f].reason.name()));
          end
        end
      end
      if (st_done.valid) begin
        for (int k = 0; k < InvalRounds; k++)
        if (store_missed[k] && !store_performed[k] && store_slot[k] == st_done.slot)
          store_performed[k] = 1;
      end
      if (st_req.valid && st_req.thread == 0) begin
        for (int k = 0; k < InvalRounds; k++) begin
          if ((64'(st_req.paddr) & ~64'd7) != store_addr[k]) continue;
          if (st_rsp.status == CACHE_HIT) store_performed[k] = 1;
          if (st_rsp.status == CACHE_MISS) begin
            store_missed[k] = 1;
            store_slot[k]   = st_req.slot;
          end
        end
      end
      if (ld_fill.valid) begin
        for (int k = 0; k < InvalRounds; k++)
        if (corner_load[ld_fill.lq_idx].live &&
            (corner_load[ld_fill.lq_idx].addr & ~64'd7) == older_load_addr[k])
          older_filled[k] = 1;
      end

      // The invalidation of a watched line, with the load read and uncommitted
      if (inval.valid) begin
        for (int k = 0; k < InvalRounds; k++) begin
          bit older_pending;
          if (!triggered[k] || counted[k] || 64'(inval.line) != line_of(shared_addr[k])) continue;
          older_pending = k % 3 == 2 ? !older_filled[k] : !store_performed[k];
          if (!load_committed[k] && older_pending) inval_seen[k] = 1;
        end
      end

      // Another core writes the line once the load has read it
      foreach (corner_load[i]) begin
        if (!corner_load[i].live || corner_load[i].thread != 0 || corner_load[i].read_cycle < 0)
          continue;
        for (int k = 0; k < InvalRounds; k++) begin
          if (!triggered[k] && (corner_load[i].addr & ~64'd7) == shared_addr[k]) begin
            triggered[k] = 1;
            u_cache.other_write(shared_addr[k], new_value[k]);
          end
        end
      end
    end
  join_none

  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  start_programs(used);
  ref_model.set_shared_range(SharedBase, SharedBase + 64'h1000);
  wait_programs(100000);
  finish_check();
  measure("inval_store_in_sq", real'(hits[0]));
  measure("inval_store_in_sb", real'(hits[1]));
  measure("inval_older_load_missing", real'(hits[2]));
  for (int k = 0; k < InvalRounds; k++) begin
    if (!counted[k]) continue;
    if (k % 3 != 2 && snooped[k])
      nh_tb_log::error($sformatf(
                       "load of %h was flushed by the snoop with only an older store queued",
                       shared_addr[k]
                       ));
    if (k % 3 == 2 && !snooped[k])
      nh_tb_log::error($sformatf(
                       "load of %h was not flushed although an older load was still missing",
                       shared_addr[k]
                       ));
  end
  if (hits[0] + hits[1] == 0)
    nh_tb_log::error("no invalidation hit a completed load with an older store queued");
  if (hits[2] == 0)
    nh_tb_log::error("no invalidation hit a completed load behind a missing load");
endtask

// Forwarded and killed loads whose cache misses are still out when their LQ index is reused
longint unsigned stale_forward_addr[longint unsigned];
int stale_reuse_forwarded;
int stale_reuse_killed;

task automatic run_stale_forward_miss();
  bit used[Threads];
  longint unsigned base;
  nh_cfg_write(NH_CAP_LQ(0), 32'd4);
  config_commit();
  nh_tb_knobs::st_miss_pct = 100;
  nh_tb_knobs::st_miss_lat = 200;
  u_cache.steer_loads = 1;
  gen[0].start(0);
  base = gen[0].data_base;
  for (int i = 0; i < 8; i++) begin
    int a;
    int c;
    a = 8 * i;
    c = 1792 + 8 * i;
    u_cache.load_miss_set[base+64'(a)] = 1;
    u_cache.load_miss_latency[base+64'(a)] = 600;
    u_cache.load_miss_set[base+64'(c)] = 1;
    u_cache.load_miss_latency[base+64'(c)] = 300;
    stale_forward_addr[base+64'(a)] = 1;

    // Store, then a load forwarding from the SQ
    emit_sd(0, 1 + i, a, RegBase);
    emit_ld(0, 10, a, RegBase);
    emit_add(0, 11, 11, 10);

    // A taken branch predicted not taken, late, with a missing load on its wrong path
    for (int d = 0; d < 4; d++) gen[0].emit(enc_r(1, 1, 10, 4, 10, 'h33));
    gen[0].emit(enc_b(8, 10, 10, 0));
    emit_ld(0, 25, c, RegBase);

    // The same load again once the store sits in the SB waiting on its miss
    gen[0].emit(enc_i(0, 10, 7, 20, 'h13));
    emit_add(0, 20, 20, RegBase);
    emit_ld(0, 12, a, 20);
    emit_add(0, 11, 11, 12);

    // Hits that bring the LQ tail round to the indices with misses out
    for (int j = 0; j < 20; j++) emit_ld(0, 21 + j % 4, 512 + 8 * j, RegBase);
  end
  gen[0].finish();
  stale_reuse_forwarded = 0;
  stale_reuse_killed = 0;
  fork
    forever begin
      @(negedge clk);
      for (int k = 0; k < NumLoadPipes; k++) begin
        if (addr_result[k].valid && !addr_result[k].exc &&
            u_cache.load_miss_pending(addr_result[k].lq_idx)) begin
          if (stale_forward_addr.exists(u_cache.load_miss_addr(addr_result[k].lq_idx) & ~64'd7))
            stale_reuse_forwarded++;
          else stale_reuse_killed++;
        end
      end
    end
  join_none
  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  start_programs(used);
  wait_programs(100000);
  finish_check();
  measure("lq_reuse_after_forward", real'(stale_reuse_forwarded));
  measure("lq_reuse_after_kill", real'(stale_reuse_killed));
  if (stale_reuse_forwarded == 0)
    nh_tb_log::error("no LQ index of a forwarded load was reused while its miss was out");
  if (stale_reuse_killed == 0)
    nh_tb_log::error("no LQ index of a killed load was reused while its miss was out");
endtask

// An AMO and a store of one thread against two loads of another
task automatic run_atomic_snoop();
  bit used[Threads];
  set_mode(SMT2);
  nh_tb_knobs::miss_lat_min = 40;
  nh_tb_knobs::miss_lat_max = 200;
  gen[0].start(0);
  gen[1].start(1);
  emit_addi(1, 5, 0, 1);
  for (int i = 0; i < 15; i++) begin
    int x;
    int y;
    x = 128 * i;
    y = 128 * i + 64;
    zero_dword(SharedBase + 64'(x));
    zero_dword(SharedBase + 64'(y));
    miss_addr[SharedBase+64'(y)] = 1;

    emit_ld(0, 6, y, RegShared);
    emit_ld(0, 7, x, RegShared);
    emit_add(0, 8, 6, 7);

    for (int d = 0; d < i % 5; d++) gen[1].emit(enc_r(1, 10, 10, 0, 10, 'h33));
    emit_addi(1, RegAddr, RegShared, x);
    gen[1].emit(enc_amo('b00001, 5, RegAddr, 1, 6));
    emit_sd(1, 5, y, RegShared);
    emit_ld(1, 7, x, RegShared);
    emit_add(1, 8, 8, 7);
  end
  gen[0].finish();
  gen[1].finish();
  start_steering();
  atomic_confirmed_other = 0;
  atomic_confirmed_own = 0;
  for (int t = 0; t < Threads; t++) used[t] = t < 2;
  start_programs(used);
  ref_model.set_shared_range(SharedBase, SharedBase + 64'h1000);
  wait_programs(100000);
  finish_check();
  measure("atomic_raced_other_thread", real'(atomic_confirmed_other));
  measure("atomic_raced_own_thread", real'(atomic_confirmed_own));
  if (atomic_confirmed_other == 0)
    nh_tb_log::error("no load of another thread read the line before the atomic write");
endtask

// Message passing against another core: ld flag (miss) then ld data, while the other core
// writes data and then flag. The data write lands in each snoop window of the data load.
localparam int SnoopRounds = 24;
localparam int SnoopModes = 6;

task automatic run_snoop_windows();
  bit used[Threads];
  longint unsigned flag_addr[2][SnoopRounds];
  longint unsigned data_addr[2][SnoopRounds];
  longint unsigned flag_pc[2][SnoopRounds];
  longint unsigned data_pc[2][SnoopRounds];
  longint arm_cycle[2][SnoopRounds];
  bit written[2][SnoopRounds];
  int data_lq[2][SnoopRounds];
  longint data_read[2][SnoopRounds];
  longint data_inval[2][SnoopRounds];
  bit data_committed[2][SnoopRounds];
  bit flag_new[2][SnoopRounds];
  bit snooped[2][SnoopRounds];
  int races[SnoopModes];
  int snoop_flushes;
  int total;

  set_mode(SMT2);
  nh_tb_knobs::inval_rate = 50;
  nh_tb_knobs::div_lat_min = 40;
  nh_tb_knobs::div_lat_max = 40;
  u_cache.steer_loads = 1;

  // The next round's addresses wait on this round's values, so that its loads start after
  // this round's flush
  for (int t = 0; t < 2; t++) begin
    gen[t].start(t);
    emit_addi(t, 7, 0, 0);
    for (int k = 0; k < SnoopRounds; k++) begin
      int offset;
      offset = 'h20000 * t + 'h1000 * k;
      data_addr[t][k] = SharedBase + 64'(offset);
      flag_addr[t][k] = data_addr[t][k] + 64;
      zero_dword(data_addr[t][k]);
      zero_dword(flag_addr[t][k]);
      u_cache.load_miss_set[flag_addr[t][k]] = 1;
      u_cache.load_miss_latency[flag_addr[t][k]] = 60;
      if (k % SnoopModes >= 4) begin
        u_cache.load_miss_set[data_addr[t][k]] = 1;
        u_cache.load_miss_latency[data_addr[t][k]] = 12;
      end
      arm_cycle[t][k] = -1;
      written[t][k] = 0;
      data_read[t][k] = -1;
      data_inval[t][k] = -1;
      data_committed[t][k] = 0;
      flag_new[t][k] = 0;
      snooped[t][k] = 0;

      emit_div(t, 20, 7, 1);
      gen[t].emit(enc_i(0, 20, 7, 20, 'h13));
      gen[t].emit(enc_u(int'((SharedBase + 64'(offset)) >> 12), RegAddr, 'h37));
      emit_add(t, 20, 20, RegAddr);
      flag_pc[t][k] = next_pc(t);
      emit_ld(t, 5, 64, 20);
      data_pc[t][k] = next_pc(t);
      emit_ld(t, 6, 0, 20);
      emit_add(t, 7, 5, 6);
      emit_alu_filler(t, 4);
    end
    gen[t].finish();
  end
  for (int m = 0; m < SnoopModes; m++) races[m] = 0;
  snoop_flushes = 0;

  fork
    forever begin
      @(negedge clk);
      #1;
      for (int t = 0; t < 2; t++) begin
        for (int k = 0; k < SnoopRounds; k++) begin
          int mode;
          bit write_now;
          mode = k % SnoopModes;

          // Arm on the data load's address, pipe cycle 2 of its first run
          for (int a = 0; a < NumLoadPipes; a++) begin
            if (addr_result[a].valid && int'(addr_result[a].thread) == t &&
                (64'(addr_result[a].paddr) & ~64'd7) == data_addr[t][k] && arm_cycle[t][k] < 0) begin
              arm_cycle[t][k] = longint'(cycle);
              data_lq[t][k] = int'(addr_result[a].lq_idx);
            end
          end
          if (arm_cycle[t][k] < 0) continue;

          // The first read of the data load
          if (data_read[t][k] < 0 && corner_load[data_lq[t][k]].live &&
              (corner_load[data_lq[t][k]].addr & ~64'd7) == data_addr[t][k] &&
              corner_load[data_lq[t][k]].read_cycle >= 0)
            data_read[t][k] = corner_load[data_lq[t][k]].read_cycle;

          // Data then flag, from the next cycle on: modes 0 to 3 put the data invalidation in
          // pipe cycle 3, 4, 5 or 8, mode 4 in the miss-return cycle and mode 5 one after it
          write_now = 0;
          if (!written[t][k]) begin
            unique case (mode)
              0: write_now = longint'(cycle) == arm_cycle[t][k];
              1: write_now = longint'(cycle) == arm_cycle[t][k] + 1;
              2: write_now = longint'(cycle) == arm_cycle[t][k] + 2;
              3: write_now = longint'(cycle) == arm_cycle[t][k] + 5;
              4: write_now = u_cache.load_fill_due(data_addr[t][k]);
              default: write_now = ld_fill.valid && int'(ld_fill.lq_idx) == data_lq[t][k];
            endcase
          end
          if (write_now) begin
            written[t][k] = 1;
            u_cache.other_write(data_addr[t][k], 64'h1000 + 64'(k));
            u_cache.other_write(flag_addr[t][k], 64'd1);
          end
          if (written[t][k] && data_inval[t][k] < 0 && inval.valid &&
              64'(inval.line) == line_of(data_addr[t][k])) begin
            data_inval[t][k] = longint'(cycle);
          end
        end
      end

      for (int s = 0; s < CommitWidth; s++) begin
        int t;
        t = int'(commit[s].thread);
        if (!commit[s].valid || t > 1) continue;
        for (int k = 0; k < SnoopRounds; k++) begin
          if (commit_tag[s] == flag_pc[t][k] && committed_value(s) == 64'd1) flag_new[t][k] = 1;
          // Reported a cycle after it committed, so an invalidation of this cycle came later
          if (commit_tag[s] == data_pc[t][k] &&
              (data_inval[t][k] < 0 || data_inval[t][k] == longint'(cycle)))
            data_committed[t][k] = 1;
        end
      end
      // The readers run no stores, so an order flush is wrong
      for (int f = 0; f < NumFlushes; f++) begin
        if (flush[f].valid && flush[f].kind == FLUSH_THREAD && flush[f].thread < 2 &&
            flush[f].reason == REASON_ORDER)
          nh_tb_log::error($sformatf("order flush of reader thread %0d", flush[f].thread));
        if (flush[f].valid && flush[f].kind == FLUSH_THREAD && flush[f].thread < 2 &&
            flush[f].reason == REASON_SNOOP) begin
          for (int k = 0; k < SnoopRounds; k++) begin
            if (flush_tag[f] == data_pc[int'(flush[f].thread)][k]) begin
              snooped[int'(flush[f].thread)][k] = 1;
              snoop_flushes++;
            end
          end
        end
      end
    end
  join_none

  for (int t = 0; t < Threads; t++) used[t] = t < 2;
  start_programs(used);
  ref_model.set_shared_range(SharedBase, SharedBase + 64'h40000);
  wait_programs(200000);
  finish_check();

  // A race: the data load read the old value, was in flight when the invalidation came, and
  // its flag load returned the new flag. Without the snoop mark TSO is broken.
  total = 0;
  for (int t = 0; t < 2; t++) begin
    for (int k = 0; k < SnoopRounds; k++) begin
      if (flag_new[t][k] && data_read[t][k] >= 0 && data_inval[t][k] >= 0 &&
          data_read[t][k] <= data_inval[t][k] && !data_committed[t][k]) begin
        races[k%SnoopModes]++;
        total++;
      end
    end
  end
  for (int m = 0; m < SnoopModes; m++) measure($sformatf("snoop_races_mode%0d", m), real'(races[m]));
  measure("snoop_data_flushes", real'(snoop_flushes));
  for (int m = 0; m < SnoopModes; m++)
  if (races[m] == 0) nh_tb_log::error($sformatf("no race in snoop window mode %0d", m));
  if (snoop_flushes == 0) nh_tb_log::error("no data load was flushed with REASON_SNOOP");
endtask
