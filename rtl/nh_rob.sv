// Partitioned reorder buffer with 4-wide commit across threads
//
// Each thread owns one partition of the global index space, kept as a circular
// buffer by nh_rob_ptr. The payload sits in RAM banks read through a
// per-thread commit window (nh_rob_window), and completion, exception and
// mispredict state sits in flops (nh_rob_entry). nh_rob_commit picks up to four
// entries across threads from the windows, and nh_rob_flush raises thread
// flushes from the head.
module nh_rob
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type fe_tag_t = logic [31:0]
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the mode, the active mask and the ROB caps are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_live_t live_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     repartition_i,

    // The scheduler fields of the alloc and dispatch structs are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  nh_alloc_t                     alloc_i,
    output rob_idx_t    [ GroupWidth-1:0] alloc_rob_idx_o,
    output cap_t        [Cfg.threads-1:0] rob_avail_o,
    input  nh_ren_uop_t [ GroupWidth-1:0] disp_uop_i,
    input  fe_tag_t                       disp_tag_i     [GroupWidth],

    // Completion
    input nh_exec_result_t [  NumExecPorts-1:0] exec_result_i,
    input nh_complete_t    [NumLoadResults-1:0] lq_complete_i,
    input nh_complete_t                         sq_complete_i,
    input logic            [Cfg.lq_entries-1:0] lq_redo_i,
    input logic            [Cfg.lq_entries-1:0] lq_redo_snoop_i,
    input logic            [   Cfg.threads-1:0] sb_can_accept_i,
    input logic            [   Cfg.threads-1:0] sb_drained_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commit
    output nh_commit_t [CommitWidth-1:0]                commit_o,
    output fe_tag_t                                     commit_tag_o  [CommitWidth],
    output logic       [Cfg.threads-1:0][GroupCntW-1:0] commit_count_o,
    output logic       [Cfg.threads-1:0]                sb_stall_o,

    // Recovery
    output nh_flush_req_t [Cfg.threads-1:0] flush_req_o,
    output fe_tag_t                         flush_req_tag_o[Cfg.threads],
    // Target and cause of incoming flushes are for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  nh_flush_t     [ NumFlushes-1:0] flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [Cfg.threads-1:0] quiesce_flush_i,

    // Status
    output rob_idx_t [Cfg.threads-1:0] rob_head_o,
    output logic     [Cfg.threads-1:0] rob_ord_valid_o,
    output rob_idx_t [Cfg.threads-1:0] rob_ord_idx_o,
    output logic     [Cfg.threads-1:0] rob_empty_o,
    output logic     [Cfg.threads-1:0] rob_store_pending_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned Entries = Cfg.rob_entries;
  localparam int unsigned Banks = GroupWidth;
  localparam int unsigned Rows = Entries / Banks;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned ThreadIdxW = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned LqSelW = $clog2(Cfg.lq_entries);
  localparam int unsigned DistW = RobIdxW + 1;
  localparam int unsigned NumCompletions = NumExecPorts + NumLoadResults + 1;

  typedef logic [DistW-1:0] dist_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [ThreadIdxW-1:0] thread_sel_t;

  typedef struct packed {
    fe_tag_t tag;
    op_e op;
    areg_ref_t dst_areg;
    preg_ref_t dst;
    preg_t old_dst;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    logic lq_entry;
    logic marker_begin;
    logic move;
  } payload_t;

  function automatic logic is_serial(op_e op);
    return op == OP_FENCE || op == OP_AMO || op == OP_LR || op == OP_SC;
  endfunction

  // Flushes seen this cycle, per thread
  logic [Threads-1:0] flush_thread;
  logic [Threads-1:0] flush_branch;
  rob_idx_t [Threads-1:0] flush_branch_idx;

  always_comb begin
    flush_thread = '0;
    flush_branch = '0;
    flush_branch_idx = '0;
    for (int unsigned s = 0; s < NumFlushes; s++) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (flush_i[s].valid && 32'(flush_i[s].thread) == t) begin
          if (flush_i[s].kind == FLUSH_THREAD) begin
            flush_thread[t] = 1'b1;
          end else begin
            flush_branch[t] = 1'b1;
            flush_branch_idx[t] = flush_i[s].rob_idx;
          end
        end
      end
    end
  end

  logic [Threads-1:0] flush_any;
  assign flush_any = flush_thread | flush_branch;

  // Partitions, pointers and allocation
  logic [Threads-1:0][GroupCntW-1:0] take_count;
  logic [1:0] mode_shift;
  logic [Threads-1:0] thread_active;
  dist_t part_size;
  logic [Threads-1:0] alloc_here;
  rob_idx_t [Threads-1:0] head_q;
  logic [Threads-1:0][GroupWidth-1:0][Banks-1:0] slot_bank;
  row_t [Threads-1:0] head_row1;
  row_t [Threads-1:0] head_row2;
  rob_idx_t [Threads-1:0] tail_q;
  dist_t [Threads-1:0] count_q;
  dist_t [Threads-1:0] written_q;
  thread_sel_t alloc_thread;

  assign alloc_thread = alloc_i.thread[ThreadIdxW-1:0];

  nh_rob_ptr #(
      .Cfg(Cfg)
  ) u_ptr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (live_i),
      .repartition_i     (repartition_i),
      .alloc_valid_i     (alloc_i.valid),
      .alloc_uop_valid_i (alloc_i.uop_valid),
      .alloc_uop_taken_i (alloc_i.uop_taken),
      .alloc_thread_i    (alloc_thread),
      .alloc_here_o      (alloc_here),
      .alloc_idx_o       (alloc_rob_idx_o),
      .rob_avail_o       (rob_avail_o),
      .take_count_i      (take_count),
      .flush_thread_i    (flush_thread),
      .flush_branch_i    (flush_branch),
      .flush_branch_idx_i(flush_branch_idx),
      .mode_shift_o      (mode_shift),
      .thread_active_o   (thread_active),
      .part_size_o       (part_size),
      .head_o            (head_q),
      .slot_bank_o       (slot_bank),
      .head_row1_o       (head_row1),
      .head_row2_o       (head_row2),
      .tail_o            (tail_q),
      .count_o           (count_q),
      .written_o         (written_q)
  );

  // Entry state
  logic [GroupWidth-1:0] alloc_write;
  logic [Entries-1:0] done_q;
  logic [Entries-1:0] exc_q;
  logic [Entries-1:0] mispredict_q;
  logic [Entries-1:0] ordered_q;
  logic [Entries-1:0] store_like_q;
  cause_t [Entries-1:0] cause_q;
  logic [Threads-1:0][GroupWidth-1:0] slot_done;
  logic [Threads-1:0][GroupWidth-1:0] slot_exc;
  logic [Threads-1:0][GroupWidth-1:0] slot_mispredict;

  assign alloc_write = alloc_here[alloc_thread] ? alloc_i.uop_valid : '0;

  nh_rob_entry #(
      .Cfg(Cfg)
  ) u_entry (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .exec_result_i    (exec_result_i),
      .lq_complete_i    (lq_complete_i),
      .sq_complete_i    (sq_complete_i),
      .flush_i          (flush_i),
      .disp_uop_i       (disp_uop_i),
      .flush_any_i      (flush_any),
      .alloc_valid_i    (alloc_write),
      .alloc_idx_i      (alloc_rob_idx_o),
      .head_i           (head_q),
      .head_row1_i      (head_row1),
      .head_row2_i      (head_row2),
      .take_count_i     (take_count),
      .done_o           (done_q),
      .exc_o            (exc_q),
      .mispredict_o     (mispredict_q),
      .ordered_o        (ordered_q),
      .store_like_o     (store_like_q),
      .cause_o          (cause_q),
      .slot_done_o      (slot_done),
      .slot_exc_o       (slot_exc),
      .slot_mispredict_o(slot_mispredict)
  );

  // Payload writes at dispatch
  payload_t [Banks-1:0] bank_wdata;
  logic [Banks-1:0] bank_we;
  row_t [Banks-1:0] bank_waddr;

  always_comb begin
    bank_we = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      automatic int unsigned bank = 32'(disp_uop_i[k].rob_idx[1:0]);
      if (disp_uop_i[k].valid) begin
        bank_we[bank] = 1'b1;
        bank_waddr[bank] = row_t'(disp_uop_i[k].rob_idx >> 2);
        bank_wdata[bank].tag = disp_tag_i[k];
        bank_wdata[bank].op = disp_uop_i[k].op;
        bank_wdata[bank].dst_areg = disp_uop_i[k].dst_areg;
        bank_wdata[bank].dst = disp_uop_i[k].dst;
        bank_wdata[bank].old_dst = disp_uop_i[k].old_dst;
        bank_wdata[bank].lq_idx = disp_uop_i[k].lq_idx;
        bank_wdata[bank].sq_idx = disp_uop_i[k].sq_idx;
        // A load with a front-end exception took no LQ entry, and its index
        // may name another load's entry with that load's mark
        bank_wdata[bank].lq_entry = disp_uop_i[k].op == OP_LOAD && !disp_uop_i[k].fe_exc;
        bank_wdata[bank].marker_begin = disp_uop_i[k].marker_begin;
        bank_wdata[bank].move = disp_uop_i[k].move;
      end
    end
  end

  // Commit window
  thread_t first_q;
  rob_idx_t [Threads-1:0][GroupWidth-1:0] slot_idx;
  payload_t [Threads-1:0][GroupWidth-1:0] slot_payload;
  logic [Threads-1:0][GroupWidth-1:0] slot_present;

  nh_rob_window #(
      .Cfg      (Cfg),
      .payload_t(payload_t)
  ) u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .thread_active_i(thread_active),
      .flush_any_i    (flush_any),
      .repartition_i  (repartition_i),
      .head_i         (head_q),
      .slot_bank_i    (slot_bank),
      .head_row1_i    (head_row1),
      .head_row2_i    (head_row2),
      .count_i        (count_q),
      .written_i      (written_q),
      .first_i        (first_q),
      .bank_we_i      (bank_we),
      .bank_waddr_i   (bank_waddr),
      .bank_wdata_i   (bank_wdata),
      .take_count_i   (take_count),
      .slot_idx_o     (slot_idx),
      .slot_payload_o (slot_payload),
      .slot_present_o (slot_present)
  );

  // Commit readiness per window slot
  logic [Threads-1:0][GroupWidth-1:0] slot_ready;
  logic [Threads-1:0][GroupWidth-1:0] slot_store;
  logic [Threads-1:0][GroupWidth-1:0] slot_marker;
  logic [Threads-1:0] head_present;
  logic [Threads-1:0] commit_block;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      head_present[t] = thread_active[t] && slot_present[t][0];
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        automatic op_e op = slot_payload[t][j].op;
        automatic logic [LqSelW-1:0] lq_sel = slot_payload[t][j].lq_idx[LqSelW-1:0];
        automatic logic redo = slot_payload[t][j].lq_entry && lq_redo_i[lq_sel];
        // Nothing of the thread commits behind an AMO or SC in its cycle. Its
        // atomic-write report can come the cycle after its result, and the LQ
        // needs one more cycle to mark the younger loads that read the line
        // before the write.
        automatic logic after_atomic = 1'b0;
        for (int unsigned older = 0; older < j; older++) begin
          if (slot_payload[t][older].op == OP_AMO || slot_payload[t][older].op == OP_SC) begin
            after_atomic = 1'b1;
          end
        end
        slot_ready[t][j] = thread_active[t] && !commit_block[t] && slot_present[t][j] &&
            slot_done[t][j] && !slot_exc[t][j] && !slot_mispredict[t][j] && !redo && !after_atomic &&
            (!is_serial(op) || sb_drained_i[t]);
        slot_store[t][j] = op == OP_STORE;
        slot_marker[t][j] = op == OP_MARKER;
      end
    end
  end

  // Thread flush requests from the head
  op_e [Threads-1:0] head_op;
  logic [Threads-1:0] head_redo;
  logic [Threads-1:0] head_snoop;
  logic [Threads-1:0] head_done;
  logic [Threads-1:0] head_exc;
  cause_t [Threads-1:0] head_cause;
  fe_tag_t head_tag[Threads];

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic logic [EntryW-1:0] entry = slot_idx[t][0][EntryW-1:0];
      head_op[t] = slot_payload[t][0].op;
      head_redo[t] = slot_payload[t][0].lq_entry &&
          lq_redo_i[slot_payload[t][0].lq_idx[LqSelW-1:0]];
      head_snoop[t] = lq_redo_snoop_i[slot_payload[t][0].lq_idx[LqSelW-1:0]];
      head_done[t] = slot_done[t][0];
      head_exc[t] = slot_exc[t][0];
      head_cause[t] = cause_q[entry];
      head_tag[t] = slot_payload[t][0].tag;
    end
  end

  nh_rob_flush #(
      .Cfg     (Cfg),
      .fe_tag_t(fe_tag_t)
  ) u_flush (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .thread_active_i(thread_active),
      .flush_thread_i (flush_thread),
      .head_present_i (head_present),
      .head_op_i      (head_op),
      .head_redo_i    (head_redo),
      .head_snoop_i   (head_snoop),
      .head_done_i    (head_done),
      .head_exc_i     (head_exc),
      .head_cause_i   (head_cause),
      .head_tag_i     (head_tag),
      .sb_drained_i   (sb_drained_i),
      .quiesce_flush_i(quiesce_flush_i),
      .req_o          (flush_req_o),
      .req_tag_o      (flush_req_tag_o),
      .commit_block_o (commit_block)
  );

  // Commit selection
  logic [CommitWidth-1:0] out_valid;
  thread_t [CommitWidth-1:0] out_thread;
  logic [CommitWidth-1:0][1:0] out_slot;
  logic [CommitWidth-1:0][Threads-1:0][GroupWidth-1:0] out_select;

  nh_rob_commit #(
      .Threads(Threads)
  ) u_commit (
      .slot_ready_i   (slot_ready),
      .slot_store_i   (slot_store),
      .slot_marker_i  (slot_marker),
      .sb_can_accept_i(sb_can_accept_i),
      .first_i        (first_q),
      .take_count_o   (take_count),
      .sb_stall_o     (sb_stall_o),
      .out_valid_o    (out_valid),
      .out_thread_o   (out_thread),
      .out_slot_o     (out_slot),
      .out_select_o   (out_select)
  );

  assign commit_count_o = take_count;

  always_comb begin
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      // The one-hot slot selects drive the payload mux directly
      automatic logic [$bits(payload_t)-1:0] bits = '0;
      automatic payload_t payload;
      for (int unsigned t = 0; t < Threads; t++) begin
        for (int unsigned j = 0; j < GroupWidth; j++) begin
          bits = bits | (out_select[s][t][j] ? $bits(payload_t)'(slot_payload[t][j]) : '0);
        end
      end
      payload = payload_t'(bits);
      commit_o[s] = '0;
      commit_o[s].valid = out_valid[s];
      commit_o[s].thread = out_thread[s];
      commit_o[s].op = payload.op;
      commit_o[s].dst_areg = payload.dst_areg;
      commit_o[s].dst = payload.dst;
      commit_o[s].old_dst = payload.old_dst;
      commit_o[s].is_store = payload.op == OP_STORE;
      commit_o[s].is_load = payload.lq_entry;
      commit_o[s].lq_idx = payload.lq_idx;
      commit_o[s].sq_idx = payload.sq_idx;
      commit_o[s].marker_begin = payload.marker_begin;
      commit_o[s].move = payload.move;
      commit_tag_o[s] = payload.tag;
    end
  end

  // Next thread to go first at commit
  thread_t first_next;

  always_comb begin
    automatic logic found = 1'b0;
    first_next = first_q;
    for (int unsigned step = 1; step <= Threads; step++) begin
      automatic thread_sel_t t = thread_sel_t'((32'(first_q) + step) & (Threads - 1));
      if (!found && thread_active[t]) begin
        found = 1'b1;
        first_next = thread_t'(t);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else begin
      first_q <= first_next;
    end
  end

  // Occupancy, ordering search and store pending
  logic [Threads-1:0] alloc_thread_now;
  logic [Threads-1:0] disp_thread_now;
  logic [Entries-1:0] occupied_any;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      alloc_thread_now[t] = alloc_i.valid && 32'(alloc_thread) == t;
      disp_thread_now[t]  = 1'b0;
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        if (disp_uop_i[k].valid && 32'(disp_uop_i[k].thread) == t) begin
          disp_thread_now[t] = 1'b1;
        end
      end
    end
  end

  nh_rob_status #(
      .Cfg(Cfg)
  ) u_status (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mode_shift_i   (mode_shift),
      .part_size_i    (part_size),
      .thread_active_i(thread_active),
      .head_i         (head_q),
      .tail_i         (tail_q),
      .count_i        (count_q),
      .ordered_i      (ordered_q),
      .done_i         (done_q),
      .store_like_i   (store_like_q),
      .alloc_thread_i (alloc_thread_now),
      .disp_thread_i  (disp_thread_now),
      .occupied_o     (occupied_any),
      .ord_valid_o    (rob_ord_valid_o),
      .ord_idx_o      (rob_ord_idx_o),
      .store_pending_o(rob_store_pending_o)
  );

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      rob_head_o[t]  = head_q[t];
      rob_empty_o[t] = count_q[t] == '0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  rob_idx_t [GroupWidth-1:0] alloc_idx_q;
  logic [GroupWidth-1:0] alloc_valid_q;
  thread_t alloc_thread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= '0;
      alloc_idx_q <= '0;
      alloc_thread_q <= '0;
    end else begin
      alloc_valid_q <= alloc_i.valid ? alloc_i.uop_valid : '0;
      alloc_idx_q <= alloc_rob_idx_o;
      alloc_thread_q <= alloc_i.thread;
    end
  end

  initial begin
    assert (Entries % (Banks * Threads) == 0)
    else $fatal(1, "nh_rob: entries must split into partitions of whole bank rows");
    assert (Entries / Threads >= GroupWidth)
    else $fatal(1, "nh_rob: a partition must hold one group");
  end

  a_alloc_not_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i.valid |-> !flush_any[alloc_thread]);

  a_alloc_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i.valid |-> thread_active[alloc_thread]);

  a_alloc_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i.valid |-> count_q[alloc_thread] + dist_t'($countones(
      alloc_i.uop_valid
  )) <= {1'b0, live_i.cap_rob[alloc_thread]});

  for (genvar k = 0; k < GroupWidth; k++) begin : g_disp_checks
    // Dispatch writes exactly the indices answered at R2 in the cycle before
    a_disp_matches_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (disp_uop_i[k].valid && !flush_any[disp_uop_i[k].thread[ThreadIdxW-1:0]]) |->
        (alloc_valid_q[k] && disp_uop_i[k].rob_idx == alloc_idx_q[k] &&
         disp_uop_i[k].thread == alloc_thread_q));
  end

  // Completions land on occupied entries only
  logic [NumCompletions-1:0] comp_valid;
  rob_idx_t [NumCompletions-1:0] comp_idx;

  always_comb begin
    for (int unsigned p = 0; p < NumExecPorts; p++) begin
      comp_valid[p] = exec_result_i[p].valid;
      comp_idx[p]   = exec_result_i[p].rob_idx;
    end
    for (int unsigned p = 0; p < NumLoadResults; p++) begin
      comp_valid[NumExecPorts+p] = lq_complete_i[p].valid;
      comp_idx[NumExecPorts+p]   = lq_complete_i[p].rob_idx;
    end
    comp_valid[NumCompletions-1] = sq_complete_i.valid;
    comp_idx[NumCompletions-1]   = sq_complete_i.rob_idx;
  end

  for (genvar c = 0; c < NumCompletions; c++) begin : g_comp_checks
    a_completion_occupied :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        comp_valid[c] |-> occupied_any[comp_idx[c][EntryW-1:0]]);
  end

  for (genvar t = 0; t < Threads; t++) begin : g_thread_checks
    // A memory-order flush is asked for only by a head load that holds an LQ
    // entry, so a front-end exception is never flushed for another's mark
    a_order_flush_lq_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_req_o[t].valid && flush_req_o[t].reason inside {REASON_ORDER, REASON_SNOOP} &&
        slot_present[t][0] |-> slot_payload[t][0].lq_entry);

    a_no_commit_under_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_req_o[t].valid |-> take_count[t] == '0);

    // The head flags match the entry vectors on every occupied slot
    for (genvar j = 0; j < GroupWidth; j++) begin : g_slot_flag_checks
      a_slot_flags :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          dist_t'(j) < count_q[t] |->
          slot_done[t][j] == done_q[slot_idx[t][j][EntryW-1:0]] &&
          slot_exc[t][j] == exc_q[slot_idx[t][j][EntryW-1:0]] &&
          slot_mispredict[t][j] == mispredict_q[slot_idx[t][j][EntryW-1:0]]);
    end

    a_head_committed_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take_count[t] != '0 |-> (slot_ready[t][0] && done_q[slot_idx[t][0][EntryW-1:0]]));

  end

  // Commit slots: one store, one marker and the marker last
  logic [CommitWidth-1:0] commit_store;
  logic [CommitWidth-1:0] commit_marker;

  always_comb begin
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      commit_store[s]  = commit_o[s].valid && commit_o[s].is_store;
      commit_marker[s] = commit_o[s].valid && commit_o[s].op == OP_MARKER;
    end
  end

  a_one_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(commit_store));

  a_one_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(commit_marker));

  for (genvar s = 0; s < CommitWidth - 1; s++) begin : g_slot_checks
    a_marker_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_marker[s] |-> !commit_o[s+1].valid);

    a_slots_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_o[s+1].valid |-> commit_o[s].valid);

    // Consecutive slots of one thread hold consecutive entries
    a_commit_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (commit_o[s].valid && commit_o[s+1].valid && commit_o[s].thread == commit_o[s+1].thread)
        |-> out_slot[s+1] == out_slot[s] + 2'd1);

    // An AMO or SC is the last uop of its thread in the cycle
    a_nothing_after_atomic :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (commit_o[s].valid && commit_o[s].op inside {OP_AMO, OP_SC})
        |-> !(commit_o[s+1].valid && commit_o[s+1].thread == commit_o[s].thread));
  end

  for (genvar s = 0; s < CommitWidth; s++) begin : g_commit_checks
    a_commit_store_accepted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_store[s] |-> sb_can_accept_i[commit_o[s].thread[ThreadIdxW-1:0]]);

    a_commit_serial_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (commit_o[s].valid && is_serial(
        commit_o[s].op
    )) |-> sb_drained_i[commit_o[s].thread[ThreadIdxW-1:0]]);

    a_commit_active :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_o[s].valid |-> thread_active[commit_o[s].thread[ThreadIdxW-1:0]]);
  end

  // A committed move shares a register and has no scheduler-side work
  for (genvar s = 0; s < CommitWidth; s++) begin : g_move_commit_checks
    a_commit_move_dst :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_o[s].valid && commit_o[s].move |-> commit_o[s].dst.valid && !commit_o[s].is_load &&
        !commit_o[s].is_store && commit_o[s].op != OP_MARKER)
    else $error("committed move without a destination or with a memory op");
  end

  // A thread flush request holds its thread's commit until the flush
  logic [Threads-1:0] commit_thread;

  always_comb begin
    commit_thread = '0;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      if (out_valid[s]) commit_thread[out_thread[s][ThreadIdxW-1:0]] = 1'b1;
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_flush_commit_checks
    a_request_blocks_commit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit_block[t] |-> !commit_thread[t]);
  end
`endif

endmodule
