// Region-relaxed committed store buffer
module nh_sb
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type st_req_t = nh_st_req_t,
    parameter type st_rsp_t = nh_st_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_live_t                   live_i,
    input logic     [Cfg.threads-1:0] restart_i,
    input logic     [Cfg.threads-1:0] release_i,

    input nh_sb_enq_t                   sb_enq_i,
    input nh_commit_t [CommitWidth-1:0] commit_i,
    input nh_flush_t  [ NumFlushes-1:0] flush_i,

    output logic [Cfg.threads-1:0] can_accept_o,
    output logic [Cfg.threads-1:0] drained_o,
    output logic [Cfg.threads-1:0] empty_o,

    input  nh_fwd_req_t [NumLoadPipes-1:0] fwd_req_i,
    output nh_fwd_rsp_t [NumLoadPipes-1:0] fwd_rsp_o,

    // Cache store port
    output st_req_t        st_req_o,
    input  st_rsp_t        st_rsp_i,
    input  nh_st_done_t    st_done_i,
    output nh_sb_perform_t perform_o
);

endmodule
