// Store queue: pre-commit stores, forwarding search, hand-off to the SB
//
// Stores take consecutive entries of their thread's partition at rename, get
// address, byte mask and data from the store address port, and leave from the
// head into the SB as they commit. Each entry also keeps the store's pc and
// whether it has issued, for the memory-dependence predictor. Each load pipe
// finds the older stores of its thread that overlap the load in cycle 3 and
// registers them as entry vectors, and cycle 4 picks the youngest of them and
// muxes its data into the merge.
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
    output sq_idx_t     [ GroupWidth-1:0] alloc_pos_o,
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
    output pc_t             st_addr_pc_o,

    // Only the valid, thread and position of a store issue are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  nh_issue_t                      st_issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [Cfg.sq_entries-1:0] issued_o,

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
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ThreadSelW-1:0] tsel(thread_t thread);
    return thread[ThreadSelW-1:0];
  endfunction

  function automatic logic [EntrySelW-1:0] esel(sq_entry_t index);
    return index[EntrySelW-1:0];
  endfunction

  // Position fields: the entry below and the lap bit on top
  function automatic sq_entry_t entry_of(sq_idx_t index);
    return index[SqIdxW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic lap_of(sq_idx_t index);
    return index[SqIdxW];
  endfunction

  function automatic entry_vec_t highest_set(entry_vec_t vector);
    entry_vec_t onehot;
    for (int unsigned i = 0; i < Entries; i++) begin
      onehot[i] = vector[i] && !(|(vector >> (i + 1)));
    end
    return onehot;
  endfunction

  // Pointers
  logic [Threads-1:0][GroupCntW-1:0] release_count;
  sq_idx_t [GroupWidth-1:0] alloc_pos;
  sq_idx_t [Threads-1:0] head_pos;
  sq_entry_t [Threads-1:0] head;
  sq_entry_t [Threads-1:0] base;
  count_t part;
  logic [GroupWidth-1:0] alloc_take;
  entry_vec_t kill;

  assign alloc_take = alloc_i.uop_valid & alloc_i.is_store;

  nh_lq_ring #(
      .Cfg    (Cfg),
      .Entries(Entries),
      .IdxW   (SqIdxW)
  ) u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (live_i),
      .repartition_i     (repartition_i),
      .cap_i             (live_i.cap_sq[Threads-1:0]),
      .alloc_valid_i     (alloc_i.valid),
      .alloc_thread_i    (alloc_i.thread),
      .alloc_take_i      (alloc_take),
      .alloc_kind_i      (alloc_i.is_store),
      .alloc_ckpt_valid_i(alloc_i.ckpt_valid),
      .alloc_ckpt_i      (alloc_i.ckpt),
      .alloc_ckpt_slot_i (alloc_i.ckpt_slot),
      .release_i         (release_count),
      .flush_i           (flush_i),
      .alloc_pos_o       (alloc_pos),
      .avail_o           (sq_avail_o),
      .empty_o           (sq_empty_o),
      .head_o            (head_pos),
      .base_o            (base),
      .part_o            (part),
      .kill_o            (kill)
  );

  // A store's own index is its entry. Every other uop gets the tail with its
  // lap, which a load keeps as its position among the stores.
  always_comb begin
    for (int unsigned i = 0; i < GroupWidth; i++) begin
      alloc_sq_idx_o[i] = {lap_of(alloc_pos[i]) && !alloc_take[i], entry_of(alloc_pos[i])};
    end
    alloc_pos_o = alloc_pos;
    for (int unsigned t = 0; t < Threads; t++) head[t] = entry_of(head_pos[t]);
  end

  // Entry state
  entry_vec_t addr_valid_q;
  paddr_t [Entries-1:0] paddr_q;
  byte_mask_t [Entries-1:0] mask_q;
  xdata_t [Entries-1:0] data_q;

  pc_t [Entries-1:0] pc_q;

  // Flushed stores and stores written at dispatch lose their address. A store
  // with a front-end exception took no entry and carries the tail, which is
  // the head store's entry when the partition is full, so it writes nothing.
  logic [GroupWidth-1:0] disp_store;
  entry_vec_t disp_set;
  entry_vec_t addr_clear;

  always_comb begin
    disp_set = '0;
    for (int unsigned i = 0; i < GroupWidth; i++) begin
      disp_store[i] = disp_uop_i[i].valid && disp_uop_i[i].op == OP_STORE && !disp_uop_i[i].fe_exc;
      if (disp_store[i]) disp_set[esel(entry_of(disp_uop_i[i].sq_idx))] = 1'b1;
    end
    addr_clear = kill | disp_set;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < GroupWidth; i++) begin
      if (disp_store[i]) pc_q[esel(entry_of(disp_uop_i[i].sq_idx))] <= disp_uop_i[i].pc;
    end
  end

  // Issued bits. An entry without a store reads as issued from reset, so that
  // a predicted wait on it is dropped. A flushed store keeps its bit until the
  // entry is written again.
  entry_vec_t issue_set;
  entry_vec_t issued_q;

  always_comb begin
    issue_set = '0;
    if (st_issue_i.valid) issue_set[esel(entry_of(st_issue_i.sq_idx))] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '1;
    end else begin
      issued_q <= (issued_q | issue_set) & ~disp_set;
    end
  end

  assign issued_o = issued_q;

  // Store address write
  logic st_write;
  byte_mask_t st_mask;
  xdata_t st_data;

  assign st_write = st_addr_i.valid && !st_addr_i.exc;
  assign st_mask  = nh_byte_mask(st_addr_i.size, st_addr_i.paddr[2:0]);
  assign st_data  = st_addr_i.data << {st_addr_i.paddr[2:0], 3'b000};

  entry_vec_t st_set;
  entry_vec_t st_entry;
  logic st_killed;

  always_comb begin
    st_set   = '0;
    st_entry = '0;
    if (st_write) st_set[esel(entry_of(st_addr_i.sq_idx))] = 1'b1;
    st_entry[esel(entry_of(st_addr_i.sq_idx))] = 1'b1;
  end

  // The address of a store may come in the cycle of the flush that kills it,
  // and its completion would reach the ROB after the entry is freed
  assign st_killed = |(st_entry & kill);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_valid_q <= '0;
    end else begin
      addr_valid_q <= (addr_valid_q | st_set) & ~addr_clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_write) begin
      paddr_q[esel(entry_of(st_addr_i.sq_idx))] <= st_addr_i.paddr;
      mask_q[esel(entry_of(st_addr_i.sq_idx))]  <= st_mask;
      data_q[esel(entry_of(st_addr_i.sq_idx))]  <= st_data;
    end
  end

  // Completion, one cycle after the address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_o <= '0;
    end else begin
      complete_o.valid <= st_addr_i.valid && !st_killed;
      complete_o.thread <= st_addr_i.thread;
      complete_o.rob_idx <= st_addr_i.rob_idx;
      complete_o.exc <= st_addr_i.exc;
      complete_o.cause <= st_addr_i.cause;
    end
  end

  // Store pc for the LQ's training request, read a cycle after the address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_addr_pc_o <= '0;
    end else if (st_addr_i.valid) begin
      st_addr_pc_o <= pc_q[esel(entry_of(st_addr_i.sq_idx))];
    end
  end

  // Search, pipe cycle 3: older stores of the load's thread that overlap it.
  // Candidates below the load's position are younger than those at or above
  // the head when the window wraps, so we keep the two groups apart.
  entry_vec_t [NumLoadPipes-1:0] near_d;
  entry_vec_t [NumLoadPipes-1:0] far_d;
  entry_vec_t [NumLoadPipes-1:0] covers_d;
  entry_vec_t [NumLoadPipes-1:0] near_q;
  entry_vec_t [NumLoadPipes-1:0] far_q;
  entry_vec_t [NumLoadPipes-1:0] covers_q;

  always_comb begin
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      sq_entry_t first;
      sq_entry_t oldest;
      sq_entry_t limit;
      logic wrapped;

      first   = base[tsel(fwd_req_i[p].thread)];
      oldest  = head[tsel(fwd_req_i[p].thread)];
      limit   = entry_of(fwd_req_i[p].sq_idx);
      wrapped = lap_of(fwd_req_i[p].sq_idx) != lap_of(head_pos[tsel(fwd_req_i[p].thread)]);

      for (int unsigned i = 0; i < Entries; i++) begin
        logic in_partition;
        logic below_limit;
        logic from_head;
        logic match;
        in_partition = sq_entry_t'(i) >= first && count_t'(i) < count_t'(first) + part;
        below_limit = sq_entry_t'(i) < limit;
        from_head = sq_entry_t'(i) >= oldest;
        match = fwd_req_i[p].valid && addr_valid_q[i] &&
            paddr_q[i][PaddrW-1:3] == fwd_req_i[p].paddr[PaddrW-1:3] &&
            |(mask_q[i] & fwd_req_i[p].mask);
        if (wrapped) begin
          near_d[p][i] = match && in_partition && below_limit;
          far_d[p][i]  = match && in_partition && from_head;
        end else begin
          near_d[p][i] = match && from_head && below_limit;
          far_d[p][i]  = 1'b0;
        end
        covers_d[p][i] = (mask_q[i] & fwd_req_i[p].mask) == fwd_req_i[p].mask;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_q <= '0;
      far_q  <= '0;
    end else begin
      near_q <= near_d;
      far_q  <= far_d;
    end
  end

  always_ff @(posedge clk_i) begin
    covers_q <= covers_d;
  end

  // Pick, pipe cycle 4. The data of a candidate cannot change in between,
  // because its entry is rewritten only after it has left and been
  // allocated again.
  entry_vec_t [NumLoadPipes-1:0] search_pick;

  always_comb begin
    for (int unsigned p = 0; p < NumLoadPipes; p++) begin
      if (|near_q[p]) search_pick[p] = highest_set(near_q[p]);
      else search_pick[p] = highest_set(far_q[p]);

      fwd_rsp_o[p].overlap = |near_q[p] || |far_q[p];
      fwd_rsp_o[p].performed = 1'b0;
      fwd_rsp_o[p].full = |(search_pick[p] & covers_q[p]);
      fwd_rsp_o[p].data = '0;
      for (int unsigned i = 0; i < Entries; i++) begin
        if (search_pick[p][i]) fwd_rsp_o[p].data = fwd_rsp_o[p].data | data_q[i];
      end
    end
  end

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_store |-> commit_idx == {
    1'b0, head[tsel(
      commit_thread
  )]});

  a_commit_has_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_store |-> addr_valid_q[esel(
      entry_of(commit_idx)
  )]);

  a_commit_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_store |-> !sq_empty_o[tsel(
      commit_thread
  )]);

  // A port position on lap 0 inside its thread's partition
  function automatic logic port_in_partition(thread_t thread, sq_idx_t position);
    return !lap_of(position) && entry_of(position) >= base[tsel(thread)] &&
        count_t'(entry_of(position)) < count_t'(base[tsel(thread)]) + part;
  endfunction

  a_store_in_partition :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_addr_i.valid |-> port_in_partition(
      st_addr_i.thread, st_addr_i.sq_idx
  ));

  // Issued bits and the store port
  a_issue_is_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_issue_i.valid |->
      st_issue_i.op == OP_STORE && port_in_partition(
      st_issue_i.thread, st_issue_i.sq_idx
  ));

  // Dispatch writes the stores given an entry at R2 in the cycle before, and
  // nothing else
  logic [GroupWidth-1:0] alloc_take_q;
  sq_idx_t [GroupWidth-1:0] alloc_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_take_q <= '0;
      alloc_pos_q  <= '0;
    end else begin
      alloc_take_q <= alloc_i.valid ? alloc_take : '0;
      alloc_pos_q  <= alloc_pos;
    end
  end

  for (genvar i = 0; i < GroupWidth; i++) begin : gen_disp_checks
    a_disp_store_allocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_store[i] |-> alloc_take_q[i] && disp_uop_i[i].sq_idx == {1'b0, entry_of(
        alloc_pos_q[i]
    )});

    a_disp_store_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_uop_i[i].valid && alloc_take_q[i] |-> disp_store[i]);
  end

  // No completion for a store that the flush of its address cycle kills
  a_killed_store_not_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    st_addr_i.valid && st_killed |=> !complete_o.valid);

  a_issue_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_set & disp_set) == '0);

  a_issued_clear_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |disp_set |=> (issued_o & $past(
      disp_set
  )) == '0);

  a_issued_set_after_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_issue_i.valid |=> |(issued_o & $past(
      issue_set
  )));

  // Distance of a position from its thread's head, in entries
  function automatic count_t head_distance(sq_idx_t position, sq_idx_t oldest);
    if (lap_of(position) == lap_of(oldest)) begin
      return count_t'(entry_of(position)) - count_t'(entry_of(oldest));
    end
    return count_t'(entry_of(position)) + part - count_t'(entry_of(oldest));
  endfunction

  for (genvar i = 0; i < GroupWidth; i++) begin : gen_lane_checks
    a_alloc_behind_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i.valid && alloc_i.uop_valid[i] && !alloc_take[i] |->
          head_distance(
        alloc_pos[i], head_pos[tsel(alloc_i.thread)]
    ) <= part);
  end

  for (genvar p = 0; p < NumLoadPipes; p++) begin : gen_pipe_checks
    a_search_behind_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_req_i[p].valid |-> head_distance(
        fwd_req_i[p].sq_idx, head_pos[tsel(fwd_req_i[p].thread)]
    ) <= part);

    a_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(search_pick[p]));

    a_source_when_overlap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_rsp_o[p].overlap |-> $onehot(
        search_pick[p]
    ));

    a_near_far_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(near_q[p] & far_q[p])));

    a_limit_in_partition :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_req_i[p].valid |-> entry_of(
        fwd_req_i[p].sq_idx
    ) >= base[tsel(
        fwd_req_i[p].thread
    )] && count_t'(entry_of(
        fwd_req_i[p].sq_idx
    )) < count_t'(base[tsel(
        fwd_req_i[p].thread
    )]) + part);
  end
`endif

endmodule
