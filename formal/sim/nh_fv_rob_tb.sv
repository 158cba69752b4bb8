// Random-stimulus run of the reorder buffer harness with its SVA enabled
module nh_fv_rob_tb;
  import nh_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic                                clk;
  logic                                rst_n;
  logic                                smt1;

  logic                                alloc_valid;
  thread_t                             alloc_thread;
  logic        [             2:0]      alloc_count;
  logic        [  GroupWidth-1:0][2:0] disp_op;
  logic        [  GroupWidth-1:0]      disp_exc;
  logic        [NumExecPorts-1:0]      exec_valid;
  rob_idx_t    [NumExecPorts-1:0]      exec_idx;
  logic        [NumExecPorts-1:0]      exec_exc;
  logic        [NumExecPorts-1:0]      exec_mispredict;
  logic                                lq_valid;
  rob_idx_t                            lq_idx;
  logic                                lq_exc;
  logic        [             1:0]      flush_valid;
  flush_kind_e [             1:0]      flush_kind;
  rob_idx_t    [             1:0]      flush_idx;
  logic        [             1:0]      sb_can_accept;
  logic        [             1:0]      sb_drained;
  logic        [             1:0]      quiesce;

  nh_fv_rob #(
      .Cfg(NhCfgProof)
  ) u_fv (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .smt1_i           (smt1),
      .alloc_valid_i    (alloc_valid),
      .alloc_thread_i   (alloc_thread),
      .alloc_count_i    (alloc_count),
      .disp_op_i        (disp_op),
      .disp_exc_i       (disp_exc),
      .exec_valid_i     (exec_valid),
      .exec_idx_i       (exec_idx),
      .exec_exc_i       (exec_exc),
      .exec_mispredict_i(exec_mispredict),
      .lq_valid_i       (lq_valid),
      .lq_idx_i         (lq_idx),
      .lq_exc_i         (lq_exc),
      .flush_valid_i    (flush_valid),
      .flush_kind_i     (flush_kind),
      .flush_idx_i      (flush_idx),
      .sb_can_accept_i  (sb_can_accept),
      .sb_drained_i     (sb_drained),
      .quiesce_i        (quiesce)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic drive();
    alloc_valid  = $urandom_range(0, 1) == 1;
    alloc_thread = thread_t'($urandom_range(0, 1));
    alloc_count  = 3'($urandom_range(1, 4));
    for (int k = 0; k < GroupWidth; k++) begin
      disp_op[k]  = 3'($urandom);
      disp_exc[k] = $urandom_range(0, 99) < 2;
    end
    for (int p = 0; p < NumExecPorts; p++) begin
      exec_valid[p] = $urandom_range(0, 1) == 1;
      exec_idx[p] = rob_idx_t'($urandom_range(0, 7));
      exec_exc[p] = $urandom_range(0, 99) < 2;
      exec_mispredict[p] = $urandom_range(0, 2) == 0;
    end
    lq_valid = $urandom_range(0, 1) == 1;
    lq_idx   = rob_idx_t'($urandom_range(0, 7));
    lq_exc   = $urandom_range(0, 99) < 2;
    for (int t = 0; t < 2; t++) begin
      flush_valid[t] = $urandom_range(0, 2) == 0;
      flush_kind[t] = $urandom_range(0, 3) == 0 ? FLUSH_THREAD : FLUSH_BRANCH;
      flush_idx[t] = rob_idx_t'($urandom_range(0, 7));
      sb_can_accept[t] = $urandom_range(0, 3) != 0;
      sb_drained[t] = $urandom_range(0, 1) == 1;
      quiesce[t] = $urandom_range(0, 99) < 1;
    end
  endtask

  int unsigned commits;
  int unsigned branch_flushes;
  int unsigned thread_flushes;

  // One run in each mode, with a reset between them
  initial begin
    for (int mode = 0; mode < 2; mode++) begin
      smt1  = mode == 1;
      rst_n = 1'b0;
      drive();
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      commits = 0;
      branch_flushes = 0;
      thread_flushes = 0;
      for (int unsigned n = 0; n < Cycles; n++) begin
        @(posedge clk);
        for (int s = 0; s < CommitWidth; s++) begin
          if (u_fv.commit[s].valid) commits++;
        end
        branch_flushes += $countones(u_fv.flush_branch_now);
        thread_flushes += $countones(u_fv.flush_thread_now);
        #1 drive();
      end
      $display("rob harness, %s: %0d commits, %0d branch flushes, %0d thread flushes",
               smt1 ? "SMT1" : "SMT2", commits, branch_flushes, thread_flushes);
      if (commits == 0 || branch_flushes == 0 || thread_flushes == 0) begin
        $fatal(1, "rob harness: no commits or flushes");
      end
    end
    $display("PASS");
    $finish;
  end

endmodule
