// Ready table of one register class, with same-cycle merge on dispatch reads
//
// Each physical register has a ready bit in flops. Shadow bits are not kept
// per register: every shadow bit on a wakeup is confirmed or poisoned at most
// two cycles later, so the wakeups of the last two cycles hold every shadow
// bit a register can still carry, and we keep only those. Dispatch reads see
// this cycle's wakeups, confirms and poisons applied, so a consumer cannot
// miss a broadcast made in its own dispatch cycle.
module nh_sched_ready
  import nh_pkg::*;
#(
    parameter int unsigned Regs = 288,
    parameter rclass_e Class = RC_INT,
    parameter int unsigned Wakeups = 7,
    parameter int unsigned Reads = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_wakeup_t [   Wakeups-1:0] wakeup_i,
    input shadow_t                     confirm_i,
    input shadow_t                     poison_i,
    input preg_ref_t  [GroupWidth-1:0] alloc_dst_i,

    input  preg_ref_t [Reads-1:0] read_i,
    output logic      [Reads-1:0] read_ready_o,
    output shadow_t   [Reads-1:0] read_shadow_o
);

  localparam int unsigned RegW = $clog2(Regs);

  // Recent wakeups: age 0 holds last cycle's, age 1 the cycle before. A
  // register has at most one recent entry, and an empty entry has no shadow.
  localparam int unsigned Ages = 2;

  typedef struct packed {
    preg_t   idx;
    shadow_t shadow;
  } recent_t;

  logic [Regs-1:0] ready_q;
  logic [Regs-1:0] ready_d;
  recent_t [Ages-1:0][Wakeups-1:0] recent_q;
  recent_t [Ages-1:0][Wakeups-1:0] recent_d;

  // Wakeups of this class. Each source has already dropped its poisoned
  // broadcasts.
  logic [Wakeups-1:0] wake_live;
  always_comb begin
    for (int unsigned w = 0; w < Wakeups; w++) begin
      wake_live[w] = wakeup_i[w].valid && wakeup_i[w].dst.valid &&
          (wakeup_i[w].dst.rclass == Class);
    end
  end

  function automatic logic allocated_now(preg_t index, preg_ref_t [GroupWidth-1:0] alloc);
    logic hit;
    hit = 1'b0;
    for (int unsigned u = 0; u < GroupWidth; u++) begin
      if (alloc[u].valid && alloc[u].rclass == Class && alloc[u].idx == index) hit = 1'b1;
    end
    return hit;
  endfunction

  function automatic logic woken_now(preg_t index, logic [Wakeups-1:0] live,
                                     nh_wakeup_t [Wakeups-1:0] wakeup);
    logic hit;
    hit = 1'b0;
    for (int unsigned w = 0; w < Wakeups; w++) begin
      if (live[w] && wakeup[w].dst.idx == index) hit = 1'b1;
    end
    return hit;
  endfunction

  // Register one-hots of the wakeups, allocations and poisoned entries
  logic [Regs-1:0] woken;
  logic [Regs-1:0] allocated;
  logic [Regs-1:0] poisoned;

  always_comb begin
    woken = '0;
    allocated = '0;
    poisoned = '0;
    for (int unsigned w = 0; w < Wakeups; w++) begin
      if (wake_live[w]) woken[wakeup_i[w].dst.idx[RegW-1:0]] = 1'b1;
    end
    for (int unsigned u = 0; u < GroupWidth; u++) begin
      if (alloc_dst_i[u].valid && (alloc_dst_i[u].rclass == Class)) begin
        allocated[alloc_dst_i[u].idx[RegW-1:0]] = 1'b1;
      end
    end
    for (int unsigned a = 0; a < Ages; a++) begin
      for (int unsigned w = 0; w < Wakeups; w++) begin
        if (|(recent_q[a][w].shadow & poison_i)) begin
          poisoned[recent_q[a][w].idx[RegW-1:0]] = 1'b1;
        end
      end
    end
  end

  // Register 0 holds zero and is never allocated, so it stays ready
  always_comb begin
    for (int unsigned r = 0; r < Regs; r++) begin
      if (r == 0) ready_d[r] = 1'b1;
      else if (allocated[r]) ready_d[r] = 1'b0;
      else if (woken[r]) ready_d[r] = 1'b1;
      else if (poisoned[r]) ready_d[r] = 1'b0;
      else ready_d[r] = ready_q[r];
    end
  end

  // Recent entries. Buses that wake the same register share one entry with
  // the union of their shadows, so that a poison of either clears both.
  always_comb begin
    for (int unsigned w = 0; w < Wakeups; w++) begin
      logic    first;
      shadow_t merged;
      recent_t older;
      first = wake_live[w] && wakeup_i[w].dst.idx != '0 &&
          !allocated_now(wakeup_i[w].dst.idx, alloc_dst_i);
      merged = '0;
      for (int unsigned v = 0; v < Wakeups; v++) begin
        if (wake_live[v] && wakeup_i[v].dst.idx == wakeup_i[w].dst.idx) begin
          merged |= wakeup_i[v].shadow;
          if (v < w) first = 1'b0;
        end
      end
      recent_d[0][w].idx = wakeup_i[w].dst.idx;
      recent_d[0][w].shadow = first ? merged & ~confirm_i : '0;

      older = recent_q[0][w];
      recent_d[1][w].idx = older.idx;
      recent_d[1][w].shadow = older.shadow & ~confirm_i;
      if (|(older.shadow & poison_i) || woken_now(
              older.idx, wake_live, wakeup_i
          ) || allocated_now(
              older.idx, alloc_dst_i
          )) begin
        recent_d[1][w].shadow = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= '1;
      recent_q <= '0;
    end else begin
      ready_q  <= ready_d;
      recent_q <= recent_d;
    end
  end

  // Dispatch reads. The table is read as registered and this cycle's
  // wakeups are compared with the read tags directly, so a select in this
  // cycle never has to pass the register update and the wide read mux.
  always_comb begin
    for (int unsigned k = 0; k < Reads; k++) begin
      logic    bypass;
      shadow_t bypass_shadow;
      shadow_t held_shadow;
      preg_t   index;
      index = read_i[k].idx;
      bypass = 1'b0;
      bypass_shadow = '0;
      held_shadow = '0;
      for (int unsigned w = 0; w < Wakeups; w++) begin
        if (wake_live[w] && (wakeup_i[w].dst.idx == index)) begin
          bypass = 1'b1;
          bypass_shadow |= wakeup_i[w].shadow;
        end
      end
      for (int unsigned a = 0; a < Ages; a++) begin
        for (int unsigned w = 0; w < Wakeups; w++) begin
          if (recent_q[a][w].idx == index) held_shadow |= recent_q[a][w].shadow;
        end
      end
      if (bypass) begin
        read_ready_o[k]  = 1'b1;
        read_shadow_o[k] = bypass_shadow & ~confirm_i;
      end else if (|(held_shadow & poison_i)) begin
        read_ready_o[k]  = 1'b0;
        read_shadow_o[k] = '0;
      end else begin
        read_ready_o[k]  = ready_q[index[RegW-1:0]];
        read_shadow_o[k] = held_shadow & ~confirm_i;
      end
    end
  end

