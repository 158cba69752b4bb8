// Newhaven-SMT rename, schedule, replay and load-store subsystem
//
// Groups are renamed in R1 and R2, written into the ROB, scheduler and
// load/store queues in D, and issued on seven ports. Loads and stores are
// ordered by the LQ and SQ, committed stores drain through the SB, and
// every partition and cap is set at run time by nh_reconfig through nh_regs.
module nh_smt
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type payload_t = logic [63:0],
    parameter type fe_tag_t = logic [31:0],
    parameter type ld_req_t = nh_ld_req_t,
    parameter type ld_rsp_t = nh_ld_rsp_t,
    parameter type st_req_t = nh_st_req_t,
    parameter type st_rsp_t = nh_st_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // APB3
    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  apb_addr_t        paddr_i,
    input  logic      [31:0] pwdata_i,
    output logic      [31:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,

    // Dispatch
    input  logic     [Cfg.threads-1:0]                 fe_valid_i,
    input  nh_uop_t  [Cfg.threads-1:0][GroupWidth-1:0] fe_uop_i,
    input  payload_t                                   fe_payload_i    [Cfg.threads][GroupWidth],
    input  fe_tag_t                                    fe_tag_i        [Cfg.threads][GroupWidth],
    output logic                                       fe_take_valid_o,
    output thread_t                                    fe_take_thread_o,
    output logic     [  GroupCntW-1:0]                 fe_take_count_o,
    output logic     [Cfg.threads-1:0]                 active_o,

    // Issue
    output nh_issue_t [NumIssuePorts-1:0] issue_o,
    output payload_t                      issue_payload_o[NumIssuePorts],

    // Execution results
    input  nh_exec_result_t [NumExecPorts-1:0] exec_result_i,
    input  nh_slot_req_t    [NumExecPorts-1:0] exec_slot_req_i,
    output logic            [NumExecPorts-1:0] exec_slot_gnt_o,

    // Address results
    input nh_addr_result_t [NumAddrPorts-1:0] addr_result_i,

    // Load results
    output nh_prf_write_t [NumLoadResults-1:0] load_result_o,

    // Commit
    output nh_commit_t [CommitWidth-1:0] commit_o,
    output fe_tag_t                      commit_tag_o[CommitWidth],

    // Flush and branch resolve
    output nh_flush_t   [ NumFlushes-1:0] flush_o,
    output fe_tag_t                       flush_tag_o[NumFlushes],
    output nh_resolve_t [NumResolves-1:0] resolve_o,

    // Cache load port
    output ld_req_t     ld_req_o [NumLoadPipes],
    input  ld_rsp_t     ld_rsp_i [NumLoadPipes],
    input  nh_ld_fill_t ld_fill_i,

    // Cache store port
    output st_req_t     st_req_o,
    input  st_rsp_t     st_rsp_i,
    input  nh_st_done_t st_done_i,

    // Snoops
    input nh_inval_t     inval_i,
    input nh_atomic_wr_t atomic_wr_i
);

  localparam int unsigned Threads = Cfg.threads;

  // Thread rotations wrap by masking
  if (Threads == 0 || (Threads & (Threads - 1)) != 0 || Threads > MaxThreads) begin : g_bad_threads
    $error("nh_smt: the thread count must be 1, 2 or 4");
  end

  // Configuration
  nh_regcfg_t shadow;
  nh_live_t live;
  logic cfg_commit;
  logic cfg_busy;
  logic cfg_done;
  logic [Threads-1:0] thread_stop;
  logic [Threads-1:0] quiesce_flush;
  logic [Threads-1:0] sb_release;
  logic [Threads-1:0] thread_restart;
  logic repartition;
  nh_rebuild_t rebuild;
  logic rebuild_done;

  // Rename, allocation and dispatch
  nh_alloc_t alloc;
  rob_idx_t [GroupWidth-1:0] alloc_rob_idx;
  lq_idx_t [GroupWidth-1:0] alloc_lq_idx;
  sq_idx_t [GroupWidth-1:0] alloc_sq_idx;
  cap_t [Threads-1:0] rob_avail;
  cap_t [Threads-1:0] lq_avail;
  cap_t [Threads-1:0] sq_avail;
  logic [Threads-1:0][GroupWidth-1:0] sched_room_a;
  logic [Threads-1:0][GroupWidth-1:0] sched_room;
  nh_ren_uop_t [GroupWidth-1:0] disp_uop;
  logic [GroupWidth-1:0] disp_raw_valid;
  payload_t disp_payload[GroupWidth];
  fe_tag_t disp_tag[GroupWidth];
  logic [Threads-1:0] r1_select;

  // Memory-dependence predictor
  pc_t [Threads-1:0][GroupWidth-1:0] r1_pc;
  nh_mdp_wait_t [GroupWidth-1:0] mdp_wait;
  logic [GroupWidth-1:0] mdp_wait_kept;
  nh_mdp_train_t mdp_train;
  mdp_cnt_t [Threads-1:0] mdp_load_wait;
  mdp_cnt_t [Threads-1:0] mdp_store_wait;
  mdp_cnt_t [Threads-1:0] mdp_train_drop;

  // Free lists
  logic fl_rd_valid;
  thread_t fl_rd_thread;
  preg_t [GroupWidth-1:0] fl_free_int;
  preg_t [GroupWidth-1:0] fl_free_fp;
  logic [Threads-1:0][PregW-1:0] fl_avail_int;
  logic [Threads-1:0][PregW-1:0] fl_avail_fp;
  logic fl_pop_valid;
  thread_t fl_pop_thread;
  logic [GroupWidth-1:0] fl_pop_int;
  logic [GroupWidth-1:0] fl_pop_fp;
  thread_t rmt_rd_thread;
  rclass_e rmt_rd_class;
  areg_t [GroupWidth-1:0] rmt_rd_areg;
  preg_t [GroupWidth-1:0] rmt_rd_preg;

  // Commit and recovery
  nh_commit_t [CommitWidth-1:0] commit;
  fe_tag_t commit_tag[CommitWidth];
  nh_flush_req_t [Threads-1:0] flush_req;
  fe_tag_t flush_req_tag[Threads];
  nh_flush_t [NumFlushes-1:0] flush;
  logic [Threads-1:0] flush_hit;
  logic [Threads-1:0] flush_all;
  br_mask_t [Threads-1:0] flush_kill;
  nh_resolve_t [NumResolves-1:0] resolve;
  rob_idx_t [Threads-1:0] rob_head;
  logic [Threads-1:0] rob_ord_valid;
  rob_idx_t [Threads-1:0] rob_ord_idx;
  logic [Threads-1:0] rob_empty;
  logic [Threads-1:0] rob_store_pending;
  logic [Threads-1:0] sb_stall;
  logic [Threads-1:0][GroupCntW-1:0] commit_count;

  // Scheduler and replay
  nh_ld_select_t [NumLoadPipes-1:0] ld_select;
  nh_wakeup_t [NumLoadPipes-1:0] spec_wakeup;
  shadow_t shadow_confirm;
  shadow_t shadow_poison;
  nh_ld_outcome_t [NumLoadPipes-1:0] ld_outcome;
  nh_wakeup_t ld_wakeup;
  logic [NumLoadPipes-1:0] ld_reserve;

  // Load and store queues, store buffer
  nh_complete_t [NumLoadResults-1:0] lq_complete;
  nh_complete_t sq_complete;
  logic [Cfg.lq_entries-1:0] lq_redo;
  logic [Cfg.lq_entries-1:0] lq_redo_snoop;
  nh_fwd_req_t [NumLoadPipes-1:0] fwd_req;
  nh_fwd_rsp_t [NumLoadPipes-1:0] sq_fwd_rsp;
  nh_fwd_rsp_t [NumLoadPipes-1:0] sb_fwd_rsp;
  nh_sb_enq_t sb_enq;
  nh_sb_perform_t sb_perform;
  logic [Threads-1:0] sb_can_accept;
  logic [Threads-1:0] sb_drained;
  logic [Threads-1:0] sb_empty;
  logic [Threads-1:0] lq_empty;
  logic [Threads-1:0] sq_empty;
  pc_t sq_st_addr_pc;

  logic [Cfg.sq_entries-1:0] sq_issued;
  sq_idx_t [GroupWidth-1:0] sq_alloc_pos;

  assign active_o  = live.active[Threads-1:0];
  assign flush_o   = flush;
  assign resolve_o = resolve;

  // Commit report register. The ports see every commit one cycle after the
  // units inside have acted on it, because the ROB's commit select leaves too
  // little of the cycle for the output delay. Flushes never clear it, since a
  // reported uop has already committed.
  logic [CommitWidth-1:0] commit_valid_q;
  nh_commit_t [CommitWidth-1:0] commit_data_q;
  fe_tag_t commit_tag_q[CommitWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= '0;
    end else begin
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        commit_valid_q[s] <= commit[s].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    commit_data_q <= commit;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      commit_tag_q[s] <= commit_tag[s];
    end
  end

  always_comb begin
    commit_o = commit_data_q;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      commit_o[s].valid = commit_valid_q[s];
      commit_tag_o[s]   = commit_tag_q[s];
    end
  end

  // Registers and reconfiguration
  nh_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .shadow_o        (shadow),
      .commit_o        (cfg_commit),
      .busy_i          (cfg_busy),
      .done_i          (cfg_done),
      .live_i          (live),
      .commit_count_i  (commit_count),
      .sb_stall_i      (sb_stall),
      .commit_i        (commit),
      .cnt_load_wait_i (mdp_load_wait),
      .cnt_store_wait_i(mdp_store_wait),
      .cnt_train_drop_i(mdp_train_drop)
  );

  nh_reconfig #(
      .Cfg(Cfg)
  ) u_reconfig (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .shadow_i           (shadow),
      .cfg_commit_i       (cfg_commit),
      .live_o             (live),
      .busy_o             (cfg_busy),
      .done_o             (cfg_done),
      .thread_stop_o      (thread_stop),
      .quiesce_flush_o    (quiesce_flush),
      .sb_release_o       (sb_release),
      .restart_o          (thread_restart),
      .repartition_o      (repartition),
      .rebuild_o          (rebuild),
      .rebuild_done_i     (rebuild_done),
      .rob_empty_i        (rob_empty),
      .rob_store_pending_i(rob_store_pending),
      .commit_i           (commit),
      .sb_drained_i       (sb_drained),
      .sb_empty_i         (sb_empty),
      .lq_empty_i         (lq_empty),
      .sq_empty_i         (sq_empty)
  );

  // Rename and free lists
  nh_rename #(
      .Cfg      (Cfg),
      .payload_t(payload_t),
      .fe_tag_t (fe_tag_t)
  ) u_rename (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .live_i          (live),
      .thread_stop_i   (thread_stop),
      .restart_i       (thread_restart),
      .fe_valid_i      (fe_valid_i),
      .fe_uop_i        (fe_uop_i),
      .fe_payload_i    (fe_payload_i),
      .fe_tag_i        (fe_tag_i),
      .fe_take_valid_o (fe_take_valid_o),
      .fe_take_thread_o(fe_take_thread_o),
      .fe_take_count_o (fe_take_count_o),
      .r1_select_o     (r1_select),
      .rob_avail_i     (rob_avail),
      .lq_avail_i      (lq_avail),
      .sq_avail_i      (sq_avail),
      .sched_room_a_i  (sched_room_a),
      .sched_room_i    (sched_room),
      .fl_avail_int_i  (fl_avail_int),
      .fl_avail_fp_i   (fl_avail_fp),
      .fl_rd_valid_o   (fl_rd_valid),
      .fl_rd_thread_o  (fl_rd_thread),
      .fl_free_int_i   (fl_free_int),
      .fl_free_fp_i    (fl_free_fp),
      .fl_pop_valid_o  (fl_pop_valid),
      .fl_pop_thread_o (fl_pop_thread),
      .fl_pop_int_o    (fl_pop_int),
      .fl_pop_fp_o     (fl_pop_fp),
      .alloc_o         (alloc),
      .alloc_rob_idx_i (alloc_rob_idx),
      .alloc_lq_idx_i  (alloc_lq_idx),
      .alloc_sq_idx_i  (alloc_sq_idx),
      .disp_uop_o      (disp_uop),
      .disp_raw_valid_o(disp_raw_valid),
      .disp_payload_o  (disp_payload),
      .disp_tag_o      (disp_tag),
      .commit_i        (commit),
      .flush_i         (flush),
      .flush_hit_i     (flush_hit),
      .flush_all_i     (flush_all),
      .flush_kill_i    (flush_kill),
      .resolve_i       (resolve),
      .rmt_rd_thread_i (rmt_rd_thread),
      .rmt_rd_class_i  (rmt_rd_class),
      .rmt_rd_areg_i   (rmt_rd_areg),
      .rmt_rd_preg_o   (rmt_rd_preg)
  );

  // Memory-dependence predictor beside rename
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        r1_pc[t][j] = fe_uop_i[t][j].pc;
      end
    end
  end

  nh_mdp #(
      .Cfg(Cfg)
  ) u_mdp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .live_i          (live),
      .ctrl_i          (live.mdp),
      .r1_pc_i         (r1_pc),
      .r1_select_i     (r1_select),
      .alloc_i         (alloc),
      .r2_sq_pos_i     (sq_alloc_pos),
      .st_issue_i      (issue_o[ISSUE_ST]),
      .flush_hit_i     (flush_hit),
      .flush_all_i     (flush_all),
      .flush_kill_i    (flush_kill),
      .sq_issued_i     (sq_issued),
      .d_wait_o        (mdp_wait),
      .d_wait_kept_i   (mdp_wait_kept),
      .train_i         (mdp_train),
      .cnt_load_wait_o (mdp_load_wait),
      .cnt_store_wait_o(mdp_store_wait),
      .cnt_train_drop_o(mdp_train_drop)
  );

  nh_freelist #(
      .Cfg(Cfg)
  ) u_freelist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (live),
      .rd_valid_i     (fl_rd_valid),
      .rd_thread_i    (fl_rd_thread),
      .free_int_o     (fl_free_int),
      .free_fp_o      (fl_free_fp),
      .avail_int_o    (fl_avail_int),
      .avail_fp_o     (fl_avail_fp),
      .pop_valid_i    (fl_pop_valid),
      .pop_thread_i   (fl_pop_thread),
      .pop_int_i      (fl_pop_int),
      .pop_fp_i       (fl_pop_fp),
      .alloc_i        (alloc),
      .commit_i       (commit),
      .flush_i        (flush),
      .rebuild_i      (rebuild),
      .rebuild_done_o (rebuild_done),
      .rmt_rd_thread_o(rmt_rd_thread),
      .rmt_rd_class_o (rmt_rd_class),
      .rmt_rd_areg_o  (rmt_rd_areg),
      .rmt_rd_preg_i  (rmt_rd_preg)
  );

  // Reorder buffer and recovery
  nh_rob #(
      .Cfg     (Cfg),
      .fe_tag_t(fe_tag_t)
  ) u_rob (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .live_i             (live),
      .repartition_i      (repartition),
      .alloc_i            (alloc),
      .alloc_rob_idx_o    (alloc_rob_idx),
      .rob_avail_o        (rob_avail),
      .disp_uop_i         (disp_uop),
      .disp_tag_i         (disp_tag),
      .exec_result_i      (exec_result_i),
      .lq_complete_i      (lq_complete),
      .sq_complete_i      (sq_complete),
      .lq_redo_i          (lq_redo),
      .lq_redo_snoop_i    (lq_redo_snoop),
      .sb_can_accept_i    (sb_can_accept),
      .sb_drained_i       (sb_drained),
      .commit_o           (commit),
      .commit_tag_o       (commit_tag),
      .commit_count_o     (commit_count),
      .sb_stall_o         (sb_stall),
      .flush_req_o        (flush_req),
      .flush_req_tag_o    (flush_req_tag),
      .flush_i            (flush),
      .quiesce_flush_i    (quiesce_flush),
      .rob_head_o         (rob_head),
      .rob_ord_valid_o    (rob_ord_valid),
      .rob_ord_idx_o      (rob_ord_idx),
      .rob_empty_o        (rob_empty),
      .rob_store_pending_o(rob_store_pending)
  );

  nh_recover #(
      .Cfg     (Cfg),
      .fe_tag_t(fe_tag_t)
  ) u_recover (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (live),
      .exec_result_i  (exec_result_i),
      .rob_head_i     (rob_head),
      .flush_req_i    (flush_req),
      .flush_req_tag_i(flush_req_tag),
      .flush_o        (flush),
      .flush_tag_o    (flush_tag_o),
      .resolve_o      (resolve),
      .flush_hit_o    (flush_hit),
      .flush_all_o    (flush_all),
      .flush_kill_o   (flush_kill)
  );

  // Scheduler and replay
  nh_sched #(
      .Cfg      (Cfg),
      .payload_t(payload_t)
  ) u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .live_i          (live),
      .repartition_i   (repartition),
      .alloc_i         (alloc),
      .sched_room_a_o  (sched_room_a),
      .sched_room_o    (sched_room),
      .disp_uop_i      (disp_uop),
      .disp_raw_valid_i(disp_raw_valid),
      .disp_payload_i  (disp_payload),
      .disp_wait_i     (mdp_wait),
      .sq_issued_i     (sq_issued),
      .disp_wait_kept_o(mdp_wait_kept),
      .issue_o         (issue_o),
      .issue_payload_o (issue_payload_o),
      .exec_slot_req_i (exec_slot_req_i),
      .exec_slot_gnt_o (exec_slot_gnt_o),
      .ld_select_o     (ld_select),
      .spec_wakeup_i   (spec_wakeup),
      .shadow_confirm_i(shadow_confirm),
      .shadow_poison_i (shadow_poison),
      .ld_wakeup_i     (ld_wakeup),
      .ld_reserve_i    (ld_reserve),
      .rob_head_i      (rob_head),
      .sb_drained_i    (sb_drained),
      .flush_i         (flush),
      .resolve_i       (resolve)
  );

  nh_replay #(
      .Cfg(Cfg)
  ) u_replay (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ld_select_i     (ld_select),
      .ld_outcome_i    (ld_outcome),
      .flush_i         (flush),
      .spec_wakeup_o   (spec_wakeup),
      .shadow_confirm_o(shadow_confirm),
      .shadow_poison_o (shadow_poison)
  );

  // Load queue, store queue and store buffer
  nh_lq #(
      .Cfg     (Cfg),
      .ld_req_t(ld_req_t),
      .ld_rsp_t(ld_rsp_t)
  ) u_lq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (live),
      .repartition_i  (repartition),
      .alloc_i        (alloc),
      .alloc_lq_idx_o (alloc_lq_idx),
      .lq_avail_o     (lq_avail),
      .lq_empty_o     (lq_empty),
      .disp_uop_i     (disp_uop),
      .addr_result_i  (addr_result_i),
      .ld_req_o       (ld_req_o),
      .ld_rsp_i       (ld_rsp_i),
      .ld_fill_i      (ld_fill_i),
      .fwd_req_o      (fwd_req),
      .sq_fwd_rsp_i   (sq_fwd_rsp),
      .sb_fwd_rsp_i   (sb_fwd_rsp),
      .sb_perform_i   (sb_perform),
      .inval_i        (inval_i),
      .atomic_wr_i    (atomic_wr_i),
      .rob_ord_valid_i(rob_ord_valid),
      .rob_ord_idx_i  (rob_ord_idx),
      .rob_head_i     (rob_head),
      .load_result_o  (load_result_o),
      .ld_wakeup_o    (ld_wakeup),
      .ld_outcome_o   (ld_outcome),
      .ld_reserve_o   (ld_reserve),
      .complete_o     (lq_complete),
      .redo_o         (lq_redo),
      .redo_snoop_o   (lq_redo_snoop),
      .st_addr_pc_i   (sq_st_addr_pc),
      .mdp_train_o    (mdp_train),
      .commit_i       (commit),
      .flush_i        (flush)
  );

  nh_sq #(
      .Cfg(Cfg)
  ) u_sq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .live_i        (live),
      .repartition_i (repartition),
      .alloc_i       (alloc),
      .alloc_sq_idx_o(alloc_sq_idx),
      .alloc_pos_o   (sq_alloc_pos),
      .sq_avail_o    (sq_avail),
      .sq_empty_o    (sq_empty),
      .disp_uop_i    (disp_uop),
      .st_addr_i     (addr_result_i[NumAddrPorts-1]),
      .complete_o    (sq_complete),
      .st_addr_pc_o  (sq_st_addr_pc),
      .st_issue_i    (issue_o[ISSUE_ST]),
      .issued_o      (sq_issued),
      .fwd_req_i     (fwd_req),
      .fwd_rsp_o     (sq_fwd_rsp),
      .commit_i      (commit),
      .sb_enq_o      (sb_enq),
      .flush_i       (flush)
  );

  nh_sb #(
      .Cfg     (Cfg),
      .st_req_t(st_req_t),
      .st_rsp_t(st_rsp_t)
  ) u_sb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .live_i      (live),
      .restart_i   (thread_restart),
      .release_i   (sb_release),
      .sb_enq_i    (sb_enq),
      .commit_i    (commit),
      .flush_i     (flush),
      .atomic_wr_i (atomic_wr_i),
      .can_accept_o(sb_can_accept),
      .drained_o   (sb_drained),
      .empty_o     (sb_empty),
      .fwd_req_i   (fwd_req),
      .fwd_rsp_o   (sb_fwd_rsp),
      .st_req_o    (st_req_o),
      .st_rsp_i    (st_rsp_i),
      .st_done_i   (st_done_i),
      .perform_o   (sb_perform)
  );

  // Assertions
