// Reconfiguration controller: reset-time build, quiesce, drain, repartition
module nh_reconfig
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    input  nh_regcfg_t shadow_i,
    input  logic       cfg_commit_i,
    output nh_live_t   live_o,
    output logic       busy_o,
    output logic       done_o,

    // Per-thread control of the partitioned units
    output logic        [Cfg.threads-1:0] thread_stop_o,
    output logic        [Cfg.threads-1:0] quiesce_flush_o,
    output logic        [Cfg.threads-1:0] sb_release_o,
    output logic        [Cfg.threads-1:0] restart_o,
    output logic                          repartition_o,
    output nh_rebuild_t                   rebuild_o,
    input  logic                          rebuild_done_i,

    // Quiesce status
    input logic       [Cfg.threads-1:0] rob_empty_i,
    input logic       [Cfg.threads-1:0] rob_store_pending_i,
    input nh_commit_t [CommitWidth-1:0] commit_i,
    input logic       [Cfg.threads-1:0] sb_drained_i,
    input logic       [Cfg.threads-1:0] sb_empty_i,
    input logic       [Cfg.threads-1:0] lq_empty_i,
    input logic       [Cfg.threads-1:0] sq_empty_i
);

endmodule
