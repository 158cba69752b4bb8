// Formal harness of the reconfiguration controller alone: the change bound
//
// We count the cycles of a change from the later of the accepted NH_COMMIT and
// the last cycle in which a stopped thread still had an unperformed store in
// its SB, and require busy to drop before the count passes ChangeBound. The
// units around the controller are replaced by the bounds stated below, taken
// at the full size so that the proof covers the slowest rebuild.
module nh_fv_reconfig
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgProof,
    // A tighter bound than the specification's 256 cycles may be checked, so
    // that a bounded proof needs shorter traces to see a violation
    parameter int unsigned ChangeBound = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus, shaped below into what the contract allows
    input logic                         commit_req_i,
    input nh_regcfg_t                   shadow_i,
    input logic                         rebuild_done_i,
    input logic       [Cfg.threads-1:0] rob_empty_i,
    input logic       [Cfg.threads-1:0] rob_store_pending_i,
    input logic       [Cfg.threads-1:0] lq_empty_i,
    input logic       [Cfg.threads-1:0] sq_empty_i,
    input logic       [Cfg.threads-1:0] sb_drained_i,
    input logic       [Cfg.threads-1:0] sb_empty_i,
    input logic       [CommitWidth-1:0] commit_valid_i,
    input logic       [CommitWidth-1:0] commit_store_i,
    input thread_t    [CommitWidth-1:0] commit_thread_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned FlushBound = 16;
  localparam int unsigned ReleaseBound = 16;
  localparam int unsigned RebuildBound = 128;
  localparam int unsigned CountW = 9;
  localparam int unsigned EnvW = 8;

  typedef logic [CountW-1:0] count_t;
  typedef logic [EnvW-1:0] env_t;

  // Unit under test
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
  logic [Threads-1:0] lq_empty;
  logic [Threads-1:0] sq_empty;
  logic [Threads-1:0] sb_drained;
  logic [Threads-1:0] sb_empty;
  nh_commit_t [CommitWidth-1:0] commit;

  nh_reconfig #(
      .Cfg(Cfg)
  ) u_reconfig (
      .clk_i              (clk_i),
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
      .rob_store_pending_i(rob_store_pending_i),
      .commit_i           (commit),
      .sb_drained_i       (sb_drained),
      .sb_empty_i         (sb_empty),
      .lq_empty_i         (lq_empty),
      .sq_empty_i         (sq_empty)
  );

  // Environment state
  env_t [Threads-1:0] flush_wait_q;
  env_t [Threads-1:0] release_wait_q;
  env_t rebuild_wait_q;
  logic [Threads-1:0] store_taken_q;
  logic [Threads-1:0] idle_q;

  // Environment, with its bounds:
  // - NH_COMMIT is accepted only while not busy (nh_regs refuses it), with a
  //   mode that exists at two threads
  // - a store committed in cycle C enters the SB unperformed, so its thread
  //   is not drained in C+1, and an empty SB is drained
  // - a thread asked to flush for quiesce has an empty ROB, LQ and SQ within
  //   FlushBound cycles (this includes an atomic at its ROB head completing)
  // - a stopped thread that is idle stays idle, and an empty ROB commits
  //   nothing, so a released thread's SB stays drained
  // - a released thread has an empty SB within ReleaseBound cycles
  // - a rebuild drops rebuild_done for at least a cycle after its start and
  //   raises it within RebuildBound cycles
  always_comb begin
    shadow = shadow_i;
    if (!(shadow_i.smt_mode inside {SMT1, SMT2})) shadow.smt_mode = SMT2;
    for (int unsigned t = 0; t < MaxThreads; t++) begin
      if (shadow_i.drain[t] == 2'd3) shadow.drain[t] = DRAIN_STRICT;
    end
    cfg_commit = commit_req_i && !busy;

    for (int unsigned t = 0; t < Threads; t++) begin
      logic idle_forced;
      idle_forced = (quiesce_flush[t] && 32'(flush_wait_q[t]) >= FlushBound) || idle_q[t];
      rob_empty[t] = rob_empty_i[t] || idle_forced;
      lq_empty[t] = lq_empty_i[t] || idle_forced;
      sq_empty[t] = sq_empty_i[t] || idle_forced;
      sb_empty[t] = (sb_empty_i[t] || (sb_release[t] && 32'(release_wait_q[t]) >= ReleaseBound)) &&
          !store_taken_q[t];
      sb_drained[t] = (sb_drained_i[t] || sb_empty[t] || (sb_release[t] && idle_q[t])) &&
          !store_taken_q[t];
    end

    commit = '0;
    for (int unsigned c = 0; c < CommitWidth; c++) begin
      commit[c].valid = commit_valid_i[c] && !rob_empty[commit_thread_i[c][0]];
      commit[c].is_store = commit_store_i[c];
      commit[c].op = commit_store_i[c] ? OP_STORE : OP_ALU;
      commit[c].thread = commit_thread_i[c] & thread_t'(Threads - 1);
    end

    if (rebuild_wait_q == '0) rebuild_done = rebuild_done_i;
    else if (rebuild_wait_q == env_t'(1)) rebuild_done = 1'b0;
    else rebuild_done = rebuild_done_i || 32'(rebuild_wait_q) >= RebuildBound;
  end

  logic [Threads-1:0] store_commit;
  always_comb begin
    store_commit = '0;
    for (int unsigned c = 0; c < CommitWidth; c++) begin
      if (commit[c].valid && commit[c].is_store) store_commit[commit[c].thread[0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_wait_q <= '0;
      release_wait_q <= '0;
      rebuild_wait_q <= '0;
      store_taken_q <= '0;
      idle_q <= '0;
    end else begin
      store_taken_q <= store_commit;
      idle_q <= thread_stop & rob_empty & lq_empty & sq_empty;
      for (int unsigned t = 0; t < Threads; t++) begin
        if (!quiesce_flush[t]) flush_wait_q[t] <= '0;
        else if (32'(flush_wait_q[t]) < FlushBound) flush_wait_q[t] <= flush_wait_q[t] + env_t'(1);
        if (!sb_release[t]) release_wait_q[t] <= '0;
        else if (32'(release_wait_q[t]) < ReleaseBound)
          release_wait_q[t] <= release_wait_q[t] + env_t'(1);
      end
      if (rebuild.start) rebuild_wait_q <= env_t'(1);
      else if (rebuild_wait_q != '0 && rebuild_done) rebuild_wait_q <= '0;
      else if (rebuild_wait_q != '0 && 32'(rebuild_wait_q) < RebuildBound) begin
        rebuild_wait_q <= rebuild_wait_q + env_t'(1);
      end
    end
  end

  // Cycles of the change since the later of NH_COMMIT and the last stopped
  // thread with an unperformed store. Reset starts the default build.
  count_t change_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q <= '0;
    end else if (!busy || cfg_commit || |(thread_stop & ~sb_drained)) begin
      change_q <= '0;
    end else if (change_q != '1) begin
      change_q <= change_q + count_t'(1);
    end
  end

  logic bound_ok;
  assign bound_ok = !busy || 32'(change_q) <= ChangeBound;

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assert (bound_ok);
    end
  end
`else
  a_reconfig_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bound_ok);
`endif

endmodule
