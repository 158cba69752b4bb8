// Store-set training: held requests, SSIT reads in T0 and T1, update in T2
//
// nh_lq sends the load and store PCs of each violation it marks. We hold one
// request per thread and drop a request that finds its thread's register
// still full. A rotating pick moves one held request into T0, which reads the
// load's SSIT entry, T1 reads the store's entry through the same port, and T2
// applies the update rule and writes both. T0 waits while T1 is busy, so one
// training starts every second cycle, which is plenty because every violation
// costs its thread a flush.
module nh_mdp_train
  import nh_pkg::*;
#(
    parameter int unsigned Threads = MaxThreads,
    parameter int unsigned RowEntriesW = 5,
    localparam int unsigned RowW = MdpSsitIdxW - RowEntriesW
) (
    input logic clk_i,
    input logic rst_ni,

    input smt_mode_e               mode_i,
    input logic      [Threads-1:0] enable_i,
    input logic                    interval_clear_i,

    input  nh_mdp_train_t               train_i,
    output logic          [Threads-1:0] drop_o,

    // One SSIT read port, the load's entry in T0 and the store's in T1
    output mdp_ssit_idx_t   rd_index_o,
    input  mdp_ssit_entry_t rd_entry_i,

    // T2 writes, both entries take the same id, given per SSIT row
    output logic                                 wr_valid_o,
    output mdp_ssit_idx_t [1:0]                  wr_index_o,
    output mdp_set_t      [1:0][(1 << RowW)-1:0] wr_row_set_o,
    output thread_t                              wr_thread_o
);

  localparam int unsigned ThreadIdxW = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned PortLoad = 0;
  localparam int unsigned PortStore = 1;
  localparam int unsigned Rows = 1 << RowW;

  typedef logic [ThreadIdxW-1:0] tidx_t;

  // Held requests

  logic [Threads-1:0] held_q;
  pc_t [Threads-1:0] held_load_pc_q;
  pc_t [Threads-1:0] held_store_pc_q;
  tidx_t rotate_q;

  logic t1_valid_q;
  thread_t t1_thread_q;
  mdp_ssit_idx_t [1:0] t1_index_q;
  mdp_ssit_entry_t t1_load_q;

  logic t2_valid_q;
  thread_t t2_thread_q;
  mdp_ssit_idx_t [1:0] t2_index_q;
  mdp_ssit_entry_t [1:0] t2_entry_q;

  logic [Threads-1:0] accept;
  logic [Threads-1:0] take;
  logic take_valid;
  tidx_t take_thread;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      accept[t] = train_i.valid && train_i.thread == thread_t'(t) && enable_i[t];
    end
  end

  // Rotating pick, first held request at or after the pointer, while T1 is free
  always_comb begin
    take_valid  = 1'b0;
    take_thread = '0;
    for (int unsigned step = 0; step < Threads; step++) begin
      automatic int unsigned t = 32'(rotate_q) + step;
      if (t >= Threads) t = t - Threads;
      if (!take_valid && !t1_valid_q && held_q[t] && enable_i[t]) begin
        take_valid  = 1'b1;
        take_thread = tidx_t'(t);
      end
    end
    take = '0;
    if (take_valid) take[take_thread] = 1'b1;
  end

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      drop_o[t] = accept[t] && held_q[t] && !take[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      rotate_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (!enable_i[t]) held_q[t] <= 1'b0;
        else if (accept[t] && !drop_o[t]) held_q[t] <= 1'b1;
        else if (take[t]) held_q[t] <= 1'b0;
      end
      if (take_valid) begin
        if (32'(take_thread) == Threads - 1) rotate_q <= '0;
        else rotate_q <= take_thread + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Threads; t++) begin
      if (accept[t] && !drop_o[t]) begin
        held_load_pc_q[t]  <= train_i.load_pc;
        held_store_pc_q[t] <= train_i.store_pc;
      end
    end
  end

  // T0: the load's entry, with this cycle's T2 write and interval clear

  mdp_ssit_idx_t [1:0] t0_index;
  mdp_ssit_entry_t t0_load;
  mdp_set_t t2_set;
  logic t2_live;

  always_comb begin
    t0_index[PortLoad] =
        nh_mdp_ssit_index(mode_i, thread_t'(take_thread), held_load_pc_q[take_thread]);
    t0_index[PortStore] =
        nh_mdp_ssit_index(mode_i, thread_t'(take_thread), held_store_pc_q[take_thread]);
    t0_load = rd_entry_i;
    if (interval_clear_i) t0_load.valid = 1'b0;
    if (t2_live && (t0_index[PortLoad] == t2_index_q[PortLoad] ||
                    t0_index[PortLoad] == t2_index_q[PortStore])) begin
      t0_load = '{valid: 1'b1, set: t2_set};
    end
  end

  // The port belongs to T1 whenever T1 is busy, because T0 then waits
  assign rd_index_o = t1_valid_q ? t1_index_q[PortStore] : t0_index[PortLoad];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q  <= 1'b0;
      t1_thread_q <= '0;
      t1_index_q  <= '0;
      t1_load_q   <= '0;
    end else begin
      t1_valid_q <= take_valid;
      if (take_valid) begin
        t1_thread_q <= thread_t'(take_thread);
        t1_index_q  <= t0_index;
        t1_load_q   <= t0_load;
      end
    end
  end

  // T1: the store's entry, and both entries as they stand after this cycle.
  // No training writes in a T1 cycle, because the one before is then in T0's
  // place or gone.

  logic t1_live;
  mdp_ssit_entry_t [1:0] t1_entry;

  assign t1_live = t1_valid_q && enable_i[t1_thread_q[ThreadIdxW-1:0]];

  always_comb begin
    t1_entry[PortLoad]  = t1_load_q;
    t1_entry[PortStore] = rd_entry_i;
    if (interval_clear_i) begin
      t1_entry[PortLoad].valid  = 1'b0;
      t1_entry[PortStore].valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q  <= 1'b0;
      t2_thread_q <= '0;
      t2_index_q  <= '0;
      t2_entry_q  <= '0;
    end else begin
      t2_valid_q <= t1_live;
      if (t1_live) begin
        t2_thread_q <= t1_thread_q;
        t2_index_q  <= t1_index_q;
        t2_entry_q  <= t1_entry;
      end
    end
  end

  // T2: new set, join or merge to the smaller id

  mdp_set_t [Threads-1:0] next_id_q;
  logic t2_new;

  assign t2_live = t2_valid_q && enable_i[t2_thread_q[ThreadIdxW-1:0]];
  assign t2_new  = !t2_entry_q[PortLoad].valid && !t2_entry_q[PortStore].valid;

  always_comb begin
    if (t2_new) begin
      t2_set = nh_mdp_set_id(mode_i, t2_thread_q, next_id_q[t2_thread_q[ThreadIdxW-1:0]]);
    end else if (!t2_entry_q[PortStore].valid) begin
      t2_set = t2_entry_q[PortLoad].set;
    end else if (!t2_entry_q[PortLoad].valid) begin
      t2_set = t2_entry_q[PortStore].set;
    end else if (t2_entry_q[PortLoad].set < t2_entry_q[PortStore].set) begin
      t2_set = t2_entry_q[PortLoad].set;
    end else begin
      t2_set = t2_entry_q[PortStore].set;
    end
  end

  assign wr_valid_o  = t2_live;
  assign wr_index_o  = t2_index_q;
  assign wr_thread_o = t2_thread_q;

  // The id is gated by the row of each entry here, so that nh_mdp can take
  // every SSIT bit through one AND-OR cell. Synthesis keeps this module apart,
  // and with the gate in nh_mdp it folds the terms back into a two-cell mux.
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned r = 0; r < Rows; r++) begin
        wr_row_set_o[p][r] = t2_live && t2_index_q[p][MdpSsitIdxW-1:RowEntriesW] == RowW'(r) ?
            t2_set : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_id_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (!enable_i[t]) begin
          next_id_q[t] <= '0;
        end else if (t2_live && t2_new && t2_thread_q == thread_t'(t)) begin
          next_id_q[t] <= (next_id_q[t] + 1'b1) & nh_mdp_set_mask(mode_i);
        end
      end
    end
  end

  // Assertions

`ifndef SYNTHESIS
  for (genvar t = 0; t < Threads; t++) begin : gen_thread_check
    a_one_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept[t] && held_q[t] && !take[t] |-> drop_o[t] ##1 held_q[t] &&
        held_load_pc_q[t] == $past(
        held_load_pc_q[t]
    ))
    else $error("held training request overwritten");

    a_held_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i[t] |=> !held_q[t])
    else $error("disabled thread holds a training request");

    a_pointer_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (next_id_q[t] & ~nh_mdp_set_mask(
        mode_i
    )) == '0)
    else $error("round-robin pointer outside the thread's ids");
  end

  a_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_valid |-> held_q[take_thread] && !t1_valid_q)
  else $error("training taken without a held request or into a busy T1");

  a_port_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(t1_valid_q && t2_valid_q))
  else $error("training write in a T1 cycle");

  a_write_own_partition :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t2_live |-> nh_mdp_ssit_owner(
      mode_i, t2_index_q[PortLoad]
  ) == t2_thread_q && nh_mdp_ssit_owner(
      mode_i, t2_index_q[PortStore]
  ) == t2_thread_q && nh_mdp_set_owner(
      mode_i, t2_set
  ) == t2_thread_q)
  else $error("training writes outside its thread's partition");

  a_train_thread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_i.valid |-> 32'(train_i.thread) < Threads)
  else $error("training request from a thread that is not built");
`endif

endmodule
