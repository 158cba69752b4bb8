// Per-thread circular head and tail over a queue split into mode partitions
//
// Each thread owns one equal partition of the queue and keeps a head and a
// tail in it, each with a lap bit so that a full partition and an empty one
// differ. Allocation hands out consecutive indices from the tail, commit
// releases from the head, and a branch flush puts the tail back to the value
// saved with the checkpoint. Both the LQ and the SQ use this ring. A flush
// kills the window from the restored tail to the old tail, and we decode it
// into an entry vector with compares against constants only.
module nh_lq_ring
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter int unsigned Entries = Cfg.lq_entries,
    parameter int unsigned IdxW = LqIdxW
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the mode is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_live_t                   live_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       repartition_i,
    input cap_t     [Cfg.threads-1:0] cap_i,

    input logic                                       alloc_valid_i,
    input thread_t                                    alloc_thread_i,
    input logic      [ GroupWidth-1:0]                alloc_take_i,
    input logic      [ GroupWidth-1:0]                alloc_kind_i,
    input logic                                       alloc_ckpt_valid_i,
    input ckpt_t                                      alloc_ckpt_i,
    input logic      [            1:0]                alloc_ckpt_slot_i,
    input logic      [Cfg.threads-1:0][GroupCntW-1:0] release_i,
    input nh_flush_t [ NumFlushes-1:0]                flush_i,

    // Positions carry the partition lap bit on top of the index
    output logic [ GroupWidth-1:0][  IdxW:0] alloc_pos_o,
    output cap_t [Cfg.threads-1:0]           avail_o,
    output logic [Cfg.threads-1:0]           empty_o,
    output logic [Cfg.threads-1:0][  IdxW:0] head_o,
    output logic [Cfg.threads-1:0][IdxW-1:0] base_o,
    output logic [         IdxW:0]           part_o,

    // Entries that this cycle's flushes remove
    output logic [Entries-1:0] kill_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned Ckpts = Cfg.ckpts;
  localparam int unsigned CountW = IdxW + 1;
  localparam int unsigned ThreadSelW = Threads > 1 ? $clog2(Threads) : 1;
  localparam int unsigned CkptSelW = Ckpts > 1 ? $clog2(Ckpts) : 1;

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    logic lap;
    idx_t idx;
  } ptr_t;

  // Array selects at reduced sizes use only the low bits of a field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ThreadSelW-1:0] tsel(thread_t thread);
    return thread[ThreadSelW-1:0];
  endfunction

  function automatic logic [CkptSelW-1:0] csel(ckpt_t ckpt);
    return ckpt[CkptSelW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Partition geometry of the mode the pointers were built for
  smt_mode_e mode_q;
  count_t part;
  idx_t [Threads-1:0] base;

  function automatic count_t part_of(smt_mode_e mode);
    return count_t'(Entries >> nh_mode_shift(mode));
  endfunction

  function automatic idx_t base_of(smt_mode_e mode, int unsigned thread);
    int unsigned threads_in_mode;
    threads_in_mode = 1 << nh_mode_shift(mode);
    if (thread >= threads_in_mode) return '0;
    return idx_t'(thread * (Entries >> nh_mode_shift(mode)));
  endfunction

  logic [Threads-1:0][Entries-1:0] member;

  always_comb begin
    part = part_of(mode_q);
    for (int unsigned t = 0; t < Threads; t++) begin
      base[t] = base_of(mode_q, t);
      for (int unsigned e = 0; e < Entries; e++) begin
        member[t][e] = idx_t'(e) >= base[t] && count_t'(e) < count_t'(base[t]) + part;
      end
    end
  end

  function automatic ptr_t ptr_add(ptr_t ptr, count_t amount, idx_t first, count_t size);
    ptr_t   result;
    count_t sum;
    sum = count_t'(ptr.idx) + amount;
    if (sum >= count_t'(first) + size) begin
      result.idx = idx_t'(sum - size);
      result.lap = !ptr.lap;
    end else begin
      result.idx = idx_t'(sum);
      result.lap = ptr.lap;
    end
    return result;
  endfunction

  function automatic count_t ptr_distance(ptr_t head, ptr_t tail, count_t size);
    if (head.lap == tail.lap) return count_t'(tail.idx) - count_t'(head.idx);
    return count_t'(tail.idx) + size - count_t'(head.idx);
  endfunction

  ptr_t   [Threads-1:0] head_q;
  ptr_t   [Threads-1:0] tail_q;
  ptr_t   [  Ckpts-1:0] snap_q;
  count_t [Threads-1:0] count;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      count[t]  = ptr_distance(head_q[t], tail_q[t], part);
      head_o[t] = head_q[t];
      base_o[t] = base[t];
    end
    part_o = part;
  end

  // Allocation
  count_t [GroupWidth:0] taken_before;
  ptr_t alloc_tail;
  ptr_t snap_d;

  assign taken_before[0] = '0;
  for (genvar i = 0; i < GroupWidth; i++) begin : gen_taken
    assign taken_before[i+1] = taken_before[i] + count_t'(alloc_take_i[i]);
  end

  always_comb begin
    alloc_tail = tail_q[tsel(alloc_thread_i)];
    for (int unsigned i = 0; i < GroupWidth; i++) begin
      alloc_pos_o[i] = ptr_add(alloc_tail, taken_before[i], base[tsel(alloc_thread_i)], part);
    end
    snap_d = ptr_add(alloc_tail, taken_before[32'(alloc_ckpt_slot_i)+1], base[tsel(alloc_thread_i)],
                     part);
  end

  // Room per thread, net of this cycle's allocation. The room before the
  // allocation comes from flops only, and the R2 group is taken off by its
  // kind bits, which come from rename's R2 flops. A flush that kills the group
  // is left out on purpose, so it stays off the path back to rename's R1; the
  // flushed thread takes nothing in that cycle anyway.
  count_t [Threads-1:0] limit;

  always_comb begin
    count_t taken;
    taken = count_t'(nh_group_count(alloc_kind_i));
    for (int unsigned t = 0; t < Threads; t++) begin
      count_t room;
      count_t now;
      limit[t] = part;
      if (count_t'(cap_i[t]) < limit[t]) limit[t] = count_t'(cap_i[t]);
      room = count[t] >= limit[t] ? '0 : limit[t] - count[t];
      now = alloc_thread_i == thread_t'(t) ? taken : '0;
      avail_o[t] = now >= room ? '0 : cap_t'(room - now);
      empty_o[t] = count[t] == '0;
    end
  end

  // Flushed window per thread, from the restored tail up to the tail
  logic [Threads-1:0] flushed;
  ptr_t [Threads-1:0] kill_from;

  always_comb begin
    kill_o = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      flushed[t]   = 1'b0;
      kill_from[t] = tail_q[t];
      for (int unsigned f = 0; f < NumFlushes; f++) begin
        if (flush_i[f].valid && flush_i[f].thread == thread_t'(t)) begin
          flushed[t] = 1'b1;
          if (flush_i[f].kind == FLUSH_THREAD) kill_from[t] = head_q[t];
          else kill_from[t] = snap_q[csel(flush_i[f].ckpt)];
        end
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        logic above_from;
        logic below_tail;
        above_from = idx_t'(e) >= kill_from[t].idx;
        below_tail = idx_t'(e) < tail_q[t].idx;
        if (kill_from[t].lap == tail_q[t].lap) begin
          if (flushed[t] && above_from && below_tail) kill_o[e] = 1'b1;
        end else begin
          if (flushed[t] && member[t][e] && (above_from || below_tail)) kill_o[e] = 1'b1;
        end
      end
    end
  end

  // Pointer update
  ptr_t [Threads-1:0] head_d;
  ptr_t [Threads-1:0] tail_d;
  logic mode_change;

  assign mode_change = repartition_i && live_i.smt_mode != mode_q;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      head_d[t] = ptr_add(head_q[t], count_t'(release_i[t]), base[t], part);
      tail_d[t] = tail_q[t];
      if (alloc_valid_i && alloc_thread_i == thread_t'(t)) begin
        tail_d[t] = ptr_add(tail_q[t], taken_before[GroupWidth], base[t], part);
      end
      for (int unsigned f = 0; f < NumFlushes; f++) begin
        if (flush_i[f].valid && flush_i[f].thread == thread_t'(t)) begin
          if (flush_i[f].kind == FLUSH_THREAD) tail_d[t] = head_d[t];
          else tail_d[t] = snap_q[csel(flush_i[f].ckpt)];
        end
      end

      // Only a mode change moves the partitions, and then every thread is empty
      if (mode_change) begin
        head_d[t] = '{lap: 1'b0, idx: base_of(live_i.smt_mode, t)};
        tail_d[t] = '{lap: 1'b0, idx: base_of(live_i.smt_mode, t)};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= SMT1;
      for (int unsigned t = 0; t < Threads; t++) begin
        head_q[t] <= '{lap: 1'b0, idx: base_of(SMT1, t)};
        tail_q[t] <= '{lap: 1'b0, idx: base_of(SMT1, t)};
      end
      snap_q <= '0;
    end else begin
      if (mode_change) mode_q <= live_i.smt_mode;
      head_q <= head_d;
      tail_q <= tail_d;
      if (alloc_valid_i && alloc_ckpt_valid_i) snap_q[csel(alloc_ckpt_i)] <= snap_d;
    end
  end

`ifndef SYNTHESIS
  a_alloc_within_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> count[tsel(
      alloc_thread_i
  )] + taken_before[GroupWidth] <= limit[tsel(
      alloc_thread_i
  )]);

  a_alloc_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i && |alloc_take_i |-> live_i.active[alloc_thread_i]);

  for (genvar f = 0; f < NumFlushes; f++) begin : gen_flush_checks
    a_restore_within_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i[f].valid && flush_i[f].kind == FLUSH_BRANCH |->
          ptr_distance(
        head_q[tsel(flush_i[f].thread)], snap_q[csel(flush_i[f].ckpt)], part
    ) <= count[tsel(
        flush_i[f].thread
    )]);
  end

  a_mode_change_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mode_change |-> &empty_o && !alloc_valid_i);

  for (genvar t = 0; t < Threads; t++) begin : gen_thread_checks
    a_kill_window_size :
    assert property (@(posedge clk_i) disable iff (!rst_ni) flushed[t] |-> $countones(
        kill_o & member[t]
    ) == int'(ptr_distance(
        kill_from[t], tail_q[t], part
    )));

    a_release_within_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_t'(release_i[t]) <= count[t]);

    a_count_within_part :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count[t] <= part);

    a_head_in_partition :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_q[t].idx >= base[t] && count_t'(head_q[t].idx) < count_t'(base[t]) + part);

    a_tail_in_partition :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_q[t].idx >= base[t] && count_t'(tail_q[t].idx) < count_t'(base[t]) + part);
  end
`endif

endmodule
