// Reorder buffer partitions, thread pointers and allocation
//
// Every pointer is kept as a global index, and the rows one and two past the
// head and one past the tail are kept beside it, already wrapped into the
// partition. A step of up to four entries then only adds in the two bank bits
// and picks one of the kept rows by the carry, so no pointer is added to and
// compared with the partition end on the allocation or commit paths. The kept
// rows are brought forward with one wrapped increment from flops.
module nh_rob_ptr
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned ThreadIdxW = (Threads > 1) ? $clog2(Threads) : 1,
    localparam int unsigned Rows = Cfg.rob_entries / GroupWidth,
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the mode, the active mask and the ROB caps are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_live_t live_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     repartition_i,

    // Allocation
    input  logic                                     alloc_valid_i,
    input  logic     [GroupWidth-1:0]                alloc_uop_valid_i,
    input  logic     [GroupWidth-1:0]                alloc_uop_taken_i,
    input  logic     [ThreadIdxW-1:0]                alloc_thread_i,
    output logic     [   Threads-1:0]                alloc_here_o,
    output rob_idx_t [GroupWidth-1:0]                alloc_idx_o,
    output cap_t     [   Threads-1:0]                rob_avail_o,
    // Commit and flush
    input  logic     [   Threads-1:0][GroupCntW-1:0] take_count_i,
    input  logic     [   Threads-1:0]                flush_thread_i,
    input  logic     [   Threads-1:0]                flush_branch_i,
    input  rob_idx_t [   Threads-1:0]                flush_branch_idx_i,

    // Geometry and pointers
    output logic     [        1:0]                                 mode_shift_o,
    output logic     [Threads-1:0]                                 thread_active_o,
    output logic     [  RobIdxW:0]                                 part_size_o,
    output rob_idx_t [Threads-1:0]                                 head_o,
    output logic     [Threads-1:0][GroupWidth-1:0][GroupWidth-1:0] slot_bank_o,
    output logic     [Threads-1:0][      RowW-1:0]                 head_row1_o,
    output logic     [Threads-1:0][      RowW-1:0]                 head_row2_o,
    output rob_idx_t [Threads-1:0]                                 tail_o,
    output logic     [Threads-1:0][     RobIdxW:0]                 count_o,
    output logic     [Threads-1:0][     RobIdxW:0]                 written_o
);

  localparam int unsigned Entries = Cfg.rob_entries;
  localparam int unsigned MaxShift = (Threads >= 4) ? 2 : (Threads >= 2) ? 1 : 0;

  typedef logic [RobIdxW:0] dist_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [ThreadIdxW-1:0] thread_sel_t;

  // Row k of a thread's partition in the mode of a constant shift, counted
  // from its first row with wrap. A thread outside the mode gets the first
  // partition, which it never uses. Every caller passes k below three
  // partitions, so two wraps are enough.
  function automatic int unsigned row_in_mode(int unsigned shift, int unsigned t, int unsigned k);
    int unsigned used_shift;
    int unsigned rows_per_part;
    int unsigned offset;
    used_shift = (shift > MaxShift) ? MaxShift : shift;
    rows_per_part = Rows >> used_shift;
    offset = k;
    if (offset >= rows_per_part) offset = offset - rows_per_part;
    if (offset >= rows_per_part) offset = offset - rows_per_part;
    return ((t < (1 << used_shift)) ? t * rows_per_part : 0) + offset;
  endfunction

  function automatic int unsigned last_in_mode(int unsigned shift, int unsigned t);
    int unsigned used_shift;
    used_shift = (shift > MaxShift) ? MaxShift : shift;
    return row_in_mode(used_shift, t, (Rows >> used_shift) - 1);
  endfunction

  // The mode only selects among constants here
  function automatic row_t part_row(logic [1:0] shift, int unsigned t, int unsigned k);
    case (shift)
      2'd0: return row_t'(row_in_mode(0, t, k));
      2'd1: return row_t'(row_in_mode(1, t, k));
      default: return row_t'(row_in_mode(2, t, k));
    endcase
  endfunction

  function automatic row_t last_row(logic [1:0] shift, int unsigned t);
    case (shift)
      2'd0: return row_t'(last_in_mode(0, t));
      2'd1: return row_t'(last_in_mode(1, t));
      default: return row_t'(last_in_mode(2, t));
    endcase
  endfunction

  function automatic row_t row_inc(row_t row, row_t first, row_t last);
    return (row == last) ? first : row + row_t'(1);
  endfunction

  function automatic row_t row_of(rob_idx_t idx);
    return row_t'(idx >> 2);
  endfunction

  function automatic rob_idx_t index_of(row_t row, logic [1:0] bank);
    return rob_idx_t'({row, bank});
  endfunction

  // Partition geometry, selected among constants by mode and registered. The
  // mode only changes while every thread is empty and stopped. The pointers
  // of every thread are placed at the start of the new partition on the same
  // edge, so no pointer is ever outside its thread's partition.
  logic [1:0] mode_shift_q;
  dist_t part_size_q;
  row_t [Threads-1:0] first_row_q;
  row_t [Threads-1:0] last_row_q;
  logic [Threads-1:0] thread_active_q;
  logic [1:0] mode_shift_next;
  logic geometry_change;

  always_comb begin
    mode_shift_next = 2'(nh_mode_shift(live_i.smt_mode));
    if (32'(mode_shift_next) > MaxShift) begin
      mode_shift_next = 2'(MaxShift);
    end
    geometry_change = mode_shift_next != mode_shift_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_shift_q <= '0;
      part_size_q  <= dist_t'(Entries);
      for (int unsigned t = 0; t < Threads; t++) begin
        first_row_q[t] <= part_row(2'd0, t, 0);
        last_row_q[t]  <= last_row(2'd0, t);
      end
      thread_active_q <= '0;
    end else begin
      mode_shift_q <= mode_shift_next;
      part_size_q  <= dist_t'(Entries >> mode_shift_next);
      for (int unsigned t = 0; t < Threads; t++) begin
        first_row_q[t] <= part_row(mode_shift_next, t, 0);
        last_row_q[t] <= last_row(mode_shift_next, t);
        thread_active_q[t] <= live_i.active[t] && t < (1 << mode_shift_next);
      end
    end
  end

  // Allocation at R2
  thread_sel_t alloc_thread;
  dist_t alloc_count;

  assign alloc_thread = alloc_thread_i;

  rob_idx_t [Threads-1:0] tail_q;
  row_t [Threads-1:0] tail_row1_q;

  always_comb begin
    automatic logic [1:0] tail_bank = tail_q[alloc_thread][1:0];
    alloc_count = '0;
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      automatic logic [2:0] step = {1'b0, tail_bank} + 3'(alloc_count);
      alloc_idx_o[k] =
          index_of(step[2] ? tail_row1_q[alloc_thread] : row_of(tail_q[alloc_thread]), step[1:0]);
      if (alloc_uop_valid_i[k]) begin
        alloc_count = alloc_count + dist_t'(1);
      end
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      alloc_here_o[t] = alloc_valid_i && 32'(alloc_thread) == t && !flush_thread_i[t] &&
          !flush_branch_i[t];
    end
  end

  // Room for the next group, net of this cycle's allocation. The room left
  // after each possible group size is worked out from flops, and the R2
  // group is taken off as it stood before this cycle's flush. A flushed
  // thread is not offered to rename in its flush cycle, so its room may be
  // short by the killed group for that cycle, and the next cycle's count is
  // exact again. This keeps the flush out of the room path.
  dist_t [Threads-1:0] count_q;
  dist_t taken_count;

  assign taken_count = dist_t'(nh_group_count(alloc_uop_taken_i));

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic cap_t [GroupWidth:0] room;
      for (int unsigned n = 0; n <= GroupWidth; n++) begin
        automatic dist_t used = count_q[t] + dist_t'(n);
        automatic dist_t cap = {1'b0, live_i.cap_rob[t]};
        room[n] = (thread_active_q[t] && cap > used) ? cap_t'(cap - used) : '0;
      end
      rob_avail_o[t] = (32'(alloc_thread) == t) ? room[taken_count] : room[0];
    end
  end

  // Pointer update
  rob_idx_t [Threads-1:0] head_q;
  row_t [Threads-1:0] head_row1_q;
  row_t [Threads-1:0] head_row2_q;
  dist_t [Threads-1:0] written_q;

  rob_idx_t [Threads-1:0] head_next;
  row_t [Threads-1:0] head_row1_next;
  row_t [Threads-1:0] head_row2_next;
  rob_idx_t [Threads-1:0] tail_next;
  row_t [Threads-1:0] tail_row1_next;
  dist_t [Threads-1:0] count_next;
  dist_t [Threads-1:0] written_next;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic dist_t added = alloc_here_o[t] ? alloc_count : '0;
      automatic dist_t [GroupWidth:0] after_commit;
      automatic dist_t [GroupWidth:0] written_commit;
      automatic logic [2:0] head_step = {1'b0, head_q[t][1:0]} + take_count_i[t];
      automatic logic [2:0] tail_step = {1'b0, tail_q[t][1:0]} + 3'(added);
      automatic row_t head_row3 = row_inc(head_row2_q[t], first_row_q[t], last_row_q[t]);
      automatic row_t tail_row2 = row_inc(tail_row1_q[t], first_row_q[t], last_row_q[t]);

      // Counts after each possible number of commits are formed ahead of the
      // commit decision, which then only selects one
      for (int unsigned n = 0; n <= GroupWidth; n++) begin
        after_commit[n]   = count_q[t] + added - dist_t'(n);
        written_commit[n] = count_q[t] - dist_t'(n);
      end

      // Commit moves the head by at most one row
      head_next[t] = index_of(head_step[2] ? head_row1_q[t] : row_of(head_q[t]), head_step[1:0]);
      head_row1_next[t] = head_step[2] ? head_row2_q[t] : head_row1_q[t];
      head_row2_next[t] = head_step[2] ? head_row3 : head_row2_q[t];

      // Allocation moves the tail by at most one row
      tail_next[t] = index_of(tail_step[2] ? tail_row1_q[t] : row_of(tail_q[t]), tail_step[1:0]);
      tail_row1_next[t] = tail_step[2] ? tail_row2 : tail_row1_q[t];
      count_next[t] = after_commit[take_count_i[t]];
      written_next[t] = written_commit[take_count_i[t]];

      // A thread flush keeps what commits this cycle, a branch flush keeps
      // everything up to the branch
      if (flush_thread_i[t]) begin
        tail_next[t] = head_next[t];
        tail_row1_next[t] = head_row1_next[t];
        count_next[t] = '0;
        written_next[t] = '0;
      end else if (flush_branch_i[t]) begin
        automatic rob_idx_t branch = flush_branch_idx_i[t];
        automatic row_t branch_row = row_of(branch);
        automatic row_t branch_row1 = row_inc(branch_row, first_row_q[t], last_row_q[t]);
        automatic row_t branch_row2 = row_inc(branch_row1, first_row_q[t], last_row_q[t]);
        automatic logic last_bank = branch[1:0] == 2'd3;
        automatic dist_t age = {1'b0, branch} - {1'b0, head_q[t]};
        automatic dist_t [GroupWidth:0] after_branch;
        if (branch < head_q[t]) begin
          age = age + part_size_q;
        end
        tail_next[t] = index_of(last_bank ? branch_row1 : branch_row, branch[1:0] + 2'd1);
        tail_row1_next[t] = last_bank ? branch_row2 : branch_row1;
        for (int unsigned n = 0; n <= GroupWidth; n++) begin
          after_branch[n] = age + dist_t'(1) - dist_t'(n);
        end
        count_next[t]   = after_branch[take_count_i[t]];
        written_next[t] = count_next[t];
      end

      // A new mode places every pointer at the start of its partition, and so
      // does a repartition, which only comes when every thread is empty
      if (geometry_change || repartition_i) begin
        head_next[t] = index_of(part_row(mode_shift_next, t, 0), 2'd0);
        head_row1_next[t] = part_row(mode_shift_next, t, 1);
        head_row2_next[t] = part_row(mode_shift_next, t, 2);
        tail_next[t] = head_next[t];
        tail_row1_next[t] = head_row1_next[t];
        count_next[t] = '0;
        written_next[t] = '0;
      end
    end
  end

  // Bank of each window slot, one-hot, kept in flops beside the head so the
  // slot payload select does not wait on the head bank add and its fan-out
  typedef logic [GroupWidth-1:0] bank_sel_t;

  function automatic bank_sel_t bank_onehot(logic [1:0] bank);
    return bank_sel_t'(1 << bank);
  endfunction

  function automatic bank_sel_t slot_bank(logic [1:0] head_bank, logic [1:0] slot);
    return bank_onehot(head_bank + slot);
  endfunction

  bank_sel_t [Threads-1:0][GroupWidth-1:0] slot_bank_q;
  bank_sel_t [Threads-1:0][GroupWidth-1:0] slot_bank_next;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        slot_bank_next[t][j] = slot_bank(head_next[t][1:0], 2'(j));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        for (int unsigned j = 0; j < GroupWidth; j++) begin
          slot_bank_q[t][j] <= slot_bank(2'd0, 2'(j));
        end
      end
    end else begin
      slot_bank_q <= slot_bank_next;
    end
  end

  assign slot_bank_o = slot_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        head_q[t] <= '0;
        head_row1_q[t] <= part_row(2'd0, 0, 1);
        head_row2_q[t] <= part_row(2'd0, 0, 2);
        tail_q[t] <= '0;
        tail_row1_q[t] <= part_row(2'd0, 0, 1);
      end
      count_q   <= '0;
      written_q <= '0;
    end else begin
      head_q <= head_next;
      head_row1_q <= head_row1_next;
      head_row2_q <= head_row2_next;
      tail_q <= tail_next;
      tail_row1_q <= tail_row1_next;
      count_q <= count_next;
      written_q <= written_next;
    end
  end

  assign mode_shift_o = mode_shift_q;
  assign thread_active_o = thread_active_q;
  assign part_size_o = part_size_q;
  assign head_o = head_q;
  assign head_row1_o = head_row1_q;
  assign head_row2_o = head_row2_q;
  assign tail_o = tail_q;
  assign count_o = count_q;
  assign written_o = written_q;

  // Assertions
`ifndef SYNTHESIS
  function automatic logic in_part(rob_idx_t idx, int unsigned t);
    return row_of(idx) >= first_row_q[t] && row_of(idx) <= last_row_q[t];
  endfunction

  function automatic row_t row_plus(row_t row, int unsigned t, int unsigned steps);
    row_t result;
    result = row;
    for (int unsigned s = 0; s < steps; s++) begin
      result = row_inc(result, first_row_q[t], last_row_q[t]);
    end
    return result;
  endfunction

  function automatic rob_idx_t index_plus(rob_idx_t idx, int unsigned t, dist_t steps);
    dist_t offset;
    dist_t base;
    base   = dist_t'({first_row_q[t], 2'b00});
    offset = {1'b0, idx} - base + steps;
    if (offset >= part_size_q) begin
      offset = offset - part_size_q;
    end
    return rob_idx_t'(base + offset);
  endfunction

  a_repartition_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (repartition_i || geometry_change) |-> !alloc_valid_i && count_q == '0);

  for (genvar t = 0; t < Threads; t++) begin : g_thread_checks
    // Head, tail and occupancy stay inside the partition in every cycle,
    // including the first one after a change of mode
    a_pointers_in_part :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_part(
        head_q[t], t
    ) && in_part(
        tail_q[t], t
    ) && count_q[t] <= part_size_q);

    a_kept_rows :
    assert property (@(posedge clk_i) disable iff (!rst_ni) head_row1_q[t] == row_plus(
        row_of(head_q[t]), t, 1
    ) && head_row2_q[t] == row_plus(
        row_of(head_q[t]), t, 2
    ) && tail_row1_q[t] == row_plus(
        row_of(tail_q[t]), t, 1
    ));

    a_tail_from_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tail_q[t] == index_plus(
        head_q[t], t, count_q[t]
    ));

    for (genvar j = 0; j < GroupWidth; j++) begin : g_slot_checks
      a_slot_bank :
      assert property (@(posedge clk_i) disable iff (!rst_ni) slot_bank_q[t][j] == slot_bank(
          head_q[t][1:0], j
      ));
    end

    a_inactive_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !thread_active_q[t] |-> count_q[t] == '0);

    a_written_below_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) written_q[t] <= count_q[t]);

    a_occupancy_under_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        thread_active_q[t] |-> count_q[t] <= {1'b0, live_i.cap_rob[t]});

    // The room never counts more than the allocation took, and is exact
    // unless the thread is flushed in the cycle
    a_room_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!flush_thread_i[t] && !flush_branch_i[t]) |->
        (32'(alloc_thread) == t ? 32'(taken_count) : 0) ==
        (alloc_here_o[t] ? 32'(alloc_count) : 0));

    a_commit_within_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(take_count_i[t]) <= 32'(count_q[t]));
  end
`endif

endmodule
