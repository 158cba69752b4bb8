// Unit testbench of nh_lq and nh_sq against behavioural ROB, scheduler, cache and SB
//
// Every thread runs its own random program of loads, stores, ALU uops and
// branches on a small private address window, so stores overlap loads often.
// Commit is in program order, and each committed load must return the value
// of memory as the older stores of its thread left it. The SB model forwards
// from its own entries. The cache answers hit, miss or retry at random, and
// miss data comes back out of order. Every first search of a load is also
// checked against the SQ answer that our own model of the queue predicts.
//
// The predictor ports are checked in every mode. Stores issue on the store
// port before their address, and the SQ's issued bits must match our own
// copy in every cycle. Each training request must follow a store address by
// two cycles and name that store's pc and a younger overlapping load that has
// searched, no younger than the oldest such load known to have completed.
//
// The fill mode (+MODE=fill) takes whole groups only and holds a slow uop at
// the ROB head while the stores behind it fill the thread's SQ partition
// exactly, so loads search at every position of a full partition, including
// the head. Filler stores between rounds move the head around.
//
// Three directed modes drive the SQ lap cases. In full_late a load searches
// behind an exactly full partition whose youngest store, to the load's
// address, gets its address only after that search. In wrap_load a group of
// stores ends at the last entry of the partition and a load of the same
// address follows in the group. In wrap_branch a branch in such a group takes
// a checkpoint past the wrap and then mispredicts. Every allocated SQ position
// is checked against our own count of the thread's stores.
//
// In retry_storm the cache answers every request with retry for the first
// StormCycles cycles and hit after that. Doubleword loads pile up behind a
// byte store that performs late, and its perform makes them all ready for a
// re-send at once, far more than the two picks a cycle can serve. Every load
// must be sent again within the re-send bound of the specification. The head
// load of each thread, as our ROB model has it, must be sent again and later
// complete within the tighter head load bounds, and the bound of the other
// loads leaves out the cycles in which a priority load (a thread's oldest
// load not yet complete) was picked. Stores
// perform in per-thread slots five cycles apart, so that in SMT4 the head
// loads of several threads retry in step and more than two meet.
//
// In fe_exc a round fills the thread's LQ and SQ partitions exactly behind a
// slow head and then dispatches a load and a store with a front-end
// exception. They take no entry, so their indices name the head entries, and
// nothing of those entries may change. They must see no completion and are
// flushed from the head. In flush_addr the random program also returns the
// addresses of loads and stores that the flush of the same cycle kills, and
// neither queue may report a completion for them.
module nh_lsq_tb
  import nh_pkg::*;
