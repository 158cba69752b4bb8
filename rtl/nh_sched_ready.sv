// Ready table of one register class, with same-cycle merge on dispatch reads
//
// Each physical register has a ready bit and the shadows of the loads its
// value depends on. A wakeup sets both, confirm clears shadow bits, poison
// resets every register holding a poisoned bit, and a register allocated at
// dispatch becomes not ready. Dispatch reads see this cycle's wakeups,
// confirms and poisons applied, so a consumer cannot miss a broadcast made in
// its own dispatch cycle.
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

  logic [Regs-1:0] ready_q;
  shadow_t [Regs-1:0] shadow_q;
  logic [Regs-1:0] ready_merged;
  shadow_t [Regs-1:0] shadow_merged;
  logic [Regs-1:0] allocated;

  // Wakeups of this class. Each source has already dropped its poisoned
  // broadcasts.
  logic [Wakeups-1:0] wake_live;
  always_comb begin
    for (int unsigned w = 0; w < Wakeups; w++) begin
      wake_live[w] = wakeup_i[w].valid && wakeup_i[w].dst.valid &&
          (wakeup_i[w].dst.rclass == Class);
    end
  end

  // Each bus is decoded once to a register one-hot
  logic [Wakeups-1:0][Regs-1:0] wake_hit;
  always_comb begin
    for (int unsigned w = 0; w < Wakeups; w++) begin
      wake_hit[w] = '0;
      if (wake_live[w]) wake_hit[w][wakeup_i[w].dst.idx[RegW-1:0]] = 1'b1;
    end
  end

  // Wakeup, poison and confirm applied per register
  always_comb begin
    for (int unsigned r = 0; r < Regs; r++) begin
      logic    woken;
      shadow_t woken_shadow;
      woken = 1'b0;
      woken_shadow = '0;
      for (int unsigned w = 0; w < Wakeups; w++) begin
        if (wake_hit[w][r]) begin
          woken = 1'b1;
          woken_shadow |= wakeup_i[w].shadow;
        end
      end
      if (woken) begin
        ready_merged[r]  = 1'b1;
        shadow_merged[r] = woken_shadow & ~confirm_i;
      end else if (|(shadow_q[r] & poison_i)) begin
        ready_merged[r]  = 1'b0;
        shadow_merged[r] = '0;
      end else begin
        ready_merged[r]  = ready_q[r];
        shadow_merged[r] = shadow_q[r] & ~confirm_i;
      end
    end
  end

  // New destinations from dispatch
  always_comb begin
    allocated = '0;
    for (int unsigned u = 0; u < GroupWidth; u++) begin
      if (alloc_dst_i[u].valid && (alloc_dst_i[u].rclass == Class)) begin
        allocated[alloc_dst_i[u].idx[RegW-1:0]] = 1'b1;
      end
    end
  end

  // Register 0 holds zero and is never allocated, so it stays ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= '1;
      shadow_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Regs; r++) begin
        if (r == 0) begin
          ready_q[r]  <= 1'b1;
          shadow_q[r] <= '0;
        end else if (allocated[r]) begin
          ready_q[r]  <= 1'b0;
          shadow_q[r] <= '0;
        end else begin
          ready_q[r]  <= ready_merged[r];
          shadow_q[r] <= shadow_merged[r];
        end
      end
    end
  end

  // Dispatch reads. The table is read as registered and this cycle's
  // wakeups are compared with the read tags directly, so a select in this
  // cycle never has to pass the per-register merge and the wide read mux.
  always_comb begin
    for (int unsigned k = 0; k < Reads; k++) begin
      logic    woken;
      shadow_t woken_shadow;
      preg_t   index;
      index = read_i[k].idx;
      woken = 1'b0;
      woken_shadow = '0;
      for (int unsigned w = 0; w < Wakeups; w++) begin
        if (wake_live[w] && (wakeup_i[w].dst.idx == index)) begin
          woken = 1'b1;
          woken_shadow |= wakeup_i[w].shadow;
        end
      end
      if (woken) begin
        read_ready_o[k]  = 1'b1;
        read_shadow_o[k] = woken_shadow & ~confirm_i;
      end else if (|(shadow_q[index[RegW-1:0]] & poison_i)) begin
        read_ready_o[k]  = 1'b0;
        read_shadow_o[k] = '0;
      end else begin
        read_ready_o[k]  = ready_q[index[RegW-1:0]];
        read_shadow_o[k] = shadow_q[index[RegW-1:0]] & ~confirm_i;
      end
    end
  end

`ifndef SYNTHESIS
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
  end
`endif

endmodule
