// Priority loads of the LQ picks, registered a cycle ahead
//
// Each thread's priority load is its oldest live load that has not completed,
// found from the ring head and this cycle's entry states. We register its index
// with two request bits, which say whether it will be ready for a re-send, or
// waiting for its wakeup, in the next cycle. The picks then only select these
// flops in front of their rotation, so the search stays off the wakeup path.
module nh_lq_prio
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Entries, as registered
    input logic    [Cfg.lq_entries-1:0] pending_i,
    input thread_t [Cfg.lq_entries-1:0] thread_i,
    input lq_idx_t [   Cfg.threads-1:0] head_i,

    // Entries ready in the next cycle, before any kill
    input logic [Cfg.lq_entries-1:0] resend_next_i,
    input logic [Cfg.lq_entries-1:0] wake_next_i,

    // Only the thread and valid bit of a flush are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_flush_t [NumFlushes-1:0] flush_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic    [   Cfg.threads-1:0] valid_o,
    output lq_idx_t [   Cfg.threads-1:0] idx_o,
    output logic    [   Cfg.threads-1:0] resend_o,
    output logic    [   Cfg.threads-1:0] wake_o,
    output logic    [Cfg.lq_entries-1:0] resend_mask_o
);

  localparam int unsigned Entries = Cfg.lq_entries;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned EntrySelW = $clog2(Entries);

  typedef logic [Entries-1:0] entry_vec_t;

  // Array selects use only the low bits of an index field at reduced sizes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [EntrySelW-1:0] esel(lq_idx_t index);
    return index[EntrySelW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic entry_vec_t lowest_set(entry_vec_t vector);
    entry_vec_t below;
    below = vector << 1;
    for (int unsigned shift = 1; shift < Entries; shift = shift << 1) begin
      below = below | (below << shift);
    end
    return vector & ~below;
  endfunction

  function automatic lq_idx_t index_of(entry_vec_t onehot);
    lq_idx_t index;
    index = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (onehot[i]) index = index | lq_idx_t'(i);
    end
    return index;
  endfunction

  // Oldest pending entry of each thread: the first at or after its head, and
  // else the lowest, since a thread's entries wrap inside its partition
  entry_vec_t [Threads-1:0] candidate;
  logic [Threads-1:0] flushed;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      entry_vec_t pending;
      entry_vec_t from_head;
      entry_vec_t ahead;
      for (int unsigned e = 0; e < Entries; e++) begin
        pending[e] = pending_i[e] && thread_i[e] == thread_t'(t);
      end
      from_head = '1;
      from_head = from_head << esel(head_i[t]);
      ahead = pending & from_head;
      candidate[t] = |ahead ? lowest_set(ahead) : lowest_set(pending);

      flushed[t] = 1'b0;
      for (int unsigned f = 0; f < NumFlushes; f++) begin
        if (flush_i[f].valid && flush_i[f].thread == thread_t'(t)) flushed[t] = 1'b1;
      end
    end
  end

  // Requests. A flush of the thread clears them, because the kill of its
  // entries is known too late for these flops.
  logic [Threads-1:0] resend_d;
  logic [Threads-1:0] wake_d;
  entry_vec_t resend_mask_d;

  always_comb begin
    resend_mask_d = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      entry_vec_t resend_request;
      resend_request = candidate[t] & resend_next_i & {Entries{!flushed[t]}};
      resend_d[t] = |resend_request;
      wake_d[t] = |(candidate[t] & wake_next_i) && !flushed[t];
      resend_mask_d = resend_mask_d | resend_request;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= '0;
      idx_o <= '0;
      resend_o <= '0;
      wake_o <= '0;
      resend_mask_o <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        valid_o[t] <= |candidate[t];
        idx_o[t]   <= index_of(candidate[t]);
      end
      resend_o <= resend_d;
      wake_o <= wake_d;
      resend_mask_o <= resend_mask_d;
    end
  end

`ifndef SYNTHESIS
  for (genvar t = 0; t < Threads; t++) begin : gen_checks
    a_one_candidate :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(candidate[t]));

    a_request_has_candidate :
    assert property (@(posedge clk_i) disable iff (!rst_ni) resend_o[t] || wake_o[t] |-> valid_o[t]);

    a_mask_is_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni) resend_o[t] |-> resend_mask_o[esel(
        idx_o[t]
    )]);
  end

  a_mask_only_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      resend_mask_o
  ) == $countones(
      resend_o
  ));
`endif

endmodule
