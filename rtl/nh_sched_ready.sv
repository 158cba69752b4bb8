// Ready table of both register classes, with same-cycle merge on dispatch reads
//
// Each physical register has a ready bit in flops. Shadow bits are not kept
// per register: every shadow bit on a wakeup is confirmed or poisoned at most
// two cycles later, so the wakeups of the last two cycles hold every shadow
// bit a register can still carry, and we keep only those, in one table for
// both classes. Dispatch reads see this cycle's wakeups, confirms and poisons
// applied, so a consumer cannot miss a broadcast made in its own dispatch cycle.
module nh_sched_ready
  import nh_pkg::*;
#(
    parameter int unsigned IntRegs = 288,
    parameter int unsigned FpRegs  = 224,
    parameter int unsigned Wakeups = 7,
    parameter int unsigned Reads   = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_wakeup_t [   Wakeups-1:0] wakeup_i,
    input shadow_t                     confirm_i,
    input shadow_t                     poison_i,
    input preg_ref_t  [GroupWidth-1:0] alloc_dst_i,

    // Each read returns the state of its own class
    input  preg_ref_t [Reads-1:0] read_i,
    output logic      [Reads-1:0] read_ready_o,
    output shadow_t   [Reads-1:0] read_shadow_o
);

  localparam int unsigned IntW = $clog2(IntRegs);
  localparam int unsigned FpW = $clog2(FpRegs);
  localparam int unsigned Regs = IntRegs + FpRegs;

  // Recent wakeups: age 0 holds last cycle's, age 1 the cycle before. A
  // register has at most one recent entry, and an empty entry has no shadow.
  localparam int unsigned Ages = 2;

  typedef struct packed {
    rclass_e rclass;
    preg_t   idx;
    shadow_t shadow;
  } recent_t;

  logic [IntRegs-1:0] ready_int_q;
  logic [IntRegs-1:0] ready_int_d;
  logic [FpRegs-1:0] ready_fp_q;
  logic [FpRegs-1:0] ready_fp_d;
  recent_t [Ages-1:0][Wakeups-1:0] recent_q;
  recent_t [Ages-1:0][Wakeups-1:0] recent_d;

  // Each source has already dropped its poisoned broadcasts
  logic [Wakeups-1:0] wake_live;
  always_comb begin
    for (int unsigned w = 0; w < Wakeups; w++) begin
      wake_live[w] = wakeup_i[w].valid && wakeup_i[w].dst.valid;
    end
  end

  function automatic logic allocated_now(rclass_e rclass, preg_t index,
                                         preg_ref_t [GroupWidth-1:0] alloc);
    logic hit;
    hit = 1'b0;
    for (int unsigned u = 0; u < GroupWidth; u++) begin
      if (alloc[u].valid && alloc[u].rclass == rclass && alloc[u].idx == index) hit = 1'b1;
    end
    return hit;
  endfunction

  function automatic logic woken_now(rclass_e rclass, preg_t index, logic [Wakeups-1:0] live,
                                     nh_wakeup_t [Wakeups-1:0] wakeup);
    logic hit;
    hit = 1'b0;
    for (int unsigned w = 0; w < Wakeups; w++) begin
      if (live[w] && wakeup[w].dst.rclass == rclass && wakeup[w].dst.idx == index) hit = 1'b1;
    end
    return hit;
  endfunction

  // Register one-hots of the wakeups, allocations and poisoned entries
  logic [IntRegs-1:0] woken_int;
  logic [IntRegs-1:0] allocated_int;
  logic [IntRegs-1:0] poisoned_int;
  logic [ FpRegs-1:0] woken_fp;
  logic [ FpRegs-1:0] allocated_fp;
  logic [ FpRegs-1:0] poisoned_fp;

  always_comb begin
    woken_int = '0;
    allocated_int = '0;
    poisoned_int = '0;
    woken_fp = '0;
    allocated_fp = '0;
    poisoned_fp = '0;
    for (int unsigned w = 0; w < Wakeups; w++) begin
      if (wake_live[w]) begin
        if (wakeup_i[w].dst.rclass == RC_INT) woken_int[wakeup_i[w].dst.idx[IntW-1:0]] = 1'b1;
        else woken_fp[wakeup_i[w].dst.idx[FpW-1:0]] = 1'b1;
      end
    end
    for (int unsigned u = 0; u < GroupWidth; u++) begin
      if (alloc_dst_i[u].valid) begin
        if (alloc_dst_i[u].rclass == RC_INT) allocated_int[alloc_dst_i[u].idx[IntW-1:0]] = 1'b1;
        else allocated_fp[alloc_dst_i[u].idx[FpW-1:0]] = 1'b1;
      end
    end
    for (int unsigned a = 0; a < Ages; a++) begin
      for (int unsigned w = 0; w < Wakeups; w++) begin
        if (|(recent_q[a][w].shadow & poison_i)) begin
          if (recent_q[a][w].rclass == RC_INT) poisoned_int[recent_q[a][w].idx[IntW-1:0]] = 1'b1;
          else poisoned_fp[recent_q[a][w].idx[FpW-1:0]] = 1'b1;
        end
      end
    end
  end

  // Register 0 of each class holds zero and is never allocated, so it stays
  // ready
  always_comb begin
    for (int unsigned r = 0; r < IntRegs; r++) begin
      if (r == 0) ready_int_d[r] = 1'b1;
      else if (allocated_int[r]) ready_int_d[r] = 1'b0;
      else if (woken_int[r]) ready_int_d[r] = 1'b1;
      else if (poisoned_int[r]) ready_int_d[r] = 1'b0;
      else ready_int_d[r] = ready_int_q[r];
    end
    for (int unsigned r = 0; r < FpRegs; r++) begin
      if (r == 0) ready_fp_d[r] = 1'b1;
      else if (allocated_fp[r]) ready_fp_d[r] = 1'b0;
      else if (woken_fp[r]) ready_fp_d[r] = 1'b1;
      else if (poisoned_fp[r]) ready_fp_d[r] = 1'b0;
      else ready_fp_d[r] = ready_fp_q[r];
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
          !allocated_now(wakeup_i[w].dst.rclass, wakeup_i[w].dst.idx, alloc_dst_i);
      merged = '0;
      for (int unsigned v = 0; v < Wakeups; v++) begin
        if (wake_live[v] && wakeup_i[v].dst.rclass == wakeup_i[w].dst.rclass &&
            wakeup_i[v].dst.idx == wakeup_i[w].dst.idx) begin
          merged |= wakeup_i[v].shadow;
          if (v < w) first = 1'b0;
        end
      end
      recent_d[0][w].rclass = wakeup_i[w].dst.rclass;
      recent_d[0][w].idx = wakeup_i[w].dst.idx;
      recent_d[0][w].shadow = first ? merged & ~confirm_i : '0;

      older = recent_q[0][w];
      recent_d[1][w].rclass = older.rclass;
      recent_d[1][w].idx = older.idx;
      recent_d[1][w].shadow = older.shadow & ~confirm_i;
      if (|(older.shadow & poison_i) || woken_now(
              older.rclass, older.idx, wake_live, wakeup_i
          ) || allocated_now(
              older.rclass, older.idx, alloc_dst_i
          )) begin
        recent_d[1][w].shadow = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_int_q <= '1;
      ready_fp_q  <= '1;
      recent_q    <= '0;
    end else begin
      ready_int_q <= ready_int_d;
      ready_fp_q  <= ready_fp_d;
      recent_q    <= recent_d;
    end
  end

  // Dispatch reads. The table is read as registered and this cycle's
  // wakeups are compared with the read tags directly, so a select in this
  // cycle never has to pass the register update and the wide read mux.
  always_comb begin
    for (int unsigned k = 0; k < Reads; k++) begin
      logic    bypass;
      logic    held_ready;
      shadow_t bypass_shadow;
      shadow_t held_shadow;
      rclass_e rclass;
      preg_t   index;
      rclass = read_i[k].rclass;
      index = read_i[k].idx;
      bypass = 1'b0;
      bypass_shadow = '0;
      held_shadow = '0;
      for (int unsigned w = 0; w < Wakeups; w++) begin
        if (wake_live[w] && wakeup_i[w].dst.rclass == rclass && wakeup_i[w].dst.idx == index) begin
          bypass = 1'b1;
          bypass_shadow |= wakeup_i[w].shadow;
        end
      end
      for (int unsigned a = 0; a < Ages; a++) begin
        for (int unsigned w = 0; w < Wakeups; w++) begin
          if (recent_q[a][w].rclass == rclass && recent_q[a][w].idx == index) begin
            held_shadow |= recent_q[a][w].shadow;
          end
        end
      end
      held_ready = (rclass == RC_INT) ? ready_int_q[index[IntW-1:0]] : ready_fp_q[index[FpW-1:0]];
      if (bypass) begin
        read_ready_o[k]  = 1'b1;
        read_shadow_o[k] = bypass_shadow & ~confirm_i;
      end else if (|(held_shadow & poison_i)) begin
        read_ready_o[k]  = 1'b0;
        read_shadow_o[k] = '0;
      end else begin
        read_ready_o[k]  = held_ready;
        read_shadow_o[k] = held_shadow & ~confirm_i;
      end
    end
  end

