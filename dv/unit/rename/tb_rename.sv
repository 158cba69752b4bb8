// Unit testbench for nh_rename and nh_freelist
//
// The two units are wired as at the top level. The testbench plays the front
// end, the ROB, LQ, SQ and scheduler room, commit, branch resolve, flushes and
// the reconfiguration handshake. Its own model renames every dispatched uop in
// program order and tracks the state of every physical register, so sources,
// old destinations, branch masks and register ownership are checked against it.
// It also decides on its own which marked moves are eliminated, and checks
// their shared destinations, the pop bits and the scheduler bits.
module tb_rename
  import nh_pkg::*;
#(
    parameter int unsigned ProofSize = 0
);

  localparam nh_cfg_t Cfg = ProofSize ? NhCfgProof : NhCfgFull;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned RobCap = 24;

  typedef logic [63:0] payload_t;
  typedef logic [31:0] fe_tag_t;

  typedef enum int {
    REG_FREE,
    REG_FLIGHT,
    REG_MAPPED
  } reg_state_e;

  typedef struct {
    int unsigned id;
    int thread;
    nh_uop_t uop;
  } fe_entry_t;

  // Expected R2 allocation of one taken group
  typedef struct {
    int thread;
    int count;
    nh_uop_t uop[GroupWidth];
    bit elim[GroupWidth];
  } group_t;

  typedef struct {
    int unsigned id;
    nh_ren_uop_t ren;
    logic is_branch;
    logic resolved;
    preg_t map_int[32];
    preg_t map_fp[32];
  } rob_entry_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // DUT wiring
  nh_live_t live;
  logic [Threads-1:0] thread_stop;
  logic [Threads-1:0] restart;
  logic [Threads-1:0] fe_valid;
  nh_uop_t [Threads-1:0][GroupWidth-1:0] fe_uop;
  payload_t fe_payload[Threads][GroupWidth];
  fe_tag_t fe_tag[Threads][GroupWidth];
  logic fe_take_valid;
  thread_t fe_take_thread;
  logic [GroupCntW-1:0] fe_take_count;
  logic [Threads-1:0] r1_select;
  logic [Threads-1:0] r1_select_q;
  cap_t [Threads-1:0] rob_avail;
  cap_t [Threads-1:0] lq_avail;
  cap_t [Threads-1:0] sq_avail;
  cap_t [Threads-1:0] sched_avail_a;
  cap_t [Threads-1:0] sched_avail_b;
  logic [Threads-1:0][GroupWidth-1:0] sched_room_a;
  logic [Threads-1:0][GroupWidth-1:0] sched_room;
  logic [Threads-1:0][PregW-1:0] fl_avail_int;
  logic [Threads-1:0][PregW-1:0] fl_avail_fp;
  logic fl_rd_valid;
  thread_t fl_rd_thread;
  preg_t [GroupWidth-1:0] fl_free_int;
  preg_t [GroupWidth-1:0] fl_free_fp;
  logic fl_pop_valid;
  thread_t fl_pop_thread;
  logic [GroupWidth-1:0] fl_pop_int;
  logic [GroupWidth-1:0] fl_pop_fp;
  nh_alloc_t alloc;
  rob_idx_t [GroupWidth-1:0] alloc_rob_idx;
  lq_idx_t [GroupWidth-1:0] alloc_lq_idx;
  sq_idx_t [GroupWidth-1:0] alloc_sq_idx;
  nh_ren_uop_t [GroupWidth-1:0] disp_uop;
  payload_t disp_payload[GroupWidth];
  fe_tag_t disp_tag[GroupWidth];
  nh_commit_t [CommitWidth-1:0] commit;
  nh_flush_t [NumFlushes-1:0] flush;
  logic [Threads-1:0] flush_hit;
  logic [Threads-1:0] flush_all;
  br_mask_t [Threads-1:0] flush_kill;
  nh_resolve_t [NumResolves-1:0] resolve;
  thread_t rmt_rd_thread;
  rclass_e rmt_rd_class;
  areg_t [GroupWidth-1:0] rmt_rd_areg;
  preg_t [GroupWidth-1:0] rmt_rd_preg;
  nh_rebuild_t rebuild;
  logic rebuild_done;

  // Per-thread view of the driven flushes, as the recovery unit registers it
  always_comb begin
    flush_hit  = '0;
    flush_all  = '0;
    flush_kill = '0;
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid) begin
        flush_hit[flush[f].thread] = 1'b1;
        if (flush[f].kind == FLUSH_THREAD) begin
          flush_all[flush[f].thread]  = 1'b1;
          flush_kill[flush[f].thread] = '1;
        end else begin
          flush_kill[flush[f].thread][flush[f].ckpt] = 1'b1;
        end
      end
    end
  end

  nh_rename #(
      .Cfg      (Cfg),
      .payload_t(payload_t),
      .fe_tag_t (fe_tag_t)
  ) u_rename (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .live_i          (live),
      .thread_stop_i   (thread_stop),
      .restart_i       (restart),
      .fe_valid_i      (fe_valid),
      .fe_uop_i        (fe_uop),
      .fe_payload_i    (fe_payload),
      .fe_tag_i        (fe_tag),
      .fe_take_valid_o (fe_take_valid),
      .fe_take_thread_o(fe_take_thread),
      .fe_take_count_o (fe_take_count),
      .r1_select_o     (r1_select),
      .rob_avail_i     (rob_avail),
      .lq_avail_i      (lq_avail),
      .sq_avail_i      (sq_avail),
      .sched_room_a_i  (sched_room_a),
      .sched_room_i    (sched_room),
      .fl_avail_int_i  (fl_avail_int),
      .fl_avail_fp_i   (fl_avail_fp),
      .fl_rd_valid_o   (fl_rd_valid),
      .fl_rd_thread_o  (fl_rd_thread),
      .fl_free_int_i   (fl_free_int),
      .fl_free_fp_i    (fl_free_fp),
      .fl_pop_valid_o  (fl_pop_valid),
      .fl_pop_thread_o (fl_pop_thread),
      .fl_pop_int_o    (fl_pop_int),
      .fl_pop_fp_o     (fl_pop_fp),
      .alloc_o         (alloc),
      .alloc_rob_idx_i (alloc_rob_idx),
      .alloc_lq_idx_i  (alloc_lq_idx),
      .alloc_sq_idx_i  (alloc_sq_idx),
      .disp_uop_o      (disp_uop),
      .disp_payload_o  (disp_payload),
      .disp_tag_o      (disp_tag),
      .commit_i        (commit),
      .flush_i         (flush),
      .flush_hit_i     (flush_hit),
      .flush_all_i     (flush_all),
      .flush_kill_i    (flush_kill),
      .resolve_i       (resolve),
      .rmt_rd_thread_i (rmt_rd_thread),
      .rmt_rd_class_i  (rmt_rd_class),
      .rmt_rd_areg_i   (rmt_rd_areg),
      .rmt_rd_preg_o   (rmt_rd_preg)
  );

  nh_freelist #(
      .Cfg(Cfg)
  ) u_freelist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (live),
      .rd_valid_i     (fl_rd_valid),
      .rd_thread_i    (fl_rd_thread),
      .free_int_o     (fl_free_int),
      .free_fp_o      (fl_free_fp),
      .avail_int_o    (fl_avail_int),
      .avail_fp_o     (fl_avail_fp),
      .pop_valid_i    (fl_pop_valid),
      .pop_thread_i   (fl_pop_thread),
      .pop_int_i      (fl_pop_int),
      .pop_fp_i       (fl_pop_fp),
      .alloc_i        (alloc),
      .commit_i       (commit),
      .flush_i        (flush),
      .rebuild_i      (rebuild),
      .rebuild_done_o (rebuild_done),
      .rmt_rd_thread_o(rmt_rd_thread),
      .rmt_rd_class_o (rmt_rd_class),
      .rmt_rd_areg_o  (rmt_rd_areg),
      .rmt_rd_preg_i  (rmt_rd_preg)
  );

  // Model state
  int errors = 0;
  int unsigned next_id = 1;
  int unsigned seed;
  fe_entry_t fe_queue[Threads][$];
  int unsigned taken[Threads][$];
  fe_entry_t uop_info[int unsigned];
  rob_entry_t rob[Threads][$];
  preg_t spec_int[Threads][32];
  preg_t spec_fp[Threads][32];
  preg_t comm_int[Threads][32];
  preg_t comm_fp[Threads][32];
  reg_state_e state_int[Cfg.int_pregs];
  reg_state_e state_fp[Cfg.fp_pregs];
  int owner_int[Cfg.int_pregs];
  int owner_fp[Cfg.fp_pregs];
  int unsigned alloc_count_q[Threads];
  rob_idx_t expect_rob_idx[GroupWidth];
  int unsigned rob_counter[Threads];
  int unsigned commits = 0;
  int unsigned dispatched = 0;
  int unsigned branch_flushes = 0;
  int unsigned thread_flushes = 0;
  int unsigned resolves = 0;
  int unsigned kept_rebuilds = 0;
  int unsigned late_release_cycles = 0;
  int unsigned held_walk_cycles = 0;
  int unsigned stall_pct = 10;
  logic running = 1'b0;
  bit expect_elim[int unsigned];
  group_t r1_group;
  bit r1_group_valid = 0;
  int unsigned moves_marked = 0;
  int unsigned moves_eliminated = 0;
  int unsigned moves_chained = 0;
  int unsigned moves_from_x0 = 0;
  int unsigned moves_fed_by_pop = 0;
  int unsigned moves_read_in_group = 0;
  int unsigned moves_committed = 0;
  int unsigned shared_releases = 0;

  function automatic int unsigned quota_int();
    return (Cfg.int_pregs - 1) >> nh_mode_shift(live.smt_mode);
  endfunction

  function automatic int unsigned quota_fp();
    return (Cfg.fp_pregs - 1) >> nh_mode_shift(live.smt_mode);
  endfunction

  function automatic int unsigned ckpt_quota();
    return Cfg.ckpts >> nh_mode_shift(live.smt_mode);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
    if (errors > 20) begin
      $display("FAIL");
      $finish;
    end
  endfunction

  // Random uop stream
  function automatic areg_ref_t rand_areg(rclass_e rclass, bit allow);
    areg_ref_t ref_areg;
    ref_areg.valid = allow;
    ref_areg.rclass = rclass;
    if (rclass == RC_INT) ref_areg.idx = areg_t'($urandom % Cfg.int_aregs);
    else ref_areg.idx = areg_t'($urandom % Cfg.fp_aregs);
    if (!allow) ref_areg = '0;
    return ref_areg;
  endfunction

  function automatic nh_uop_t rand_uop();
    nh_uop_t uop;
    int unsigned pick;
    uop = '0;
    uop.valid = 1'b1;
    pick = $urandom % 100;
    uop.lat = LAT_1;
    // Register copies, as the front end marks them
    if ($urandom % 100 < 20) begin
      rclass_e rclass;
      rclass = ($urandom % 3 == 0) ? RC_FP : RC_INT;
      uop.op = (rclass == RC_FP) ? OP_FP : OP_ALU;
      uop.port = (rclass == RC_FP) ? PORT_FP : PORT_INT;
      uop.is_move = 1'b1;
      uop.src1 = rand_areg(rclass, 1);
      if (rclass == RC_INT && $urandom % 8 == 0) uop.src1.idx = '0;
      uop.dst = rand_areg(rclass, 1);
      if (rclass == RC_INT && uop.dst.idx == '0)
        uop.dst.idx = areg_t'(1 + $urandom % (Cfg.int_aregs - 1));
      // A few registers make chains of copies inside a group
      if ($urandom % 2 == 0) uop.dst.idx = (rclass == RC_INT) ? 1 + $urandom % 3 : $urandom % 4;
      if ($urandom % 2 == 0) uop.src1.idx = (rclass == RC_INT) ? 1 + $urandom % 3 : $urandom % 4;
      if ($urandom % 16 == 0) begin
        uop.fe_exc = 1'b1;
        uop.fe_cause = cause_t'($urandom);
      end
      return uop;
    end
    if (pick < 45) begin
      uop.op = OP_ALU;
      uop.port = PORT_INT;
      uop.src1 = rand_areg(RC_INT, 1);
      uop.src2 = rand_areg(RC_INT, $urandom % 2 == 0);
      uop.dst = rand_areg(RC_INT, $urandom % 8 != 0);
    end else if (pick < 60) begin
      uop.op = OP_FP;
      uop.port = PORT_FP;
      uop.src1 = rand_areg(RC_FP, 1);
      uop.src2 = rand_areg(($urandom % 2) ? RC_FP : RC_INT, 1);
      uop.dst = rand_areg(RC_FP, 1);
    end else if (pick < 75) begin
      uop.op = OP_BRANCH;
      uop.port = PORT_BRANCH;
      uop.needs_ckpt = 1'b1;
      uop.src1 = rand_areg(RC_INT, 1);
      uop.src2 = rand_areg(RC_INT, 1);
      uop.dst = rand_areg(RC_INT, $urandom % 4 == 0);
    end else if (pick < 87) begin
      uop.op = OP_LOAD;
      uop.port = PORT_LOAD;
      uop.src1 = rand_areg(RC_INT, 1);
      uop.dst = rand_areg(($urandom % 3 == 0) ? RC_FP : RC_INT, 1);
    end else if (pick < 97) begin
      uop.op = OP_STORE;
      uop.port = PORT_STORE;
      uop.src1 = rand_areg(RC_INT, 1);
      uop.src2 = rand_areg(($urandom % 3 == 0) ? RC_FP : RC_INT, 1);
    end else begin
      uop.op = OP_MARKER;
      uop.port = PORT_NONE;
      uop.marker_begin = $urandom % 2 == 1;
    end
    return uop;
  endfunction

  // Elimination controls: most threads enabled, any class selection
  function automatic nh_move_ctrl_t rand_move_ctrl();
    nh_move_ctrl_t ctrl;
    ctrl = '0;
    for (int t = 0; t < Threads; t++) ctrl.enable[t] = $urandom % 4 != 0;
    case ($urandom % 4)
      0: ctrl.classes = MOVE_CLASS_INT;
      1: ctrl.classes = MOVE_CLASS_FP;
      default: ctrl.classes = MOVE_CLASS_BOTH;
    endcase
    return ctrl;
  endfunction

  function automatic void fe_refill(int t);
    while (fe_queue[t].size() < GroupWidth) begin
      fe_entry_t entry;
      entry.id = next_id++;
      entry.thread = t;
      entry.uop = rand_uop();
      uop_info[entry.id] = entry;
      fe_queue[t].push_back(entry);
    end
  endfunction

  // Index answers follow a free-running count, so the D stage check can tell
  // that rename passed on the answer of its own R2 cycle.
  logic [15:0] cycle_count;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle_count <= '0;
    else cycle_count <= cycle_count + 1'b1;
  end

  always_comb begin
    for (int j = 0; j < GroupWidth; j++) begin
      alloc_rob_idx[j] = rob_idx_t'({cycle_count[5:0], 2'(j)});
      alloc_lq_idx[j]  = lq_idx_t'(j);
      alloc_sq_idx[j]  = sq_idx_t'(j);
    end
  end

  // Rebuilds that start while the last commits' releases are still in the
  // count or push stage, and walks that wait for them
  always_ff @(posedge clk_i) begin
    if (rst_ni && (rebuild.start || int'(u_freelist.state_q) != 0) && !u_freelist.counts_idle)
      late_release_cycles <= late_release_cycles + 1;
    if (rst_ni && int'(u_freelist.state_q) == 2 && !u_freelist.counts_idle)
      held_walk_cycles <= held_walk_cycles + 1;
  end

  // Expected shape of a group as the front end shows it
  function automatic void group_shape(int t, output int count, output int loads,
                                      output int stores, output int sched, output int half_a,
                                      output int dst_int, output int dst_fp,
                                      output int branches);
    bit seen_branch;
    count = 0;
    loads = 0;
    stores = 0;
    sched = 0;
    half_a = 0;
    dst_int = 0;
    dst_fp = 0;
    branches = 0;
    seen_branch = 0;
    for (int j = 0; j < GroupWidth; j++) begin
      nh_uop_t uop;
      uop = fe_uop[t][j];
      if (!uop.valid) break;
      if (uop.needs_ckpt && seen_branch) break;
      if (uop.needs_ckpt) seen_branch = 1;
      count++;
      branches += uop.needs_ckpt;
      loads += uop.op == OP_LOAD;
      stores += uop.op == OP_STORE;
      sched += uop.op != OP_MARKER && !uop.fe_exc;
      half_a += uop.port == PORT_BRANCH || uop.port == PORT_STORE;
      dst_int += uop.dst.valid && uop.dst.rclass == RC_INT && uop.dst.idx != 0;
      dst_fp += uop.dst.valid && uop.dst.rclass == RC_FP;
    end
  endfunction

  function automatic int live_branches(int t);
    int n;
    n = 0;
    foreach (rob[t][i]) if (rob[t][i].is_branch && !rob[t][i].resolved) n++;
    return n;
  endfunction

  // Register ownership model
  function automatic int owned_count(int t, rclass_e rclass);
    int n;
    n = 0;
    if (rclass == RC_INT) begin
      for (int r = 1; r < Cfg.int_pregs; r++) n += state_int[r] != REG_FREE && owner_int[r] == t;
    end else begin
      for (int r = 1; r < Cfg.fp_pregs; r++) n += state_fp[r] != REG_FREE && owner_fp[r] == t;
    end
    return n;
  endfunction

  function automatic int mapped_count(int t, rclass_e rclass);
    int n;
    n = 0;
    if (rclass == RC_INT) begin
      for (int r = 1; r < Cfg.int_pregs; r++) n += state_int[r] == REG_MAPPED && owner_int[r] == t;
    end else begin
      for (int r = 1; r < Cfg.fp_pregs; r++) n += state_fp[r] == REG_MAPPED && owner_fp[r] == t;
    end
    return n;
  endfunction

  function automatic void take_register(int t, preg_ref_t dst);
    if (dst.rclass == RC_INT) begin
      if (dst.idx == 0 || state_int[dst.idx] != REG_FREE)
        fail($sformatf("int p%0d handed to thread %0d is not free", dst.idx, t));
      state_int[dst.idx] = REG_FLIGHT;
      owner_int[dst.idx] = t;
      if (owned_count(t, RC_INT) > int'(quota_int()))
        fail($sformatf("thread %0d holds more int registers than its quota", t));
    end else begin
      if (dst.idx == 0 || state_fp[dst.idx] != REG_FREE)
        fail($sformatf("fp p%0d handed to thread %0d is not free", dst.idx, t));
      state_fp[dst.idx] = REG_FLIGHT;
      owner_fp[dst.idx] = t;
      if (owned_count(t, RC_FP) > int'(quota_fp()))
        fail($sformatf("thread %0d holds more fp registers than its quota", t));
    end
  endfunction

  function automatic void release_register(rclass_e rclass, preg_t idx);
    if (idx == 0) return;
    if (rclass == RC_INT) state_int[idx] = REG_FREE;
    else state_fp[idx] = REG_FREE;
  endfunction

  // A superseded mapping is free only when no committed mapping of its
  // thread still holds it
  function automatic void release_mapping(int t, rclass_e rclass, preg_t idx);
    bit held;
    held = 0;
    for (int a = 0; a < 32; a++) begin
      if (rclass == RC_INT && a != 0 && comm_int[t][a] == idx) held = 1;
      if (rclass == RC_FP && comm_fp[t][a] == idx) held = 1;
    end
    if (held && idx != 0) shared_releases++;
    if (!held) release_register(rclass, idx);
  endfunction

  // A killed eliminated move gives back nothing, its register belongs to its source
  function automatic void kill_entry(rob_entry_t entry);
    if (entry.ren.dst.valid && !entry.ren.move)
      release_register(entry.ren.dst.rclass, entry.ren.dst.idx);
  endfunction

  // Elimination decision of every lane of a taken group, made from the group
  // and the live controls alone
  function automatic void decide_moves(int t, int count, ref group_t group);
    group.thread = t;
    group.count  = count;
    for (int j = 0; j < GroupWidth; j++) begin
      nh_uop_t uop;
      bit class_on;
      bit writes;
      int source;
      uop = fe_uop[t][j];
      group.uop[j] = uop;
      group.elim[j] = 0;
      if (j >= count) continue;
      writes = uop.dst.valid && !(uop.dst.rclass == RC_INT && uop.dst.idx == 0);
      class_on = live.move.classes == MOVE_CLASS_BOTH ||
          (live.move.classes == MOVE_CLASS_INT && uop.dst.rclass == RC_INT) ||
          (live.move.classes == MOVE_CLASS_FP && uop.dst.rclass == RC_FP);
      source = -1;
      for (int i = 0; i < j; i++) begin
        nh_uop_t older;
        older = fe_uop[t][i];
        if (older.dst.valid && !(older.dst.rclass == RC_INT && older.dst.idx == 0) &&
            uop.src1.valid && older.dst.rclass == uop.src1.rclass && older.dst.idx == uop.src1.idx)
          source = i;
      end
      if (uop.is_move) moves_marked++;
      if (uop.is_move && !uop.fe_exc && live.move.enable[t] && class_on && writes) begin
        if (source >= 0 && group.elim[source]) moves_chained++;
        else group.elim[j] = 1;
      end
      if (group.elim[j]) begin
        moves_eliminated++;
        if (source >= 0) moves_fed_by_pop++;
        if (uop.src1.rclass == RC_INT && uop.src1.idx == 0) moves_from_x0++;
      end
      for (int i = 0; i < j; i++) begin
        if (group.elim[i] && ((uop.src1.valid && uop.src1 == group.uop[i].dst) ||
                              (uop.src2.valid && uop.src2 == group.uop[i].dst)))
          moves_read_in_group++;
      end
    end
  endfunction

  // R2 allocation of the group taken in the cycle before
  function automatic void check_alloc_bits(group_t group);
    logic [GroupWidth-1:0] want_int;
    logic [GroupWidth-1:0] want_fp;
    logic [GroupWidth-1:0] want_sched;
    logic [GroupWidth-1:0] want_taken;
    want_int = '0;
    want_fp = '0;
    want_sched = '0;
    want_taken = '0;
    for (int j = 0; j < group.count; j++) begin
      nh_uop_t uop;
      uop = group.uop[j];
      want_taken[j] = 1;
      want_int[j] = uop.dst.valid && uop.dst.rclass == RC_INT && uop.dst.idx != 0 && !group.elim[j];
      want_fp[j] = uop.dst.valid && uop.dst.rclass == RC_FP && !group.elim[j];
      want_sched[j] = uop.op != OP_MARKER && !uop.fe_exc && !group.elim[j];
    end
    if (int'(alloc.thread) != group.thread || alloc.uop_taken != want_taken)
      fail("R2 allocation is not the group taken");
    if (fl_pop_thread != alloc.thread || fl_pop_int != want_int || fl_pop_fp != want_fp)
      fail($sformatf("pop bits int %b fp %b, model int %b fp %b", fl_pop_int, fl_pop_fp, want_int,
                     want_fp));
    if (alloc.to_sched != want_sched)
      fail($sformatf("scheduler bits %b, model %b", alloc.to_sched, want_sched));
  endfunction

  // D stage check against the model
  function automatic void check_dispatch(int j);
    nh_ren_uop_t ren;
    fe_entry_t info;
    rob_entry_t entry;
    int t;
    int unsigned id;
    br_mask_t mask;
    preg_t model_preg;

    ren = disp_uop[j];
    id = disp_tag[j];
    t = int'(ren.thread);
    if (taken[t].size() == 0 || taken[t][0] != id) begin
      fail($sformatf("thread %0d dispatched uop %0d out of order or after a flush", t, id));
      return;
    end
    void'(taken[t].pop_front());
    info = uop_info[id];
    if (disp_payload[j] != payload_t'(id)) fail("payload does not travel with its uop");
    if (ren.op != info.uop.op || ren.dst_areg != info.uop.dst) fail("uop fields changed");
    if (ren.rob_idx != expect_rob_idx[j]) fail("ROB index not taken from the allocation answer");

    // Sources and old destination from the model map
    if (info.uop.src1.valid) begin
      model_preg = (info.uop.src1.rclass == RC_INT) ? spec_int[t][info.uop.src1.idx] :
          spec_fp[t][info.uop.src1.idx];
      if (ren.src1.idx != model_preg || !ren.src1.valid)
        fail($sformatf("uop %0d src1 p%0d, model p%0d", id, ren.src1.idx, model_preg));
    end
    if (info.uop.src2.valid) begin
      model_preg = (info.uop.src2.rclass == RC_INT) ? spec_int[t][info.uop.src2.idx] :
          spec_fp[t][info.uop.src2.idx];
      if (ren.src2.idx != model_preg || !ren.src2.valid)
        fail($sformatf("uop %0d src2 p%0d, model p%0d", id, ren.src2.idx, model_preg));
    end
    if (!expect_elim.exists(id)) begin
      fail($sformatf("uop %0d dispatched without a take", id));
    end else begin
      if (ren.move != expect_elim[id])
        fail($sformatf("uop %0d move %0b, model %0b", id, ren.move, expect_elim[id]));
      expect_elim.delete(id);
    end
    if (info.uop.dst.valid && !(info.uop.dst.rclass == RC_INT && info.uop.dst.idx == 0)) begin
      if (!ren.dst.valid || ren.dst.rclass != info.uop.dst.rclass) fail("destination missing");
      model_preg = (info.uop.dst.rclass == RC_INT) ? spec_int[t][info.uop.dst.idx] :
          spec_fp[t][info.uop.dst.idx];
      if (ren.old_dst != model_preg)
        fail($sformatf("uop %0d old_dst p%0d, model p%0d", id, ren.old_dst, model_preg));
      if (ren.move) begin
        // The destination is the source's register, which is already held
        model_preg = (info.uop.src1.rclass == RC_INT) ? spec_int[t][info.uop.src1.idx] :
            spec_fp[t][info.uop.src1.idx];
        if (!info.uop.src1.valid) model_preg = '0;
        if (ren.dst.idx != model_preg)
          fail($sformatf("move %0d dst p%0d, source maps to p%0d", id, ren.dst.idx, model_preg));
        if (model_preg != 0 && ((ren.dst.rclass == RC_INT && (state_int[model_preg] == REG_FREE ||
            owner_int[model_preg] != t)) || (ren.dst.rclass == RC_FP &&
            (state_fp[model_preg] == REG_FREE || owner_fp[model_preg] != t))))
          fail($sformatf("move %0d shares p%0d, which its thread does not hold", id, model_preg));
      end else begin
        take_register(t, ren.dst);
      end
      if (info.uop.dst.rclass == RC_INT) spec_int[t][info.uop.dst.idx] = ren.dst.idx;
      else spec_fp[t][info.uop.dst.idx] = ren.dst.idx;
    end else if (ren.dst.valid) begin
      fail("destination given to a uop without one");
    end else if (ren.move) begin
      fail("move bit on a uop without a destination");
    end

    // Branch mask holds exactly the live older checkpoints of the thread
    mask = '0;
    foreach (rob[t][i]) if (rob[t][i].is_branch && !rob[t][i].resolved) mask[rob[t][i].ren.ckpt] = 1;
    if (ren.br_mask != mask)
      fail($sformatf("uop %0d mask %h, model %h", id, ren.br_mask, mask));
    if (ren.ckpt_valid != info.uop.needs_ckpt) fail("checkpoint flag does not follow needs_ckpt");
    if (ren.ckpt_valid) begin
      for (int u = 0; u < Threads; u++) begin
        foreach (rob[u][i]) begin
          if (rob[u][i].is_branch && !rob[u][i].resolved && rob[u][i].ren.ckpt == ren.ckpt)
            fail($sformatf("checkpoint %0d given out twice", ren.ckpt));
        end
      end
      if (live_branches(t) + 1 > int'(ckpt_quota())) fail("checkpoint quota exceeded");
    end

    entry.id = id;
    entry.ren = ren;
    entry.is_branch = ren.ckpt_valid;
    entry.resolved = 1'b0;
    for (int a = 0; a < 32; a++) begin
      entry.map_int[a] = spec_int[t][a];
      entry.map_fp[a]  = spec_fp[t][a];
    end
    rob[t].push_back(entry);
    dispatched++;
  endfunction

  // The scheduler shows its room as thermometers: k uops fit in half A, and
  // k uops fit in A and B together
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int k = 1; k <= GroupWidth; k++) begin
        sched_room_a[t][k-1] = int'(sched_avail_a[t]) >= k;
        sched_room[t][k-1] = int'(sched_avail_a[t]) + int'(sched_avail_b[t]) >= k;
      end
    end
  end

  // Take check: the rename pick must fit the room it was shown
  function automatic void check_take();
    int t;
    int count, loads, stores, sched, half_a, dst_int, dst_fp, branches;
    t = int'(fe_take_thread);
    if (t >= Threads || !live.active[t] || thread_stop[t] || !fe_valid[t])
      fail("group taken from a thread that may not rename");
    for (int f = 0; f < NumFlushes; f++)
      if (flush[f].valid && flush[f].thread == fe_take_thread) fail("group taken during a flush");
    group_shape(t, count, loads, stores, sched, half_a, dst_int, dst_fp, branches);
    if (int'(fe_take_count) != count)
      fail($sformatf("take count %0d, expected %0d", fe_take_count, count));
    if (count > int'(rob_avail[t]) || loads > int'(lq_avail[t]) || stores > int'(sq_avail[t]) ||
        half_a > int'(sched_avail_a[t]) || sched > int'(sched_avail_a[t]) + int'(sched_avail_b[t]) ||
        dst_int > int'(fl_avail_int[t]) || dst_fp > int'(fl_avail_fp[t]))
      fail("group taken without room");
    decide_moves(t, count, r1_group);
    r1_group_valid = 1;
    for (int j = 0; j < count; j++) begin
      taken[t].push_back(fe_queue[t][j].id);
      expect_elim[fe_queue[t][j].id] = r1_group.elim[j];
    end
    for (int j = 0; j < count; j++) void'(fe_queue[t].pop_front());
  endfunction

  // Front end, room and commit drivers
  task automatic drive_inputs();
    // The controls change under a running group now and then, as at NH_COMMIT
    if ($urandom % 300 == 0) live.move <= rand_move_ctrl();
    for (int t = 0; t < Threads; t++) begin
      fe_refill(t);
      fe_valid[t] <= running && live.active[t] && ($urandom % 100 < 85);
      for (int j = 0; j < GroupWidth; j++) begin
        fe_uop[t][j] <= fe_queue[t][j].uop;
        fe_payload[t][j] <= payload_t'(fe_queue[t][j].id);
        fe_tag[t][j] <= fe_tag_t'(fe_queue[t][j].id);
      end
      // A group sometimes ends early
      if ($urandom % 4 == 0) begin
        int cut;
        cut = 1 + $urandom % (GroupWidth - 1);
        for (int j = cut; j < GroupWidth; j++) fe_uop[t][j].valid <= 1'b0;
      end
      // The ROB answer assumes a whole group in R2, which is never more than the real room
      begin
        int used;
        used = rob[t].size() + int'(alloc_count_q[t]) + GroupWidth;
        rob_avail[t] <= (used >= int'(RobCap)) ? '0 : cap_t'(int'(RobCap) - used);
      end
      lq_avail[t] <= ($urandom % 100 < stall_pct) ? cap_t'($urandom % 3) : cap_t'(8);
      sq_avail[t] <= ($urandom % 100 < stall_pct) ? cap_t'($urandom % 3) : cap_t'(8);
      sched_avail_a[t] <= ($urandom % 100 < stall_pct) ? cap_t'($urandom % 4) : cap_t'(12);
      sched_avail_b[t] <= ($urandom % 100 < stall_pct) ? cap_t'($urandom % 4) : cap_t'(12);
    end
  endtask

  task automatic drive_commit_and_flush(bit normal);
    nh_commit_t [CommitWidth-1:0] slots;
    nh_flush_t [NumFlushes-1:0] flushes;
    nh_resolve_t [NumResolves-1:0] resolve_slots;
    int slot;
    int flush_count;
    int resolve_count;
    int start;
    bit [Threads-1:0] flushed;

    slots = '0;
    flushes = '0;
    resolve_slots = '0;
    slot = 0;
    flush_count = 0;
    resolve_count = 0;
    flushed = '0;
    start = $urandom % Threads;

    // Commit in program order per thread, up to four in all
    for (int k = 0; k < Threads; k++) begin
      int t;
      int n;
      t = (start + k) % Threads;
      n = $urandom % 4;
      while (n > 0 && slot < CommitWidth && rob[t].size() > 0) begin
        rob_entry_t head;
        head = rob[t][0];
        if (head.is_branch && !head.resolved) break;
        if (rob[t].size() < 6 && running && $urandom % 3 != 0) break;
        slots[slot].valid = 1'b1;
        slots[slot].thread = thread_t'(t);
        slots[slot].op = head.ren.op;
        slots[slot].dst_areg = head.ren.dst_areg;
        slots[slot].dst = head.ren.dst;
        slots[slot].old_dst = head.ren.old_dst;
        slots[slot].move = head.ren.move;
        moves_committed += head.ren.move;
        if (head.ren.dst.valid) begin
          if (head.ren.dst.rclass == RC_INT) begin
            comm_int[t][head.ren.dst_areg.idx] = head.ren.dst.idx;
            if (head.ren.dst.idx != 0) state_int[head.ren.dst.idx] = REG_MAPPED;
          end else begin
            comm_fp[t][head.ren.dst_areg.idx] = head.ren.dst.idx;
            if (head.ren.dst.idx != 0) state_fp[head.ren.dst.idx] = REG_MAPPED;
          end
          release_mapping(t, head.ren.dst.rclass, head.ren.old_dst);
        end
        void'(rob[t].pop_front());
        slot++;
        n--;
        commits++;
      end
    end

    // Resolve or mispredict live branches, flush whole threads now and then
    for (int k = 0; k < Threads; k++) begin
      int t;
      t = (start + k) % Threads;
      if (normal && flush_count < NumFlushes && rob[t].size() > 0 && $urandom % 400 == 0) begin
        flushes[flush_count].valid = 1'b1;
        flushes[flush_count].thread = thread_t'(t);
        flushes[flush_count].kind = FLUSH_THREAD;
        flush_count++;
        flushed[t] = 1;
        thread_flushes++;
        while (rob[t].size() > 0) kill_entry(rob[t].pop_back());
        spec_int[t] = comm_int[t];
        spec_fp[t] = comm_fp[t];
        continue;
      end
      foreach (rob[t][i]) begin
        if (rob[t][i].is_branch && !rob[t][i].resolved && (!normal || $urandom % 6 == 0)) begin
          if (normal && flush_count < NumFlushes && $urandom % 5 == 0) begin
            flushes[flush_count].valid = 1'b1;
            flushes[flush_count].thread = thread_t'(t);
            flushes[flush_count].kind = FLUSH_BRANCH;
            flushes[flush_count].ckpt = rob[t][i].ren.ckpt;
            flush_count++;
            flushed[t] = 1;
            branch_flushes++;
            rob[t][i].resolved = 1'b1;
            spec_int[t] = rob[t][i].map_int;
            spec_fp[t] = rob[t][i].map_fp;
            while (rob[t].size() > i + 1) kill_entry(rob[t].pop_back());
            break;
          end else if (resolve_count < NumResolves) begin
            resolve_slots[resolve_count].valid = 1'b1;
            resolve_slots[resolve_count].thread = thread_t'(t);
            resolve_slots[resolve_count].ckpt = rob[t][i].ren.ckpt;
            resolve_count++;
            resolves++;
            rob[t][i].resolved = 1'b1;
          end
        end
      end
    end

    // Redirect the front end of every flushed thread
    for (int t = 0; t < Threads; t++) begin
      if (flushed[t]) begin
        fe_queue[t].delete();
        taken[t].delete();
      end
    end

    commit  <= slots;
    flush   <= flushes;
    resolve <= resolve_slots;
  endtask

  // A group without a branch that fits its room must not be left waiting
  function automatic void check_no_stall();
    bit could_take;
    could_take = 0;
    for (int t = 0; t < Threads; t++) begin
      int count, loads, stores, sched, half_a, dst_int, dst_fp, branches;
      bit flushed;
      flushed = 0;
      for (int f = 0; f < NumFlushes; f++)
        if (flush[f].valid && flush[f].thread == thread_t'(t)) flushed = 1;
      group_shape(t, count, loads, stores, sched, half_a, dst_int, dst_fp, branches);
      if (live.active[t] && !thread_stop[t] && fe_valid[t] && !flushed && count > 0 &&
          branches == 0 && count <= int'(rob_avail[t]) && loads <= int'(lq_avail[t]) &&
          stores <= int'(sq_avail[t]) && half_a <= int'(sched_avail_a[t]) &&
          sched <= int'(sched_avail_a[t]) + int'(sched_avail_b[t]) &&
          dst_int <= int'(fl_avail_int[t]) && dst_fp <= int'(fl_avail_fp[t]))
        could_take = 1;
    end
    if (could_take && !fe_take_valid) fail("a group that fits was left waiting");
  endfunction

  // The predictor's select names the taken thread, and R2 allocates for the
  // thread it selected in the cycle before
  function automatic void check_select();
    logic [Threads-1:0] expected;
    expected = '0;
    if (fe_take_valid) expected[int'(fe_take_thread)] = 1'b1;
    if (r1_select !== expected)
      fail($sformatf("R1 select %b, taken thread %0d valid %0b", r1_select, fe_take_thread,
                     fe_take_valid));
    if (alloc.valid && !r1_select_q[int'(alloc.thread)])
      fail($sformatf("R2 allocates for thread %0d, R1 selected %b", alloc.thread, r1_select_q));
    r1_select_q = r1_select;
  endfunction

  task automatic sample_outputs();
    group_t r2_group;
    bit r2_group_valid;
    r2_group = r1_group;
    r2_group_valid = r1_group_valid;
    r1_group_valid = 0;
    for (int j = 0; j < GroupWidth; j++) if (disp_uop[j].valid) check_dispatch(j);
    if (alloc.valid) begin
      if (!r2_group_valid) fail("R2 allocation without a take");
      else check_alloc_bits(r2_group);
    end
    check_no_stall();
    check_select();
    if (fe_take_valid) check_take();
    for (int t = 0; t < Threads; t++) alloc_count_q[t] = 0;
    if (alloc.valid) begin
      alloc_count_q[alloc.thread] = $countones(alloc.uop_valid);
      for (int j = 0; j < GroupWidth; j++) expect_rob_idx[j] = alloc_rob_idx[j];
    end
  endtask

  // One cycle: check what the units did, then drive the next inputs
  task automatic step(bit normal);
    @(posedge clk_i);
    sample_outputs();
    drive_inputs();
    drive_commit_and_flush(normal);
  endtask

  // Quiescent ownership check: a drained thread owns exactly its mapped
  // registers and the rest of its quota is free in its list.
  task automatic check_drained();
    for (int t = 0; t < Threads; t++) begin
      if (!live.active[t]) continue;
      if (int'(fl_avail_int[t]) != int'(quota_int()) - mapped_count(t, RC_INT))
        fail($sformatf("thread %0d int list holds %0d, expected %0d", t, fl_avail_int[t],
                       int'(quota_int()) - mapped_count(t, RC_INT)));
      if (int'(fl_avail_fp[t]) != int'(quota_fp()) - mapped_count(t, RC_FP))
        fail($sformatf("thread %0d fp list holds %0d, expected %0d", t, fl_avail_fp[t],
                       int'(quota_fp()) - mapped_count(t, RC_FP)));
    end
  endtask

  // Without settle, the rebuild that follows starts right after the last
  // commit, and only the check after the rebuild counts the registers.
  task automatic drain(bit settle);
    running = 1'b0;
    thread_stop <= '1;
    for (int guard = 0; guard < 600; guard++) begin
      bit empty;
      step(0);
      empty = guard > 4;
      for (int t = 0; t < Threads; t++) if (rob[t].size() != 0) empty = 0;
      if (empty) break;
      if (guard == 599) fail("drain did not finish");
    end
    if (!settle) return;
    // The last commit's releases reach the lists two cycles after the
    // commit, and the free count sampled here shows them a cycle later
    step(0);
    step(0);
    step(0);
    step(0);
    check_drained();
  endtask

  // Mode change: continuing threads keep their committed maps, every other
  // thread of the new mode starts from register 0.
  task automatic reconfigure(smt_mode_e mode, sched_policy_e policy, bit first);
    logic [MaxThreads-1:0] keep;
    logic [MaxThreads-1:0] new_active;
    new_active = nh_active_mask(mode);
    keep = first ? '0 : (live.active & new_active);
    if (!first && $urandom % 3 == 0) keep = '0;
    $display("%0t: mode %s keep %b policy %s", $time, mode.name(), keep, policy.name());
    if (keep != '0) kept_rebuilds++;
    for (int t = 0; t < Threads; t++) begin
      if (!keep[t]) begin
        for (int r = 1; r < Cfg.int_pregs; r++)
          if (state_int[r] != REG_FREE && owner_int[r] == t) state_int[r] = REG_FREE;
        for (int r = 1; r < Cfg.fp_pregs; r++)
          if (state_fp[r] != REG_FREE && owner_fp[r] == t) state_fp[r] = REG_FREE;
        for (int a = 0; a < 32; a++) begin
          comm_int[t][a] = '0;
          comm_fp[t][a]  = '0;
          spec_int[t][a] = '0;
          spec_fp[t][a]  = '0;
        end
      end
    end
    step(0);
    live.smt_mode <= mode;
    live.active <= new_active;
    live.sched_policy <= policy;
    live.move <= rand_move_ctrl();
    rebuild.start <= 1'b1;
    rebuild.keep <= keep;
    for (int t = 0; t < Threads; t++) restart[t] <= new_active[t] && !keep[t];
    step(0);
    rebuild.start <= 1'b0;
    restart <= '0;
    for (int guard = 0; guard < 300; guard++) begin
      step(0);
      if (rebuild_done) break;
      if (guard == 299) fail("rebuild did not finish");
    end
    step(0);
    step(0);
    step(0);
    check_drained();
    thread_stop <= '0;
    running = 1'b1;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step(1);
  endtask

  initial begin
    smt_mode_e modes[3];
    int unsigned phases;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    modes = '{SMT1, SMT2, SMT4};
    phases = 8;

    live = '0;
    live.smt_mode = SMT1;
    live.active = nh_active_mask(SMT1);
    for (int t = 0; t < MaxThreads; t++) live.cap_rob[t] = cap_t'(RobCap);
    thread_stop = '1;
    restart = '0;
    fe_valid = '0;
    fe_uop = '0;
    r1_select_q = '0;
    commit = '0;
    flush = '0;
    resolve = '0;
    rebuild = '0;
    lq_avail = '0;
    sq_avail = '0;
    sched_avail_a = '0;
    sched_avail_b = '0;
    for (int t = 0; t < Threads; t++) begin
      for (int a = 0; a < 32; a++) begin
        spec_int[t][a] = '0;
        spec_fp[t][a]  = '0;
        comm_int[t][a] = '0;
        comm_fp[t][a]  = '0;
      end
      alloc_count_q[t] = 0;
      rob_counter[t] = 0;
    end
    for (int r = 0; r < Cfg.int_pregs; r++) state_int[r] = REG_FREE;
    for (int r = 0; r < Cfg.fp_pregs; r++) state_fp[r] = REG_FREE;

    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    reconfigure(Threads > 2 ? SMT4 : SMT2, POLICY_ROUND_ROBIN, 1);
    for (int p = 0; p < int'(phases); p++) begin
      stall_pct = (p % 2 == 0) ? 5 : 40;
      run(1500);
      drain(p % 2 == 0);
      reconfigure(modes[$urandom % (Threads > 2 ? 3 : 2)],
                  ($urandom % 2) ? POLICY_OCCUPANCY : POLICY_ROUND_ROBIN, 0);
    end
    run(1500);
    drain(1);

    $display("dispatched %0d committed %0d resolves %0d branch flushes %0d thread flushes %0d",
             dispatched, commits, resolves, branch_flushes, thread_flushes);
    $display("rebuild cycles with releases in flight %0d, walk held %0d", late_release_cycles,
             held_walk_cycles);
    $display("moves marked %0d eliminated %0d committed %0d, from x0 %0d, fed by a pop %0d",
             moves_marked, moves_eliminated, moves_committed, moves_from_x0, moves_fed_by_pop);
    $display("moves left to execute after an eliminated source %0d, read in group %0d",
             moves_chained, moves_read_in_group);
    $display("releases of a register still shared %0d", shared_releases);
    if (moves_eliminated < 500 || moves_committed < 200 || moves_chained < 10 ||
        moves_from_x0 < 10 || moves_fed_by_pop < 10 || moves_read_in_group < 10 ||
        shared_releases < 50)
      fail("too few eliminated moves of some kind");
    if (commits < 5000) fail("too little progress");
    if (branch_flushes < 20 || thread_flushes < 3) fail("too few flushes exercised");
    if (kept_rebuilds == 0) fail("no rebuild kept a committed map");
    if (late_release_cycles == 0) fail("no rebuild started with releases in flight");
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
