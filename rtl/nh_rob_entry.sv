// Reorder buffer entry state: completion, exception and mispredict flags
//
// Besides the flag vectors, each thread keeps the flags of its four oldest
// entries in a small register file for commit. It is written from the
// next-state vectors of the eight entries from the head, and the commit count
// picks the four at the new head, so commit never indexes the vectors by the
// head pointer.
module nh_rob_entry
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned Entries = Cfg.rob_entries,
    localparam int unsigned Rows = Entries / GroupWidth,
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the index, outcome and exception fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_exec_result_t [  NumExecPorts-1:0] exec_result_i,
    input nh_complete_t    [NumLoadResults-1:0] lq_complete_i,
    input nh_complete_t                         sq_complete_i,
    input nh_flush_t       [    NumFlushes-1:0] flush_i,
    input nh_ren_uop_t     [    GroupWidth-1:0] disp_uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [       Threads-1:0] flush_any_i,
    input logic            [    GroupWidth-1:0] alloc_valid_i,
    input rob_idx_t        [    GroupWidth-1:0] alloc_idx_i,

    // Head of each thread and its commit count
    input rob_idx_t [Threads-1:0]                head_i,
    input logic     [Threads-1:0][     RowW-1:0] head_row1_i,
    input logic     [Threads-1:0][     RowW-1:0] head_row2_i,
    input logic     [Threads-1:0][GroupCntW-1:0] take_count_i,

    output logic   [Entries-1:0] done_o,
    output logic   [Entries-1:0] exc_o,
    output logic   [Entries-1:0] mispredict_o,
    output logic   [Entries-1:0] ordered_o,
    output logic   [Entries-1:0] store_like_o,
    output cause_t [Entries-1:0] cause_o,

    // Flags of the four oldest entries of each thread
    output logic [Threads-1:0][GroupWidth-1:0] slot_done_o,
    output logic [Threads-1:0][GroupWidth-1:0] slot_exc_o,
    output logic [Threads-1:0][GroupWidth-1:0] slot_mispredict_o
);

  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned ThreadIdxW = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned NumCompletions = NumExecPorts + NumLoadResults + 1;

  // Completion sources
  logic [NumCompletions-1:0] comp_valid;
  rob_idx_t [NumCompletions-1:0] comp_idx;
  logic [NumCompletions-1:0] comp_exc;
  cause_t [NumCompletions-1:0] comp_cause;

  always_comb begin
    for (int unsigned p = 0; p < NumExecPorts; p++) begin
      comp_valid[p] = exec_result_i[p].valid;
      comp_idx[p]   = exec_result_i[p].rob_idx;
      comp_exc[p]   = exec_result_i[p].exc;
      comp_cause[p] = exec_result_i[p].cause;
    end
    for (int unsigned p = 0; p < NumLoadResults; p++) begin
      comp_valid[NumExecPorts+p] = lq_complete_i[p].valid;
      comp_idx[NumExecPorts+p]   = lq_complete_i[p].rob_idx;
      comp_exc[NumExecPorts+p]   = lq_complete_i[p].exc;
      comp_cause[NumExecPorts+p] = lq_complete_i[p].cause;
    end
    comp_valid[NumCompletions-1] = sq_complete_i.valid;
    comp_idx[NumCompletions-1]   = sq_complete_i.rob_idx;
    comp_exc[NumCompletions-1]   = sq_complete_i.exc;
    comp_cause[NumCompletions-1] = sq_complete_i.cause;
  end

  logic   [Entries-1:0] done_q;
  logic   [Entries-1:0] exc_q;
  logic   [Entries-1:0] mispredict_q;
  logic   [Entries-1:0] ordered_q;
  logic   [Entries-1:0] store_like_q;
  cause_t [Entries-1:0] cause_q;

  // Entry state update. Allocation clears an entry and wins over any late
  // completion aimed at its previous occupant.
  logic   [Entries-1:0] done_next;
  logic   [Entries-1:0] exc_next;
  logic   [Entries-1:0] mispredict_next;
  logic   [Entries-1:0] ordered_next;
  logic   [Entries-1:0] store_like_next;
  cause_t [Entries-1:0] cause_next;

  always_comb begin
    done_next = done_q;
    exc_next = exc_q;
    mispredict_next = mispredict_q;
    ordered_next = ordered_q;
    store_like_next = store_like_q;
    cause_next = cause_q;

    for (int unsigned c = 0; c < NumCompletions; c++) begin
      if (comp_valid[c]) begin
        done_next[comp_idx[c][EntryW-1:0]] = 1'b1;
        if (comp_exc[c]) begin
          exc_next[comp_idx[c][EntryW-1:0]]   = 1'b1;
          cause_next[comp_idx[c][EntryW-1:0]] = comp_cause[c];
        end
      end
    end
    for (int unsigned p = 0; p < NumExecPorts; p++) begin
      if (exec_result_i[p].valid && exec_result_i[p].br_valid &&
          exec_result_i[p].br_mispredict) begin
        mispredict_next[exec_result_i[p].rob_idx[EntryW-1:0]] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < NumFlushes; s++) begin
      if (flush_i[s].valid && flush_i[s].kind == FLUSH_BRANCH) begin
        mispredict_next[flush_i[s].rob_idx[EntryW-1:0]] = 1'b0;
      end
    end

    // Dispatch: markers, front-end exceptions and eliminated moves complete here
    for (int unsigned k = 0; k < GroupWidth; k++) begin
      automatic op_e op = disp_uop_i[k].op;
      automatic logic [EntryW-1:0] entry = disp_uop_i[k].rob_idx[EntryW-1:0];
      automatic logic killed = flush_any_i[disp_uop_i[k].thread[ThreadIdxW-1:0]];
      if (disp_uop_i[k].valid && !killed) begin
        ordered_next[entry] = op == OP_LOAD || op == OP_FENCE || op == OP_AMO || op == OP_LR ||
            op == OP_SC;
        store_like_next[entry] = op == OP_STORE || op == OP_AMO || op == OP_SC;
        if (op == OP_MARKER || disp_uop_i[k].fe_exc || disp_uop_i[k].move) begin
          done_next[entry] = 1'b1;
        end
        if (disp_uop_i[k].fe_exc) begin
          exc_next[entry]   = 1'b1;
          cause_next[entry] = disp_uop_i[k].fe_cause;
        end
      end
    end

    for (int unsigned k = 0; k < GroupWidth; k++) begin
      automatic logic [EntryW-1:0] entry = alloc_idx_i[k][EntryW-1:0];
      if (alloc_valid_i[k]) begin
        done_next[entry] = 1'b0;
        exc_next[entry] = 1'b0;
        mispredict_next[entry] = 1'b0;
        ordered_next[entry] = 1'b0;
        store_like_next[entry] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      exc_q <= '0;
      mispredict_q <= '0;
      ordered_q <= '0;
      store_like_q <= '0;
      cause_q <= '0;
    end else begin
      done_q <= done_next;
      exc_q <= exc_next;
      mispredict_q <= mispredict_next;
      ordered_q <= ordered_next;
      store_like_q <= store_like_next;
      cause_q <= cause_next;
    end
  end

  assign done_o = done_q;
  assign exc_o = exc_q;
  assign mispredict_o = mispredict_q;
  assign ordered_o = ordered_q;
  assign store_like_o = store_like_q;
  assign cause_o = cause_q;

  // Head flags
  typedef logic [RowW-1:0] row_t;

  typedef struct packed {
    logic done;
    logic exc;
    logic mispredict;
  } flags_t;

  // Each bank holds one of the first four entries from the head (near) and
  // one of the next four (far). The bank number is a constant in the index,
  // so every lookup is one of a bank's rows.
  flags_t [Threads-1:0][  GroupWidth-1:0] near_flags;
  flags_t [Threads-1:0][  GroupWidth-1:0] far_flags;
  flags_t [Threads-1:0][2*GroupWidth-1:0] ahead_flags;
  flags_t [Threads-1:0][  GroupWidth-1:0] slot_flags_q;
  flags_t [Threads-1:0][  GroupWidth-1:0] slot_flags_next;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      automatic logic [1:0] head_bank = head_i[t][1:0];
      automatic row_t head_row = row_t'(head_i[t] >> 2);
      for (int unsigned b = 0; b < GroupWidth; b++) begin
        automatic logic wrapped = 2'(b) < head_bank;
        automatic row_t near_row = wrapped ? head_row1_i[t] : head_row;
        automatic row_t far_row = wrapped ? head_row2_i[t] : head_row1_i[t];
        automatic logic [EntryW-1:0] near_entry = {near_row, 2'(b)};
        automatic logic [EntryW-1:0] far_entry = {far_row, 2'(b)};
        near_flags[t][b] = '{
            done_next[near_entry],
            exc_next[near_entry],
            mispredict_next[near_entry]
        };
        far_flags[t][b] = '{done_next[far_entry], exc_next[far_entry], mispredict_next[far_entry]};
      end
      for (int unsigned p = 0; p < 2 * GroupWidth; p++) begin
        automatic logic [1:0] bank = head_bank + 2'(p);
        ahead_flags[t][p] = (p < GroupWidth) ? near_flags[t][bank] : far_flags[t][bank];
      end
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        slot_flags_next[t][j] = ahead_flags[t][32'(take_count_i[t])+j];
      end
    end
  end

  // After a repartition the flags lag the moved head for one cycle, while
  // the thread is still empty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_flags_q <= '0;
    end else begin
      slot_flags_q <= slot_flags_next;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        slot_done_o[t][j] = slot_flags_q[t][j].done;
        slot_exc_o[t][j] = slot_flags_q[t][j].exc;
        slot_mispredict_o[t][j] = slot_flags_q[t][j].mispredict;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Two allocations in one cycle never name the same entry
  for (genvar k = 0; k < GroupWidth; k++) begin : g_alloc_checks
    for (genvar m = k + 1; m < GroupWidth; m++) begin : g_pair
      a_alloc_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (alloc_valid_i[k] && alloc_valid_i[m]) |-> alloc_idx_i[k] != alloc_idx_i[m]);
    end
  end

  // An eliminated move is complete from dispatch
  for (genvar k = 0; k < GroupWidth; k++) begin : g_move_checks
    a_move_done_at_dispatch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        disp_uop_i[k].valid && disp_uop_i[k].move &&
        !flush_any_i[disp_uop_i[k].thread[ThreadIdxW-1:0]] |->
        done_next[disp_uop_i[k].rob_idx[EntryW-1:0]])
    else $error("eliminated move not complete at dispatch");
  end
`endif

endmodule
