// Reorder buffer occupancy, oldest ordering entry and store pending per thread
module nh_rob_status
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned Entries = Cfg.rob_entries
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [        1:0]            mode_shift_i,
    input logic     [  RobIdxW:0]            part_size_i,
    input logic     [Threads-1:0]            thread_active_i,
    input rob_idx_t [Threads-1:0]            head_i,
    input rob_idx_t [Threads-1:0]            tail_i,
    input logic     [Threads-1:0][RobIdxW:0] count_i,
    input logic     [Entries-1:0]            ordered_i,
    input logic     [Entries-1:0]            done_i,
    input logic     [Entries-1:0]            store_like_i,
    input logic     [Threads-1:0]            alloc_thread_i,
    input logic     [Threads-1:0]            disp_thread_i,

    output logic     [Entries-1:0] occupied_o,
    output logic     [Threads-1:0] ord_valid_o,
    output rob_idx_t [Threads-1:0] ord_idx_o,
    output logic     [Threads-1:0] store_pending_o
);

  localparam int unsigned Banks = GroupWidth;
  localparam int unsigned Rows = Entries / Banks;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  typedef logic [RobIdxW:0] dist_t;
  typedef logic [RowW-1:0] row_t;

  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [Rows-1:0] row_vec_t;

  entry_vec_t [Threads-1:0] in_part;

  // Partition membership by mode, from constants
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned i = 0; i < Entries; i++) begin
        if (mode_shift_i == 2'd0) begin
          in_part[t][i] = t == 0;
        end else if (mode_shift_i == 2'd1) begin
          in_part[t][i] = i / (Entries >> 1) == t;
        end else begin
          in_part[t][i] = i / (Entries >> 2) == t;
        end
      end
    end
  end

  // Occupancy of every entry by its own thread, comparing each constant
  // index with the thread's head and tail. Equal head and tail mean empty or
  // full, which the count tells apart.
  logic [Threads-1:0][Entries-1:0] occupied;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic logic empty = count_i[t] == '0;
      automatic logic full = count_i[t] == part_size_i;
      automatic logic wraps = tail_i[t] <= head_i[t];
      for (int unsigned i = 0; i < Entries; i++) begin
        automatic logic upper = rob_idx_t'(i) >= head_i[t];
        automatic logic lower = rob_idx_t'(i) < tail_i[t];
        automatic
        logic
        in_range = full || (!empty && (wraps ? (upper || lower) : (upper && lower)));
        occupied[t][i] = thread_active_i[t] && in_part[t][i] && in_range;
      end
    end
  end

  always_comb begin
    occupied_o = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      occupied_o = occupied_o | occupied[t];
    end
  end

  // Oldest incomplete load, fence or atomic. Computed from this cycle's state
  // and registered, so it can only show an entry older than the true one.
  // Entries freed by a flush may keep stale candidate bits, but they sit past
  // the tail, so the search from the head reaches every live entry first and
  // a stale index always reads as younger than every live load.

  // Lowest set bit, by a parallel prefix over rows of four and a pick within
  // the first row, to keep the depth logarithmic in the entry count
  function automatic rob_idx_t first_set(entry_vec_t vec);
    row_vec_t row_any;
    row_vec_t prefix;
    row_vec_t row_first;
    logic [Banks-1:0] row_bits;
    row_t row;
    logic [1:0] pos;
    for (int unsigned r = 0; r < Rows; r++) begin
      row_any[r] = |vec[r*Banks+:Banks];
    end
    prefix = row_any;
    for (int unsigned step = 1; step < Rows; step = step * 2) begin
      prefix = prefix | (prefix << step);
    end
    row_first = row_any & ~(prefix << 1);
    row_bits = '0;
    row = '0;
    for (int unsigned r = 0; r < Rows; r++) begin
      row_bits = row_bits | ({Banks{row_first[r]}} & vec[r*Banks+:Banks]);
      row = row | ({RowW{row_first[r]}} & row_t'(r));
    end
    pos = row_bits[0] ? 2'd0 : row_bits[1] ? 2'd1 : row_bits[2] ? 2'd2 : 2'd3;
    return rob_idx_t'({row, pos});
  endfunction

  logic [Threads-1:0] ord_valid_q;
  rob_idx_t [Threads-1:0] ord_idx_q;
  logic [Threads-1:0] ord_valid_next;
  rob_idx_t [Threads-1:0] ord_idx_next;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic entry_vec_t cand = ordered_i & ~done_i & in_part[t];
      automatic entry_vec_t upper = '0;
      for (int unsigned i = 0; i < Entries; i++) begin
        upper[i] = rob_idx_t'(i) >= head_i[t];
      end
      ord_valid_next[t] = |cand;
      ord_idx_next[t]   = (|(cand & upper)) ? first_set(cand & upper) : first_set(cand);
    end
  end

  // Store pending counts allocations not yet dispatched, because the op of
  // an allocated uop is only known at dispatch.
  logic [Threads-1:0] store_pending_q;
  logic [Threads-1:0] store_pending_next;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      store_pending_next[t] = |(store_like_i & occupied[t]) || alloc_thread_i[t] ||
          disp_thread_i[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_valid_q <= '0;
      ord_idx_q <= '0;
      store_pending_q <= '0;
    end else begin
      ord_valid_q <= ord_valid_next;
      ord_idx_q <= ord_idx_next;
      store_pending_q <= store_pending_next;
    end
  end

  assign ord_valid_o = ord_valid_q;
  assign ord_idx_o = ord_idx_q;
  assign store_pending_o = store_pending_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned EntryW = $clog2(Entries);

  dist_t [Threads-1:0] occupied_count;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      occupied_count[t] = dist_t'($countones(occupied[t]));
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_thread_checks
    a_ord_in_part :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ord_valid_next[t] |-> in_part[t][ord_idx_next[t][EntryW-1:0]]);

    a_ord_is_candidate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ord_valid_next[t] |-> ordered_i[ord_idx_next[t][EntryW-1:0]] &&
        !done_i[ord_idx_next[t][EntryW-1:0]]);

    a_occupancy_matches_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        thread_active_i[t] |-> occupied_count[t] == count_i[t]);
  end
`endif

endmodule
