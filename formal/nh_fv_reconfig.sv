// Formal harness of reconfiguration: the change bound and the stopped
// threads, from the APB port
//
// nh_regs, nh_reconfig, nh_sb and nh_freelist run as in nh_smt. A free APB
// master writes the shadows and NH_COMMIT whenever it likes, stores commit into
// the SB, and the cache answers hit, miss or retry and reports dones as the
// interface allows. We count the cycles of a change from the later of the
// accepted NH_COMMIT and the last store of a stopped thread performing, both
// seen at the ports, and require busy to drop before the count passes
// ChangeBound. We also check that a change stops exactly the threads whose
// partition it changes. The ROB, LQ and SQ are replaced by the contract
// stated below.
module nh_fv_reconfig
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgProof,
    parameter int unsigned ChangeBound = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus, shaped below into what the contract allows
    input logic                                            apb_go_i,
    input logic                                            apb_write_i,
    input logic          [                       3:0]      apb_pick_i,
    input logic          [                       3:0]      apb_data_i,
    input logic          [           CommitWidth-1:0]      commit_valid_i,
    input thread_t       [           CommitWidth-1:0]      commit_thread_i,
    input logic          [           CommitWidth-1:0][1:0] commit_op_i,
    input logic          [           CommitWidth-1:0]      commit_begin_i,
    input logic                                            store_dword_i,
    input logic          [                       1:0]      store_mask_i,
    input logic          [           Cfg.threads-1:0]      rob_empty_i,
    input logic          [           Cfg.threads-1:0]      rob_store_pending_i,
    input logic          [           Cfg.threads-1:0]      lq_empty_i,
    input logic          [           Cfg.threads-1:0]      sq_empty_i,
    input cache_status_e                                   st_status_i,
    input logic                                            done_valid_i,
    input logic          [$clog2(Cfg.sb_entries)-1:0]      done_slot_i,
    input preg_t         [            GroupWidth-1:0]      rmt_preg_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned Slots = Cfg.sb_entries;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned FlushBound = 16;
  localparam int unsigned CountW = 9;
  localparam int unsigned FlushW = $clog2(FlushBound + 1);
  localparam int unsigned PendW = $clog2(Slots + 1);

  typedef logic [CountW-1:0] count_t;
  typedef logic [FlushW-1:0] flush_wait_t;
  typedef logic [PendW-1:0] pend_t;

  // APB master: idle, setup, access, with the address drawn from a few
  // registers that bear on a change
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

  function automatic apb_addr_t apb_addr_of(logic [3:0] pick);
    case (pick)
      4'd0: return NH_SMT_MODE;
      4'd1: return NH_COMMIT;
      4'd2: return NH_THREAD_BASE + NH_DRAIN_OFS;
      4'd3: return NH_THREAD_BASE + NH_THREAD_STRIDE + NH_DRAIN_OFS;
      4'd4: return NH_THREAD_BASE + NH_CAP_SB_OFS;
      4'd5: return NH_THREAD_BASE + NH_THREAD_STRIDE + NH_CAP_SB_OFS;
      4'd6: return NH_THREAD_BASE + NH_THREAD_STRIDE + NH_CAP_ROB_OFS;
      4'd7: return NH_STATUS;
      4'd8: return NH_SCHED_POLICY;
      4'd9: return NH_THREAD_BASE + NH_CAP_ROB_OFS;
      4'd10: return NH_THREAD_BASE + NH_CAP_LQ_OFS;
      4'd11: return NH_THREAD_BASE + NH_THREAD_STRIDE + NH_CAP_SQ_OFS;
      4'd12: return NH_THREAD_BASE + NH_CAP_SCHED_OFS;
      4'd13: return NH_THREAD_BASE + NH_THREAD_STRIDE + NH_CAP_SCHED_OFS;
      4'd14: return NH_THREAD_BASE + NH_CAP_SQ_OFS;
      default: return NH_THREAD_BASE + NH_THREAD_STRIDE + NH_CAP_LQ_OFS;
    endcase
  endfunction

  // Byte masks from four patterns: disjoint, partial and full overlap
  function automatic byte_mask_t mask_of(logic [1:0] code);
    case (code)
      2'd0: return 8'h0F;
      2'd1: return 8'hF0;
      2'd2: return 8'h3C;
      default: return 8'hFF;
    endcase
  endfunction

  function automatic op_e op_of(logic [1:0] code);
    case (code)
      2'd1: return OP_STORE;
      2'd2: return OP_MARKER;
      2'd3: return OP_FENCE;
      default: return OP_ALU;
    endcase
  endfunction

  apb_phase_e apb_phase_q;
  logic apb_write_q;
  logic [3:0] apb_pick_q;
  logic [3:0] apb_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_phase_q <= APB_IDLE;
      apb_write_q <= 1'b0;
      apb_pick_q  <= '0;
      apb_data_q  <= '0;
    end else begin
      if (apb_phase_q == APB_SETUP) apb_phase_q <= APB_ACCESS;
      else if (apb_go_i) apb_phase_q <= APB_SETUP;
      else apb_phase_q <= APB_IDLE;
      if (apb_phase_q != APB_SETUP && apb_go_i) begin
        apb_write_q <= apb_write_i;
        apb_pick_q  <= apb_pick_i;
        apb_data_q  <= apb_data_i;
      end
    end
  end

  logic psel;
  logic penable;
  apb_addr_t paddr;
  logic [31:0] pwdata;
  assign psel = apb_phase_q != APB_IDLE;
  assign penable = apb_phase_q == APB_ACCESS;
  assign paddr = apb_addr_of(apb_pick_q);
  assign pwdata = 32'(apb_data_q);

  // Units under test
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
  logic [Threads-1:0] lq_empty;
  logic [Threads-1:0] sq_empty;
  logic [Threads-1:0] sb_can_accept;
  logic [Threads-1:0] sb_drained;
  logic [Threads-1:0] sb_empty;
  nh_commit_t [CommitWidth-1:0] commit;
  nh_sb_enq_t sb_enq;
  nh_st_req_t st_req;
  nh_st_rsp_t st_rsp;
  nh_st_done_t st_done;
  nh_fwd_rsp_t [NumLoadPipes-1:0] fwd_rsp;
  nh_sb_perform_t perform;
  thread_t rmt_thread;
  rclass_e rmt_class;
  areg_t [GroupWidth-1:0] rmt_areg;
  preg_t [GroupWidth-1:0] rmt_preg;
  preg_t [GroupWidth-1:0] free_int;
  preg_t [GroupWidth-1:0] free_fp;
  logic [Threads-1:0][PregW-1:0] avail_int;
  logic [Threads-1:0][PregW-1:0] avail_fp;

  nh_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (apb_write_q),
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
      .commit_i        ('0),
      .commit_count_i  ('0),
      .sb_stall_i      ('0),
      .cnt_load_wait_i ('0),
      .cnt_store_wait_i('0),
      .cnt_train_drop_i('0)
  );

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

  nh_sb #(
      .Cfg(Cfg)
  ) u_sb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .live_i      (live),
      .restart_i   (restart),
      .release_i   (sb_release),
      .sb_enq_i    (sb_enq),
      .commit_i    (commit),
      .flush_i     ('0),
      .atomic_wr_i ('0),
      .can_accept_o(sb_can_accept),
      .drained_o   (sb_drained),
      .empty_o     (sb_empty),
      .fwd_req_i   ('0),
      .fwd_rsp_o   (fwd_rsp),
      .st_req_o    (st_req),
      .st_rsp_i    (st_rsp),
      .st_done_i   (st_done),
      .perform_o   (perform)
  );

  // Every thread is stopped and idle during a rebuild, so the lists see no
  // renaming or commits here.
  nh_freelist #(
      .Cfg(Cfg)
  ) u_freelist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (live),
      .rd_valid_i     (1'b0),
      .rd_thread_i    ('0),
      .free_int_o     (free_int),
      .free_fp_o      (free_fp),
      .avail_int_o    (avail_int),
      .avail_fp_o     (avail_fp),
      .pop_valid_i    (1'b0),
      .pop_thread_i   ('0),
      .pop_int_i      ('0),
      .pop_fp_i       ('0),
      .alloc_i        ('0),
      .commit_i       ('0),
      .flush_i        ('0),
      .rebuild_i      (rebuild),
      .rebuild_done_o (rebuild_done),
      .rmt_rd_thread_o(rmt_thread),
      .rmt_rd_class_o (rmt_class),
      .rmt_rd_areg_o  (rmt_areg),
      .rmt_rd_preg_i  (rmt_preg)
  );

  // Environment state
  flush_wait_t [Threads-1:0] flush_wait_q;
  logic [Threads-1:0] idle_q;
  logic [Slots-1:0] miss_held_q;
  thread_t [Slots-1:0] miss_thread_q;

  // Environment, as the contract states it:
  // - APB3 transfers with a setup and an access phase, back to back or with
  //   idle cycles, and PREADY as the block drives it
  // - commits only for active threads with a non-empty ROB, at most one store
  //   and one marker per cycle, a marker last of its thread, a fence only with
  //   the thread's SB drained, and a store only when the SB can accept it (it
  //   enters the SB in the cycle it commits)
  // - a thread asked to flush for quiesce has an empty ROB, LQ and SQ within
  //   FlushBound cycles (this includes an issued AMO or SC at the head
  //   completing), and a stopped idle thread stays idle
  // - the cache answers every store request with hit, miss or retry, and
  //   reports at most one done per cycle, only for a slot it holds
  // - the committed maps read by a rebuild hold any registers of the class
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      logic idle_forced;
      idle_forced  = (quiesce_flush[t] && 32'(flush_wait_q[t]) >= FlushBound) || idle_q[t];
      rob_empty[t] = rob_empty_i[t] || idle_forced;
      lq_empty[t]  = lq_empty_i[t] || idle_forced;
      sq_empty[t]  = sq_empty_i[t] || idle_forced;
    end

    commit = '0;
    for (int unsigned c = 0; c < CommitWidth; c++) begin
      logic store_before;
      logic marker_before;
      logic thread_marker_before;
      thread_t thread;
      store_before = 1'b0;
      marker_before = 1'b0;
      thread_marker_before = 1'b0;
      thread = commit_thread_i[c] & thread_t'(Threads - 1);
      for (int unsigned k = 0; k < c; k++) begin
        if (commit[k].valid && commit[k].op == OP_STORE) store_before = 1'b1;
        if (commit[k].valid && commit[k].op == OP_MARKER) marker_before = 1'b1;
        if (commit[k].valid && commit[k].op == OP_MARKER && commit[k].thread == thread) begin
          thread_marker_before = 1'b1;
        end
      end
      commit[c].thread = thread;
      commit[c].op = op_of(commit_op_i[c]);
      commit[c].is_store = commit[c].op == OP_STORE;
      commit[c].marker_begin = commit_begin_i[c];
      commit[c].valid = commit_valid_i[c] && live.active[thread] && !rob_empty[thread[0]] &&
          !thread_marker_before;
      if (commit[c].op == OP_STORE && (store_before || !sb_can_accept[thread[0]])) begin
        commit[c].valid = 1'b0;
      end
      if (commit[c].op == OP_MARKER && marker_before) commit[c].valid = 1'b0;
      if (commit[c].op == OP_FENCE && !sb_drained[thread[0]]) commit[c].valid = 1'b0;
    end

    sb_enq = '0;
    for (int unsigned c = 0; c < CommitWidth; c++) begin
      if (commit[c].valid && commit[c].is_store) begin
        sb_enq.valid  = 1'b1;
        sb_enq.thread = commit[c].thread;
      end
    end
    sb_enq.paddr  = paddr_t'({store_dword_i, 3'b000});
    sb_enq.mask   = mask_of(store_mask_i);

    st_rsp.status = st_status_i == 2'd3 ? CACHE_RETRY : st_status_i;
    st_done.valid = done_valid_i && miss_held_q[done_slot_i];
    st_done.slot  = sb_idx_t'(done_slot_i);

    for (int unsigned k = 0; k < GroupWidth; k++) begin
      rmt_preg[k] = 32'(rmt_preg_i[k]) < Cfg.int_pregs ? rmt_preg_i[k] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_wait_q <= '0;
      idle_q <= '0;
      miss_held_q <= '0;
      miss_thread_q <= '0;
    end else begin
      idle_q <= thread_stop & rob_empty & lq_empty & sq_empty;
      for (int unsigned t = 0; t < Threads; t++) begin
        if (!quiesce_flush[t]) flush_wait_q[t] <= '0;
        else if (32'(flush_wait_q[t]) < FlushBound) flush_wait_q[t] <= flush_wait_q[t] + 1'b1;
      end
      if (st_done.valid) miss_held_q[done_slot_i] <= 1'b0;
      if (st_req.valid && st_rsp.status == CACHE_MISS) begin
        miss_held_q[st_req.slot[SlotW-1:0]]   <= 1'b1;
        miss_thread_q[st_req.slot[SlotW-1:0]] <= st_req.thread;
      end
    end
  end

  // Stores of each thread in the SB and not yet performed, counted from the
  // store commits and the cache port
  pend_t [Threads-1:0] pending_q;
  logic  [Threads-1:0] store_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        pending_q[t] <= pending_q[t] + pend_t'(sb_enq.valid && sb_enq.thread == thread_t'(t)) -
            pend_t'(st_req.valid && st_rsp.status == CACHE_HIT && st_req.thread == thread_t'(t)) -
            pend_t'(st_done.valid && miss_thread_q[done_slot_i] == thread_t'(t));
      end
    end
  end

  // A store counts as outstanding from the cycle it commits
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      store_pending[t] = pending_q[t] != '0 || (sb_enq.valid && sb_enq.thread == thread_t'(t));
    end
  end

  // Cycles of the change since the later of the accepted NH_COMMIT and the
  // last store of a stopped thread performing. Reset starts the default build.
  logic   commit_accepted;
  count_t change_q;

  assign commit_accepted = psel && penable && apb_write_q && paddr == NH_COMMIT &&
      apb_data_q[0] && pready && !pslverr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q <= '0;
    end else if (commit_accepted || |(thread_stop & store_pending)) begin
      change_q <= '0;
    end else if (busy && change_q != '1) begin
      change_q <= change_q + 1'b1;
    end else if (!busy) begin
      change_q <= '0;
    end
  end

  logic bound_ok;
  assign bound_ok = !busy || 32'(change_q) <= ChangeBound;

  // Strengthening invariants for the induction. Each holds in every
  // reachable state, and the invariants task proves them on their own before
  // the bound task assumes them. Together they rule out the unreachable states
  // in which a change could wait forever without the count restarting: a
  // sequence that waits on a thread it never started, a rebuild wait with the
  // free lists idle, or an SB whose own view of unperformed stores differs
  // from the one counted at its ports. The state codes below copy the enums
  // of nh_reconfig and nh_freelist, which the proof front end cannot name
  // across the hierarchy.
  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StQuiesce = 3'd1;
  localparam logic [2:0] StRebuildWait = 3'd4;
  localparam logic [2:0] QIdle = 3'd0;
  localparam logic [2:0] QReady = 3'd5;
  localparam logic [1:0] RbIdle = 2'd0;
  localparam logic [1:0] RbWalk = 2'd3;

  function automatic pend_t unperformed_of(int unsigned thread);
    pend_t total;
    total = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      if (u_sb.slot_valid_q[i] && !u_sb.slot_performed_q[i] && !u_sb.slot_done_held_q[i] &&
          u_sb.slot_thread_q[i] == thread_t'(thread)) begin
        total = total + 1'b1;
      end
    end
    return total;
  endfunction

  logic control_ok;
  logic rebuild_ok;
  logic slots_ok;
  logic helpers_ok;

  always_comb begin
    control_ok = 1'b1;
    rebuild_ok = 1'b1;
    slots_ok   = 1'b1;

    // Change sequence and per-thread quiesce
    if (u_reconfig.busy_q != (3'(u_reconfig.state_q) != StIdle)) control_ok = 1'b0;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (!(3'(u_reconfig.qstate_q[t]) inside {QIdle, QReady}) &&
          3'(u_reconfig.state_q) != StQuiesce) begin
        control_ok = 1'b0;
      end
      if (3'(u_reconfig.qstate_q[t]) == QReady && 3'(u_reconfig.state_q) == StIdle) begin
        control_ok = 1'b0;
      end
      if (3'(u_reconfig.state_q) == StQuiesce && u_reconfig.affected_q[t] &&
          3'(u_reconfig.qstate_q[t]) == QIdle) begin
        control_ok = 1'b0;
      end
      if (3'(u_reconfig.qstate_q[t]) != QIdle && !u_reconfig.affected_q[t]) control_ok = 1'b0;
      if (3'(u_reconfig.qstate_q[t]) > QReady) control_ok = 1'b0;
    end
    if (3'(u_reconfig.state_q) > 3'd6) control_ok = 1'b0;

    // Rebuild handshake
    if ((3'(u_reconfig.state_q) == StRebuildWait) != (2'(u_freelist.state_q) != RbIdle)) begin
      rebuild_ok = 1'b0;
    end
    if (2'(u_freelist.state_q) == RbWalk && !u_reconfig.rebuild_seen_low_q) rebuild_ok = 1'b0;
    if (u_freelist.mark_group_q != '0) rebuild_ok = 1'b0;

    // SB slots against the port-side counts
    for (int unsigned t = 0; t < Threads; t++) begin
      if (pending_q[t] != unperformed_of(t)) slots_ok = 1'b0;
    end
    for (int unsigned i = 0; i < Slots; i++) begin
      if (u_sb.slot_valid_q[i] && 32'(u_sb.slot_thread_q[i]) >= Threads) slots_ok = 1'b0;
      if (miss_held_q[i] != (u_sb.slot_valid_q[i] && u_sb.slot_miss_q[i] &&
                             !u_sb.slot_performed_q[i] && !u_sb.slot_done_held_q[i])) begin
        slots_ok = 1'b0;
      end
      if (miss_held_q[i] && miss_thread_q[i] != u_sb.slot_thread_q[i]) slots_ok = 1'b0;
      if (u_sb.slot_done_held_q[i] && !(u_sb.slot_valid_q[i] && u_sb.slot_performed_q[i] &&
                                        !u_sb.slot_miss_q[i])) begin
        slots_ok = 1'b0;
      end
      if (u_sb.request_vec_q[i] != (u_sb.request_q.valid && 32'(u_sb.request_q.slot) == i)) begin
        slots_ok = 1'b0;
      end
      if (u_sb.request_vec_q[i] && !(u_sb.slot_valid_q[i] && !u_sb.slot_performed_q[i] &&
                                     !u_sb.slot_miss_q[i] && (u_sb.block_q[i] & u_sb.unperformed) == '0 &&
                                     u_sb.request_q.thread == u_sb.slot_thread_q[i])) begin
        slots_ok = 1'b0;
      end
      // Age order: within a thread, of any two entries exactly one is older
      for (int unsigned j = 0; j < Slots; j++) begin
        if (u_sb.slot_valid_q[i] && u_sb.older_q[i][j] && !(u_sb.slot_valid_q[j] &&
                                                            u_sb.slot_thread_q[i] == u_sb.slot_thread_q[j])) begin
          slots_ok = 1'b0;
        end
        if (u_sb.slot_valid_q[i] && u_sb.slot_valid_q[j]) begin
          if (u_sb.slot_thread_q[i] == u_sb.slot_thread_q[j] &&
              u_sb.older_q[i][j] == (i == j || u_sb.older_q[j][i])) begin
            slots_ok = 1'b0;
          end
        end
      end
    end
    if (u_sb.request_q.valid && u_sb.request_vec_q == '0) slots_ok = 1'b0;
    if ($countones(u_sb.slot_done_held_q) > 1) slots_ok = 1'b0;
    if (u_sb.slot_done_held_q != '0 && u_sb.request_q.valid) slots_ok = 1'b0;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (32'(u_reconfig.quiet_q[t]) > u_reconfig.QuietCycles) control_ok = 1'b0;
      if (3'(u_reconfig.qstate_q[t]) != QIdle && !thread_stop[t]) control_ok = 1'b0;
      if (32'(flush_wait_q[t]) > FlushBound) control_ok = 1'b0;
    end
    // Room and drain summaries that the SB holds in flops
    if (u_sb.any_free_q != |u_sb.free_slots || u_sb.any_evict_q != |u_sb.evictable) begin
      slots_ok = 1'b0;
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      if (u_sb.own_evict_q[t] != |(u_sb.evictable & u_sb.thread_slots[t])) slots_ok = 1'b0;
      if (u_sb.drained_q[t] != !(|(u_sb.thread_slots[t] & ~u_sb.slot_performed_q))) begin
        slots_ok = 1'b0;
      end
    end
    helpers_ok = control_ok && rebuild_ok && slots_ok;
  end

  // Budgets of the count in each step of a change. They are generous proof
  // aids, not requirements: each holds because the step ends within a few
  // cycles or is timed by a counter of the controller or of the harness, so
  // the induction that proves them with the bound need only look back a few
  // cycles. With the controller's 16 quiet cycles the largest budget is 102,
  // far below ChangeBound.
  localparam logic [2:0] QCommit = 3'd1;
  localparam logic [2:0] QFlush = 3'd2;
  localparam logic [2:0] QDrain = 3'd3;
  localparam logic [2:0] QRelease = 3'd4;
  localparam int unsigned LagBudget = 12;

  int unsigned flush_budget;
  int unsigned drain_budget;
  int unsigned release_budget;
  int unsigned quiesce_budget;
  int unsigned change_budget;
  logic budget_ok;

  always_comb begin
    flush_budget = u_reconfig.QuietCycles + LagBudget + 2;
    drain_budget = flush_budget + FlushBound + LagBudget + 2;
    release_budget = drain_budget + 8;
    quiesce_budget = release_budget + 2;
    change_budget = quiesce_budget + 32;

    budget_ok = 1'b1;
    for (int unsigned t = 0; t < Threads; t++) begin
      case (3'(u_reconfig.qstate_q[t]))
        QCommit:  if (32'(change_q) > 32'(u_reconfig.quiet_q[t]) + LagBudget) budget_ok = 1'b0;
        QFlush:   if (32'(change_q) > flush_budget + 32'(flush_wait_q[t])) budget_ok = 1'b0;
        QDrain:   if (32'(change_q) > drain_budget) budget_ok = 1'b0;
        QRelease: if (32'(change_q) > release_budget) budget_ok = 1'b0;
        default:  ;
      endcase
    end
    if (3'(u_reconfig.state_q) == StQuiesce && 32'(change_q) > quiesce_budget) budget_ok = 1'b0;
    if (busy && 32'(change_q) > change_budget) budget_ok = 1'b0;
  end

  // Stopped threads of a change, from our own model of the shadow and live
  // configuration kept at the APB port. A mode change stops every thread
  // active before or after it, a cap change only an active thread whose
  // applied cap changes, and a policy change nothing. A cap is compared as
  // applied, after the default and the clamp, so writing a thread's default
  // cap over 0 stops nothing.
  localparam int unsigned MinCap = 4;
  localparam int unsigned NumCapKinds = 5;

  typedef cap_t [NumCapKinds-1:0] cap_set_t;

  typedef struct packed {
    smt_mode_e mode;
    cap_set_t [Threads-1:0] caps;
  } model_cfg_t;

  // Partition or pool of each cap kind (ROB, LQ, SQ, scheduler, SB) and the
  // default that a cap of 0 selects
  function automatic int unsigned cap_high(int unsigned kind, int unsigned shift);
    case (kind)
      0: return Cfg.rob_entries >> shift;
      1: return Cfg.lq_entries >> shift;
      2: return Cfg.sq_entries >> shift;
      3: return 2 * Cfg.sched_half_entries;
      default: return Cfg.sb_entries;
    endcase
  endfunction

  function automatic int unsigned cap_default(int unsigned kind, int unsigned shift);
    return kind >= 3 ? cap_high(kind, shift) >> shift : cap_high(kind, shift);
  endfunction

  function automatic cap_t cap_applied(cap_t written, int unsigned kind, smt_mode_e mode);
    int unsigned shift;
    int unsigned high;
    int unsigned low;
    shift = mode == SMT2 ? 1 : 0;
    high  = cap_high(kind, shift);
    low   = kind == 4 ? 1 : (high < MinCap ? high : MinCap);
    if (written == '0) return cap_t'(cap_default(kind, shift));
    if (32'(written) < low) return cap_t'(low);
    if (32'(written) > high) return cap_t'(high);
    return written;
  endfunction

  function automatic logic [Threads-1:0] active_of(smt_mode_e mode);
    return mode == SMT2 ? Threads'(2'b11) : Threads'(2'b01);
  endfunction

  function automatic model_cfg_t applied_of(model_cfg_t written);
    model_cfg_t applied;
    applied.mode = written.mode;
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned kind = 0; kind < NumCapKinds; kind++) begin
        applied.caps[t][kind] = cap_applied(written.caps[t][kind], kind, written.mode);
      end
    end
    return applied;
  endfunction

  function automatic model_cfg_t model_of_live(nh_live_t cfg);
    model_cfg_t model;
    model.mode = cfg.smt_mode;
    for (int unsigned t = 0; t < Threads; t++) begin
      model.caps[t] = {
        cfg.cap_sb[t], cfg.cap_sched[t], cfg.cap_sq[t], cfg.cap_lq[t], cfg.cap_rob[t]
      };
    end
    return model;
  endfunction

  function automatic model_cfg_t model_of_regs(nh_regcfg_t cfg);
    model_cfg_t model;
    model.mode = cfg.smt_mode;
    for (int unsigned t = 0; t < Threads; t++) begin
      model.caps[t] = {
        cfg.cap_sb[t], cfg.cap_sched[t], cfg.cap_sq[t], cfg.cap_lq[t], cfg.cap_rob[t]
      };
    end
    return model;
  endfunction

  model_cfg_t written_q;
  model_cfg_t applied_q;
  logic commit_seen_q;
  logic [Threads-1:0] stop_expect_q;

  // Register and cap kind of the APB address, as the register map places them
  logic apb_write_done;
  logic [Threads-1:0][NumCapKinds-1:0] cap_hit;
  logic mode_hit;

  always_comb begin
    apb_write_done = psel && penable && apb_write_q && pready;
    mode_hit = paddr == NH_SMT_MODE;
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned kind = 0; kind < NumCapKinds; kind++) begin
        cap_hit[t][kind] = paddr == NH_THREAD_BASE + apb_addr_t'(t) * NH_THREAD_STRIDE +
            apb_addr_t'(4 * kind);
      end
    end
  end

  // The change asked for at the cycle the controller sees NH_COMMIT
  logic mode_change;
  logic [Threads-1:0] cap_change;
  logic [Threads-1:0] stop_expect;
  model_cfg_t request;

  always_comb begin
    request = applied_of(written_q);
    mode_change = request.mode != applied_q.mode;
    for (int unsigned t = 0; t < Threads; t++) begin
      cap_change[t] = request.caps[t] != applied_q.caps[t];
    end
    stop_expect = mode_change ? (active_of(applied_q.mode) | active_of(request.mode)) :
        (active_of(applied_q.mode) & cap_change);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q.mode <= SMT1;
      written_q.caps <= '0;
      applied_q <= applied_of('{mode: SMT1, caps: '0});
      commit_seen_q <= 1'b0;
      stop_expect_q <= '1;
    end else begin
      commit_seen_q <= commit_accepted;
      if (commit_seen_q) begin
        applied_q <= request;
        stop_expect_q <= stop_expect;
      end
      // SMT4 is reserved at two threads
      if (apb_write_done && mode_hit && apb_data_q[2:0] inside {3'd1, 3'd2}) begin
        written_q.mode <= smt_mode_e'(apb_data_q[2:0]);
      end
      for (int unsigned t = 0; t < Threads; t++) begin
        for (int unsigned kind = 0; kind < NumCapKinds; kind++) begin
          if (apb_write_done && cap_hit[t][kind]) written_q.caps[t][kind] <= cap_t'(apb_data_q);
        end
      end
    end
  end

  // The reset build stops every thread until it ends
  logic stop_ok;
  assign stop_ok = thread_stop == (busy ? stop_expect_q : '0);

  // Our model against the registers and the controller. Between the accepted
  // NH_COMMIT and the end of the change the target is the new configuration,
  // and outside the quiesce and apply steps the live one is too.
  localparam logic [2:0] StApply = 3'd2;

  logic model_ok;
  model_cfg_t live_model;
  model_cfg_t target_model;
  logic [Threads-1:0] live_active;
  logic [Threads-1:0] target_active;

  always_comb begin
    model_ok = 1'b1;
    if (!(written_q.mode inside {SMT1, SMT2}) || !(applied_q.mode inside {SMT1, SMT2})) begin
      model_ok = 1'b0;
    end
    if (model_of_regs(u_regs.shadow_q) != written_q) model_ok = 1'b0;
    if (commit_seen_q != cfg_commit || (commit_seen_q && busy)) model_ok = 1'b0;
    live_model   = model_of_live(u_reconfig.live_q);
    target_model = model_of_live(u_reconfig.target_q);
    if (busy && target_model != applied_q) model_ok = 1'b0;
    if (!(3'(u_reconfig.state_q) inside {StQuiesce, StApply}) && live_model != applied_q) begin
      model_ok = 1'b0;
    end
    live_active   = u_reconfig.live_q.active[Threads-1:0];
    target_active = u_reconfig.target_q.active[Threads-1:0];
    if (live_active != active_of(live_model.mode)) model_ok = 1'b0;
    if (target_active != active_of(target_model.mode)) model_ok = 1'b0;
    if (busy && !u_reconfig.mode_change_q && u_reconfig.affected_q != stop_expect_q) begin
      model_ok = 1'b0;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !init_q);
    // The invariants are proved on their own, then assumed by the bound proof
    if (rst_ni) begin
`ifdef CHECK_RECONFIG_STOP
      assert (control_ok);
      assert (model_ok);
      assert (stop_ok);
`elsif CHECK_RECONFIG_INVARIANTS
      assert (control_ok);
      assert (rebuild_ok);
      assert (slots_ok);
`else
      assume (helpers_ok);
      assert (budget_ok);
      assert (bound_ok);
`endif
    end
  end
`else
  // The count moves by one a cycle, so it can only pass the bound from it
  a_reconfig_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy && 32'(change_q) == ChangeBound && !commit_accepted && !(|(thread_stop & store_pending))
        |=> !busy);

  a_reconfig_helpers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) helpers_ok);

  a_reconfig_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_ok);

  a_reconfig_stop_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_ok);

  a_reconfig_budgets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) budget_ok);
`endif

endmodule
