// Directed test of the register block and reconfiguration controller
module tb_reconfig;
  import nh_pkg::*;

  localparam nh_cfg_t Cfg = NhCfgFull;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned RebuildCycles = 40;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk = !clk;

  logic psel;
  logic penable;
  logic pwrite;
  apb_addr_t paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  nh_regcfg_t shadow;
  logic cfg_commit;
  nh_live_t live;
  logic busy;
  logic done;
  logic [Threads-1:0] thread_stop;
  logic [Threads-1:0] quiesce_flush;
  logic [Threads-1:0] sb_release;
  logic [Threads-1:0] restart;
  logic repartition;
  nh_rebuild_t rebuild;
  logic rebuild_done;
  logic [Threads-1:0] rob_empty;
  logic [Threads-1:0] rob_store_pending;
  nh_commit_t [CommitWidth-1:0] commit;
  nh_commit_t [CommitWidth-1:0] regs_commit;
  logic [Threads-1:0] sb_drained;
  logic [Threads-1:0] sb_empty;
  logic [Threads-1:0][GroupCntW-1:0] commit_count;
  logic [Threads-1:0] sb_stall;
  mdp_cnt_t [Threads-1:0] cnt_load_wait;
  mdp_cnt_t [Threads-1:0] cnt_store_wait;
  mdp_cnt_t [Threads-1:0] cnt_train_drop;

  nh_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .shadow_o        (shadow),
      .commit_o        (cfg_commit),
      .busy_i          (busy),
      .done_i          (done),
      .live_i          (live),
      .commit_i        (regs_commit),
      .commit_count_i  (commit_count),
      .sb_stall_i      (sb_stall),
      .cnt_load_wait_i (cnt_load_wait),
      .cnt_store_wait_i(cnt_store_wait),
      .cnt_train_drop_i(cnt_train_drop)
  );

  nh_reconfig #(
      .Cfg(Cfg)
  ) u_reconfig (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .shadow_i           (shadow),
      .cfg_commit_i       (cfg_commit),
      .live_o             (live),
      .busy_o             (busy),
      .done_o             (done),
      .thread_stop_o      (thread_stop),
      .quiesce_flush_o    (quiesce_flush),
      .sb_release_o       (sb_release),
      .restart_o          (restart),
      .repartition_o      (repartition),
      .rebuild_o          (rebuild),
      .rebuild_done_i     (rebuild_done),
      .rob_empty_i        (rob_empty),
      .rob_store_pending_i(rob_store_pending),
      .commit_i           (commit),
      .sb_drained_i       (sb_drained),
      .sb_empty_i         (sb_empty),
      .lq_empty_i         (rob_empty),
      .sq_empty_i         (rob_empty)
  );

  // Thread model: a running thread keeps a few uops and stores in flight.
  // Committed stores sit in the SB, perform after a delay and stay retained
  // until released. As in the SB, a store counts against drained only from
  // the cycle after it enters. A quiesce flush request stops the thread's
  // commit, except for an AMO at the head, which commits first.
  localparam int HeldDue = 32'h7fff_ffff;
  int rob_uops[Threads];
  int rob_stores[Threads];
  int sb_pending[Threads][$];
  int sb_fresh[Threads];
  bit head_atomic[Threads];
  longint last_store[Threads];
  int quiesce_flushes[Threads];

  // Directed threads take no random fill or commit, only these requests
  bit directed[Threads];
  bit store_now[Threads];
  bit atomic_now[Threads];
  bit release_held[Threads];
  int sb_retained[Threads];
  int rebuild_timer;
  longint cycle;
  int errors;
  int restarts[Threads];
  int repartitions;
  int rebuilds;
  bit ever_stopped[Threads];
  longint last_perform;
  longint commit_total[Threads];

  // Counter phase: random steps on every thread, summed at the clock edge
  // the counters see them
  bit counter_phase;
  logic [31:0] commit_sum[Threads];
  logic [31:0] stall_sum[Threads];
  logic [31:0] commit_seen[Threads];
  logic [31:0] stall_seen[Threads];
  logic [31:0] move_sum[Threads];
  logic [31:0] move_seen[Threads];
  mdp_cnt_t [Threads-1:0] load_wait_seen;
  mdp_cnt_t [Threads-1:0] store_wait_seen;
  mdp_cnt_t [Threads-1:0] train_drop_seen;

  always @(posedge clk) begin
    if (rst_ni) begin
      for (int t = 0; t < Threads; t++) begin
        commit_sum[t] += 32'(commit_count[t]);
        stall_sum[t] += 32'(sb_stall[t]);
      end
      for (int s = 0; s < CommitWidth; s++) begin
        if (regs_commit[s].valid && regs_commit[s].move) move_sum[regs_commit[s].thread]++;
      end
    end
  end

  function automatic void fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      rob_empty[t] = rob_uops[t] == 0;
      rob_store_pending[t] = rob_stores[t] != 0 || head_atomic[t];
      sb_drained[t] = sb_pending[t].size() == sb_fresh[t];
      sb_empty[t] = sb_pending[t].size() == 0 && sb_retained[t] == 0;
    end
  end

  always @(negedge clk) begin
    if (rst_ni) begin
      cycle++;
      commit = '0;
      commit_count = '0;
      sb_stall = '0;
      rebuild_done = 1'b0;
      for (int t = 0; t < Threads; t++) begin
        bit flushing;
        if (thread_stop[t]) ever_stopped[t] = 1'b1;
        if (restart[t]) restarts[t]++;
        sb_fresh[t] = 0;

        // The flush rule of the specification, checked against the commits
        // made here. With a store left in the ROB, no store commits in the 16
        // cycles before the flush and every SB entry has performed. Any flush
        // comes after the four settle cycles that follow a store commit.
        flushing = quiesce_flush[t] && !head_atomic[t] && rob_uops[t] > 0;
        if (flushing) begin
          quiesce_flushes[t]++;
          if (cycle - last_store[t] <= 4)
            fail($sformatf(
                 "thread %0d flushed %0d cycles after a store commit", t, cycle - last_store[t]));
          if (rob_stores[t] > 0 && cycle - last_store[t] <= 16)
            fail($sformatf(
                 "thread %0d flushed with a store left %0d cycles after a store commit",
                 t,
                 cycle - last_store[t]
                 ));
          if (rob_stores[t] > 0 && sb_pending[t].size() != 0)
            fail($sformatf(
                 "thread %0d flushed with a store left and %0d SB entries unperformed",
                 t,
                 sb_pending[t].size()
                 ));
        end

        // Fill while running
        if (!directed[t] && live.active[t] && !thread_stop[t] && rob_uops[t] < 12) begin
          rob_uops[t] += 2;
          if ($urandom_range(3) == 0) rob_stores[t]++;
        end

        // Commit one uop per cycle, a store whenever one is left
        if (directed[t]) begin
          if (atomic_now[t] && head_atomic[t]) begin
            commit[t].valid = 1'b1;
            commit[t].thread = thread_t'(t);
            commit[t].op = OP_AMO;
            head_atomic[t] = 1'b0;
            last_store[t] = cycle;
            rob_uops[t]--;
            commit_count[t] = 1;
            commit_total[t]++;
          end else if (store_now[t] && !quiesce_flush[t] && !head_atomic[t] && rob_stores[t] > 0)
          begin
            commit[t].valid = 1'b1;
            commit[t].thread = thread_t'(t);
            commit[t].op = OP_STORE;
            commit[t].is_store = 1'b1;
            rob_stores[t]--;
            sb_pending[t].push_back(int'(cycle) + 5);
            sb_fresh[t]++;
            last_store[t] = cycle;
            rob_uops[t]--;
            commit_count[t] = 1;
            commit_total[t]++;
          end
          if (release_held[t]) begin
            for (int k = sb_pending[t].size() - 1; k >= 0; k--) begin
              if (sb_pending[t][k] == HeldDue) begin
                sb_pending[t].delete(k);
                sb_retained[t]++;
                last_perform = cycle;
              end
            end
          end
          store_now[t] = 1'b0;
          atomic_now[t] = 1'b0;
          release_held[t] = 1'b0;
        end else if (rob_uops[t] > 0 && !quiesce_flush[t] && $urandom_range(1) == 0) begin
          commit[t].valid = 1'b1;
          commit[t].thread = thread_t'(t);
          commit[t].op = OP_ALU;
          if (rob_stores[t] > 0 && rob_stores[t] >= rob_uops[t] / 2) begin
            commit[t].op = OP_STORE;
            commit[t].is_store = 1'b1;
            rob_stores[t]--;
            sb_pending[t].push_back(int'(cycle) + $urandom_range(150, 10));
            sb_fresh[t]++;
            last_store[t] = cycle;
          end
          rob_uops[t]--;
          commit_count[t] = 1;
          commit_total[t]++;
        end
        if (counter_phase) begin
          commit_count[t] = GroupCntW'($urandom_range(CommitWidth));
          sb_stall[t] = 1'($urandom_range(1));
          cnt_load_wait[t] = $urandom();
          cnt_store_wait[t] = $urandom();
          cnt_train_drop[t] = $urandom();
        end
        if (flushing) begin
          rob_uops[t]   = 0;
          rob_stores[t] = 0;
        end

        // Stores perform, then stay retained until released
        foreach (sb_pending[t][k]) begin
          if (sb_pending[t][k] <= cycle) begin
            sb_pending[t].delete(k);
            sb_retained[t]++;
            last_perform = cycle;
            break;
          end
        end
        if (sb_release[t] && sb_retained[t] > 0) sb_retained[t]--;
      end

      if (rebuild.start) begin
        rebuilds++;
        rebuild_timer = RebuildCycles;
      end else if (rebuild_timer > 0) begin
        rebuild_timer--;
        if (rebuild_timer == 0) rebuild_done = 1'b1;
      end
      if (repartition) repartitions++;

      // The register block sees the controller's commits, and in the counter
      // phase random slots of any thread. A thread's moves are kept within its
      // commit count, because the block asserts that moves are among them.
      regs_commit = commit;
      if (counter_phase) begin
        int moves[Threads];
        moves = '{default: 0};
        for (int s = 0; s < CommitWidth; s++) begin
          regs_commit[s] = nh_commit_t'({$urandom(), $urandom(), $urandom(), $urandom()});
          regs_commit[s].thread = thread_t'($urandom_range(Threads - 1));
          if (regs_commit[s].valid && regs_commit[s].move) begin
            if (moves[regs_commit[s].thread] < int'(commit_count[regs_commit[s].thread]))
              moves[regs_commit[s].thread]++;
            else regs_commit[s].move = 1'b0;
          end
        end
      end
    end
  end

  // APB master
  task automatic apb(input bit write, input apb_addr_t address, input logic [31:0] data,
                     output logic [31:0] read_data, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    #1;
    read_data = prdata;
    error = pslverr;
    commit_seen = commit_sum;
    stall_seen = stall_sum;
    move_seen = move_sum;
    load_wait_seen = cnt_load_wait;
    store_wait_seen = cnt_store_wait;
    train_drop_seen = cnt_train_drop;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_ok(apb_addr_t address, logic [31:0] data);
    logic [31:0] unused_data;
    logic error;
    apb(1'b1, address, data, unused_data, error);
    if (error) fail($sformatf("write to %0h refused", address));
  endtask

  task automatic write_refused(apb_addr_t address, logic [31:0] data);
    logic [31:0] unused_data;
    logic error;
    apb(1'b1, address, data, unused_data, error);
    if (!error) fail($sformatf("write of %0h to %0h accepted", data, address));
  endtask

  task automatic read_expect(apb_addr_t address, logic [31:0] expected);
    logic [31:0] data;
    logic error;
    apb(1'b0, address, 0, data, error);
    if (error) fail($sformatf("read of %0h refused", address));
    if (data !== expected) fail($sformatf("read %0h: %0h, expected %0h", address, data, expected));
  endtask

  function automatic apb_addr_t thread_reg(int thread, apb_addr_t offset);
    return NH_THREAD_BASE + apb_addr_t'(thread) * NH_THREAD_STRIDE + offset;
  endfunction

  function automatic apb_addr_t mdp_counter(int thread, apb_addr_t offset);
    return NH_MDP_COUNTER_BASE + apb_addr_t'(thread) * NH_COUNTER_STRIDE + offset;
  endfunction

  // Wait for NH_STATUS.done by polling, as software does
  task automatic wait_done(output longint took);
    logic [31:0] status;
    logic error;
    longint start;
    start = cycle;
    do begin
      apb(1'b0, NH_STATUS, 0, status, error);
    end while (!status[StatusDoneBit] && cycle - start < 5000);
    took = cycle - start;
    if (!status[StatusDoneBit]) fail("change never finished");
    if (status[StatusBusyBit]) fail("busy with done");
  endtask

  // Partition sizes and default caps from the specification table
  task automatic check_live(smt_mode_e mode, int cap_rob[Threads], int cap_lq[Threads],
                            int cap_sb[Threads]);
    if (live.smt_mode != mode) fail($sformatf("live mode %0d, expected %0d", live.smt_mode, mode));
    if (live.active != (mode == SMT1 ? 4'b0001 : mode == SMT2 ? 4'b0011 : 4'b1111))
      fail("live active mask");
    for (int t = 0; t < Threads; t++) begin
      if (!live.active[t]) continue;
      if (int'(live.cap_rob[t]) != cap_rob[t])
        fail($sformatf("thread %0d ROB cap %0d, expected %0d", t, live.cap_rob[t], cap_rob[t]));
      if (int'(live.cap_lq[t]) != cap_lq[t])
        fail($sformatf("thread %0d LQ cap %0d, expected %0d", t, live.cap_lq[t], cap_lq[t]));
      if (int'(live.cap_sb[t]) != cap_sb[t])
        fail($sformatf("thread %0d SB cap %0d, expected %0d", t, live.cap_sb[t], cap_sb[t]));
    end
  endtask

  // A cap change of thread 1 with a store left in its ROB and the 16 quiet
  // cycles long past. With atomic clear, an SB entry that misses holds the
  // flush until a store commits in the first cycle the SB is drained. With
  // atomic set, an AMO at the head commits while the flush waits for it. The
  // commit must start the quiet cycles again, so no flush comes within 16
  // cycles of it.
  // Bound of each wait of the directed cases, far above their normal length
  localparam int WaitLimit = 2000;

  task automatic store_at_decision(bit atomic, int cap);
    longint took;
    longint commit_cycle;
    int flushes;
    int waited;
    @(negedge clk);
    #1;
    directed[1] = 1'b1;
    repeat (2) @(negedge clk);
    #1;
    rob_uops[1] = 12;
    rob_stores[1] = 4;
    head_atomic[1] = atomic;
    if (!atomic) sb_pending[1].push_back(HeldDue);
    // An AMO commits only with the SB drained
    waited = 0;
    while (atomic && sb_pending[1].size() != 0 && waited < WaitLimit) begin
      @(negedge clk);
      waited++;
    end
    if (atomic && sb_pending[1].size() != 0) fail("SB never drained for the AMO");
    flushes = quiesce_flushes[1];

    write_ok(thread_reg(1, NH_CAP_ROB_OFS), cap);
    write_ok(NH_COMMIT, 1);

    if (!atomic) begin
      repeat (40) @(negedge clk);
      waited = 0;
      while (sb_pending[1].size() != 1 && waited < WaitLimit) begin
        @(negedge clk);
        waited++;
      end
      if (sb_pending[1].size() != 1) fail("held store never left alone in the SB");
      if (quiesce_flush[1]) fail("flush with an SB entry unperformed");
      #1;
      release_held[1] = 1'b1;
      store_now[1] = 1'b1;
    end else begin
      waited = 0;
      while (!quiesce_flush[1] && waited < WaitLimit) begin
        @(negedge clk);
        waited++;
      end
      if (!quiesce_flush[1]) fail("no quiesce flush for the AMO at the head");
      repeat (3) @(negedge clk);
      #1;
      atomic_now[1] = 1'b1;
    end
    @(negedge clk);
    #1;
    commit_cycle = cycle;
    if (last_store[1] != commit_cycle) fail("directed store or AMO did not commit");
    wait_done(took);
    if (quiesce_flushes[1] != flushes + 1) fail("thread 1 not flushed exactly once");
    if (cycle - commit_cycle < 17) fail("change finished within 16 cycles of the store commit");
    if (live.cap_rob[1] != cap) fail("thread 1 ROB cap not applied");
    @(negedge clk);
    #1;
    directed[1] = 1'b0;
  endtask

  initial begin
    longint took;
    logic [31:0] data;
    logic error;
    int cap_rob[Threads];
    int cap_lq[Threads];
    int cap_sb[Threads];

    errors = 0;
    cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    commit = '0;
    regs_commit = '0;
    commit_count = '0;
    sb_stall = '0;
    cnt_load_wait = '0;
    cnt_store_wait = '0;
    cnt_train_drop = '0;
    rebuild_done = 1'b0;
    rebuild_timer = 0;
    repartitions = 0;
    rebuilds = 0;
    last_perform = 0;
    for (int t = 0; t < Threads; t++) begin
      rob_uops[t] = 0;
      rob_stores[t] = 0;
      sb_fresh[t] = 0;
      head_atomic[t] = 1'b0;
      last_store[t] = -1000;
      quiesce_flushes[t] = 0;
      directed[t] = 1'b0;
      store_now[t] = 1'b0;
      atomic_now[t] = 1'b0;
      release_held[t] = 1'b0;
      sb_retained[t] = 0;
      restarts[t] = 0;
      ever_stopped[t] = 1'b0;
      commit_total[t] = 0;
      commit_sum[t] = '0;
      stall_sum[t] = '0;
      move_sum[t] = '0;
    end
    counter_phase = 1'b0;

    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Reset build
    wait_done(took);
    if (rebuilds != 1 || repartitions != 1 || restarts[0] != 1 || restarts[1] != 0)
      fail("reset build pulses");
    cap_rob = '{192, 192, 192, 192};
    cap_lq  = '{64, 64, 64, 64};
    cap_sb  = '{16, 16, 16, 16};
    check_live(SMT1, cap_rob, cap_lq, cap_sb);
    read_expect(NH_SMT_MODE, 1);
    read_expect(NH_STATUS, 32'h12);

    // Refused accesses leave the shadows alone
    write_refused(NH_SMT_MODE, 3);
    write_refused(NH_SMT_MODE, 0);
    write_refused(NH_STATUS, 0);
    write_refused(thread_reg(1, NH_DRAIN_OFS), 3);
    write_refused(NH_COUNTER_BASE, 5);
    write_refused(NH_MOVE_CTRL, 32'h0000_0300);
    write_refused(NH_MDP_CTRL, 32'h0000_0701);
    write_refused(mdp_counter(0, NH_CNT_MDP_LOAD_WAIT_OFS), 1);
    write_refused(mdp_counter(Threads - 1, NH_CNT_MDP_TRAIN_DROP_OFS), 1);
    write_refused(mdp_counter(0, 12'h00C), 0);
    write_refused(thread_reg(0, 12'h018), 1);
    apb(1'b0, 12'h7FC, 0, data, error);
    if (!error) fail("read of an unmapped address accepted");
    read_expect(NH_SMT_MODE, 1);
    read_expect(thread_reg(1, NH_DRAIN_OFS), 0);
    read_expect(NH_STATUS, 32'h16);

    // SMT1 to SMT2 with clamped caps and a retained buffer
    repeat (200) @(negedge clk);
    write_ok(NH_SMT_MODE, 32'hFFFF_FF02);
    write_ok(thread_reg(1, NH_CAP_ROB_OFS), 200);
    write_ok(thread_reg(0, NH_CAP_LQ_OFS), 2);
    write_ok(thread_reg(1, NH_CAP_SB_OFS), 12);
    write_ok(thread_reg(1, NH_DRAIN_OFS), 2);
    write_ok(NH_SCHED_POLICY, 1);
    read_expect(thread_reg(1, NH_CAP_ROB_OFS), 200);
    read_expect(thread_reg(1, NH_DRAIN_OFS), 2);
    for (int t = 0; t < Threads; t++) restarts[t] = 0;
    repartitions = 0;
    write_ok(NH_COMMIT, 1);
    write_refused(NH_COMMIT, 1);
    write_ok(thread_reg(0, NH_CAP_ROB_OFS), 50);
    wait_done(took);
    if (took > 256 + 200) fail($sformatf("SMT1 to SMT2 took %0d cycles", took));
    cap_rob = '{96, 96, 0, 0};
    cap_lq  = '{4, 32, 0, 0};
    cap_sb  = '{8, 12, 0, 0};
    check_live(SMT2, cap_rob, cap_lq, cap_sb);
    if (live.drain[1] != DRAIN_REGION_RETAIN || live.sched_policy != POLICY_OCCUPANCY)
      fail("policies not applied");
    if (restarts[0] != 0 || restarts[1] != 1 || repartitions != 1) fail("SMT2 restart pulses");
    if (thread_stop != '0) fail("threads still stopped");
    // The refused second NH_COMMIT has set the error bit again
    read_expect(NH_STATUS, 32'h26);

    // A cap change stops only its own thread, with no rebuild
    repeat (200) @(negedge clk);
    for (int t = 0; t < Threads; t++) ever_stopped[t] = 1'b0;
    rebuilds = 0;
    repartitions = 0;
    write_ok(thread_reg(1, NH_CAP_ROB_OFS), 40);
    write_ok(thread_reg(0, NH_CAP_ROB_OFS), 96);
    write_ok(NH_COMMIT, 1);
    wait_done(took);
    if (ever_stopped[0] || !ever_stopped[1]) fail("cap change stopped the wrong threads");
    if (rebuilds != 0 || repartitions != 0) fail("cap change rebuilt the partitions");
    if (live.cap_rob[1] != 40) fail("thread 1 ROB cap not applied");

    // A store or AMO that commits as the flush is decided
    repeat (100) @(negedge clk);
    store_at_decision(1'b0, 48);
    repeat (100) @(negedge clk);
    store_at_decision(1'b1, 40);

    // Predictor control: reserved intervals are refused and leave the shadow
    // alone, and a change applies at NH_COMMIT without stopping a thread
    read_expect(NH_MDP_CTRL, 0);
    for (int interval = 1; interval < 32; interval++) begin
      if (interval >= 8 && interval <= 24) continue;
      write_refused(NH_MDP_CTRL, 32'(interval) << 8 | 32'h5);
    end
    read_expect(NH_MDP_CTRL, 0);
    write_ok(NH_MDP_CTRL, 32'hFFFF_E8FF);
    read_expect(NH_MDP_CTRL, 32'h0000_080F);
    write_ok(NH_MDP_CTRL, 32'h0000_1806);
    read_expect(NH_MDP_CTRL, 32'h0000_1806);
    write_ok(NH_MDP_CTRL, 32'h0000_0003);
    read_expect(NH_MDP_CTRL, 32'h0000_0003);
    write_ok(NH_MDP_CTRL, 32'h0000_1409);
    if (live.mdp != '0) fail("predictor control live before NH_COMMIT");
    for (int t = 0; t < Threads; t++) ever_stopped[t] = 1'b0;
    write_ok(NH_COMMIT, 1);
    wait_done(took);
    if (live.mdp.enable != 4'b1001 || live.mdp.interval != 5'd20)
      fail($sformatf("live predictor control %0h, expected enable 9 interval 20", live.mdp));
    if (ever_stopped.or() || rebuilds != 0 || repartitions != 0)
      fail("predictor control change stopped a thread or rebuilt");
    write_ok(NH_MDP_CTRL, 0);
    write_ok(NH_COMMIT, 1);
    wait_done(took);
    if (live.mdp != '0) fail("predictor not disabled again");

    // SMT2 to SMT4 and back to SMT1
    repeat (200) @(negedge clk);
    write_ok(NH_SMT_MODE, 4);
    write_ok(NH_COMMIT, 1);
    wait_done(took);
    cap_rob = '{48, 40, 48, 48};
    cap_lq  = '{4, 16, 16, 16};
    cap_sb  = '{4, 12, 4, 4};
    check_live(SMT4, cap_rob, cap_lq, cap_sb);
    repeat (300) @(negedge clk);
    write_ok(NH_SMT_MODE, 1);
    write_ok(NH_COMMIT, 1);
    wait_done(took);
    cap_rob = '{96, 0, 0, 0};
    cap_lq  = '{4, 0, 0, 0};
    cap_sb  = '{16, 0, 0, 0};
    check_live(SMT1, cap_rob, cap_lq, cap_sb);
    for (int t = 1; t < Threads; t++) begin
      if (sb_retained[t] != 0 || sb_pending[t].size() != 0) fail("stopped thread left SB entries");
    end

    // Event counters
    @(negedge clk);
    apb(1'b0, NH_COUNTER_BASE + NH_CNT_COMMIT_OFS, 0, data, error);
    if (error || longint'(data) > commit_total[0] || longint'(data) + 4 < commit_total[0])
      fail($sformatf("commit counter %0d, model %0d", data, commit_total[0]));

    // Every counter, exactly, under steps of 0 to 4 commits per cycle
    counter_phase = 1'b1;
    for (int round = 0; round < 200; round++) begin
      repeat ($urandom_range(40)) @(negedge clk);
      for (int t = 0; t < Threads; t++) begin
        apb(1'b0, NH_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_COMMIT_OFS, 0, data,
            error);
        if (error || data !== commit_seen[t])
          fail($sformatf("thread %0d commit counter %0h, model %0h", t, data, commit_seen[t]));
        apb(1'b0, NH_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_SB_STALL_OFS, 0,
            data, error);
        if (error || data !== stall_seen[t])
          fail($sformatf("thread %0d stall counter %0h, model %0h", t, data, stall_seen[t]));
        apb(1'b0, NH_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_MOVE_ELIM_OFS, 0,
            data, error);
        if (error || data !== move_seen[t])
          fail($sformatf("thread %0d move counter %0h, model %0h", t, data, move_seen[t]));
        apb(1'b0, mdp_counter(t, NH_CNT_MDP_LOAD_WAIT_OFS), 0, data, error);
        if (error || data !== load_wait_seen[t])
          fail($sformatf(
               "thread %0d load wait counter %0h, predictor %0h", t, data, load_wait_seen[t]));
        apb(1'b0, mdp_counter(t, NH_CNT_MDP_STORE_WAIT_OFS), 0, data, error);
        if (error || data !== store_wait_seen[t])
          fail($sformatf(
               "thread %0d store wait counter %0h, predictor %0h", t, data, store_wait_seen[t]));
        apb(1'b0, mdp_counter(t, NH_CNT_MDP_TRAIN_DROP_OFS), 0, data, error);
        if (error || data !== train_drop_seen[t])
          fail($sformatf(
               "thread %0d train drop counter %0h, predictor %0h", t, data, train_drop_seen[t]));
      end
    end
    counter_phase = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      if (move_sum[t] == 0) fail($sformatf("thread %0d committed no moves", t));
    end

    $display("tb_reconfig: %0d errors", errors);
    if (errors != 0) begin
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
