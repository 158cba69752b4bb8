// APB3 shadow, status and counter registers
module nh_regs
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  apb_addr_t        paddr_i,
    // Every field fits in bits 12:0, and the bits above are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [31:0] pwdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [31:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,

    // Shadow values and the accepted NH_COMMIT pulse
    output nh_regcfg_t shadow_o,
    output logic       commit_o,

    // Status and counter sources
    input logic                                        busy_i,
    input logic                                        done_i,
    // Only the live mode is shown in NH_STATUS
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_live_t                                    live_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [Cfg.threads-1:0][GroupCntW-1:0] commit_count_i,
    input logic       [Cfg.threads-1:0]                sb_stall_i,
    // Only the thread and move bit of each commit slot are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_commit_t [CommitWidth-1:0]                commit_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Predictor counters from nh_mdp
    input mdp_cnt_t [Cfg.threads-1:0] cnt_load_wait_i,
    input mdp_cnt_t [Cfg.threads-1:0] cnt_store_wait_i,
    input mdp_cnt_t [Cfg.threads-1:0] cnt_train_drop_i
);

  localparam int unsigned Threads = Cfg.threads;

  typedef logic [31:0] word_t;

  typedef enum logic [2:0] {
    FIELD_CAP_ROB,
    FIELD_CAP_LQ,
    FIELD_CAP_SQ,
    FIELD_CAP_SCHED,
    FIELD_CAP_SB,
    FIELD_DRAIN
  } thread_field_e;

  localparam int unsigned ThreadFields = 6;
  localparam apb_addr_t ThreadFieldOfs[ThreadFields] = '{
      NH_CAP_ROB_OFS,
      NH_CAP_LQ_OFS,
      NH_CAP_SQ_OFS,
      NH_CAP_SCHED_OFS,
      NH_CAP_SB_OFS,
      NH_DRAIN_OFS
  };

  nh_regcfg_t shadow_q;
  logic error_q;
  logic commit_q;
  word_t [Threads-1:0] commit_counter_q;
  word_t [Threads-1:0] stall_counter_q;
  word_t [Threads-1:0] move_counter_q;

  // Address decode
  logic access;
  logic hit_mode;
  logic hit_policy;
  logic hit_commit;
  logic hit_status;
  logic hit_mdp;
  logic hit_move;
  logic [Threads-1:0][ThreadFields-1:0] hit_thread;
  logic [Threads-1:0] hit_commit_counter;
  logic [Threads-1:0] hit_stall_counter;
  logic [Threads-1:0] hit_move_counter;
  logic [Threads-1:0] hit_load_wait;
  logic [Threads-1:0] hit_store_wait;
  logic [Threads-1:0] hit_train_drop;
  logic mapped;
  logic read_only;

  always_comb begin
    access = psel_i && penable_i;
    hit_mode = paddr_i == NH_SMT_MODE;
    hit_policy = paddr_i == NH_SCHED_POLICY;
    hit_commit = paddr_i == NH_COMMIT;
    hit_status = paddr_i == NH_STATUS;
    hit_mdp = paddr_i == NH_MDP_CTRL;
    hit_move = paddr_i == NH_MOVE_CTRL;
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned f = 0; f < ThreadFields; f++) begin
        hit_thread[t][f] = paddr_i ==
            NH_THREAD_BASE + apb_addr_t'(t) * NH_THREAD_STRIDE + ThreadFieldOfs[f];
      end
      hit_commit_counter[t] = paddr_i ==
          NH_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_COMMIT_OFS;
      hit_stall_counter[t] = paddr_i ==
          NH_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_SB_STALL_OFS;
      hit_move_counter[t] = paddr_i ==
          NH_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_MOVE_ELIM_OFS;
      hit_load_wait[t] = paddr_i ==
          NH_MDP_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_MDP_LOAD_WAIT_OFS;
      hit_store_wait[t] = paddr_i ==
          NH_MDP_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_MDP_STORE_WAIT_OFS;
      hit_train_drop[t] = paddr_i ==
          NH_MDP_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_MDP_TRAIN_DROP_OFS;
    end
    read_only = hit_status || |hit_commit_counter || |hit_stall_counter || |hit_move_counter
        || |hit_load_wait || |hit_store_wait || |hit_train_drop;
    mapped = hit_mode || hit_policy || hit_commit || hit_mdp || hit_move || read_only ||
        |hit_thread;
  end

  // Write checks
  logic mode_legal;
  logic drain_legal;
  logic interval_legal;
  logic move_class_legal;
  logic refused;
  logic write_ok;
  logic commit_accept;

  always_comb begin
    case (pwdata_i[2:0])
      3'd1, 3'd2: mode_legal = 1'b1;
      3'd4: mode_legal = Threads == MaxThreads;
      default: mode_legal = 1'b0;
    endcase
    drain_legal = pwdata_i[1:0] != 2'd3;
    interval_legal = nh_mdp_interval_legal(pwdata_i[MdpCtrlIntervalLsb+:MdpIntervalW]);
    move_class_legal = pwdata_i[MoveCtrlClassLsb+:$bits(move_class_e)] != 2'd3;

    refused = !mapped;
    if (pwrite_i) begin
      if (read_only) refused = 1'b1;
      if (hit_mode && !mode_legal) refused = 1'b1;
      if (hit_commit && busy_i) refused = 1'b1;
      if (hit_mdp && !interval_legal) refused = 1'b1;
      if (hit_move && !move_class_legal) refused = 1'b1;
      for (int unsigned t = 0; t < Threads; t++) begin
        if (hit_thread[t][FIELD_DRAIN] && !drain_legal) refused = 1'b1;
      end
    end
    write_ok = access && pwrite_i && !refused;
    commit_accept = write_ok && hit_commit && pwdata_i[0];
  end

  // Read data
  word_t status;
  word_t mdp_ctrl;
  word_t move_ctrl;
  word_t read_data;

  always_comb begin
    status = '0;
    status[StatusBusyBit] = busy_i;
    status[StatusDoneBit] = done_i;
    status[StatusErrorBit] = error_q;
    status[StatusModeLsb+:3] = live_i.smt_mode;

    mdp_ctrl = '0;
    mdp_ctrl[MdpCtrlEnableLsb+:MaxThreads] = shadow_q.mdp.enable;
    mdp_ctrl[MdpCtrlIntervalLsb+:MdpIntervalW] = shadow_q.mdp.interval;

    move_ctrl = '0;
    move_ctrl[MoveCtrlEnableLsb+:MaxThreads] = shadow_q.move.enable;
    move_ctrl[MoveCtrlClassLsb+:$bits(move_class_e)] = shadow_q.move.classes;

    read_data = '0;
    if (hit_mode) read_data = word_t'(shadow_q.smt_mode);
    if (hit_policy) read_data = word_t'(shadow_q.sched_policy);
    if (hit_status) read_data = status;
    if (hit_mdp) read_data = mdp_ctrl;
    if (hit_move) read_data = move_ctrl;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (hit_thread[t][FIELD_CAP_ROB]) read_data = word_t'(shadow_q.cap_rob[t]);
      if (hit_thread[t][FIELD_CAP_LQ]) read_data = word_t'(shadow_q.cap_lq[t]);
      if (hit_thread[t][FIELD_CAP_SQ]) read_data = word_t'(shadow_q.cap_sq[t]);
      if (hit_thread[t][FIELD_CAP_SCHED]) read_data = word_t'(shadow_q.cap_sched[t]);
      if (hit_thread[t][FIELD_CAP_SB]) read_data = word_t'(shadow_q.cap_sb[t]);
      if (hit_thread[t][FIELD_DRAIN]) read_data = word_t'(shadow_q.drain[t]);
      if (hit_commit_counter[t]) read_data = commit_counter_q[t];
      if (hit_stall_counter[t]) read_data = stall_counter_q[t];
      if (hit_move_counter[t]) read_data = move_counter_q[t];
      if (hit_load_wait[t]) read_data = cnt_load_wait_i[t];
      if (hit_store_wait[t]) read_data = cnt_store_wait_i[t];
      if (hit_train_drop[t]) read_data = cnt_train_drop_i[t];
    end

    prdata_o  = (access && !pwrite_i && !refused) ? read_data : '0;
    // No transfer completes while the block is in reset
    pready_o  = rst_ni;
    pslverr_o = rst_ni && access && refused;
  end

  // Shadow registers, status and the commit pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      shadow_q.smt_mode <= SMT1;
      shadow_q.sched_policy <= POLICY_ROUND_ROBIN;
      for (int unsigned t = 0; t < MaxThreads; t++) shadow_q.drain[t] <= DRAIN_STRICT;
      error_q  <= 1'b0;
      commit_q <= 1'b0;
    end else begin
      commit_q <= commit_accept;
      if (access && refused) error_q <= 1'b1;
      else if (commit_accept) error_q <= 1'b0;

      if (write_ok) begin
        if (hit_mode) shadow_q.smt_mode <= smt_mode_e'(pwdata_i[2:0]);
        if (hit_policy) shadow_q.sched_policy <= sched_policy_e'(pwdata_i[0]);
        // Enables of threads the block is not built with stay 0 from reset
        if (hit_mdp) begin
          shadow_q.mdp.enable[Threads-1:0] <= pwdata_i[MdpCtrlEnableLsb+:Threads];
          shadow_q.mdp.interval <= pwdata_i[MdpCtrlIntervalLsb+:MdpIntervalW];
        end
        if (hit_move) begin
          shadow_q.move.enable[Threads-1:0] <= pwdata_i[MoveCtrlEnableLsb+:Threads];
          shadow_q.move.classes <= move_class_e'(pwdata_i[MoveCtrlClassLsb+:$bits(move_class_e)]);
        end
        for (int unsigned t = 0; t < Threads; t++) begin
          if (hit_thread[t][FIELD_CAP_ROB]) shadow_q.cap_rob[t] <= pwdata_i[CapW-1:0];
          if (hit_thread[t][FIELD_CAP_LQ]) shadow_q.cap_lq[t] <= pwdata_i[CapW-1:0];
          if (hit_thread[t][FIELD_CAP_SQ]) shadow_q.cap_sq[t] <= pwdata_i[CapW-1:0];
          if (hit_thread[t][FIELD_CAP_SCHED]) shadow_q.cap_sched[t] <= pwdata_i[CapW-1:0];
          if (hit_thread[t][FIELD_CAP_SB]) shadow_q.cap_sb[t] <= pwdata_i[CapW-1:0];
          if (hit_thread[t][FIELD_DRAIN]) shadow_q.drain[t] <= drain_e'(pwdata_i[1:0]);
        end
      end
    end
  end

  // Eliminated moves committed per thread
  logic [Threads-1:0][GroupCntW-1:0] move_count;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      move_count[t] = '0;
      for (int unsigned s = 0; s < CommitWidth; s++) begin
        move_count[t] = move_count[t] + GroupCntW'(
            commit_i[s].valid && commit_i[s].move && commit_i[s].thread == thread_t'(t));
      end
    end
  end

  // Event counters, wrapping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_counter_q <= '0;
      stall_counter_q  <= '0;
      move_counter_q   <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        commit_counter_q[t] <= commit_counter_q[t] + word_t'(commit_count_i[t]);
        stall_counter_q[t]  <= stall_counter_q[t] + word_t'(sb_stall_i[t]);
        move_counter_q[t]   <= move_counter_q[t] + word_t'(move_count[t]);
      end
    end
  end

  assign shadow_o = shadow_q;
  assign commit_o = commit_q;

