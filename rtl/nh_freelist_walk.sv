// Rebuild mark and walk of one register class
//
// The mark records the registers that the committed maps of continuing
// threads keep, and counts them per thread. A register that several map
// entries share is counted once. The walk then steps through the registers
// four per cycle and writes every one that is not kept into the list of the
// partition being filled, just past that thread's kept count.
module nh_freelist_walk
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter int unsigned NumRegs = Cfg.int_pregs
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     clear_i,
    input logic                     mark_valid_i,
    input thread_t                  mark_thread_i,
    input logic    [GroupWidth-1:0] mark_areg_valid_i,
    input preg_t   [GroupWidth-1:0] mark_preg_i,

    input logic                    walk_start_i,
    input preg_t                   quota_i,
    input preg_t                   first_limit_i,
    input logic  [Cfg.threads-1:0] part_i,

    output logic                               walking_o,
    output logic                               marking_o,
    output logic  [ GroupWidth-1:0]            walk_write_o,
    output preg_t [ GroupWidth-1:0]            walk_addr_o,
    output preg_t [ GroupWidth-1:0]            walk_data_o,
    output logic  [    NumRegs-1:0]            owned_o,
    output logic  [Cfg.threads-1:0][PregW-1:0] owned_count_o
);

  localparam int unsigned Threads = Cfg.threads;

  logic [NumRegs-1:0] owned_q;
  logic [Threads-1:0][PregW-1:0] owned_count_q;
  logic walking_q;
  logic [PregW:0] walk_reg_q;
  logic filling_q;
  logic [ThreadW:0] fill_thread_q;
  preg_t fill_pos_q;
  preg_t fill_end_q;

  // Rebuild walk, four registers per cycle
  logic [GroupWidth-1:0] walk_free;
  logic next_part;
  preg_t next_owned;
  logic [GroupCntW-1:0] walk_total;
  logic [PregW:0] fill_pos_sum;

  always_comb begin
    logic [GroupCntW-1:0] rank;
    logic [PregW:0] pos;

    next_part  = 1'b0;
    next_owned = '0;
    for (int unsigned t = 1; t < Threads; t++) begin
      if (fill_thread_q == (ThreadW + 1)'(t - 1)) begin
        next_part  = part_i[t];
        next_owned = owned_count_q[t];
      end
    end

    rank = '0;
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      walk_free[k] = walking_q && (walk_reg_q + (PregW + 1)'(k) < (PregW + 1)'(NumRegs))
          && !owned_q[k+1];
      walk_data_o[k] = PregW'(walk_reg_q + (PregW + 1)'(k));
      pos = {1'b0, fill_pos_q} + (PregW + 1)'(rank);
      if (pos < {1'b0, fill_end_q}) begin
        walk_addr_o[k]  = pos[PregW-1:0];
        walk_write_o[k] = walk_free[k] && filling_q;
      end else begin
        walk_addr_o[k]  = pos[PregW-1:0] + next_owned;
        walk_write_o[k] = walk_free[k] && filling_q && next_part;
      end
      rank = rank + GroupCntW'(walk_free[k]);
    end
    walk_total   = rank;
    fill_pos_sum = {1'b0, fill_pos_q} + (PregW + 1)'(walk_total);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q     <= 1'b0;
      walk_reg_q    <= '0;
      filling_q     <= 1'b0;
      fill_thread_q <= '0;
      fill_pos_q    <= '0;
      fill_end_q    <= '0;
    end else if (walk_start_i) begin
      walking_q     <= 1'b1;
      walk_reg_q    <= (PregW + 1)'(1);
      filling_q     <= 1'b1;
      fill_thread_q <= '0;
      fill_pos_q    <= owned_count_q[0];
      fill_end_q    <= first_limit_i;
    end else if (walking_q) begin
      walk_reg_q <= walk_reg_q + (PregW + 1)'(GroupWidth);
      if (walk_reg_q + (PregW + 1)'(GroupWidth) >= (PregW + 1)'(NumRegs)) walking_q <= 1'b0;

      if (filling_q && fill_pos_sum >= {1'b0, fill_end_q}) begin
        if (next_part) begin
          fill_thread_q <= fill_thread_q + 1'b1;
          fill_pos_q    <= fill_pos_sum[PregW-1:0] + next_owned;
          fill_end_q    <= fill_end_q + quota_i;
        end else begin
          filling_q <= 1'b0;
        end
      end else begin
        fill_pos_q <= fill_pos_sum[PregW-1:0];
      end
    end
  end

  // Registers kept mapped by continuing threads. The RMT entries are
  // registered before the mark, because the owned-bit read and the compares
  // with the lower entries would otherwise follow the RMT read in one cycle.
  logic mark_valid_q;
  thread_t mark_thread_q;
  logic [GroupWidth-1:0] mark_mapped_q;
  preg_t [GroupWidth-1:0] mark_preg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q  <= 1'b0;
      mark_thread_q <= '0;
      mark_mapped_q <= '0;
      mark_preg_q   <= '0;
    end else begin
      mark_valid_q  <= mark_valid_i && !clear_i;
      mark_thread_q <= mark_thread_i;
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        mark_mapped_q[k] <= mark_valid_i && mark_areg_valid_i[k] && mark_preg_i[k] != '0;
        mark_preg_q[k]   <= mark_preg_i[k];
      end
    end
  end

  // An entry adds to the kept count only when its register is not kept yet
  // and no lower entry of the same read holds it
  logic [GroupWidth-1:0] mark_held;
  logic [GroupWidth-1:0] mark_new;
  logic [NumRegs-1:0] owned_d;

  always_comb begin
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      mark_held[k] = owned_q[mark_preg_q[k][$clog2(NumRegs)-1:0]];
      for (int unsigned j = 0; j < k; j++) begin
        if (mark_mapped_q[j] && mark_preg_q[j] == mark_preg_q[k]) mark_held[k] = 1'b1;
      end
      mark_new[k] = mark_mapped_q[k] && !mark_held[k];
    end

    owned_d = owned_q;
    for (int unsigned r = 1; r < NumRegs; r++) begin
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        if (mark_mapped_q[k] && mark_preg_q[k] == preg_t'(r)) owned_d[r] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q       <= '0;
      owned_count_q <= '0;
    end else if (clear_i) begin
      owned_q       <= '0;
      owned_count_q <= '0;
    end else if (mark_valid_q) begin
      owned_q <= owned_d;
      for (int unsigned t = 0; t < Threads; t++) begin
        if (mark_thread_q == thread_t'(t))
          owned_count_q[t] <= owned_count_q[t] + PregW'(nh_group_count(mark_new));
      end
    end else if (walking_q) begin
      owned_q <= owned_q >> GroupWidth;
    end
  end

  assign walking_o     = walking_q;
  assign marking_o     = mark_valid_q;
  assign owned_o       = owned_q;
  assign owned_count_o = owned_count_q;

`ifndef SYNTHESIS
  a_walk_fills_every_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(walking_q) |-> !filling_q);

  // Each newly kept register is counted exactly once, however many entries
  // hold it
  int newly_kept;
  assign newly_kept = $countones(owned_d & ~owned_q);

  a_mark_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_valid_q && !clear_i |-> newly_kept == int'(nh_group_count(
      mark_new
  )))
  else $error("kept register counted other than once");

  a_mark_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_valid_q |-> (mark_mapped_q[0] -> 32'(mark_preg_q[0]) < NumRegs) &&
      (mark_mapped_q[1] -> 32'(mark_preg_q[1]) < NumRegs) &&
      (mark_mapped_q[2] -> 32'(mark_preg_q[2]) < NumRegs) &&
      (mark_mapped_q[3] -> 32'(mark_preg_q[3]) < NumRegs))
  else $error("kept register out of range");

  a_walk_after_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_start_i |-> !mark_valid_q)
  else $error("rebuild walk started before the last mark was counted");
`endif

endmodule
