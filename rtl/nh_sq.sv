// Store queue: pre-commit stores, forwarding search, hand-off to the SB
module nh_sq
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_live_t live_i,
    input logic     repartition_i,

    input  nh_alloc_t                     alloc_i,
    output sq_idx_t     [ GroupWidth-1:0] alloc_sq_idx_o,
    output cap_t        [Cfg.threads-1:0] sq_avail_o,
    output logic        [Cfg.threads-1:0] sq_empty_o,
    input  nh_ren_uop_t [ GroupWidth-1:0] disp_uop_i,

    input  nh_addr_result_t st_addr_i,
    output nh_complete_t    complete_o,

    input  nh_fwd_req_t [NumLoadPipes-1:0] fwd_req_i,
    output nh_fwd_rsp_t [NumLoadPipes-1:0] fwd_rsp_o,

    input  nh_commit_t [CommitWidth-1:0] commit_i,
    output nh_sb_enq_t                   sb_enq_o,
    input  nh_flush_t  [ NumFlushes-1:0] flush_i
);

endmodule