`ifndef SYNTHESIS
  // Per-register view of both classes, FP registers above the integer ones,
  // also read by the coverage bind
  logic [Regs-1:0] ready_q;
  shadow_t [Regs-1:0] shadow_q;
  always_comb begin
    ready_q  = {ready_fp_q, ready_int_q};
    shadow_q = '0;
    for (int unsigned a = 0; a < Ages; a++) begin
      for (int unsigned w = 0; w < Wakeups; w++) begin
        if (recent_q[a][w].rclass == RC_INT) begin
          shadow_q[recent_q[a][w].idx[IntW-1:0]] |= recent_q[a][w].shadow;
        end else begin
          shadow_q[IntRegs+32'(recent_q[a][w].idx[FpW-1:0])] |= recent_q[a][w].shadow;
        end
      end
    end
  end

  // Register 0 of either class stays ready and is never woken with a shadow
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q[0] && ready_q[IntRegs]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_q[0] == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_q[IntRegs] == '0);

  for (genvar k = 0; k < Reads; k++) begin : gen_read_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (read_i[k].valid && read_i[k].rclass == RC_INT) |-> (read_i[k].idx < PregW'(IntRegs)));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (read_i[k].valid && read_i[k].rclass == RC_FP) |-> (read_i[k].idx < PregW'(FpRegs)));
  end
  for (genvar u = 0; u < GroupWidth; u++) begin : gen_alloc_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_dst_i[u].valid |-> (alloc_dst_i[u].idx != '0 && alloc_dst_i[u].idx <
        PregW'((alloc_dst_i[u].rclass == RC_INT) ? IntRegs : FpRegs)));
  end
  for (genvar w = 0; w < Wakeups; w++) begin : gen_wake_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wake_live[w] |-> (wakeup_i[w].dst.idx <
        PregW'((wakeup_i[w].dst.rclass == RC_INT) ? IntRegs : FpRegs)));
    // An entry keeps the class of the bus it came from
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        recent_q[0][w].shadow != '0 |-> recent_q[0][w].rclass == $past(
        wakeup_i[w].dst.rclass
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        recent_q[1][w].shadow != '0 |-> recent_q[1][w].rclass == $past(
        recent_q[0][w].rclass
    ));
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
              {recent_q[0][w].rclass, recent_q[0][w].idx} !=
              {recent_q[0][v].rclass, recent_q[0][v].idx});
        end
        if (a == 1) begin : gen_across_ages
          assert property (@(posedge clk_i) disable iff (!rst_ni)
              (recent_q[0][w].shadow != '0 && recent_q[1][v].shadow != '0) |->
              {recent_q[0][w].rclass, recent_q[0][w].idx} !=
              {recent_q[1][v].rclass, recent_q[1][v].idx});
        end
      end
    end
  end
`endif

endmodule
