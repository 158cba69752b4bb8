// Store queue: pre-commit stores, forwarding search, hand-off to the SB
//
// Stores take consecutive entries of their thread's partition at rename, get
// address, byte mask and data from the store address port, and leave from the
// head into the SB as they commit. Each load pipe searches the older stores of
// its thread in cycle 3 for the youngest one whose bytes overlap the load and
// registers the answer, with that store's data, for the merge in cycle 4.
module nh_sq
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input nh_live_t live_i,
    input logic     repartition_i,

    // Scheduler and load fields of the allocation are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  nh_alloc_t                     alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output sq_idx_t     [ GroupWidth-1:0] alloc_sq_idx_o,
    output cap_t        [Cfg.threads-1:0] sq_avail_o,
    output logic        [Cfg.threads-1:0] sq_empty_o,
    // Only the store fields of a dispatched uop are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  nh_ren_uop_t [ GroupWidth-1:0] disp_uop_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // The LQ index of a store address result is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  nh_addr_result_t st_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output nh_complete_t    complete_o,

    input  nh_fwd_req_t [NumLoadPipes-1:0] fwd_req_i,
    output nh_fwd_rsp_t [NumLoadPipes-1:0] fwd_rsp_o,

    input  nh_commit_t [CommitWidth-1:0] commit_i,
    output nh_sb_enq_t                   sb_enq_o,
    input  nh_flush_t  [ NumFlushes-1:0] flush_i
);

  localparam int unsigned Entries = Cfg.sq_entries;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned ThreadSelW = Threads > 1 ? $clog2(Threads) : 1;
  localparam int unsigned EntrySelW = $clog2(Entries);

  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [SqIdxW:0] count_t;

  // Array selects use only the low bits of an index field at reduced sizes

  // Array selects use only the low bits of an index field at reduced sizes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ThreadSelW-1:0] tsel(thread_t thread);
    return thread[ThreadSelW-1:0];
  endfunction

  function automatic logic [EntrySelW-1:0] esel(sq_idx_t index);
    return index[EntrySelW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic entry_vec_t highest_set(entry_vec_t vector);
    entry_vec_t onehot;
    for (int unsigned i = 0; i < Entries; i++) begin
      onehot[i] = vector[i] && !(|(vector >> (i + 1)));
    end
    return onehot;
  endfunction

  // Pointers
  logic [Threads-1:0][GroupCntW-1:0] release_count;
  sq_idx_t [Threads-1:0] head;
  sq_idx_t [Threads-1:0] base;
  count_t part;
  logic [GroupWidth-1:0] alloc_take;

  logic [Threads-1:0] kill_valid;
  sq_idx_t [Threads-1:0] kill_from;
  count_t [Threads-1:0] kill_count;

  assign alloc_take = alloc_i.uop_valid & alloc_i.is_store;

  // A load whose store-age position equals the head could see every store of
  // a full partition as older or none of them, and the search request carries
  // no lap bit to tell. Keeping one entry free rules out the full case.
  nh_lq_ring #(
      .Cfg    (Cfg),
      .Entries(Entries),
      .IdxW   (SqIdxW),
      .Reserve(1)
  ) u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (live_i),
      .repartition_i     (repartition_i),
      .cap_i             (live_i.cap_sq[Threads-1:0]),
      .alloc_valid_i     (alloc_i.valid),
      .alloc_thread_i    (alloc_i.thread),
      .alloc_take_i      (alloc_take),
      .alloc_ckpt_valid_i(alloc_i.ckpt_valid),
      .alloc_ckpt_i      (alloc_i.ckpt),
      .alloc_ckpt_slot_i (alloc_i.ckpt_slot),
      .release_i         (release_count),
      .flush_i           (flush_i),
      .alloc_idx_o       (alloc_sq_idx_o),
      .avail_o           (sq_avail_o),
      .empty_o           (sq_empty_o),
      .head_o            (head),
      .base_o            (base),
      .part_o            (part),
      .kill_valid_o      (kill_valid),
      .kill_from_o       (kill_from),
      .kill_count_o      (kill_count)
  );

  // Entry state
  entry_vec_t addr_valid_q;
  paddr_t [Entries-1:0] paddr_q;
  byte_mask_t [Entries-1:0] mask_q;
  xdata_t [Entries-1:0] data_q;

  // Flushed stores and stores written at dispatch lose their address
  entry_vec_t addr_clear;

  always_comb begin
    addr_clear = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        count_t offset;
        if (sq_idx_t'(e) >= kill_from[t]) offset = count_t'(sq_idx_t'(e) - kill_from[t]);
        else offset = count_t'(e) + part - count_t'(kill_from[t]);
        if (kill_valid[t] && sq_idx_t'(e) >= base[t] && count_t'(e) < count_t'(base[t]) + part &&
            offset < kill_count[t]) begin
          addr_clear[e] = 1'b1;
        end
      end
    end
    for (int unsigned i = 0; i < GroupWidth; i++) begin
      if (disp_uop_i[i].valid && disp_uop_i[i].op == OP_STORE) begin
        addr_clear[esel(disp_uop_i[i].sq_idx)] = 1'b1;
      end
    end
  end

  // Store address write
  logic st_write;
  byte_mask_t st_mask;
  xdata_t st_data;

  assign st_write = st_addr_i.valid && !st_addr_i.exc;
  assign st_mask  = nh_byte_mask(st_addr_i.size, st_addr_i.paddr[2:0]);
  assign st_data  = st_addr_i.data << {st_addr_i.paddr[2:0], 3'b000};

  entry_vec_t st_set;

  always_comb begin
    st_set = '0;
    if (st_write) st_set[esel(st_addr_i.sq_idx)] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_valid_q <= '0;
    end else begin
      addr_valid_q <= (addr_valid_q | st_set) & ~addr_clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_write) begin
      paddr_q[esel(st_addr_i.sq_idx)] <= st_addr_i.paddr;
      mask_q[esel(st_addr_i.sq_idx)]  <= st_mask;
      data_q[esel(st_addr_i.sq_idx)]  <= st_data;
    end
  end

  // Completion, one cycle after the address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_o <= '0;
    end else begin
      complete_o.valid <= st_addr_i.valid;
      complete_o.thread <= st_addr_i.thread;
      complete_o.rob_idx <= st_addr_i.rob_idx;
      complete_o.exc <= st_addr_i.exc;
      complete_o.cause <= st_addr_i.cause;
    end
  end

  // Forwarding search, pipe cycle 3
  entry_vec_t  [NumLoadPipes-1:0] search_pick;
  nh_fwd_rsp_t [NumLoadPipes-1:0] fwd_rsp_d;
  nh_fwd_rsp_t [NumLoadPipes-1:0] fwd_rsp_q;

  always_comb begin
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      entry_vec_t candidate;
      entry_vec_t below_limit;
      sq_idx_t first;
      sq_idx_t limit;
      sq_idx_t oldest;
      logic wrapped;

      first   = base[tsel(fwd_req_i[p].thread)];
      oldest  = head[tsel(fwd_req_i[p].thread)];
      limit   = fwd_req_i[p].sq_idx;
      wrapped = limit < oldest;

      // Older stores sit from the head up to the load's position, wrapping
      // at the end of the thread's partition
      for (int unsigned i = 0; i < Entries; i++) begin
        logic in_partition;
        logic older;
        logic overlap;
        in_partition   = sq_idx_t'(i) >= first && count_t'(i) < count_t'(first) + part;
        below_limit[i] = sq_idx_t'(i) < limit;
        if (wrapped) older = in_partition && (sq_idx_t'(i) >= oldest || below_limit[i]);
        else older = sq_idx_t'(i) >= oldest && below_limit[i];
        overlap = paddr_q[i][PaddrW-1:3] == fwd_req_i[p].paddr[PaddrW-1:3] &&
            |(mask_q[i] & fwd_req_i[p].mask);
        candidate[i] = fwd_req_i[p].valid && older && addr_valid_q[i] && overlap;
      end

      // The youngest older store is the highest candidate below the limit,
      // or failing that the highest one above the head
      if (|(candidate & below_limit)) search_pick[p] = highest_set(candidate & below_limit);
      else search_pick[p] = highest_set(candidate);

      fwd_rsp_d[p].overlap = |candidate;
      fwd_rsp_d[p].performed = 1'b0;
      fwd_rsp_d[p].full = 1'b0;
      fwd_rsp_d[p].data = '0;
      for (int unsigned i = 0; i < Entries; i++) begin
        if (search_pick[p][i]) begin
          fwd_rsp_d[p].full = fwd_rsp_d[p].full |
              ((mask_q[i] & fwd_req_i[p].mask) == fwd_req_i[p].mask);
          fwd_rsp_d[p].data = fwd_rsp_d[p].data | data_q[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fwd_rsp_q <= '0;
    else fwd_rsp_q <= fwd_rsp_d;
  end

  assign fwd_rsp_o = fwd_rsp_q;

  // Commit into the SB
  logic commit_store;
  thread_t commit_thread;
  sq_idx_t commit_idx;
  nh_sb_enq_t [Threads-1:0] head_entry;

  always_comb begin
    commit_store  = 1'b0;
    commit_thread = '0;
    commit_idx    = '0;
    release_count = '0;
    for (int unsigned c = 0; c < CommitWidth; c++) begin
      if (commit_i[c].valid && commit_i[c].is_store) begin
        commit_store = 1'b1;
        commit_thread = commit_i[c].thread;
        commit_idx = commit_i[c].sq_idx;
        release_count[tsel(commit_i[c].thread)] = release_count[tsel(commit_i[c].thread)] + 1'b1;
      end
    end

    // Head entries are selected per thread before the commit slots settle
    for (int unsigned t = 0; t < Threads; t++) begin
      head_entry[t].valid  = 1'b1;
      head_entry[t].thread = thread_t'(t);
      head_entry[t].paddr  = paddr_q[esel(head[t])];
      head_entry[t].mask   = mask_q[esel(head[t])];
      head_entry[t].data   = data_q[esel(head[t])];
    end

    sb_enq_o = head_entry[tsel(commit_thread)];
    sb_enq_o.valid = commit_store;
  end

`ifndef SYNTHESIS
  logic [$clog2(CommitWidth+1)-1:0] commit_stores;

  always_comb begin
    commit_stores = '0;
    for (int unsigned c = 0; c < CommitWidth; c++) begin
      commit_stores = commit_stores +
          $bits(commit_stores)'(commit_i[c].valid && commit_i[c].is_store);
    end
  end

  a_one_store_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_stores <= 1);

  a_commit_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_store |-> commit_idx == head[tsel(
      commit_thread
  )]);

  a_commit_has_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_store |-> addr_valid_q[esel(
      commit_idx
  )]);

  a_commit_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_store |-> !sq_empty_o[tsel(
      commit_thread
  )]);

  a_store_in_partition :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    st_addr_i.valid |-> st_addr_i.sq_idx >= base[tsel(
      st_addr_i.thread
  )] && count_t'(st_addr_i.sq_idx) < count_t'(base[tsel(
      st_addr_i.thread
  )]) + part);

  for (genvar p = 0; p < NumLoadPipes; p++) begin : gen_pipe_checks
    a_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(search_pick[p]));

    a_source_when_overlap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_rsp_d[p].overlap |-> $onehot(
        search_pick[p]
    ));

    a_limit_in_partition :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_req_i[p].valid |-> fwd_req_i[p].sq_idx >= base[tsel(
        fwd_req_i[p].thread
    )] && count_t'(fwd_req_i[p].sq_idx) < count_t'(base[tsel(
        fwd_req_i[p].thread
    )]) + part);
  end
`endif

endmodule
