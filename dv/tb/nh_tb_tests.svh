// Test bodies, included in nh_tb_top

// One program per used thread, run to its exit and checked
task automatic run_random(smt_mode_e mode, int length);
  bit used  [Threads];
  int count;
  count = mode == SMT1 ? 1 : mode == SMT2 ? 2 : 4;
  if (mode != SMT1) set_mode(mode);
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < count;
    gen[t].length = length;
    if (used[t]) gen[t].gen_random(t);
  end
  start_programs(used);
  wait_programs(200000);
  finish_check();
endtask

function automatic void mix(int alu, int mul, int div, int load, int store, int branch, int jump,
                            int fp, int fence, int amo, int lrsc, int marker, int exc);
  for (int t = 0; t < Threads; t++) begin
    gen[t].weight[K_ALU] = alu;
    gen[t].weight[K_MUL] = mul;
    gen[t].weight[K_DIV] = div;
    gen[t].weight[K_LOAD] = load;
    gen[t].weight[K_STORE] = store;
    gen[t].weight[K_BRANCH] = branch;
    gen[t].weight[K_JUMP] = jump;
    gen[t].weight[K_FP] = fp;
    gen[t].weight[K_FENCE] = fence;
    gen[t].weight[K_AMO] = amo;
    gen[t].weight[K_LRSC] = lrsc;
    gen[t].weight[K_MARKER] = marker;
    gen[t].weight[K_EXC] = exc;
    gen[t].use_fp = fp > 0;
  end
endfunction

function automatic void window(int bytes);
  for (int t = 0; t < Threads; t++) gen[t].addr_window = bytes;
endfunction

// Share of the random and mode-change programs' picks that are loops of store-load pairs
localparam int PairLoopPct = 5;

function automatic void pair_loops(int pct);
  for (int t = 0; t < Threads; t++) gen[t].pair_loop_pct = pct;
endfunction

// Renames and commits per cycle over the middle of an independent stream
task automatic run_throughput(smt_mode_e mode, real min_commits, real min_renames);
  bit used[Threads];
  int count;
  longint unsigned total;
  longint unsigned window_begin;
  longint unsigned renamed_begin;
  longint unsigned committed_begin;
  count = mode == SMT1 ? 1 : mode == SMT2 ? 2 : 4;
  if (mode != SMT1) set_mode(mode);
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < count;
    if (used[t]) gen[t].gen_throughput(t, 2000 / count);
  end
  total = 0;
  for (int t = 0; t < count; t++) total += longint'(gen[t].code.size());
  start_programs(used);

  wait (committed_uops >= total / 5 || cycle > 100000);
  window_begin = cycle;
  renamed_begin = renamed_uops;
  committed_begin = committed_uops;
  wait (committed_uops >= total * 4 / 5 || cycle > 100000);
  target_min("commits_per_cycle",
             real'(committed_uops - committed_begin) / real'(cycle - window_begin), min_commits);
  if (min_renames > 0)
    target_min("renames_per_cycle",
               real'(renamed_uops - renamed_begin) / real'(cycle - window_begin), min_renames);
  wait_programs(100000);
  finish_check();
endtask

