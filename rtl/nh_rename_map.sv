// Speculative and committed map tables, with the checkpointed maps
//
// The R2 group reads the map of its thread and bypasses from the older uops
// of its own group, as named by the bypass selects worked out in R1. An
// eliminated move takes its source's mapping as its destination. The
// previous group wrote the map at the end of the last cycle, so no bypass
// between groups is needed. A branch flush loads the
// checkpointed map, a thread flush loads the committed map as it stands
// after this cycle's commits, and a restart clears both maps to register 0.
module nh_rename_map
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Cfg.threads-1:0] restart_i,

    // R2 group
    input  logic                                       grp_write_i,
    input  thread_t                                    grp_thread_i,
    input  areg_ref_t [GroupWidth-1:0]                 grp_src1_i,
    input  areg_ref_t [GroupWidth-1:0]                 grp_src2_i,
    input  areg_ref_t [GroupWidth-1:0]                 grp_dst_i,
    input  logic      [GroupWidth-1:0]                 grp_dst_valid_i,
    input  logic      [GroupWidth-1:0]                 grp_elim_i,
    input  preg_t     [GroupWidth-1:0]                 grp_pop_preg_i,
    input  logic      [GroupWidth-1:0][GroupWidth-1:0] grp_src1_bypass_i,
    input  logic      [GroupWidth-1:0][GroupWidth-1:0] grp_src2_bypass_i,
    input  logic      [GroupWidth-1:0][GroupWidth-1:0] grp_dst_bypass_i,
    input  logic                                       grp_ckpt_valid_i,
    input  ckpt_t                                      grp_ckpt_i,
    input  logic      [           1:0]                 grp_ckpt_slot_i,
    output preg_t     [GroupWidth-1:0]                 src1_preg_o,
    output preg_t     [GroupWidth-1:0]                 src2_preg_o,
    output preg_t     [GroupWidth-1:0]                 old_dst_o,
    output preg_t     [GroupWidth-1:0]                 dst_preg_o,

    input nh_commit_t [CommitWidth-1:0] commit_i,
    input nh_flush_t  [ NumFlushes-1:0] flush_i,

    input  thread_t                  rmt_rd_thread_i,
    input  rclass_e                  rmt_rd_class_i,
    input  areg_t   [GroupWidth-1:0] rmt_rd_areg_i,
    output preg_t   [GroupWidth-1:0] rmt_rd_preg_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned ThreadIdxW = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned Ckpts = Cfg.ckpts;
  localparam int unsigned CkptIdxW = (Ckpts > 1) ? $clog2(Ckpts) : 1;
  localparam int unsigned IntAregs = Cfg.int_aregs;
  localparam int unsigned FpAregs = Cfg.fp_aregs;
  localparam int unsigned IntAregW = $clog2(IntAregs);
  localparam int unsigned FpAregW = $clog2(FpAregs);

  typedef preg_t [IntAregs-1:0] int_map_t;
  typedef preg_t [FpAregs-1:0] fp_map_t;
  typedef logic [ThreadIdxW-1:0] tidx_t;

  int_map_t [Threads-1:0] map_int_q;
  fp_map_t [Threads-1:0] map_fp_q;
  int_map_t [Threads-1:0] rmt_int_q;
  fp_map_t [Threads-1:0] rmt_fp_q;
  int_map_t ckpt_int_q[Ckpts];
  fp_map_t ckpt_fp_q[Ckpts];

  int_map_t [Threads-1:0] map_int_d;
  fp_map_t [Threads-1:0] map_fp_d;
  int_map_t [Threads-1:0] rmt_int_d;
  fp_map_t [Threads-1:0] rmt_fp_d;
  int_map_t save_int;
  fp_map_t save_fp;

  tidx_t grp_idx;
  int_map_t grp_map_int;
  fp_map_t grp_map_fp;

  assign grp_idx = grp_thread_i[ThreadIdxW-1:0];
  assign grp_map_int = map_int_q[grp_idx];
  assign grp_map_fp = map_fp_q[grp_idx];

  function automatic preg_t map_read(int_map_t map_int, fp_map_t map_fp, areg_ref_t areg);
    if (!areg.valid) return '0;
    if (areg.rclass == RC_INT) return map_int[IntAregW'(areg.idx)];
    return map_fp[FpAregW'(areg.idx)];
  endfunction

  function automatic logic same_areg(areg_ref_t a, areg_ref_t b);
    return a.valid && b.valid && a.rclass == b.rclass && a.idx == b.idx;
  endfunction

  function automatic preg_t bypass_pick(logic [GroupWidth-1:0] select,
                                        preg_t [GroupWidth-1:0] dst_preg, preg_t mapped);
    preg_t picked;
    picked = (select == '0) ? mapped : '0;
    for (int unsigned i = 0; i < GroupWidth; i++) begin
      if (select[i]) picked |= dst_preg[i];
    end
    return picked;
  endfunction

  // Destinations. R1 never eliminates a move whose source comes from another
  // eliminated move, so a move's source needs the popped registers only, and
  // the bypass below gains this one level.
  preg_t [GroupWidth-1:0] grp_dst_preg;

  always_comb begin
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      grp_dst_preg[j] = grp_pop_preg_i[j];
      if (grp_elim_i[j]) begin
        grp_dst_preg[j] = bypass_pick(grp_src1_bypass_i[j], grp_pop_preg_i,
                                      map_read(grp_map_int, grp_map_fp, grp_src1_i[j]));
      end
    end
  end

  assign dst_preg_o = grp_dst_preg;

  // Map read with intra-group bypass
  always_comb begin
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      src1_preg_o[j] = bypass_pick(grp_src1_bypass_i[j], grp_dst_preg,
                                   map_read(grp_map_int, grp_map_fp, grp_src1_i[j]));
      src2_preg_o[j] = bypass_pick(grp_src2_bypass_i[j], grp_dst_preg,
                                   map_read(grp_map_int, grp_map_fp, grp_src2_i[j]));
      old_dst_o[j] = bypass_pick(grp_dst_bypass_i[j], grp_dst_preg,
                                 map_read(grp_map_int, grp_map_fp, grp_dst_i[j]));
      if (!grp_dst_valid_i[j]) old_dst_o[j] = '0;
    end
  end

  // Map after the branch, for its checkpoint
  always_comb begin
    save_int = grp_map_int;
    save_fp  = grp_map_fp;
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      if (grp_dst_valid_i[j] && j <= 32'(grp_ckpt_slot_i)) begin
        if (grp_dst_i[j].rclass == RC_INT) save_int[IntAregW'(grp_dst_i[j].idx)] = grp_dst_preg[j];
        else save_fp[FpAregW'(grp_dst_i[j].idx)] = grp_dst_preg[j];
      end
    end
  end

  // Committed map
  always_comb begin
    rmt_int_d = rmt_int_q;
    rmt_fp_d  = rmt_fp_q;
    for (int unsigned s = 0; s < CommitWidth; s++) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (commit_i[s].valid && commit_i[s].dst.valid && commit_i[s].thread == thread_t'(t)) begin
          if (commit_i[s].dst.rclass == RC_FP)
            rmt_fp_d[t][FpAregW'(commit_i[s].dst_areg.idx)] = commit_i[s].dst.idx;
          else if (commit_i[s].dst_areg.idx != '0)
            rmt_int_d[t][IntAregW'(commit_i[s].dst_areg.idx)] = commit_i[s].dst.idx;
        end
      end
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      if (restart_i[t]) begin
        rmt_int_d[t] = '0;
        rmt_fp_d[t]  = '0;
      end
    end
  end

  // Checkpointed map named by each flush. The index is decoded first and the
  // maps are picked by AND-OR, so the raw checkpoint bits of the flush keep a
  // small fanout and reach the R2 and D kills early.
  int_map_t [NumFlushes-1:0] flush_map_int;
  fp_map_t  [NumFlushes-1:0] flush_map_fp;

  always_comb begin
    for (int unsigned f = 0; f < NumFlushes; f++) begin
      logic [Ckpts-1:0] pick;
      pick = '0;
      pick[CkptIdxW'(flush_i[f].ckpt)] = 1'b1;
      flush_map_int[f] = '0;
      flush_map_fp[f] = '0;
      for (int unsigned c = 0; c < Ckpts; c++) begin
        if (pick[c]) begin
          flush_map_int[f] |= ckpt_int_q[c];
          flush_map_fp[f] |= ckpt_fp_q[c];
        end
      end
    end
  end

  // Speculative map
  always_comb begin
    map_int_d = map_int_q;
    map_fp_d  = map_fp_q;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (grp_write_i && grp_idx == tidx_t'(t)) begin
        for (int unsigned j = 0; j < GroupWidth; j++) begin
          if (grp_dst_valid_i[j]) begin
            if (grp_dst_i[j].rclass == RC_INT)
              map_int_d[t][IntAregW'(grp_dst_i[j].idx)] = grp_dst_preg[j];
            else map_fp_d[t][FpAregW'(grp_dst_i[j].idx)] = grp_dst_preg[j];
          end
        end
      end

      for (int unsigned f = 0; f < NumFlushes; f++) begin
        if (flush_i[f].valid && flush_i[f].thread == thread_t'(t)) begin
          if (flush_i[f].kind == FLUSH_THREAD) begin
            map_int_d[t] = rmt_int_d[t];
            map_fp_d[t]  = rmt_fp_d[t];
          end else begin
            map_int_d[t] = flush_map_int[f];
            map_fp_d[t]  = flush_map_fp[f];
          end
        end
      end

      if (restart_i[t]) begin
        map_int_d[t] = '0;
        map_fp_d[t]  = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_int_q <= '0;
      map_fp_q  <= '0;
      rmt_int_q <= '0;
      rmt_fp_q  <= '0;
    end else begin
      map_int_q <= map_int_d;
      map_fp_q  <= map_fp_d;
      rmt_int_q <= rmt_int_d;
      rmt_fp_q  <= rmt_fp_d;
    end
  end

  // Checkpointed maps hold data only and are written before any flush can name them
  always_ff @(posedge clk_i) begin
    if (grp_write_i && grp_ckpt_valid_i) begin
      ckpt_int_q[CkptIdxW'(grp_ckpt_i)] <= save_int;
      ckpt_fp_q[CkptIdxW'(grp_ckpt_i)]  <= save_fp;
    end
  end

  // Committed map read for the free-list rebuild
  always_comb begin
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      if (rmt_rd_class_i == RC_INT)
        rmt_rd_preg_o[k] = rmt_int_q[rmt_rd_thread_i[ThreadIdxW-1:0]][IntAregW'(rmt_rd_areg_i[k])];
      else rmt_rd_preg_o[k] = rmt_fp_q[rmt_rd_thread_i[ThreadIdxW-1:0]][FpAregW'(rmt_rd_areg_i[k])];
    end
  end

`ifndef SYNTHESIS
  function automatic logic areg_in_range(areg_ref_t areg);
    if (!areg.valid) return 1'b1;
    if (areg.rclass == RC_INT) return 32'(areg.idx) < IntAregs;
    return 32'(areg.idx) < FpAregs;
  endfunction

  logic grp_in_range;
  logic x0_unmapped;

  always_comb begin
    grp_in_range = 32'(grp_thread_i) < Threads;
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      grp_in_range &= areg_in_range(grp_src1_i[j]) && areg_in_range(grp_src2_i[j]);
      grp_in_range &= areg_in_range(grp_dst_i[j]);
    end
    x0_unmapped = 1'b1;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (map_int_q[t][0] != '0 || rmt_int_q[t][0] != '0) x0_unmapped = 1'b0;
    end
  end

  // The bypass selects name exactly the youngest older writer of each field
  logic bypass_agrees;
  always_comb begin
    bypass_agrees = 1'b1;
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      logic [GroupWidth-1:0] want1;
      logic [GroupWidth-1:0] want2;
      logic [GroupWidth-1:0] want_dst;
      want1 = '0;
      want2 = '0;
      want_dst = '0;
      for (int unsigned i = 0; i < j; i++) begin
        if (grp_dst_valid_i[i]) begin
          if (same_areg(grp_src1_i[j], grp_dst_i[i])) want1 = GroupWidth'(1'b1) << i;
          if (same_areg(grp_src2_i[j], grp_dst_i[i])) want2 = GroupWidth'(1'b1) << i;
          if (grp_dst_valid_i[j] && same_areg(grp_dst_i[j], grp_dst_i[i]))
            want_dst = GroupWidth'(1'b1) << i;
        end
      end
      if (want1 != grp_src1_bypass_i[j] || want2 != grp_src2_bypass_i[j] ||
          want_dst != grp_dst_bypass_i[j])
        bypass_agrees = 1'b0;
    end
  end

  // An eliminated move writes the mapping its own source reads
  logic elim_agrees;
  always_comb begin
    elim_agrees = 1'b1;
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      if (grp_elim_i[j] && (!grp_dst_valid_i[j] || (grp_src1_bypass_i[j] & grp_elim_i) != '0 ||
                            grp_dst_preg[j] != src1_preg_o[j]))
        elim_agrees = 1'b0;
      if (!grp_elim_i[j] && grp_dst_preg[j] != grp_pop_preg_i[j]) elim_agrees = 1'b0;
    end
  end

  a_elim_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grp_write_i |-> elim_agrees)
  else $error("eliminated move does not take its source's mapping");

  a_bypass_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grp_write_i |-> bypass_agrees)
  else $error("intra-group bypass select disagrees with the register compare");

  a_group_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grp_write_i |-> grp_in_range)
  else $error("architectural register outside the configured map");

  a_x0_unmapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x0_unmapped)
  else $error("integer x0 was renamed");

  a_x0_no_dst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grp_write_i |-> (grp_dst_valid_i & {
    grp_dst_i[3].rclass == RC_INT && grp_dst_i[3].idx == '0,
    grp_dst_i[2].rclass == RC_INT && grp_dst_i[2].idx == '0,
    grp_dst_i[1].rclass == RC_INT && grp_dst_i[1].idx == '0,
    grp_dst_i[0].rclass == RC_INT && grp_dst_i[0].idx == '0
  }) == '0);

  a_ckpt_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grp_write_i && grp_ckpt_valid_i |-> 32'(grp_ckpt_i) < Ckpts);

  a_rmt_thread_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rmt_rd_thread_i) < Threads);
`endif

endmodule
