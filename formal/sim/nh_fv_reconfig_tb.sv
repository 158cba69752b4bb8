// Random-stimulus run of the reconfiguration harness with its SVA enabled
module nh_fv_reconfig_tb;
  import nh_pkg::*;

  localparam int unsigned Cycles = 50000;

  logic                         clk;
  logic                         rst_n;

  logic                         commit_req;
  nh_regcfg_t                   shadow;
  logic                         rebuild_done;
  logic       [            1:0] rob_empty;
  logic       [            1:0] rob_store_pending;
  logic       [            1:0] lq_empty;
  logic       [            1:0] sq_empty;
  logic       [            1:0] sb_drained;
  logic       [            1:0] sb_empty;
  logic       [CommitWidth-1:0] commit_valid;
  logic       [CommitWidth-1:0] commit_store;
  thread_t    [CommitWidth-1:0] commit_thread;

  nh_fv_reconfig #(
      .Cfg(NhCfgProof)
  ) u_fv (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .commit_req_i       (commit_req),
      .shadow_i           (shadow),
      .rebuild_done_i     (rebuild_done),
      .rob_empty_i        (rob_empty),
      .rob_store_pending_i(rob_store_pending),
      .lq_empty_i         (lq_empty),
      .sq_empty_i         (sq_empty),
      .sb_drained_i       (sb_drained),
      .sb_empty_i         (sb_empty),
      .commit_valid_i     (commit_valid),
      .commit_store_i     (commit_store),
      .commit_thread_i    (commit_thread)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Slow inputs hold their value for a while, so quiesce steps can finish
  // early as well as run into the environment bounds.
  task automatic drive();
    commit_req = $urandom_range(0, 49) == 0;
    if ($urandom_range(0, 3) == 0) begin
      shadow = '0;
      shadow.smt_mode = $urandom_range(0, 1) == 1 ? SMT2 : SMT1;
      shadow.sched_policy = sched_policy_e'($urandom);
      for (int t = 0; t < 2; t++) begin
        shadow.cap_rob[t] = cap_t'($urandom_range(0, 9));
        shadow.cap_sb[t]  = cap_t'($urandom_range(0, 9));
        shadow.drain[t]   = drain_e'($urandom_range(0, 2));
      end
    end
    rebuild_done = $urandom_range(0, 39) == 0;
    for (int t = 0; t < 2; t++) begin
      if ($urandom_range(0, 9) == 0) rob_empty[t] = $urandom_range(0, 1) == 1;
      if ($urandom_range(0, 9) == 0) rob_store_pending[t] = $urandom_range(0, 1) == 1;
      if ($urandom_range(0, 9) == 0) lq_empty[t] = $urandom_range(0, 1) == 1;
      if ($urandom_range(0, 9) == 0) sq_empty[t] = $urandom_range(0, 1) == 1;
      if ($urandom_range(0, 9) == 0) sb_drained[t] = $urandom_range(0, 1) == 1;
      if ($urandom_range(0, 9) == 0) sb_empty[t] = $urandom_range(0, 1) == 1;
    end
    for (int c = 0; c < CommitWidth; c++) begin
      commit_valid[c]  = $urandom_range(0, 1) == 1;
      commit_store[c]  = $urandom_range(0, 29) == 0;
      commit_thread[c] = thread_t'($urandom_range(0, 1));
    end
  endtask

  int unsigned changes;
  int unsigned longest;
  int unsigned busy_run;

  initial begin
    rst_n = 1'b0;
    shadow = '0;
    shadow.smt_mode = SMT1;
    rob_empty = '0;
    rob_store_pending = '0;
    lq_empty = '0;
    sq_empty = '0;
    sb_drained = '0;
    sb_empty = '0;
    drive();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    changes = 0;
    longest = 0;
    busy_run = 0;
    for (int unsigned n = 0; n < Cycles; n++) begin
      @(posedge clk);
      if (u_fv.busy && u_fv.change_q > 9'(longest)) longest = int'(u_fv.change_q);
      if (u_fv.done && !u_fv.busy && busy_run != 0) changes++;
      busy_run = u_fv.busy ? busy_run + 1 : 0;
      #1 drive();
    end
    $display("reconfig harness: %0d changes, longest count %0d cycles", changes, longest);
    if (changes < 10) $fatal(1, "reconfig harness: too few changes completed");
    $display("PASS");
    $finish;
  end

endmodule
