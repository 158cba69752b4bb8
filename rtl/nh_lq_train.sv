// Violation training requests of the LQ for the memory-dependence predictor
//
// Every entry keeps its load's pc from dispatch. The loads that a store
// address marks in cycle N are registered, N+1 picks the oldest of them and
// reads its pc beside the store's pc from the SQ, and the request leaves a
// register in N+2. We train on the oldest because the thread's flush starts
// from it and the younger loads are fetched again behind it.
module nh_lq_train
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic    [GroupWidth-1:0] disp_write_i,
    input lq_idx_t [GroupWidth-1:0] disp_idx_i,
    input pc_t     [GroupWidth-1:0] disp_pc_i,

    // Marks of this cycle's store address, its thread and the ring heads
    input logic    [Cfg.lq_entries-1:0] violation_i,
    input thread_t                      store_thread_i,
    input lq_idx_t [   Cfg.threads-1:0] head_i,

    // The store's pc from the SQ, a cycle after its address
    input pc_t store_pc_i,

    output nh_mdp_train_t mdp_train_o,

    // Registered marks and the pick, for the LQ's checks
    output logic [Cfg.lq_entries-1:0] marked_o,
    output logic [Cfg.lq_entries-1:0] pick_o
);

  localparam int unsigned Entries = Cfg.lq_entries;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned ThreadSelW = Threads > 1 ? $clog2(Threads) : 1;
  localparam int unsigned EntrySelW = $clog2(Entries);

  typedef logic [Entries-1:0] entry_vec_t;

  // Array selects use only the low bits of an index field at reduced sizes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ThreadSelW-1:0] tsel(thread_t thread);
    return thread[ThreadSelW-1:0];
  endfunction

  function automatic logic [EntrySelW-1:0] esel(lq_idx_t index);
    return index[EntrySelW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit through a log-depth prefix OR
  function automatic entry_vec_t lowest_set(entry_vec_t vector);
    entry_vec_t below;
    below = vector << 1;
    for (int unsigned shift = 1; shift < Entries; shift = shift << 1) begin
      below = below | (below << shift);
    end
    return vector & ~below;
  endfunction

  // Load pc per entry
  pc_t [Entries-1:0] pc_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < GroupWidth; i++) begin
      if (disp_write_i[i]) pc_q[esel(disp_idx_i[i])] <= disp_pc_i[i];
    end
  end

  // Oldest marked load. The marked loads all belong to one thread and lie in
  // its partition, where the entries from the head up are older than those
  // below it.
  entry_vec_t marked_q;
  thread_t thread_q;
  entry_vec_t from_head;
  entry_vec_t ahead;
  entry_vec_t pick;
  pc_t load_pc;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      from_head[e] = lq_idx_t'(e) >= head_i[tsel(thread_q)];
    end
    ahead = marked_q & from_head;
    pick = |ahead ? lowest_set(ahead) : lowest_set(marked_q);
    load_pc = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (pick[e]) load_pc = load_pc | pc_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= '0;
      thread_q <= '0;
      mdp_train_o <= '0;
    end else begin
      marked_q <= violation_i;
      thread_q <= store_thread_i;
      mdp_train_o.valid <= |marked_q;
      mdp_train_o.thread <= thread_q;
      mdp_train_o.load_pc <= load_pc;
      mdp_train_o.store_pc <= store_pc_i;
    end
  end

  assign marked_o = marked_q;
  assign pick_o   = pick;

`ifndef SYNTHESIS
  a_request_after_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mdp_train_o.valid |-> $past(
      |violation_i, 2
  ) && mdp_train_o.thread == $past(
      store_thread_i, 2
  ));

  a_mark_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |violation_i |-> ##2 mdp_train_o.valid);

  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick) && |marked_q == |pick);

  a_pick_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick & ~marked_q) == '0);
`endif

endmodule
