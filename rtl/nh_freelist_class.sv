// One register class of the free list
//
// The class keeps one array cut into a circular list per thread partition.
// Rename pops from the head of one thread, and a committed head follows the
// pops that have committed so a thread flush can give back the rest. Commit
// releases superseded mappings to the reference counts and adds the shares
// of eliminated moves, and the pushes of the freed registers go to the tail
// of each thread. A branch checkpoint saves
// the head, and the rebuild refills the lists from the registers that no
// continuing thread keeps mapped.
module nh_freelist_class
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter rclass_e Class = RC_INT,
    parameter int unsigned NumRegs = Cfg.int_pregs,
    parameter int unsigned NumAregs = Cfg.int_aregs
) (
    input logic clk_i,
    input logic rst_ni,

    input logic built_i,

    input  logic                                   rd_valid_i,
    input  thread_t                                rd_thread_i,
    output preg_t     [ GroupWidth-1:0]            free_o,
    output logic      [Cfg.threads-1:0][PregW-1:0] avail_o,
    input  logic                                   pop_valid_i,
    input  thread_t                                pop_thread_i,
    input  logic      [ GroupWidth-1:0]            pop_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the checkpoint fields of the allocation are needed here
    input  nh_alloc_t                              alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input nh_commit_t [CommitWidth-1:0] commit_i,
    input nh_flush_t  [ NumFlushes-1:0] flush_i,

    input  logic                     clear_i,
    input  logic    [           1:0] shift_i,
    input  logic                     mark_valid_i,
    input  thread_t                  mark_thread_i,
    input  logic    [GroupWidth-1:0] mark_areg_valid_i,
    input  preg_t   [GroupWidth-1:0] mark_preg_i,
    input  logic                     walk_start_i,
    output logic                     walk_busy_o,
    output logic                     mark_busy_o,
    output logic                     counts_idle_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned ThreadIdxW = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned Slots = NumRegs - 1;
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned Ckpts = Cfg.ckpts;
  localparam int unsigned CkptIdxW = (Ckpts > 1) ? $clog2(Ckpts) : 1;
  localparam int unsigned MaxShift = (Threads > 1) ? $clog2(Threads) : 0;
  localparam int unsigned MinQuota = Slots >> MaxShift;
  // Integer x0 is never mapped, so it never takes a register from the quota
  localparam int unsigned MaxOwned = (Class == RC_INT) ? NumAregs - 1 : NumAregs;

  // Pop and commit counters wrap at twice the largest list, so their
  // difference is always the number of registers in flight.
  typedef logic [PregW:0] seq_t;
  typedef logic [ThreadIdxW-1:0] tidx_t;

  // Sizes must leave every thread at least one group of free registers
  // after its mapped ones.
  if (MinQuota < MaxOwned + GroupWidth) begin : g_size_check
    $error("free-list partition too small for this configuration");
  end

  function automatic preg_t wrap_add(preg_t ptr, logic [PregW-1:0] step, preg_t limit,
                                     preg_t quota);
    logic [PregW:0] sum;
    sum = {1'b0, ptr} + {1'b0, step};
    if (sum >= {1'b0, limit}) sum = sum - {1'b0, quota};
    return sum[PregW-1:0];
  endfunction


  // Partition geometry, fixed at each rebuild
  preg_t quota_q;
  preg_t [Threads-1:0] base_q;
  preg_t [Threads-1:0] limit_q;
  logic [Threads-1:0] part_q;

  // List state per thread
  preg_t [Threads-1:0] head_q;
  preg_t [Threads-1:0] commit_head_q;
  preg_t [Threads-1:0] tail_q;
  logic [Threads-1:0][PregW-1:0] count_q;
  seq_t [Threads-1:0] pop_seq_q;
  seq_t [Threads-1:0] commit_seq_q;

  preg_t [Threads-1:0] head_d;
  preg_t [Threads-1:0] commit_head_d;
  preg_t [Threads-1:0] tail_d;
  logic [Threads-1:0][PregW-1:0] count_d;
  seq_t [Threads-1:0] pop_seq_d;
  seq_t [Threads-1:0] commit_seq_d;

  // Checkpointed heads
  preg_t [Ckpts-1:0] snap_head_q;
  seq_t [Ckpts-1:0] snap_seq_q;

  preg_t list_q[Slots];

  // Rebuild state
  logic [NumRegs-1:0] owned;
  logic [Threads-1:0][PregW-1:0] owned_count;
  logic walking;
  logic [GroupWidth-1:0] walk_write;
  preg_t [GroupWidth-1:0] walk_addr;
  preg_t [GroupWidth-1:0] walk_data;

  // Pops of this cycle
  tidx_t pop_idx;
  logic [GroupCntW-1:0] pop_total;
  logic [GroupCntW-1:0] pop_to_ckpt;

  assign pop_idx   = pop_thread_i[ThreadIdxW-1:0];
  assign pop_total = pop_valid_i ? nh_group_count(pop_i) : '0;

  always_comb begin
    logic [GroupWidth-1:0] upto;
    for (int unsigned j = 0; j < GroupWidth; j++) upto[j] = (j <= 32'(alloc_i.ckpt_slot));
    pop_to_ckpt = (pop_valid_i && pop_thread_i == alloc_i.thread) ? nh_group_count(pop_i & upto) :
        '0;
  end

  // Commit releases, increments and committed pops, captured. An eliminated
  // move popped nothing, so it does not advance the committed head.
  logic [CommitWidth-1:0] dst_slot;
  logic [CommitWidth-1:0] rel_slot;
  logic [CommitWidth-1:0] inc_slot;
  logic [CommitWidth-1:0] adv_slot;
  logic [Threads-1:0][GroupCntW-1:0] adv_count;
  logic [Threads-1:0] thread_flush_now;

  always_comb begin
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      dst_slot[s] = commit_i[s].valid && commit_i[s].dst.valid && commit_i[s].dst.rclass == Class;
      adv_slot[s] = dst_slot[s] && !commit_i[s].move;
      rel_slot[s] = dst_slot[s] && commit_i[s].old_dst != '0;
      inc_slot[s] = dst_slot[s] && commit_i[s].move && commit_i[s].dst.idx != '0;
    end

    adv_count = '0;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (commit_i[s].thread == thread_t'(t) && adv_slot[s]) adv_count[t] = adv_count[t] + 1'b1;
      end
    end

    for (int unsigned t = 0; t < Threads; t++) begin
      thread_flush_now[t] = 1'b0;
      for (int unsigned f = 0; f < NumFlushes; f++) begin
        if (flush_i[f].valid && flush_i[f].thread == thread_t'(t) && flush_i[f].kind == FLUSH_THREAD)
          thread_flush_now[t] = 1'b1;
      end
    end
  end

  // The commit outputs arrive late in the cycle, so a commit is applied to
  // the lists one cycle after it leaves the ROB. A thread flush in the
  // capture cycle has already rewound the pop head to the committed head
  // without these commits, so follow_q moves the pop head along with the
  // pending advance.
  logic [CommitWidth-1:0] rel_slot_q;
  logic [CommitWidth-1:0] inc_slot_q;
  thread_t [CommitWidth-1:0] lane_thread_q;
  preg_t [CommitWidth-1:0] rel_preg_q;
  preg_t [CommitWidth-1:0] inc_preg_q;
  logic [Threads-1:0][GroupCntW-1:0] adv_count_q;
  logic [Threads-1:0] follow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_slot_q    <= '0;
      inc_slot_q    <= '0;
      lane_thread_q <= '0;
      rel_preg_q    <= '0;
      inc_preg_q    <= '0;
      adv_count_q   <= '0;
      follow_q      <= '0;
    end else begin
      rel_slot_q  <= rel_slot;
      inc_slot_q  <= inc_slot;
      adv_count_q <= adv_count;
      follow_q    <= thread_flush_now;
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        lane_thread_q[s] <= commit_i[s].thread;
        rel_preg_q[s]    <= commit_i[s].old_dst;
        inc_preg_q[s]    <= commit_i[s].dst.idx;
      end
    end
  end

  // Reference counts. A release decides its push in the cycle after the
  // commit register and reaches the tail from the unit's push register, a
  // cycle after the committed-head advance. The counts run whatever the
  // move enables are, because a committed map can share registers after its
  // thread's enable is cleared.
  logic [CommitWidth-1:0] push;
  preg_t [CommitWidth-1:0] push_preg;
  thread_t [CommitWidth-1:0] push_thread;
  logic [CommitWidth-1:0][GroupCntW-1:0] push_rank;
  logic [Threads-1:0][GroupCntW-1:0] push_count;
  logic [NumRegs-1:0][$clog2(NumAregs)-1:0] ref_count;

  nh_refcount #(
      .Cfg     (Cfg),
      .Class   (Class),
      .NumRegs (NumRegs),
      .NumAregs(NumAregs)
  ) u_refcount (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lane_thread_i  (lane_thread_q),
      .lane_inc_i     (inc_slot_q),
      .lane_inc_preg_i(inc_preg_q),
      .lane_rel_i     (rel_slot_q),
      .lane_rel_preg_i(rel_preg_q),
      .push_o         (push),
      .push_preg_o    (push_preg),
      .push_thread_o  (push_thread),
      .push_rank_o    (push_rank),
      .push_count_o   (push_count),
      .walk_start_i   (walk_start_i),
      .keep_i         (owned),
      .idle_o         (counts_idle_o),
      .count_o        (ref_count)
  );

  logic [Threads-1:0][GroupCntW-1:0] follow;
  preg_t [Threads-1:0] head_now;
  seq_t [Threads-1:0] pop_seq_now;
  logic [Threads-1:0][PregW-1:0] count_now;
  preg_t [CommitWidth-1:0] push_addr;
  tidx_t [CommitWidth-1:0] push_idx;

  always_comb begin
    for (int unsigned s = 0; s < CommitWidth; s++) push_idx[s] = push_thread[s][ThreadIdxW-1:0];
    for (int unsigned t = 0; t < Threads; t++) begin
      follow[t] = follow_q[t] ? adv_count_q[t] : '0;
      head_now[t] = wrap_add(head_q[t], PregW'(follow[t]), limit_q[t], quota_q);
      pop_seq_now[t] = pop_seq_q[t] + seq_t'(follow[t]);
      count_now[t] = count_q[t] - PregW'(follow[t]);
    end
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      push_addr[s] =
          wrap_add(tail_q[push_idx[s]], PregW'(push_rank[s]), limit_q[push_idx[s]], quota_q);
    end
  end

  // Next list pointers
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      logic branch_flush;
      ckpt_t branch_ckpt;
      preg_t snap_head;
      seq_t snap_seq;
      logic [GroupCntW-1:0] pops;
      logic [PregW-1:0] killed;

      branch_flush = 1'b0;
      branch_ckpt  = '0;
      for (int unsigned f = 0; f < NumFlushes; f++) begin
        if (flush_i[f].valid && flush_i[f].thread == thread_t'(t) &&
            flush_i[f].kind != FLUSH_THREAD) begin
          branch_flush = 1'b1;
          branch_ckpt  = flush_i[f].ckpt;
        end
      end
      pops = (pop_idx == tidx_t'(t)) ? pop_total : '0;

      snap_head = '0;
      snap_seq = '0;
      for (int unsigned c = 0; c < Ckpts; c++) begin
        if (branch_ckpt == ckpt_t'(c)) begin
          snap_head = snap_head_q[c];
          snap_seq  = snap_seq_q[c];
        end
      end

      tail_d[t] = wrap_add(tail_q[t], PregW'(push_count[t]), limit_q[t], quota_q);
      commit_head_d[t] = wrap_add(commit_head_q[t], PregW'(adv_count_q[t]), limit_q[t], quota_q);
      commit_seq_d[t] = commit_seq_q[t] + seq_t'(adv_count_q[t]);

      if (thread_flush_now[t]) begin
        head_d[t] = commit_head_d[t];
        pop_seq_d[t] = commit_seq_d[t];
        killed = PregW'(pop_seq_now[t] - commit_seq_d[t]);
        count_d[t] = count_now[t] + PregW'(push_count[t]) + killed;
      end else if (branch_flush) begin
        head_d[t] = snap_head;
        pop_seq_d[t] = snap_seq;
        killed = PregW'(pop_seq_now[t] - snap_seq);
        count_d[t] = count_now[t] + PregW'(push_count[t]) + killed;
      end else begin
        head_d[t] = wrap_add(head_now[t], PregW'(pops), limit_q[t], quota_q);
        pop_seq_d[t] = pop_seq_now[t] + seq_t'(pops);
        killed = '0;
        count_d[t] = count_now[t] + PregW'(push_count[t]) - PregW'(pops);
      end
    end
  end

  // Rebuild mark and walk
  nh_freelist_walk #(
      .Cfg    (Cfg),
      .NumRegs(NumRegs)
  ) u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .mark_valid_i     (mark_valid_i),
      .mark_thread_i    (mark_thread_i),
      .mark_areg_valid_i(mark_areg_valid_i),
      .mark_preg_i      (mark_preg_i),
      .walk_start_i     (walk_start_i),
      .quota_i          (quota_q),
      .first_limit_i    (limit_q[0]),
      .part_i           (part_q),
      .walking_o        (walking),
      .marking_o        (mark_busy_o),
      .walk_write_o     (walk_write),
      .walk_addr_o      (walk_addr),
      .walk_data_o      (walk_data),
      .owned_o          (owned),
      .owned_count_o    (owned_count)
  );

  assign walk_busy_o = walking;

  // Partition geometry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quota_q <= '0;
      base_q  <= '0;
      limit_q <= '0;
      part_q  <= '0;
    end else if (clear_i) begin
      quota_q <= PregW'(Slots >> shift_i);
      for (int unsigned t = 0; t < Threads; t++) begin
        base_q[t]  <= PregW'(t * (Slots >> shift_i));
        limit_q[t] <= PregW'((t + 1) * (Slots >> shift_i));
        part_q[t]  <= t < (32'd1 << shift_i);
      end
    end
  end

  // List pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      commit_head_q <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      pop_seq_q     <= '0;
      commit_seq_q  <= '0;
    end else if (walk_start_i) begin
      // A full list runs from just past the kept registers to the end of
      // the partition, so the tail has wrapped back to the base.
      for (int unsigned t = 0; t < Threads; t++) begin
        head_q[t]        <= base_q[t] + owned_count[t];
        commit_head_q[t] <= base_q[t] + owned_count[t];
        tail_q[t]        <= base_q[t];
        count_q[t]       <= part_q[t] ? quota_q - owned_count[t] : '0;
        pop_seq_q[t]     <= '0;
        commit_seq_q[t]  <= '0;
      end
    end else begin
      head_q        <= head_d;
      commit_head_q <= commit_head_d;
      tail_q        <= tail_d;
      count_q       <= count_d;
      pop_seq_q     <= pop_seq_d;
      commit_seq_q  <= commit_seq_d;
    end
  end

  // Checkpoint snapshots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_head_q <= '0;
      snap_seq_q  <= '0;
    end else if (alloc_i.valid && alloc_i.ckpt_valid) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (alloc_i.thread == thread_t'(t)) begin
          snap_head_q[alloc_i.ckpt[CkptIdxW-1:0]] <= wrap_add(
              head_now[t], PregW'(pop_to_ckpt), limit_q[t], quota_q
          );
          snap_seq_q[alloc_i.ckpt[CkptIdxW-1:0]] <= pop_seq_now[t] + seq_t'(pop_to_ckpt);
        end
      end
    end
  end

  // List array write ports, shared by the walk and the pushes. A push that
  // lands after the rebuild has started writes nothing, because the new
  // partitions no longer fit the old tails and the walk lists its register.
  logic  [GroupWidth-1:0] write_en;
  preg_t [GroupWidth-1:0] write_addr;
  preg_t [GroupWidth-1:0] write_data;

  always_comb begin
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      if (walking) begin
        write_en[k]   = walk_write[k];
        write_addr[k] = walk_addr[k];
        write_data[k] = walk_data[k];
      end else begin
        write_en[k]   = push[k] && built_i;
        write_addr[k] = push_addr[k];
        write_data[k] = push_preg[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Slots; e++) begin
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        if (write_en[k] && write_addr[k] == preg_t'(e)) list_q[e] <= write_data[k];
      end
    end
  end

  // The thread named in R1 is registered and its four head entries are read
  // in R2, from positions kept ahead of time, so the late R1 select never
  // reaches the list array.
  preg_t [Threads-1:0][GroupWidth-1:0] head_ahead_q;
  tidx_t rd_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ahead_q <= '0;
      rd_idx_q     <= '0;
    end else begin
      if (rd_valid_i) rd_idx_q <= rd_thread_i[ThreadIdxW-1:0];
      for (int unsigned t = 0; t < Threads; t++) begin
        for (int unsigned k = 0; k < GroupWidth; k++) begin
          if (walk_start_i) head_ahead_q[t][k] <= base_q[t] + owned_count[t] + PregW'(k);
          else head_ahead_q[t][k] <= wrap_add(head_d[t], PregW'(k), limit_q[t], quota_q);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < GroupWidth; k++)
    free_o[k] = list_q[SlotIdxW'(head_ahead_q[rd_idx_q][k])];
  end

  // The count of pop bits is taken even when pop_valid_i is low. That only
  // happens when the R2 group is flushed, and a flushed thread is not taken
  // in R1 in the same cycle, so it keeps the flush off the R1 select path.
  logic [GroupCntW-1:0] pop_bits;
  assign pop_bits = nh_group_count(pop_i);

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      avail_o[t] = '0;
      if (built_i) avail_o[t] = count_now[t] - ((pop_idx == tidx_t'(t)) ? PregW'(pop_bits) : '0);
    end
  end

`ifndef SYNTHESIS
  // Every register from the committed head to the tail, in flight or free,
  // is held by exactly one list position.
  logic span_unique;
  logic span_legal;
  logic [Threads-1:0] span_fits;
  logic [CommitWidth-1:0] commit_in_order;

  always_comb begin
    logic [NumRegs-1:0] seen;
    seq_t in_flight;
    preg_t position;
    preg_t value;

    seen = '0;
    position = '0;
    value = '0;
    in_flight = '0;
    span_unique = 1'b1;
    span_legal = 1'b1;
    for (int unsigned t = 0; t < Threads; t++) begin
      in_flight = pop_seq_q[t] - commit_seq_q[t];
      span_fits[t] = 32'(count_q[t]) + 32'(in_flight) <= 32'(quota_q);
      position = commit_head_q[t];
      if (built_i && part_q[t] && span_fits[t]) begin
        for (int unsigned i = 0; i < 32'(count_q[t]) + 32'(in_flight); i++) begin
          value = list_q[SlotIdxW'(position)];
          if (value == '0 || 32'(value) >= NumRegs) span_legal = 1'b0;
          else if (seen[value[$clog2(NumRegs)-1:0]]) span_unique = 1'b0;
          else seen[value[$clog2(NumRegs)-1:0]] = 1'b1;
          position = wrap_add(position, PregW'(1), limit_q[t], quota_q);
        end
      end
    end
  end

  // Commits return the registers in the order rename popped them, checked
  // when the advance is applied
  logic  [CommitWidth-1:0] adv_slot_q;
  preg_t [CommitWidth-1:0] adv_dst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adv_slot_q <= '0;
      adv_dst_q  <= '0;
    end else begin
      adv_slot_q <= adv_slot;
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        adv_dst_q[s] <= commit_i[s].dst.idx;
      end
    end
  end

  always_comb begin
    logic [Threads-1:0][GroupCntW-1:0] rank;
    logic [SlotIdxW-1:0] position;
    rank = '0;
    position = '0;
    commit_in_order = '1;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (adv_slot_q[s] && lane_thread_q[s] == thread_t'(t)) begin
          position = SlotIdxW'(wrap_add(commit_head_q[t], PregW'(rank[t]), limit_q[t], quota_q));
          commit_in_order[s] = list_q[position] == adv_dst_q[s];
          rank[t] = rank[t] + 1'b1;
        end
      end
    end
  end

  // A release or an increment in the count stage is in no list position
  // past the pending advance. Within the advance it can be, when the uop
  // that mapped it commits in the same cycle as the uop that supersedes or
  // shares it. A push is a cycle older, so the advance of its mapping uop has
  // landed and the push is in no list position at all.
  logic pending_outside;

  always_comb begin
    preg_t position;
    preg_t value;
    seq_t  in_flight;
    value = '0;
    pending_outside = 1'b1;
    for (int unsigned t = 0; t < Threads; t++) begin
      in_flight = pop_seq_q[t] - commit_seq_q[t];
      position  = commit_head_q[t];
      if (built_i && part_q[t] && span_fits[t]) begin
        for (int unsigned i = 0; i < 32'(count_q[t]) + 32'(in_flight); i++) begin
          value = list_q[SlotIdxW'(position)];
          for (int unsigned s = 0; s < CommitWidth; s++) begin
            if (rel_slot_q[s] && i >= 32'(adv_count_q[t]) && value == rel_preg_q[s])
              pending_outside = 1'b0;
            if (inc_slot_q[s] && i >= 32'(adv_count_q[t]) && value == inc_preg_q[s])
              pending_outside = 1'b0;
            if (push[s] && value == push_preg[s]) pending_outside = 1'b0;
          end
          position = wrap_add(position, PregW'(1), limit_q[t], quota_q);
        end
      end
    end
  end

  // Per thread, the free count, the pushes and the pops in flight change
  // only by the advance applied and the pushes that the count stage
  // registers, which show in the push register a cycle later. The pops in
  // flight always cover the pending advance.
  for (genvar t = 0; t < Threads; t++) begin : g_thread_check
    logic [31:0] pool;
    logic [31:0] in_flight;
    seq_t seq_gap;

    assign seq_gap = pop_seq_now[t] - commit_seq_q[t];
    assign in_flight = 32'(seq_gap);
    assign pool = 32'(count_now[t]) + 32'(push_count[t]) + in_flight;

    logic [31:0] pool_next_q;
    logic pool_known_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pool_next_q  <= '0;
        pool_known_q <= 1'b0;
      end else begin
        pool_next_q  <= pool - 32'(adv_count_q[t]);
        pool_known_q <= built_i && !clear_i && !walk_start_i;
      end
    end

    a_pool_conserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        built_i && pool_known_q |-> pool == pool_next_q + 32'(push_count[t]))
    else $error("free-list registers lost or gained in thread %0d", t);

    a_advance_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        built_i |-> in_flight >= 32'(adv_count_q[t]))
    else $error("committed pops outrun the pops in thread %0d", t);

    a_follow_no_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        follow_q[t] && adv_count_q[t] != '0 |-> !(pop_valid_i && pop_idx == tidx_t'(t)))
    else $error("pop in the cycle after a thread flush that committed");
  end

  a_pending_outside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_outside)
  else $error("pending push already held in the free list");

  a_nothing_pending_at_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_start_i |-> rel_slot_q == '0 && inc_slot_q == '0 && push == '0 && adv_count_q == '0 &&
      dst_slot == '0)
  else $error("commit pending when the rebuild walk starts");

  for (genvar k = 0; k < GroupWidth; k++) begin : g_walk_check
    a_walk_count_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        walking && walk_write[k] |-> ref_count[walk_data[k][$clog2(
        NumRegs
    )-1:0]] == '0)
    else $error("rebuild walk lists a register with a reference count");
  end

  a_span_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_unique)
  else $error("register held twice in the free list");

  a_span_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_legal)
  else $error("register 0 or out of range in the free list");

  a_span_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !built_i || &(span_fits | ~part_q))
  else $error("free list holds more than its quota");

  a_commit_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) built_i |-> &commit_in_order)
  else $error("committed destination is not at the committed head");

  a_pop_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_i |-> built_i && 32'(pop_total) <= 32'(count_q[pop_idx]))
  else $error("pop from an empty free list");

  a_thread_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!rd_valid_i || 32'(rd_thread_i) < Threads) && (!pop_valid_i || 32'(pop_thread_i) < Threads));

  a_pop_own_partition :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_i && pop_total != '0 |-> 32'(pop_thread_i) < Threads && part_q[pop_idx]);

  a_no_zero_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (write_en[0] -> write_data[0] != '0) && (write_en[1] -> write_data[1] != '0) &&
      (write_en[2] -> write_data[2] != '0) && (write_en[3] -> write_data[3] != '0))
  else $error("register 0 written into the free list");

  a_no_commit_while_walking :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walking |-> dst_slot == '0 && adv_slot_q == '0 && inc_slot_q == '0 && !pop_valid_i);

  for (genvar s = 0; s < CommitWidth; s++) begin : g_move_check
    a_move_has_dst :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_i[s].valid && commit_i[s].move |-> commit_i[s].dst.valid)
    else $error("eliminated move without a destination on commit slot %0d", s);
  end

  // The kept count of a continuing thread is a count of distinct registers.
  // It must equal the thread's non-zero RMT entries less the stored counts
  // of the registers they hold, which are settled when the walk starts.
  logic [Threads-1:0][31:0] kept_entries_q;
  logic [NumRegs-1:0] kept_seen_q;
  tidx_t [NumRegs-1:0] kept_owner_q;
  logic [31:0] mark_entries;
  logic kept_one_thread;
  logic kept_distinct;

  always_comb begin
    mark_entries = '0;
    for (int unsigned k = 0; k < GroupWidth; k++)
    mark_entries += 32'(mark_areg_valid_i[k] && mark_preg_i[k] != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_entries_q <= '0;
      kept_seen_q    <= '0;
      kept_owner_q   <= '0;
    end else if (clear_i) begin
      kept_entries_q <= '0;
      kept_seen_q    <= '0;
    end else if (mark_valid_i) begin
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        if (mark_areg_valid_i[k] && mark_preg_i[k] != '0 && 32'(mark_preg_i[k]) < NumRegs) begin
          kept_seen_q[mark_preg_i[k][$clog2(NumRegs)-1:0]]  <= 1'b1;
          kept_owner_q[mark_preg_i[k][$clog2(NumRegs)-1:0]] <= mark_thread_i[ThreadIdxW-1:0];
        end
      end
      for (int unsigned t = 0; t < Threads; t++) begin
        if (mark_thread_i == thread_t'(t)) kept_entries_q[t] <= kept_entries_q[t] + mark_entries;
      end
    end
  end

  always_comb begin
    logic [Threads-1:0][31:0] held_refs;
    kept_one_thread = 1'b1;
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      if (mark_valid_i && mark_areg_valid_i[k] && mark_preg_i[k] != '0 &&
          32'(mark_preg_i[k]) < NumRegs && kept_seen_q[mark_preg_i[k][$clog2(
              NumRegs
          )-1:0]] && kept_owner_q[mark_preg_i[k][$clog2(
              NumRegs
          )-1:0]] != mark_thread_i[ThreadIdxW-1:0])
        kept_one_thread = 1'b0;
    end

    held_refs = '0;
    kept_distinct = 1'b1;
    if (walk_start_i) begin
      for (int unsigned r = 1; r < NumRegs; r++) begin
        if (kept_seen_q[r]) held_refs[kept_owner_q[r]] += 32'(ref_count[r]);
      end
      for (int unsigned t = 0; t < Threads; t++) begin
        if (32'(owned_count[t]) + held_refs[t] != kept_entries_q[t]) kept_distinct = 1'b0;
      end
    end
  end

  a_kept_one_thread :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_one_thread)
  else $error("register kept by the RMTs of two threads");

  a_kept_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_distinct)
  else $error("kept count is not the RMT entries less the reference counts");

  a_write_ports_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write_en[0] && write_en[1] && write_addr[0] == write_addr[1]) &&
      !(write_en[0] && write_en[2] && write_addr[0] == write_addr[2]) &&
      !(write_en[0] && write_en[3] && write_addr[0] == write_addr[3]) &&
      !(write_en[1] && write_en[2] && write_addr[1] == write_addr[2]) &&
      !(write_en[1] && write_en[3] && write_addr[1] == write_addr[3]) &&
      !(write_en[2] && write_en[3] && write_addr[2] == write_addr[3]));
`endif

endmodule
