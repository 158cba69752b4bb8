// Integer and FP free lists with per-thread partitions
module nh_freelist
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_live_t live_i,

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

endmodule
