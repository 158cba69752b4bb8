// Rename: thread select, map tables, intra-group bypass, checkpoints
//
// In R1 we pick one thread whose whole group (cut before a second branch)
// fits in every resource, take it from the front end, read its next free
// registers and give it a checkpoint. In R2 the group reads and writes the
// map, allocates its ROB, LQ, SQ and scheduler slots, and pops the free
// lists. The renamed group is registered into the D stage.
module nh_rename
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type payload_t = logic [63:0],
    parameter type fe_tag_t = logic [31:0]
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    // Rename uses the mode, policy, active mask, ROB caps and move controls only
    input nh_live_t                   live_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [Cfg.threads-1:0] thread_stop_i,
    input logic     [Cfg.threads-1:0] restart_i,

    // Front end
    input  logic     [Cfg.threads-1:0]                 fe_valid_i,
    input  nh_uop_t  [Cfg.threads-1:0][GroupWidth-1:0] fe_uop_i,
    input  payload_t                                   fe_payload_i    [Cfg.threads][GroupWidth],
    input  fe_tag_t                                    fe_tag_i        [Cfg.threads][GroupWidth],
    output logic                                       fe_take_valid_o,
    output thread_t                                    fe_take_thread_o,
    output logic     [  GroupCntW-1:0]                 fe_take_count_o,

    // R1 thread select of the taken group, for the predictor's SSIT read
    output logic [Cfg.threads-1:0] r1_select_o,

    // Resources free for each thread's next group, net of this cycle's R2 allocation
    input cap_t [Cfg.threads-1:0]                 rob_avail_i,
    input cap_t [Cfg.threads-1:0]                 lq_avail_i,
    input cap_t [Cfg.threads-1:0]                 sq_avail_i,
    input logic [Cfg.threads-1:0][GroupWidth-1:0] sched_room_a_i,
    input logic [Cfg.threads-1:0][GroupWidth-1:0] sched_room_i,
    input logic [Cfg.threads-1:0][     PregW-1:0] fl_avail_int_i,
    input logic [Cfg.threads-1:0][     PregW-1:0] fl_avail_fp_i,

    // Free lists: read in R1, registers returned in R2, pop in R2
    output logic                     fl_rd_valid_o,
    output thread_t                  fl_rd_thread_o,
    input  preg_t   [GroupWidth-1:0] fl_free_int_i,
    input  preg_t   [GroupWidth-1:0] fl_free_fp_i,
    output logic                     fl_pop_valid_o,
    output thread_t                  fl_pop_thread_o,
    output logic    [GroupWidth-1:0] fl_pop_int_o,
    output logic    [GroupWidth-1:0] fl_pop_fp_o,

    // Allocation in R2, indices answered in the same cycle
    output nh_alloc_t                  alloc_o,
    input  rob_idx_t  [GroupWidth-1:0] alloc_rob_idx_i,
    input  lq_idx_t   [GroupWidth-1:0] alloc_lq_idx_i,
    input  sq_idx_t   [GroupWidth-1:0] alloc_sq_idx_i,

    // D stage
    output nh_ren_uop_t [GroupWidth-1:0] disp_uop_o,
    output logic        [GroupWidth-1:0] disp_raw_valid_o,
    output payload_t                     disp_payload_o  [GroupWidth],
    output fe_tag_t                      disp_tag_o      [GroupWidth],

    input nh_commit_t  [CommitWidth-1:0] commit_i,
    input nh_flush_t   [ NumFlushes-1:0] flush_i,
    input logic        [Cfg.threads-1:0] flush_hit_i,
    input logic        [Cfg.threads-1:0] flush_all_i,
    input br_mask_t    [Cfg.threads-1:0] flush_kill_i,
    input nh_resolve_t [NumResolves-1:0] resolve_i,

    // Committed map read for the free-list rebuild
    input  thread_t                  rmt_rd_thread_i,
    input  rclass_e                  rmt_rd_class_i,
    input  areg_t   [GroupWidth-1:0] rmt_rd_areg_i,
    output preg_t   [GroupWidth-1:0] rmt_rd_preg_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned ThreadIdxW = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned Ckpts = Cfg.ckpts;
  localparam int unsigned CkptIdxW = (Ckpts > 1) ? $clog2(Ckpts) : 1;
  localparam int unsigned CkptCntW = $clog2(Ckpts + 1);

  typedef logic [ThreadIdxW-1:0] tidx_t;
  typedef logic [CapW:0] occupancy_t;

  function automatic logic uop_is_load(op_e op, logic fe_exc);
    return op == OP_LOAD && !fe_exc;
  endfunction

  function automatic logic uop_is_store(op_e op, logic fe_exc);
    return op == OP_STORE && !fe_exc;
  endfunction

  // Markers, front-end exceptions and eliminated moves complete in the ROB at dispatch
  function automatic logic uop_to_sched(op_e op, logic fe_exc, logic move);
    return op != OP_MARKER && !fe_exc && !move;
  endfunction

  function automatic logic uop_half_a(op_e op, logic fe_exc, logic move, port_class_e port);
    return uop_to_sched(op, fe_exc, move) &&
        (port == PORT_BRANCH || port == PORT_STORE || op == OP_FENCE);
  endfunction



  function automatic br_mask_t ckpt_bits(nh_resolve_t [NumResolves-1:0] resolve);
    br_mask_t bits;
    bits = '0;
    for (int unsigned r = 0; r < NumResolves; r++) begin
      if (resolve[r].valid) bits[resolve[r].ckpt] = 1'b1;
    end
    return bits;
  endfunction

  // Balanced count of the checkpoints a thread holds
  function automatic logic [CkptCntW-1:0] count_ckpts(logic [Ckpts-1:0] bits);
    logic [Ckpts-1:0][CkptCntW-1:0] node;
    for (int unsigned c = 0; c < Ckpts; c++) node[c] = CkptCntW'(bits[c]);
    for (int unsigned stride = 1; stride < Ckpts; stride = stride * 2) begin
      for (int unsigned c = 0; c + stride < Ckpts; c = c + 2 * stride) begin
        node[c] = node[c] + node[c+stride];
      end
    end
    return node[0];
  endfunction

  // Kill test for a uop of a given thread and mask
  function automatic logic flushed(nh_flush_t [NumFlushes-1:0] flush, thread_t thread,
                                   br_mask_t mask);
    logic hit;
    hit = 1'b0;
    for (int unsigned f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid && flush[f].thread == thread &&
          (flush[f].kind == FLUSH_THREAD || mask[flush[f].ckpt]))
        hit = 1'b1;
    end
    return hit;
  endfunction

  // Per-thread kill test on the flush copies, which leave their own flops
  // with a small load. The wide flush_i feeds the map restore and the D
  // stage only.
  function automatic logic killed(logic [Threads-1:0] all, br_mask_t [Threads-1:0] kill,
                                  tidx_t thread, br_mask_t mask);
    return all[thread] || (mask & kill[thread]) != '0;
  endfunction

  br_mask_t resolved;
  assign resolved = ckpt_bits(resolve_i);

  // Checkpoint tags

  logic [Ckpts-1:0] ckpt_busy_q;
  thread_t [Ckpts-1:0] ckpt_owner_q;
  br_mask_t [Ckpts-1:0] ckpt_mask_q;
  logic [Threads-1:0][CkptCntW-1:0] ckpt_used_q;

  logic [Ckpts-1:0] ckpt_busy_d;
  thread_t [Ckpts-1:0] ckpt_owner_d;
  br_mask_t [Ckpts-1:0] ckpt_mask_d;
  logic [Threads-1:0][CkptCntW-1:0] ckpt_used_d;
  logic [Ckpts-1:0] ckpt_kept;

  br_mask_t [Threads-1:0] live_mask;
  logic ckpt_any_free;
  ckpt_t ckpt_free_id;
  logic [CkptCntW-1:0] ckpt_quota;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      live_mask[t] = '0;
      for (int unsigned c = 0; c < Ckpts; c++)
      live_mask[t][c] = ckpt_busy_q[c] && ckpt_owner_q[c] == thread_t'(t);
    end
  end

  always_comb begin
    ckpt_free_id = '0;
    for (int c = Ckpts - 1; c >= 0; c--) begin
      if (!ckpt_busy_q[c]) ckpt_free_id = ckpt_t'(c);
    end
  end

  assign ckpt_any_free = !(&ckpt_busy_q);
  assign ckpt_quota = CkptCntW'(Ckpts >> nh_mode_shift(live_i.smt_mode));

  // R1: offered groups and thread order

  localparam int unsigned Fields = 3;
  localparam int unsigned FieldSrc1 = 0;
  localparam int unsigned FieldSrc2 = 1;
  localparam int unsigned FieldDst = 2;

  typedef logic [GroupWidth-1:0] group_vec_t;

  logic [Threads-1:0] ckpt_ok;
  logic [Threads-1:0] offered;
  logic [Threads-1:0][Threads-1:0] ahead;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      ckpt_ok[t] = ckpt_any_free && ckpt_used_q[t] < ckpt_quota;
      offered[t] = live_i.active[t] && !thread_stop_i[t] && fe_valid_i[t] && !flush_hit_i[t];
    end
  end

  tidx_t rotate_q;
  occupancy_t [Threads-1:0] occ_base_q;
  logic took_q;
  tidx_t took_thread_q;
  logic [GroupCntW-1:0] took_count_q;

  occupancy_t [Threads-1:0] occupancy;

  // Occupancy is registered to keep the ROB answer off the select path. The
  // group taken last cycle is not in it yet, so it is added back here.
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      occupancy[t] = occ_base_q[t];
      if (took_q && took_thread_q == tidx_t'(t))
        occupancy[t] = occ_base_q[t] + occupancy_t'(took_count_q);
    end
  end

  // The order comes from flops and the policy only, so it settles before the
  // groups are checked.
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned u = 0; u < Threads; u++) begin
        logic earlier;
        earlier = tidx_t'(t) - rotate_q < tidx_t'(u) - rotate_q;
        if (live_i.sched_policy == POLICY_OCCUPANCY)
          ahead[t][u] = occupancy[t] < occupancy[u] || (occupancy[t] == occupancy[u] && earlier);
        else ahead[t][u] = earlier;
      end
    end
  end

  // R1: group fit and take

  logic [Threads-1:0] select;
  logic [Threads-1:0][GroupWidth-1:0] take;
  logic [Threads-1:0][GroupCntW-1:0] take_count;
  logic [Threads-1:0] grp_ckpt;
  logic [Threads-1:0][1:0] grp_ckpt_slot;
  logic [Threads-1:0][GroupWidth-1:0] grp_elim;
  logic [Threads-1:0][GroupWidth-1:0] grp_pop_int;
  logic [Threads-1:0][GroupWidth-1:0] grp_pop_fp;
  logic [Threads-1:0][GroupWidth-1:0][1:0] grp_int_rank;
  logic [Threads-1:0][GroupWidth-1:0][1:0] grp_fp_rank;
  group_vec_t [Threads-1:0][GroupWidth-1:0][Fields-1:0] grp_bypass;

  nh_rename_group #(
      .Threads(Threads)
  ) u_group (
      .uop_i           (fe_uop_i),
      .offered_i       (offered),
      .move_i          (live_i.move),
      .rob_avail_i     (rob_avail_i),
      .lq_avail_i      (lq_avail_i),
      .sq_avail_i      (sq_avail_i),
      .sched_room_a_i  (sched_room_a_i),
      .sched_room_i    (sched_room_i),
      .fl_avail_int_i  (fl_avail_int_i),
      .fl_avail_fp_i   (fl_avail_fp_i),
      .ckpt_ok_i       (ckpt_ok),
      .ahead_i         (ahead),
      .fe_take_valid_o (fe_take_valid_o),
      .fe_take_thread_o(fe_take_thread_o),
      .fe_take_count_o (fe_take_count_o),
      .select_o        (select),
      .take_o          (take),
      .take_count_o    (take_count),
      .ckpt_o          (grp_ckpt),
      .ckpt_slot_o     (grp_ckpt_slot),
      .elim_o          (grp_elim),
      .pop_int_o       (grp_pop_int),
      .pop_fp_o        (grp_pop_fp),
      .int_rank_o      (grp_int_rank),
      .fp_rank_o       (grp_fp_rank),
      .bypass_o        (grp_bypass)
  );

  // The free-list read leaves with the front-end take
  assign fl_rd_valid_o = fe_take_valid_o;
  assign fl_rd_thread_o = fe_take_thread_o;

  // The predictor takes the one-hot select, not the encoded take ports, so
  // nothing is added in front of them
  assign r1_select_o = select;

  // Our own copy of the take drives the R2 registers and the checkpoints, so
  // their fanout stays off the port pins.
  logic  take_valid;
  tidx_t take_thread;

  always_comb begin
    take_valid  = |select;
    take_thread = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (select[t]) take_thread = take_thread | tidx_t'(t);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q      <= '0;
      occ_base_q    <= '0;
      took_q        <= 1'b0;
      took_thread_q <= '0;
      took_count_q  <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        occ_base_q[t] <= {1'b0, live_i.cap_rob[t]} - {1'b0, rob_avail_i[t]};
      end
      took_q        <= take_valid;
      took_thread_q <= take_thread;
      took_count_q  <= take_count[take_thread];
      if (take_valid) begin
        if (32'(take_thread) == Threads - 1) rotate_q <= '0;
        else rotate_q <= take_thread + 1'b1;
      end
    end
  end

  // Checkpoint allocation and release

  logic ckpt_alloc;
  br_mask_t r1_mask;

  assign ckpt_alloc = take_valid && grp_ckpt[take_thread];
  assign r1_mask = live_mask[take_thread] & ~resolved;

  always_comb begin
    ckpt_busy_d  = ckpt_busy_q;
    ckpt_owner_d = ckpt_owner_q;
    ckpt_mask_d  = ckpt_mask_q;

    for (int unsigned c = 0; c < Ckpts; c++) begin
      automatic tidx_t owner = ckpt_owner_q[c][ThreadIdxW-1:0];

      ckpt_mask_d[c] = ckpt_mask_q[c] & ~resolved;
      if (resolved[c]) ckpt_busy_d[c] = 1'b0;

      // A thread flush names every checkpoint, a branch flush its own and
      // those that depend on it
      if (flush_kill_i[owner][c] || (ckpt_mask_q[c] & flush_kill_i[owner]) != '0)
        ckpt_busy_d[c] = 1'b0;
      ckpt_kept[c] = ckpt_busy_d[c];

      if (ckpt_alloc && ckpt_free_id == ckpt_t'(c)) begin
        ckpt_busy_d[c]  = 1'b1;
        ckpt_owner_d[c] = thread_t'(take_thread);
        ckpt_mask_d[c]  = r1_mask;
      end
    end

    // The take only adds its own checkpoint at the end. The one it takes is
    // free now, so it is never among the kept ones.
    for (int unsigned t = 0; t < Threads; t++) begin
      logic [Ckpts-1:0] mine;
      for (int unsigned c = 0; c < Ckpts; c++) begin
        mine[c] = ckpt_kept[c] && ckpt_owner_q[c] == thread_t'(t);
      end
      ckpt_used_d[t] = count_ckpts(mine) + CkptCntW'(ckpt_alloc && take_thread == tidx_t'(t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_busy_q  <= '0;
      ckpt_owner_q <= '0;
      ckpt_mask_q  <= '0;
      ckpt_used_q  <= '0;
    end else begin
      ckpt_busy_q  <= ckpt_busy_d;
      ckpt_owner_q <= ckpt_owner_d;
      ckpt_mask_q  <= ckpt_mask_d;
      ckpt_used_q  <= ckpt_used_d;
    end
  end

  // R1 to R2

  logic r2_valid_q;
  thread_t r2_thread_q;
  nh_uop_t [GroupWidth-1:0] r2_uop_q;
  payload_t r2_payload_q[GroupWidth];
  fe_tag_t r2_tag_q[GroupWidth];
  br_mask_t r2_mask_q;
  logic r2_ckpt_valid_q;
  ckpt_t r2_ckpt_q;
  logic [1:0] r2_ckpt_slot_q;
  logic [GroupWidth-1:0] r2_elim_q;
  logic [GroupWidth-1:0] r2_pop_int_q;
  logic [GroupWidth-1:0] r2_pop_fp_q;
  logic [GroupWidth-1:0][1:0] r2_int_rank_q;
  logic [GroupWidth-1:0][1:0] r2_fp_rank_q;
  group_vec_t [GroupWidth-1:0][Fields-1:0] r2_bypass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q      <= 1'b0;
      r2_thread_q     <= '0;
      r2_uop_q        <= '0;
      r2_mask_q       <= '0;
      r2_ckpt_valid_q <= 1'b0;
      r2_ckpt_q       <= '0;
      r2_ckpt_slot_q  <= '0;
      r2_elim_q       <= '0;
      r2_pop_int_q    <= '0;
      r2_pop_fp_q     <= '0;
      r2_int_rank_q   <= '0;
      r2_fp_rank_q    <= '0;
      r2_bypass_q     <= '0;
    end else begin
      r2_valid_q <= take_valid;
      if (take_valid) begin
        r2_thread_q <= thread_t'(take_thread);
        for (int unsigned j = 0; j < GroupWidth; j++) begin
          r2_uop_q[j]       <= fe_uop_i[take_thread][j];
          r2_uop_q[j].valid <= take[take_thread][j];
        end
        r2_mask_q       <= r1_mask;
        r2_ckpt_valid_q <= grp_ckpt[take_thread];
        r2_ckpt_q       <= ckpt_free_id;
        r2_ckpt_slot_q  <= grp_ckpt_slot[take_thread];
        r2_elim_q       <= grp_elim[take_thread];
        r2_pop_int_q    <= grp_pop_int[take_thread];
        r2_pop_fp_q     <= grp_pop_fp[take_thread];
        r2_int_rank_q   <= grp_int_rank[take_thread];
        r2_fp_rank_q    <= grp_fp_rank[take_thread];
        r2_bypass_q     <= grp_bypass[take_thread];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_valid) begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        r2_payload_q[j] <= fe_payload_i[take_thread][j];
        r2_tag_q[j]     <= fe_tag_i[take_thread][j];
      end
    end
  end

  // R2: destinations, allocation and map

  logic r2_live;
  logic [GroupWidth-1:0] r2_take;
  logic [GroupWidth-1:0] pop_int;
  logic [GroupWidth-1:0] pop_fp;
  logic [GroupWidth-1:0] elim;
  logic [GroupWidth-1:0] dst_valid;
  preg_t [GroupWidth-1:0] pop_preg;
  preg_t [GroupWidth-1:0] dst_preg;
  br_mask_t [GroupWidth-1:0] uop_mask;
  areg_ref_t [GroupWidth-1:0] src1_areg;
  areg_ref_t [GroupWidth-1:0] src2_areg;
  areg_ref_t [GroupWidth-1:0] dst_areg;
  preg_t [GroupWidth-1:0] src1_preg;
  preg_t [GroupWidth-1:0] src2_preg;
  preg_t [GroupWidth-1:0] old_dst;
  group_vec_t [GroupWidth-1:0] src1_bypass;
  group_vec_t [GroupWidth-1:0] src2_bypass;
  group_vec_t [GroupWidth-1:0] dst_bypass;

  assign r2_live = r2_valid_q && !killed(
      flush_all_i, flush_kill_i, r2_thread_q[ThreadIdxW-1:0], r2_mask_q
  );

  always_comb begin
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      r2_take[j] = r2_valid_q && r2_uop_q[j].valid;
      pop_int[j] = r2_valid_q && r2_pop_int_q[j];
      pop_fp[j] = r2_valid_q && r2_pop_fp_q[j];
      elim[j] = r2_valid_q && r2_elim_q[j];
      dst_valid[j] = pop_int[j] || pop_fp[j] || elim[j];
      pop_preg[j] = '0;
      if (r2_pop_int_q[j]) pop_preg[j] = fl_free_int_i[r2_int_rank_q[j]];
      if (r2_pop_fp_q[j]) pop_preg[j] = fl_free_fp_i[r2_fp_rank_q[j]];
      src1_bypass[j] = r2_bypass_q[j][FieldSrc1];
      src2_bypass[j] = r2_bypass_q[j][FieldSrc2];
      dst_bypass[j] = r2_bypass_q[j][FieldDst];

      uop_mask[j] = r2_mask_q & ~resolved;
      if (r2_ckpt_valid_q && j > 32'(r2_ckpt_slot_q)) uop_mask[j][r2_ckpt_q] = 1'b1;

      src1_areg[j] = r2_uop_q[j].src1;
      src2_areg[j] = r2_uop_q[j].src2;
      dst_areg[j]  = r2_uop_q[j].dst;
    end
  end

  assign fl_pop_valid_o  = r2_live;
  assign fl_pop_thread_o = r2_thread_q;
  assign fl_pop_int_o    = pop_int;
  assign fl_pop_fp_o     = pop_fp;

  // Only valid and uop_valid carry the flush of this cycle. The uop_taken
  // and kind bits are taken from the R2 registers alone, so a unit that
  // counts the group without its flush sees no flush path, and every unit
  // that allocates gates them with uop_valid.
  always_comb begin
    alloc_o            = '0;
    alloc_o.valid      = r2_live;
    alloc_o.thread     = r2_thread_q;
    alloc_o.ckpt_valid = r2_live && r2_ckpt_valid_q;
    alloc_o.ckpt       = r2_ckpt_q;
    alloc_o.ckpt_slot  = r2_ckpt_slot_q;
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      alloc_o.uop_valid[j] = r2_live && r2_take[j];
      alloc_o.uop_taken[j] = r2_take[j];
      alloc_o.is_load[j] = r2_take[j] && uop_is_load(r2_uop_q[j].op, r2_uop_q[j].fe_exc);
      alloc_o.is_store[j] = r2_take[j] && uop_is_store(r2_uop_q[j].op, r2_uop_q[j].fe_exc);
      alloc_o.to_sched[j] = r2_take[j] &&
          uop_to_sched(r2_uop_q[j].op, r2_uop_q[j].fe_exc, r2_elim_q[j]);
      alloc_o.half_a_only[j] = r2_take[j] &&
          uop_half_a(r2_uop_q[j].op, r2_uop_q[j].fe_exc, r2_elim_q[j], r2_uop_q[j].port);
    end
  end

  nh_rename_map #(
      .Cfg(Cfg)
  ) u_map (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .restart_i        (restart_i),
      .grp_write_i      (r2_live),
      .grp_thread_i     (r2_thread_q),
      .grp_src1_i       (src1_areg),
      .grp_src2_i       (src2_areg),
      .grp_dst_i        (dst_areg),
      .grp_dst_valid_i  (dst_valid),
      .grp_elim_i       (elim),
      .grp_pop_preg_i   (pop_preg),
      .grp_src1_bypass_i(src1_bypass),
      .grp_src2_bypass_i(src2_bypass),
      .grp_dst_bypass_i (dst_bypass),
      .grp_ckpt_valid_i (r2_ckpt_valid_q),
      .grp_ckpt_i       (r2_ckpt_q),
      .grp_ckpt_slot_i  (r2_ckpt_slot_q),
      .src1_preg_o      (src1_preg),
      .src2_preg_o      (src2_preg),
      .old_dst_o        (old_dst),
      .dst_preg_o       (dst_preg),
      .commit_i         (commit_i),
      .flush_i          (flush_i),
      .rmt_rd_thread_i  (rmt_rd_thread_i),
      .rmt_rd_class_i   (rmt_rd_class_i),
      .rmt_rd_areg_i    (rmt_rd_areg_i),
      .rmt_rd_preg_o    (rmt_rd_preg_o)
  );

  // D stage

  nh_ren_uop_t [GroupWidth-1:0] disp_q;
  payload_t disp_payload_q[GroupWidth];
  fe_tag_t disp_tag_q[GroupWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_q <= '0;
    end else begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        disp_q[j].valid <= r2_live && r2_take[j];
        if (r2_valid_q) begin
          disp_q[j].thread       <= r2_thread_q;
          disp_q[j].op           <= r2_uop_q[j].op;
          disp_q[j].lat          <= r2_uop_q[j].lat;
          disp_q[j].port         <= r2_uop_q[j].port;
          disp_q[j].src1.valid   <= r2_uop_q[j].src1.valid;
          disp_q[j].src1.rclass  <= r2_uop_q[j].src1.rclass;
          disp_q[j].src1.idx     <= src1_preg[j];
          disp_q[j].src2.valid   <= r2_uop_q[j].src2.valid;
          disp_q[j].src2.rclass  <= r2_uop_q[j].src2.rclass;
          disp_q[j].src2.idx     <= src2_preg[j];
          disp_q[j].dst_areg     <= r2_uop_q[j].dst;
          disp_q[j].dst.valid    <= dst_valid[j];
          disp_q[j].dst.rclass   <= r2_uop_q[j].dst.rclass;
          disp_q[j].dst.idx      <= dst_preg[j];
          disp_q[j].old_dst      <= old_dst[j];
          disp_q[j].size         <= r2_uop_q[j].size;
          disp_q[j].mem_unsigned <= r2_uop_q[j].mem_unsigned;
          disp_q[j].marker_begin <= r2_uop_q[j].marker_begin;
          disp_q[j].move         <= r2_elim_q[j];
          disp_q[j].fe_exc       <= r2_uop_q[j].fe_exc;
          disp_q[j].fe_cause     <= r2_uop_q[j].fe_cause;
          disp_q[j].pc           <= r2_uop_q[j].pc;
          disp_q[j].rob_idx      <= alloc_rob_idx_i[j];
          disp_q[j].lq_idx       <= alloc_lq_idx_i[j];
          disp_q[j].sq_idx       <= alloc_sq_idx_i[j];
          disp_q[j].br_mask      <= uop_mask[j];
          disp_q[j].ckpt_valid   <= r2_ckpt_valid_q && 32'(r2_ckpt_slot_q) == j;
          disp_q[j].ckpt         <= r2_ckpt_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r2_valid_q) begin
      disp_payload_q <= r2_payload_q;
      disp_tag_q     <= r2_tag_q;
    end
  end

  // A flush or resolve in the D cycle is applied on the way out, so the
  // units never see a killed uop or a freed checkpoint bit. The scheduler
  // also gets the valid bits before the flush, to keep the flush off its
  // port binding.
  always_comb begin
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      disp_uop_o[j] = disp_q[j];
      disp_uop_o[j].valid = disp_q[j].valid &&
          !flushed(flush_i, disp_q[j].thread, disp_q[j].br_mask);
      disp_uop_o[j].br_mask = disp_q[j].br_mask & ~resolved;
      disp_raw_valid_o[j] = disp_q[j].valid;
    end
  end

  assign disp_payload_o = disp_payload_q;
  assign disp_tag_o     = disp_tag_q;

  // Assertions

`ifndef SYNTHESIS
  logic [Threads-1:0] fe_contiguous;
  logic [GroupWidth-1:0] disp_mask_live;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      fe_contiguous[t] = 1'b1;
      for (int unsigned j = 1; j < GroupWidth; j++) begin
        if (fe_uop_i[t][j].valid && !fe_uop_i[t][j-1].valid) fe_contiguous[t] = 1'b0;
      end
    end
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      disp_mask_live[j] = 1'b1;
      for (int unsigned t = 0; t < Threads; t++) begin
        if (disp_q[j].thread == thread_t'(t) && (disp_uop_o[j].br_mask & ~live_mask[t]) != '0)
          disp_mask_live[j] = 1'b0;
      end
    end
  end

  a_fe_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &(fe_contiguous | ~fe_valid_i))
  else $error("front-end group has a hole");

  a_take_one_thread :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(select));

  a_r1_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      r1_select_o
  ) && (|r1_select_o) == fe_take_valid_o &&
      (!fe_take_valid_o || r1_select_o[fe_take_thread_o[ThreadIdxW-1:0]]))
  else $error("R1 select differs from the front-end take");

  a_take_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fe_take_valid_o == take_valid && fe_take_thread_o == thread_t'(take_thread) &&
      fe_take_count_o == (take_valid ? take_count[take_thread] : '0))
  else $error("port copy of the take differs from the R2 copy");

  a_take_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_valid |-> live_i.active[thread_t'(take_thread)] && !thread_stop_i[take_thread]
                     && fe_valid_i[take_thread] && take_count[take_thread] != '0);

  a_ckpt_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ckpt_alloc |-> !ckpt_busy_q[CkptIdxW'(ckpt_free_id)] && 32'(ckpt_free_id) < Ckpts
                     && ckpt_used_q[take_thread] < ckpt_quota);

  // Checkpoints held at the next edge, counted from the next state
  logic [Threads-1:0][CkptCntW-1:0] ckpt_used_check;
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      ckpt_used_check[t] = '0;
      for (int unsigned c = 0; c < Ckpts; c++) begin
        if (ckpt_busy_d[c] && ckpt_owner_d[c] == thread_t'(t))
          ckpt_used_check[t] = ckpt_used_check[t] + 1'b1;
      end
    end
  end

  a_ckpt_used_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_used_d == ckpt_used_check)
  else $error("checkpoint count differs from the checkpoints held");

  a_ckpt_quota :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_used_q[take_thread] <= ckpt_quota);

  a_disp_mask_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &(disp_mask_live | ~{
    disp_uop_o[3].valid, disp_uop_o[2].valid, disp_uop_o[1].valid, disp_uop_o[0].valid
  }))
  else $error("dispatched uop carries a checkpoint that is not live");

  a_dst_not_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((pop_int | pop_fp) & {
    pop_preg[3] == '0, pop_preg[2] == '0, pop_preg[1] == '0, pop_preg[0] == '0
  }) == '0 || !r2_live)
  else $error("register 0 handed out as a destination");

  // Eliminated moves
  a_elim_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (elim & ~{r2_uop_q[3].is_move, r2_uop_q[2].is_move, r2_uop_q[1].is_move, r2_uop_q[0].is_move})
      == '0)
  else $error("uop eliminated without the move flag");

  a_elim_no_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (elim & (fl_pop_int_o | fl_pop_fp_o)) == '0 && (elim & r2_take) == elim)
  else $error("eliminated move pops a register");

  a_elim_not_scheduled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (elim & (alloc_o.to_sched | alloc_o.half_a_only | alloc_o.is_load | alloc_o.is_store)) == '0)
  else $error("eliminated move takes a scheduler or LSQ entry");

  a_elim_dst_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_live |-> (elim & {
    dst_preg[3] != src1_preg[3],
    dst_preg[2] != src1_preg[2],
    dst_preg[1] != src1_preg[1],
    dst_preg[0] != src1_preg[0]
  }) == '0)
  else $error("eliminated move's destination differs from its source's mapping");

  for (genvar j = 0; j < GroupWidth; j++) begin : g_move_checks
    a_disp_move_dst :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        disp_q[j].valid && disp_q[j].move |-> disp_q[j].dst.valid)
    else $error("dispatched move has no destination");
  end

  a_r2_kill_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r2_live == (r2_valid_q && !flushed(
      flush_i, r2_thread_q, r2_mask_q
  )))
  else $error("R2 kill from the flush copies differs from the flush");

  a_restart_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(take_valid && restart_i[take_thread]) && !(r2_live && restart_i[r2_thread_q[ThreadIdxW-1:0]]))
  else $error("restarted thread is renaming");
`endif

endmodule
