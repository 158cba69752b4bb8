// Formal harness of the reorder buffer alone: per-thread commit order
//
// We give every allocated uop a per-thread sequence number and send it through
// the ROB as its front-end tag. A branch flush rewinds the thread's allocation
// counter to just after the branch, and a thread flush to the next uop to
// commit, so the uops that survive are numbered without gaps and each thread
// must commit exactly the next number in every slot it uses.
module nh_fv_rob
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgProof
) (
    input logic clk_i,
    input logic rst_ni,

    // SMT1 if set, else SMT2, held from reset
    input logic smt1_i,

    // Free stimulus, shaped below into what the contract allows
    input logic                                alloc_valid_i,
    input thread_t                             alloc_thread_i,
    input logic        [             2:0]      alloc_count_i,
    input logic        [  GroupWidth-1:0][2:0] disp_op_i,
    input logic        [  GroupWidth-1:0]      disp_exc_i,
    input logic        [NumExecPorts-1:0]      exec_valid_i,
    input rob_idx_t    [NumExecPorts-1:0]      exec_idx_i,
    input logic        [NumExecPorts-1:0]      exec_exc_i,
    input logic        [NumExecPorts-1:0]      exec_mispredict_i,
    input logic                                lq_valid_i,
    input rob_idx_t                            lq_idx_i,
    input logic                                lq_exc_i,
    input logic        [ Cfg.threads-1:0]      flush_valid_i,
    input flush_kind_e [ Cfg.threads-1:0]      flush_kind_i,
    input rob_idx_t    [ Cfg.threads-1:0]      flush_idx_i,
    input logic        [ Cfg.threads-1:0]      sb_can_accept_i,
    input logic        [ Cfg.threads-1:0]      sb_drained_i,
    input logic        [ Cfg.threads-1:0]      quiesce_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned Entries = Cfg.rob_entries;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned SeqW = 4;
  localparam int unsigned TagW = ThreadW + SeqW;

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [TagW-1:0] tag_t;

  function automatic op_e op_of(logic [2:0] code);
    case (code)
      3'd1: return OP_BRANCH;
      3'd2: return OP_STORE;
      3'd3: return OP_MARKER;
      3'd4: return OP_LOAD;
      3'd5: return OP_FENCE;
      3'd6: return OP_AMO;
      default: return OP_ALU;
    endcase
  endfunction

  // Unit under test
  nh_live_t live;
  nh_alloc_t alloc;
  rob_idx_t [GroupWidth-1:0] alloc_rob_idx;
  cap_t [Threads-1:0] rob_avail;
  nh_ren_uop_t [GroupWidth-1:0] disp_uop;
  tag_t disp_tag[GroupWidth];
  nh_exec_result_t [NumExecPorts-1:0] exec_result;
  nh_complete_t [NumLoadResults-1:0] lq_complete;
  nh_complete_t sq_complete;
  nh_flush_t [NumFlushes-1:0] flush;

  nh_commit_t [CommitWidth-1:0] commit;
  tag_t commit_tag[CommitWidth];
  logic [Threads-1:0][GroupCntW-1:0] commit_count;
  logic [Threads-1:0] sb_stall;
  nh_flush_req_t [Threads-1:0] flush_req;
  tag_t flush_req_tag[Threads];
  rob_idx_t [Threads-1:0] rob_head;
  logic [Threads-1:0] rob_ord_valid;
  rob_idx_t [Threads-1:0] rob_ord_idx;
  logic [Threads-1:0] rob_empty;
  logic [Threads-1:0] rob_store_pending;

  nh_rob #(
      .Cfg     (Cfg),
      .fe_tag_t(tag_t)
  ) u_rob (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .live_i             (live),
      .repartition_i      (1'b0),
      .alloc_i            (alloc),
      .alloc_rob_idx_o    (alloc_rob_idx),
      .rob_avail_o        (rob_avail),
      .disp_uop_i         (disp_uop),
      .disp_tag_i         (disp_tag),
      .exec_result_i      (exec_result),
      .lq_complete_i      (lq_complete),
      .sq_complete_i      (sq_complete),
      .lq_redo_i          ('0),
      .lq_redo_snoop_i    ('0),
      .sb_can_accept_i    (sb_can_accept_i),
      .sb_drained_i       (sb_drained_i),
      .commit_o           (commit),
      .commit_tag_o       (commit_tag),
      .commit_count_o     (commit_count),
      .sb_stall_o         (sb_stall),
      .flush_req_o        (flush_req),
      .flush_req_tag_o    (flush_req_tag),
      .flush_i            (flush),
      .quiesce_flush_i    (quiesce_i),
      .rob_head_o         (rob_head),
      .rob_ord_valid_o    (rob_ord_valid),
      .rob_ord_idx_o      (rob_ord_idx),
      .rob_empty_o        (rob_empty),
      .rob_store_pending_o(rob_store_pending)
  );

  // Harness state per ROB entry and per thread
  logic [Entries-1:0] live_q;
  logic [Entries-1:0] dispatched_q;
  logic [Entries-1:0] completed_q;
  logic [Entries-1:0] branch_q;
  logic [Entries-1:0] mispredict_q;
  thread_t [Entries-1:0] owner_q;
  seq_t [Entries-1:0] seq_q;
  seq_t [Threads-1:0] alloc_seq_q;
  seq_t [Threads-1:0] commit_seq_q;

  // Room seen by R1, net of the allocation in the same cycle
  cap_t [Threads-1:0] avail_q;

  // Group at D, allocated in the cycle before
  logic [GroupWidth-1:0] d_valid_q;
  thread_t d_thread_q;
  rob_idx_t [GroupWidth-1:0] d_idx_q;
  seq_t [GroupWidth-1:0] d_seq_q;

  // Environment, as the contract states it:
  // - SMT1 or SMT2 with every thread of the mode active and ROB caps at the
  //   partition size
  // - a group of one to four uops is allocated only within the rob_avail_o of
  //   the cycle before, never for a thread flushed in the same cycle (whose
  //   group still shows in uop_taken), and is dispatched in the next cycle at the indices answered (a flushed D group
  //   is still driven)
  // - results complete dispatched, live, incomplete entries only, and only a
  //   branch reports a mispredict
  // - a branch flush names a live branch that reported a mispredict and has
  //   not been flushed, a thread flush comes only on the ROB's own request,
  //   and each flush slot serves one thread
  // - no memory-order redo, no repartition
  logic [Threads-1:0] flush_thread_now;
  logic [Threads-1:0] flush_branch_now;

  always_comb begin
    live = '0;
    live.smt_mode = smt1_i ? SMT1 : SMT2;
    live.active = smt1_i ? MaxThreads'(1) : MaxThreads'((1 << Threads) - 1);
    for (int unsigned t = 0; t < Threads; t++) begin
      live.cap_rob[t] = smt1_i ? cap_t'(Entries) : cap_t'(Entries / Threads);
    end

    flush = '0;
    flush_thread_now = '0;
    flush_branch_now = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      logic [EntryW-1:0] entry;
      entry = flush_idx_i[t][EntryW-1:0];
      flush[t].thread = thread_t'(t);
      flush[t].kind = flush_kind_i[t];
      flush[t].rob_idx = rob_idx_t'(entry);
      if (flush_valid_i[t]) begin
        if (flush_kind_i[t] == FLUSH_THREAD) begin
          flush[t].valid = flush_req[t].valid;
        end else begin
          flush[t].valid = live_q[entry] && owner_q[entry] == thread_t'(t) &&
              dispatched_q[entry] && branch_q[entry] && mispredict_q[entry];
        end
      end
      flush_thread_now[t] = flush[t].valid && flush[t].kind == FLUSH_THREAD;
      flush_branch_now[t] = flush[t].valid && flush[t].kind == FLUSH_BRANCH;
    end

    alloc = '0;
    alloc.thread = alloc_thread_i & thread_t'(Threads - 1);
    alloc.uop_taken = GroupWidth'((1 << alloc_count_i) - 1);
    if (!(alloc_valid_i && alloc_count_i != '0 && 32'(alloc_count_i) <= GroupWidth &&
          cap_t'(alloc_count_i) <= avail_q[alloc.thread[0]])) begin
      alloc.uop_taken = '0;
    end
    alloc.valid = alloc.uop_taken != '0 && !flush_thread_now[alloc.thread[0]] &&
        !flush_branch_now[alloc.thread[0]];
    alloc.uop_valid = alloc.valid ? alloc.uop_taken : '0;

    disp_uop = '0;
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      disp_uop[k].valid = d_valid_q[k];
      disp_uop[k].thread = d_thread_q;
      disp_uop[k].rob_idx = d_idx_q[k];
      disp_uop[k].op = op_of(disp_op_i[k]);
      disp_uop[k].fe_exc = disp_exc_i[k];
      disp_tag[k] = {d_thread_q, d_seq_q[k]};
    end

    exec_result = '0;
    for (int unsigned p = 0; p < NumExecPorts; p++) begin
      logic [EntryW-1:0] entry;
      entry = exec_idx_i[p][EntryW-1:0];
      exec_result[p].valid = exec_valid_i[p] && live_q[entry] && dispatched_q[entry] &&
          !completed_q[entry];
      exec_result[p].thread = owner_q[entry];
      exec_result[p].rob_idx = rob_idx_t'(entry);
      exec_result[p].exc = exec_exc_i[p];
      exec_result[p].br_valid = branch_q[entry];
      exec_result[p].br_mispredict = branch_q[entry] && exec_mispredict_i[p];
      for (int unsigned q = 0; q < p; q++) begin
        if (exec_result[q].valid && exec_result[q].rob_idx == exec_result[p].rob_idx) begin
          exec_result[p].valid = 1'b0;
        end
      end
    end

    lq_complete = '0;
    begin
      logic [EntryW-1:0] entry;
      logic taken;
      entry = lq_idx_i[EntryW-1:0];
      taken = 1'b0;
      for (int unsigned p = 0; p < NumExecPorts; p++) begin
        if (exec_result[p].valid && exec_result[p].rob_idx[EntryW-1:0] == entry) taken = 1'b1;
      end
      lq_complete[0].valid = lq_valid_i && live_q[entry] && dispatched_q[entry] &&
          !completed_q[entry] && !taken;
      lq_complete[0].thread = owner_q[entry];
      lq_complete[0].rob_idx = rob_idx_t'(entry);
      lq_complete[0].exc = lq_exc_i;
    end
    sq_complete = '0;
  end

  // Commit order check and the expected numbers after this cycle's commits
  logic order_ok;
  seq_t [Threads-1:0] commit_seq_next;
  logic [Entries-1:0] commit_entry;

  always_comb begin
    order_ok = 1'b1;
    commit_seq_next = commit_seq_q;
    commit_entry = '0;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      logic [ThreadW-1:0] tag_thread;
      seq_t tag_seq;
      tag_thread = commit_tag[s][TagW-1:SeqW];
      tag_seq = commit_tag[s][SeqW-1:0];
      if (commit[s].valid) begin
        if (32'(commit[s].thread) >= Threads || tag_thread != commit[s].thread) begin
          order_ok = 1'b0;
        end else begin
          if (tag_seq != commit_seq_next[commit[s].thread[0]]) order_ok = 1'b0;
          commit_seq_next[commit[s].thread[0]] = commit_seq_next[commit[s].thread[0]] + seq_t'(1);
        end
        for (int unsigned i = 0; i < Entries; i++) begin
          if (live_q[i] && owner_q[i] == commit[s].thread && seq_q[i] == tag_seq) begin
            commit_entry[i] = 1'b1;
          end
        end
      end
    end

    // An allocation never takes an entry that still holds a live uop
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      if (alloc.valid && alloc.uop_valid[k] && live_q[alloc_rob_idx[k][EntryW-1:0]] &&
          !commit_entry[alloc_rob_idx[k][EntryW-1:0]]) begin
        order_ok = 1'b0;
      end
    end
  end

  // Kills by this cycle's flushes
  logic [Entries-1:0] killed;
  seq_t [Threads-1:0] branch_seq;

  always_comb begin
    killed = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      branch_seq[t] = seq_q[flush[t].rob_idx[EntryW-1:0]];
    end
    for (int unsigned i = 0; i < Entries; i++) begin
      if (live_q[i] && 32'(owner_q[i]) < Threads) begin
        if (flush_thread_now[owner_q[i][0]]) killed[i] = 1'b1;
        if (flush_branch_now[owner_q[i][0]] &&
            seq_q[i] - branch_seq[owner_q[i][0]] != '0 &&
            seq_q[i] - branch_seq[owner_q[i][0]] < seq_t'(Entries)) begin
          killed[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      dispatched_q <= '0;
      completed_q <= '0;
      branch_q <= '0;
      mispredict_q <= '0;
      owner_q <= '0;
      seq_q <= '0;
      alloc_seq_q <= '0;
      commit_seq_q <= '0;
      avail_q <= '0;
      d_valid_q <= '0;
      d_thread_q <= '0;
      d_idx_q <= '0;
      d_seq_q <= '0;
    end else begin
      commit_seq_q <= commit_seq_next;
      avail_q <= rob_avail;

      // Results
      for (int unsigned p = 0; p < NumExecPorts; p++) begin
        if (exec_result[p].valid) begin
          completed_q[exec_result[p].rob_idx[EntryW-1:0]] <= 1'b1;
          if (exec_result[p].br_mispredict) begin
            mispredict_q[exec_result[p].rob_idx[EntryW-1:0]] <= 1'b1;
          end
        end
      end
      if (lq_complete[0].valid) completed_q[lq_complete[0].rob_idx[EntryW-1:0]] <= 1'b1;

      // Dispatch of the D group
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        if (d_valid_q[k] && live_q[d_idx_q[k][EntryW-1:0]]) begin
          dispatched_q[d_idx_q[k][EntryW-1:0]] <= 1'b1;
          branch_q[d_idx_q[k][EntryW-1:0]] <= disp_uop[k].op == OP_BRANCH;
          if (disp_uop[k].op == OP_MARKER || disp_uop[k].fe_exc) begin
            completed_q[d_idx_q[k][EntryW-1:0]] <= 1'b1;
          end
        end
      end

      // Commits and kills
      for (int unsigned i = 0; i < Entries; i++) begin
        if (commit_entry[i] || killed[i]) begin
          live_q[i] <= 1'b0;
          dispatched_q[i] <= 1'b0;
        end
      end
      for (int unsigned t = 0; t < Threads; t++) begin
        if (flush_branch_now[t]) mispredict_q[flush[t].rob_idx[EntryW-1:0]] <= 1'b0;
      end

      // Allocation, numbered from the thread's counter
      d_valid_q  <= alloc.uop_valid;
      d_thread_q <= alloc.thread;
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        d_idx_q[k] <= alloc_rob_idx[k];
        d_seq_q[k] <= alloc_seq_q[alloc.thread[0]] + seq_t'(k);
        if (alloc.uop_valid[k]) begin
          live_q[alloc_rob_idx[k][EntryW-1:0]] <= 1'b1;
          dispatched_q[alloc_rob_idx[k][EntryW-1:0]] <= 1'b0;
          completed_q[alloc_rob_idx[k][EntryW-1:0]] <= 1'b0;
          branch_q[alloc_rob_idx[k][EntryW-1:0]] <= 1'b0;
          mispredict_q[alloc_rob_idx[k][EntryW-1:0]] <= 1'b0;
          owner_q[alloc_rob_idx[k][EntryW-1:0]] <= alloc.thread;
          seq_q[alloc_rob_idx[k][EntryW-1:0]] <= alloc_seq_q[alloc.thread[0]] + seq_t'(k);
        end
      end

      // A flushed thread numbers on from its survivors
      for (int unsigned t = 0; t < Threads; t++) begin
        if (flush_thread_now[t]) begin
          alloc_seq_q[t] <= commit_seq_next[t];
        end else if (flush_branch_now[t]) begin
          alloc_seq_q[t] <= branch_seq[t] + seq_t'(1);
        end else if (alloc.valid && alloc.thread == thread_t'(t)) begin
          alloc_seq_q[t] <= alloc_seq_q[t] + seq_t'(alloc_count_i);
        end
      end
    end
  end

  // Strengthening invariants for the induction, over the ROB's own state and
  // ours. A thread's partition is its bank row in SMT2 and both rows in SMT1,
  // and the age of an entry is its distance from the head within the
  // partition. Bank b of the commit window holds the thread's oldest entry in
  // that bank, and a read in flight for it brings the next one. They hold from
  // the second cycle, after the ROB has placed its pointers for the mode.
  localparam int unsigned RowW = $clog2(Entries / GroupWidth);

  typedef logic [1:0] bank_t;
  typedef logic [RobIdxW:0] dist_t;
  typedef logic [RowW-1:0] row_t;

  logic warm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) warm_q <= 1'b0;
    else warm_q <= 1'b1;
  end

  dist_t part;
  logic [Threads-1:0] active;

  assign part   = smt1_i ? dist_t'(Entries) : dist_t'(Entries / Threads);
  assign active = smt1_i ? Threads'(1) : Threads'((1 << Threads) - 1);

  function automatic int unsigned owner_of(int unsigned entry);
    return smt1_i ? 0 : entry / (Entries / Threads);
  endfunction

  function automatic dist_t age_of(int unsigned entry, rob_idx_t head);
    logic [EntryW-1:0] distance;
    logic [EntryW-1:0] mask;
    distance = EntryW'(entry) - head[EntryW-1:0];
    mask = EntryW'(part - dist_t'(1));
    distance = distance & mask;
    return dist_t'(distance);
  endfunction

  function automatic row_t next_row(row_t row);
    return smt1_i ? row + row_t'(1) : row;
  endfunction

  // Tag held in the payload RAM for an entry
  function automatic tag_t payload_tag(int unsigned entry);
    case (entry % GroupWidth)
      0: return u_rob.u_window.g_bank[0].u_ram.g_model.mem_q[entry/GroupWidth].tag;
      1: return u_rob.u_window.g_bank[1].u_ram.g_model.mem_q[entry/GroupWidth].tag;
      2: return u_rob.u_window.g_bank[2].u_ram.g_model.mem_q[entry/GroupWidth].tag;
      default: return u_rob.u_window.g_bank[3].u_ram.g_model.mem_q[entry/GroupWidth].tag;
    endcase
  endfunction

  logic ptr_ok;
  logic track_ok;
  logic dispatch_ok;
  logic flags_ok;
  logic window_ok;

  always_comb begin
    ptr_ok = 1'b1;
    track_ok = 1'b1;
    dispatch_ok = 1'b1;
    flags_ok = 1'b1;
    window_ok = 1'b1;

    // Geometry and pointers
    if (u_rob.u_ptr.mode_shift_q != (smt1_i ? 2'd0 : 2'd1) || u_rob.part_size != part ||
        u_rob.thread_active != active || 32'(u_rob.first_q) >= Threads) begin
      ptr_ok = 1'b0;
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic rob_idx_t head = u_rob.head_q[t];
      automatic dist_t count = u_rob.count_q[t];
      automatic row_t head_row = row_t'(head >> 2);
      automatic row_t tail_row = row_t'(u_rob.tail_q[t] >> 2);
      automatic dist_t tail_age = age_of(32'(u_rob.tail_q[t]), head);
      if (!active[t]) begin
        if (count != '0 || u_rob.written_q[t] != '0 || avail_q[t] != '0) ptr_ok = 1'b0;
      end else begin
        if (!smt1_i && (32'(head_row) != t || 32'(tail_row) != t)) ptr_ok = 1'b0;
        if (head >= rob_idx_t'(Entries) || u_rob.tail_q[t] >= rob_idx_t'(Entries)) ptr_ok = 1'b0;
        if (u_rob.u_ptr.first_row_q[t] != (smt1_i ? row_t'(0) : row_t'(t)) ||
            u_rob.u_ptr.last_row_q[t] != (smt1_i ? row_t'(1) : row_t'(t))) begin
          ptr_ok = 1'b0;
        end
        if (u_rob.head_row1[t] != next_row(head_row)) ptr_ok = 1'b0;
        if (u_rob.head_row2[t] != next_row(next_row(head_row))) ptr_ok = 1'b0;
        if (u_rob.u_ptr.tail_row1_q[t] != next_row(tail_row)) ptr_ok = 1'b0;
        if (count > part || u_rob.written_q[t] > count) ptr_ok = 1'b0;
        if (tail_age != (count & (part - dist_t'(1)))) ptr_ok = 1'b0;
        for (int unsigned j = 0; j < GroupWidth; j++) begin
          if (u_rob.slot_bank[t][j] != GroupWidth'(1 << (head[1:0] + bank_t'(j)))) ptr_ok = 1'b0;
        end
        if (32'(avail_q[t]) + 32'(count) > 32'(part)) ptr_ok = 1'b0;
      end

      // Our numbering follows the pointers
      if (alloc_seq_q[t] != commit_seq_q[t] + seq_t'(count)) track_ok = 1'b0;
    end

    // Live entries are exactly those between head and tail, numbered in order
    for (int unsigned i = 0; i < Entries; i++) begin
      automatic int unsigned t = owner_of(i);
      automatic dist_t age = age_of(i, u_rob.head_q[t]);
      automatic logic occupied = age < u_rob.count_q[t];
      if (live_q[i] != occupied) track_ok = 1'b0;
      if (live_q[i] && (32'(owner_q[i]) != t || seq_q[i] != commit_seq_q[t] + seq_t'(age))) begin
        track_ok = 1'b0;
      end
      if (dispatched_q[i] != (occupied && age < u_rob.written_q[t])) dispatch_ok = 1'b0;
      if (live_q[i] && completed_q[i] && !dispatched_q[i]) dispatch_ok = 1'b0;
      if (live_q[i] && mispredict_q[i] && !(branch_q[i] && completed_q[i])) dispatch_ok = 1'b0;

      // Completion and mispredict flags of the ROB match ours
      if (live_q[i] && (u_rob.done_q[i] != completed_q[i] ||
                        u_rob.mispredict_q[i] != mispredict_q[i])) begin
        flags_ok = 1'b0;
      end
    end

    // The D group is the last group allocated, right behind the written
    // entries of its thread
    if (!(d_valid_q inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111})) dispatch_ok = 1'b0;
    if (d_valid_q != '0 && !active[d_thread_q[0]]) dispatch_ok = 1'b0;
    if (d_valid_q != '0 && 32'(d_thread_q) >= Threads) dispatch_ok = 1'b0;
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic dist_t unwritten = u_rob.count_q[t] - u_rob.written_q[t];
      automatic dist_t group = dist_t'($countones(d_valid_q));
      if (32'(d_thread_q) != t) group = '0;
      if (unwritten != group) dispatch_ok = 1'b0;
    end
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      automatic int unsigned t = 32'(d_thread_q[0]);
      automatic dist_t age = age_of(32'(d_idx_q[k][EntryW-1:0]), u_rob.head_q[t]);
      automatic int unsigned owner = owner_of(32'(d_idx_q[k][EntryW-1:0]));
      if (d_valid_q[k] && (owner != t || d_idx_q[k] >= rob_idx_t'(Entries) ||
                           age != u_rob.written_q[t] + dist_t'(k) ||
                           d_seq_q[k] != commit_seq_q[t] + seq_t'(age))) begin
        dispatch_ok = 1'b0;
      end
    end

    // Head flags are those of the entries they stand for
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        automatic logic [EntryW-1:0] entry = u_rob.slot_idx[t][j][EntryW-1:0];
        if (dist_t'(j) < u_rob.count_q[t] &&
            (u_rob.slot_done[t][j] != u_rob.done_q[entry] ||
             u_rob.slot_exc[t][j] != u_rob.exc_q[entry] ||
             u_rob.slot_mispredict[t][j] != u_rob.mispredict_q[entry])) begin
          flags_ok = 1'b0;
        end
      end
    end

    // Every dispatched entry holds its tag in the payload RAM. The window
    // holds, or is reading, written entries only, each with its tag.
    for (int unsigned i = 0; i < Entries; i++) begin
      if (dispatched_q[i] && payload_tag(i) != {owner_q[i], seq_q[i]}) window_ok = 1'b0;
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned b = 0; b < GroupWidth; b++) begin
        automatic logic  held = u_rob.u_window.window_valid_q[t][b];
        automatic bank_t slot = bank_t'(b) - u_rob.head_q[t][1:0];
        automatic dist_t age = dist_t'(slot);
        automatic dist_t ahead = age + (held ? dist_t'(GroupWidth) : '0);
        if (!active[t] && (held || u_rob.u_window.in_flight[t][b])) window_ok = 1'b0;
        if (held && (age >= u_rob.written_q[t] || u_rob.u_window.window_q[t][b].tag !=
                     {thread_t'(t), commit_seq_q[t] + seq_t'(age)})) begin
          window_ok = 1'b0;
        end
        if (u_rob.u_window.in_flight[t][b] &&
            (ahead >= u_rob.written_q[t] || u_rob.u_window.bank_rdata[b].tag !=
             {thread_t'(t), commit_seq_q[t] + seq_t'(ahead)})) begin
          window_ok = 1'b0;
        end
      end
    end
    for (int unsigned b = 0; b < GroupWidth; b++) begin
      if (u_rob.u_window.read_valid_q[b] && 32'(u_rob.u_window.read_thread_q[b]) >= Threads) begin
        window_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  logic smt1_q;
  always_ff @(posedge clk_i) smt1_q <= smt1_i;

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) assume (smt1_i == smt1_q);
    if (rst_ni) begin
      assert (order_ok);
      if (warm_q) begin
        assert (ptr_ok);
        assert (track_ok);
        assert (dispatch_ok);
        assert (flags_ok);
        assert (window_ok);
      end
    end
  end
`else
  a_commit_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);

  a_commit_order_helpers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      warm_q |-> ptr_ok && track_ok && dispatch_ok && flags_ok && window_ok);
`endif

endmodule