`ifndef SYNTHESIS
  a_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);

  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i);

  a_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && (!pwrite_i || $stable(
      pwdata_i
  )));

  a_access_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |=> !penable_i);

  a_error_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> psel_i && penable_i);

  a_mode_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_q.smt_mode inside {SMT1, SMT2} || (shadow_q.smt_mode == SMT4 && Threads == MaxThreads));

  a_mdp_interval_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nh_mdp_interval_legal(
      shadow_q.mdp.interval
  ));

  for (genvar t = Threads; t < MaxThreads; t++) begin : gen_mdp_enable_checks
    a_mdp_enable_built :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !shadow_q.mdp.enable[t]);
  end

  a_move_class_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_q.move.classes != move_class_e'(3));

  for (genvar t = Threads; t < MaxThreads; t++) begin : gen_move_enable_checks
    a_move_enable_built :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !shadow_q.move.enable[t]);
  end

  // Eliminated moves are among the commits that NH_CNT_COMMIT counts
  for (genvar t = 0; t < Threads; t++) begin : gen_move_count_checks
    a_move_count_in_commits :
    assert property (@(posedge clk_i) disable iff (!rst_ni) move_count[t] <= commit_count_i[t]);
  end

  for (genvar t = 0; t < MaxThreads; t++) begin : gen_drain_checks
    a_drain_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      shadow_q.drain[t] inside {DRAIN_STRICT, DRAIN_REGION, DRAIN_REGION_RETAIN});
  end
`endif

endmodule