task automatic run_apb_access();
  logic [31:0] value;
  bit err;
  apb_addr_t mdp_offsets[3];
  mdp_offsets = '{NH_CNT_MDP_LOAD_WAIT_OFS, NH_CNT_MDP_STORE_WAIT_OFS, NH_CNT_MDP_TRAIN_DROP_OFS};

  // Shadow registers read back what was written
  nh_cfg_write(NH_SCHED_POLICY, 32'(POLICY_OCCUPANCY));
  nh_cfg_read(NH_SCHED_POLICY, value);
  if (value[0] != POLICY_OCCUPANCY) nh_tb_log::error("NH_SCHED_POLICY does not read back");
  for (int t = 0; t < Threads; t++) begin
    nh_cfg_write(NH_CAP_ROB(t), 32'(40 + t));
    nh_cfg_read(NH_CAP_ROB(t), value);
    if (value[7:0] != 8'(40 + t))
      nh_tb_log::error($sformatf("NH_CAP_ROB(%0d) reads %0d", t, value));
    nh_cfg_write(NH_DRAIN(t), 32'(DRAIN_REGION_RETAIN));
    nh_cfg_read(NH_DRAIN(t), value);
    if (value[1:0] != DRAIN_REGION_RETAIN)
      nh_tb_log::error($sformatf("NH_DRAIN(%0d) reads %0d", t, value));
  end

  // Unmapped address and reserved values are refused and change nothing
  apb_transfer(1, 12'hFF0, 32'h1, value, err);
  if (!err) nh_tb_log::error("write to an unmapped address was not refused");
  apb_transfer(0, 12'hFF0, '0, value, err);
  if (!err) nh_tb_log::error("read of an unmapped address was not refused");
  nh_cfg_write(NH_SMT_MODE, 32'(SMT2));
  apb_transfer(1, NH_SMT_MODE, 32'd3, value, err);
  if (!err) nh_tb_log::error("reserved SMT mode 3 was not refused");
  nh_cfg_read(NH_SMT_MODE, value);
  if (value[2:0] != 3'(SMT2)) nh_tb_log::error("refused write changed NH_SMT_MODE");
  apb_transfer(1, NH_DRAIN(0), 32'd3, value, err);
  if (!err) nh_tb_log::error("reserved drain policy 3 was not refused");

  // NH_MDP_CTRL reads back, refuses a reserved interval, and is left at 0
  // so that the NH_COMMIT below keeps the predictor off
  nh_cfg_write(NH_MDP_CTRL, 32'h0000_0C03);
  apb_transfer(1, NH_MDP_CTRL, 32'h0000_0701, value, err);
  if (!err) nh_tb_log::error("reserved predictor interval 7 was not refused");
  nh_cfg_read(NH_MDP_CTRL, value);
  if (value != 32'h0000_0C03) nh_tb_log::error($sformatf("NH_MDP_CTRL reads %0h", value));
  nh_cfg_write(NH_MDP_CTRL, 32'h0);

  // Writes to the status and counter registers are refused
  apb_transfer(1, NH_STATUS, 32'h1, value, err);
  if (!err) nh_tb_log::error("write to NH_STATUS was not refused");
  apb_transfer(1, NH_CNT_COMMIT(0), 32'h1234, value, err);
  if (!err) nh_tb_log::error("write to NH_CNT_COMMIT(0) was not refused");
  apb_transfer(1, NH_CNT_SB_STALL(Threads - 1), 32'h1234, value, err);
  if (!err) nh_tb_log::error("write to NH_CNT_SB_STALL(3) was not refused");

  // NH_COMMIT while busy is refused
  wait_not_busy(200);
  nh_cfg_write(NH_COMMIT, 1);
  apb_transfer(1, NH_COMMIT, 32'd1, value, err);
  nh_cfg_read(NH_STATUS, value);
  if (value[StatusBusyBit] && !err) nh_tb_log::error("NH_COMMIT while busy was not refused");
  wait_config_done(400);
  for (int t = 0; t < Threads; t++) begin
    nh_cfg_read(NH_CNT_COMMIT(t), value);
    nh_cfg_read(NH_CNT_SB_STALL(t), value);
  end

  // The predictor counters read 0 while every thread is disabled
  for (int t = 0; t < Threads; t++) begin
    apb_addr_t base;
    base = NH_MDP_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE;
    foreach (mdp_offsets[k]) begin
      apb_transfer(0, base + mdp_offsets[k], '0, value, err);
      if (err || value != 0)
        nh_tb_log::error($sformatf("predictor counter %0h reads %0h, error %0b", base +
                                   mdp_offsets[k], value, err));
      apb_transfer(1, base + mdp_offsets[k], 32'h1, value, err);
      if (!err) nh_tb_log::error($sformatf("write to predictor counter %0h was not refused",
                                           base + mdp_offsets[k]));
    end
  end
endtask

// Header values printed by the C program, compared with the package
task automatic run_regs_header();
  string path;
  int file;
  string name;
  int value;
  int found;
  if (!$value$plusargs("HDR_DUMP=%s", path)) begin
    nh_tb_log::error("regs_header needs +HDR_DUMP=file");
    return;
  end
  file = $fopen(path, "r");
  if (file == 0) begin
    nh_tb_log::error($sformatf("cannot open %s", path));
    return;
  end
  found = 0;
  while ($fscanf(
      file, "%s %h", name, value
  ) == 2) begin
    int expected;
    expected = -1;
    unique case (name)
      "NH_SMT_MODE": expected = int'(NH_SMT_MODE);
      "NH_SCHED_POLICY": expected = int'(NH_SCHED_POLICY);
      "NH_COMMIT": expected = int'(NH_COMMIT);
      "NH_STATUS": expected = int'(NH_STATUS);
      "NH_MDP_CTRL": expected = int'(NH_MDP_CTRL);
      "NH_MDP_ENABLE(0)": expected = 1 << MdpCtrlEnableLsb;
      "NH_MDP_INTERVAL(24)": expected = 24 << MdpCtrlIntervalLsb;
      "NH_MOVE_CTRL": expected = int'(NH_MOVE_CTRL);
      "NH_MOVE_ENABLE(0)": expected = 1 << MoveCtrlEnableLsb;
      "NH_MOVE_CLASS(MOVE_CLASS_FP)": expected = int'(MOVE_CLASS_FP) << MoveCtrlClassLsb;
      "MOVE_CLASS_BOTH": expected = int'(MOVE_CLASS_BOTH);
      "MOVE_CLASS_INT": expected = int'(MOVE_CLASS_INT);
      "MOVE_CLASS_FP": expected = int'(MOVE_CLASS_FP);
      "SMT1": expected = int'(SMT1);
      "SMT2": expected = int'(SMT2);
      "SMT4": expected = int'(SMT4);
      "DRAIN_STRICT": expected = int'(DRAIN_STRICT);
      "DRAIN_REGION": expected = int'(DRAIN_REGION);
      "DRAIN_REGION_RETAIN": expected = int'(DRAIN_REGION_RETAIN);
      "ROUND_ROBIN": expected = int'(POLICY_ROUND_ROBIN);
      "OCCUPANCY": expected = int'(POLICY_OCCUPANCY);
      default: begin
        for (int t = 0; t < Threads; t++) begin
          if (name == $sformatf("NH_CAP_ROB(%0d)", t)) expected = int'(NH_CAP_ROB(t));
          if (name == $sformatf("NH_CAP_LQ(%0d)", t)) expected = int'(NH_CAP_LQ(t));
          if (name == $sformatf("NH_CAP_SQ(%0d)", t)) expected = int'(NH_CAP_SQ(t));
          if (name == $sformatf("NH_CAP_SCHED(%0d)", t)) expected = int'(NH_CAP_SCHED(t));
          if (name == $sformatf("NH_CAP_SB(%0d)", t)) expected = int'(NH_CAP_SB(t));
          if (name == $sformatf("NH_DRAIN(%0d)", t)) expected = int'(NH_DRAIN(t));
          if (name == $sformatf("NH_CNT_COMMIT(%0d)", t)) expected = int'(NH_CNT_COMMIT(t));
          if (name == $sformatf("NH_CNT_SB_STALL(%0d)", t)) expected = int'(NH_CNT_SB_STALL(t));
          if (name == $sformatf("NH_CNT_MOVE_ELIM(%0d)", t)) expected = int'(NH_CNT_MOVE_ELIM(t));
          if (name == $sformatf("NH_CNT_MDP_LOAD_WAIT(%0d)", t))
            expected = int'(apb_addr_t'(NH_MDP_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE +
                                        NH_CNT_MDP_LOAD_WAIT_OFS));
          if (name == $sformatf("NH_CNT_MDP_STORE_WAIT(%0d)", t))
            expected = int'(apb_addr_t'(NH_MDP_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE +
                                        NH_CNT_MDP_STORE_WAIT_OFS));
          if (name == $sformatf("NH_CNT_MDP_TRAIN_DROP(%0d)", t))
            expected = int'(apb_addr_t'(NH_MDP_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE +
                                        NH_CNT_MDP_TRAIN_DROP_OFS));
        end
      end
    endcase
    if (expected < 0) nh_tb_log::error($sformatf("header dump: unknown name %s", name));
    else if (expected != value)
      nh_tb_log::error($sformatf("header %s = %0h, package %0h", name, value, expected));
    found++;
  end
  $fclose(file);
  if (found < 15 + 11 * Threads) nh_tb_log::error($sformatf("header dump has %0d values", found));
endtask

// Quiesce and rebuild while traffic and backpressure run, with its completion time
task automatic run_mode_change(smt_mode_e from_mode, smt_mode_e to_mode);
  bit used[Threads];
  longint unsigned begin_cycle;
  int count;
  count = from_mode == SMT1 ? 1 : from_mode == SMT2 ? 2 : 4;
  if (from_mode != SMT1) set_mode(from_mode);
  nh_tb_knobs::ld_miss_pct = 10;
  nh_tb_knobs::st_miss_pct = 10;
  nh_tb_knobs::pred_random_pct = 20;
  for (int t = 0; t < Threads; t++) begin
    used[t] = t < count;
    gen[t].length = 2000;
    if (used[t]) gen[t].gen_random(t);
  end
  backpressure_start();
  start_programs(used);
  repeat (300) @(posedge clk);
  nh_cfg_write(NH_SMT_MODE, 32'(to_mode));
  wait_not_busy(200);
  for (int t = 0; t < Threads; t++)
  if (used[t] && thread_done[t])
    nh_tb_log::error($sformatf("thread %0d ended before the mode change", t));
  nh_cfg_write(NH_COMMIT, 1);
  begin_cycle = apb_access_cycle;
  finish_reconfig(begin_cycle);

  // Threads outside the new mode end at the quiesce, with every committed store performed
  for (int t = 0; t < Threads; t++) begin
    if (used[t] && t >= (to_mode == SMT1 ? 1 : to_mode == SMT2 ? 2 : 4)) begin
      thread_used[t] = 0;
      ref_model.stop_thread(t);
    end
  end
  wait_programs(200000);
  backpressure_check();
  finish_check();
endtask

// In-order run of the generated programs on the testbench's own execute helpers,
// compared with the reference. It checks the models and programs, not the design.
task automatic run_model_crosscheck(int programs);
  for (int n = 0; n < programs; n++) begin
    bit used[Threads];
    xdata_t xreg[32];
    xdata_t freg[32];
    longint unsigned pc;
    int steps;
    nh_tb_mem::clear();
    mix(40, 5, 3, 15, 12, 8, 3, 6, 1, 2, 2, 2, 2);
    gen[0].length = 400;
    gen[0].gen_random(0);
    for (int t = 0; t < Threads; t++) used[t] = 0;
    start_programs(used);
    ref_model.load_image(0, write_image(), gen[0].entry);
    ref_model.set_strict(0, 1);
    u_fe.stop_all();
    foreach (xreg[r]) xreg[r] = 0;
    foreach (freg[r]) freg[r] = 0;
    pc = gen[0].entry;
    steps = 0;
    while (pc != gen[0].exit_pc && steps < 20000) begin
      logic [31:0] insn;
      nh_uop_t uop;
      nh_tb_payload_t payload;
      xdata_t a;
      xdata_t b;
      xdata_t result;
      xdata_t next_pc;
      bit trapped;
      int cause;
      bit store_now;
      longint unsigned store_addr;
      byte unsigned store_mask;
      xdata_t store_data;
      store_now = 0;
      steps++;
      insn = nh_tb_mem::read32(pc);
      uop = nh_tb_decode(insn);
      payload.insn = insn;
      payload.pc = pc;
      payload.pred_next = pc + 4;
      a = uop.src1.valid ? (uop.src1.rclass == RC_FP ? freg[uop.src1.idx] : xreg[uop.src1.idx]) : '0;
      b = uop.src2.valid ? (uop.src2.rclass == RC_FP ? freg[uop.src2.idx] : xreg[uop.src2.idx]) : '0;
      trapped = uop.fe_exc;
      cause = int'(uop.fe_cause);
      next_pc = pc + 4;
      result = '0;
      if (!trapped && uop.op inside {OP_LOAD, OP_STORE, OP_AMO, OP_LR, OP_SC}) begin
        longint unsigned addr;
        bit is_store;
        is_store = uop.op != OP_LOAD && uop.op != OP_LR;
        addr = a + (uop.op == OP_LOAD ? imm_i(insn) : uop.op == OP_STORE ? imm_s(insn) : 64'd0);
        if (addr % 64'(size_bytes(uop.size)) != 0) begin
          trapped = 1;
          cause   = is_store ? CauseStoreMisaligned : CauseLoadMisaligned;
        end else if (addr >= nh_tb_knobs::fault_lo && addr < nh_tb_knobs::fault_hi) begin
          trapped = 1;
          cause   = is_store ? CauseStoreFault : CauseLoadFault;
        end else begin
          xdata_t old_value;
          xdata_t new_value;
          bit write;
          old_value =
              load_extract(nh_tb_mem::read64(addr & ~64'd7), addr[2:0], uop.size, uop.mem_unsigned);
          write = 0;
          new_value = b;
          unique case (uop.op)
            OP_LOAD:  result = old_value;
            OP_STORE: write = 1;
            OP_LR: begin
              result = old_value;
              nh_tb_resv::valid[0] = 1;
              nh_tb_resv::addr[0] = addr;
            end
            OP_SC: begin
              write = nh_tb_resv::valid[0] && nh_tb_resv::addr[0] == addr;
              result = write ? 0 : 1;
              nh_tb_resv::valid[0] = 0;
            end
            default: begin
              xdata_t sb;
              result = old_value;
              write = 1;
              sb = uop.size == SIZE_W ? sext32(b[31:0]) : b;
              unique case (insn[31:27])
                5'b00000: new_value = old_value + b;
                5'b00001: new_value = b;
                5'b00100: new_value = old_value ^ b;
                5'b01100: new_value = old_value & b;
                5'b01000: new_value = old_value | b;
                5'b10000: new_value = $signed(old_value) < $signed(sb) ? old_value : sb;
                5'b10100: new_value = $signed(old_value) < $signed(sb) ? sb : old_value;
                5'b11000:
                new_value = (uop.size == SIZE_W ? old_value[31:0] < sb[31:0] :
                                       old_value < sb) ? old_value : sb;
                default:
                new_value = (uop.size == SIZE_W ? old_value[31:0] < sb[31:0] :
                                      old_value < sb) ? sb : old_value;
              endcase
            end
          endcase
          if (write) begin
            byte unsigned mask;
            xdata_t lanes;
            mask  = nh_byte_mask(uop.size, addr[2:0]);
            lanes = new_value << (8 * addr[2:0]);
            nh_tb_mem::write_masked(addr & ~64'd7, mask, lanes);
            if (uop.op == OP_STORE) begin
              store_addr = addr & ~64'd7;
              store_mask = mask;
              store_data = lanes;
              store_now  = 1;
            end
          end
        end
      end else if (!trapped) begin
        nh_tb_execute(payload, a, b, result, next_pc);
      end
      if (trapped) begin
        ref_model.check_trap(0, pc, cause);
        pc = pc + 4;
      end else begin
        if (uop.dst.valid) begin
          if (uop.dst.rclass == RC_FP) freg[uop.dst.idx] = result;
          else xreg[uop.dst.idx] = result;
        end
        ref_model.check_commit(0, pc, uop.dst.valid, uop.dst.rclass == RC_FP, int'(uop.dst.idx),
                               result);
        if (store_now) ref_model.store_performed(0, store_addr, store_mask, store_data);
        pc = next_pc;
      end
    end
    if (pc != gen[0].exit_pc) nh_tb_log::error($sformatf("program %0d did not reach its exit", n));
    ref_model.check_trap(0, pc, CauseEcall);
    finish_check();
    @(posedge clk);
  end
endtask

// Linked RV64 programs from +RV64=<hex>,<thread>[,<hex>,<thread>...], each started at the
// slot base of its thread. The mode follows the highest thread used.
localparam longint unsigned Rv64SlotBase = 64'h8000_0000;
localparam longint unsigned Rv64SlotSize = 64'h0004_0000;
localparam longint unsigned Rv64StepLimit = 64'd5_000_000;

task automatic run_rv64();
  string spec;
  string fields[$];
  string images[Threads];
  bit used[Threads];
  int highest;
  nh_ref_model loader;

  if (!$value$plusargs("RV64=%s", spec)) begin
    nh_tb_log::error("rv64: no +RV64=<hex>,<thread> given");
    return;
  end
  begin
    int from;
    from = 0;
    for (int i = 0; i <= spec.len(); i++) begin
      if (i == spec.len() || spec[i] == ",") begin
        fields.push_back(spec.substr(from, i - 1));
        from = i + 1;
      end
    end
  end
  if (fields.size() % 2 != 0) begin
    nh_tb_log::error($sformatf("rv64: %s is not a list of <hex>,<thread> pairs", spec));
    return;
  end

  highest = 0;
  for (int t = 0; t < Threads; t++) used[t] = 0;
  for (int k = 0; k < fields.size(); k += 2) begin
    int t;
    t = fields[k+1].atoi();
    if (t < 0 || t >= Threads || used[t] || fields[k+1] != $sformatf("%0d", t)) begin
      nh_tb_log::error($sformatf("rv64: bad or repeated thread %s", fields[k+1]));
      return;
    end
    used[t]   = 1;
    images[t] = fields[k];
    if (t > highest) highest = t;
  end

  // Words of every image into the testbench memory
  loader = new(Threads);
  for (int t = 0; t < Threads; t++) if (used[t]) loader.load_image(t, images[t], 0);
  if (loader.errors() != 0) begin
    nh_tb_log::error("rv64: an image did not load");
    return;
  end
  begin
    longint unsigned word;
    if (loader.mem.first(word) != 0) begin
      do begin
        nh_tb_mem::write_masked(word << 3, 8'hff, loader.mem[word]);
      end while (loader.mem.next(word) != 0);
    end
  end

  // The exit is the ECALL at which a run of the reference model alone ends. The front end
  // stops fetching there, so a program must not pass its exit ECALL with another a7.
  for (int t = 0; t < Threads; t++) begin
    if (!used[t]) continue;
    gen[t].entry = Rv64SlotBase + longint'(t) * Rv64SlotSize;
    if (!nh_tb_mem::mapped(gen[t].entry)) begin
      nh_tb_log::error($sformatf("rv64: %s has no code at %h", images[t], gen[t].entry));
      return;
    end
  end
  begin
    nh_ref_model  solo;
    nh_ref_step_t step;
    solo = new(Threads);
    for (int t = 0; t < Threads; t++) begin
      longint unsigned steps;
      if (!used[t]) continue;
      solo.load_image(t, images[t], gen[t].entry);
      steps = 0;
      do begin
        solo.step(t, 0, 0, step);
        steps++;
      end while (!step.finished && steps < Rv64StepLimit);
      if (!step.finished) begin
        nh_tb_log::error($sformatf("rv64: %s reaches no exit in %0d steps", images[t], steps));
        return;
      end
      gen[t].exit_pc = step.pc;
      $display("rv64: thread %0d runs %s from %h, exit at %h after %0d instructions", t, images[t],
               gen[t].entry, gen[t].exit_pc, steps);
    end
  end

  // Optional cache and predictor stress
  void'($value$plusargs("LD_MISS_PCT=%d", nh_tb_knobs::ld_miss_pct));
  void'($value$plusargs("ST_MISS_PCT=%d", nh_tb_knobs::st_miss_pct));
  void'($value$plusargs("PRED_RANDOM_PCT=%d", nh_tb_knobs::pred_random_pct));

  if (highest >= 2) set_mode(SMT4);
  else if (highest == 1) set_mode(SMT2);
  mdp_ctl_plusarg_enable();
  start_programs(used);
  wait_programs(2_000_000);
  if (mdp_enable_requested()) mdp_ctl_variant_report();
  finish_check();
endtask

// Directed memory-order, trap and reconfiguration cases

// Loads whose doubleword is in this set miss, every other load hits
bit steer_loads;
bit steered_miss_seen;
longint unsigned steer_first_addr;
bit miss_addr[longint unsigned];

task automatic steer_load_misses();
  forever begin
    @(negedge clk);
    if (steer_loads) begin
      bit want;
      want = 0;
      for (int p = 0; p < NumLoadPipes; p++) begin
        if (ld_req[p].valid && miss_addr.exists(64'(ld_req[p].paddr) & ~64'd7)) begin
          want = 1;
          if ((64'(ld_req[p].paddr) & ~64'd7) == steer_first_addr) steered_miss_seen = 1;
        end
      end
      nh_tb_knobs::ld_miss_pct = want ? 100 : 0;
    end
  end
endtask

task automatic start_steering();
  steer_loads = 1;
  steered_miss_seen = 0;
  nh_tb_knobs::ld_retry_pct = 0;
  fork
    steer_load_misses();
  join_none
endtask

function automatic void emit_ld(int thread, int rd, int offset, int base);
  gen[thread].emit(enc_i(offset, base, 3, rd, 'h03));
endfunction

function automatic void emit_sd(int thread, int rs, int offset, int base);
  gen[thread].emit(enc_s(offset, rs, base, 3, 'h23));
endfunction

function automatic void emit_addi(int thread, int rd, int rs, int imm);
  gen[thread].emit(enc_i(imm, rs, 0, rd, 'h13));
endfunction

function automatic void emit_add(int thread, int rd, int rs1, int rs2);
  gen[thread].emit(enc_r(0, rs2, rs1, 0, rd, 'h33));
endfunction

function automatic longint unsigned next_pc(int thread);
  return gen[thread].code_base + 64'(gen[thread].code.size() * 4);
endfunction

function automatic void zero_dword(longint unsigned addr);
  nh_tb_mem::write_masked(addr, 8'hFF, 64'd0);
endfunction

`include "nh_tb_corner_tests.svh"

// A trap must wait until its thread's older stores have performed
longint unsigned trap_pc[$];
longint unsigned trap_store_addr[$];
longint unsigned trap_store_value[$];

task automatic run_trap_waits_stores();
  bit used [Threads];
  int seen;
  set_drain(0, DRAIN_REGION);
  config_commit();
  nh_tb_knobs::st_miss_pct = 100;
  nh_tb_knobs::st_miss_lat = 150;
  gen[0].start(0);
  for (int c = 0; c < 4; c++) begin
    int offset;
    int upper;
    bit after_region;
    offset = 64 * c;
    upper = 'h12340 + c;
    after_region = c >= 2;
    zero_dword(gen[0].data_base + 64'(offset));
    gen[0].emit(enc_u(upper, 5, 'h37));
    gen[0].emit(InsnMarkerBegin);
    emit_sd(0, 5, offset, RegBase);
    if (after_region) gen[0].emit(InsnMarkerEnd);
    if (c % 2 == 1) emit_addi(0, RegExitCode, 0, 7);
    trap_pc.push_back(next_pc(0));
    trap_store_addr.push_back(gen[0].data_base + 64'(offset));
    trap_store_value.push_back(64'(upper) << 12);
    gen[0].emit(c % 2 == 1 ? InsnEcall : 32'h0000_0000);
    if (!after_region) gen[0].emit(InsnMarkerEnd);
    for (int d = 0; d < 6; d++) emit_addi(0, 6 + d, 6 + d, d + 1);
  end
  gen[0].finish();
  for (int t = 0; t < Threads; t++) used[t] = t == 0;
  start_programs(used);
  seen = 0;
  fork
    begin
      forever begin
        @(negedge clk);
        for (int f = 0; f < NumFlushes; f++) begin
          if (flush[f].valid && flush[f].kind == FLUSH_THREAD &&
              flush[f].reason == REASON_EXCEPTION && flush[f].thread == 0) begin
            foreach (trap_pc[k]) begin
              if (flush_tag[f] == trap_pc[k]) begin
                seen++;
                if (nh_tb_mem::read64(trap_store_addr[k]) != trap_store_value[k])
                  nh_tb_log::error($sformatf(
                                   "trap at %0h flushed in cycle %0d before its store to %0h performed",
                                   trap_pc[k],
                                   cycle,
                                   trap_store_addr[k]
                                   ));
              end
            end
          end
        end
      end
    end
  join_none
  wait_programs(100000);
  if (seen != 4) nh_tb_log::error($sformatf("saw %0d of 4 trap flushes", seen));
  finish_check();
endtask

// Mode change while a thread waits on load misses ahead of a wrong-path store
task automatic run_reconfig_wrong_path_store();
  bit used[Threads];
  longint unsigned base;
  longint unsigned begin_cycle;
  set_mode(SMT2);
  nh_tb_knobs::miss_lat_min = 150;
  nh_tb_knobs::miss_lat_max = 150;
  gen[0].length = 600;
  gen[0].gen_random(0);
  gen[1].start(1);
  base = gen[1].data_base;
  for (int k = 0; k < 3; k++) begin
    zero_dword(base + 64'(64 * k));
    miss_addr[base+64'(64*k)] = 1;
  end
  steer_first_addr = base;
  emit_ld(1, 5, 0, RegBase);
  emit_add(1, 6, 5, RegBase);
  emit_ld(1, 7, 64, 6);
  emit_add(1, 8, 7, RegBase);
  emit_ld(1, 9, 128, 8);
  gen[1].emit(enc_b(8, 0, 9, 0));
  emit_sd(1, 1, 256, RegBase);
  emit_addi(1, 10, 0, 1);
  emit_sd(1, 10, 264, RegBase);
  for (int d = 0; d < 20; d++) emit_addi(1, 11 + d % 8, 11 + d % 8, d);
  gen[1].finish();

  nh_cfg_write(NH_SMT_MODE, 32'(SMT4));
  start_steering();
  for (int t = 0; t < Threads; t++) used[t] = t < 2;
  start_programs(used);
  wait (steered_miss_seen || cycle > 100000);
  wait_not_busy(200);
  nh_cfg_write(NH_COMMIT, 1);
  begin_cycle = cycle;
  finish_reconfig(begin_cycle);
  wait_programs(100000);
  finish_check();
endtask

// SMT4 to SMT1 while every thread holds retained stores and waits on a miss
task automatic run_smt4_to_smt1_retained();
  bit used[Threads];
  longint unsigned begin_cycle;
  set_mode(SMT4);
  for (int t = 0; t < Threads; t++) set_drain(t, DRAIN_REGION_RETAIN);
  config_commit();
  nh_tb_knobs::miss_lat_min = 150;
  nh_tb_knobs::miss_lat_max = 150;
  for (int t = 0; t < Threads; t++) begin
    gen[t].start(t);
    miss_addr[gen[t].data_base+64'd512] = 1;
    gen[t].emit(InsnMarkerBegin);
    for (int s = 0; s < 4; s++) emit_sd(t, 1 + s, 8 * s, RegBase);
    emit_ld(t, 10, 512, RegBase);
    emit_add(t, 11, 10, 10);
    emit_sd(t, 11, 64, RegBase);
    gen[t].emit(InsnMarkerEnd);
    gen[t].weight[K_MARKER] = 0;
    for (int n = 0; n < 60; n++) gen[t].gen_item(gen[t].pick_kind());
    gen[t].close_segment();
    gen[t].finish();
    used[t] = 1;
  end
  nh_cfg_write(NH_SMT_MODE, 32'(SMT1));
  start_steering();
  start_programs(used);
  begin_cycle = cycle;
  wait (cache_outstanding >= 4 || cycle > begin_cycle + 500);
  if (cache_outstanding < 4) nh_tb_log::error("the four load misses were not outstanding together");
  wait_not_busy(200);
  nh_cfg_write(NH_COMMIT, 1);
  begin_cycle = cycle;
  finish_reconfig(begin_cycle);
  for (int t = 1; t < Threads; t++) begin
    thread_used[t] = 0;
    ref_model.stop_thread(t);
  end
  wait_programs(100000);
  finish_check();
endtask

// A thread stopped inside a region and started again must drain in order
task automatic run_restart_in_region();
  bit used[Threads];
  longint unsigned begin_cycle;
  longint unsigned data_addr;
  longint unsigned flag_addr;
  longint unsigned data_value;
  bit data_seen;
  set_mode(SMT2);
  set_drain(1, DRAIN_REGION);
  config_commit();

  // First run: stopped between its begin and end markers
  gen[1].start(1);
  gen[1].emit(InsnMarkerBegin);
  emit_sd(1, 1, 0, RegBase);
  emit_sd(1, 2, 8, RegBase);
  for (int d = 0; d < 40; d++) gen[1].emit(enc_r(1, 3, 4, 4, 4, 'h33));
  gen[1].emit(InsnMarkerEnd);
  gen[1].finish();
  for (int t = 0; t < Threads; t++) used[t] = t == 1;
  start_programs(used);
  repeat (100) @(posedge clk);
  nh_cfg_write(NH_SMT_MODE, 32'(SMT1));
  wait_not_busy(200);
  nh_cfg_write(NH_COMMIT, 1);
  finish_reconfig(cycle);
  u_fe.stop_all();
  thread_used[1] = 0;
  ref_model.stop_thread(1);
  repeat (20) @(posedge clk);
  wait_idle(2000);
  finish_check();

  // Second run: data then flag, outside any region
  clear_run();
  set_mode(SMT2);
  gen[1].start(1);
  data_addr  = gen[1].data_base + 64'h100;
  flag_addr  = gen[1].data_base + 64'h200;
  data_value = 64'h12345 << 12;
  zero_dword(data_addr);
  zero_dword(flag_addr);
  gen[1].emit(enc_u('h12345, 5, 'h37));
  emit_addi(1, 6, 0, 1);
  emit_sd(1, 5, 'h100, RegBase);
  emit_sd(1, 6, 'h200, RegBase);
  gen[1].finish();
  nh_tb_knobs::st_miss_pct = 100;
  nh_tb_knobs::st_miss_lat = 150;
  data_seen = 0;
  fork
    begin
      forever begin
        @(negedge clk);
        if (st_req.valid && (64'(st_req.paddr) & ~64'd7) == data_addr) data_seen = 1;
        if (data_seen) nh_tb_knobs::st_miss_pct = 0;
        if (nh_tb_mem::read64(flag_addr) == 64'd1 && nh_tb_mem::read64(data_addr) != data_value)
          nh_tb_log::error($sformatf("flag store performed before the data store (cycle %0d)", cycle
                           ));
      end
    end
  join_none
  start_programs(used);
  wait_programs(100000);
  if (!data_seen) nh_tb_log::error("data store never reached the cache");
  finish_check();
endtask

// Mispredicts on three threads with an exception or order flush on the fourth
task automatic run_flush_storm();
  bit used[Threads];
  int busy_cycles;
  set_mode(SMT4);
  nh_tb_knobs::pred_random_pct = 90;
  nh_tb_knobs::div_lat_min = 2;
  nh_tb_knobs::div_lat_max = 20;
  mix(30, 0, 4, 15, 10, 35, 0, 0, 0, 0, 0, 0, 0);
  for (int t = 0; t < Threads; t++) begin
    if (t == 3) begin
      gen[t].weight[K_EXC] = 15;
      gen[t].weight[K_LOAD] = 30;
      gen[t].weight[K_STORE] = 30;
      gen[t].addr_window = 16;
    end
    gen[t].length = 1500;
    gen[t].gen_random(t);
    used[t] = 1;
  end
  busy_cycles = 0;
  fork
    begin
      forever begin
        int causes;
        @(negedge clk);
        causes = 0;
        for (int p = 0; p < NumExecPorts; p++) begin
          if (exec_result[p].valid && exec_result[p].br_valid && exec_result[p].br_mispredict)
            causes++;
          if (exec_result[p].valid && exec_result[p].exc) causes++;
        end
        for (int k = 0; k < NumAddrPorts; k++)
        if (addr_result[k].valid && addr_result[k].exc) causes++;
        for (int f = 0; f < NumFlushes; f++)
        if (flush[f].valid && flush[f].kind == FLUSH_THREAD) causes++;
        if (causes >= 3) busy_cycles++;
      end
    end
  join_none
  start_programs(used);
  wait_programs(200000);
  finish_check();
  measure("flush_storm_cycles", real'(busy_cycles));
  if (busy_cycles == 0) nh_tb_log::error("no cycle had three or more flush causes");
endtask

`include "nh_tb_stress_tests.svh"
`include "nh_tb_cap_tests.svh"
`include "nh_tb_timing_tests.svh"
`include "nh_tb_flush_edge_tests.svh"
`include "nh_tb_store_tests.svh"
`include "nh_tb_mdp_tests.svh"
`include "nh_tb_mdp_ctl_tests.svh"
`include "nh_tb_commit_tests.svh"
`include "nh_tb_exc_tests.svh"

task automatic run_test(string name);
  string base;
  bit found;
  base = mdp_ctl_base_name(name);
  if (base != name) begin
    bit ok;
    mdp_ctl_variant_start(ok);
    if (!ok) return;
  end
  mix(50, 5, 2, 15, 10, 8, 2, 0, 0, 0, 0, 0, 0);
  window(256);
  unique case (base)
    "smoke": run_random(SMT1, 200);
    "rv64": run_rv64();
    "model_crosscheck": run_model_crosscheck(20);
    "dep_chain": begin
      bit used[Threads];
      for (int t = 0; t < Threads; t++) used[t] = t == 0;
      gen[0].gen_chain(0, 400);
      start_programs(used);
      wait_programs(100000);
      finish_check();
    end
    "throughput_smt1": run_throughput(SMT1, 4.0, 4.0);
    "throughput_smt4": run_throughput(SMT4, 3.6, 0.0);
    "load_to_use": begin
      bit used[Threads];
      for (int t = 0; t < Threads; t++) used[t] = t == 0;
      gen[0].gen_load_use(0, 200);
      start_programs(used);
      wait_programs(100000);
      finish_check();
      if (load_to_use_count == 0) nh_tb_log::error("no load-to-use pair seen");
      target_max("load_to_use", real'(load_to_use_max), 4.0);
    end
    "forward_overlap": begin
      mix(30, 0, 0, 35, 35, 0, 0, 0, 0, 0, 0, 0, 0);
      window(32);
      run_random(SMT1, 800);
    end
    "load_miss_replay": begin
      nh_tb_knobs::ld_miss_pct  = 100;
      nh_tb_knobs::miss_lat_min = 10;
      nh_tb_knobs::miss_lat_max = 60;
      begin
        bit used[Threads];
        for (int t = 0; t < Threads; t++) used[t] = t == 0;
        gen[0].gen_load_use(0, 100);
        start_programs(used);
        wait_programs(100000);
        finish_check();
      end
      if (replay_count == 0) nh_tb_log::error("no replayed dependent seen");
      target_max("replay_bound", real'(replay_max), 3.0);
    end
    "mispredict_mem": begin
      nh_tb_knobs::pred_random_pct = 50;
      nh_tb_knobs::ld_miss_pct = 20;
      nh_tb_knobs::st_miss_pct = 20;
      mix(30, 3, 2, 20, 20, 20, 5, 0, 0, 0, 0, 0, 0);
      window(64);
      run_random(SMT1, 800);
    end
    "exceptions": begin
      mix(40, 3, 2, 15, 15, 8, 2, 0, 0, 0, 0, 0, 6);
      run_random(SMT1, 600);
    end
    "mem_order": begin
      int order_flushes;
      int snoop_flushes;
      nh_tb_knobs::div_lat_min = 2;
      nh_tb_knobs::div_lat_max = 30;
      mix(20, 5, 15, 30, 30, 0, 0, 0, 0, 0, 0, 0, 0);
      window(16);
      order_flushes = 0;
      snoop_flushes = 0;
      fork
        forever begin
          @(negedge clk);
          for (int f = 0; f < NumFlushes; f++) begin
            if (flush[f].valid && flush[f].reason == REASON_ORDER) order_flushes++;
            if (flush[f].valid && flush[f].reason == REASON_SNOOP) snoop_flushes++;
          end
        end
      join_none
      run_random(SMT1, 1000);
      measure("order_flushes", real'(order_flushes));
      // One thread and no other core give the LQ nothing to snoop
      if (order_flushes == 0) nh_tb_log::error("no flush with REASON_ORDER");
      if (snoop_flushes != 0) nh_tb_log::error("flush with REASON_SNOOP without a snoop source");
    end
    "snoop_windows": run_snoop_windows();
    "retry_loads": begin
      nh_tb_knobs::ld_retry_pct = 70;
      mix(40, 0, 0, 40, 10, 5, 0, 0, 0, 0, 0, 0, 0);
      run_random(SMT1, 600);
    end
    "retry_stores": begin
      nh_tb_knobs::st_retry_pct = 70;
      mix(40, 0, 0, 15, 40, 5, 0, 0, 0, 0, 0, 0, 0);
      run_random(SMT1, 600);
    end
    "store_miss": begin
      nh_tb_knobs::st_miss_pct = 40;
      nh_tb_knobs::st_miss_lat = 80;
      mix(40, 0, 0, 20, 40, 5, 0, 0, 0, 0, 0, 0, 0);
      window(64);
      run_random(SMT1, 600);
    end
    "fence_atomics": begin
      mix(40, 2, 0, 15, 15, 5, 0, 0, 5, 5, 5, 0, 0);
      run_random(SMT1, 600);
    end
    "region_strict": begin
      nh_tb_knobs::st_miss_pct = 30;
      mix(30, 0, 0, 20, 35, 5, 0, 0, 0, 0, 0, 8, 0);
      window(64);
      run_random(SMT1, 800);
    end
    "region_relaxed": begin
      nh_tb_knobs::st_miss_pct = 30;
      set_drain(0, DRAIN_REGION);
      set_drain(1, DRAIN_REGION_RETAIN);
      config_commit();
      mix(30, 0, 0, 20, 35, 5, 0, 0, 0, 0, 0, 8, 0);
      window(64);
      run_random(SMT2, 800);
    end
    "shadow_dispatch": begin
      nh_tb_knobs::ld_miss_pct  = 50;
      nh_tb_knobs::miss_lat_min = 5;
      nh_tb_knobs::miss_lat_max = 30;
      mix(40, 5, 0, 35, 5, 5, 0, 0, 0, 0, 0, 0, 0);
      window(64);
      run_random(SMT1, 1000);
    end
    "latency_clash": begin
      nh_tb_knobs::div_lat_min = 3;
      nh_tb_knobs::div_lat_max = 12;
      mix(30, 25, 15, 5, 5, 5, 0, 25, 0, 0, 0, 0, 0);
      run_random(SMT2, 800);
    end
    "stale_miss": begin
      nh_tb_knobs::pred_random_pct = 60;
      nh_tb_knobs::ld_miss_pct = 60;
      nh_tb_knobs::miss_lat_min = 150;
      nh_tb_knobs::miss_lat_max = 400;
      mix(30, 0, 0, 35, 20, 20, 0, 0, 0, 0, 0, 0, 0);
      window(32);
      run_random(SMT1, 800);
    end
    "apb_access": run_apb_access();
    "regs_header": run_regs_header();
    "reset_midtraffic": run_reset_midtraffic();
    "random_smt1": begin
      nh_tb_knobs::ld_miss_pct = 10;
      nh_tb_knobs::st_miss_pct = 10;
      nh_tb_knobs::pred_random_pct = 20;
      mix(40, 5, 2, 15, 12, 8, 2, 5, 1, 1, 1, 2, 1);
      pair_loops(PairLoopPct);
      run_random_pressure(SMT1, 3000);
    end
    "random_smt2": begin
      nh_tb_knobs::ld_miss_pct = 10;
      nh_tb_knobs::st_miss_pct = 10;
      nh_tb_knobs::pred_random_pct = 20;
      nh_tb_knobs::inval_rate = 10;
      mix(40, 5, 2, 15, 12, 8, 2, 5, 1, 1, 1, 2, 1);
      pair_loops(PairLoopPct);
      run_random_pressure(SMT2, 2000);
    end
    "random_smt4": begin
      nh_tb_knobs::ld_miss_pct = 10;
      nh_tb_knobs::st_miss_pct = 10;
      nh_tb_knobs::pred_random_pct = 20;
      nh_tb_knobs::inval_rate = 10;
      mix(40, 5, 2, 15, 12, 8, 2, 5, 1, 1, 1, 2, 1);
      pair_loops(PairLoopPct);
      run_random_pressure(SMT4, 1500);
    end
    "sb_stall_region": run_sb_stall_region();
    "mode_change": begin
      pair_loops(PairLoopPct);
      run_mode_change(SMT2, SMT4);
    end
    "mode_change_down": begin
      pair_loops(PairLoopPct);
      run_mode_change(SMT4, SMT2);
    end
    "commit_gap": begin
      bit used[Threads];
      set_mode(SMT2);
      nh_tb_knobs::st_miss_pct = 100;
      nh_tb_knobs::st_miss_lat = 150;
      gen[0].length = 2000;
      mix(80, 0, 0, 10, 0, 10, 0, 0, 0, 0, 0, 0, 0);
      gen[0].gen_random(0);
      gen[1].weight[K_STORE] = 80;
      gen[1].weight[K_ALU] = 20;
      gen[1].weight[K_BRANCH] = 0;
      gen[1].weight[K_LOAD] = 0;
      gen[1].length = 600;
      gen[1].gen_random(1);
      used[0] = 1;
      used[1] = 1;
      used[2] = 0;
      used[3] = 0;
      start_programs(used);
      wait_programs(200000);
      finish_check();
      target_max("commit_gap_unaffected", real'(max_gap[0]), 32.0);
    end
    "stale_forward_miss": run_stale_forward_miss();
    "atomic_snoop": run_atomic_snoop();
    "trap_waits_stores": run_trap_waits_stores();
    "reconfig_wrong_path_store": run_reconfig_wrong_path_store();
    "smt4_to_smt1_retained": run_smt4_to_smt1_retained();
    "restart_in_region": run_restart_in_region();
    "flush_storm": run_flush_storm();
    "region_end_sync_order": run_region_end_sync_order();
    "retained_forward_miss": run_retained_forward_miss();
    "smt4_to_smt1_replay_retained": run_smt4_to_smt1_replay_retained();
    "dual_flush_threads": run_dual_flush_threads();
    "inval_completed_load": run_inval_completed_load();
    "reconfig_smt4_to_smt2": run_reconfig_smt4_to_smt2();
    "reset_smt4_regions": run_reset_smt4_regions();
    "miss_return_on_kill": run_miss_return_on_kill();
    "commit_sample_cycle": run_commit_sample_cycle();
    "full_partitions": run_full_partitions();
    "cap_sq_sched": run_cap_sq_sched();
    "dispatch_flush_smt1": run_dispatch_flush_smt1();
    "dispatch_flush_smt4": run_dispatch_flush_smt4();
    "commit_release_flush": run_commit_release_flush();
    "flush_after_commit_smt1": run_flush_after_commit(SMT1, 1500);
    "flush_after_commit_smt4": run_flush_after_commit(SMT4, 500);
    "cap_change_commit_flush": run_cap_change_commit_flush(60);
    "cap_change_empty_rob": run_cap_change_empty_rob(4);
    "flush_take_cycle": run_flush_take_cycle();
    "store_stream": run_store_stream();
    "store_stream_smt4": run_store_stream_smt4();
    "store_stream_smt4_one": run_store_stream_smt4_one(0);
    "store_stream_smt4_cap3": run_store_stream_smt4_one(3);
    "head_load_wait_smt1": run_head_load_wait(SMT1, 400, 3000);
    "head_load_wait_smt4": run_head_load_wait(SMT4, 200, 3000);
    "drain_policy_region_end": run_drain_policy_region_end();
    "mdp_alias_smt1": run_mdp_alias(SMT1, 200);
    "mdp_alias_smt4": run_mdp_alias(SMT4, 100);
    "mdp_isolation": run_mdp_isolation(150);
    "mdp_train_smt1": run_mdp_train(SMT1, 200, 20);
    "mdp_train_smt4": run_mdp_train(SMT4, 100, 20);
    "mdp_throughput_smt1": run_mdp_throughput(SMT1, 4.0, 4.0);
    "mdp_throughput_smt4": run_mdp_throughput(SMT4, 3.6, 0.0);
    "mdp_isolation_wait": run_mdp_isolation_wait(150);
    "mdp_store_issue_r2": run_mdp_store_issue_r2(300);
    "mdp_lap_wrap": run_mdp_lap_wrap(150);
    "exc_store_sq_full": run_exc_store_sq_full();
    "exc_load_lq_full_smt1": run_exc_load_lq_full(SMT1);
    "exc_load_lq_full_smt4": run_exc_load_lq_full(SMT4);
    "exc_reason_order": run_exc_reason_order();
    "store_addr_flush_cycle": run_store_addr_flush_cycle();
    default: begin
      run_commit_test(name, found);
      if (!found) run_mdp_ctl_test(name, found);
      if (!found) nh_tb_log::error($sformatf("unknown test %s", name));
    end
  endcase
  if (base != name) mdp_ctl_variant_check(base);
endtask
