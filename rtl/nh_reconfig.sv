// Reconfiguration controller: reset-time build, quiesce, drain, repartition
//
// After reset and after every accepted NH_COMMIT we compare the requested
// configuration with the live one and quiesce only the threads it affects: a
// mode change affects every thread active before or after, a cap change only
// its own thread. Each affected thread is stopped, commits until it is quiet,
// is flushed from its ROB head, drains and releases its SB entries. A mode
// change then rebuilds the free lists, repartitions and restarts the threads.
module nh_reconfig
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  nh_regcfg_t shadow_i,
    input  logic       cfg_commit_i,
    output nh_live_t   live_o,
    output logic       busy_o,
    output logic       done_o,

    // Per-thread control of the partitioned units
    output logic        [Cfg.threads-1:0] thread_stop_o,
    output logic        [Cfg.threads-1:0] quiesce_flush_o,
    output logic        [Cfg.threads-1:0] sb_release_o,
    output logic        [Cfg.threads-1:0] restart_o,
    output logic                          repartition_o,
    output nh_rebuild_t                   rebuild_o,
    input  logic                          rebuild_done_i,

    // Quiesce status
    input logic       [Cfg.threads-1:0] rob_empty_i,
    input logic       [Cfg.threads-1:0] rob_store_pending_i,
    // Only the thread, op and store flag of each commit slot are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_commit_t [CommitWidth-1:0] commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [Cfg.threads-1:0] sb_drained_i,
    input logic       [Cfg.threads-1:0] sb_empty_i,
    input logic       [Cfg.threads-1:0] lq_empty_i,
    input logic       [Cfg.threads-1:0] sq_empty_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned MinCap = 4;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned QuietCycles = 16;
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);
  localparam logic [MaxThreads-1:0] ThreadMask = MaxThreads'((1 << Threads) - 1);

  typedef logic [QuietW-1:0] quiet_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_QUIESCE,
    ST_APPLY,
    ST_REBUILD,
    ST_REBUILD_WAIT,
    ST_REPARTITION,
    ST_FINISH
  } state_e;

  typedef enum logic [2:0] {
    Q_IDLE,
    Q_COMMIT,
    Q_FLUSH,
    Q_DRAIN,
    Q_RELEASE,
    Q_READY
  } quiesce_e;

  function automatic cap_t pick_cap(cap_t requested, cap_t default_cap, cap_t high);
    cap_t low;
    low = high < cap_t'(MinCap) ? high : cap_t'(MinCap);
    if (requested == '0) return default_cap;
    if (requested < low) return low;
    if (requested > high) return high;
    return requested;
  endfunction

  // Clamped live configuration for a set of register values
  function automatic nh_live_t live_from(nh_regcfg_t regs);
    nh_live_t live;
    int unsigned shift;
    cap_t rob_part;
    cap_t lq_part;
    cap_t sq_part;
    cap_t sched_pool;
    cap_t sb_pool;
    shift = nh_mode_shift(regs.smt_mode);
    rob_part = cap_t'(Cfg.rob_entries >> shift);
    lq_part = cap_t'(Cfg.lq_entries >> shift);
    sq_part = cap_t'(Cfg.sq_entries >> shift);
    sched_pool = cap_t'(2 * Cfg.sched_half_entries);
    sb_pool = cap_t'(Cfg.sb_entries);

    live = '0;
    live.smt_mode = regs.smt_mode;
    live.active = nh_active_mask(regs.smt_mode) & ThreadMask;
    live.sched_policy = regs.sched_policy;
    live.mdp = regs.mdp;
    live.move = regs.move;
    for (int unsigned t = 0; t < MaxThreads; t++) begin
      live.drain[t] = DRAIN_STRICT;
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      live.cap_rob[t] = pick_cap(regs.cap_rob[t], rob_part, rob_part);
      live.cap_lq[t] = pick_cap(regs.cap_lq[t], lq_part, lq_part);
      live.cap_sq[t] = pick_cap(regs.cap_sq[t], sq_part, sq_part);
      live.cap_sched[t] = pick_cap(regs.cap_sched[t], sched_pool >> shift, sched_pool);
      if (regs.cap_sb[t] == '0) live.cap_sb[t] = sb_pool >> shift;
      else if (regs.cap_sb[t] > sb_pool) live.cap_sb[t] = sb_pool;
      else live.cap_sb[t] = regs.cap_sb[t];
      live.drain[t] = regs.drain[t];
    end
    return live;
  endfunction

  function automatic nh_regcfg_t default_regs();
    nh_regcfg_t regs;
    regs = '0;
    regs.smt_mode = SMT1;
    regs.sched_policy = POLICY_ROUND_ROBIN;
    for (int unsigned t = 0; t < MaxThreads; t++) begin
      regs.drain[t] = DRAIN_STRICT;
    end
    return regs;
  endfunction

  localparam nh_live_t LiveDefault = live_from(default_regs());

  state_e state_q;
  quiesce_e [Threads-1:0] qstate_q;
  nh_live_t live_q;
  nh_live_t target_q;
  logic [Threads-1:0] affected_q;
  logic [Threads-1:0] started_q;
  logic [Threads-1:0] keep_q;
  logic [Threads-1:0] stop_q;
  logic mode_change_q;
  logic rebuild_seen_low_q;
  logic busy_q;
  logic done_q;
  quiet_t [Threads-1:0] quiet_q;
  logic [Threads-1:0] quiet_restart_q;

  // Requested change
  nh_live_t request;
  logic [Threads-1:0] active_before;
  logic [Threads-1:0] active_after;
  logic [Threads-1:0] cap_change;
  logic mode_change;
  logic [Threads-1:0] affected;

  always_comb begin
    request = live_from(shadow_i);
    active_before = live_q.active[Threads-1:0];
    active_after = request.active[Threads-1:0];
    mode_change = request.smt_mode != live_q.smt_mode;
    for (int unsigned t = 0; t < Threads; t++) begin
      cap_change[t] = request.cap_rob[t] != live_q.cap_rob[t] ||
          request.cap_lq[t] != live_q.cap_lq[t] || request.cap_sq[t] != live_q.cap_sq[t] ||
          request.cap_sched[t] != live_q.cap_sched[t] || request.cap_sb[t] != live_q.cap_sb[t];
    end
    affected = mode_change ? (active_before | active_after) : (active_before & cap_change);
  end

  // Per-thread quiesce progress
  logic [Threads-1:0] store_commit;
  logic [Threads-1:0] thread_idle;
  logic [Threads-1:0] flush_ready;
  logic all_ready;

  // An AMO or SC writes memory like a store, so its commit restarts the quiet
  // wait too. Only a flop per thread sees the commit bus, which comes late.
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      store_commit[t] = 1'b0;
      for (int unsigned c = 0; c < CommitWidth; c++) begin
        if (commit_i[c].valid && commit_i[c].thread == thread_t'(t) &&
            (commit_i[c].is_store || commit_i[c].op inside {OP_AMO, OP_SC})) begin
          store_commit[t] = 1'b1;
        end
      end
    end
  end

  // We restart the quiet count from a registered flag, so quiet_q runs one
  // below the quiet cycles while the flag is low. A store that commits in the
  // cycle of the decision raises the flag in the first Q_FLUSH cycle, which
  // holds the flush back and returns the thread to Q_COMMIT. The SB's drained
  // flag only counts that store from the same cycle.
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      thread_idle[t] = rob_empty_i[t] && lq_empty_i[t] && sq_empty_i[t];

      // Wait out the rename pipeline so the ROB holds every taken uop, then
      // flush once no store is left. A store that has not committed for
      // QuietCycles with the SB drained is flushed too, to keep the bound.
      flush_ready[t] = !quiet_restart_q[t] &&
          ((quiet_q[t] >= quiet_t'(SettleCycles - 1) && !rob_store_pending_i[t]) ||
           (quiet_q[t] >= quiet_t'(QuietCycles - 1) && sb_drained_i[t]));
    end
    all_ready = 1'b1;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (affected_q[t] && qstate_q[t] != Q_READY) all_ready = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < Threads; t++) qstate_q[t] <= Q_IDLE;
      quiet_q <= '0;
      quiet_restart_q <= '1;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        quiet_restart_q[t] <= state_q == ST_IDLE || store_commit[t];
        if (quiet_restart_q[t]) quiet_q[t] <= '0;
        else if (quiet_q[t] != quiet_t'(QuietCycles)) quiet_q[t] <= quiet_q[t] + quiet_t'(1);

        case (qstate_q[t])
          Q_IDLE: begin
            if (state_q == ST_IDLE && cfg_commit_i && affected[t]) qstate_q[t] <= Q_COMMIT;
          end
          Q_COMMIT: begin
            if (flush_ready[t]) qstate_q[t] <= thread_idle[t] ? Q_DRAIN : Q_FLUSH;
          end
          Q_FLUSH: begin
            if (thread_idle[t]) qstate_q[t] <= Q_DRAIN;
            else if (quiet_restart_q[t]) qstate_q[t] <= Q_COMMIT;
          end
          Q_DRAIN: begin
            if (sb_drained_i[t]) qstate_q[t] <= Q_RELEASE;
          end
          Q_RELEASE: begin
            if (sb_empty_i[t]) qstate_q[t] <= Q_READY;
          end
          Q_READY: begin
            if (state_q == ST_FINISH) qstate_q[t] <= Q_IDLE;
          end
          default: qstate_q[t] <= Q_IDLE;
        endcase
      end
    end
  end

  // Change sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Reset runs the build of the default configuration
      state_q <= ST_REBUILD;
      live_q <= LiveDefault;
      target_q <= LiveDefault;
      affected_q <= '0;
      started_q <= LiveDefault.active[Threads-1:0];
      keep_q <= '0;
      stop_q <= '1;
      mode_change_q <= 1'b1;
      rebuild_seen_low_q <= 1'b0;
      busy_q <= 1'b1;
      done_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (cfg_commit_i) begin
            target_q <= request;
            affected_q <= affected;
            started_q <= active_after & ~active_before;
            keep_q <= active_before & active_after;
            mode_change_q <= mode_change;
            stop_q <= stop_q | affected;
            busy_q <= 1'b1;
            done_q <= 1'b0;

            // Policies apply at once, and caps of threads left running
            live_q.sched_policy <= request.sched_policy;
            live_q.mdp <= request.mdp;
            live_q.move <= request.move;
            live_q.drain <= request.drain;
            for (int unsigned t = 0; t < Threads; t++) begin
              if (!affected[t] && !mode_change) begin
                live_q.cap_rob[t] <= request.cap_rob[t];
                live_q.cap_lq[t] <= request.cap_lq[t];
                live_q.cap_sq[t] <= request.cap_sq[t];
                live_q.cap_sched[t] <= request.cap_sched[t];
                live_q.cap_sb[t] <= request.cap_sb[t];
              end
            end
            state_q <= |affected ? ST_QUIESCE : ST_FINISH;
          end
        end
        ST_QUIESCE: begin
          // The free lists read the new partitions while start is high
          if (all_ready && mode_change_q) begin
            live_q  <= target_q;
            state_q <= ST_REBUILD;
          end else if (all_ready) begin
            state_q <= ST_APPLY;
          end
        end
        ST_APPLY: begin
          live_q  <= target_q;
          state_q <= ST_FINISH;
        end
        ST_REBUILD: begin
          rebuild_seen_low_q <= 1'b0;
          state_q <= ST_REBUILD_WAIT;
        end
        ST_REBUILD_WAIT: begin
          if (!rebuild_done_i) rebuild_seen_low_q <= 1'b1;
          if (rebuild_done_i && rebuild_seen_low_q) state_q <= ST_REPARTITION;
        end
        ST_REPARTITION: begin
          state_q <= ST_FINISH;
        end
        ST_FINISH: begin
          stop_q <= stop_q & ~(mode_change_q ? '1 : affected_q);
          affected_q <= '0;
          busy_q <= 1'b0;
          done_q <= 1'b1;
          state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Outputs
  always_comb begin
    live_o = live_q;
    busy_o = busy_q;
    done_o = done_q;
    thread_stop_o = stop_q;
    repartition_o = state_q == ST_REPARTITION;
    restart_o = (state_q == ST_REPARTITION) ? started_q : '0;
    rebuild_o = '0;
    rebuild_o.start = state_q == ST_REBUILD;
    rebuild_o.keep[Threads-1:0] = keep_q;
    for (int unsigned t = 0; t < Threads; t++) begin
      quiesce_flush_o[t] = qstate_q[t] == Q_FLUSH && !quiet_restart_q[t];
      sb_release_o[t] = qstate_q[t] == Q_RELEASE;
    end
  end

`ifndef SYNTHESIS
  // Cycles since the later of NH_COMMIT and the last affected store
  // performing, where an AMO or SC performs at its commit
  localparam int unsigned ChangeBound = 256;
  localparam int unsigned BoundW = 10;
  typedef logic [BoundW-1:0] bound_t;
  bound_t bound_q;
  logic   reset_build_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
      reset_build_q <= 1'b1;
    end else begin
      if (state_q == ST_IDLE || |(affected_q & (~sb_drained_i | store_commit))) bound_q <= '0;
      else if (bound_q != '1) bound_q <= bound_q + bound_t'(1);
      if (state_q == ST_FINISH) reset_build_q <= 1'b0;
    end
  end

  a_change_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == ST_FINISH && !reset_build_q |-> bound_q <= bound_t'(ChangeBound));

  a_no_commit_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_commit_i |-> !busy_q);

  a_mode_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_commit_i |-> shadow_i.smt_mode inside {SMT1, SMT2} ||
        (shadow_i.smt_mode == SMT4 && Threads == MaxThreads));

  a_repartition_when_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repartition_o |-> (live_o.active[Threads-1:0] & ~thread_stop_o) == '0);

  a_release_when_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |sb_release_o |-> (sb_release_o & ~sb_drained_i) == '0);

  a_flush_only_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (quiesce_flush_o & ~thread_stop_o) == '0);

  a_rebuild_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rebuild_o.start |=> !rebuild_o.start);

  a_busy_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(busy_o && done_o));

  // NH_MOVE_CTRL applies at the accepted NH_COMMIT, with no quiesce
  a_move_at_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == ST_IDLE && cfg_commit_i |=> live_q.move == $past(
      request.move
  ));

  for (genvar t = Threads; t < MaxThreads; t++) begin : g_move_enable_checks
    a_move_enable_built :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !live_q.move.enable[t]);
  end

  // Past the flush point a thread holds nothing in the ROB, LQ or SQ, whether
  // it was flushed or had drained before the flush was due
  for (genvar t = 0; t < Threads; t++) begin : g_quiesce_checks
    a_quiesced_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      qstate_q[t] inside {Q_DRAIN, Q_RELEASE, Q_READY} |-> thread_idle[t]);
  end

  // Cycles since the last store, AMO or SC commit of each thread
  localparam int unsigned SinceW = QuietW + 1;
  typedef logic [SinceW-1:0] since_t;
  since_t [Threads-1:0] since_store_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_store_q <= '1;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (store_commit[t]) since_store_q[t] <= '0;
        else if (since_store_q[t] != '1) since_store_q[t] <= since_store_q[t] + since_t'(1);
      end
    end
  end

  // A flush decided with a store in the ROB comes only after the quiet cycles
  // and the decision cycle passed without a store commit and with the SB
  // drained. Any flush waits out the settle cycles after a store commit.
  for (genvar t = 0; t < Threads; t++) begin : g_flush_checks
    a_flush_after_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        quiesce_flush_o[t]
    ) && $past(
        rob_store_pending_i[t]
    ) |-> since_store_q[t] > since_t'(QuietCycles) && sb_drained_i[t]);

    a_flush_after_settle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      quiesce_flush_o[t] |-> since_store_q[t] > since_t'(SettleCycles));

    a_no_flush_after_store :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_commit[t] |=> !quiesce_flush_o[t]);
  end
`endif

endmodule
