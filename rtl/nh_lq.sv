// Load queue: load pipes, forwarding merge, miss return, ordering checks
module nh_lq
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type ld_req_t = nh_ld_req_t,
    parameter type ld_rsp_t = nh_ld_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_live_t live_i,
    input logic     repartition_i,

    input  nh_alloc_t                     alloc_i,
    output lq_idx_t     [ GroupWidth-1:0] alloc_lq_idx_o,
    output cap_t        [Cfg.threads-1:0] lq_avail_o,
    output logic        [Cfg.threads-1:0] lq_empty_o,
    input  nh_ren_uop_t [ GroupWidth-1:0] disp_uop_i,

    input nh_addr_result_t [NumAddrPorts-1:0] addr_result_i,

    // Cache load port
    output ld_req_t     ld_req_o [NumLoadPipes],
    input  ld_rsp_t     ld_rsp_i [NumLoadPipes],
    input  nh_ld_fill_t ld_fill_i,

    // Store-to-load forwarding search
    output nh_fwd_req_t [NumLoadPipes-1:0] fwd_req_o,
    input  nh_fwd_rsp_t [NumLoadPipes-1:0] sq_fwd_rsp_i,
    input  nh_fwd_rsp_t [NumLoadPipes-1:0] sb_fwd_rsp_i,

    // Snoop sources
    input nh_sb_perform_t                   sb_perform_i,
    input nh_inval_t                        inval_i,
    input nh_atomic_wr_t                    atomic_wr_i,
    input logic           [Cfg.threads-1:0] rob_ord_valid_i,
    input rob_idx_t       [Cfg.threads-1:0] rob_ord_idx_i,
    input rob_idx_t       [Cfg.threads-1:0] rob_head_i,

    // Results, wakeups and replay
    output nh_prf_write_t  [NumLoadResults-1:0] load_result_o,
    output nh_wakeup_t                          ld_wakeup_o,
    output nh_ld_outcome_t [  NumLoadPipes-1:0] ld_outcome_o,
    output logic           [  NumLoadPipes-1:0] ld_reserve_o,
    output nh_complete_t   [NumLoadResults-1:0] complete_o,
    output logic           [Cfg.lq_entries-1:0] redo_o,

    input nh_commit_t [CommitWidth-1:0] commit_i,
    input nh_flush_t  [ NumFlushes-1:0] flush_i
);

endmodule
