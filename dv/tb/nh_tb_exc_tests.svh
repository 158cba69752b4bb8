// Front-end exceptions on loads and stores, and a store address in its flush cycle

// Exceptions put on decoded uops, handed to the reference model once it exists
int exc_inject_thread[$];
longint unsigned exc_inject_pc[$];
int exc_inject_cause[$];

function automatic void exc_inject(int thread, longint unsigned pc, int cause);
  u_fe.fault_cause[pc] = cause;
  exc_inject_thread.push_back(thread);
  exc_inject_pc.push_back(pc);
  exc_inject_cause.push_back(cause);
endfunction

task automatic exc_start_programs(bit used[Threads]);
  start_programs(used);
  foreach (exc_inject_pc[k])
    ref_model.set_fe_trap(exc_inject_thread[k], exc_inject_pc[k], exc_inject_cause[k]);
endtask

// Divide latency by PC. The divide is seen on its issue port half a cycle before the
// execution model draws its latency, and only one is in flight at a time.
int exc_div_latency[longint unsigned];

task automatic exc_steer_divides();
  forever begin
    @(negedge clk);
    for (int p = 0; p < NumExecPorts; p++) begin
      if (rst_n && issue[p].valid && exc_div_latency.exists(issue_payload[p].pc)) begin
        nh_tb_knobs::div_lat_min = exc_div_latency[issue_payload[p].pc];
        nh_tb_knobs::div_lat_max = exc_div_latency[issue_payload[p].pc];
      end
    end
  end
endtask

// Loads and stores of each thread taken and not yet reported committed. The fe_exc uops are
// left out, since they hold no entry.
int exc_lq_held[Threads];
int exc_sq_held[Threads];

function automatic void exc_held_commits_flushes();
  for (int s = 0; s < CommitWidth; s++) begin
    if (commit[s].valid) begin
      if (commit[s].is_load) exc_lq_held[commit[s].thread]--;
      if (commit[s].is_store) exc_sq_held[commit[s].thread]--;
    end
  end
  for (int f = 0; f < NumFlushes; f++) begin
    if (flush[f].valid && flush[f].kind == FLUSH_THREAD) begin
      exc_lq_held[flush[f].thread] = 0;
      exc_sq_held[flush[f].thread] = 0;
    end
  end
endfunction

function automatic void exc_held_take(int lane);
  nh_uop_t uop;
  uop = fe_uop[fe_take_thread][lane];
  if (uop.fe_exc) return;
  if (uop.op == OP_LOAD) exc_lq_held[fe_take_thread]++;
  if (uop.op == OP_STORE) exc_sq_held[fe_take_thread]++;
endfunction

