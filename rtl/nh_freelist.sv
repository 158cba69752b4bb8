// Integer and FP free lists with per-thread partitions
//
// Each class lives in its own nh_freelist_class. This level runs the rebuild:
// it reads the committed maps of the continuing threads through the RMT port
// to mark the registers they keep, waits for the last mark to be counted and
// for the reference counts of both classes to settle, then lets both classes
// walk their registers into the new partitions, and pulses rebuild_done_o at
// the end.
module nh_freelist
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    // The lists depend on the SMT mode alone
    input nh_live_t live_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                                   rd_valid_i,
    input  thread_t                                rd_thread_i,
    output preg_t     [ GroupWidth-1:0]            free_int_o,
    output preg_t     [ GroupWidth-1:0]            free_fp_o,
    output logic      [Cfg.threads-1:0][PregW-1:0] avail_int_o,
    output logic      [Cfg.threads-1:0][PregW-1:0] avail_fp_o,
    input  logic                                   pop_valid_i,
    input  thread_t                                pop_thread_i,
    input  logic      [ GroupWidth-1:0]            pop_int_i,
    input  logic      [ GroupWidth-1:0]            pop_fp_i,
    input  nh_alloc_t                              alloc_i,

    input nh_commit_t [CommitWidth-1:0] commit_i,
    input nh_flush_t  [ NumFlushes-1:0] flush_i,

    input  nh_rebuild_t                  rebuild_i,
    output logic                         rebuild_done_o,
    output thread_t                      rmt_rd_thread_o,
    output rclass_e                      rmt_rd_class_o,
    output areg_t       [GroupWidth-1:0] rmt_rd_areg_o,
    input  preg_t       [GroupWidth-1:0] rmt_rd_preg_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned IntGroups = (Cfg.int_aregs + GroupWidth - 1) / GroupWidth;
  localparam int unsigned FpGroups = (Cfg.fp_aregs + GroupWidth - 1) / GroupWidth;

  typedef enum logic [1:0] {
    RB_IDLE,
    RB_MARK,
    RB_LAUNCH,
    RB_WALK
  } rebuild_state_e;

  rebuild_state_e state_q;
  logic [Threads-1:0] keep_q;
  rclass_e mark_class_q;
  areg_t mark_group_q;
  logic built_q;

  logic [1:0] new_shift;
  logic [Threads-1:0] new_parts;
  logic clear;
  logic walk_start;
  logic walk_busy_int;
  logic walk_busy_fp;
  logic counts_idle_int;
  logic counts_idle_fp;
  logic counts_idle;
  logic mark_busy_int;
  logic mark_busy_fp;
  logic launch_ready;
  thread_t mark_thread;
  logic [GroupWidth-1:0] mark_areg_valid;
  logic mark_last_group;

  assign new_shift = 2'(nh_mode_shift(live_i.smt_mode));
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) new_parts[t] = t < (32'd1 << new_shift);
  end

  assign clear = rebuild_i.start;
  // The walk waits until no count decision or push of either class is in
  // flight, so a push from the last commits cannot land in a rebuilt list.
  // The classes register the RMT entries before they count them, so the
  // walk also waits for the last mark.
  assign counts_idle = counts_idle_int && counts_idle_fp;
  assign launch_ready = counts_idle && !mark_busy_int && !mark_busy_fp;
  assign walk_start = state_q == RB_LAUNCH && launch_ready;
  assign rebuild_done_o = state_q == RB_WALK && !walk_busy_int && !walk_busy_fp;

  // Lowest continuing thread still to be read
  always_comb begin
    mark_thread = '0;
    for (int t = Threads - 1; t >= 0; t--) begin
      if (keep_q[t]) mark_thread = thread_t'(t);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      rmt_rd_areg_o[k] = areg_t'(32'(mark_group_q) * GroupWidth + k);
      if (mark_class_q == RC_INT)
        mark_areg_valid[k] = 32'(mark_group_q) * GroupWidth + k < Cfg.int_aregs;
      else mark_areg_valid[k] = 32'(mark_group_q) * GroupWidth + k < Cfg.fp_aregs;
      mark_areg_valid[k] = mark_areg_valid[k] && state_q == RB_MARK;
    end
  end

  assign mark_last_group = (mark_class_q == RC_INT) ? 32'(mark_group_q) == IntGroups - 1 :
      32'(mark_group_q) == FpGroups - 1;
  assign rmt_rd_thread_o = mark_thread;
  assign rmt_rd_class_o = mark_class_q;

  // Rebuild sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= RB_IDLE;
      keep_q       <= '0;
      mark_class_q <= RC_INT;
      mark_group_q <= '0;
      built_q      <= 1'b0;
    end else if (rebuild_i.start) begin
      keep_q       <= rebuild_i.keep[Threads-1:0] & new_parts;
      mark_class_q <= RC_INT;
      mark_group_q <= '0;
      built_q      <= 1'b0;
      state_q      <= |(rebuild_i.keep[Threads-1:0] & new_parts) ? RB_MARK : RB_LAUNCH;
    end else begin
      unique case (state_q)
        RB_MARK: begin
          if (!mark_last_group) begin
            mark_group_q <= mark_group_q + 1'b1;
          end else if (mark_class_q == RC_INT) begin
            mark_class_q <= RC_FP;
            mark_group_q <= '0;
          end else begin
            mark_class_q <= RC_INT;
            mark_group_q <= '0;
            keep_q <= keep_q & ~(Threads'(1'b1) << mark_thread);
            if ((keep_q & ~(Threads'(1'b1) << mark_thread)) == '0) state_q <= RB_LAUNCH;
          end
        end
        RB_LAUNCH: if (launch_ready) state_q <= RB_WALK;
        RB_WALK: begin
          if (!walk_busy_int && !walk_busy_fp) begin
            state_q <= RB_IDLE;
            built_q <= 1'b1;
          end
        end
        RB_IDLE:   ;
      endcase
    end
  end

  nh_freelist_class #(
      .Cfg     (Cfg),
      .Class   (RC_INT),
      .NumRegs (Cfg.int_pregs),
      .NumAregs(Cfg.int_aregs)
  ) u_int (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .built_i          (built_q),
      .rd_valid_i       (rd_valid_i),
      .rd_thread_i      (rd_thread_i),
      .free_o           (free_int_o),
      .avail_o          (avail_int_o),
      .pop_valid_i      (pop_valid_i),
      .pop_thread_i     (pop_thread_i),
      .pop_i            (pop_int_i),
      .alloc_i          (alloc_i),
      .commit_i         (commit_i),
      .flush_i          (flush_i),
      .clear_i          (clear),
      .shift_i          (new_shift),
      .mark_valid_i     (state_q == RB_MARK && mark_class_q == RC_INT),
      .mark_thread_i    (mark_thread),
      .mark_areg_valid_i(mark_areg_valid),
      .mark_preg_i      (rmt_rd_preg_i),
      .walk_start_i     (walk_start),
      .walk_busy_o      (walk_busy_int),
      .mark_busy_o      (mark_busy_int),
      .counts_idle_o    (counts_idle_int)
  );

  nh_freelist_class #(
      .Cfg     (Cfg),
      .Class   (RC_FP),
      .NumRegs (Cfg.fp_pregs),
      .NumAregs(Cfg.fp_aregs)
  ) u_fp (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .built_i          (built_q),
      .rd_valid_i       (rd_valid_i),
      .rd_thread_i      (rd_thread_i),
      .free_o           (free_fp_o),
      .avail_o          (avail_fp_o),
      .pop_valid_i      (pop_valid_i),
      .pop_thread_i     (pop_thread_i),
      .pop_i            (pop_fp_i),
      .alloc_i          (alloc_i),
      .commit_i         (commit_i),
      .flush_i          (flush_i),
      .clear_i          (clear),
      .shift_i          (new_shift),
      .mark_valid_i     (state_q == RB_MARK && mark_class_q == RC_FP),
      .mark_thread_i    (mark_thread),
      .mark_areg_valid_i(mark_areg_valid),
      .mark_preg_i      (rmt_rd_preg_i),
      .walk_start_i     (walk_start),
      .walk_busy_o      (walk_busy_fp),
      .mark_busy_o      (mark_busy_fp),
      .counts_idle_o    (counts_idle_fp)
  );

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rebuild_i.start |-> state_q == RB_IDLE)
  else $error("rebuild started while one is running");

  a_no_pop_before_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_i |-> built_q && !clear);

  a_done_is_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rebuild_done_o |=> !rebuild_done_o);

  a_keep_is_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rebuild_i.start |-> (rebuild_i.keep[Threads-1:0] & ~new_parts) == '0)
  else $error("continuing thread outside the new partitions");
`endif

endmodule
