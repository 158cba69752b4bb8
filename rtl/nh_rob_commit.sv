// Commit slot selection across threads
//
// Each thread offers the in-order prefix of its four oldest entries that may
// commit. Threads are then served from a rotating first thread until the four
// commit slots are used, with at most one store in the cycle and nothing after
// a region marker.
module nh_rob_commit
  import nh_pkg::*;
#(
    parameter int unsigned Threads = 4
) (
    input logic    [Threads-1:0][GroupWidth-1:0] slot_ready_i,
    input logic    [Threads-1:0][GroupWidth-1:0] slot_store_i,
    input logic    [Threads-1:0][GroupWidth-1:0] slot_marker_i,
    input logic    [Threads-1:0]                 sb_can_accept_i,
    input thread_t                               first_i,

    output logic    [    Threads-1:0][GroupCntW-1:0] take_count_o,
    output logic    [    Threads-1:0]                sb_stall_o,
    output logic    [CommitWidth-1:0]                out_valid_o,
    output thread_t [CommitWidth-1:0]                out_thread_o,
    output logic    [CommitWidth-1:0][          1:0] out_slot_o
);

  typedef logic [GroupCntW-1:0] count_t;

  // In-thread prefix
  count_t [Threads-1:0] prefix;
  count_t [Threads-1:0] store_pos;
  logic   [Threads-1:0] ends_with_marker;
  logic   [Threads-1:0] store_blocked;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic logic stop = 1'b0;
      automatic logic store_seen = 1'b0;
      prefix[t] = '0;
      store_pos[t] = count_t'(GroupWidth);
      ends_with_marker[t] = 1'b0;
      store_blocked[t] = 1'b0;
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        if (!stop) begin
          if (!slot_ready_i[t][j]) begin
            stop = 1'b1;
          end else if (slot_store_i[t][j] && (store_seen || !sb_can_accept_i[t])) begin
            store_blocked[t] = !store_seen;
            stop = 1'b1;
          end else begin
            prefix[t] = count_t'(j + 1);
            if (slot_store_i[t][j]) begin
              store_seen   = 1'b1;
              store_pos[t] = count_t'(j);
            end
            if (slot_marker_i[t][j]) begin
              ends_with_marker[t] = 1'b1;
              stop = 1'b1;
            end
          end
        end
      end
    end
  end

  // Share the slots from the rotating first thread. Every limit is computed
  // for all threads at once from ORs and sums over the threads ahead in the
  // rotation, rather than thread by thread, to keep the cross-thread step
  // shallow. Which threads are ahead depends only on the first thread, a flop,
  // so no offer passes through a rotation. A store or marker in an earlier
  // thread's offer cuts the later threads even when that thread gets too few
  // slots to commit it, which changes nothing because the slots are then used
  // up anyway.
  typedef logic [GroupCntW:0] sum_t;

  logic [Threads-1:0][Threads-1:0] ahead;

  always_comb begin
    for (int unsigned u = 0; u < Threads; u++) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        automatic int unsigned rank_u = (u - 32'(first_i)) & (Threads - 1);
        automatic int unsigned rank_t = (t - 32'(first_i)) & (Threads - 1);
        ahead[u][t] = rank_u < rank_t;
      end
    end
  end

  logic [Threads-1:0] has_store;
  logic [Threads-1:0] store_cut;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      has_store[t] = store_pos[t] < prefix[t];
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic logic store_before = 1'b0;
      for (int unsigned u = 0; u < Threads; u++) begin
        store_before = store_before || (ahead[u][t] && has_store[u]);
      end
      store_cut[t] = store_before && has_store[t];
    end
  end

  // A marker halts the later threads only if the store cut left it in place
  count_t [Threads-1:0] offer;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic logic marker_before = 1'b0;
      for (int unsigned u = 0; u < Threads; u++) begin
        marker_before = marker_before || (ahead[u][t] && ends_with_marker[u] && !store_cut[u]);
      end
      if (marker_before) begin
        offer[t] = '0;
      end else begin
        offer[t] = store_cut[t] ? store_pos[t] : prefix[t];
      end
    end
  end

  count_t [Threads-1:0] take;
  count_t [Threads-1:0] offset;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic sum_t   used = '0;
      automatic count_t room;
      for (int unsigned u = 0; u < Threads; u++) begin
        used = used + (ahead[u][t] ? sum_t'(offer[u]) : '0);
      end
      offset[t] = (used > sum_t'(CommitWidth)) ? count_t'(CommitWidth) : count_t'(used);
      room = count_t'(CommitWidth) - offset[t];
      take[t] = (offer[t] < room) ? offer[t] : room;
      sb_stall_o[t] = store_blocked[t] && take[t] == prefix[t];
    end
  end

  assign take_count_o = take;

  // Commit slot sources
  always_comb begin
    out_valid_o  = '0;
    out_thread_o = '0;
    out_slot_o   = '0;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        for (int unsigned j = 0; j < GroupWidth; j++) begin
          if (count_t'(j) < take[t] && 32'(offset[t]) + j == s) begin
            out_valid_o[s]  = 1'b1;
            out_thread_o[s] = thread_t'(t);
            out_slot_o[s]   = 2'(j);
          end
        end
      end
    end
  end

endmodule