function automatic longint unsigned exc_value(int upper, int low);
  return (64'(upper) << 12) + 64'(low);
endfunction

// Store case in SMT1 with an SB cap of 1. S0 misses for 300 cycles and holds the slot, so
// S1 to S48 fill the SQ partition. A divide then holds back a load of S1's doubleword, and
// a store with a front-end exception follows while the partition is full.
localparam int ExcStoreRounds = 4;

task automatic run_exc_store_sq_full();
  bit used[Threads];
  int div_latency[ExcStoreRounds] = '{20, 40, 60, 80};
  longint unsigned base;
  longint unsigned load_pc[ExcStoreRounds];
  longint unsigned excepting_pc[ExcStoreRounds];
  longint unsigned miss_value[ExcStoreRounds];
  longint unsigned stored[ExcStoreRounds];
  int load_commits[ExcStoreRounds];
  int traps[ExcStoreRounds];
  bit load_issued[ExcStoreRounds];
  bit result_checked[ExcStoreRounds];
  preg_ref_t load_dst[ExcStoreRounds];
  int sq_part;
  int full_takes;

  sq_part = int'(Cfg.sq_entries);
  nh_cfg_write(NH_CAP_SB(0), 1);
  config_commit();
  nh_tb_knobs::st_miss_lat = 300;
  u_cache.steer_stores = 1;

  gen[0].start(0);
  base = gen[0].data_base;
  u_cache.store_miss_mask[base+64'h40] = 8'hFF;
  emit_addi(0, 20, 0, 1);
  for (int r = 0; r < ExcStoreRounds; r++) begin
    miss_value[r] = exc_value('h5A5A0 + r, r + 1);
    stored[r] = exc_value('h3C3C0 + r, 17 * (r + 1));
    load_commits[r] = 0;
    traps[r] = 0;
    load_issued[r] = 0;
    result_checked[r] = 0;

    gen[0].emit(enc_u('h5A5A0 + r, 1, 'h37));
    emit_addi(0, 1, 1, r + 1);
    emit_sd(0, 1, 'h40, RegBase);
    gen[0].emit(enc_u('h3C3C0 + r, 2, 'h37));
    emit_addi(0, 2, 2, 17 * (r + 1));
    for (int s = 0; s < sq_part; s++) emit_sd(0, 2, 'h100 + 8 * s, RegBase);
    exc_div_latency[next_pc(0)] = div_latency[r];
    emit_div(0, 3, RegBase, 20);
    load_pc[r] = next_pc(0);
    emit_ld(0, 4, 'h100, 3);
    excepting_pc[r] = next_pc(0);
    exc_inject(0, excepting_pc[r], CauseStoreFault);
    emit_sd(0, 5, 'h300, RegBase);

    // An illegal instruction stops fetch, so each round starts from an empty thread
    gen[0].emit(32'h0);
  end
  gen[0].finish();
  full_takes = 0;

  fork
    exc_steer_divides();
    forever begin
      @(negedge clk);
      exc_held_commits_flushes();

      // The load's result and commit must carry S1's data
      for (int p = ISSUE_LD0; p <= ISSUE_LD1; p++) begin
        for (int r = 0; r < ExcStoreRounds; r++) begin
          if (issue[p].valid && issue[p].thread == 0 && issue_payload[p].pc == load_pc[r]) begin
            load_issued[r] = 1;
            load_dst[r] = issue[p].dst;
          end
        end
      end
      for (int l = 0; l < NumLoadResults; l++) begin
        for (int r = 0; r < ExcStoreRounds; r++) begin
          if (load_result[l].valid && load_issued[r] && !result_checked[r] &&
              load_result[l].dst == load_dst[r] && load_commits[r] == 0) begin
            result_checked[r] = 1;
            if (load_result[l].data != stored[r])
              nh_tb_log::error($sformatf(
                               "round %0d: load at %h returned %h, S1 wrote %h",
                               r,
                               load_pc[r],
                               load_result[l].data,
                               stored[r]
                               ));
          end
        end
      end
      for (int s = 0; s < CommitWidth; s++) begin
        for (int r = 0; r < ExcStoreRounds; r++) begin
          if (commit[s].valid && commit[s].thread == 0 && commit_tag[s] == load_pc[r]) begin
            load_commits[r]++;
            if (committed_value(s) != stored[r])
              nh_tb_log::error($sformatf(
                               "round %0d: load at %h committed %h, S1 wrote %h",
                               r,
                               load_pc[r],
                               committed_value(
                                   s
                               ),
                               stored[r]
                               ));
          end
        end
      end

      // The excepting store leaves by its trap, once every older store has performed
      for (int f = 0; f < NumFlushes; f++) begin
        for (int r = 0; r < ExcStoreRounds; r++) begin
          if (flush[f].valid && flush[f].thread == 0 && flush[f].kind == FLUSH_THREAD &&
              flush_tag[f] == excepting_pc[r]) begin
            if (flush[f].reason != REASON_EXCEPTION || int'(flush[f].cause) != CauseStoreFault)
            begin
              nh_tb_log::error($sformatf(
                               "round %0d: flush at the excepting store with %s cause %0d, expected REASON_EXCEPTION cause %0d",
                               r,
                               flush[f].reason.name(),
                               flush[f].cause,
                               CauseStoreFault
                               ));
            end else begin
              traps[r]++;
              if (nh_tb_mem::read64(
                      base + 64'h40
                  ) != miss_value[r] || nh_tb_mem::read64(
                      base + 64'(32'h100 + 8 * (sq_part - 1))
                  ) != stored[r])
                nh_tb_log::error(
                    $sformatf(
                    "round %0d: trap at %h before the round's stores performed", r, excepting_pc[r]
                    ));
            end
          end
        end
      end

      // The partition is full when the excepting store is taken
      if (fe_take_valid && fe_take_thread == 0) begin
        for (int i = 0; i < int'(fe_take_count); i++) begin
          for (int r = 0; r < ExcStoreRounds; r++) begin
            if (fe_tag[0][i] == excepting_pc[r] && exc_sq_held[0] >= sq_part && !load_issued[r])
              full_takes++;
          end
          exc_held_take(i);
        end
      end
    end
  join_none

  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  exc_start_programs(used);
  wait_programs(100000);
  finish_check();
  measure("takes_with_full_sq", real'(full_takes));
  for (int r = 0; r < ExcStoreRounds; r++) begin
    if (load_commits[r] != 1)
      nh_tb_log::error($sformatf("round %0d: load committed %0d times", r, load_commits[r]));
    if (traps[r] != 1)
      nh_tb_log::error($sformatf(
                       "round %0d: %0d exception flushes at the excepting store", r, traps[r]));
  end
  if (full_takes == 0)
    nh_tb_log::error("no excepting store was taken with the SQ partition full ahead of its load");
endtask

// Load case. A 40-cycle divide holds the head while loads that miss for 80 to 160 cycles
// fill the thread's LQ partition, and a load with a front-end exception follows.
localparam int ExcLoadRounds = 3;
localparam int ExcLoadBound = 2000;

// Commits by load PC. Kept here, since the forked monitor cannot write an associative
// array of the task.
int exc_load_commits[longint unsigned];

task automatic run_exc_load_lq_full(smt_mode_e mode);
  bit used[Threads];
  int count;
  int lq_part;
  longint unsigned excepting_pc[Threads][ExcLoadRounds];
  longint unsigned first_pc[Threads][ExcLoadRounds];
  longint unsigned first_addr[Threads][ExcLoadRounds];
  lq_idx_t first_idx[Threads][ExcLoadRounds];
  bit first_issued[Threads][ExcLoadRounds];
  longint take_cycle[Threads][ExcLoadRounds];
  longint trap_cycle[Threads][ExcLoadRounds];
  int full_takes[Threads];

  count   = mode == SMT1 ? 1 : mode == SMT2 ? 2 : 4;
  lq_part = int'(Cfg.lq_entries) / count;
  if (mode != SMT1) set_mode(mode);
  nh_tb_knobs::div_lat_min = 40;
  nh_tb_knobs::div_lat_max = 40;
  u_cache.steer_loads = 1;

  // The first load of round r misses for 80 + 40 r cycles, the others for 80 to 160
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < count;
    full_takes[t] = 0;
    if (!used[t]) continue;
    gen[t].start(t);
    emit_addi(t, 20, 0, 1);
    for (int r = 0; r < ExcLoadRounds; r++) begin
      emit_div(t, 3, 21, 20);
      for (int i = 0; i < lq_part; i++) begin
        int offset;
        longint unsigned dword;
        offset = 8 * (r * lq_part + i);
        dword = gen[t].data_base + 64'(offset);
        u_cache.load_miss_set[dword] = 1;
        u_cache.load_miss_latency[dword] = i == 0 ? 80 + 40 * r : int'($urandom_range(80, 160));
        if (i == 0) begin
          first_pc[t][r]   = next_pc(t);
          first_addr[t][r] = dword;
        end
        exc_load_commits[next_pc(t)] = 0;
        emit_ld(t, 5 + i % 15, offset, RegBase);
      end
      excepting_pc[t][r] = next_pc(t);
      exc_inject(t, excepting_pc[t][r], 9);
      emit_ld(t, 4, 2040, RegBase);
      gen[t].emit(32'h0);
      first_issued[t][r] = 0;
      take_cycle[t][r]   = -1;
      trap_cycle[t][r]   = -1;
    end
    gen[t].finish();
  end

  fork
    forever begin
      @(negedge clk);
      exc_held_commits_flushes();

      for (int s = 0; s < CommitWidth; s++) begin
        if (commit[s].valid && exc_load_commits.exists(commit_tag[s]))
          exc_load_commits[commit_tag[s]]++;
      end
      for (int p = ISSUE_LD0; p <= ISSUE_LD1; p++) begin
        if (issue[p].valid) begin
          int t;
          t = int'(issue[p].thread);
          for (int r = 0; r < ExcLoadRounds; r++) begin
            if (issue_payload[p].pc == first_pc[t][r]) begin
              first_issued[t][r] = 1;
              first_idx[t][r] = issue[p].lq_idx;
            end
          end
        end
      end

      for (int f = 0; f < NumFlushes; f++) begin
        if (flush[f].valid && flush[f].kind == FLUSH_THREAD) begin
          int t;
          t = int'(flush[f].thread);
          for (int r = 0; r < ExcLoadRounds; r++) begin
            if (flush_tag[f] != excepting_pc[t][r]) continue;
            if (flush[f].reason != REASON_EXCEPTION || int'(flush[f].cause) != 9)
              nh_tb_log::error($sformatf(
                               "thread %0d round %0d: flush at the excepting load with %s cause %0d, expected REASON_EXCEPTION cause 9",
                               t,
                               r,
                               flush[f].reason.name(),
                               flush[f].cause
                               ));
            else if (trap_cycle[t][r] >= 0)
              nh_tb_log::error($sformatf("thread %0d round %0d: second exception flush", t, r));
            else trap_cycle[t][r] = longint'(cycle);
          end
        end
      end

      // The partition is full, and the head load's miss is out, when the excepting load is taken
      if (fe_take_valid) begin
        int t;
        t = int'(fe_take_thread);
        for (int i = 0; i < int'(fe_take_count); i++) begin
          for (int r = 0; r < ExcLoadRounds; r++) begin
            if (fe_tag[t][i] != excepting_pc[t][r]) continue;
            if (take_cycle[t][r] < 0) take_cycle[t][r] = longint'(cycle);
            if (exc_lq_held[t] >= lq_part && first_issued[t][r] && u_cache.load_miss_pending(
                    first_idx[t][r]
                ) && (u_cache.load_miss_addr(
                    first_idx[t][r]
                ) & ~64'd7) == first_addr[t][r])
              full_takes[t]++;
          end
          exc_held_take(i);
        end
      end

      for (int t = 0; t < Threads; t++) begin
        for (int r = 0; r < ExcLoadRounds; r++) begin
          if (used[t] && take_cycle[t][r] >= 0 && trap_cycle[t][r] < 0 &&
              longint'(cycle) == take_cycle[t][r] + longint'(ExcLoadBound))
            nh_tb_log::error($sformatf(
                             "thread %0d round %0d: no exception flush %0d cycles after the take of the excepting load",
                             t,
                             r,
                             ExcLoadBound
                             ));
        end
      end
    end
  join_none

  exc_start_programs(used);
  wait_programs(100000);
  finish_check();
  foreach (exc_load_commits[pc]) begin
    if (exc_load_commits[pc] != 1)
      nh_tb_log::error($sformatf("load at %h committed %0d times", pc, exc_load_commits[pc]));
  end
  for (int t = 0; t < count; t++) begin
    measure($sformatf("takes_with_full_lq_t%0d", t), real'(full_takes[t]));
    if (full_takes[t] == 0)
      nh_tb_log::error($sformatf(
                       "thread %0d: no excepting load was taken with the LQ partition full and the head miss out",
                       t
                       ));
    for (int r = 0; r < ExcLoadRounds; r++)
    if (trap_cycle[t][r] < 0)
      nh_tb_log::error($sformatf("thread %0d round %0d: the excepting load was never flushed", t, r
                       ));
  end
endtask

// Reason case. S's address waits on a divide of 20 cycles and 0 to 3 adds, and the younger
// load L of S's doubleword reads before it, so S marks L. The excepting load E sits between
// them and must trap with its own cause, after S has performed.
localparam int ExcReasonRounds = 8;

task automatic run_exc_reason_order();
  bit used[Threads];
  longint unsigned base;
  longint unsigned excepting_pc[ExcReasonRounds];
  longint unsigned store_pc[ExcReasonRounds];
  longint unsigned load_pc[ExcReasonRounds];
  longint unsigned stored[ExcReasonRounds];
  longint load_addr_cycle[ExcReasonRounds];
  longint store_addr_cycle[ExcReasonRounds];
  int traps[ExcReasonRounds];
  int load_commits[ExcReasonRounds];
  int current;
  int early;

  nh_tb_knobs::div_lat_min = 20;
  nh_tb_knobs::div_lat_max = 20;
  gen[0].start(0);
  base = gen[0].data_base;
  emit_addi(0, 20, 0, 1);
  for (int r = 0; r < ExcReasonRounds; r++) begin
    stored[r] = exc_value('h71710 + r, r + 3);
    load_addr_cycle[r] = -1;
    store_addr_cycle[r] = -1;
    traps[r] = 0;
    load_commits[r] = 0;

    emit_div(0, 1, RegBase, 20);
    gen[0].emit(enc_u('h71710 + r, 2, 'h37));
    emit_addi(0, 2, 2, r + 3);
    for (int a = 0; a < r % 4; a++) emit_add(0, 1, 1, 0);
    store_pc[r] = next_pc(0);
    emit_sd(0, 2, 'h100, 1);
    excepting_pc[r] = next_pc(0);
    exc_inject(0, excepting_pc[r], 13);
    emit_ld(0, 6, 'h108, RegBase);
    load_pc[r] = next_pc(0);
    emit_ld(0, 7, 'h100, RegBase);
    emit_add(0, 8, 7, 7);
    gen[0].emit(32'h0);
  end
  gen[0].finish();
  current = -1;

  fork
    forever begin
      @(negedge clk);
      if (fe_take_valid && fe_take_thread == 0) begin
        for (int i = 0; i < int'(fe_take_count); i++)
        for (int r = 0; r < ExcReasonRounds; r++) if (fe_tag[0][i] == store_pc[r]) current = r;
      end

      // First address of L and address of S in the round
      if (current >= 0) begin
        for (int k = 0; k < NumLoadPipes; k++) begin
          if (addr_result[k].valid && addr_result[k].thread == 0 &&
              (64'(addr_result[k].paddr) & ~64'd7) == base + 64'h100 &&
              load_addr_cycle[current] < 0)
            load_addr_cycle[current] = longint'(cycle);
        end
        if (addr_result[NumAddrPorts-1].valid && addr_result[NumAddrPorts-1].thread == 0 &&
            (64'(addr_result[NumAddrPorts-1].paddr) & ~64'd7) == base + 64'h100 &&
            store_addr_cycle[current] < 0)
          store_addr_cycle[current] = longint'(cycle);
      end

      for (int s = 0; s < CommitWidth; s++) begin
        for (int r = 0; r < ExcReasonRounds; r++) begin
          if (commit[s].valid && commit[s].thread == 0 && commit_tag[s] == load_pc[r]) begin
            load_commits[r]++;
            if (committed_value(s) != stored[r])
              nh_tb_log::error(
                  $sformatf(
                  "round %0d: L committed %h, S wrote %h", r, committed_value(s), stored[r]));
          end
        end
      end

      // Every flush at E must be its trap, and S must have performed by then
      for (int f = 0; f < NumFlushes; f++) begin
        for (int r = 0; r < ExcReasonRounds; r++) begin
          if (flush[f].valid && flush[f].thread == 0 && flush[f].kind == FLUSH_THREAD &&
              flush_tag[f] == excepting_pc[r]) begin
            if (flush[f].reason != REASON_EXCEPTION || int'(flush[f].cause) != 13)
              nh_tb_log::error($sformatf(
                               "round %0d: flush at E (%h) with %s cause %0d, expected REASON_EXCEPTION cause 13",
                               r,
                               excepting_pc[r],
                               flush[f].reason.name(),
                               flush[f].cause
                               ));
            else begin
              traps[r]++;
              if (nh_tb_mem::read64(base + 64'h100) != stored[r])
                nh_tb_log::error($sformatf("round %0d: trap at E before S performed", r));
            end
          end
        end
      end
    end
  join_none

  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  exc_start_programs(used);
  wait_programs(100000);
  finish_check();
  early = 0;
  for (int r = 0; r < ExcReasonRounds; r++) begin
    if (load_addr_cycle[r] >= 0 && store_addr_cycle[r] >= 0 &&
        load_addr_cycle[r] < store_addr_cycle[r])
      early++;
    if (traps[r] != 1)
      nh_tb_log::error($sformatf("round %0d: %0d exception flushes at E", r, traps[r]));
    if (load_commits[r] != 1)
      nh_tb_log::error($sformatf("round %0d: L committed %0d times", r, load_commits[r]));
  end
  measure("load_before_store_address", real'(early));
  if (early == 0) nh_tb_log::error("L never read before S's address came back");
endtask

// A mispredicted branch tests a divide's result after 0 to 3 adds. Six stores on its wrong
// path take their base from the divide's result, so the store port issues them in
// consecutive cycles and their address results run across the flush. The execution model
// drives store address results in their flush cycle.
localparam int ExcFlushBranchAdds = 4;
localparam int ExcFlushRounds = 4 * ExcFlushBranchAdds;
localparam int ExcFlushStores = 6;

// Branch mask of each store at its issue, by ROB index
br_mask_t exc_store_mask[1 << RobIdxW];

task automatic run_store_addr_flush_cycle();
  bit used[Threads];
  longint unsigned wrong_pc[ExcFlushRounds][ExcFlushStores];
  longint unsigned target_pc[ExcFlushRounds];
  int target_commits[ExcFlushRounds];
  longint flush_cycle[ExcFlushRounds];
  int in_flush_cycle[ExcFlushBranchAdds];
  int coincidences;

  nh_tb_knobs::st_addr_in_flush = 1;
  nh_tb_knobs::div_lat_min = 12;
  nh_tb_knobs::div_lat_max = 12;
  gen[0].start(0);
  emit_addi(0, 20, 0, 1);
  for (int r = 0; r < ExcFlushRounds; r++) begin
    int adds;
    adds = r % ExcFlushBranchAdds;
    target_commits[r] = 0;
    flush_cycle[r] = -1;
    emit_div(0, 3, RegBase, 20);
    for (int a = 0; a < adds; a++) emit_add(0, 9, a == 0 ? 3 : 9, 0);

    // A forward branch is predicted not taken, and this one is always taken
    gen[0].emit(enc_b(4 * (ExcFlushStores + 1), adds == 0 ? 3 : 9, adds == 0 ? 3 : 9, 0));
    for (int s = 0; s < ExcFlushStores; s++) begin
      wrong_pc[r][s] = next_pc(0);
      emit_sd(0, 6, 'h200 + 8 * s, 3);
    end
    target_pc[r] = next_pc(0);
    emit_sd(0, 7, 'h300 + 8 * r, RegBase);
    emit_addi(0, 7, 7, 1);
  end
  gen[0].finish();
  foreach (in_flush_cycle[a]) in_flush_cycle[a] = 0;
  coincidences = 0;

  fork
    forever begin
      @(negedge clk);
      for (int s = 0; s < CommitWidth; s++) begin
        for (int r = 0; r < ExcFlushRounds; r++) begin
          if (commit[s].valid && commit[s].thread == 0 && commit_tag[s] == target_pc[r])
            target_commits[r]++;
          for (int w = 0; w < ExcFlushStores; w++)
          if (commit[s].valid && commit[s].thread == 0 && commit_tag[s] == wrong_pc[r][w])
            nh_tb_log::error($sformatf("round %0d: wrong-path store %0d committed", r, w));
        end
      end

      // A store address result in the cycle of the branch flush that kills the store
      for (int f = 0; f < NumFlushes; f++) begin
        if (flush[f].valid && flush[f].thread == 0 && flush[f].kind == FLUSH_BRANCH) begin
          for (int r = 0; r < ExcFlushRounds; r++) begin
            if (flush[f].target != target_pc[r] || flush_cycle[r] >= 0) continue;
            flush_cycle[r] = longint'(cycle);
            if (addr_result[NumAddrPorts-1].valid && addr_result[NumAddrPorts-1].thread == 0 &&
                exc_store_mask[addr_result[NumAddrPorts-1].rob_idx][flush[f].ckpt]) begin
              coincidences++;
              in_flush_cycle[r%ExcFlushBranchAdds]++;
            end
          end
        end
      end
      if (issue[ISSUE_ST].valid && issue[ISSUE_ST].thread == 0)
        exc_store_mask[issue[ISSUE_ST].rob_idx] = issue[ISSUE_ST].br_mask;
    end
  join_none

  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  exc_start_programs(used);
  wait_programs(100000);
  finish_check();
  for (int r = 0; r < ExcFlushRounds; r++) begin
    if (flush_cycle[r] < 0) nh_tb_log::error($sformatf("round %0d: no branch flush", r));
    if (target_commits[r] != 1)
      nh_tb_log::error(
          $sformatf("round %0d: store after the branch committed %0d times", r, target_commits[r]));
  end
  for (int a = 0; a < ExcFlushBranchAdds; a++)
    measure($sformatf("store_addr_in_flush_cycle_branch_adds%0d", a), real'(in_flush_cycle[a]));
  if (coincidences == 0)
    nh_tb_log::error("no wrong-path store address came in the cycle of its branch flush");
endtask