`ifndef SYNTHESIS
  // Per-register view of the recent shadows, also read by the coverage bind
  shadow_t [Regs-1:0] shadow_q;
  always_comb begin
    shadow_q = '0;
    for (int unsigned a = 0; a < Ages; a++) begin
      for (int unsigned w = 0; w < Wakeups; w++) begin
        shadow_q[recent_q[a][w].idx[RegW-1:0]] |= recent_q[a][w].shadow;
      end
    end
  end

  // Register 0 is never woken with a shadow
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_q[0] == '0);

  for (genvar k = 0; k < Reads; k++) begin : gen_read_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (read_i[k].valid && read_i[k].rclass == Class) |-> (read_i[k].idx < PregW'(Regs)));
  end
  for (genvar u = 0; u < GroupWidth; u++) begin : gen_alloc_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (alloc_dst_i[u].valid && alloc_dst_i[u].rclass == Class) |->
        (alloc_dst_i[u].idx != '0 && alloc_dst_i[u].idx < PregW'(Regs)));
  end
  for (genvar w = 0; w < Wakeups; w++) begin : gen_wake_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wake_live[w] |-> (wakeup_i[w].dst.idx < PregW'(Regs)));
    // Two cycles of history are enough: every shadow bit of the older age
    // is confirmed or poisoned in this cycle
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (recent_q[1][w].shadow & ~confirm_i & ~poison_i) == '0);
  end
  for (genvar a = 0; a < Ages; a++) begin : gen_recent_check
    for (genvar w = 0; w < Wakeups; w++) begin : gen_entry
      for (genvar v = 0; v < Wakeups; v++) begin : gen_other
        // One recent entry per register
        if (a == 0 && v > w) begin : gen_same_age
          assert property (@(posedge clk_i) disable iff (!rst_ni)
              (recent_q[0][w].shadow != '0 && recent_q[0][v].shadow != '0) |->
              recent_q[0][w].idx != recent_q[0][v].idx);
        end
        if (a == 1) begin : gen_across_ages
          assert property (@(posedge clk_i) disable iff (!rst_ni)
              (recent_q[0][w].shadow != '0 && recent_q[1][v].shadow != '0) |->
              recent_q[0][w].idx != recent_q[1][v].idx);
        end
      end
    end
  end
`endif

endmodule
