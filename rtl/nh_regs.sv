// APB3 shadow, status and counter registers
module nh_regs
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  apb_addr_t        paddr_i,
    input  logic      [31:0] pwdata_i,
    output logic      [31:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,

    // Shadow values and the accepted NH_COMMIT pulse
    output nh_regcfg_t shadow_o,
    output logic       commit_o,

    // Status and counter sources
    input logic                                      busy_i,
    input logic                                      done_i,
    input nh_live_t                                  live_i,
    input logic     [Cfg.threads-1:0][GroupCntW-1:0] commit_count_i,
    input logic     [Cfg.threads-1:0]                sb_stall_i
);

endmodule
