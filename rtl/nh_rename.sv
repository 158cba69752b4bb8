// Rename: thread select, map tables, intra-group bypass, checkpoints
module nh_rename
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type payload_t = logic [63:0],
    parameter type fe_tag_t = logic [31:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_live_t                   live_i,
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

    // Resources free for each thread's next group, net of this cycle's R2 allocation
    input cap_t [Cfg.threads-1:0]            rob_avail_i,
    input cap_t [Cfg.threads-1:0]            lq_avail_i,
    input cap_t [Cfg.threads-1:0]            sq_avail_i,
    input cap_t [Cfg.threads-1:0]            sched_avail_a_i,
    input cap_t [Cfg.threads-1:0]            sched_avail_b_i,
    input logic [Cfg.threads-1:0][PregW-1:0] fl_avail_int_i,
    input logic [Cfg.threads-1:0][PregW-1:0] fl_avail_fp_i,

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
    output payload_t                     disp_payload_o[GroupWidth],
    output fe_tag_t                      disp_tag_o    [GroupWidth],

    input nh_commit_t  [CommitWidth-1:0] commit_i,
    input nh_flush_t   [ NumFlushes-1:0] flush_i,
    input nh_resolve_t [NumResolves-1:0] resolve_i,

    // Committed map read for the free-list rebuild
    input  thread_t                  rmt_rd_thread_i,
    input  rclass_e                  rmt_rd_class_i,
    input  areg_t   [GroupWidth-1:0] rmt_rd_areg_i,
    output preg_t   [GroupWidth-1:0] rmt_rd_preg_o
);

endmodule
