// Random-stimulus run of the store buffer harness with its SVA enabled
module nh_fv_sb_tb;
  import nh_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic                                        clk;
  logic                                        rst_n;

  logic                                        enq_valid;
  thread_t                                     enq_thread;
  logic                                        enq_dword;
  logic          [            1:0]             enq_mask;
  logic          [CommitWidth-1:0]             commit_valid;
  thread_t       [CommitWidth-1:0]             commit_thread;
  op_e           [CommitWidth-1:0]             commit_op;
  logic          [CommitWidth-1:0]             commit_begin;
  logic          [ NumFlushes-1:0]             flush_valid;
  thread_t       [ NumFlushes-1:0]             flush_thread;
  flush_kind_e   [ NumFlushes-1:0]             flush_kind;
  flush_reason_e [ NumFlushes-1:0]             flush_reason;
  logic          [            1:0]             restart;
  logic          [            1:0]             release_req;
  drain_e        [            1:0]             drain;
  logic          [            1:0][SbIdxW-1:0] cap;
  cache_status_e                               st_status;
  logic                                        done_valid;
  sb_idx_t                                     done_slot;
  logic                                        watch_a;
  logic                                        watch_b;
  logic                                        rearm;

  nh_fv_sb #(
      .Cfg(NhCfgProof)
  ) u_fv (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enq_valid_i    (enq_valid),
      .enq_thread_i   (enq_thread),
      .enq_dword_i    (enq_dword),
      .enq_mask_i     (enq_mask),
      .commit_valid_i (commit_valid),
      .commit_thread_i(commit_thread),
      .commit_op_i    (commit_op),
      .commit_begin_i (commit_begin),
      .flush_valid_i  (flush_valid),
      .flush_thread_i (flush_thread),
      .flush_kind_i   (flush_kind),
      .flush_reason_i (flush_reason),
      .restart_i      (restart),
      .release_i      (release_req),
      .drain_i        (drain),
      .cap_i          (cap),
      .st_status_i    (st_status),
      .done_valid_i   (done_valid),
      .done_slot_i    (done_slot),
      .watch_a_i      (watch_a),
      .watch_b_i      (watch_b),
      .rearm_i        (rearm)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // New stimulus after every rising edge. Rare events are drawn sparsely so
  // that regions and retained entries last long enough to matter.
  task automatic drive();
    enq_valid  = $urandom_range(0, 1) == 1;
    enq_thread = thread_t'($urandom_range(0, 1));
    enq_dword  = 1'($urandom);
    enq_mask   = 2'($urandom);
    for (int c = 0; c < CommitWidth; c++) begin
      int unsigned pick;
      pick = $urandom_range(0, 99);
      commit_valid[c] = pick < 12;
      commit_thread[c] = thread_t'($urandom_range(0, 1));
      commit_op[c] = pick < 8 ? OP_MARKER : (pick < 10 ? OP_FENCE : OP_ALU);
      commit_begin[c] = $urandom_range(0, 2) != 0;
    end
    for (int f = 0; f < NumFlushes; f++) begin
      flush_valid[f]  = $urandom_range(0, 99) < 2;
      flush_thread[f] = thread_t'($urandom_range(0, 1));
      flush_kind[f]   = flush_kind_e'($urandom);
      flush_reason[f] = $urandom_range(0, 1) == 1 ? REASON_EXCEPTION : REASON_MISPREDICT;
    end
    restart = {$urandom_range(0, 99) < 1, $urandom_range(0, 99) < 1};
    release_req = {$urandom_range(0, 99) < 2, $urandom_range(0, 99) < 2};
    if ($urandom_range(0, 199) == 0) begin
      drain[0] = drain_e'($urandom_range(0, 2));
      drain[1] = drain_e'($urandom_range(0, 2));
      cap[0]   = SbIdxW'($urandom_range(0, 8));
      cap[1]   = SbIdxW'($urandom_range(0, 8));
    end
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3, 4: st_status = CACHE_HIT;
      5, 6, 7: st_status = CACHE_MISS;
      default: st_status = CACHE_RETRY;
    endcase
    done_valid = $urandom_range(0, 3) == 0;
    done_slot = sb_idx_t'($urandom_range(0, 7));
    watch_a = $urandom_range(0, 3) == 0;
    watch_b = $urandom_range(0, 1) == 0;
    rearm = $urandom_range(0, 3) == 0;
  endtask

  int unsigned sends_a;
  int unsigned sends_b;
  int unsigned guarded;

  initial begin
    rst_n = 1'b0;
    drain = '{DRAIN_REGION, DRAIN_REGION_RETAIN};
    cap   = '0;
    drive();
    repeat (3) @(posedge clk);
    rst_n   = 1'b1;
    sends_a = 0;
    sends_b = 0;
    guarded = 0;
    for (int unsigned n = 0; n < Cycles; n++) begin
      @(posedge clk);
      if (u_fv.send_a) sends_a++;
      if (u_fv.send_b) sends_b++;
      if (u_fv.send_b && u_fv.watch_a_q.state inside {2'd1, 2'd2} &&
          u_fv.watch_a_q.thread == u_fv.watch_b_q.thread)
        guarded++;
      #1 drive();
    end
    $display("sb harness: %0d sends of A, %0d of B, %0d of B with A unperformed", sends_a, sends_b,
             guarded);
    if (sends_a == 0 || sends_b == 0) $fatal(1, "sb harness: watched stores never sent");
    $display("PASS");
    $finish;
  end

endmodule
