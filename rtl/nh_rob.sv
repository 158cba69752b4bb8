// Partitioned reorder buffer with 4-wide commit across threads
module nh_rob
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type fe_tag_t = logic [31:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_live_t live_i,
    input logic     repartition_i,

    input  nh_alloc_t                     alloc_i,
    output rob_idx_t    [ GroupWidth-1:0] alloc_rob_idx_o,
    output cap_t        [Cfg.threads-1:0] rob_avail_o,
    input  nh_ren_uop_t [ GroupWidth-1:0] disp_uop_i,
    input  fe_tag_t                       disp_tag_i     [GroupWidth],

    // Completion
    input nh_exec_result_t [  NumExecPorts-1:0] exec_result_i,
    input nh_complete_t    [NumLoadResults-1:0] lq_complete_i,
    input nh_complete_t                         sq_complete_i,
    input logic            [Cfg.lq_entries-1:0] lq_redo_i,
    input logic            [   Cfg.threads-1:0] sb_can_accept_i,
    input logic            [   Cfg.threads-1:0] sb_drained_i,

    // Commit
    output nh_commit_t [CommitWidth-1:0]                commit_o,
    output fe_tag_t                                     commit_tag_o  [CommitWidth],
    output logic       [Cfg.threads-1:0][GroupCntW-1:0] commit_count_o,
    output logic       [Cfg.threads-1:0]                sb_stall_o,

    // Recovery
    output nh_flush_req_t [Cfg.threads-1:0] flush_req_o,
    output fe_tag_t                         flush_req_tag_o[Cfg.threads],
    input  nh_flush_t     [ NumFlushes-1:0] flush_i,
    input  logic          [Cfg.threads-1:0] quiesce_flush_i,

    // Status
    output rob_idx_t [Cfg.threads-1:0] rob_head_o,
    output logic     [Cfg.threads-1:0] rob_ord_valid_o,
    output rob_idx_t [Cfg.threads-1:0] rob_ord_idx_o,
    output logic     [Cfg.threads-1:0] rob_empty_o,
    output logic     [Cfg.threads-1:0] rob_store_pending_o
);

endmodule
