// Store-set predictor unit testbench with a cycle reference model
module tb_mdp;
  import nh_pkg::*;

  localparam nh_cfg_t Cfg = NhCfgFull;
  localparam int Threads = 4;
  localparam int SsitSize = 512;
  localparam int Sets = 64;
  localparam int SqSize = 48;
  localparam int PoolSize = 6;
  localparam int Phases = 6;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk = !clk;

  nh_live_t live;
  nh_mdp_ctrl_t ctrl;
  pc_t [Threads-1:0][GroupWidth-1:0] r1_pc;
  logic [Threads-1:0] r1_select;
  nh_alloc_t alloc;
  sq_idx_t [GroupWidth-1:0] r2_sq_pos;
  nh_mdp_wait_t [GroupWidth-1:0] d_wait;
  logic [GroupWidth-1:0] d_wait_kept;
  nh_issue_t st_issue;
  nh_flush_t [NumFlushes-1:0] flush;
  nh_mdp_train_t train;
  mdp_cnt_t [Threads-1:0] cnt_load_wait;
  mdp_cnt_t [Threads-1:0] cnt_store_wait;
  mdp_cnt_t [Threads-1:0] cnt_train_drop;

  nh_mdp #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .live_i          (live),
      .ctrl_i          (ctrl),
      .r1_pc_i         (r1_pc),
      .r1_select_i     (r1_select),
      .alloc_i         (alloc),
      .r2_sq_pos_i     (r2_sq_pos),
      .st_issue_i      (st_issue),
      .flush_i         (flush),
      .d_wait_o        (d_wait),
      .d_wait_kept_i   (d_wait_kept),
      .train_i         (train),
      .cnt_load_wait_o (cnt_load_wait),
      .cnt_store_wait_o(cnt_store_wait),
      .cnt_train_drop_o(cnt_train_drop)
  );

  // Geometry of a mode, worked out from the thread count

  function automatic int mode_threads(smt_mode_e mode);
    return mode == SMT4 ? 4 : mode == SMT2 ? 2 : 1;
  endfunction

  function automatic int ssit_part(smt_mode_e mode);
    return SsitSize / mode_threads(mode);
  endfunction

  function automatic int set_part(smt_mode_e mode);
    return Sets / mode_threads(mode);
  endfunction

  function automatic int sq_part(smt_mode_e mode);
    return SqSize / mode_threads(mode);
  endfunction

  // Fold: XOR of the PC's chunks of the index width, from bit 0 up
  function automatic int fold(smt_mode_e mode, int pc);
    int width;
    int result;
    width  = $clog2(ssit_part(mode));
    result = 0;
    for (int bit_pos = 0; bit_pos < PcW; bit_pos += width) begin
      result ^= (pc >> bit_pos) & ((1 << width) - 1);
    end
    return result;
  endfunction

  function automatic int ssit_index(smt_mode_e mode, int thread, int pc);
    return thread * ssit_part(mode) + fold(mode, pc);
  endfunction

  // Position within the thread's doubled ring: the lap counts one partition
  function automatic int ring_pos(smt_mode_e mode, int thread, int pos);
    int entry;
    entry = pos & ((1 << SqIdxW) - 1);
    return ((pos >> SqIdxW) & 1) * sq_part(mode) + entry - thread * sq_part(mode);
  endfunction

  // A store is older than a uop when it lies in the partition's worth of
  // positions just below the uop's
  function automatic bit store_older(smt_mode_e mode, int thread, int store_pos, int uop_pos);
    int distance;
    distance = ring_pos(mode, thread, uop_pos) - ring_pos(mode, thread, store_pos);
    if (distance <= 0) distance += 2 * sq_part(mode);
    return distance >= 1 && distance <= sq_part(mode);
  endfunction

  // Reference model

  bit m_ssit_valid[SsitSize];
  int m_ssit_set[SsitSize];
  bit m_lfst_valid[Sets];
  int m_lfst_pos[Sets];
  bit m_held[Threads];
  int m_held_load_pc[Threads];
  int m_held_store_pc[Threads];
  int m_rotate;
  bit m_t1_valid;
  int m_t1_thread;
  int m_t1_index[2];
  bit m_t2_valid;
  int m_t2_thread;
  int m_t2_index[2];
  bit m_t2_entry_valid[2];
  int m_t2_entry_set[2];
  int m_next_id[Threads];
  smt_mode_e m_mode;
  int unsigned m_cycle;
  bit m_interval_clear;
  bit m_r2_valid[GroupWidth];
  int m_r2_set[GroupWidth];
  bit m_d_valid[GroupWidth];
  bit m_d_group[GroupWidth];
  int m_d_pos[GroupWidth];
  bit m_d_load[GroupWidth];
  int m_d_thread;
  int unsigned m_cnt_load[Threads];
  int unsigned m_cnt_store[Threads];
  int unsigned m_cnt_drop[Threads];

  // Events the run must show, counted by the model
  int ev_new;
  int ev_join;
  int ev_merge;
  int ev_wrap;
  int ev_group_wait;
  int ev_group_two_stores;
  int ev_load_before_store;
  int ev_lfst_wait;
  int ev_stale_rejected;
  int ev_issue_clear;
  int ev_flush_clear;
  int ev_disable_clear;
  int ev_interval_clear;
  int ev_mode_clear;
  int ev_drop;
  int ev_wait_mode[3];
  int ev_cross_thread_pc;
  int ev_issue_in_r2;
  int ev_same_set;
  int ev_one_entry;
  int ev_write_over_interval;
  int ev_read_after_write;
  int ev_reset_clear;

  task automatic model_reset();
    for (int i = 0; i < SsitSize; i++) begin
      if (m_ssit_valid[i]) ev_reset_clear++;
      m_ssit_valid[i] = 1'b0;
    end
    for (int e = 0; e < Sets; e++) m_lfst_valid[e] = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      m_held[t] = 1'b0;
      m_next_id[t] = 0;
      m_cnt_load[t] = 0;
      m_cnt_store[t] = 0;
      m_cnt_drop[t] = 0;
    end
    m_rotate = 0;
    m_t1_valid = 1'b0;
    m_t2_valid = 1'b0;
    m_mode = SMT1;
    m_cycle = 0;
    m_interval_clear = 1'b0;
    for (int j = 0; j < GroupWidth; j++) begin
      m_r2_valid[j] = 1'b0;
      m_d_valid[j]  = 1'b0;
      m_d_group[j]  = 1'b0;
      m_d_load[j]   = 1'b0;
    end
    m_d_thread = 0;
  endtask

  function automatic bit legal_interval(int interval);
    return interval == 0 || (interval >= 8 && interval <= 24);
  endfunction

  // One clock edge of the model, from this cycle's inputs
  task automatic model_step();
    bit mode_change;
    bit enabled[Threads];
    bit member[GroupWidth];
    bit store_member[GroupWidth];
    bit wait_valid[GroupWidth];
    bit wait_group[GroupWidth];
    int wait_pos[GroupWidth];
    bit lfst_new_valid[Sets];
    int lfst_new_pos[Sets];
    bit lfst_written[Sets];
    bit next_r2_valid[GroupWidth];
    int next_r2_set[GroupWidth];
    bit accept[Threads];
    bit dropped[Threads];
    int take;
    int t0_index[2];
    bit t1_live;
    bit t1_valid[2];
    int t1_set[2];
    bit write;
    int write_set;
    bit flushed[Threads];
    int sel;

    mode_change = live.smt_mode != m_mode;
    for (int t = 0; t < Threads; t++) begin
      enabled[t] = ctrl.enable[t] && t < mode_threads(m_mode) && !mode_change;
      flushed[t] = 1'b0;
    end
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid && flush[f].kind == FLUSH_THREAD) flushed[flush[f].thread] = 1'b1;
    end

    // R2: each uop takes the youngest older store of its set
    for (int j = 0; j < GroupWidth; j++) begin
      member[j] = alloc.uop_valid[j] && (alloc.is_load[j] || alloc.is_store[j]) &&
          m_r2_valid[j] && enabled[alloc.thread];
      store_member[j] = member[j] && alloc.is_store[j];
    end
    for (int e = 0; e < Sets; e++) lfst_written[e] = 1'b0;
    for (int j = 0; j < GroupWidth; j++) begin
      int older_stores;
      wait_valid[j] = 1'b0;
      wait_group[j] = 1'b0;
      wait_pos[j]   = 0;
      older_stores  = 0;
      if (!member[j]) continue;
      for (int k = j - 1; k >= 0; k--) begin
        if (store_member[k] && m_r2_set[k] == m_r2_set[j]) begin
          if (older_stores == 0) begin
            wait_valid[j] = 1'b1;
            wait_group[j] = 1'b1;
            wait_pos[j]   = r2_sq_pos[k];
          end
          older_stores++;
        end
      end
      if (older_stores > 0) begin
        ev_group_wait++;
        if (older_stores > 1) ev_group_two_stores++;
      end else if (m_lfst_valid[m_r2_set[j]]) begin
        if (store_older(m_mode, alloc.thread, m_lfst_pos[m_r2_set[j]], r2_sq_pos[j])) begin
          wait_valid[j] = 1'b1;
          wait_pos[j]   = m_lfst_pos[m_r2_set[j]];
          ev_lfst_wait++;
          if (st_issue.valid && st_issue.thread == alloc.thread &&
              (st_issue.sq_idx & 'h3f) == (wait_pos[j] & 'h3f))
            ev_issue_in_r2++;
        end else begin
          ev_stale_rejected++;
        end
      end
      if (alloc.is_load[j]) begin
        for (int k = j + 1; k < GroupWidth; k++) begin
          if (store_member[k] && m_r2_set[k] == m_r2_set[j]) ev_load_before_store++;
        end
      end
      if (wait_valid[j]) ev_wait_mode[$clog2(mode_threads(m_mode))]++;
    end
    // Lanes in order, so the youngest store of a set is written last
    for (int j = 0; j < GroupWidth; j++) begin
      if (store_member[j]) begin
        lfst_written[m_r2_set[j]] = 1'b1;
        lfst_new_pos[m_r2_set[j]] = r2_sq_pos[j];
      end
    end

    // R1 read of the table as it stands
    sel = -1;
    for (int t = 0; t < Threads; t++) if (r1_select[t]) sel = t;
    for (int j = 0; j < GroupWidth; j++) begin
      next_r2_valid[j] = 1'b0;
      next_r2_set[j]   = 0;
      if (sel >= 0) begin
        int index;
        index = ssit_index(m_mode, sel, r1_pc[sel][j]);
        next_r2_valid[j] = m_ssit_valid[index];
        next_r2_set[j] = m_ssit_set[index];
      end
    end

    // Training: held requests, the T2 rule, then T1 and T0
    for (int t = 0; t < Threads; t++) begin
      accept[t]  = train.valid && train.thread == t && enabled[t];
      dropped[t] = 1'b0;
    end
    take = -1;
    for (int step = 0; step < Threads; step++) begin
      int t;
      t = (m_rotate + step) % Threads;
      if (take < 0 && !m_t1_valid && m_held[t] && enabled[t]) take = t;
    end

    write = m_t2_valid && enabled[m_t2_thread];
    write_set = 0;
    if (write) begin
      if (!m_t2_entry_valid[0] && !m_t2_entry_valid[1]) begin
        write_set = m_t2_thread * set_part(m_mode) + m_next_id[m_t2_thread];
        ev_new++;
        if (m_next_id[m_t2_thread] == set_part(m_mode) - 1) ev_wrap++;
      end else if (m_t2_entry_valid[0] && m_t2_entry_valid[1]) begin
        write_set = m_t2_entry_set[0] < m_t2_entry_set[1] ? m_t2_entry_set[0] : m_t2_entry_set[1];
        if (m_t2_entry_set[0] != m_t2_entry_set[1]) ev_merge++;
        else ev_same_set++;
      end else begin
        write_set = m_t2_entry_valid[0] ? m_t2_entry_set[0] : m_t2_entry_set[1];
        ev_join++;
      end
      if (m_t2_index[0] == m_t2_index[1]) ev_one_entry++;
      if (m_interval_clear) ev_write_over_interval++;
    end

    if (take >= 0) begin
      t0_index[0] = ssit_index(m_mode, take, m_held_load_pc[take]);
      t0_index[1] = ssit_index(m_mode, take, m_held_store_pc[take]);
      if (write && (t0_index[0] == m_t2_index[0] || t0_index[0] == m_t2_index[1]))
        ev_read_after_write++;
    end
    t1_live = m_t1_valid && enabled[m_t1_thread];

    for (int t = 0; t < Threads; t++) begin
      if (accept[t] && m_held[t] && take != t) begin
        dropped[t] = 1'b1;
        ev_drop++;
      end
    end

    // Counters from the D group
    for (int j = 0; j < GroupWidth; j++) begin
      if (m_d_valid[j] && d_wait_kept[j]) begin
        if (m_d_load[j]) m_cnt_load[m_d_thread]++;
        else m_cnt_store[m_d_thread]++;
      end
    end
    for (int t = 0; t < Threads; t++) if (dropped[t]) m_cnt_drop[t]++;

    // Table updates: clears, then writes, in the specification's order
    for (int i = 0; i < SsitSize; i++) begin
      int owner;
      owner = i / ssit_part(m_mode);
      if (!enabled[owner]) begin
        if (m_ssit_valid[i]) begin
          if (mode_change) ev_mode_clear++;
          else ev_disable_clear++;
        end
        m_ssit_valid[i] = 1'b0;
      end else if (write && (m_t2_index[0] == i || m_t2_index[1] == i)) begin
        m_ssit_valid[i] = 1'b1;
        m_ssit_set[i]   = write_set;
      end else if (m_interval_clear) begin
        if (m_ssit_valid[i]) ev_interval_clear++;
        m_ssit_valid[i] = 1'b0;
      end
    end

    for (int e = 0; e < Sets; e++) begin
      int owner;
      owner = e / set_part(m_mode);
      if (!enabled[owner] || flushed[owner]) begin
        if (m_lfst_valid[e] && flushed[owner] && enabled[owner]) ev_flush_clear++;
        m_lfst_valid[e] = 1'b0;
      end else if (lfst_written[e]) begin
        m_lfst_valid[e] = 1'b1;
        m_lfst_pos[e]   = lfst_new_pos[e];
      end else if (m_lfst_valid[e] && st_issue.valid && st_issue.thread == owner &&
                   (m_lfst_pos[e] & 'h3f) == (st_issue.sq_idx & 'h3f)) begin
        m_lfst_valid[e] = 1'b0;
        ev_issue_clear++;
      end
    end

    // T1 takes both entries as they stand after this cycle's updates
    if (t1_live) begin
      for (int p = 0; p < 2; p++) begin
        t1_valid[p] = m_ssit_valid[m_t1_index[p]];
        t1_set[p]   = m_ssit_set[m_t1_index[p]];
      end
    end

    // Pipeline registers
    if (write && !m_t2_entry_valid[0] && !m_t2_entry_valid[1]) begin
      m_next_id[m_t2_thread] = (m_next_id[m_t2_thread] + 1) % set_part(m_mode);
    end
    for (int t = 0; t < Threads; t++) if (!enabled[t]) m_next_id[t] = 0;

    m_t2_valid = t1_live;
    if (t1_live) begin
      m_t2_thread = m_t1_thread;
      for (int p = 0; p < 2; p++) begin
        m_t2_index[p] = m_t1_index[p];
        m_t2_entry_valid[p] = t1_valid[p];
        m_t2_entry_set[p] = t1_set[p];
      end
    end
    m_t1_valid = take >= 0;
    if (take >= 0) begin
      m_t1_thread = take;
      for (int p = 0; p < 2; p++) m_t1_index[p] = t0_index[p];
      m_rotate = (take + 1) % Threads;
    end
    for (int t = 0; t < Threads; t++) begin
      if (!enabled[t]) m_held[t] = 1'b0;
      else if (accept[t] && !dropped[t]) begin
        m_held[t] = 1'b1;
        m_held_load_pc[t] = train.load_pc;
        m_held_store_pc[t] = train.store_pc;
      end else if (take == t) m_held[t] = 1'b0;
    end

    for (int j = 0; j < GroupWidth; j++) begin
      m_d_valid[j] = wait_valid[j];
      m_d_group[j] = wait_group[j];
      m_d_pos[j] = wait_pos[j];
      m_d_load[j] = alloc.is_load[j];
      m_r2_valid[j] = next_r2_valid[j];
      m_r2_set[j] = next_r2_set[j];
    end
    m_d_thread = alloc.thread;

    m_interval_clear = legal_interval(ctrl.interval) && ctrl.interval != 0 &&
        (m_cycle & ((1 << ctrl.interval) - 1)) == (1 << ctrl.interval) - 1;
    m_cycle++;
    m_mode = live.smt_mode;
  endtask

  always @(posedge clk) begin
    if (!rst_ni) model_reset();
    else model_step();
  end

  // Checks against the model, after each edge

  int errors;
  int checked_waits;

  task automatic check(string what, longint seen, longint expected);
    if (seen != expected) begin
      errors++;
      if (errors <= 20)
        $display("ERROR %0t %s: seen %0d expected %0d", $time, what, seen, expected);
    end
  endtask

  task automatic require(int count, string what);
    if (count == 0) begin
      errors++;
      $display("ERROR no %s", what);
    end
  endtask

  task automatic check_state();
    for (int j = 0; j < GroupWidth; j++) begin
      check($sformatf("wait valid lane %0d", j), d_wait[j].valid, m_d_valid[j]);
      if (m_d_valid[j]) begin
        check($sformatf("wait group lane %0d", j), d_wait[j].group, m_d_group[j]);
        check($sformatf("wait position lane %0d", j), d_wait[j].sq_idx, m_d_pos[j]);
        checked_waits++;
      end
    end
    for (int t = 0; t < Threads; t++) begin
      check($sformatf("load waits of thread %0d", t), cnt_load_wait[t], m_cnt_load[t]);
      check($sformatf("store waits of thread %0d", t), cnt_store_wait[t], m_cnt_store[t]);
      check($sformatf("dropped trainings of thread %0d", t), cnt_train_drop[t], m_cnt_drop[t]);
    end
    for (int i = 0; i < SsitSize; i++) begin
      check($sformatf("SSIT %0d valid", i), u_dut.ssit_valid_q[i], m_ssit_valid[i]);
      if (m_ssit_valid[i]) check($sformatf("SSIT %0d set", i), u_dut.ssit_set_q[i], m_ssit_set[i]);
    end
    for (int e = 0; e < Sets; e++) begin
      check($sformatf("LFST %0d valid", e), u_dut.lfst_valid_q[e], m_lfst_valid[e]);
      if (m_lfst_valid[e])
        check($sformatf("LFST %0d position", e), u_dut.lfst_pos_q[e], m_lfst_pos[e]);
    end
  endtask

  // Stimulus: SQ bookkeeping per thread, as rename and the SQ would keep it

  typedef struct {
    int pos;
    int r2_cycle;
    bit issued;
  } store_t;

  store_t sq[Threads][$];
  int sq_tail[Threads];
  int unsigned cycle;
  int load_pool[Threads][PoolSize];
  int store_pool[Threads][PoolSize];

  // R1 group waiting for R2
  bit r1_valid;
  int r1_thread;
  bit r1_load[GroupWidth];
  bit r1_store[GroupWidth];
  bit r1_used[GroupWidth];
  int r1_pos[GroupWidth];
  // Group now in R2
  bit r2_valid;
  int r2_thread;

  // Knobs of the phase
  int take_percent;
  int train_percent;
  int burst_percent;
  int flush_percent;
  int issue_percent;
  int toggle_percent;

  function automatic int next_pos(smt_mode_e mode, int thread, int pos);
    int entry;
    int lap;
    entry = pos & 'h3f;
    lap   = (pos >> SqIdxW) & 1;
    entry++;
    if (entry == (thread + 1) * sq_part(mode)) begin
      entry = thread * sq_part(mode);
      lap ^= 1;
    end
    return (lap << SqIdxW) | entry;
  endfunction

  task automatic sq_reset(smt_mode_e mode);
    for (int t = 0; t < Threads; t++) begin
      sq[t].delete();
      sq_tail[t] = t * sq_part(mode);
    end
  endtask

  // Kill the youngest stores of a thread, down to and including index from
  task automatic sq_kill_from(int thread, int from);
    if (from >= sq[thread].size()) return;
    sq_tail[thread] = sq[thread][from].pos;
    while (sq[thread].size() > from) void'(sq[thread].pop_back());
  endtask

  task automatic drive_idle();
    r1_select = '0;
    r1_pc = '0;
    alloc = '0;
    r2_sq_pos = '0;
    st_issue = '0;
    flush = '0;
    train = '0;
    d_wait_kept = '0;
  endtask

  // One cycle of inputs, driven after the falling edge
  task automatic drive_cycle();
    smt_mode_e mode;
    int flush_thread;
    bit r2_killed;
    bit d_killed;
    int candidates[$];
    bit near_clear;
    bit train_now;

    mode = live.smt_mode;
    drive_idle();
    cycle++;

    // Flush, which kills the R2 group of its thread
    flush_thread = -1;
    r2_killed = 1'b0;
    d_killed = 1'b0;
    if ($urandom_range(999) < flush_percent) begin
      flush_thread = $urandom_range(mode_threads(mode) - 1);
      flush[0].valid = 1'b1;
      flush[0].thread = thread_t'(flush_thread);
      if ($urandom_range(1)) begin
        flush[0].kind = FLUSH_THREAD;
        sq_kill_from(flush_thread, 0);
      end else begin
        int first;
        flush[0].kind = FLUSH_BRANCH;
        first = sq[flush_thread].size() - $urandom_range(3);
        if (r1_valid && r1_thread == flush_thread) begin
          for (int j = 0; j < GroupWidth; j++) begin
            if (r1_store[j] && r1_used[j]) begin
              first = sq[flush_thread].size() - 1;
              while (first > 0 && sq[flush_thread][first].pos != r1_pos[j]) first--;
              break;
            end
          end
        end
        if (first < 0) first = 0;
        sq_kill_from(flush_thread, first);
      end
      r2_killed = r1_valid && r1_thread == flush_thread;
      d_killed  = r2_valid && r2_thread == flush_thread;
    end

    // R2: the group selected in the last cycle
    if (r1_valid) begin
      alloc.valid  = !r2_killed;
      alloc.thread = thread_t'(r1_thread);
      for (int j = 0; j < GroupWidth; j++) begin
        alloc.uop_taken[j] = r1_used[j];
        alloc.uop_valid[j] = r1_used[j] && !r2_killed;
        alloc.is_load[j] = r1_used[j] && r1_load[j];
        alloc.is_store[j] = r1_used[j] && r1_store[j];
        r2_sq_pos[j] = sq_idx_t'(r1_pos[j]);
      end
      for (int j = 0; j < GroupWidth; j++) begin
        if (r1_used[j] && r1_store[j] && !r2_killed) begin
          for (int s = 0; s < sq[r1_thread].size(); s++) begin
            if (sq[r1_thread][s].pos == r1_pos[j]) sq[r1_thread][s].r2_cycle = cycle;
          end
        end
      end
    end

    // D: the stage keeps a wait on a store of the group, and another wait
    // unless its store has issued
    for (int j = 0; j < GroupWidth; j++) begin
      d_wait_kept[j] = m_d_valid[j] && !d_killed && (m_d_group[j] || $urandom_range(9) < 8);
    end
    r2_valid  = r1_valid && !r2_killed;
    r2_thread = r1_thread;

    // Store issue, at the earliest two cycles after R2
    if ($urandom_range(99) < issue_percent) begin
      for (int t = 0; t < mode_threads(mode); t++) begin
        for (int s = 0; s < sq[t].size(); s++) begin
          if (!sq[t][s].issued && sq[t][s].r2_cycle > 0 && sq[t][s].r2_cycle + 2 <= cycle)
            candidates.push_back(t * 1000 + s);
        end
      end
      if (candidates.size() > 0) begin
        int pick;
        int t;
        int s;
        pick = candidates[$urandom_range(candidates.size()-1)];
        t = pick / 1000;
        s = pick % 1000;
        sq[t][s].issued = 1'b1;
        st_issue.valid = 1'b1;
        st_issue.thread = thread_t'(t);
        st_issue.sq_idx = sq_idx_t'(sq[t][s].pos & 'h3f);
      end
    end

    // Commit from the head once issued
    for (int t = 0; t < mode_threads(mode); t++) begin
      if (sq[t].size() > 0 && sq[t][0].issued && $urandom_range(3) != 0) void'(sq[t].pop_front());
    end

    // R1: select a thread and give its group SQ positions now
    r1_valid = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      for (int j = 0; j < GroupWidth; j++) begin
        r1_pc[t][j] = pc_t'($urandom_range(1) ? load_pool[t][$urandom_range(PoolSize-1)] :
                            store_pool[t][$urandom_range(PoolSize-1)]);
      end
    end
    if ($urandom_range(99) < take_percent) begin
      int thread;
      int count;
      int pos;
      thread = $urandom_range(mode_threads(mode) - 1);
      if (thread != flush_thread) begin
        r1_valid = 1'b1;
        r1_thread = thread;
        r1_select[thread] = 1'b1;
        count = $urandom_range(1, GroupWidth);
        pos = sq_tail[thread];
        for (int j = 0; j < GroupWidth; j++) begin
          int kind;
          kind = $urandom_range(9);
          r1_used[j] = j < count;
          r1_store[j] = r1_used[j] && kind < 4 && sq[thread].size() < sq_part(mode);
          r1_load[j] = r1_used[j] && !r1_store[j] && kind < 8;
          r1_pos[j] = pos;
          if (r1_load[j]) r1_pc[thread][j] = pc_t'(load_pool[thread][$urandom_range(PoolSize-1)]);
          if (r1_store[j]) begin
            r1_pc[thread][j] = pc_t'(store_pool[thread][$urandom_range(PoolSize-1)]);
            sq[thread].push_back('{pos: pos, r2_cycle: 0, issued: 1'b0});
            pos = next_pos(mode, thread, pos);
          end
        end
        sq_tail[thread] = pos;
      end
    end

    // Training, in bursts at times and often just ahead of an interval clear
    near_clear = ctrl.interval != 0 &&
        (m_cycle & ((1 << ctrl.interval) - 1)) + 8 >= (1 << ctrl.interval) - 1;
    train_now = $urandom_range(999) < train_percent;
    if ($urandom_range(99) < burst_percent) train_now = 1'b1;
    if (near_clear && $urandom_range(1) == 0) train_now = 1'b1;
    if (train_now) begin
      int thread;
      thread = $urandom_range(mode_threads(mode) - 1);
      train.valid = 1'b1;
      train.thread = thread_t'(thread);
      train.load_pc = pc_t'(load_pool[thread][$urandom_range(PoolSize-1)]);
      train.store_pc = pc_t'(store_pool[thread][$urandom_range(PoolSize-1)]);
      // PCs from outside the pools make new sets, so the id pointer wraps
      if ($urandom_range(4) == 0) begin
        train.load_pc  = pc_t'($urandom_range(16'hffff));
        train.store_pc = pc_t'($urandom_range(16'hffff));
      end
      // Both PCs on one entry
      if ($urandom_range(15) == 0) train.store_pc = train.load_pc;
    end

    // Rare enable toggles
    if ($urandom_range(9999) < toggle_percent) begin
      int thread;
      thread = $urandom_range(Threads - 1);
      ctrl.enable[thread] = !ctrl.enable[thread];
    end
  endtask

  // PC pools. Threads 0 and 1 share their pools, so the same PCs must train
  // apart in their own partitions.
  task automatic make_pools();
    for (int t = 0; t < Threads; t++) begin
      for (int p = 0; p < PoolSize; p++) begin
        if (t == 1) begin
          load_pool[t][p]  = load_pool[0][p];
          store_pool[t][p] = store_pool[0][p];
        end else begin
          load_pool[t][p]  = $urandom_range(16'hffff);
          store_pool[t][p] = $urandom_range(16'hffff);
        end
      end
    end
  endtask

  // Partition check: the same PC in threads 0 and 1 lands in different
  // entries, each in its own thread's range
  task automatic check_cross_thread();
    smt_mode_e mode;
    mode = live.smt_mode;
    if (mode_threads(mode) < 2) return;
    for (int p = 0; p < PoolSize; p++) begin
      int index0;
      int index1;
      index0 = ssit_index(mode, 0, load_pool[0][p]);
      index1 = ssit_index(mode, 1, load_pool[1][p]);
      if (m_ssit_valid[index0] && m_ssit_valid[index1]) begin
        ev_cross_thread_pc++;
        check("set of thread 0 in its range", m_ssit_set[index0] / set_part(mode), 0);
        check("set of thread 1 in its range", m_ssit_set[index1] / set_part(mode), 1);
      end
    end
  endtask

  // Phases: mode, cycles, interval and knobs

  typedef struct {
    smt_mode_e mode;
    int cycles;
    int interval;
    int burst;
    int toggle;
    bit reset_before;
  } phase_t;

  phase_t phases[Phases];

  task automatic run_phase(phase_t phase);
    // A mode change: the threads drain and stop, then the mode moves
    if (live.smt_mode != phase.mode) begin
      drive_idle();
      r1_valid = 1'b0;
      r2_valid = 1'b0;
      for (int idle = 0; idle < 3; idle++) begin
        @(negedge clk);
        check_state();
        drive_idle();
        d_wait_kept = '0;
        for (int j = 0; j < GroupWidth; j++) d_wait_kept[j] = m_d_valid[j];
      end
      live.smt_mode = phase.mode;
      live.active   = nh_active_mask(phase.mode);
      sq_reset(phase.mode);
    end
    ctrl.interval = mdp_interval_t'(phase.interval);
    ctrl.enable = '1;
    burst_percent = phase.burst;
    toggle_percent = phase.toggle;
    for (int c = 0; c < phase.cycles; c++) begin
      @(negedge clk);
      check_state();
      check_cross_thread();
      drive_cycle();
    end
  endtask

  initial begin
    int seed;
    string name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checked_waits = 0;
    cycle = 0;

    phases[0] = '{
        mode: SMT1,
        cycles: 3000,
        interval: 0,
        burst: 0,
        toggle: 0,
        reset_before: 0
    };
    phases[1] = '{
        mode: SMT4,
        cycles: 4000,
        interval: 8,
        burst: 0,
        toggle: 20,
        reset_before: 0
    };
    phases[2] = '{
        mode: SMT2,
        cycles: 3000,
        interval: 9,
        burst: 0,
        toggle: 20,
        reset_before: 1
    };
    phases[3] = '{
        mode: SMT4,
        cycles: 2000,
        interval: 0,
        burst: 60,
        toggle: 0,
        reset_before: 0
    };
    phases[4] = '{
        mode: SMT2,
        cycles: 2000,
        interval: 10,
        burst: 5,
        toggle: 30,
        reset_before: 1
    };
    phases[5] = '{
        mode: SMT1,
        cycles: 3000,
        interval: 8,
        burst: 20,
        toggle: 0,
        reset_before: 0
    };

    take_percent = 85;
    train_percent = 20;
    flush_percent = 15;
    issue_percent = 70;

    live = '0;
    live.smt_mode = SMT1;
    live.active = nh_active_mask(SMT1);
    ctrl = '0;
    ctrl.enable = '1;
    make_pools();
    sq_reset(SMT1);
    drive_idle();
    r1_valid = 1'b0;
    r2_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int p = 0; p < Phases; p++) begin
      // A reset in mid-traffic, then traffic from the first cycle after it
      if (phases[p].reset_before) begin
        @(negedge clk);
        rst_ni = 1'b0;
        live.smt_mode = SMT1;
        live.active = nh_active_mask(SMT1);
        ctrl.enable = '1;
        drive_idle();
        r1_valid = 1'b0;
        r2_valid = 1'b0;
        sq_reset(SMT1);
        repeat (2) @(negedge clk);
        rst_ni = 1'b1;
        drive_cycle();
      end
      run_phase(phases[p]);
    end

    @(negedge clk);
    check_state();

    // Every case the test is meant to show must have happened
    require(ev_new, "new store set");
    require(ev_join, "join");
    require(ev_merge, "merge");
    require(ev_wrap, "round-robin wrap");
    require(ev_group_wait, "wait from the group");
    require(ev_group_two_stores, "group with two older stores of a set");
    require(ev_load_before_store, "load before a store of its set");
    require(ev_lfst_wait, "wait from the LFST");
    require(ev_stale_rejected, "LFST pointer rejected by age");
    require(ev_issue_clear, "LFST clear by a store issue");
    require(ev_flush_clear, "LFST clear by a thread flush");
    require(ev_disable_clear, "clear by a disable");
    require(ev_interval_clear, "interval clear");
    require(ev_mode_clear, "clear by a mode change");
    require(ev_drop, "dropped training");
    require(ev_issue_in_r2, "store issue in the R2 cycle of its waiter");
    require(ev_cross_thread_pc, "PC trained in two threads");
    require(ev_same_set, "training with both entries in one set");
    require(ev_one_entry, "training with both PCs on one entry");
    require(ev_write_over_interval, "training write in an interval clear cycle");
    require(ev_read_after_write, "training read of the entry written in its T0 cycle");
    require(ev_reset_clear, "clear by a reset");
    require(checked_waits, "wait checked");
    for (int m = 0; m < 3; m++) require(ev_wait_mode[m], $sformatf("wait in SMT%0d", 1 << m));

    $display("new %0d join %0d merge %0d wrap %0d group %0d (two stores %0d) load-before-store %0d",
             ev_new, ev_join, ev_merge, ev_wrap, ev_group_wait, ev_group_two_stores,
             ev_load_before_store);
    $display("lfst %0d stale %0d issue-clear %0d flush-clear %0d disable %0d interval %0d mode %0d",
             ev_lfst_wait, ev_stale_rejected, ev_issue_clear, ev_flush_clear, ev_disable_clear,
             ev_interval_clear, ev_mode_clear);
    $display("issue in R2 %0d, same PC in two threads %0d", ev_issue_in_r2, ev_cross_thread_pc);
    $display("same set %0d one entry %0d write over interval %0d read after write %0d reset %0d",
             ev_same_set, ev_one_entry, ev_write_over_interval, ev_read_after_write,
             ev_reset_clear);
    $display("drops %0d waits SMT1 %0d SMT2 %0d SMT4 %0d, %0d waits checked", ev_drop,
             ev_wait_mode[0], ev_wait_mode[1], ev_wait_mode[2], checked_waits);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #2000000;
    $display("FAIL watchdog");
    $finish;
  end

endmodule
