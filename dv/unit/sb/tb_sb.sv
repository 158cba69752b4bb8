// Store buffer unit testbench with a program-order reference model
module tb_sb;
  import nh_pkg::*;

  parameter bit Proof = 1'b0;
  parameter int unsigned Cycles = 20000;

  localparam nh_cfg_t Cfg = Proof ? NhCfgProof : NhCfgFull;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned Slots = Cfg.sb_entries;
  localparam int unsigned PoolDwords = 3;
  localparam int unsigned DrainCycles = 4000;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk = !clk;

  nh_live_t live;
  logic [Threads-1:0] restart;
  logic [Threads-1:0] release_req;
  nh_sb_enq_t sb_enq;
  nh_commit_t [CommitWidth-1:0] commit;
  nh_flush_t [NumFlushes-1:0] flush;
  nh_atomic_wr_t atomic_wr;
  logic [Threads-1:0] can_accept;
  logic [Threads-1:0] drained;
  logic [Threads-1:0] empty;
  nh_fwd_req_t [NumLoadPipes-1:0] fwd_req;
  nh_fwd_rsp_t [NumLoadPipes-1:0] fwd_rsp;
  nh_st_req_t st_req;
  nh_st_rsp_t st_rsp;
  nh_st_done_t st_done;
  nh_sb_perform_t perform;

  nh_sb #(
      .Cfg(Cfg)
  ) u_sb (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .live_i      (live),
      .restart_i   (restart),
      .release_i   (release_req),
      .sb_enq_i    (sb_enq),
      .commit_i    (commit),
      .flush_i     (flush),
      .atomic_wr_i (atomic_wr),
      .can_accept_o(can_accept),
      .drained_o   (drained),
      .empty_o     (empty),
      .fwd_req_i   (fwd_req),
      .fwd_rsp_o   (fwd_rsp),
      .st_req_o    (st_req),
      .st_rsp_i    (st_rsp),
      .st_done_i   (st_done),
      .perform_o   (perform)
  );

  // Reference state: every committed store in program order per thread
  typedef struct {
    int thread;
    longint unsigned dword;
    byte_mask_t mask;
    xdata_t data;
    bit region;
    bit retain;
    longint commit_cycle;
    longint perform_cycle;
    bit by_done;
    bit sent_miss;
    bit reported;
  } store_t;

  store_t stores[$];
  int thread_stores[Threads][$];
  bit flag[Threads];
  drain_e applied[Threads];
  int slot_store[Slots];
  byte unsigned memory[longint unsigned][8];

  typedef struct {
    int id;
    int slot;
    longint due;
  } miss_t;
  miss_t misses[$];

  typedef struct {
    bit valid;
    int thread;
    longint unsigned dword;
    byte_mask_t mask;
    longint cycle;
  } fwd_check_t;
  fwd_check_t pending_fwd[NumLoadPipes];

  // Store port round robin
  int open_index[Threads];
  int passed_sends[Threads];
  int idle_cycles[Threads];
  longint last_done;
  int port_checks;

  longint cycle;
  int errors;
  int checks;
  bit stop_commits;
  longint stall_cycles;

  // Atomics per thread: chosen once the thread has drained, then the cache
  // write of an AMO or a successful SC, then the commit. Nothing else of the
  // thread commits in between, because the atomic is its oldest uop.
  typedef enum int {
    ATOMIC_IDLE,
    ATOMIC_CHOSEN,
    ATOMIC_DONE
  } atomic_phase_e;
  atomic_phase_e atomic_phase[Threads];
  op_e atomic_op[Threads];
  bit atomic_writes[Threads];
  longint atomic_due[Threads];
  longint last_write[Threads];
  bit write_kept[Threads];
  longint last_store[Threads];
  int atomic_commit_thread;
  int atomic_count;
  int stale_checks;
  int stale_write_checks;

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic longint unsigned thread_dword(int thread, int index);
    return longint'(64'h1000 + thread * 16 + index);
  endfunction

  function automatic bit overlaps(longint unsigned dword_a, byte_mask_t mask_a,
                                  longint unsigned dword_b, byte_mask_t mask_b);
    return dword_a == dword_b && (mask_a & mask_b) != 0;
  endfunction

  function automatic bit performed_before(int id, longint when);
    return stores[id].perform_cycle >= 0 && stores[id].perform_cycle < when;
  endfunction

  // The request of this cycle was chosen in the last one, which already saw
  // the answer of its own request but not a done of that cycle.
  function automatic bit cleared_for_send(int id);
    return stores[id].perform_cycle >= 0 &&
        stores[id].perform_cycle < cycle - (stores[id].by_done ? 1 : 0);
  endfunction

  function automatic byte_mask_t random_mask();
    int size;
    int offset;
    size   = $urandom_range(3);
    offset = $urandom_range(7) & ~((1 << size) - 1);
    return byte_mask_t'(((1 << (1 << size)) - 1) << offset);
  endfunction

  // Program-order rules for a store being sent in this cycle
  function automatic void check_send(int id);
    int thread;
    thread = stores[id].thread;
    checks++;
    foreach (thread_stores[thread][k]) begin
      int older;
      older = thread_stores[thread][k];
      if (older == id) break;
      if (!performed_before(older, cycle)) begin
        if (!stores[id].region) fail($sformatf("sync store %0d sent before older %0d", id, older));
        else if (!stores[older].region)
          fail($sformatf("region store %0d passed older sync store %0d", id, older));
        else if (overlaps(
                stores[id].dword, stores[id].mask, stores[older].dword, stores[older].mask
            ))
          fail($sformatf("store %0d passed overlapping store %0d", id, older));
      end
    end
  endfunction

  // Oldest store of a thread that must be on the port by now, or -1. A store
  // committed in cycle C can go from C+2, one unblocked by a hit in H from
  // H+1, and one unblocked by a done in D from D+2.
  function automatic int eligible_store(int thread);
    while (open_index[thread] < thread_stores[thread].size()) begin
      if (!cleared_for_send(thread_stores[thread][open_index[thread]])) break;
      open_index[thread]++;
    end
    for (int k = open_index[thread]; k < thread_stores[thread].size(); k++) begin
      int id;
      bit blocked;
      id = thread_stores[thread][k];
      if (stores[id].commit_cycle >= cycle - 1) return -1;
      if (stores[id].perform_cycle >= 0 || stores[id].sent_miss) continue;
      blocked = 1'b0;
      for (int j = open_index[thread]; j < k; j++) begin
        int older;
        older = thread_stores[thread][j];
        if (cleared_for_send(older)) continue;
        if (!stores[id].region || !stores[older].region || overlaps(
                stores[id].dword, stores[id].mask, stores[older].dword, stores[older].mask
            ))
          blocked = 1'b1;
      end
      if (!blocked) return id;
    end
    return -1;
  endfunction

  // Names the older store that a waiting region store has passed, if any
  function automatic string passed_note(int id);
    int thread;
    thread = stores[id].thread;
    for (int k = open_index[thread]; k < thread_stores[thread].size(); k++) begin
      int older;
      older = thread_stores[thread][k];
      if (older == id) break;
      if (!cleared_for_send(older))
        return $sformatf(", a region store behind unperformed older store %0d", older);
    end
    return "";
  endfunction

  // Round robin over threads with a store to send. A thread waits for at most
  // one send of every other thread, and the port idles only while a done
  // report is held, which needs a done in the cycle before.
  function automatic void check_port_turns();
    for (int t = 0; t < Threads; t++) begin
      int id;
      id = eligible_store(t);
      if (id < 0 || (st_req.valid && int'(st_req.thread) == t)) begin
        passed_sends[t] = 0;
        idle_cycles[t]  = 0;
        continue;
      end
      port_checks++;
      if (st_req.valid) passed_sends[t]++;
      else if (cycle - last_done > 1) idle_cycles[t]++;
      if (passed_sends[t] >= Threads || idle_cycles[t] > 0) begin
        string note;
        note = passed_note(id);
        if (idle_cycles[t] > 0) begin
          fail($sformatf("store port idle with store %0d of thread %0d ready%s", id, t, note));
        end else begin
          fail($sformatf(
               "thread %0d passed over by %0d sends with store %0d ready%s",
               t,
               passed_sends[t],
               id,
               note
               ));
        end
        passed_sends[t] = 0;
        idle_cycles[t]  = 0;
      end
    end
  endfunction

  function automatic void write_memory(int id);
    for (int b = 0; b < 8; b++) begin
      if (stores[id].mask[b]) memory[stores[id].dword][b] = stores[id].data[8*b+:8];
    end
  endfunction

  // A store committed before an atomic write of its thread in or before the
  // search cycle has been overwritten in the cache and must not forward
  function automatic bit stale_at(int id, longint when);
    longint written;
    written = last_write[stores[id].thread];
    return written >= 0 && written <= when && stores[id].commit_cycle < written;
  endfunction

  // Forwarding expectations for a search made in cycle when
  function automatic void check_forward(fwd_check_t request, nh_fwd_rsp_t response);
    int latest[8];
    int youngest;
    bit any_unperformed;
    bit stale_found;
    bit stale_retained;
    for (int b = 0; b < 8; b++) latest[b] = -1;
    youngest = -1;
    any_unperformed = 1'b0;
    stale_found = 1'b0;
    stale_retained = 1'b0;
    foreach (thread_stores[request.thread][k]) begin
      int id;
      id = thread_stores[request.thread][k];
      if (stores[id].commit_cycle >= request.cycle) break;
      if (!overlaps(stores[id].dword, stores[id].mask, request.dword, request.mask)) continue;
      if (stale_at(id, request.cycle)) begin
        stale_found = 1'b1;
        if (stores[id].retain && write_kept[request.thread] &&
            request.cycle <= last_write[request.thread] + 1)
          stale_retained = 1'b1;
        continue;
      end
      youngest = id;
      if (!performed_before(id, request.cycle)) any_unperformed = 1'b1;
      for (int b = 0; b < 8; b++) if (stores[id].mask[b]) latest[b] = id;
    end
    checks++;
    if (stale_retained) stale_checks++;
    if (stale_retained && request.cycle == last_write[request.thread]) stale_write_checks++;

    if (response.overlap && youngest < 0) begin
      if (stale_found) fail("forward from a store older than its thread's atomic write");
      else fail("overlap reported with no overlapping store");
    end
    if (any_unperformed && !response.overlap) fail("unperformed overlapping store not found");
    if (any_unperformed && response.performed) fail("performed reported with a store pending");
    if (response.full) begin
      for (int b = 0; b < 8; b++) begin
        if (request.mask[b]) begin
          if (latest[b] < 0) fail("full forward with no store to a byte");
          else if (response.data[8*b+:8] != stores[latest[b]].data[8*b+:8])
            fail($sformatf("forward byte %0d from the wrong store", b));
        end
      end
    end
    // The youngest store is surely present while it has not performed
    if (youngest >= 0 && !performed_before(
            youngest, request.cycle
        ) && (stores[youngest].mask & request.mask) == request.mask && !response.full) begin
      fail("youngest covering store not forwarded");
    end
  endfunction

  // Region flag and drain policy, as the commit stream defines them
  task automatic commit_cycle();
    int thread;
    bit serial;
    bit store;
    int marker;
    int slot_count;
    nh_commit_t slot;

    commit = '0;
    sb_enq = '0;
    flush = '0;
    restart = '0;
    slot_count = 0;

    // An atomic commits ahead of the other uops of the cycle
    if (atomic_commit_thread >= 0) begin
      slot = '0;
      slot.valid = 1'b1;
      slot.thread = thread_t'(atomic_commit_thread);
      slot.op = atomic_op[atomic_commit_thread];
      commit[slot_count++] = slot;
      flag[atomic_commit_thread] = 1'b0;
    end
    if (stop_commits) return;

    thread = $urandom_range(Threads - 1);
    if (atomic_phase[thread] != ATOMIC_IDLE) return;
    serial = thread == atomic_commit_thread;

    // Fence first, only with every store of the thread performed
    if (!serial && $urandom_range(99) < 10 && drained[thread]) begin
      slot = '0;
      slot.valid = 1'b1;
      slot.thread = thread_t'(thread);
      slot.op = OP_FENCE;
      commit[slot_count++] = slot;
      serial = 1'b1;
    end

    store = $urandom_range(99) < 70;
    if (store && !can_accept[thread]) begin
      store = 1'b0;
      stall_cycles++;
    end
    if (store) begin
      store_t entry;
      int id;
      id = stores.size();
      entry.thread = thread;
      entry.dword = thread_dword(thread, $urandom_range(PoolDwords - 1));
      entry.mask = random_mask();
      entry.data = {16'(id), 16'($urandom), 32'($urandom)};
      entry.region = flag[thread] && !serial && applied[thread] != DRAIN_STRICT;
      entry.retain = entry.region && applied[thread] == DRAIN_REGION_RETAIN;
      entry.commit_cycle = cycle;
      entry.perform_cycle = -1;
      entry.by_done = 1'b0;
      entry.sent_miss = 1'b0;
      entry.reported = 1'b0;
      stores.push_back(entry);
      thread_stores[thread].push_back(id);
      last_store[thread] = cycle;
      sb_enq.valid = 1'b1;
      sb_enq.thread = thread_t'(thread);
      sb_enq.paddr = paddr_t'({entry.dword, 3'b000} | 64'($urandom_range(7)));
      sb_enq.mask = entry.mask;
      sb_enq.data = entry.data;
      slot = '0;
      slot.valid = 1'b1;
      slot.thread = thread_t'(thread);
      slot.op = OP_STORE;
      slot.is_store = 1'b1;
      commit[slot_count++] = slot;
    end

    // A marker is the last slot of its cycle
    marker = $urandom_range(99);
    if (marker < 12) begin
      slot = '0;
      slot.valid = 1'b1;
      slot.thread = thread_t'(thread);
      slot.op = OP_MARKER;
      slot.marker_begin = marker < 6;
      commit[slot_count++] = slot;
      if (store && marker >= 6) stores[stores.size()-1].retain = 1'b0;
    end

    // Flag and policy after this cycle
    if (serial) flag[thread] = 1'b0;
    if (marker < 6) flag[thread] = 1'b1;
    else if (marker < 12) flag[thread] = 1'b0;

    // A trap on another thread, once its stores have performed
    if ($urandom_range(999) < 3) begin
      int other;
      other = $urandom_range(Threads - 1);
      if (other != thread && drained[other] && atomic_phase[other] == ATOMIC_IDLE) begin
        flush[0].valid = 1'b1;
        flush[0].thread = thread_t'(other);
        flush[0].kind = FLUSH_THREAD;
        flush[0].reason = REASON_EXCEPTION;
        flag[other] = 1'b0;
      end
    end
  endtask

  // Atomic steps of this cycle: at most one cache write and one commit
  task automatic atomic_cycle();
    bit written;
    atomic_wr = '0;
    atomic_commit_thread = -1;
    written = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      case (atomic_phase[t])
        ATOMIC_IDLE: begin
          // Mostly while the thread still holds performed entries
          if (!stop_commits && drained[t] && $urandom_range(999) < (empty[t] ? 2 : 60)) begin
            int draw;
            draw = $urandom_range(99);
            atomic_op[t] = draw < 60 ? OP_AMO : draw < 90 ? OP_SC : OP_LR;
            atomic_writes[t] = atomic_op[t] == OP_AMO || (atomic_op[t] == OP_SC && draw < 82);
            atomic_due[t] = cycle + longint'($urandom_range(4, 1));
            atomic_phase[t] = ATOMIC_CHOSEN;
          end
        end
        ATOMIC_CHOSEN: begin
          if (cycle >= atomic_due[t] && !(atomic_writes[t] && written)) begin
            if (atomic_writes[t]) begin
              atomic_wr.valid = 1'b1;
              atomic_wr.thread = thread_t'(t);
              atomic_wr.line = line_t'(thread_dword(t, 0) >> 3);
              written = 1'b1;
              last_write[t] = cycle;
              write_kept[t] = !empty[t];
              atomic_count++;
            end
            atomic_due[t]   = cycle + longint'($urandom_range(3, 1));
            atomic_phase[t] = ATOMIC_DONE;
          end
        end
        default: begin
          if (cycle >= atomic_due[t] && atomic_commit_thread < 0) begin
            atomic_commit_thread = t;
            atomic_phase[t] = ATOMIC_IDLE;
          end
        end
      endcase
    end
  endtask

  // Policy latch, applied after the flag update of the same cycle
  task automatic update_policy(bit [Threads-1:0] old_flag, bit [Threads-1:0] region_end);
    for (int t = 0; t < Threads; t++) begin
      if (!old_flag[t] || region_end[t]) applied[t] = live.drain[t];
    end
  endtask

  initial begin
    bit [Threads-1:0] old_flag;
    bit [Threads-1:0] region_end;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    stall_cycles = 0;
    stop_commits = 1'b0;
    live = '0;
    live.smt_mode = Threads == 4 ? SMT4 : SMT2;
    for (int t = 0; t < Threads; t++) begin
      live.active[t] = 1'b1;
      live.cap_sb[t] = cap_t'($urandom_range(Slots, 1));
      live.drain[t] = drain_e'($urandom_range(2));
      flag[t] = 1'b0;
      applied[t] = DRAIN_STRICT;
      atomic_phase[t] = ATOMIC_IDLE;
      last_write[t] = -1;
      write_kept[t] = 1'b0;
      last_store[t] = -1;
    end
    for (int s = 0; s < Slots; s++) slot_store[s] = -1;
    for (int t = 0; t < Threads; t++) begin
      open_index[t]   = 0;
      passed_sends[t] = 0;
      idle_cycles[t]  = 0;
    end
    last_done = -10;
    port_checks = 0;
    restart = '0;
    release_req = '0;
    sb_enq = '0;
    commit = '0;
    flush = '0;
    atomic_wr = '0;
    atomic_commit_thread = -1;
    atomic_count = 0;
    stale_checks = 0;
    stale_write_checks = 0;
    fwd_req = '0;
    st_rsp = '0;
    st_done = '0;
    pending_fwd[0].valid = 1'b0;
    pending_fwd[1].valid = 1'b0;

    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    while (cycle < Cycles + DrainCycles) begin
      @(negedge clk);
      cycle++;
      if (cycle == Cycles) stop_commits = 1'b1;

      // Registered answers from the previous cycle
      for (int p = 0; p < NumLoadPipes; p++) begin
        if (pending_fwd[p].valid) check_forward(pending_fwd[p], fwd_rsp[p]);
        pending_fwd[p].valid = 1'b0;
      end
      if (perform.valid) begin
        int id;
        id = slot_store[perform.slot];
        if (id < 0) fail("perform for an unknown slot");
        else begin
          if (stores[id].perform_cycle < 0) fail($sformatf("store %0d reported early", id));
          if (stores[id].reported) fail($sformatf("store %0d reported twice", id));
          if (int'(perform.thread) != stores[id].thread) fail("perform with the wrong thread");
          if (perform.line != line_t'(stores[id].dword >> 3)) fail("perform with the wrong line");
          stores[id].reported = 1'b1;
        end
      end
      for (int t = 0; t < Threads; t++) begin
        // Every entry older than an atomic write has left two cycles later
        if (last_write[t] >= 0 && cycle == last_write[t] + 2 && last_store[t] < last_write[t] &&
            !empty[t]) begin
          fail($sformatf("thread %0d keeps entries two cycles after its atomic write", t));
        end
        if (drained[t]) begin
          foreach (thread_stores[t][k]) begin
            int id;
            id = thread_stores[t][k];
            if (stores[id].commit_cycle < cycle && !performed_before(id, cycle))
              fail($sformatf("thread %0d drained with store %0d pending", t, id));
          end
        end
      end

      // Policy changes and releases now and then
      if ($urandom_range(999) < 5) begin
        int t;
        t = $urandom_range(Threads - 1);
        live.drain[t] = drain_e'($urandom_range(2));
      end
      release_req = '0;
      if ($urandom_range(999) < 5) release_req[$urandom_range(Threads-1)] = 1'b1;
      if (stop_commits) release_req = '1;

      // Miss completions, at most one per cycle
      st_done = '0;
      foreach (misses[k]) begin
        if (misses[k].due <= cycle) begin
          st_done.valid = 1'b1;
          st_done.slot = sb_idx_t'(misses[k].slot);
          last_done = cycle;
          stores[misses[k].id].perform_cycle = cycle;
          stores[misses[k].id].by_done = 1'b1;
          write_memory(misses[k].id);
          misses.delete(k);
          break;
        end
      end

      // Commit stream
      old_flag = '0;
      for (int t = 0; t < Threads; t++) old_flag[t] = flag[t];
      atomic_cycle();
      commit_cycle();
      region_end = '0;
      for (int t = 0; t < Threads; t++) begin
        for (int c = 0; c < CommitWidth; c++) begin
          if (commit[c].valid && int'(commit[c].thread) == t &&
              (commit[c].op inside {OP_FENCE, OP_AMO, OP_LR, OP_SC} ||
               (commit[c].op == OP_MARKER && !commit[c].marker_begin)))
            region_end[t] = 1'b1;
        end
        if (flush[0].valid && int'(flush[0].thread) == t) region_end[t] = 1'b1;
      end
      update_policy(old_flag, region_end);

      // Forwarding searches
      for (int p = 0; p < NumLoadPipes; p++) begin
        int aimed;
        aimed = -1;
        for (int t = 0; t < Threads; t++) begin
          if (last_write[t] >= 0 && cycle <= last_write[t] + 1 && thread_stores[t].size() > 0)
            aimed = t;
        end
        fwd_req[p] = '0;
        if (aimed >= 0 && (p == 0 || $urandom_range(99) < 80)) begin
          // Around an atomic write, load from one of its thread's recent
          // stores, a retained one if there is any
          int recent;
          int id;
          recent = thread_stores[aimed].size() < Slots ? thread_stores[aimed].size() : Slots;
          id = thread_stores[aimed][thread_stores[aimed].size()-1-$urandom_range(recent-1)];
          for (int k = 0; k < recent; k++) begin
            int other;
            other = thread_stores[aimed][thread_stores[aimed].size()-1-k];
            if (stores[other].retain && $urandom_range(1)) id = other;
          end
          fwd_req[p].valid = 1'b1;
          fwd_req[p].thread = thread_t'(aimed);
          fwd_req[p].mask = stores[id].mask;
          fwd_req[p].paddr = paddr_t'({stores[id].dword, 3'b000});
          pending_fwd[p].valid = 1'b1;
          pending_fwd[p].thread = aimed;
          pending_fwd[p].dword = stores[id].dword;
          pending_fwd[p].mask = fwd_req[p].mask;
          pending_fwd[p].cycle = cycle;
        end else if ($urandom_range(99) < 60) begin
          int t;
          t = $urandom_range(Threads - 1);
          fwd_req[p].valid = 1'b1;
          fwd_req[p].thread = thread_t'(t);
          fwd_req[p].mask = random_mask();
          fwd_req[p].paddr = paddr_t'({thread_dword(t, $urandom_range(PoolDwords - 1)), 3'b000});
          pending_fwd[p].valid = 1'b1;
          pending_fwd[p].thread = t;
          pending_fwd[p].dword = longint'(fwd_req[p].paddr >> 3);
          pending_fwd[p].mask = fwd_req[p].mask;
          pending_fwd[p].cycle = cycle;
        end
      end

      // Store port, answered in the same cycle
      #1;
      check_port_turns();
      st_rsp = '0;
      if (st_req.valid) begin
        int id;
        int draw;
        id = int'(st_req.data[63:48]);
        if (id >= stores.size()) begin
          fail("store request with unknown data");
        end else begin
          if (int'(st_req.thread) != stores[id].thread) fail("request with the wrong thread");
          if (longint'(st_req.paddr >> 3) != stores[id].dword || st_req.paddr[2:0] != 0)
            fail("request with the wrong address");
          if (st_req.mask != stores[id].mask) fail("request with the wrong mask");
          if (stores[id].perform_cycle >= 0 || stores[id].sent_miss)
            fail($sformatf("store %0d sent twice", id));
          check_send(id);
          slot_store[st_req.slot] = id;
          draw = $urandom_range(99);
          if (draw < 10) begin
            st_rsp.status = CACHE_RETRY;
          end else if (draw < 35) begin
            miss_t miss;
            st_rsp.status = CACHE_MISS;
            stores[id].sent_miss = 1'b1;
            miss.id = id;
            miss.slot = int'(st_req.slot);
            miss.due = cycle + longint'($urandom_range(60, 4));
            misses.push_back(miss);
          end else begin
            st_rsp.status = CACHE_HIT;
            stores[id].perform_cycle = cycle;
            write_memory(id);
          end
        end
      end
    end

    // Every store performed once, reported once, and memory holds the last value
    foreach (stores[id]) begin
      if (stores[id].perform_cycle < 0) fail($sformatf("store %0d never performed", id));
      else if (!stores[id].reported) fail($sformatf("store %0d never reported", id));
    end
    for (int t = 0; t < Threads; t++) begin
      for (int d = 0; d < PoolDwords; d++) begin
        longint unsigned dword;
        dword = thread_dword(t, d);
        for (int b = 0; b < 8; b++) begin
          int last;
          last = -1;
          foreach (thread_stores[t][k]) begin
            if (stores[thread_stores[t][k]].dword == dword && stores[thread_stores[t][k]].mask[b])
              last = thread_stores[t][k];
          end
          if (last >= 0 && memory[dword][b] != stores[last].data[8*b+:8])
            fail($sformatf("memory byte %0d of %0h is stale", b, dword));
        end
      end
      if (!empty[t]) fail($sformatf("thread %0d not empty after release", t));
    end

    $display(
        "tb_sb seed %0d proof %0d: %0d stores, %0d checks, %0d port checks, %0d stall cycles, %0d atomic writes, %0d stale searches (%0d in the write cycle), %0d errors",
        seed, Proof, stores.size(), checks, port_checks, stall_cycles, atomic_count, stale_checks,
        stale_write_checks, errors);
    if (errors != 0 || stores.size() < Cycles / 8 || port_checks == 0 || stale_checks == 0 ||
        stale_write_checks == 0) begin
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
