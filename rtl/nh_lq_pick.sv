// Re-send and wakeup picks of the LQ
//
// Each cycle we pick up to one load per pipe for a re-send, which reserves the
// pipe's cache request slot three cycles ahead, and one load for its wakeup on
// the miss port when no miss data owns it. Both picks take the registered
// priority requests first and fill in from rotating pointers over the ready
// entries, so each pick selects between a flop and one rotation.
module nh_lq_pick
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Ready entries and this cycle's kills
    input logic [Cfg.lq_entries-1:0] resend_ready_i,
    input logic [Cfg.lq_entries-1:0] wake_ready_i,
    input logic [Cfg.lq_entries-1:0] kill_i,

    // Priority requests, registered a cycle ahead
    input lq_idx_t [   Cfg.threads-1:0] prio_idx_i,
    input logic    [   Cfg.threads-1:0] prio_resend_i,
    input logic    [   Cfg.threads-1:0] prio_wake_i,
    input logic    [Cfg.lq_entries-1:0] resend_mask_i,

    // The miss-return register holds data for the miss port
    input logic fill_valid_i,

    // Re-send picks and their slots in pipe cycle 2
    output logic    [  NumLoadPipes-1:0] reserve_o,
    output logic    [Cfg.lq_entries-1:0] resend_picked_o,
    output logic    [  NumLoadPipes-1:0] resend_valid_o,
    output lq_idx_t [  NumLoadPipes-1:0] resend_idx_o,

    // Wakeup pick
    output logic    [Cfg.lq_entries-1:0] wake_pick_o,
    output logic                         wake_valid_o,
    output lq_idx_t                      wake_idx_o
);

  localparam int unsigned Entries = Cfg.lq_entries;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned EntrySelW = $clog2(Entries);

  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [Threads-1:0] thread_vec_t;

  typedef struct packed {
    logic valid;
    lq_idx_t idx;
  } resend_slot_t;

  // Array selects use only the low bits of an index field at reduced sizes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [EntrySelW-1:0] esel(lq_idx_t index);
    return index[EntrySelW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic entry_vec_t onehot_of(logic enable, lq_idx_t index);
    entry_vec_t vector;
    vector = '0;
    if (enable) vector[esel(index)] = 1'b1;
    return vector;
  endfunction

  // Lowest set bit through a log-depth prefix OR rather than an increment
  function automatic entry_vec_t lowest_set(entry_vec_t vector);
    entry_vec_t below;
    below = vector << 1;
    for (int unsigned shift = 1; shift < Entries; shift = shift << 1) begin
      below = below | (below << shift);
    end
    return vector & ~below;
  endfunction

  // Entries above a one-hot entry
  function automatic entry_vec_t above(entry_vec_t onehot);
    entry_vec_t result;
    result = onehot << 1;
    for (int unsigned shift = 1; shift < Entries; shift = shift << 1) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // Rotating priority: the first set entry at or above the pointer, given as
  // the mask of entries from the pointer up, and else the lowest
  function automatic entry_vec_t first_from(entry_vec_t vector, entry_vec_t upper);
    entry_vec_t ahead;
    ahead = vector & upper;
    return |ahead ? lowest_set(ahead) : lowest_set(vector);
  endfunction

  function automatic lq_idx_t index_of(entry_vec_t onehot);
    lq_idx_t index;
    index = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (onehot[i]) index = index | lq_idx_t'(i);
    end
    return index;
  endfunction

  function automatic thread_vec_t lowest_thread(thread_vec_t vector);
    thread_vec_t result;
    logic found;
    result = '0;
    found  = 1'b0;
    for (int unsigned t = 0; t < Threads; t++) begin
      result[t] = vector[t] && !found;
      found = found || vector[t];
    end
    return result;
  endfunction

  function automatic thread_vec_t first_thread_from(thread_vec_t vector, thread_vec_t upper);
    thread_vec_t ahead;
    ahead = vector & upper;
    return |ahead ? lowest_thread(ahead) : lowest_thread(vector);
  endfunction

  function automatic thread_vec_t threads_above(thread_vec_t onehot);
    thread_vec_t result;
    result = '0;
    for (int unsigned t = 1; t < Threads; t++) result[t] = result[t-1] || onehot[t-1];
    return result;
  endfunction

  // Re-send slots. A pick in cycle S reserves the pipe's cache request slot
  // of cycle S+3, which the entry then enters through cycle 2 of the pipe.
  // Two or more requests take both pipes in thread order. One request takes
  // pipe 1 and leaves pipe 0 to the rotation, so that each pipe only selects
  // between a registered pick and one rotation pick. The rotation takes the
  // first ready entries without a request from the pointer, which moves past
  // the later rotation pick taken.
  thread_vec_t head_first;
  thread_vec_t head_second;
  entry_vec_t head_first_vec;
  entry_vec_t head_second_vec;
  entry_vec_t [NumLoadPipes-1:0] rotate_pick;
  entry_vec_t [NumLoadPipes-1:0] resend_pick;
  entry_vec_t resend_picked;
  entry_vec_t resend_last;
  entry_vec_t resend_upper_q;
  resend_slot_t [NumLoadPipes-1:0] resend1_q;
  resend_slot_t [NumLoadPipes-1:0] resend2_q;

  always_comb begin
    entry_vec_t left;

    // Registered picks
    head_first = lowest_thread(prio_resend_i);
    head_second = lowest_thread(prio_resend_i & ~head_first);
    head_first_vec = '0;
    head_second_vec = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (head_first[t]) head_first_vec = onehot_of(1'b1, prio_idx_i[t]);
      if (head_second[t]) head_second_vec = onehot_of(1'b1, prio_idx_i[t]);
    end

    // Rotation picks
    left = resend_ready_i & ~resend_mask_i;
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      rotate_pick[p] = first_from(left, resend_upper_q);
      left = left & ~rotate_pick[p];
    end

    if (|head_second) begin
      resend_pick[0] = head_first_vec;
      resend_pick[1] = head_second_vec;
      resend_last = '0;
    end else if (|head_first) begin
      resend_pick[0] = rotate_pick[0];
      resend_pick[1] = head_first_vec;
      resend_last = rotate_pick[0];
    end else begin
      resend_pick = rotate_pick;
      resend_last = |rotate_pick[1] ? rotate_pick[1] : rotate_pick[0];
    end
    reserve_o[0]  = |head_second || |rotate_pick[0];
    reserve_o[1]  = |head_first || |rotate_pick[1];
    resend_picked = resend_pick[0] | resend_pick[1];
  end

  // Non-speculative wakeup: miss data first, then a registered request by a
  // rotating thread pointer, then the other re-sent loads that hit by a
  // rotating entry pointer
  entry_vec_t wake_rotate;
  entry_vec_t wake_head_vec;
  entry_vec_t wake_pick;
  entry_vec_t wake_upper_q;
  thread_vec_t wake_head_pick;
  thread_vec_t wake_thread_upper_q;
  logic wake_head_out;

  always_comb begin
    wake_head_pick = first_thread_from(prio_wake_i, wake_thread_upper_q);
    wake_head_vec  = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (wake_head_pick[t]) wake_head_vec = onehot_of(1'b1, prio_idx_i[t]);
    end
    wake_head_out = !fill_valid_i && |prio_wake_i;
    wake_rotate   = first_from(wake_ready_i, wake_upper_q);

    if (fill_valid_i) wake_pick = '0;
    else if (|prio_wake_i) wake_pick = wake_head_vec;
    else wake_pick = wake_rotate;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend1_q <= '0;
      resend2_q <= '0;
      resend_upper_q <= '1;
      wake_upper_q <= '1;
      wake_thread_upper_q <= '1;
    end else begin
      if (|resend_last) resend_upper_q <= above(resend_last);
      if (wake_head_out) wake_thread_upper_q <= threads_above(wake_head_pick);
      else if (|wake_pick) wake_upper_q <= above(wake_pick);

      for (int unsigned p = 0; p < NumLoadPipes; p++) begin
        resend1_q[p].valid <= reserve_o[p] && !kill_i[esel(index_of(resend_pick[p]))];
        resend1_q[p].idx   <= index_of(resend_pick[p]);
        resend2_q[p].valid <= resend1_q[p].valid && !kill_i[esel(resend1_q[p].idx)];
        resend2_q[p].idx   <= resend1_q[p].idx;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      resend_valid_o[p] = resend2_q[p].valid;
      resend_idx_o[p]   = resend2_q[p].idx;
    end
  end

  assign resend_picked_o = resend_picked;
  assign wake_pick_o = wake_pick;
  assign wake_valid_o = |wake_pick;
  assign wake_idx_o = index_of(wake_pick);

`ifndef SYNTHESIS
  a_wake_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wake_pick));

  a_resend_one_pipe_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (resend_pick[0] & resend_pick[1]) == '0);

  // Rotation bounds. Each rotation pick that passes a ready entry without a
  // request lies between the pointer and that entry, and the pointer moves
  // past it, so the entry is passed by at most Entries - 1 rotation picks in
  // all. With no priority pick that is Entries/2 - 1 cycles. A waiting entry
  // is passed for its wakeup in at most Entries - 1 cycles with the
  // miss-return register empty and no wakeup request.
  localparam int unsigned ResendPassMax = Entries - 1;
  localparam int unsigned WakeWaitMax = Entries - 1;

  int unsigned resend_passed[Entries];
  int unsigned wake_wait[Entries];
  int unsigned rotate_count;
  entry_vec_t rotate_ready;

  always_comb begin
    rotate_ready = resend_ready_i & ~resend_mask_i;
    rotate_count = 0;
    if (!(|head_second)) rotate_count = 32'(|rotate_pick[0]);
    if (!(|head_first)) rotate_count = rotate_count + 32'(|rotate_pick[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        resend_passed[e] <= 0;
        wake_wait[e] <= 0;
      end
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (!rotate_ready[e] || resend_picked[e]) resend_passed[e] <= 0;
        else resend_passed[e] <= resend_passed[e] + rotate_count;
        if (!wake_ready_i[e] || wake_pick[e]) wake_wait[e] <= 0;
        else if (!fill_valid_i && !(|prio_wake_i)) wake_wait[e] <= wake_wait[e] + 1;
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_pick_checks
    a_resend_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rotate_ready[e] && !resend_picked[e] |-> resend_passed[e] + rotate_count <= ResendPassMax);

    a_wake_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_ready_i[e] && !fill_valid_i && !(|prio_wake_i) && !wake_pick[e] |->
      wake_wait[e] < WakeWaitMax);
  end

  // Priority bounds. A re-send request is passed over only when more than two
  // threads request, and never twice in a row. A wakeup request is passed
  // over at most once for each other requesting thread.
  thread_vec_t resend_served;
  thread_vec_t resend_passed_q;
  thread_vec_t [Threads-1:0] wake_passed_by_q;
  entry_vec_t wake_requested;

  always_comb begin
    wake_requested = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      resend_served[t] = |(resend_picked & onehot_of(1'b1, prio_idx_i[t]));
      wake_requested   = wake_requested | onehot_of(prio_wake_i[t], prio_idx_i[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_passed_q  <= '0;
      wake_passed_by_q <= '0;
    end else begin
      resend_passed_q <= prio_resend_i & ~resend_served;
      for (int unsigned t = 0; t < Threads; t++) begin
        if (!prio_wake_i[t] || (wake_head_out && wake_head_pick[t])) wake_passed_by_q[t] <= '0;
        else if (wake_head_out) wake_passed_by_q[t] <= wake_passed_by_q[t] | wake_head_pick;
      end
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : gen_priority_checks
    a_resend_request_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      prio_resend_i[t] && !resend_served[t] |->
      $countones(
        prio_resend_i
    ) > int'(NumLoadPipes) && !resend_passed_q[t]);

    a_wake_request_rotates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      prio_wake_i[t] && wake_head_out && !wake_head_pick[t] |->
      !(|(wake_head_pick & wake_passed_by_q[t])));
  end

  a_wake_request_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |prio_wake_i && !fill_valid_i |-> |(wake_pick & wake_requested));

  // The registered picks are written out for two load pipes
  if (NumLoadPipes != 2) begin : gen_pipe_count_check
    $error("nh_lq_pick re-send picks are built for two load pipes");
  end
`endif

endmodule
