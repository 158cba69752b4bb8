// Commit slot selection across threads
//
// Each thread offers the in-order prefix of its four oldest entries that may
// commit. Threads are then served from a rotating first thread until the four
// commit slots are used, with at most one store in the cycle and nothing after
// a region marker. Every count here is a thermometer code (bit n-1 set for a
// count of at least n), so the limits and the sums across threads are flat
// AND-OR terms rather than adders and compares.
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

    output logic    [    Threads-1:0][GroupCntW-1:0]                 take_count_o,
    output logic    [    Threads-1:0]                                sb_stall_o,
    output logic    [CommitWidth-1:0]                                out_valid_o,
    output thread_t [CommitWidth-1:0]                                out_thread_o,
    output logic    [CommitWidth-1:0][          1:0]                 out_slot_o,
    output logic    [CommitWidth-1:0][  Threads-1:0][GroupWidth-1:0] out_select_o
);

  localparam int unsigned Slots = GroupWidth;

  typedef logic [GroupCntW-1:0] count_t;
  typedef logic [Slots:1] therm_t;

  function automatic count_t therm_count(therm_t value);
    count_t count;
    count = '0;
    for (int unsigned n = 1; n <= Slots; n++) begin
      if (value[n]) begin
        count = count_t'(n);
      end
    end
    return count;
  endfunction

  function automatic logic [Slots-1:0] below(int unsigned count);
    logic [Slots-1:0] mask;
    for (int unsigned i = 0; i < Slots; i++) begin
      mask[i] = i < count;
    end
    return mask;
  endfunction

  // In-thread prefix. A slot passes when it is ready, is not a second store
  // or a store without SB room, and follows no marker. The prefix holds the
  // leading slots that pass.
  therm_t [Threads-1:0] prefix;
  therm_t [Threads-1:0] store_below;
  logic   [Threads-1:0] has_store;
  logic   [Threads-1:0] ends_with_marker;
  logic   [Threads-1:0] store_blocked;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic logic [Slots-1:0] pass;
      automatic logic [  Slots:0] lead;
      for (int unsigned j = 0; j < Slots; j++) begin
        automatic logic store_earlier = 1'b0;
        automatic logic marker_earlier = 1'b0;
        for (int unsigned i = 0; i < j; i++) begin
          store_earlier  = store_earlier || slot_store_i[t][i];
          marker_earlier = marker_earlier || slot_marker_i[t][i];
        end
        pass[j] = slot_ready_i[t][j] && !marker_earlier &&
            !(slot_store_i[t][j] && (store_earlier || !sb_can_accept_i[t]));
      end
      for (int unsigned n = 0; n <= Slots; n++) begin
        lead[n] = &(pass | ~below(n));
      end
      prefix[t] = lead[Slots:1];

      // First store taken below each count, any store or marker taken, and a
      // first store held back for want of SB room
      store_below[t] = '0;
      has_store[t] = 1'b0;
      ends_with_marker[t] = 1'b0;
      store_blocked[t] = 1'b0;
      for (int unsigned j = 0; j < Slots; j++) begin
        automatic logic store_earlier = 1'b0;
        automatic logic marker_earlier = 1'b0;
        for (int unsigned i = 0; i < j; i++) begin
          store_earlier  = store_earlier || slot_store_i[t][i];
          marker_earlier = marker_earlier || slot_marker_i[t][i];
        end
        for (int unsigned n = j + 1; n <= Slots; n++) begin
          store_below[t][n] = store_below[t][n] || (lead[j+1] && slot_store_i[t][j]);
        end
        has_store[t] = has_store[t] || (lead[j+1] && slot_store_i[t][j]);
        ends_with_marker[t] = ends_with_marker[t] || (lead[j+1] && slot_marker_i[t][j]);
        store_blocked[t] = store_blocked[t] || (lead[j] && slot_ready_i[t][j] &&
            slot_store_i[t][j] && !store_earlier && !marker_earlier && !sb_can_accept_i[t]);
      end
    end
  end

  // Threads ahead of each thread in the rotation, from the first thread
  // alone, so no offer passes through a rotation. A store or marker in an
  // earlier thread's offer cuts the later threads even when that thread gets
  // too few slots to commit it, which changes nothing because the slots are
  // then used up anyway.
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

  // Offers after the store cut and the marker stop
  logic   [Threads-1:0] store_cut;
  therm_t [Threads-1:0] offer;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic logic store_before = 1'b0;
      for (int unsigned u = 0; u < Threads; u++) begin
        store_before = store_before || (ahead[u][t] && has_store[u]);
      end
      store_cut[t] = store_before && has_store[t];
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic logic marker_before = 1'b0;
      for (int unsigned u = 0; u < Threads; u++) begin
        marker_before = marker_before || (ahead[u][t] && ends_with_marker[u] && !store_cut[u]);
      end
      offer[t] = marker_before ? '0 : prefix[t] & ~(store_cut[t] ? store_below[t] : '0);
    end
  end

  // Slots used by the threads ahead, as a saturating sum, and the take
  therm_t [Threads-1:0] used;
  therm_t [Threads-1:0] take;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic logic [Slots:0] sum = {{Slots{1'b0}}, 1'b1};
      for (int unsigned u = 0; u < Threads; u++) begin
        automatic logic [Slots:0] addend = {(ahead[u][t] ? offer[u] : '0), 1'b1};
        automatic logic [Slots:0] total = {{Slots{1'b0}}, 1'b1};
        for (int unsigned m = 1; m <= Slots; m++) begin
          total[m] = 1'b0;
          for (int unsigned i = 0; i <= m; i++) begin
            total[m] = total[m] || (sum[i] && addend[m-i]);
          end
        end
        sum = total;
      end
      used[t] = sum[Slots:1];
      for (int unsigned n = 1; n <= Slots; n++) begin
        take[t][n] = offer[t][n] && !used[t][Slots+1-n];
      end
      sb_stall_o[t]   = store_blocked[t] && take[t] == prefix[t];
      take_count_o[t] = therm_count(take[t]);
    end
  end

  // Commit slot sources. Slot s takes slot j of the thread whose threads
  // ahead used exactly s - j slots.
  always_comb begin
    out_valid_o  = '0;
    out_thread_o = '0;
    out_slot_o   = '0;
    out_select_o = '0;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        for (int unsigned j = 0; j <= s; j++) begin
          automatic logic [Slots:0] used_at_least = {used[t], 1'b1};
          automatic int unsigned earlier = s - j;
          automatic logic used_exact = used_at_least[earlier] && !used_at_least[earlier+1];
          out_select_o[s][t][j] = take[t][j+1] && used_exact;
          if (take[t][j+1] && used_exact) begin
            out_valid_o[s]  = 1'b1;
            out_thread_o[s] = thread_t'(t);
            out_slot_o[s]   = 2'(j);
          end
        end
      end
    end
  end

endmodule
