// Scheduler: two 32-entry halves with age matrices and seven issue ports
module nh_sched
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type payload_t = logic [63:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_live_t live_i,
    input logic     repartition_i,

    input  nh_alloc_t                     alloc_i,
    output cap_t        [Cfg.threads-1:0] sched_avail_a_o,
    output cap_t        [Cfg.threads-1:0] sched_avail_b_o,
    input  nh_ren_uop_t [ GroupWidth-1:0] disp_uop_i,
    input  payload_t                      disp_payload_i [GroupWidth],

    output nh_issue_t [NumIssuePorts-1:0] issue_o,
    output payload_t                      issue_payload_o[NumIssuePorts],

    input  nh_slot_req_t [NumExecPorts-1:0] exec_slot_req_i,
    output logic         [NumExecPorts-1:0] exec_slot_gnt_o,

    // Replay and load paths
    output nh_ld_select_t [NumLoadPipes-1:0] ld_select_o,
    input  nh_wakeup_t    [NumLoadPipes-1:0] spec_wakeup_i,
    input  shadow_t                          shadow_confirm_i,
    input  shadow_t                          shadow_poison_i,
    input  nh_wakeup_t                       ld_wakeup_i,
    input  logic          [NumLoadPipes-1:0] ld_reserve_i,

    input rob_idx_t    [Cfg.threads-1:0] rob_head_i,
    input logic        [Cfg.threads-1:0] sb_drained_i,
    input nh_flush_t   [ NumFlushes-1:0] flush_i,
    input nh_resolve_t [NumResolves-1:0] resolve_i
);

endmodule
