// Load shadows, speculative load-hit wakeup, confirm and poison
//
// A load selected in pipe cycle 0 takes the shadow of its pipe and cycle
// slot, wakes its destination in cycle 3 so that dependents are selected in
// cycle 4, and has its shadow confirmed or poisoned in cycle 5. Shadows are
// handed out round robin over the six cycles a load holds one, two per
// cycle, so a shadow is always free again when its slot comes round.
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

  localparam int unsigned Window = 6;
  localparam int unsigned WakeStage = 3;
  localparam int unsigned OutcomeStage = Window - 1;
  localparam int unsigned SlotW = $clog2(Window);

  if (Cfg.shadows < NumLoadPipes * Window || Cfg.shadows > MaxShadows) begin : gen_size_check
    $error("nh_replay needs %0d shadows", NumLoadPipes * Window);
  end

  typedef struct packed {
    logic valid;
    logic live;
    thread_t thread;
    preg_ref_t dst;
    shadow_t src_shadow;
  } stage_t;

  logic [SlotW-1:0] slot_q;
  stage_t [NumLoadPipes-1:0][OutcomeStage:1] stage_q;
  stage_t [NumLoadPipes-1:0][OutcomeStage:1] stage_d;
  shadow_t confirm;
  shadow_t poison;

  // Shadow owned by a stage of a pipe
  function automatic shadow_t stage_shadow(logic [SlotW-1:0] slot, int unsigned stage,
                                           int unsigned pipe);
    int unsigned age_slot;
    age_slot = (32'(slot) >= stage) ? 32'(slot) - stage : 32'(slot) + Window - stage;
    return shadow_t'(1) << (NumLoadPipes * age_slot + pipe);
  endfunction

  function automatic logic thread_flushed(thread_t thread, nh_flush_t [NumFlushes-1:0] flush);
    logic hit;
    hit = 1'b0;
    for (int unsigned f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid && flush[f].kind == FLUSH_THREAD && flush[f].thread == thread) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Outcome at cycle 5. Every shadow leaving the window is confirmed unless
  // its load missed or failed to forward, which also clears stale bits.
  always_comb begin
    confirm = '0;
    poison  = '0;
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      shadow_t own;
      own = stage_shadow(slot_q, OutcomeStage, p);
      if (stage_q[p][OutcomeStage].live && ld_outcome_i[p].valid && !ld_outcome_i[p].ok) begin
        poison |= own;
      end else begin
        confirm |= own;
      end
    end
  end

  assign shadow_confirm_o = confirm;
  assign shadow_poison_o  = poison;

  // Load stages. A load whose source is poisoned was dropped at issue, and a
  // thread flush ends every load of the thread.
  always_comb begin
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      stage_d[p][1] = '{
          valid: ld_select_i[p].valid,
          live: ld_select_i[p].valid && !(|(ld_select_i[p].src_shadow & poison)),
          thread: ld_select_i[p].thread,
          dst: ld_select_i[p].dst,
          src_shadow: ld_select_i[p].src_shadow & ~confirm
      };
      for (int unsigned k = 2; k <= OutcomeStage; k++) begin
        stage_d[p][k] = stage_q[p][k-1];
        if (|(stage_q[p][k-1].src_shadow & poison)) stage_d[p][k].live = 1'b0;
        stage_d[p][k].src_shadow = stage_q[p][k-1].src_shadow & ~confirm;
      end
      for (int unsigned k = 1; k <= OutcomeStage; k++) begin
        if (thread_flushed(stage_d[p][k].thread, flush_i)) stage_d[p][k].live = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      stage_q <= '0;
    end else begin
      slot_q  <= (slot_q == SlotW'(Window - 1)) ? '0 : slot_q + 1'b1;
      stage_q <= stage_d;
    end
  end

  // Speculative wakeup at cycle 3
  always_comb begin
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      spec_wakeup_o[p] = '{
          valid:
          stage_q[p][WakeStage].live
          && !(
          |(stage_q[p][WakeStage].src_shadow & poison)
          ) && !
          thread_flushed
          (
            stage_q[p][WakeStage].thread, flush_i
          ),
          dst: stage_q[p][WakeStage].dst,
          shadow:
          stage_shadow
          (
            slot_q, WakeStage, p
          ) | (
          stage_q[p][WakeStage].src_shadow & ~confirm
          )
      };
    end
  end

`ifndef SYNTHESIS
  // Shadows in use, tracked apart from the slot arithmetic
  shadow_t busy_q;
  shadow_t allocate;
  always_comb begin
    allocate = '0;
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      if (ld_select_i[p].valid) allocate |= stage_shadow(slot_q, 0, p);
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= '0;
    else busy_q <= (busy_q & ~confirm & ~poison) | allocate;
  end

  // A shadow is never handed out twice, and is freed in its outcome cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(confirm & poison)));
  for (genvar p = 0; p < NumLoadPipes; p++) begin : gen_pipe_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(stage_shadow(
        slot_q, 0, p
    ) & busy_q)));
    // An outcome comes only for a load that was selected five cycles earlier
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ld_outcome_i[p].valid |-> stage_q[p][OutcomeStage].valid);
  end
`endif

endmodule
