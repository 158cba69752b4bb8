// L1 data cache model with an invalidating second core
module nh_tb_cache
  import nh_pkg::*;
  import nh_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  nh_ld_req_t  ld_req_i [NumLoadPipes],
    output nh_ld_rsp_t  ld_rsp_o [NumLoadPipes],
    output nh_ld_fill_t ld_fill_o,

    input  nh_st_req_t  st_req_i,
    output nh_st_rsp_t  st_rsp_o,
    output nh_st_done_t st_done_o,

    output nh_inval_t inval_o,

    output int outstanding_o
);

  typedef struct {
    lq_idx_t lq_idx;
    int thread;
    longint unsigned addr;
    longint unsigned ready;
  } load_miss_t;

  typedef struct {
    int thread;
    sb_idx_t slot;
    longint unsigned addr;
    byte unsigned mask;
    longint unsigned data;
    longint unsigned ready;
  } store_miss_t;

  load_miss_t load_misses[$];
  store_miss_t store_misses[$];
  cache_status_e st_status;
  cache_status_e st_status_now;
  int store_count;
  bit other_pending;
  longint unsigned other_addr;
  longint unsigned other_data;
  longint unsigned cycle;

  // Directed stimulus, set by the tests. A steered load misses when its doubleword is in the
  // set, with its own latency if one is given, and a steered store misses when its doubleword
  // and byte mask are listed. Everything else steered hits. Queued writes of another core go
  // out one per cycle ahead of random ones.
  bit steer_loads = 0;
  bit steer_stores = 0;
  bit load_miss_set[longint unsigned];
  int load_miss_latency[longint unsigned];
  byte unsigned store_miss_mask[longint unsigned];
  longint unsigned other_queue_addr[$];
  longint unsigned other_queue_data[$];

  // Per-thread time of the last performed store, and the other core's writes
  longint unsigned last_perform_cycle[MaxThreads];
  longint unsigned other_writes;

  function automatic bit load_miss_pending(lq_idx_t lq_idx);
    foreach (load_misses[m]) if (load_misses[m].lq_idx == lq_idx) return 1;
    return 0;
  endfunction

  function automatic longint unsigned load_miss_addr(lq_idx_t lq_idx);
    foreach (load_misses[m]) if (load_misses[m].lq_idx == lq_idx) return load_misses[m].addr;
    return '1;
  endfunction

  function automatic int load_misses_of(int thread);
    int count;
    count = 0;
    foreach (load_misses[m]) if (load_misses[m].thread == thread) count++;
    return count;
  endfunction

  // A miss of this doubleword may return at the next edge
  function automatic bit load_fill_due(longint unsigned addr);
    foreach (load_misses[m])
    if ((load_misses[m].addr & ~64'd7) == (addr & ~64'd7) && load_misses[m].ready <= cycle)
      return 1;
    return 0;
  endfunction

  function automatic bit store_miss_pending(longint unsigned addr);
    foreach (store_misses[m]) if (store_misses[m].addr == (addr & ~64'd7)) return 1;
    return 0;
  endfunction

  function automatic void other_write(longint unsigned addr, longint unsigned data);
    other_queue_addr.push_back(addr & ~64'd7);
    other_queue_data.push_back(data);
  endfunction

  function automatic int percent();
    return int'($urandom % 100);
  endfunction

  function automatic cache_status_e draw_store_status();
    if (percent() < nh_tb_knobs::st_retry_pct) return CACHE_RETRY;
    if (nh_tb_knobs::st_miss_every > 0) begin
      return (store_count % nh_tb_knobs::st_miss_every) == nh_tb_knobs::st_miss_every - 1 ?
          CACHE_MISS : CACHE_HIT;
    end
    if (percent() < nh_tb_knobs::st_miss_pct) return CACHE_MISS;
    return CACHE_HIT;
  endfunction

  function automatic void perform_store(int thread, longint unsigned addr, byte unsigned mask,
                                        longint unsigned data);
    nh_tb_mem::write_masked(addr, mask, data);
    nh_tb_resv::write_seen(thread, addr);
    nh_tb_log::store(thread, addr, mask, data, 0);
    if (thread >= 0 && thread < MaxThreads) last_perform_cycle[thread] = nh_tb_log::cycle;
  endfunction

  // A steered store is answered from its address in the request cycle
  always_comb begin
    st_status_now = st_status;
    if (steer_stores && st_req_i.valid)
      st_status_now = store_miss_mask.exists(64'(st_req_i.paddr) & ~64'd7) &&
          store_miss_mask[64'(st_req_i.paddr)&~64'd7] == st_req_i.mask ? CACHE_MISS : CACHE_HIT;
  end

  assign st_rsp_o.status = st_status_now;
  assign outstanding_o   = load_misses.size() + store_misses.size();

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_misses.delete();
      store_misses.delete();
      for (int p = 0; p < NumLoadPipes; p++) ld_rsp_o[p] <= '0;
      ld_fill_o <= '0;
      st_done_o <= '0;
      inval_o <= '0;
      st_status <= CACHE_HIT;
      store_count <= 0;
      other_pending <= 0;
      other_queue_addr.delete();
      other_queue_data.delete();
      other_writes = 0;
      for (int t = 0; t < MaxThreads; t++) last_perform_cycle[t] = 0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // Load port: read memory in the request cycle
      for (int p = 0; p < NumLoadPipes; p++) begin
        nh_ld_rsp_t rsp;
        rsp = '0;
        if (ld_req_i[p].valid) begin
          longint unsigned addr;
          addr = 64'(ld_req_i[p].paddr);
          rsp.valid = 1'b1;

          // Requests at an index are held while its old miss is out
          if (load_miss_pending(ld_req_i[p].lq_idx))
            nh_tb_log::error($sformatf(
                             "cache: request at LQ index %0d while its earlier miss is outstanding",
                             ld_req_i[p].lq_idx
                             ));

          if (steer_loads) begin
            longint unsigned dword;
            dword = addr & ~64'd7;
            if (load_miss_set.exists(dword)) begin
              load_miss_t miss;
              rsp.status = CACHE_MISS;
              miss.lq_idx = ld_req_i[p].lq_idx;
              miss.thread = int'(ld_req_i[p].thread);
              miss.addr = addr;
              miss.ready = cycle + longint'(load_miss_latency.exists(dword) ?
                  load_miss_latency[dword] : nh_tb_knobs::miss_lat_min);
              load_misses.push_back(miss);
            end else begin
              rsp.status = CACHE_HIT;
              rsp.data   = nh_tb_mem::read64(dword);
            end
          end else if (percent() < nh_tb_knobs::ld_retry_pct) begin
            rsp.status = CACHE_RETRY;
          end else if (percent() < nh_tb_knobs::ld_miss_pct) begin
            load_miss_t miss;
            rsp.status = CACHE_MISS;
            foreach (load_misses[m]) begin
              if (load_misses[m].lq_idx == ld_req_i[p].lq_idx)
                nh_tb_log::error(
                    $sformatf("cache: second miss for LQ index %0d outstanding", ld_req_i[p].lq_idx
                    ));
            end
            miss.lq_idx = ld_req_i[p].lq_idx;
            miss.thread = int'(ld_req_i[p].thread);
            miss.addr = addr;
            miss.ready = cycle +
                longint'($urandom_range(nh_tb_knobs::miss_lat_min, nh_tb_knobs::miss_lat_max));
            load_misses.push_back(miss);
          end else begin
            rsp.status = CACHE_HIT;
            rsp.data   = nh_tb_mem::read64(addr & ~64'd7);
          end
        end
        ld_rsp_o[p] <= rsp;
      end

      // The other core's write lands after the loads of its invalidation cycle
      if (other_pending) begin
        nh_tb_mem::write_masked(other_addr, 8'hFF, other_data);
        nh_tb_resv::write_seen(-1, other_addr);
        nh_tb_log::store(-1, other_addr, 8'hFF, other_data, 0);
        other_pending <= 0;
      end

      // Store port
      if (st_req_i.valid) begin
        longint unsigned addr;
        addr = 64'(st_req_i.paddr) & ~64'd7;
        if (st_status_now != CACHE_RETRY) store_count <= store_count + 1;
        if (st_status_now == CACHE_HIT) begin
          perform_store(int'(st_req_i.thread), addr, st_req_i.mask, st_req_i.data);
        end else if (st_status_now == CACHE_MISS) begin
          store_miss_t miss;
          foreach (store_misses[m]) begin
            if (store_misses[m].slot == st_req_i.slot)
              nh_tb_log::error($sformatf("cache: second store miss for SB slot %0d", st_req_i.slot
                               ));
          end
          miss.thread = int'(st_req_i.thread);
          miss.slot   = st_req_i.slot;
          miss.addr   = addr;
          miss.mask   = st_req_i.mask;
          miss.data   = st_req_i.data;
          miss.ready  = cycle + longint'(nh_tb_knobs::st_miss_lat);
          store_misses.push_back(miss);
        end
      end
      st_status <= draw_store_status();

      // Store miss done, performed in its done cycle
      st_done_o <= '0;
      foreach (store_misses[m]) begin
        if (store_misses[m].ready <= cycle) begin
          st_done_o.valid <= 1'b1;
          st_done_o.slot  <= store_misses[m].slot;
          perform_store(store_misses[m].thread, store_misses[m].addr, store_misses[m].mask,
                        store_misses[m].data);
          store_misses.delete(m);
          break;
        end
      end

      // Load miss data, read in the cycle before its return
      ld_fill_o <= '0;
      begin
        int ready[$];
        int pick;
        ready.delete();
        foreach (load_misses[m]) if (load_misses[m].ready <= cycle) ready.push_back(m);
        if (ready.size() > 0) begin
          pick = nh_tb_knobs::fill_any_order ? ready[$urandom%ready.size()] : ready[0];
          ld_fill_o.valid  <= 1'b1;
          ld_fill_o.lq_idx <= load_misses[pick].lq_idx;
          ld_fill_o.data   <= nh_tb_mem::read64(load_misses[pick].addr & ~64'd7);
          load_misses.delete(pick);
        end
      end

      // Another core: a write with its invalidation, or an invalidation alone
      inval_o <= '0;
      if (other_queue_addr.size() > 0) begin
        other_addr = other_queue_addr.pop_front();
        other_data = other_queue_data.pop_front();
        other_pending <= 1;
        other_writes++;
        inval_o.valid <= 1'b1;
        inval_o.line  <= line_t'(other_addr >> LineOffsetW);
      end else if (int'($urandom % 1000) < nh_tb_knobs::other_write_rate) begin
        other_addr = SharedBase + 64'(($urandom % 32) * 8);
        other_data = {$urandom, $urandom};
        other_pending <= 1;
        inval_o.valid <= 1'b1;
        inval_o.line  <= line_t'(other_addr >> LineOffsetW);
      end else if (int'($urandom % 1000) < nh_tb_knobs::inval_rate) begin
        inval_o.valid <= 1'b1;
        if ($urandom % 2 == 0)
          inval_o.line <= line_t'((SharedBase + 64'($urandom % 4096)) >> LineOffsetW);
        else inval_o.line <= line_t'((DataBase + 64'($urandom % (4 * 4096))) >> LineOffsetW);
      end
    end
  end

endmodule
