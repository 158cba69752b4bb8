// Re-send pick of the LQ
//
// Each cycle we pick up to one load per pipe to be sent again. A pick in cycle
// S reserves the pipe's cache request slot of cycle S+3 and is carried through
// two slot registers to cycle 2 of the pipe. Registered priority requests go
// first and a rotating pointer over the other ready loads fills in, so each
// pipe only selects between a flop and one rotation pick.
module nh_lq_resend
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type state_t = logic [2:0],
    parameter state_t ResendState = state_t'(0)
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // The ready vector is formed here from the entry flops rather than taken
    // from the LQ, so that the pick is mapped together with its whole input
    // cone when the LQ's parts are synthesized apart.
    input state_t [Cfg.lq_entries-1:0] state_i,
    input logic   [Cfg.lq_entries-1:0] stale_i,
    input logic   [Cfg.lq_entries-1:0] kill_i,

    // Priority requests, registered a cycle ahead
    input lq_idx_t [   Cfg.threads-1:0] prio_idx_i,
    input logic    [   Cfg.threads-1:0] prio_resend_i,
    input logic    [Cfg.lq_entries-1:0] resend_mask_i,

    output logic [  NumLoadPipes-1:0] reserve_o,
    output logic [Cfg.lq_entries-1:0] picked_o,

    // Slots of pipe cycle 2
    output logic    [NumLoadPipes-1:0] slot_valid_o,
    output lq_idx_t [NumLoadPipes-1:0] slot_idx_o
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

  function automatic entry_vec_t onehot_of(lq_idx_t index);
    entry_vec_t vector;
    vector = '0;
    vector[esel(index)] = 1'b1;
    return vector;
  endfunction

  // Entries above the lowest set entry, through a log-depth prefix OR
  function automatic entry_vec_t above(entry_vec_t vector);
    entry_vec_t result;
    result = vector << 1;
    for (int unsigned shift = 1; shift < Entries; shift = shift << 1) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic entry_vec_t lowest_set(entry_vec_t vector);
    return vector & ~above(vector);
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

  // Two or more requests take both pipes in thread order. One request takes
  // pipe 1 and leaves pipe 0 to the rotation. The rotation takes the first
  // ready entries without a request from the pointer, which moves past the
  // later rotation pick taken.
  entry_vec_t resend_ready;
  thread_vec_t head_first;
  thread_vec_t head_second;
  entry_vec_t head_first_vec;
  entry_vec_t head_second_vec;
  entry_vec_t [NumLoadPipes-1:0] rotate_pick;
  entry_vec_t [NumLoadPipes-1:0] resend_pick;
  entry_vec_t resend_last;
  entry_vec_t resend_upper_q;
  resend_slot_t [NumLoadPipes-1:0] resend1_q;
  resend_slot_t [NumLoadPipes-1:0] resend2_q;

  always_comb begin
    entry_vec_t left;
    for (int unsigned e = 0; e < Entries; e++) begin
      resend_ready[e] = state_i[e] == ResendState && !stale_i[e];
    end

    // Registered picks
    head_first = lowest_thread(prio_resend_i);
    head_second = lowest_thread(prio_resend_i & ~head_first);
    head_first_vec = '0;
    head_second_vec = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (head_first[t]) head_first_vec = onehot_of(prio_idx_i[t]);
      if (head_second[t]) head_second_vec = onehot_of(prio_idx_i[t]);
    end

    // Rotation picks
    left = resend_ready & ~resend_mask_i;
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
    reserve_o[0] = |head_second || |rotate_pick[0];
    reserve_o[1] = |head_first || |rotate_pick[1];
    picked_o = resend_pick[0] | resend_pick[1];
  end

  // Slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend1_q <= '0;
      resend2_q <= '0;
      resend_upper_q <= '1;
    end else begin
      if (|resend_last) resend_upper_q <= above(resend_last);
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
      slot_valid_o[p] = resend2_q[p].valid;
      slot_idx_o[p]   = resend2_q[p].idx;
    end
  end

`ifndef SYNTHESIS
  // Rotation bound. Each rotation pick that passes a ready entry without a
  // request lies between the pointer and that entry, and the pointer moves
  // past it, so the entry is passed by at most Entries - 1 rotation picks in
  // all. With no priority pick that is Entries/2 - 1 cycles.
  localparam int unsigned ResendPassMax = Entries - 1;

  int unsigned resend_passed[Entries];
  int unsigned rotate_count;
  entry_vec_t  rotate_ready;

  always_comb begin
    rotate_ready = resend_ready & ~resend_mask_i;
    rotate_count = 0;
    if (!(|head_second)) rotate_count = 32'(|rotate_pick[0]);
    if (!(|head_first)) rotate_count = rotate_count + 32'(|rotate_pick[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < Entries; e++) resend_passed[e] <= 0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (!rotate_ready[e] || picked_o[e]) resend_passed[e] <= 0;
        else resend_passed[e] <= resend_passed[e] + rotate_count;
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_pick_checks
    a_resend_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rotate_ready[e] && !picked_o[e] |-> resend_passed[e] + rotate_count <= ResendPassMax);
  end

  // Priority bound. A request is passed over only when more than two threads
  // request, and never twice in a row.
  thread_vec_t resend_served;
  thread_vec_t resend_passed_q;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      resend_served[t] = |(picked_o & onehot_of(prio_idx_i[t]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) resend_passed_q <= '0;
    else resend_passed_q <= prio_resend_i & ~resend_served;
  end

  for (genvar t = 0; t < Threads; t++) begin : gen_priority_checks
    a_resend_request_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      prio_resend_i[t] && !resend_served[t] |->
      $countones(
        prio_resend_i
    ) > int'(NumLoadPipes) && !resend_passed_q[t]);
  end

  a_resend_one_pipe_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (resend_pick[0] & resend_pick[1]) == '0);

  // The picks are written out for two load pipes
  if (NumLoadPipes != 2) begin : gen_pipe_count_check
    $error("nh_lq_resend picks are built for two load pipes");
  end
`endif

endmodule
