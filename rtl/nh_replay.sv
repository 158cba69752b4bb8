// Load shadows, speculative load-hit wakeup, confirm and poison
module nh_replay
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_ld_select_t  [NumLoadPipes-1:0] ld_select_i,
    input nh_ld_outcome_t [NumLoadPipes-1:0] ld_outcome_i,
    input nh_flush_t      [  NumFlushes-1:0] flush_i,

    output nh_wakeup_t [NumLoadPipes-1:0] spec_wakeup_o,
    output shadow_t                       shadow_confirm_o,
    output shadow_t                       shadow_poison_o
);

endmodule
