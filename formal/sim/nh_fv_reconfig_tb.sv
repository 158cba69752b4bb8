// Random-stimulus run of the reconfiguration harness with its SVA enabled
module nh_fv_reconfig_tb;
  import nh_pkg::*;

  localparam int unsigned Cycles = 50000;
  localparam int unsigned Threads = NhCfgProof.threads;
  localparam int unsigned SlotW = $clog2(NhCfgProof.sb_entries);

  logic                                 clk;
  logic                                 rst_n;

  logic                                 apb_go;
  logic                                 apb_write;
  logic          [            3:0]      apb_pick;
  logic          [            3:0]      apb_data;
  logic          [CommitWidth-1:0]      commit_valid;
  thread_t       [CommitWidth-1:0]      commit_thread;
  logic          [CommitWidth-1:0][1:0] commit_op;
  logic          [CommitWidth-1:0]      commit_begin;
  logic                                 store_dword;
  logic          [            1:0]      store_mask;
  logic          [    Threads-1:0]      rob_empty;
  logic          [    Threads-1:0]      rob_store_pending;
  logic          [    Threads-1:0]      lq_empty;
  logic          [    Threads-1:0]      sq_empty;
  cache_status_e                        st_status;
  logic                                 done_valid;
  logic          [      SlotW-1:0]      done_slot;
  preg_t         [ GroupWidth-1:0]      rmt_preg;

  nh_fv_reconfig #(
      .Cfg(NhCfgProof)
  ) u_fv (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .apb_go_i           (apb_go),
      .apb_write_i        (apb_write),
      .apb_pick_i         (apb_pick),
      .apb_data_i         (apb_data),
      .commit_valid_i     (commit_valid),
      .commit_thread_i    (commit_thread),
      .commit_op_i        (commit_op),
      .commit_begin_i     (commit_begin),
      .store_dword_i      (store_dword),
      .store_mask_i       (store_mask),
      .rob_empty_i        (rob_empty),
      .rob_store_pending_i(rob_store_pending),
      .lq_empty_i         (lq_empty),
      .sq_empty_i         (sq_empty),
      .st_status_i        (st_status),
      .done_valid_i       (done_valid),
      .done_slot_i        (done_slot),
      .rmt_preg_i         (rmt_preg)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Slow inputs hold their value for a while, so quiesce steps can finish
  // early as well as run into the environment bounds. Misses are long and
  // retries come in bursts, to keep stores outstanding across a change.
  int unsigned miss_phase;
  int unsigned apb_phase;

  // Some stretches write only policies, or only SMT2 and the caps of thread
  // 0, between commits. Fully random writes change a cap or the mode before
  // almost every commit, and then policy-only and one-thread changes are too
  // rare for the quota on some seeds.
  localparam logic [3:0] PolicyPicks[3] = '{4'd2, 4'd3, 4'd8};
  localparam logic [3:0] ThreadZeroPicks[6] = '{4'd0, 4'd4, 4'd9, 4'd10, 4'd12, 4'd14};

  logic [1:0][23:0] rmt_given;

  task automatic drive();
    apb_go = $urandom_range(0, 5) == 0;
    apb_write = $urandom_range(0, 3) != 0;
    apb_pick = 4'($urandom);
    apb_phase = (apb_phase + 1) % 3000;
    if (apb_phase < 500) apb_pick = PolicyPicks[$urandom_range(0, 2)];
    else if (apb_phase < 1000) apb_pick = ThreadZeroPicks[$urandom_range(0, 5)];
    if ($urandom_range(0, 2) == 0) apb_pick = 4'd1;
    apb_data = 4'($urandom);
    if (apb_pick == 4'd0) apb_data = $urandom_range(0, 1) == 1 || apb_phase < 1000 ? 4'd2 : 4'd1;
    for (int c = 0; c < CommitWidth; c++) begin
      commit_valid[c]  = $urandom_range(0, 2) == 0;
      commit_thread[c] = thread_t'($urandom_range(0, Threads - 1));
      commit_op[c]     = 2'($urandom_range(0, 9) < 4 ? 1 : $urandom_range(0, 3));
      commit_begin[c]  = $urandom_range(0, 1) == 1;
    end
    store_dword = 1'($urandom);
    store_mask  = 2'($urandom);
    for (int t = 0; t < Threads; t++) begin
      if ($urandom_range(0, 9) == 0) rob_empty[t] = $urandom_range(0, 2) == 0;
      if ($urandom_range(0, 9) == 0) rob_store_pending[t] = $urandom_range(0, 1) == 1;
      if ($urandom_range(0, 9) == 0) lq_empty[t] = $urandom_range(0, 1) == 1;
      if ($urandom_range(0, 9) == 0) sq_empty[t] = $urandom_range(0, 1) == 1;
    end
    miss_phase = (miss_phase + 1) % 400;
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3: st_status = CACHE_HIT;
      4, 5, 6: st_status = CACHE_MISS;
      default: st_status = CACHE_RETRY;
    endcase
    if (miss_phase > 300) st_status = CACHE_RETRY;
    done_valid = miss_phase < 250 && $urandom_range(0, 19) == 0;
    done_slot  = SlotW'($urandom);
    // A kept register belongs to one RMT entry while no move shares it, so
    // the committed maps offered to a rebuild's mark never repeat a register
    if (2'(u_fv.u_freelist.state_q) != 2'd1) rmt_given = '0;
    for (int k = 0; k < GroupWidth; k++) begin
      automatic preg_t pick = preg_t'($urandom_range(0, 23));
      if (rmt_given[u_fv.rmt_class][pick[4:0]]) pick = '0;
      if (pick != '0) rmt_given[u_fv.rmt_class][pick[4:0]] = 1'b1;
      rmt_preg[k] = pick;
    end
  endtask

  int unsigned changes;
  int unsigned finished;
  logic was_busy;
  int unsigned pending_changes;
  int unsigned longest;
  int unsigned mode_changes;
  int unsigned cap_changes;
  int unsigned one_thread_stops;
  int unsigned policy_changes;

  initial begin
    rst_n = 1'b0;
    rob_empty = '0;
    rob_store_pending = '0;
    lq_empty = '0;
    sq_empty = '0;
    miss_phase = 0;
    apb_phase = 0;
    drive();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    changes = 0;
    finished = 0;
    was_busy = 1'b0;
    pending_changes = 0;
    longest = 0;
    mode_changes = 0;
    cap_changes = 0;
    one_thread_stops = 0;
    policy_changes = 0;
    for (int unsigned n = 0; n < Cycles; n++) begin
      @(posedge clk);
      if (u_fv.busy && 32'(u_fv.change_q) > longest) longest = 32'(u_fv.change_q);
      if (was_busy && !u_fv.busy) finished++;
      was_busy = u_fv.busy;
      if (u_fv.commit_seen_q) begin
        if (u_fv.mode_change) mode_changes++;
        else if (u_fv.stop_expect != '0) cap_changes++;
        else policy_changes++;
        if ($countones(u_fv.stop_expect) == 1 && u_fv.applied_q.mode == SMT2) one_thread_stops++;
      end
      if (u_fv.commit_accepted) begin
        changes++;
        if (|u_fv.pending_q) pending_changes++;
      end
      #1 drive();
    end
    $display(
        "reconfig harness: %0d changes, %0d finished, %0d with stores outstanding, longest count %0d",
        changes, finished, pending_changes, longest);
    $display(
        "reconfig harness: %0d mode, %0d cap, %0d policy-only changes, %0d stopping one thread",
        mode_changes, cap_changes, policy_changes, one_thread_stops);
    if (finished < 10 || pending_changes < 5) $fatal(1, "reconfig harness: too few changes");
    if (mode_changes < 3 || cap_changes < 3 || policy_changes < 3 || one_thread_stops < 3) begin
      $fatal(1, "reconfig harness: too few changes of a kind");
    end
    $display("PASS");
    $finish;
  end

endmodule