`ifndef SYNTHESIS
  logic [CommitWidth-1:0] commit_valid;
  logic [CommitWidth-1:0] commit_valid_port;

  always_comb begin
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      commit_valid[s] = commit[s].valid;
      commit_valid_port[s] = commit_o[s].valid;
    end
  end

  a_commit_report_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_port == $past(commit_valid))
  else $error("commit port valid bits are not the internal ones of the cycle before");

  // No uop gets a wait while every thread's predictor is off
  logic [GroupWidth-1:0] mdp_wait_valid;

  always_comb begin
    for (int unsigned j = 0; j < GroupWidth; j++) mdp_wait_valid[j] = mdp_wait[j].valid;
  end

  a_mdp_off_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      live.mdp.enable
  ) == '0 |-> mdp_wait_valid == '0)
  else $error("predictor gave a wait with every thread disabled");

  // Every thread flush is asked for by the ROB head, which stops the thread's
  // commit from the cycle of the request, and nh_recover sends it no earlier
  // than three cycles later. So a thread flush never meets a commit of its
  // thread in its own cycle or the three before, and the free lists' flush in
  // the capture cycle of a commit is never reached from here.
  localparam int unsigned ThreadIdxW = (Threads > 1) ? $clog2(Threads) : 1;
  logic [Threads-1:0] commit_thread;
  logic [Threads-1:0] flush_thread;

  always_comb begin
    commit_thread = '0;
    flush_thread  = '0;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      if (commit[s].valid) commit_thread[commit[s].thread[ThreadIdxW-1:0]] = 1'b1;
    end
    for (int unsigned s = 0; s < NumFlushes; s++) begin
      if (flush[s].valid && flush[s].kind == FLUSH_THREAD) begin
        flush_thread[flush[s].thread[ThreadIdxW-1:0]] = 1'b1;
      end
    end
  end

  // Predictor ports of the LQ and SQ. A store issues once per allocation, so
  // its issued bit is still clear when it does.
  localparam int unsigned SqEntryW = $clog2(Cfg.sq_entries);
  localparam int unsigned StorePort = NumAddrPorts - 1;

  a_store_issues_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o[ISSUE_ST].valid |-> !sq_issued[
      issue_o[ISSUE_ST].sq_idx[SqEntryW-1:0]
  ])
  else $error("store issued from an SQ entry whose issued bit is set");

  a_train_after_store_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mdp_train.valid |-> $past(
      addr_result_i[StorePort].valid, 2
  ) && mdp_train.thread == $past(
      addr_result_i[StorePort].thread, 2
  ))
  else $error("training request without a store address two cycles before");

  for (genvar j = 0; j < GroupWidth; j++) begin : g_lane_checks
    a_store_position_lap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc.valid && alloc.uop_valid[j] |->
        sq_alloc_pos[j][SqIdxW-1:0] == alloc_sq_idx[j][SqIdxW-1:0] &&
        (alloc.is_store[j] || sq_alloc_pos[j] == alloc_sq_idx[j]))
    else $error("lane %0d SQ position differs from its allocation index", j);
  end

  for (genvar t = 0; t < Threads; t++) begin : g_thread_checks
    a_thread_flush_clear_of_commit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_thread[t] |-> !commit_thread[t] && !$past(
        commit_thread[t], 1
    ) && !$past(
        commit_thread[t], 2
    ) && !$past(
        commit_thread[t], 3
    ))
    else $error("thread %0d flushed within three cycles of its commit", t);
  end
`endif

endmodule