#(
    parameter bit Proof = 1'b0
);

  localparam nh_cfg_t Cfg = Proof ? NhCfgProof : NhCfgFull;
  localparam int Threads = Cfg.threads;
  localparam int Window = 256;
  localparam int MaxCycles = 400000;

  // Re-send bound: a load is ready in the cycle after its pipe outcome, waits
  // at most Entries/2 - 1 cycles for its pick and sends three cycles later
  localparam int StormCycles = 2000;
  localparam int StormPerformDelay = 150;
  localparam int ResendWaitMax = Cfg.lq_entries / NumLoadPipes - 1;
  localparam int ResendGapMax = 4 + ResendWaitMax;
  localparam int HeadHistory = 8;

  // Uop kinds of the test programs
  localparam int KindAlu = 0;
  localparam int KindLoad = 1;
  localparam int KindStore = 2;
  localparam int KindBranch = 3;

  // Latency of the uop that holds the ROB head in the fill mode. The proof
  // size has four ROB entries per thread in SMT2, too few to fill the SQ
  // behind a held head, so there the fill mode only takes groups of stores.
  localparam int SlowLatency = Proof ? 8 : 300;

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit ports
  nh_live_t live;
  logic repartition;
  nh_alloc_t alloc;
  lq_idx_t [GroupWidth-1:0] alloc_lq_idx;
  sq_idx_t [GroupWidth-1:0] alloc_sq_idx;
  cap_t [Threads-1:0] lq_avail;
  cap_t [Threads-1:0] sq_avail;
  logic [Threads-1:0] lq_empty;
  logic [Threads-1:0] sq_empty;
  nh_ren_uop_t [GroupWidth-1:0] disp;
  nh_addr_result_t [NumAddrPorts-1:0] addr;
  nh_ld_req_t ld_req[NumLoadPipes];
  nh_ld_rsp_t ld_rsp[NumLoadPipes];
  nh_ld_fill_t fill;
  nh_fwd_req_t [NumLoadPipes-1:0] fwd_req;
  nh_fwd_rsp_t [NumLoadPipes-1:0] sq_fwd_rsp;
  nh_fwd_rsp_t [NumLoadPipes-1:0] sb_fwd_rsp;
  nh_sb_perform_t sb_perform;
  nh_inval_t inval;
  nh_atomic_wr_t atomic_wr;
  logic [Threads-1:0] rob_ord_valid;
  rob_idx_t [Threads-1:0] rob_ord_idx;
  rob_idx_t [Threads-1:0] rob_head;
  nh_prf_write_t [NumLoadResults-1:0] load_result;
  nh_wakeup_t ld_wakeup;
  nh_ld_outcome_t [NumLoadPipes-1:0] outcome;
  logic [NumLoadPipes-1:0] reserve;
  nh_complete_t [NumLoadResults-1:0] lq_complete;
  nh_complete_t sq_complete;
  logic [Cfg.lq_entries-1:0] redo;
  logic [Cfg.lq_entries-1:0] redo_snoop;
  nh_commit_t [CommitWidth-1:0] commit;
  nh_sb_enq_t sb_enq;
  nh_flush_t [NumFlushes-1:0] flush;
  sq_idx_t [GroupWidth-1:0] alloc_pos;
  nh_issue_t st_issue;
  logic [Cfg.sq_entries-1:0] sq_issued;
  pc_t st_addr_pc;
  nh_mdp_train_t mdp_train;

  nh_lq #(
      .Cfg(Cfg)
  ) u_lq (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .live_i         (live),
      .repartition_i  (repartition),
      .alloc_i        (alloc),
      .alloc_lq_idx_o (alloc_lq_idx),
      .lq_avail_o     (lq_avail),
      .lq_empty_o     (lq_empty),
      .disp_uop_i     (disp),
      .addr_result_i  (addr),
      .ld_req_o       (ld_req),
      .ld_rsp_i       (ld_rsp),
      .ld_fill_i      (fill),
      .fwd_req_o      (fwd_req),
      .sq_fwd_rsp_i   (sq_fwd_rsp),
      .sb_fwd_rsp_i   (sb_fwd_rsp),
      .sb_perform_i   (sb_perform),
      .inval_i        (inval),
      .atomic_wr_i    (atomic_wr),
      .rob_ord_valid_i(rob_ord_valid),
      .rob_ord_idx_i  (rob_ord_idx),
      .rob_head_i     (rob_head),
      .load_result_o  (load_result),
      .ld_wakeup_o    (ld_wakeup),
      .ld_outcome_o   (outcome),
      .ld_reserve_o   (reserve),
      .complete_o     (lq_complete),
      .redo_o         (redo),
      .redo_snoop_o   (redo_snoop),
      .st_addr_pc_i   (st_addr_pc),
      .mdp_train_o    (mdp_train),
      .commit_i       (commit),
      .flush_i        (flush)
  );

  nh_sq #(
      .Cfg(Cfg)
  ) u_sq (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .live_i        (live),
      .repartition_i (repartition),
      .alloc_i       (alloc),
      .alloc_sq_idx_o(alloc_sq_idx),
      .alloc_pos_o   (alloc_pos),
      .sq_avail_o    (sq_avail),
      .sq_empty_o    (sq_empty),
      .disp_uop_i    (disp),
      .st_addr_i     (addr[NumAddrPorts-1]),
      .complete_o    (sq_complete),
      .st_addr_pc_o  (st_addr_pc),
      .st_issue_i    (st_issue),
      .issued_o      (sq_issued),
      .fwd_req_i     (fwd_req),
      .fwd_rsp_o     (sq_fwd_rsp),
      .commit_i      (commit),
      .sb_enq_o      (sb_enq),
      .flush_i       (flush)
  );

  // Pipe events for the end-of-test counts
  logic [NumLoadPipes-1:0] probe_first;
  logic [NumLoadPipes-1:0] probe_event;
  logic [NumLoadPipes-1:0] probe_full;
  logic [NumLoadPipes-1:0] probe_fail;
  logic [NumLoadPipes-1:0] probe_resend;
  logic [NumLoadPipes-1:0] probe_wait;
  lq_idx_t [NumLoadPipes-1:0] probe_s4_idx;
  logic [NumLoadPipes-1:0] probe_wake;

  for (genvar p = 0; p < NumLoadPipes; p++) begin : gen_probe
    assign probe_first[p]  = u_lq.gen_pipe[p].u_pipe.s3_q.first;
    assign probe_event[p]  = u_lq.gen_pipe[p].u_pipe.s4_event_o;
    assign probe_full[p]   = u_lq.gen_pipe[p].u_pipe.forward_full;
    assign probe_fail[p]   = u_lq.gen_pipe[p].u_pipe.forward_fail;
    assign probe_resend[p] = u_lq.gen_pipe[p].u_pipe.s4_resend_o;
    assign probe_wait[p]   = u_lq.gen_pipe[p].u_pipe.s4_wait_store_o;
    assign probe_s4_idx[p] = u_lq.gen_pipe[p].u_pipe.s4_idx_o;
    assign probe_wake[p]   = u_lq.gen_pipe[p].u_pipe.s4_wake_o;
  end

  // Pipe cycle 3 and 4 loads for the failed-forward check at the end of the file
  int n_wait_resend;
  logic [NumLoadPipes-1:0] probe_search;
  lq_idx_t [NumLoadPipes-1:0] probe_search_idx;
  lq_idx_t [NumLoadPipes-1:0] probe_fail_idx;
  thread_t [NumLoadPipes-1:0] probe_fail_thread;

  for (genvar p = 0; p < NumLoadPipes; p++) begin : gen_wait_probe
    assign probe_search[p] = u_lq.gen_pipe[p].u_pipe.s3_search;
    assign probe_search_idx[p] = u_lq.gen_pipe[p].u_pipe.s3_q.idx;
    assign probe_fail_idx[p] = u_lq.gen_pipe[p].u_pipe.s4_q.idx;
    assign probe_fail_thread[p] = u_lq.gen_pipe[p].u_pipe.s4_q.thread;
  end

  // Programs
  typedef struct {
    int kind;
    paddr_t paddr;
    size_e size;
    logic is_unsigned;
    xdata_t data;
    bit mispredict;
    bit exc;
    bit slow;
    bit late;
    bit drain;
    bit fe;
    bit settle;
  } prog_t;

  prog_t prog[Threads][$];

  // Uops in flight, in program order per thread
  typedef struct {
    int pc;
    int kind;
    rob_idx_t rob_idx;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    int ckpt;
    int age_cycle;
    bit dispatched;
    bit issued;
    bit completed;
    bit data_seen;
    xdata_t data;
    int done_at;
    int read_cycle;
    int last_snoop;
    bit line_hit;
    int addr_cycle;
    int search_cycle;
    bit full_late;
    bit wrap_ckpt;
    int port_cycle;
    bit fe;
  } uop_t;

  uop_t rob_q[Threads][$];

  int committed_store_pc;
  int last_store_pc;

  int unsigned seed;
  int threads_used;
  int prog_len;
  int cycle;
  int errors;
  int fetch_pc[Threads];
  int next_rob[Threads];
  int rob_part;
  int rob_base[Threads];
  int rob_cap;
  bit ckpt_busy[Cfg.ckpts];
  byte unsigned mem[Threads][Window];
  byte unsigned arch_mem[Threads][Window];

  // Flush requests, taken in the cycle after they are raised
  bit flush_pending[Threads];
  flush_kind_e flush_kind[Threads];
  int flush_ckpt[Threads];
  int flush_pc[Threads];

  // Load pipe timing and the cache
  typedef struct {
    int due;
    int thread;
    rob_idx_t rob_idx;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    paddr_t paddr;
    size_e size;
    bit exc;
    bit killed;
  } addr_event_t;

  typedef struct {
    int due;
    lq_idx_t lq_idx;
    int thread;
    paddr_t paddr;
  } fill_event_t;

  addr_event_t load_addr_q[NumLoadPipes][$];
  int outcome_due[NumLoadPipes][$];
  fill_event_t fill_q[$];
  bit rsp_pending[NumLoadPipes];
  nh_ld_rsp_t rsp_next[NumLoadPipes];
  nh_sb_perform_t perform_next;
  nh_fwd_rsp_t [NumLoadPipes-1:0] sb_rsp_next;

  // Store buffer: entries perform in order after a random delay and may stay
  // a few cycles after performing, so loads see performed entries as well
  typedef struct {
    paddr_t paddr;
    byte_mask_t mask;
    xdata_t data;
    int perform_at;
    int leave_at;
    bit performed;
  } sb_entry_t;

  sb_entry_t sb_q[Threads][$];
  int dwords;
  int inval_permille;
  nh_ren_uop_t [GroupWidth-1:0] disp_next;
  bit fill_mode;
  bit whole_groups;
  string mode;
  int sq_part;
  int sq_committed[Threads];

  // SQ answers predicted for the first search of each load. A load whose
  // address arrives in cycle N searches in N+1 and is answered in N+2.
  typedef struct {
    int cycle;
    int thread;
    rob_idx_t rob_idx;
  } search_t;

  typedef struct {
    bit valid;
    bit overlap;
    bit full;
    byte_mask_t mask;
    xdata_t data;
  } sq_expect_t;

  search_t search_q[NumLoadPipes][$];
  sq_expect_t sq_expect_next[NumLoadPipes];
  sq_expect_t sq_expect_now[NumLoadPipes];

  // Fill-mode coverage: older stores in the SQ at a search, the load's SQ
  // entry, searches of a full partition, and groups of four stores taken
  int seen_distance[int];
  int seen_position[int];
  int n_search_checked;
  int n_search_full;
  int n_head_full;
  int n_store_group4;

  // Directed-case counts and SQ positions checked against the model
  int n_position_checked;
  int n_case_full_late;
  int n_case_full_late_marked;
  int n_case_wrap_load;
  int n_case_wrap_branch;

  // Retry storm: the cycle of each index's last re-send outcome, and the gaps
  // from there to the next request
  int retry_request[Cfg.lq_entries];
  bit store_wait[Cfg.lq_entries];
  int n_storm_gaps;
  int storm_gap_max;

  // Head loads of the retry storm. A re-send request in cycle R was picked in
  // R-3, so we keep the head and the oldest incomplete load each thread had in
  // the last few cycles, and the cycles in which one of them was picked.
  int head_history[HeadHistory][Threads];
  int prio_history[HeadHistory][Threads];
  bit retry_from_head[Cfg.lq_entries];
  bit prio_picked_in[int];
  int wake_due[Cfg.lq_entries];
  int wake_start[Cfg.lq_entries];
  bit fill_was_valid;
  int n_head_gaps;
  int head_gap_max;
  int storm_wait_max;
  int n_head_wakes;
  int head_wake_max;

  // Predictor ports: our copy of the issued bits, and the training request
  // expected from the store address of each of the last few cycles. The
  // candidates are the younger overlapping loads that have searched, oldest
  // first, and must is the position among them of the oldest one that has
  // completed, which the LQ has surely marked, or -1.
  localparam int TrainSlots = 4;
  bit issued_model[Cfg.sq_entries];
  bit train_expect[TrainSlots];
  int train_thread[TrainSlots];
  pc_t train_store_pc[TrainSlots];
  pc_t train_candidates[TrainSlots][$];
  int train_must[TrainSlots];
  int n_store_issue;
  int n_issued_checked;
  int n_train;
  int n_train_must;
  int n_train_order;
  int n_train_none;

  // Event counts, checked for a minimum at the end
  int n_commit_load;
  int n_commit_store;
  int n_forward;
  int n_fail_forward;
  int n_miss;
  int n_retry;
  int n_stale_drop;
  int n_redo_flush;
  int n_branch_flush;
  int n_resend;
  int n_snoop_mark;
  int n_snoop_flush;

  // Front-end exceptions taken with their partition full, and their flushes.
  // Addresses of killed loads and stores driven in the flush cycle, and the
  // stores among the flush's victims that could still take one.
  int n_fe_full_lq;
  int n_fe_full_sq;
  int n_fe_flush;
  int n_late_load_addr;
  int n_late_store_addr;
  int n_complete_killed_now;
  typedef struct {
    int   thread;
    uop_t uop;
  } late_store_t;

  bit late_results;
  late_store_t late_stores[$];

  // Uops that this cycle's flushes kill, whose ROB entries are still held in
  // this cycle, so a completion may still name them
  bit killed_now[int];

  // Instruction pc of a program position, different for every thread
  function automatic pc_t uop_pc(int thread, int pc);
    return pc_t'(thread * 16384 + pc % 16384);
  endfunction

  function automatic int window_offset(paddr_t paddr);
    return int'(paddr[7:0]);
  endfunction

  function automatic paddr_t thread_base(int thread);
    return paddr_t'(40'h10_0000 + thread * 40'h1000);
  endfunction

  function automatic xdata_t mem_dword(int thread, paddr_t paddr);
    xdata_t value;
    int base;
    base = window_offset(paddr) & ~7;
    for (int b = 0; b < 8; b++) value[8*b+:8] = mem[thread][base+b];
    return value;
  endfunction

  function automatic int size_bytes(size_e size);
    return 1 << int'(size);
  endfunction

  function automatic xdata_t expected_load(int thread, prog_t op);
    xdata_t value;
    int bytes;
    value = '0;
    bytes = size_bytes(op.size);
    for (int b = 0; b < bytes; b++) value[8*b+:8] = arch_mem[thread][window_offset(op.paddr)+b];
    if (!op.is_unsigned && bytes < 8 && value[8*bytes-1]) begin
      for (int b = bytes; b < 8; b++) value[8*b+:8] = 8'hFF;
    end
    return value;
  endfunction

  function automatic void make_program(int thread);
    for (int i = 0; i < prog_len; i++) begin
      prog_t op;
      int roll;
      roll = $urandom_range(99);
      op.kind = roll < 35 ? KindLoad : roll < 60 ? KindStore : roll < 72 ? KindBranch : KindAlu;
      op.size = size_e'($urandom_range(3));
      op.paddr = thread_base(thread) + paddr_t'($urandom_range(dwords - 1) * 8) +
          paddr_t'((int'($urandom_range(7)) >> int'(op.size)) << int'(op.size));
      op.is_unsigned = 1'($urandom_range(1));
      op.data = {$urandom, $urandom};
      op.mispredict = $urandom_range(99) < 15;
      op.exc = (op.kind == KindLoad || op.kind == KindStore) && $urandom_range(199) == 0;
      op.slow = 1'b0;
      op.late = 1'b0;
      op.drain = 1'b0;
      op.fe = 1'b0;
      op.settle = 1'b0;
      prog[thread].push_back(op);
    end
  endfunction

  function automatic prog_t random_access(int thread, int kind);
    prog_t op;
    op.kind = kind;
    op.size = size_e'($urandom_range(3));
    op.paddr = thread_base(thread) + paddr_t'($urandom_range(dwords - 1) * 8) +
        paddr_t'((int'($urandom_range(7)) >> int'(op.size)) << int'(op.size));
    op.is_unsigned = 1'($urandom_range(1));
    op.data = {$urandom, $urandom};
    op.mispredict = 1'b0;
    op.exc = (kind == KindLoad || kind == KindStore) && $urandom_range(399) == 0;
    op.slow = 1'b0;
    op.late = 1'b0;
    op.drain = 1'b0;
    op.fe = 1'b0;
    op.settle = 1'b0;
    return op;
  endfunction

  // Directed access to one doubleword of the thread's window, never faulting
  function automatic prog_t directed_access(int thread, int kind, int dword);
    prog_t op;
    op = random_access(thread, kind);
    op.paddr = thread_base(thread) + paddr_t'(dword * 8) +
        paddr_t'((int'($urandom_range(7)) >> int'(op.size)) << int'(op.size));
    op.exc = 1'b0;
    return op;
  endfunction

  function automatic void push_group(int thread, prog_t ops[$]);
    for (int i = 0; i < GroupWidth; i++) begin
      if (i < ops.size()) prog[thread].push_back(ops[i]);
      else prog[thread].push_back(directed_access(thread, KindAlu, 0));
    end
  endfunction

  // Directed programs, in whole groups. Doubleword 0 carries the case and the
  // other stores go to doublewords 1 to 3, so only the case store overlaps
  // the case load.
  function automatic void make_directed_program(int thread);
    while (prog[thread].size() < prog_len) begin
      prog_t ops[$];
      prog_t op;
      int stores;
      if (mode == "full_late") begin
        op = directed_access(thread, KindAlu, 0);
        op.slow = 1'b1;
        op.drain = 1'b1;
        ops.push_back(op);
        push_group(thread, ops);
        for (int s = 0; s < sq_part; s += GroupWidth) begin
          ops.delete();
          for (int i = 0; i < GroupWidth; i++) begin
            op =
                directed_access(thread, KindStore, s + i == sq_part - 1 ? 0 : $urandom_range(3, 1));
            if (s + i == sq_part - 1) begin
              op.size  = SIZE_D;
              op.paddr = thread_base(thread);
              op.late  = 1'b1;
            end
            ops.push_back(op);
          end
          push_group(thread, ops);
        end
        ops.delete();
        ops.push_back(directed_access(thread, KindLoad, 0));
        push_group(thread, ops);
      end else begin
        // Filler stores move the tail to a new entry for the next case group
        stores = $urandom_range(GroupWidth - 1);
        for (int i = 0; i < stores; i++) ops.push_back(directed_access(thread, KindStore, 1));
        push_group(thread, ops);
        ops.delete();
        if (mode == "wrap_load") begin
          stores = $urandom_range(GroupWidth - 1, 1);
          for (int i = 0; i < stores; i++) begin
            op = directed_access(thread, KindStore, 0);
            op.size = SIZE_D;
            op.paddr = thread_base(thread);
            ops.push_back(op);
          end
          ops.push_back(directed_access(thread, KindLoad, 0));
          push_group(thread, ops);
        end else begin
          op = directed_access(thread, KindStore, 0);
          op.size = SIZE_D;
          op.paddr = thread_base(thread);
          ops.push_back(op);
          op = directed_access(thread, KindBranch, 0);
          op.mispredict = 1'b1;
          ops.push_back(op);
          ops.push_back(directed_access(thread, KindStore, 2));
          push_group(thread, ops);
          ops.delete();
          ops.push_back(directed_access(thread, KindLoad, 0));
          push_group(thread, ops);
        end
      end
    end
  endfunction

  // Retry-storm program: a byte store and then 63 doubleword loads of the
  // same doubleword, over and over
  function automatic void make_storm_program(int thread);
    while (prog[thread].size() < prog_len) begin
      for (int i = 0; i < 64; i++) begin
        prog_t op;
        op = directed_access(thread, i == 0 ? KindStore : KindLoad, 0);
        op.size = i == 0 ? SIZE_B : SIZE_D;
        op.paddr = thread_base(thread);
        if (i == 0) op.paddr[2:0] = 3'($urandom_range(7));
        prog[thread].push_back(op);
      end
    end
  endfunction

  // Front-end exception program, in whole groups. Each round waits for an
  // empty ROB, holds the head with a slow uop, fills both partitions exactly
  // and then takes a group with an excepting load and store.
  function automatic void make_fe_program(int thread);
    int lq_part;
    lq_part = Cfg.lq_entries / threads_used;
    while (prog[thread].size() < prog_len) begin
      prog_t ops[$];
      prog_t op;
      int kinds[$];
      op = directed_access(thread, KindAlu, 0);
      op.slow = 1'b1;
      op.settle = 1'b1;
      ops.push_back(op);
      push_group(thread, ops);

      kinds.delete();
      for (int i = 0; i < sq_part; i++) kinds.push_back(KindStore);
      for (int i = 0; i < lq_part; i++) kinds.push_back(KindLoad);
      while (kinds.size() % GroupWidth != 0) kinds.push_back(KindAlu);
      kinds.shuffle();
      foreach (kinds[i]) begin
        prog[thread].push_back(directed_access(thread, kinds[i], $urandom_range(3)));
      end

      ops.delete();
      op = directed_access(thread, KindStore, 0);
      op.fe = 1'b1;
      ops.push_back(op);
      op = directed_access(thread, KindLoad, 0);
      op.fe = 1'b1;
      ops.push_back(op);
      ops.push_back(directed_access(thread, KindAlu, 0));
      ops.push_back(directed_access(thread, KindAlu, 0));
      ops.shuffle();
      push_group(thread, ops);
    end
  endfunction

  // Fill-mode program, in whole groups. A round is zero to two filler groups,
  // a group led by a slow uop, groups that hold exactly one partition of
  // stores with loads between them, and one group of loads behind them.
  function automatic void make_fill_program(int thread);
    int lq_part;
    lq_part = Cfg.lq_entries / threads_used;
    while (prog[thread].size() < prog_len) begin
      int stores_left;
      int loads_left;
      prog_t op;
      repeat ($urandom_range(
          2
      )) begin
        int store_slot;
        store_slot = $urandom_range(GroupWidth - 1);
        for (int i = 0; i < GroupWidth; i++) begin
          prog[thread].push_back(random_access(thread, i == store_slot ? KindStore : KindAlu));
        end
      end
      op = random_access(thread, KindAlu);
      op.slow = 1'b1;
      prog[thread].push_back(op);
      for (int i = 1; i < GroupWidth; i++) prog[thread].push_back(random_access(thread, KindAlu));
      stores_left = sq_part;
      loads_left  = lq_part / 2;
      while (stores_left > 0) begin
        int kinds  [GroupWidth];
        int stores;
        stores = $urandom_range(GroupWidth, 1);
        if (stores > stores_left) stores = stores_left;
        stores_left -= stores;
        for (int i = 0; i < GroupWidth; i++) begin
          if (i < stores) kinds[i] = KindStore;
          else if (loads_left > 0 && $urandom_range(1) == 1) begin
            kinds[i] = KindLoad;
            loads_left--;
          end else kinds[i] = KindAlu;
        end
        kinds.shuffle();
        for (int i = 0; i < GroupWidth; i++)
        prog[thread].push_back(random_access(thread, kinds[i]));
      end
      for (int i = 0; i < GroupWidth; i++) begin
        prog[thread].push_back(random_access(thread, i < (lq_part + 1) / 2 ? KindLoad : KindAlu));
      end
    end
  endfunction

  // Our SQ model's answer to a load's search: the youngest older store of its
  // thread, still uncommitted, whose address was written before the search
  // cycle and whose bytes overlap the load
  function automatic sq_expect_t predict_search(search_t search);
    sq_expect_t predicted;
    int t;
    int position;
    int older;
    int stores;
    prog_t load;
    predicted = '{valid: 1'b0, overlap: 1'b0, full: 1'b0, mask: '0, data: '0};
    t = search.thread;
    position = find_uop(t, search.rob_idx);
    if (position < 0) return predicted;
    load = prog[t][rob_q[t][position].pc];
    predicted.valid = 1'b1;
    predicted.mask = nh_byte_mask(load.size, load.paddr[2:0]);
    if (load.exc) return predicted;

    older  = 0;
    stores = 0;
    for (int j = 0; j < rob_q[t].size(); j++) begin
      if (rob_q[t][j].kind == KindStore && !rob_q[t][j].fe) begin
        stores++;
        if (j < position) older++;
      end
    end
    seen_distance[older]++;
    seen_position[int'(rob_q[t][position].sq_idx[SqIdxW-1:0])]++;
    if (stores == sq_part) n_search_full++;
    if (older == sq_part) n_head_full++;

    // Case of a full partition whose overlapping store has no address yet
    if (older == sq_part) begin
      for (int j = 0; j < position; j++) begin
        if (rob_q[t][j].kind == KindStore && rob_q[t][j].addr_cycle < 0 &&
            prog[t][rob_q[t][j].pc].paddr[PaddrW-1:3] == load.paddr[PaddrW-1:3]) begin
          rob_q[t][position].full_late = 1'b1;
          n_case_full_late++;
          break;
        end
      end
    end

    for (int j = position - 1; j >= 0; j--) begin
      if (rob_q[t][j].kind == KindStore && rob_q[t][j].addr_cycle >= 0 &&
          rob_q[t][j].addr_cycle < search.cycle) begin
        prog_t store;
        byte_mask_t store_mask;
        store = prog[t][rob_q[t][j].pc];
        store_mask = nh_byte_mask(store.size, store.paddr[2:0]);
        if (store.paddr[PaddrW-1:3] == load.paddr[PaddrW-1:3] && |(store_mask & predicted.mask)) begin
          predicted.overlap = 1'b1;
          predicted.full = (store_mask & predicted.mask) == predicted.mask;
          predicted.data = store.data << (8 * store.paddr[2:0]);
          break;
        end
      end
    end
    return predicted;
  endfunction

  function automatic void check_search(int pipe, sq_expect_t predicted);
    xdata_t bits;
    bits = byte_bits(predicted.mask);
    n_search_checked++;
    if (sq_fwd_rsp[pipe].overlap != predicted.overlap || (predicted.overlap &&
        sq_fwd_rsp[pipe].full != predicted.full) || (predicted.full &&
        (sq_fwd_rsp[pipe].data & bits) != (predicted.data & bits))) begin
      error($sformatf(
            "pipe %0d SQ answer overlap %0b full %0b data %h, expected %0b %0b %h",
            pipe,
            sq_fwd_rsp[pipe].overlap,
            sq_fwd_rsp[pipe].full,
            sq_fwd_rsp[pipe].data & bits,
            predicted.overlap,
            predicted.full,
            predicted.data & bits
            ));
    end
  endfunction

  function automatic int find_uop(int thread, rob_idx_t rob_idx);
    for (int i = 0; i < rob_q[thread].size(); i++) begin
      if (rob_q[thread][i].rob_idx == rob_idx) return i;
    end
    return -1;
  endfunction

  function automatic void error(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Remove every uop from position first on and refetch from pc
  function automatic void kill_from(int thread, int first, int pc);
    while (rob_q[thread].size() > first) begin
      uop_t victim;
      victim = rob_q[thread].pop_back();
      if (victim.ckpt >= 0) ckpt_busy[victim.ckpt] = 1'b0;
      if (victim.kind == KindLoad && !victim.fe) begin
        wake_due[int'(victim.lq_idx)] = -1;
        retry_request[int'(victim.lq_idx)] = -1;
      end
      killed_now[thread*1024+int'(victim.rob_idx)] = 1'b1;
      if (victim.kind == KindStore && !victim.fe && victim.port_cycle >= 0 && !victim.issued) begin
        late_stores.push_back('{thread: thread, uop: victim});
      end
      next_rob[thread] = int'(victim.rob_idx);
    end

    // An address of a killed load still arrives in the flush cycle when the
    // late results are on
    for (int p = 0; p < NumLoadPipes; p++) begin
      for (int i = load_addr_q[p].size() - 1; i >= 0; i--) begin
        if (load_addr_q[p][i].thread == thread && find_uop(
                thread, load_addr_q[p][i].rob_idx
            ) < 0) begin
          if (late_results && load_addr_q[p][i].due == cycle) load_addr_q[p][i].killed = 1'b1;
          else load_addr_q[p].delete(i);
        end
      end
    end
    fetch_pc[thread] = pc;
  endfunction

  // Flush issue, cycle F
  task automatic drive_flushes();
    int slot;
    flush = '0;
    slot  = 0;
    late_stores.delete();
    killed_now.delete();
    for (int t = 0; t < threads_used; t++) begin
      if (flush_pending[t] && slot < NumFlushes) begin
        flush[slot].valid  = 1'b1;
        flush[slot].thread = thread_t'(t);
        flush[slot].kind   = flush_kind[t];
        flush[slot].ckpt   = ckpt_t'(flush_ckpt[t]);
        if (flush_kind[t] == FLUSH_BRANCH) begin
          for (int i = 0; i < rob_q[t].size(); i++) begin
            if (rob_q[t][i].ckpt == flush_ckpt[t]) begin
              if (rob_q[t][i].wrap_ckpt) n_case_wrap_branch++;
              // The branch survives and frees its checkpoint
              ckpt_busy[flush_ckpt[t]] = 1'b0;
              rob_q[t][i].ckpt = -1;
              kill_from(t, i + 1, rob_q[t][i].pc + 1);
              break;
            end
          end
          n_branch_flush++;
        end else begin
          for (int i = 0; i < rob_q[t].size(); i++) begin
            if (rob_q[t][i].pc == flush_pc[t]) begin
              kill_from(t, i, flush_pc[t]);
              break;
            end
          end
        end
        flush_pending[t] = 1'b0;
        slot++;
      end
    end
  endtask

  // Commit in program order, at most four uops and one store per cycle
  task automatic drive_commit(output int committed_store_thread);
    int slot;
    bit store_used;
    int first;
    commit = '0;
    slot = 0;
    store_used = 1'b0;
    committed_store_thread = -1;
    first = cycle % threads_used;
    for (int k = 0; k < threads_used; k++) begin
      int t;
      t = (first + k) % threads_used;
      if (flush_pending[t] || flush_thread_now(t)) continue;
      while (slot < CommitWidth && rob_q[t].size() > 0 && rob_q[t][0].completed) begin
        uop_t  head;
        prog_t op;
        head = rob_q[t][0];
        op   = prog[t][head.pc];
        if (head.kind == KindStore && store_used) break;
        if (head.fe) begin
          prog[t][head.pc].fe = 1'b0;
          raise_thread_flush(t, head.pc);
          n_fe_flush++;
          break;
        end
        if ((head.kind == KindLoad || head.kind == KindStore) && op.exc) begin
          prog[t][head.pc].exc = 1'b0;
          raise_thread_flush(t, head.pc);
          break;
        end
        if (head.kind == KindLoad && head.data_seen && head.last_snoop >= head.read_cycle &&
            head.last_snoop < cycle) begin
          n_snoop_mark++;
        end
        if (head.kind == KindLoad && head.data_seen && head.last_snoop >= head.read_cycle &&
            head.last_snoop < cycle &&
            !redo[head.lq_idx]) begin
          error($sformatf(
                "thread %0d pc %0d load read in cycle %0d missed the snoop of cycle %0d",
                t,
                head.pc,
                head.read_cycle,
                head.last_snoop
                ));
        end
        // A load marked by snoops only must have had a snoop source on its line
        if (head.kind == KindLoad && redo[head.lq_idx] && redo_snoop[head.lq_idx] &&
            !head.line_hit) begin
          error($sformatf(
                "thread %0d pc %0d load is marked as snooped without a snoop on its line",
                t,
                head.pc
                ));
        end
        if (head.kind == KindLoad && redo[head.lq_idx]) begin
          if (redo_snoop[head.lq_idx]) n_snoop_flush++;
          if (head.full_late) n_case_full_late_marked++;
          raise_thread_flush(t, head.pc);
          n_redo_flush++;
          break;
        end
        if (head.kind == KindBranch && head.ckpt >= 0 && op.mispredict) break;
        commit[slot].valid = 1'b1;
        commit[slot].thread = thread_t'(t);
        commit[slot].is_load = head.kind == KindLoad;
        commit[slot].is_store = head.kind == KindStore;
        commit[slot].lq_idx = head.lq_idx;
        commit[slot].sq_idx = head.sq_idx;
        commit[slot].op = head.kind == KindLoad ? OP_LOAD : head.kind == KindStore ? OP_STORE : OP_ALU;
        if (head.kind == KindLoad) begin
          xdata_t expected;
          expected = expected_load(t, op);
          if (!head.data_seen)
            error($sformatf("thread %0d pc %0d load committed without data", t, head.pc));
          else if (head.data != expected) begin
            error($sformatf(
                  "thread %0d pc %0d load %h size %0d got %h expected %h",
                  t,
                  head.pc,
                  op.paddr,
                  op.size,
                  head.data,
                  expected
                  ));
          end
          n_commit_load++;
        end
        if (head.kind == KindStore) begin
          last_store_pc = head.pc;
          for (int b = 0; b < size_bytes(op.size); b++) begin
            arch_mem[t][window_offset(op.paddr)+b] = op.data[8*b+:8];
          end
          store_used = 1'b1;
          committed_store_thread = t;
          sq_committed[t]++;
          if (sq_empty[t])
            error($sformatf("thread %0d pc %0d store commits from an empty SQ", t, head.pc));
          n_commit_store++;
        end
        if (head.ckpt >= 0) ckpt_busy[head.ckpt] = 1'b0;
        void'(rob_q[t].pop_front());
        slot++;
      end
    end
  endtask

  function automatic bit flush_thread_now(int thread);
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid && int'(flush[f].thread) == thread) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void raise_thread_flush(int thread, int pc);
    flush_pending[thread] = 1'b1;
    flush_kind[thread] = FLUSH_THREAD;
    flush_pc[thread] = pc;
  endfunction

  // SQ position of the store count'th since the last rebuild: the entry it
  // names in the thread's partition, and the lap of that pass on top
  function automatic sq_idx_t model_position(int thread, int count, bit is_store);
    sq_idx_t position;
    position[SqIdxW-1:0] = sq_entry_t'(thread * sq_part + count % sq_part);
    position[SqIdxW] = is_store ? 1'b0 : 1'((count / sq_part) % 2);
    return position;
  endfunction

  // Check the positions of a group being allocated against the model, and
  // count the groups that wrap the partition ahead of a load or a branch
  function automatic int check_positions(int thread, int count);
    int first;
    int stores;
    first = sq_committed[thread];
    foreach (rob_q[thread][j]) first += rob_q[thread][j].kind == KindStore && !rob_q[thread][j].fe;
    stores = first;
    for (int i = 0; i < count; i++) begin
      prog_t   op;
      sq_idx_t expected;
      op = prog[thread][fetch_pc[thread]+i];
      expected = model_position(thread, stores, op.kind == KindStore && !op.fe);
      n_position_checked++;
      if (alloc_sq_idx[i] != expected) begin
        error($sformatf(
              "thread %0d pc %0d lane %0d SQ position %h, expected %h",
              thread,
              fetch_pc[thread] + i,
              i,
              alloc_sq_idx[i],
              expected
              ));
      end
      // The predictor's position keeps a store's lap
      if (alloc_pos[i] != model_position(thread, stores, 1'b0)) begin
        error($sformatf(
              "thread %0d pc %0d lane %0d predictor SQ position %h, expected %h",
              thread,
              fetch_pc[thread] + i,
              i,
              alloc_pos[i],
              model_position(
                  thread, stores, 1'b0
              )
              ));
      end
      if (stores / sq_part != first / sq_part && op.kind == KindLoad) begin
        for (int j = 0; j < i; j++) begin
          prog_t older;
          older = prog[thread][fetch_pc[thread]+j];
          if (older.kind == KindStore && older.paddr[PaddrW-1:3] == op.paddr[PaddrW-1:3]) begin
            n_case_wrap_load++;
            break;
          end
        end
      end
      stores += op.kind == KindStore && !op.fe;
    end
    return first;
  endfunction

  // Excepting loads and stores of a group taken while the loads or stores
  // in flight and older in the group fill the thread's partition, so that
  // the index they are given names a live entry
  function automatic void count_fe_full(int thread, int count);
    int loads;
    int stores;
    loads  = 0;
    stores = 0;
    foreach (rob_q[thread][j]) begin
      loads += rob_q[thread][j].kind == KindLoad && !rob_q[thread][j].fe;
      stores += rob_q[thread][j].kind == KindStore && !rob_q[thread][j].fe;
    end
    for (int i = 0; i < count; i++) begin
      prog_t op;
      op = prog[thread][fetch_pc[thread]+i];
      if (op.fe && op.kind == KindLoad && loads == Cfg.lq_entries / threads_used) n_fe_full_lq++;
      if (op.fe && op.kind == KindStore && stores == sq_part) n_fe_full_sq++;
      loads += op.kind == KindLoad && !op.fe;
      stores += op.kind == KindStore && !op.fe;
    end
  endfunction

  // Allocation at R2, with the ROB, LQ, SQ and checkpoints as limits
  task automatic drive_alloc(output nh_ren_uop_t [GroupWidth-1:0] group);
    int t;
    int loads;
    int stores;
    int count;
    int ckpt;
    int ckpt_slot;
    int sq_stores_before;
    alloc = '0;
    group = '0;
    #1;
    t = $urandom_range(threads_used - 1);
    if (flush_pending[t] || flush_thread_now(t) || fetch_pc[t] >= prog_len) return;
    if (rob_q[t].size() + GroupWidth > rob_cap || $urandom_range(9) == 0) return;
    if (prog[t][fetch_pc[t]].drain) begin
      foreach (rob_q[t][j]) if (rob_q[t][j].kind == KindStore) return;
    end
    if (prog[t][fetch_pc[t]].settle && rob_q[t].size() > 0) return;
    loads = 0;
    stores = 0;
    count = 0;
    ckpt = -1;
    ckpt_slot = 0;
    for (int i = 0; i < GroupWidth && fetch_pc[t] + i < prog_len; i++) begin
      prog_t op;
      op = prog[t][fetch_pc[t]+i];
      if (op.kind == KindLoad && !op.fe && loads + 1 > int'(lq_avail[t])) begin
        if (whole_groups) return;
        break;
      end
      if (op.kind == KindStore && !op.fe && stores + 1 > int'(sq_avail[t])) begin
        if (whole_groups) return;
        break;
      end
      if (op.kind == KindBranch) begin
        if (ckpt >= 0) break;
        for (int c = 0; c < Cfg.ckpts; c++) begin
          if (!ckpt_busy[c] && ckpt < 0) ckpt = c;
        end
        if (ckpt < 0) break;
        ckpt_slot = i;
      end
      loads += op.kind == KindLoad && !op.fe;
      stores += op.kind == KindStore && !op.fe;
      count++;
    end
    if (count == 0) return;
    if (stores == GroupWidth) n_store_group4++;

    alloc.valid  = 1'b1;
    alloc.thread = thread_t'(t);
    for (int i = 0; i < count; i++) begin
      alloc.uop_valid[i] = 1'b1;
      alloc.is_load[i]   = prog[t][fetch_pc[t]+i].kind == KindLoad && !prog[t][fetch_pc[t]+i].fe;
      alloc.is_store[i]  = prog[t][fetch_pc[t]+i].kind == KindStore && !prog[t][fetch_pc[t]+i].fe;
    end
    alloc.ckpt_valid = ckpt >= 0;
    alloc.ckpt = ckpt_t'(ckpt < 0 ? 0 : ckpt);
    alloc.ckpt_slot = 2'(ckpt_slot);
    #1;
    sq_stores_before = check_positions(t, count);
    count_fe_full(t, count);
    for (int i = 0; i < count; i++) begin
      uop_t  uop;
      prog_t op;
      op = prog[t][fetch_pc[t]+i];
      uop = '{
          pc: fetch_pc[t] + i,
          kind: op.kind,
          rob_idx: rob_idx_t'(next_rob[t]),
          lq_idx: alloc_lq_idx[i],
          sq_idx: alloc_sq_idx[i],
          ckpt: (op.kind == KindBranch) ? ckpt : -1,
          age_cycle: cycle,
          dispatched: 1'b0,
          issued: 1'b0,
          completed: 1'b0,
          data_seen: 1'b0,
          data: '0,
          done_at: cycle + 2 + (op.slow ? SlowLatency : $urandom_range(6)),
          read_cycle: -1,
          last_snoop: -1,
          line_hit: 1'b0,
          addr_cycle: -1,
          search_cycle: -1,
          full_late: 1'b0,
          wrap_ckpt: 1'b0,
          port_cycle: -1,
          fe: op.fe
      };
      if (op.kind == KindBranch) begin
        int group_stores;
        ckpt_busy[ckpt] = 1'b1;
        group_stores = 0;
        for (int j = 0; j < i; j++) begin
          group_stores += prog[t][fetch_pc[t]+j].kind == KindStore && !prog[t][fetch_pc[t]+j].fe;
        end
        uop.wrap_ckpt = group_stores > 0 && (sq_stores_before + group_stores) / sq_part !=
            sq_stores_before / sq_part;
      end
      rob_q[t].push_back(uop);
      group[i].valid = 1'b1;
      group[i].thread = thread_t'(t);
      group[i].op = op.kind == KindLoad ? OP_LOAD : op.kind == KindStore ? OP_STORE :
          op.kind == KindBranch ? OP_BRANCH : OP_ALU;
      group[i].dst = '{valid: op.kind == KindLoad, rclass: RC_INT, idx: preg_t'(next_rob[t])};
      group[i].size = op.size;
      group[i].mem_unsigned = op.is_unsigned;
      group[i].pc = uop_pc(t, fetch_pc[t] + i);
      group[i].fe_exc = op.fe;
      group[i].fe_cause = cause_t'(op.fe ? 7 : 0);
      group[i].rob_idx = rob_idx_t'(next_rob[t]);
      group[i].lq_idx = alloc_lq_idx[i];
      group[i].sq_idx = alloc_sq_idx[i];
      next_rob[t] = next_rob[t] + 1 == rob_base[t] + rob_part ? rob_base[t] : next_rob[t] + 1;
    end
    fetch_pc[t] += count;
  endtask

  // Select loads and stores whose dispatch is done, and ALU and branch results
  task automatic drive_issue();
    addr = '0;
    for (int p = 0; p < NumLoadPipes; p++) begin
      if (load_addr_q[p].size() > 0 && load_addr_q[p][0].due == cycle) begin
        addr_event_t event_now;
        int position;
        event_now = load_addr_q[p].pop_front();
        position  = find_uop(event_now.thread, event_now.rob_idx);
        if (event_now.killed || position >= 0) begin
          addr[p].valid = 1'b1;
          addr[p].thread = thread_t'(event_now.thread);
          addr[p].rob_idx = event_now.rob_idx;
          addr[p].lq_idx = event_now.lq_idx;
          addr[p].sq_idx = event_now.sq_idx;
          addr[p].paddr = event_now.paddr;
          addr[p].size = event_now.size;
          addr[p].exc = event_now.exc;
          outcome_due[p].push_back(cycle + 3);
        end
        if (event_now.killed) begin
          n_late_load_addr++;
        end else if (position >= 0) begin
          if (rob_q[event_now.thread][position].search_cycle < 0) begin
            rob_q[event_now.thread][position].search_cycle = cycle + 1;
          end
          search_q[p].push_back('{cycle: cycle + 1, thread: event_now.thread,
                                rob_idx: event_now.rob_idx});
        end
      end
    end

    // Loads selected now get their address in two cycles
    for (int p = 0; p < NumLoadPipes; p++) begin
      if (reserve[p] || $urandom_range(3) == 0) continue;
      for (int k = 0; k < threads_used; k++) begin
        int t;
        bit found;
        t = (cycle + k + p) % threads_used;
        found = 1'b0;
        for (int i = 0; i < rob_q[t].size(); i++) begin
          if (rob_q[t][i].kind == KindLoad && !rob_q[t][i].fe && rob_q[t][i].dispatched &&
              !rob_q[t][i].issued && cycle > rob_q[t][i].age_cycle &&
              $urandom_range(
                  2
              ) != 0) begin
            prog_t op;
            op = prog[t][rob_q[t][i].pc];
            rob_q[t][i].issued = 1'b1;
            load_addr_q[p].push_back('{due: cycle + 2, thread: t, killed: 1'b0,
                                     rob_idx: rob_q[t][i].rob_idx, lq_idx: rob_q[t][i].lq_idx,
                                     sq_idx: rob_q[t][i].sq_idx, paddr: op.paddr, size: op.size,
                                     exc: op.exc});
            found = 1'b1;
            break;
          end
        end
        if (found) break;
      end
    end

    // One store issue per cycle on the store port, in any order, some cycles
    // before its address
    st_issue = '0;
    if ($urandom_range(2) != 0) begin
      int t;
      t = $urandom_range(threads_used - 1);
      for (int i = 0; i < rob_q[t].size(); i++) begin
        if (rob_q[t][i].kind == KindStore && !rob_q[t][i].fe && rob_q[t][i].dispatched &&
            rob_q[t][i].port_cycle < 0 && cycle > rob_q[t][i].age_cycle &&
            $urandom_range(
                1
            ) == 0) begin
          rob_q[t][i].port_cycle = cycle;
          st_issue.valid = 1'b1;
          st_issue.thread = thread_t'(t);
          st_issue.op = OP_STORE;
          st_issue.rob_idx = rob_q[t][i].rob_idx;
          st_issue.sq_idx = rob_q[t][i].sq_idx;
          n_store_issue++;
          break;
        end
      end
    end

    // One store address per cycle, in any order. With late results on, a
    // store that this cycle's flush kills may take the port first.
    if (late_results && late_stores.size() > 0 && $urandom_range(1) == 0) begin
      late_store_t victim;
      prog_t op;
      victim = late_stores[$urandom_range(late_stores.size()-1)];
      op = prog[victim.thread][victim.uop.pc];
      addr[2].valid = 1'b1;
      addr[2].thread = thread_t'(victim.thread);
      addr[2].rob_idx = victim.uop.rob_idx;
      addr[2].sq_idx = victim.uop.sq_idx;
      addr[2].paddr = op.paddr;
      addr[2].size = op.size;
      addr[2].data = op.data;
      addr[2].exc = op.exc;
      n_late_store_addr++;
    end else if ($urandom_range(2) != 0) begin
      int t;
      t = $urandom_range(threads_used - 1);
      for (int i = 0; i < rob_q[t].size(); i++) begin
        if (rob_q[t][i].kind == KindStore && rob_q[t][i].dispatched && !rob_q[t][i].issued &&
            rob_q[t][i].port_cycle >= 0 && cycle > rob_q[t][i].port_cycle &&
            cycle > rob_q[t][i].age_cycle + 2 &&
            $urandom_range(
                3
            ) == 0) begin
          prog_t op;
          op = prog[t][rob_q[t][i].pc];
          if (op.late && !younger_loads_searched(t, i)) continue;
          rob_q[t][i].issued = 1'b1;
          addr[2].valid = 1'b1;
          addr[2].thread = thread_t'(t);
          addr[2].rob_idx = rob_q[t][i].rob_idx;
          addr[2].sq_idx = rob_q[t][i].sq_idx;
          addr[2].paddr = op.paddr;
          addr[2].size = op.size;
          addr[2].data = op.data;
          addr[2].exc = op.exc;
          if (!op.exc) begin
            rob_q[t][i].addr_cycle = cycle;
            expect_training(t, i);
          end
          break;
        end
      end
    end

    for (int t = 0; t < threads_used; t++) begin
      for (int i = 0; i < rob_q[t].size(); i++) begin
        if ((rob_q[t][i].kind == KindAlu || rob_q[t][i].kind == KindBranch) &&
            rob_q[t][i].dispatched && !rob_q[t][i].completed && rob_q[t][i].done_at <= cycle) begin
          rob_q[t][i].completed = 1'b1;
          if (rob_q[t][i].kind == KindBranch && rob_q[t][i].ckpt >= 0) begin
            if (prog[t][rob_q[t][i].pc].mispredict && !flush_pending[t]) begin
              flush_pending[t] = 1'b1;
              flush_kind[t] = FLUSH_BRANCH;
              flush_ckpt[t] = rob_q[t][i].ckpt;
            end else if (!prog[t][rob_q[t][i].pc].mispredict) begin
              ckpt_busy[rob_q[t][i].ckpt] = 1'b0;
              rob_q[t][i].ckpt = -1;
            end
          end
        end
      end
    end
  endtask

  // The training request of a store address driven this cycle, due in two
  // cycles. A load has searched from the cycle after its address on, and
  // one that completed with data keeps its searched bit until it leaves.
  function automatic void expect_training(int thread, int position);
    prog_t store;
    byte_mask_t store_mask;
    int slot;
    store = prog[thread][rob_q[thread][position].pc];
    store_mask = nh_byte_mask(store.size, store.paddr[2:0]);
    slot = cycle % TrainSlots;
    train_expect[slot] = 1'b1;
    train_thread[slot] = thread;
    train_store_pc[slot] = uop_pc(thread, rob_q[thread][position].pc);
    train_candidates[slot].delete();
    train_must[slot] = -1;
    for (int j = position + 1; j < rob_q[thread].size(); j++) begin
      prog_t load;
      if (rob_q[thread][j].kind != KindLoad) continue;
      if (rob_q[thread][j].search_cycle < 0 || rob_q[thread][j].search_cycle > cycle) continue;
      load = prog[thread][rob_q[thread][j].pc];
      if (load.paddr[PaddrW-1:3] != store.paddr[PaddrW-1:3]) continue;
      if ((nh_byte_mask(load.size, load.paddr[2:0]) & store_mask) == '0) continue;
      if (train_must[slot] < 0 && rob_q[thread][j].completed && rob_q[thread][j].data_seen) begin
        train_must[slot] = train_candidates[slot].size();
      end
      train_candidates[slot].push_back(uop_pc(thread, rob_q[thread][j].pc));
    end
  endfunction

  function automatic void check_training();
    int slot;
    int found;
    slot = (cycle + TrainSlots - 2) % TrainSlots;
    if (!train_expect[slot]) begin
      if (mdp_train.valid) error("training request without a store address two cycles before");
      return;
    end
    train_expect[slot] = 1'b0;
    if (!mdp_train.valid) begin
      n_train_none++;
      if (train_must[slot] >= 0) begin
        error($sformatf(
              "no training request for thread %0d store pc %h with a completed younger load",
              train_thread[slot],
              train_store_pc[slot]
              ));
      end
      return;
    end
    n_train++;
    found = -1;
    foreach (train_candidates[slot][k]) begin
      if (train_candidates[slot][k] == mdp_train.load_pc) found = k;
    end
    if (int'(mdp_train.thread) != train_thread[slot] ||
        mdp_train.store_pc != train_store_pc[slot] || found < 0 ||
        (train_must[slot] >= 0 && found > train_must[slot])) begin
      error($sformatf(
            "training request thread %0d load pc %h store pc %h, expected thread %0d store pc %h and one of %0d loads up to %0d",
            mdp_train.thread,
            mdp_train.load_pc,
            mdp_train.store_pc,
            train_thread[slot],
            train_store_pc[slot],
            train_candidates[slot].size(),
            train_must[slot]
            ));
    end
    if (train_must[slot] >= 0) n_train_must++;
    if (train_must[slot] >= 1) n_train_order++;
  endfunction

  // The SQ's issued bits against our copy, then this cycle's writes and issue
  function automatic void check_issued();
    for (int e = 0; e < Cfg.sq_entries; e++) begin
      if (sq_issued[e] != issued_model[e]) begin
        error($sformatf(
              "SQ entry %0d issued bit %0b, expected %0b", e, sq_issued[e], issued_model[e]));
      end
    end
    n_issued_checked++;
    for (int i = 0; i < GroupWidth; i++) begin
      if (disp[i].valid && disp[i].op == OP_STORE && !disp[i].fe_exc) begin
        issued_model[int'(disp[i].sq_idx[SqIdxW-1:0])] = 1'b0;
      end
    end
    if (st_issue.valid) issued_model[int'(st_issue.sq_idx[SqIdxW-1:0])] = 1'b1;
  endfunction

  // A late store waits until a younger load exists and every younger load has
  // searched
  function automatic bit younger_loads_searched(int thread, int position);
    bit found;
    found = 1'b0;
    for (int j = position + 1; j < rob_q[thread].size(); j++) begin
      if (rob_q[thread][j].kind == KindLoad && !rob_q[thread][j].fe) begin
        if (rob_q[thread][j].search_cycle < 0 || rob_q[thread][j].search_cycle >= cycle)
          return 1'b0;
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // ROB head and the oldest incomplete load per thread
  task automatic drive_rob_state();
    for (int t = 0; t < Threads; t++) begin
      rob_head[t] = rob_idx_t'(rob_q[t].size() > 0 ? int'(rob_q[t][0].rob_idx) : next_rob[t]);
      rob_ord_valid[t] = 1'b0;
      rob_ord_idx[t] = '0;
      for (int i = 0; i < rob_q[t].size(); i++) begin
        if (rob_q[t][i].kind == KindLoad && !rob_q[t][i].fe && !rob_q[t][i].completed) begin
          rob_ord_valid[t] = 1'b1;
          rob_ord_idx[t]   = rob_q[t][i].rob_idx;
          break;
        end
      end
    end
  endtask

  // Cache: answer last cycle's requests, return miss data out of order
  task automatic drive_cache();
    for (int p = 0; p < NumLoadPipes; p++) begin
      ld_rsp[p] = rsp_pending[p] ? rsp_next[p] : '0;
    end
    fill = '0;
    for (int i = 0; i < fill_q.size(); i++) begin
      if (fill_q[i].due <= cycle) begin
        fill.valid  = 1'b1;
        fill.lq_idx = fill_q[i].lq_idx;
        fill.data   = mem_dword(fill_q[i].thread, fill_q[i].paddr);
        if (u_lq.stale_q[fill.lq_idx]) n_stale_drop++;
        fill_q.delete(i);
        break;
      end
    end
    sb_perform = perform_next;
    if (sb_perform.valid) note_line_hit(sb_perform.line, int'(sb_perform.thread));
    sb_fwd_rsp = sb_rsp_next;
    inval = '0;
    if ($urandom_range(999) < inval_permille) begin
      inval.valid = 1'b1;
      inval.line = line_t'(thread_base($urandom_range(threads_used - 1)) >> LineOffsetW) +
          line_t'($urandom_range(3));
      record_snoop(inval.line, -1);
      note_line_hit(inval.line, -1);
    end

    // An AMO or SC write acts on other threads like an invalidation and marks
    // the loads of its own thread on that line outright
    atomic_wr = '0;
    if ($urandom_range(999) < inval_permille / 2) begin
      atomic_wr.valid = 1'b1;
      atomic_wr.thread = thread_t'($urandom_range(threads_used - 1));
      atomic_wr.line = line_t'(thread_base($urandom_range(threads_used - 1)) >> LineOffsetW) +
          line_t'($urandom_range(3));
      record_snoop(atomic_wr.line, int'(atomic_wr.thread));
      note_line_hit(atomic_wr.line, -1);
    end
  endtask

  // Every snoop source that reaches a load's line, whether or not it must mark
  // the load, since the LQ may mark on a cycle-old view of the older loads
  function automatic void note_line_hit(line_t line, int skip_thread);
    for (int t = 0; t < threads_used; t++) begin
      if (t == skip_thread) continue;
      for (int i = 0; i < rob_q[t].size(); i++) begin
        if (rob_q[t][i].kind == KindLoad &&
            prog[t][rob_q[t][i].pc].paddr[PaddrW-1:LineOffsetW] == line)
          rob_q[t][i].line_hit = 1'b1;
      end
    end
  endfunction

  // An invalidation must mark every load on its line that has read, while an
  // older load of its thread is incomplete. Whether it has read is known only
  // later, so we keep the latest such cycle and judge at commit.
  function automatic void record_snoop(line_t line, int own_thread);
    for (int t = 0; t < threads_used; t++) begin
      bit older_incomplete;
      older_incomplete = 1'b0;
      for (int i = 0; i < rob_q[t].size(); i++) begin
        if (rob_q[t][i].kind == KindLoad) begin
          if ((older_incomplete || t == own_thread) &&
              prog[t][rob_q[t][i].pc].paddr[PaddrW-1:LineOffsetW] == line) begin
            rob_q[t][i].last_snoop = cycle;
          end
          if (!rob_q[t][i].completed && !rob_q[t][i].fe) older_incomplete = 1'b1;
        end
      end
    end
  endfunction

  // Sample the outputs at the end of the cycle
  task automatic sample_outputs(int committed_store_thread);
    check_issued();
    check_training();

    // Requests answered next cycle
    for (int p = 0; p < NumLoadPipes; p++) begin
      rsp_pending[p] = ld_req[p].valid;
      rsp_next[p] = '0;
      if (ld_req[p].valid) begin
        int roll;
        int t;
        t = int'(ld_req[p].thread);
        roll = $urandom_range(99);
        if (mode == "retry_storm") roll = cycle < StormCycles ? 99 : 0;
        rsp_next[p].valid = 1'b1;
        if (roll < 70) begin
          rsp_next[p].status = CACHE_HIT;
          rsp_next[p].data   = mem_dword(t, ld_req[p].paddr);
        end else if (roll < 88) begin
          rsp_next[p].status = CACHE_MISS;
          fill_q.push_back('{due: cycle + 3 + $urandom_range(60), lq_idx: ld_req[p].lq_idx,
                           thread: t, paddr: ld_req[p].paddr});
          n_miss++;
        end else begin
          rsp_next[p].status = CACHE_RETRY;
          n_retry++;
        end
        if (probe_first[p] == 1'b0) n_resend++;
      end
    end

    // SQ answers to last cycle's first searches
    for (int p = 0; p < NumLoadPipes; p++) begin
      if (sq_expect_now[p].valid) check_search(p, sq_expect_now[p]);
    end

    // Re-send waits of the retry storm. A load becomes ready in the cycle after
    // a re-send outcome, or after a store of its thread performs while it
    // waits for one. It is a head load when every older load of its thread has
    // committed by this cycle.
    if (mode == "retry_storm") begin
      int head_now[Threads];
      for (int t = 0; t < Threads; t++) head_now[t] = oldest_load(t);

      if (sb_perform.valid) begin
        for (int e = 0; e < Cfg.lq_entries; e++) begin
          if (store_wait[e] && e / (Cfg.lq_entries / threads_used) == int'(sb_perform.thread)) begin
            store_wait[e] = 1'b0;
            start_resend_wait(e, head_now);
          end
        end
      end
      for (int p = 0; p < NumLoadPipes; p++) begin
        if (ld_req[p].valid && probe_first[p]) begin
          retry_request[ld_req[p].lq_idx] = -1;
          store_wait[ld_req[p].lq_idx] = 1'b0;
        end
        // The LQ finds the priority load from the entry states of the cycle
        // before the pick, which lag the completions we see by up to a cycle
        if (ld_req[p].valid && !probe_first[p]) begin
          int thread;
          thread = int'(ld_req[p].thread);
          if (head_history[(cycle - 3) % HeadHistory][thread] == int'(ld_req[p].lq_idx))
            prio_picked_in[cycle-3] = 1'b1;
          for (int back = 3; back <= 5; back++) begin
            if (prio_history[(cycle - back) % HeadHistory][thread] == int'(ld_req[p].lq_idx))
              prio_picked_in[cycle-3] = 1'b1;
          end
        end
      end
      for (int p = 0; p < NumLoadPipes; p++) begin
        if (ld_req[p].valid && !probe_first[p]) check_resend_gap(int'(ld_req[p].lq_idx));
        if (probe_event[p] && probe_resend[p]) start_resend_wait(int'(probe_s4_idx[p]), head_now);
        if (probe_event[p] && probe_wait[p]) store_wait[probe_s4_idx[p]] = 1'b1;
        if (probe_event[p] && probe_wake[p] && is_head(int'(probe_s4_idx[p]), head_now)) begin
          wake_due[probe_s4_idx[p]]   = cycle + threads_used;
          wake_start[probe_s4_idx[p]] = cycle;
        end
      end

      // Head load completions. A cycle in which the miss-return register
      // holds data moves every deadline on by one.
      if (lq_complete[NumLoadResults-1].valid) begin
        int t;
        int position;
        t = int'(lq_complete[NumLoadResults-1].thread);
        position = find_uop(t, lq_complete[NumLoadResults-1].rob_idx);
        if (position >= 0) begin
          int index;
          index = int'(rob_q[t][position].lq_idx);
          if (wake_due[index] >= 0) begin
            n_head_wakes++;
            if (cycle - wake_start[index] > head_wake_max)
              head_wake_max = cycle - wake_start[index];
            wake_due[index] = -1;
          end
        end
      end
      for (int e = 0; e < Cfg.lq_entries; e++) begin
        if (wake_due[e] >= 0 && wake_start[e] < cycle && fill_was_valid) wake_due[e]++;
        if (wake_due[e] >= 0 && wake_due[e] <= cycle) begin
          error($sformatf(
                "head load at LQ entry %0d not complete %0d cycles after its hit",
                e,
                cycle - wake_start[e]
                ));
          wake_due[e] = -1;
        end
      end
      fill_was_valid = fill.valid;

      // The head and oldest incomplete load each thread will have in the next cycle
      for (int t = 0; t < Threads; t++) begin
        head_history[(cycle+1)%HeadHistory][t] = head_now[t];
        prio_history[(cycle+1)%HeadHistory][t] = oldest_incomplete_load(t);
      end
    end

    // Forwarding answers seen this cycle
    for (int p = 0; p < NumLoadPipes; p++) begin
      if (probe_event[p]) begin
        if (probe_full[p]) n_forward++;
        if (probe_fail[p]) n_fail_forward++;
      end
    end

    // SB answers to this cycle's searches, seen next cycle
    for (int p = 0; p < NumLoadPipes; p++) begin
      sb_rsp_next[p] = '0;
      if (fwd_req[p].valid) begin
        int t;
        bit found;
        t = int'(fwd_req[p].thread);
        found = 1'b0;
        sb_rsp_next[p].performed = 1'b1;
        for (int i = sb_q[t].size() - 1; i >= 0; i--) begin
          if (sb_q[t][i].paddr[PaddrW-1:3] == fwd_req[p].paddr[PaddrW-1:3] &&
              |(sb_q[t][i].mask & fwd_req[p].mask)) begin
            if (!found) begin
              sb_rsp_next[p].overlap = 1'b1;
              sb_rsp_next[p].full = (sb_q[t][i].mask & fwd_req[p].mask) == fwd_req[p].mask;
              sb_rsp_next[p].data = sb_q[t][i].data;
              found = 1'b1;
            end
            if (!sb_q[t][i].performed) sb_rsp_next[p].performed = 1'b0;
          end
        end
      end
    end

    // One store performs per cycle, oldest first within its thread
    perform_next = '0;
    for (int k = 0; k < threads_used && !perform_next.valid; k++) begin
      int t;
      t = (cycle + k) % threads_used;
      for (int i = 0; i < sb_q[t].size(); i++) begin
        if (!sb_q[t][i].performed) begin
          if (sb_q[t][i].perform_at <= cycle) begin
            for (int b = 0; b < 8; b++) begin
              if (sb_q[t][i].mask[b]) begin
                mem[t][(window_offset(sb_q[t][i].paddr)&~7)+b] = sb_q[t][i].data[8*b+:8];
              end
            end
            sb_q[t][i].performed = 1'b1;
            sb_q[t][i].leave_at = cycle + $urandom_range(6);
            perform_next.valid = 1'b1;
            perform_next.thread = thread_t'(t);
            perform_next.line = sb_q[t][i].paddr[PaddrW-1:LineOffsetW];
          end
          break;
        end
      end
    end
    for (int t = 0; t < threads_used; t++) begin
      while (sb_q[t].size() > 0 && sb_q[t][0].performed && sb_q[t][0].leave_at <= cycle) begin
        void'(sb_q[t].pop_front());
      end
    end

    // Committed store into the SB
    if (committed_store_thread >= 0) begin
      int t;
      prog_t op;
      byte_mask_t mask;
      xdata_t placed;
      t = committed_store_thread;
      op = prog[t][committed_store_pc];
      mask = nh_byte_mask(op.size, op.paddr[2:0]);
      placed = op.data << (8 * op.paddr[2:0]);
      if (!sb_enq.valid) error("store committed without an SB entry");
      else if (int'(sb_enq.thread) != t || sb_enq.paddr != op.paddr || sb_enq.mask != mask ||
               (sb_enq.data & byte_bits(
              mask
          )) != (placed & byte_bits(
              mask
          ))) begin
        error($sformatf(
              "thread %0d pc %0d SB entry %h %h %h, expected %h %h %h",
              t,
              committed_store_pc,
              sb_enq.paddr,
              sb_enq.mask,
              sb_enq.data,
              op.paddr,
              mask,
              placed
              ));
      end
      sb_q[t].push_back('{paddr: op.paddr, mask: mask, data: placed,
                        perform_at: cycle + 1 + ($urandom_range(3) == 0 ? $urandom_range(40) : 0),
                        leave_at: 0, performed: 1'b0});
      if (mode == "retry_storm") sb_q[t][$].perform_at = storm_perform_cycle(t);
    end else if (sb_enq.valid) begin
      error("SB entry without a committed store");
    end

    // Results, completions and wakeups
    for (int r = 0; r < NumLoadResults; r++) begin
      if (load_result[r].valid) begin
        int found;
        found = 0;
        for (int t = 0; t < threads_used; t++) begin
          int position;
          position = find_uop(t, rob_idx_t'(load_result[r].dst.idx));
          if (position >= 0 && rob_q[t][position].kind == KindLoad && !rob_q[t][position].fe) begin
            // A pipe result read the cache in cycle 3 unless it forwarded
            if (r == NumLoadResults - 1) rob_q[t][position].read_cycle = cycle - 1;
            else rob_q[t][position].read_cycle = probe_full[r] ? cycle : cycle - 1;
            rob_q[t][position].data_seen = 1'b1;
            rob_q[t][position].data = load_result[r].data;
            found = 1;
          end
        end
        if (found == 0)
          error($sformatf("load result %0d for dead register %0d", r, load_result[r].dst.idx));
      end
    end
    for (int r = 0; r < NumLoadResults; r++) begin
      if (lq_complete[r].valid) begin
        int t;
        int position;
        t = int'(lq_complete[r].thread);
        position = find_uop(t, lq_complete[r].rob_idx);
        if (position < 0 || rob_q[t][position].kind != KindLoad) begin
          error($sformatf("completion %0d of unknown load rob %0d", r, lq_complete[r].rob_idx));
        end else if (rob_q[t][position].fe) begin
          error($sformatf(
                "completion %0d of rob %0d, a load with a front-end exception",
                r,
                lq_complete[r].rob_idx
                ));
        end else begin
          if (rob_q[t][position].completed) error("load completed twice");
          if (!lq_complete[r].exc && !rob_q[t][position].data_seen)
            error("load completed without data");
          if (lq_complete[r].exc != prog[t][rob_q[t][position].pc].exc)
            error("load exception flag wrong");
          rob_q[t][position].completed = 1'b1;
          if (r == NumLoadResults - 1 && (!ld_wakeup.valid ||
                                          ld_wakeup.dst.idx != preg_t'(lq_complete[r].rob_idx))) begin
            error("non-speculative completion without its wakeup");
          end
        end
      end
    end
    if (ld_wakeup.valid && !lq_complete[NumLoadResults-1].valid) error("wakeup without completion");
    if (sq_complete.valid) begin
      int t;
      int position;
      t = int'(sq_complete.thread);
      position = find_uop(t, sq_complete.rob_idx);
      // The address went out last cycle, so the store has it by now
      if (position < 0 && killed_now.exists(t * 1024 + int'(sq_complete.rob_idx))) begin
        n_complete_killed_now++;
      end else if (position < 0) begin
        error($sformatf(
              "store completion of thread %0d rob %0d, not in flight", t, sq_complete.rob_idx));
      end else if (rob_q[t][position].kind != KindStore || rob_q[t][position].fe ||
                   !rob_q[t][position].issued || rob_q[t][position].completed) begin
        error($sformatf(
              "store completion of thread %0d rob %0d, which awaits none", t, sq_complete.rob_idx));
      end else begin
        rob_q[t][position].completed = 1'b1;
      end
    end

    // Outcomes of loads from the scheduler, five cycles after select
    for (int p = 0; p < NumLoadPipes; p++) begin
      bit expected;
      expected = outcome_due[p].size() > 0 && outcome_due[p][0] == cycle;
      if (expected) void'(outcome_due[p].pop_front());
      if (outcome[p].valid != expected)
        error($sformatf("pipe %0d outcome valid %0b, expected %0b", p, outcome[p].valid, expected));
    end
  endtask

  // Storm stores perform in a slot of their own thread, five cycles apart
  // from the next thread's, so the head loads that retry every five cycles
  // after them come ready in the same cycles and more than two can meet
  function automatic int storm_perform_cycle(int thread);
    int frame;
    int at;
    frame = 5 * threads_used;
    at = cycle + StormPerformDelay;
    while (at % frame != 5 * thread) at++;
    return at;
  endfunction

  // LQ index of the oldest load of a thread not yet committed, or -1
  function automatic int oldest_load(int thread);
    foreach (rob_q[thread][i]) begin
      if (rob_q[thread][i].kind == KindLoad && !rob_q[thread][i].fe)
        return int'(rob_q[thread][i].lq_idx);
    end
    return -1;
  endfunction

  // LQ index of the oldest load of a thread not yet complete, or -1
  function automatic int oldest_incomplete_load(int thread);
    foreach (rob_q[thread][i]) begin
      if (rob_q[thread][i].kind == KindLoad && !rob_q[thread][i].fe && !rob_q[thread][i].completed)
        return int'(rob_q[thread][i].lq_idx);
    end
    return -1;
  endfunction

  function automatic bit is_head(int index, int head_now[Threads]);
    for (int t = 0; t < Threads; t++) if (head_now[t] == index) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void start_resend_wait(int index, int head_now[Threads]);
    retry_request[index]   = cycle;
    retry_from_head[index] = is_head(index, head_now);
  endfunction

  // A head load is sent again within four cycles of its outcome, five in
  // SMT4. Any other load waits at most ResendWaitMax cycles in which no
  // priority load was picked, from the cycle after its outcome to its pick.
  function automatic void check_resend_gap(int index);
    int gap;
    if (retry_request[index] < 0) return;
    gap = cycle - retry_request[index];
    n_storm_gaps++;
    if (gap > storm_gap_max) storm_gap_max = gap;
    if (retry_from_head[index]) begin
      int head_gap;
      head_gap = threads_used == 4 ? 5 : 4;
      n_head_gaps++;
      if (gap > head_gap_max) head_gap_max = gap;
      if (gap > head_gap) begin
        error($sformatf(
              "head load at LQ entry %0d sent again %0d cycles after its outcome, bound %0d",
              index,
              gap,
              head_gap
              ));
      end
    end else begin
      int excused;
      excused = 0;
      for (int c = retry_request[index] + 1; c <= cycle - 4; c++) begin
        if (prio_picked_in.exists(c)) excused++;
      end
      if (gap - 4 - excused > storm_wait_max) storm_wait_max = gap - 4 - excused;
      if (gap - 4 - excused > ResendWaitMax) begin
        error($sformatf(
              "LQ entry %0d sent again %0d cycles after its re-send outcome, %0d of them with a priority pick, bound %0d",
              index,
              gap,
              excused,
              ResendGapMax
              ));
      end
    end
    retry_request[index] = -1;
  endfunction

  function automatic bit sb_pending();
    for (int t = 0; t < threads_used; t++) if (sb_q[t].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic xdata_t byte_bits(byte_mask_t mask);
    xdata_t bits;
    for (int b = 0; b < 8; b++) bits[8*b+:8] = {8{mask[b]}};
    return bits;
  endfunction


  initial begin
    int store_thread;
    int idle;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("THREADS=%d", threads_used)) threads_used = 1;
    if (!$value$plusargs("LEN=%d", prog_len)) prog_len = 3000;
    if (!$value$plusargs("DWORDS=%d", dwords)) dwords = 32;
    if (!$value$plusargs("INVAL=%d", inval_permille)) inval_permille = 20;
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    fill_mode = mode == "fill";
    late_results = mode == "flush_addr";
    whole_groups = mode != "random" && mode != "flush_addr";
    void'($urandom(seed));
    errors = 0;
    $display("nh_lsq_tb seed %0d threads %0d length %0d dwords %0d mode %s", seed, threads_used,
             prog_len, dwords, mode);
    sq_part = Cfg.sq_entries / threads_used;

    live = '0;
    live.smt_mode = SMT1;
    live.active = 4'b0001;
    repartition = 1'b0;
    alloc = '0;
    disp = '0;
    disp_next = '0;
    addr = '0;
    fill = '0;
    sb_fwd_rsp = '0;
    sb_perform = '0;
    perform_next = '0;
    sb_rsp_next = '0;
    inval = '0;
    atomic_wr = '0;
    rob_ord_valid = '0;
    rob_ord_idx = '0;
    rob_head = '0;
    commit = '0;
    flush = '0;
    for (int p = 0; p < NumLoadPipes; p++) begin
      ld_rsp[p] = '0;
      rsp_pending[p] = 1'b0;
    end
    for (int t = 0; t < Threads; t++) begin
      flush_pending[t] = 1'b0;
      fetch_pc[t] = 0;
      for (int b = 0; b < Window; b++) begin
        mem[t][b] = 8'($urandom);
        arch_mem[t][b] = mem[t][b];
      end
    end
    for (int c = 0; c < Cfg.ckpts; c++) ckpt_busy[c] = 1'b0;
    st_issue = '0;
    for (int e = 0; e < Cfg.sq_entries; e++) issued_model[e] = 1'b1;
    for (int s = 0; s < TrainSlots; s++) begin
      train_expect[s] = 1'b0;
      train_must[s]   = -1;
    end
    for (int e = 0; e < Cfg.lq_entries; e++) begin
      retry_request[e] = -1;
      store_wait[e] = 1'b0;
      wake_due[e] = -1;
    end
    for (int h = 0; h < HeadHistory; h++) begin
      for (int t = 0; t < Threads; t++) begin
        head_history[h][t] = -1;
        prio_history[h][t] = -1;
      end
    end
    for (int t = 0; t < threads_used; t++) begin
      sq_committed[t] = 0;
      if (fill_mode) make_fill_program(t);
      else if (mode == "retry_storm") make_storm_program(t);
      else if (mode == "fe_exc") make_fe_program(t);
      else if (whole_groups) make_directed_program(t);
      else make_program(t);
    end
    for (int p = 0; p < NumLoadPipes; p++) begin
      sq_expect_next[p] = '{valid: 1'b0, overlap: 1'b0, full: 1'b0, mask: '0, data: '0};
      sq_expect_now[p]  = sq_expect_next[p];
    end

    // Partitions and caps of the chosen mode
    rob_part = Cfg.rob_entries / threads_used;
    rob_cap  = rob_part;
    for (int t = 0; t < Threads; t++) begin
      rob_base[t] = t < threads_used ? t * rob_part : 0;
      next_rob[t] = rob_base[t];
    end

    cycle = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    live.smt_mode = threads_used == 4 ? SMT4 : threads_used == 2 ? SMT2 : SMT1;
    live.active   = nh_active_mask(live.smt_mode);
    for (int t = 0; t < threads_used; t++) begin
      live.cap_lq[t] = cap_t'($urandom_range(Cfg.lq_entries / threads_used, 4));
      live.cap_sq[t] = cap_t'($urandom_range(Cfg.sq_entries / threads_used, 4));
      if (whole_groups) begin
        live.cap_lq[t] = cap_t'(Cfg.lq_entries / threads_used);
        live.cap_sq[t] = cap_t'(sq_part);
      end
    end
    repartition = 1'b1;
    @(negedge clk);
    repartition = 1'b0;

    idle = 0;
    while (cycle < MaxCycles) begin
      int commits_before;
      cycle++;
      commits_before = n_commit_load + n_commit_store;

      // The search sees the queue as it was before this cycle's flush and commit
      for (int p = 0; p < NumLoadPipes; p++) begin
        sq_expect_now[p]  = sq_expect_next[p];
        sq_expect_next[p] = '{valid: 1'b0, overlap: 1'b0, full: 1'b0, mask: '0, data: '0};
        if (search_q[p].size() > 0 && search_q[p][0].cycle == cycle) begin
          sq_expect_next[p] = predict_search(search_q[p].pop_front());
        end
      end
      drive_flushes();
      disp = disp_next;
      for (int i = 0; i < GroupWidth; i++) begin
        if (disp[i].valid) begin
          int position;
          position = find_uop(int'(disp[i].thread), disp[i].rob_idx);
          if (position >= 0) begin
            rob_q[int'(disp[i].thread)][position].dispatched = 1'b1;
            rob_q[int'(disp[i].thread)][position].age_cycle  = cycle;
            if (rob_q[int'(disp[i].thread)][position].fe) begin
              rob_q[int'(disp[i].thread)][position].completed = 1'b1;
            end
          end
        end
      end
      drive_rob_state();
      drive_cache();
      drive_issue();
      committed_store_pc = -1;
      drive_commit(store_thread);
      if (store_thread >= 0) committed_store_pc = last_store_pc;
      drive_alloc(disp_next);
      #1;
      sample_outputs(store_thread);
      @(negedge clk);

      if (n_commit_load + n_commit_store != commits_before) idle = 0;
      else idle++;
      if (idle > 3000) begin
        error("no commit for 3000 cycles");
        break;
      end
      begin
        bit finished;
        finished = 1'b1;
        for (int t = 0; t < threads_used; t++) begin
          if (fetch_pc[t] < prog_len || rob_q[t].size() > 0 || flush_pending[t]) finished = 1'b0;
        end
        if (finished) break;
      end
      if (errors > 20) break;
    end

    // Outstanding miss data drains and the queues end empty
    commit = '0;
    flush  = '0;
    disp   = '0;
    alloc  = '0;
    addr   = '0;
    while ((fill_q.size() > 0 || sb_pending()) && cycle < MaxCycles) begin
      cycle++;
      disp     = '0;
      commit   = '0;
      flush    = '0;
      addr     = '0;
      st_issue = '0;
      drive_cache();
      drive_rob_state();
      #1;
      sample_outputs(-1);
      @(negedge clk);
    end
    fill = '0;
    @(negedge clk);
    for (int t = 0; t < threads_used; t++) begin
      if (!lq_empty[t] || !sq_empty[t])
        error($sformatf("thread %0d queues not empty at the end", t));
    end
    if (u_lq.stale_q != '0) error("stale bits left set after all miss data returned");

    $display("cycles %0d loads %0d stores %0d forwards %0d fails %0d misses %0d retries %0d",
             cycle, n_commit_load, n_commit_store, n_forward, n_fail_forward, n_miss, n_retry);
    $display(
        "stale drops %0d resends %0d order flushes %0d branch flushes %0d snoop marks %0d flushes %0d",
        n_stale_drop, n_resend, n_redo_flush, n_branch_flush, n_snoop_mark, n_snoop_flush);
    $display("SQ answers checked %0d, on a full partition %0d, at its head %0d, store groups %0d",
             n_search_checked, n_search_full, n_head_full, n_store_group4);
    $display("SQ positions checked %0d, full-partition late stores %0d marked %0d",
             n_position_checked, n_case_full_late, n_case_full_late_marked);
    $display("loads past an in-group wrap %0d, restores past an in-group wrap %0d",
             n_case_wrap_load, n_case_wrap_branch);
    $display("searches after a failed forward %0d", n_wait_resend);
    $display(
        "store issues %0d, issued bits checked %0d cycles, training requests %0d, with a completed load %0d, past an older one %0d, store addresses without one %0d",
        n_store_issue, n_issued_checked, n_train, n_train_must, n_train_order, n_train_none);
    if (n_store_issue == 0) error("no store was issued");
    if (n_commit_load + n_commit_store < prog_len / (whole_groups ? 4 : 2) * threads_used)
      error("too few commits");
    if (n_search_checked == 0) error("no SQ answer was checked");
    if (n_position_checked == 0) error("no SQ position was checked");
    if (mode == "full_late" && (n_case_full_late == 0 || n_case_full_late_marked == 0))
      error("no load behind a full SQ partition was marked by a late store address");
    if (mode == "wrap_load" && n_case_wrap_load == 0) error("no load followed an in-group SQ wrap");
    if (mode == "wrap_branch" && n_case_wrap_branch == 0)
      error("no checkpoint past an in-group SQ wrap was restored");
    if (mode != "random" && mode != "fill" && mode != "full_late" && mode != "wrap_load" &&
        mode != "wrap_branch" && mode != "retry_storm" && mode != "fe_exc" && mode != "flush_addr")
      error($sformatf("unknown mode %s", mode));
    if (mode == "fe_exc") begin
      $display("front-end exceptions flushed %0d, taken with a full LQ partition %0d, SQ %0d",
               n_fe_flush, n_fe_full_lq, n_fe_full_sq);
      if (n_fe_flush == 0) error("no front-end exception was flushed");
      if (!Proof && (n_fe_full_lq == 0 || n_fe_full_sq == 0))
        error("no front-end exception was taken with its partition full");
    end
    if (mode == "flush_addr") begin
      $display("addresses in the flush cycle of their kill: loads %0d, stores %0d",
               n_late_load_addr, n_late_store_addr);
      $display("store completions in the flush cycle of their kill %0d", n_complete_killed_now);
      if (n_late_load_addr == 0 || n_late_store_addr == 0)
        error("no address of a killed load or store came in its flush cycle");
    end
    if (mode == "retry_storm") begin
      $display("retry storm: %0d re-sends, longest gap %0d cycles", n_storm_gaps, storm_gap_max);
      $display("retry storm: longest wait without a priority pick %0d cycles, bound %0d",
               storm_wait_max, ResendWaitMax);
      $display("retry storm: %0d head re-sends, longest gap %0d cycles", n_head_gaps, head_gap_max);
      $display("retry storm: %0d head completions, longest %0d cycles after the hit", n_head_wakes,
               head_wake_max);
      if (storm_gap_max <= 2 * ResendGapMax / 3) error("the re-sends never queued up");
      if (n_head_gaps == 0) error("no head load was sent again");
      if (n_head_wakes == 0) error("no head load completed after a re-send hit");
      if (threads_used == 4 && head_gap_max < 5) error("no head load waited behind two others");
    end
    if (!whole_groups && (n_forward == 0 || n_fail_forward == 0 || n_miss == 0 || n_retry == 0 ||
                       n_resend == 0 || n_stale_drop == 0 || n_redo_flush == 0 ||
                       n_branch_flush == 0 || n_snoop_mark == 0 || n_snoop_flush == 0 ||
                       n_train == 0 || n_train_must == 0)) begin
      error("an event class never happened");
    end
    if (fill_mode) begin
      if (n_store_group4 == 0) error("no group of four stores was taken");
      if (!Proof) begin
        if (n_search_full == 0 || n_head_full == 0) error("no search of a full SQ partition");
        for (int d = 0; d <= sq_part; d++) begin
          if (!seen_distance.exists(d)) error($sformatf("no search with %0d older stores", d));
        end
        for (int e = 0; e < sq_part * threads_used; e++) begin
          if (!seen_position.exists(e)) error($sformatf("no load searched at SQ entry %0d", e));
        end
      end
    end
    if (mode == "random" && n_wait_resend == 0)
      error("no load was searched again after a failed forward");
    if (errors == 0) $display("PASS nh_lsq_tb");
    else $display("FAIL nh_lsq_tb with %0d errors", errors);
    $finish;
  end


  // A load that fails to forward waits for a store of its own thread to
  // perform before it is searched again. The perform may come in the failing
  // search's own cycle 3 or 4, so we accept one from the cycle before the
  // failure on. We sample at the rising edge, before the pipe registers move.
  int wait_fail_cycle[Cfg.lq_entries];
  int wait_thread[Cfg.lq_entries];
  int last_perform[Threads];

  initial begin
    for (int e = 0; e < Cfg.lq_entries; e++) wait_fail_cycle[e] = -1;
    for (int t = 0; t < Threads; t++) last_perform[t] = -10;
    n_wait_resend = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (sb_perform.valid) last_perform[int'(sb_perform.thread)] = cycle;

      for (int p = 0; p < NumLoadPipes; p++) begin
        automatic int index = int'(probe_search_idx[p]);
        if (probe_search[p]) begin
          if (!probe_first[p] && wait_fail_cycle[index] >= 0) begin
            n_wait_resend++;
            if (last_perform[wait_thread[index]] < wait_fail_cycle[index] - 1) begin
              error($sformatf(
                    "LQ entry %0d searched again with no thread %0d perform since its failed forward in cycle %0d",
                    index,
                    wait_thread[index],
                    wait_fail_cycle[index]
                    ));
            end
          end
          wait_fail_cycle[index] = -1;
        end
      end

      for (int p = 0; p < NumLoadPipes; p++) begin
        if (probe_event[p] && probe_fail[p]) begin
          automatic int index = int'(probe_fail_idx[p]);
          wait_fail_cycle[index] = cycle;
          wait_thread[index] = int'(probe_fail_thread[p]);
        end
      end
    end
  end

  // An LQ entry that holds no load carries no redo mark, or the next load to
  // take the entry would find one. The model frees an entry when its load
  // commits or is flushed, and we allow two cycles for the clear.
  int lq_free_since[Cfg.lq_entries];

  initial begin
    for (int e = 0; e < Cfg.lq_entries; e++) lq_free_since[e] = -1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      bit held[Cfg.lq_entries];
      for (int e = 0; e < Cfg.lq_entries; e++) held[e] = 1'b0;
      for (int t = 0; t < Threads; t++) begin
        foreach (rob_q[t][i]) begin
          if (rob_q[t][i].kind == KindLoad && !rob_q[t][i].fe)
            held[int'(rob_q[t][i].lq_idx)] = 1'b1;
        end
      end
      for (int e = 0; e < Cfg.lq_entries; e++) begin
        if (held[e]) lq_free_since[e] = -1;
        else if (lq_free_since[e] < 0) lq_free_since[e] = cycle;
        else if (cycle - lq_free_since[e] >= 2 && redo[e]) begin
          error($sformatf("redo set on LQ entry %0d, free since cycle %0d", e, lq_free_since[e]));
        end else if (cycle - lq_free_since[e] >= 2 && u_lq.valid[e]) begin
          error($sformatf("LQ entry %0d holds a load, free since cycle %0d", e, lq_free_since[e]));
        end
      end
    end
  end

endmodule
