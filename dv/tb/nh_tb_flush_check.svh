// Flush-reason monitor, included in nh_tb_top
//
// Every memory-order or snoop flush must name a load whose own history at the
// ports explains it. A snoop flush needs an invalidation, another thread's
// store perform or an atomic write on the load's line since its address came
// back. An order flush needs a store address of the same thread that overlaps
// the load and came back no earlier than the load's. Both are necessary
// conditions only, because the ports do not show which of two loads is older.

typedef struct {
  bit live;
  thread_t thread;
  rob_idx_t rob_idx;
  longint unsigned dword;
  byte_mask_t mask;
  bit snooped;
  bit overlapped;
} flush_load_t;

flush_load_t flush_load[Cfg.lq_entries];
thread_t flush_miss_thread[Cfg.sb_entries];
longint unsigned flush_miss_line[Cfg.sb_entries];
longint flush_reasons_checked = 0;

function automatic longint unsigned flush_line_of(longint unsigned dword);
  return dword >> (LineOffsetW - 3);
endfunction

function automatic void flush_snoop(longint unsigned line, bit any_thread, thread_t writer);
  foreach (flush_load[i]) begin
    if (flush_load[i].live && flush_line_of(flush_load[i].dword) == line &&
        (any_thread || flush_load[i].thread != writer))
      flush_load[i].snooped = 1;
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (flush_load[i]) flush_load[i].live = 0;
  end else begin
    // Reasons of this cycle's thread flushes
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid && flush[f].kind == FLUSH_THREAD &&
          flush[f].reason inside {REASON_ORDER, REASON_SNOOP}) begin
        int found;
        found = -1;
        foreach (flush_load[i]) begin
          if (flush_load[i].live && flush_load[i].thread == flush[f].thread &&
              flush_load[i].rob_idx == flush[f].rob_idx)
            found = i;
        end
        flush_reasons_checked++;
        if (found < 0)
          nh_tb_log::error($sformatf("%s flush of thread %0d at ROB %0d names no issued load",
                                     flush[f].reason.name(), flush[f].thread, flush[f].rob_idx));
        else if (flush[f].reason == REASON_SNOOP && !flush_load[found].snooped)
          nh_tb_log::error($sformatf("snoop flush of thread %0d at ROB %0d without a snoop hit",
                                     flush[f].thread, flush[f].rob_idx));
        else if (flush[f].reason == REASON_ORDER && !flush_load[found].overlapped)
          nh_tb_log::error($sformatf(
                           "order flush of thread %0d at ROB %0d without an overlapping store",
                           flush[f].thread, flush[f].rob_idx));
      end
    end

    // Snoop events
    if (inval.valid) flush_snoop(64'(inval.line), 1, '0);
    if (atomic_wr.valid) flush_snoop(64'(atomic_wr.line), 1, '0);
    if (st_req.valid && st_rsp.status == CACHE_HIT)
      flush_snoop(64'(st_req.paddr) >> LineOffsetW, 0, st_req.thread);
    if (st_req.valid && st_rsp.status == CACHE_MISS) begin
      flush_miss_thread[st_req.slot] = st_req.thread;
      flush_miss_line[st_req.slot] = 64'(st_req.paddr) >> LineOffsetW;
    end
    if (st_done.valid)
      flush_snoop(flush_miss_line[st_done.slot], 0, flush_miss_thread[st_done.slot]);

    // Store addresses against the loads already back
    if (addr_result[NumAddrPorts-1].valid && !addr_result[NumAddrPorts-1].exc) begin
      nh_addr_result_t store;
      byte_mask_t store_mask;
      store = addr_result[NumAddrPorts-1];
      store_mask = nh_byte_mask(store.size, store.paddr[2:0]);
      foreach (flush_load[i]) begin
        if (flush_load[i].live && flush_load[i].thread == store.thread &&
            flush_load[i].dword == 64'(store.paddr) >> 3 && |(flush_load[i].mask & store_mask))
          flush_load[i].overlapped = 1;
      end
    end

    // Load addresses. A load sent again keeps its marks.
    for (int k = 0; k < NumLoadPipes; k++) begin
      if (addr_result[k].valid && !addr_result[k].exc) begin
        int i;
        i = int'(addr_result[k].lq_idx);
        if (!(flush_load[i].live && flush_load[i].thread == addr_result[k].thread &&
              flush_load[i].rob_idx == addr_result[k].rob_idx)) begin
          foreach (flush_load[j]) begin
            if (flush_load[j].thread == addr_result[k].thread &&
                flush_load[j].rob_idx == addr_result[k].rob_idx)
              flush_load[j].live = 0;
          end
          flush_load[i].live = 1;
          flush_load[i].thread = addr_result[k].thread;
          flush_load[i].rob_idx = addr_result[k].rob_idx;
          flush_load[i].snooped = 0;
          flush_load[i].overlapped = 0;
        end
        flush_load[i].dword = 64'(addr_result[k].paddr) >> 3;
        flush_load[i].mask  = nh_byte_mask(addr_result[k].size, addr_result[k].paddr[2:0]);
      end
    end

    // Loads leave at commit and at a thread flush
    for (int s = 0; s < CommitWidth; s++) begin
      if (commit[s].valid && commit[s].is_load) flush_load[commit[s].lq_idx].live = 0;
    end
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid && flush[f].kind == FLUSH_THREAD) begin
        foreach (flush_load[i]) if (flush_load[i].thread == flush[f].thread) flush_load[i].live = 0;
      end
    end
  end
end
