// Store-set memory-dependence predictor beside rename
//
// The SSIT maps a load or store PC to a store set, and the LFST holds the SQ
// position of each set's youngest renamed store. R1 reads the SSIT for the
// four uops of the taken group, R2 reads the LFST, takes an older store of
// the same set from the group itself where there is one, writes the group's
// youngest store of each set, and registers each uop's wait for D. Both
// tables are split into per-thread partitions by mode, and nh_lq trains them.
module nh_mdp
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    // The predictor uses the live mode only
    input nh_live_t     live_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input nh_mdp_ctrl_t ctrl_i,

    // R1: the PCs of every offered group and rename's one-hot thread select
    input pc_t  [Cfg.threads-1:0][GroupWidth-1:0] r1_pc_i,
    input logic [Cfg.threads-1:0]                 r1_select_i,

    /* verilator lint_off UNUSEDSIGNAL */
    // R2: the allocation, and each uop's SQ position with its own lap
    input nh_alloc_t                  alloc_i,
    input sq_idx_t   [GroupWidth-1:0] r2_sq_pos_i,

    // The store port, and the flushes of the cycle
    input nh_issue_t                  st_issue_i,
    input nh_flush_t [NumFlushes-1:0] flush_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // D: the wait of each uop, and those the D stage wrote with it
    output nh_mdp_wait_t [GroupWidth-1:0] d_wait_o,
    input  logic         [GroupWidth-1:0] d_wait_kept_i,

    input nh_mdp_train_t train_i,

    output mdp_cnt_t [Cfg.threads-1:0] cnt_load_wait_o,
    output mdp_cnt_t [Cfg.threads-1:0] cnt_store_wait_o,
    output mdp_cnt_t [Cfg.threads-1:0] cnt_train_drop_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned GroupAddW = $clog2(GroupWidth + 1);

  // Mode of the tables and the clears

  smt_mode_e mode_q;
  logic mode_change;
  logic [MaxThreads-1:0] enable;
  logic [MdpIntervalMax-1:0] cycle_q;
  logic [MdpIntervalMax-1:0] interval_mask;
  logic interval_clear_q;

  assign mode_change = live_i.smt_mode != mode_q;

  // A disabled thread and every thread of a mode change clear their tables
  // in every such cycle, so the flops hold nothing stale when they return.
  always_comb begin
    enable = ctrl_i.enable & nh_active_mask(mode_q);
    if (mode_change) enable = '0;
  end

  always_comb begin
    interval_mask = '0;
    for (int unsigned b = 0; b < MdpIntervalMax; b++) begin
      if (b < 32'(ctrl_i.interval)) interval_mask[b] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q           <= SMT1;
      cycle_q          <= '0;
      interval_clear_q <= 1'b0;
    end else begin
      mode_q <= live_i.smt_mode;
      cycle_q <= cycle_q + 1'b1;
      interval_clear_q <= ctrl_i.interval != '0 && nh_mdp_interval_legal(
          ctrl_i.interval
      ) && (cycle_q & interval_mask) == interval_mask;
    end
  end

  // SSIT

  logic [MdpSsitEntries-1:0] ssit_valid_q;
  mdp_set_t [MdpSsitEntries-1:0] ssit_set_q;

  mdp_ssit_idx_t [1:0] train_rd_index;
  mdp_ssit_entry_t [1:0] train_rd_entry;
  logic [1:0] train_wr_valid;
  mdp_ssit_idx_t [1:0] train_wr_index;
  mdp_set_t train_wr_set;
  thread_t train_wr_thread;
  logic [Threads-1:0] train_drop;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      train_rd_entry[p] = '{
          valid: ssit_valid_q[train_rd_index[p]],
          set: ssit_set_q[train_rd_index[p]]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ssit_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < MdpSsitEntries; i++) begin
        automatic thread_t owner = nh_mdp_ssit_owner(mode_q, mdp_ssit_idx_t'(i));
        if (!enable[owner]) begin
          ssit_valid_q[i] <= 1'b0;
        end else if ((train_wr_valid[0] && train_wr_index[0] == mdp_ssit_idx_t'(i)) ||
                     (train_wr_valid[1] && train_wr_index[1] == mdp_ssit_idx_t'(i))) begin
          ssit_valid_q[i] <= 1'b1;
        end else if (interval_clear_q) begin
          ssit_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < MdpSsitEntries; i++) begin
      if ((train_wr_valid[0] && train_wr_index[0] == mdp_ssit_idx_t'(i)) ||
          (train_wr_valid[1] && train_wr_index[1] == mdp_ssit_idx_t'(i))) begin
        ssit_set_q[i] <= train_wr_set;
      end
    end
  end

  nh_mdp_train #(
      .Threads(Threads)
  ) u_train (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mode_i          (mode_q),
      .enable_i        (enable[Threads-1:0]),
      .interval_clear_i(interval_clear_q),
      .train_i         (train_i),
      .drop_o          (train_drop),
      .rd_index_o      (train_rd_index),
      .rd_entry_i      (train_rd_entry),
      .wr_valid_o      (train_wr_valid),
      .wr_index_o      (train_wr_index),
      .wr_set_o        (train_wr_set),
      .wr_thread_o     (train_wr_thread)
  );

  // R1: each thread's indices are folded ahead of the select, so the select
  // only picks among them before the read

  mdp_ssit_idx_t   [GroupWidth-1:0] r1_index;
  mdp_ssit_entry_t [GroupWidth-1:0] r2_entry_q;

  always_comb begin
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      r1_index[j] = '0;
      for (int unsigned t = 0; t < Threads; t++) begin
        if (r1_select_i[t]) begin
          r1_index[j] |= nh_mdp_ssit_index(mode_q, thread_t'(t), r1_pc_i[t][j]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_entry_q <= '0;
    end else begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        r2_entry_q[j] <= '{valid: ssit_valid_q[r1_index[j]], set: ssit_set_q[r1_index[j]]};
      end
    end
  end

  // R2: LFST read, group bypass and the youngest store of each set

  logic [MdpSets-1:0] lfst_valid_q;
  sq_idx_t [MdpSets-1:0] lfst_pos_q;

  logic r2_enable;
  logic [GroupWidth-1:0] member;
  logic [GroupWidth-1:0] store_member;
  logic [GroupWidth-1:0][GroupWidth-1:0] same_set;
  logic [GroupWidth-1:0] group_hit;
  sq_idx_t [GroupWidth-1:0] group_pos;
  logic [GroupWidth-1:0] lfst_hit;
  logic [GroupWidth-1:0] youngest;
  logic [GroupWidth-1:0] lfst_write;
  logic [GroupWidth-1:0] wait_valid;
  sq_idx_t [GroupWidth-1:0] wait_pos;

  assign r2_enable = enable[alloc_i.thread];

  always_comb begin
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      member[j] = alloc_i.uop_valid[j] && (alloc_i.is_load[j] || alloc_i.is_store[j]) &&
          r2_entry_q[j].valid && r2_enable;
      store_member[j] = member[j] && alloc_i.is_store[j];
      for (int unsigned k = 0; k < GroupWidth; k++) begin
        same_set[j][k] = r2_entry_q[j].set == r2_entry_q[k].set;
      end
    end

    for (int unsigned j = 0; j < GroupWidth; j++) begin
      // A later lane overrides, so the youngest older store wins
      group_hit[j] = 1'b0;
      group_pos[j] = '0;
      for (int unsigned k = 0; k < j; k++) begin
        if (store_member[k] && same_set[j][k]) begin
          group_hit[j] = 1'b1;
          group_pos[j] = r2_sq_pos_i[k];
        end
      end

      youngest[j] = 1'b1;
      for (int unsigned k = j + 1; k < GroupWidth; k++) begin
        if (store_member[k] && same_set[j][k]) youngest[j] = 1'b0;
      end

      lfst_hit[j] = lfst_valid_q[r2_entry_q[j].set] &&
          nh_sq_older(lfst_pos_q[r2_entry_q[j].set], r2_sq_pos_i[j]);
      wait_valid[j] = member[j] && (group_hit[j] || lfst_hit[j]);
      wait_pos[j] = group_hit[j] ? group_pos[j] : lfst_pos_q[r2_entry_q[j].set];
      lfst_write[j] = store_member[j] && youngest[j];
    end
  end

  // LFST

  logic [MaxThreads-1:0] thread_flush;

  always_comb begin
    thread_flush = '0;
    for (int unsigned f = 0; f < NumFlushes; f++) begin
      if (flush_i[f].valid && flush_i[f].kind == FLUSH_THREAD)
        thread_flush[flush_i[f].thread] = 1'b1;
    end
  end

  logic [MdpSets-1:0] lfst_written;

  always_comb begin
    lfst_written = '0;
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      if (lfst_write[j]) lfst_written[r2_entry_q[j].set] = 1'b1;
    end
  end

  // The group's write wins over a store issue, which can only be an older
  // store's. Clears win over both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfst_valid_q <= '0;
    end else begin
      for (int unsigned e = 0; e < MdpSets; e++) begin
        automatic thread_t owner = nh_mdp_set_owner(mode_q, mdp_set_t'(e));
        if (!enable[owner] || thread_flush[owner]) begin
          lfst_valid_q[e] <= 1'b0;
        end else if (lfst_written[e]) begin
          lfst_valid_q[e] <= 1'b1;
        end else if (st_issue_i.valid && st_issue_i.thread == owner &&
                     st_issue_i.sq_idx[SqIdxW-1:0] == lfst_pos_q[e][SqIdxW-1:0]) begin
          lfst_valid_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < MdpSets; e++) begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        if (lfst_write[j] && r2_entry_q[j].set == mdp_set_t'(e)) lfst_pos_q[e] <= r2_sq_pos_i[j];
      end
    end
  end

  // D stage and counters

  nh_mdp_wait_t [GroupWidth-1:0] d_wait_q;
  logic [GroupWidth-1:0] d_load_q;
  thread_t d_thread_q;
  logic [GroupAddW-1:0] d_load_kept;
  logic [GroupAddW-1:0] d_store_kept;
  mdp_cnt_t [Threads-1:0] load_wait_q;
  mdp_cnt_t [Threads-1:0] store_wait_q;
  mdp_cnt_t [Threads-1:0] train_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_wait_q   <= '0;
      d_load_q   <= '0;
      d_thread_q <= '0;
    end else begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        d_wait_q[j].valid  <= wait_valid[j];
        d_wait_q[j].group  <= group_hit[j];
        d_wait_q[j].sq_idx <= wait_pos[j];
      end
      d_load_q   <= alloc_i.is_load;
      d_thread_q <= alloc_i.thread;
    end
  end

  assign d_wait_o = d_wait_q;

  always_comb begin
    d_load_kept  = '0;
    d_store_kept = '0;
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      if (d_wait_q[j].valid && d_wait_kept_i[j]) begin
        if (d_load_q[j]) d_load_kept = d_load_kept + 1'b1;
        else d_store_kept = d_store_kept + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_wait_q  <= '0;
      store_wait_q <= '0;
      train_drop_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (d_thread_q == thread_t'(t)) begin
          load_wait_q[t]  <= load_wait_q[t] + mdp_cnt_t'(d_load_kept);
          store_wait_q[t] <= store_wait_q[t] + mdp_cnt_t'(d_store_kept);
        end
        if (train_drop[t]) train_drop_q[t] <= train_drop_q[t] + 1'b1;
      end
    end
  end

  assign cnt_load_wait_o  = load_wait_q;
  assign cnt_store_wait_o = store_wait_q;
  assign cnt_train_drop_o = train_drop_q;

  // Assertions

`ifndef SYNTHESIS
  localparam int unsigned SqEntries = Cfg.sq_entries;

  function automatic logic in_sq_partition(smt_mode_e mode, thread_t thread, sq_entry_t entry);
    int unsigned size;
    int unsigned base;
    size = SqEntries >> nh_mode_shift(mode);
    base = 32'(thread) * size;
    return 32'(entry) >= base && 32'(entry) < base + size;
  endfunction

  logic ssit_sets_owned;
  logic lfst_pos_owned;

  always_comb begin
    ssit_sets_owned = 1'b1;
    for (int unsigned i = 0; i < MdpSsitEntries; i++) begin
      if (ssit_valid_q[i] && nh_mdp_set_owner(
              mode_q, ssit_set_q[i]
          ) != nh_mdp_ssit_owner(
              mode_q, mdp_ssit_idx_t'(i)
          ))
        ssit_sets_owned = 1'b0;
    end
    lfst_pos_owned = 1'b1;
    for (int unsigned e = 0; e < MdpSets; e++) begin
      if (lfst_valid_q[e] && !in_sq_partition(
              mode_q, nh_mdp_set_owner(mode_q, mdp_set_t'(e)), lfst_pos_q[e][SqIdxW-1:0]
          ))
        lfst_pos_owned = 1'b0;
    end
  end

  a_select_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(r1_select_i))
  else $error("more than one thread selected in R1");

  a_ssit_ids_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ssit_sets_owned)
  else $error("SSIT entry holds a store-set id of another thread");

  a_lfst_in_partition :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lfst_pos_owned)
  else $error("LFST entry names an SQ entry outside its thread's partition");

  a_train_write_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_wr_valid[0] |-> enable[train_wr_thread] &&
      nh_mdp_ssit_owner(
      mode_q, train_wr_index[0]
  ) == train_wr_thread && nh_mdp_ssit_owner(
      mode_q, train_wr_index[1]
  ) == train_wr_thread)
  else $error("training writes another thread's SSIT partition");

  a_interval_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nh_mdp_interval_legal(ctrl_i.interval))
  else $error("reserved clear interval reached the predictor");

  for (genvar j = 0; j < GroupWidth; j++) begin : gen_lane_check
    a_wait_older :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_valid[j] |-> nh_sq_older(
        wait_pos[j], r2_sq_pos_i[j]
    ) && in_sq_partition(
        mode_q, alloc_i.thread, wait_pos[j][SqIdxW-1:0]
    ))
    else $error("wait names a store that is not older in the same thread");

    a_lfst_write_own :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lfst_write[j] |-> nh_mdp_set_owner(
        mode_q, r2_entry_q[j].set
    ) == alloc_i.thread && in_sq_partition(
        mode_q, alloc_i.thread, r2_sq_pos_i[j][SqIdxW-1:0]
    ))
    else $error("LFST write into another thread's ids or SQ entries");

    a_wait_member :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_valid[j] |-> alloc_i.uop_valid[j] && (alloc_i.is_load[j] || alloc_i.is_store[j]))
    else $error("wait on a uop that is neither a load nor a store");

    a_kept_has_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) d_wait_kept_i[j] |-> d_wait_q[j].valid)
    else $error("D stage kept a wait that was not predicted");
  end
`endif

endmodule
