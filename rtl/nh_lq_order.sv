// Memory-order checks of the LQ: snoop hits and store-address violations
//
// Every entry that has read memory is compared with the line of an
// invalidation, of a store that the SB performs for another thread and of an
// AMO or SC write. A hit only matters while an older load, fence or atomic of
// the load's thread is still incomplete. Every entry that has searched is also
// compared with an arriving store address of its own thread, and a younger
// overlapping load is marked, since it may have missed that store's data. We
// order two ROB indices of a thread by whether each lies below the thread's
// ROB head, so no age is ever computed by subtraction.
module nh_lq_order
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic       [Cfg.lq_entries-1:0] valid_i,
    input thread_t    [Cfg.lq_entries-1:0] thread_i,
    input rob_idx_t   [Cfg.lq_entries-1:0] rob_idx_i,
    input paddr_t     [Cfg.lq_entries-1:0] paddr_i,
    input byte_mask_t [Cfg.lq_entries-1:0] mask_i,
    input logic       [Cfg.lq_entries-1:0] read_i,
    input logic       [Cfg.lq_entries-1:0] searched_i,

    input logic     [Cfg.threads-1:0] rob_ord_valid_i,
    input rob_idx_t [Cfg.threads-1:0] rob_ord_idx_i,
    input rob_idx_t [Cfg.threads-1:0] rob_head_i,

    input nh_inval_t       inval_i,
    // The slot number of a perform report is not needed for snooping
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_sb_perform_t  sb_perform_i,
    input nh_atomic_wr_t   atomic_wr_i,
    input nh_addr_result_t st_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [Cfg.lq_entries-1:0] redo_set_o,
    output logic [Cfg.lq_entries-1:0] violation_set_o
);

  localparam int unsigned Entries = Cfg.lq_entries;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned ThreadSelW = Threads > 1 ? $clog2(Threads) : 1;

  // Array selects use only the low bits of an index field at reduced sizes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ThreadSelW-1:0] tsel(thread_t thread);
    return thread[ThreadSelW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Program order within a thread's ROB partition. An index below the head
  // has wrapped, so it is younger than every index at or above the head.
  function automatic logic rob_younger(rob_idx_t index, logic index_wrapped, rob_idx_t other,
                                       logic other_wrapped);
    if (index_wrapped == other_wrapped) return index > other;
    return index_wrapped;
  endfunction

  logic [Threads-1:0] ord_wrapped;
  logic store_wrapped;
  byte_mask_t store_mask;
  logic store_valid;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      ord_wrapped[t] = rob_ord_idx_i[t] < rob_head_i[t];
    end
    store_valid   = st_addr_i.valid && !st_addr_i.exc;
    store_wrapped = st_addr_i.rob_idx < rob_head_i[tsel(st_addr_i.thread)];
    store_mask    = nh_byte_mask(st_addr_i.size, st_addr_i.paddr[2:0]);
  end

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      logic  wrapped;
      line_t line;
      logic  ordered_behind;
      logic  other_hit;
      logic  own_atomic_hit;
      logic  violation;

      wrapped = rob_idx_i[e] < rob_head_i[tsel(thread_i[e])];
      line = paddr_i[e][PaddrW-1:LineOffsetW];
      ordered_behind = rob_ord_valid_i[tsel(thread_i[e])] && rob_younger(
          rob_idx_i[e], wrapped, rob_ord_idx_i[tsel(thread_i[e])], ord_wrapped[tsel(thread_i[e])]);

      other_hit = (inval_i.valid && inval_i.line == line) ||
          (sb_perform_i.valid && sb_perform_i.thread != thread_i[e] && sb_perform_i.line == line) ||
          (atomic_wr_i.valid && atomic_wr_i.thread != thread_i[e] && atomic_wr_i.line == line);

      // An atomic sits at its thread's ROB head, so every load of that
      // thread still here is younger than it
      own_atomic_hit = atomic_wr_i.valid && atomic_wr_i.thread == thread_i[e] &&
          atomic_wr_i.line == line;

      violation = store_valid && searched_i[e] && thread_i[e] == st_addr_i.thread &&
          rob_younger(rob_idx_i[e], wrapped, st_addr_i.rob_idx, store_wrapped) &&
          paddr_i[e][PaddrW-1:3] == st_addr_i.paddr[PaddrW-1:3] && |(mask_i[e] & store_mask);

      redo_set_o[e] = valid_i[e] &&
          ((read_i[e] && ((other_hit && ordered_behind) || own_atomic_hit)) || violation);
      violation_set_o[e] = valid_i[e] && violation;
    end
  end

endmodule
