// Flush arbitration: pending flush per thread, two serviced per cycle
module nh_recover
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type fe_tag_t = logic [31:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_live_t                           live_i,
    input nh_exec_result_t [NumExecPorts-1:0] exec_result_i,
    input rob_idx_t        [ Cfg.threads-1:0] rob_head_i,
    input nh_flush_req_t   [ Cfg.threads-1:0] flush_req_i,
    input fe_tag_t                            flush_req_tag_i[Cfg.threads],

    output nh_flush_t   [ NumFlushes-1:0] flush_o,
    output fe_tag_t                       flush_tag_o[NumFlushes],
    output nh_resolve_t [NumResolves-1:0] resolve_o
);

endmodule
