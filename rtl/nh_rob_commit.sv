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

  // Share the slots from the rotating first thread
  count_t [Threads-1:0] take;
  count_t [Threads-1:0] offset;

  always_comb begin
    automatic count_t room = count_t'(CommitWidth);
    automatic logic   store_used = 1'b0;
    automatic logic   halt = 1'b0;
    take = '0;
    offset = '0;
    sb_stall_o = '0;
    for (int unsigned step = 0; step < Threads; step++) begin
      automatic int unsigned t = (32'(first_i) + step) % Threads;
      automatic count_t count = '0;
      if (!halt) begin
        count = (prefix[t] < room) ? prefix[t] : room;
        if (store_used && count > store_pos[t]) begin
          count = store_pos[t];
        end
      end
      if (count > store_pos[t]) begin
        store_used = 1'b1;
      end
      if (ends_with_marker[t] && count == prefix[t] && count != '0) begin
        halt = 1'b1;
      end
      take[t] = count;
      offset[t] = count_t'(CommitWidth) - room;
      room = room - count;
      sb_stall_o[t] = store_blocked[t] && count == prefix[t];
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
