// Testbench types, memory image, knobs, RV64 decode and execute helpers
package nh_tb_pkg;
  import nh_pkg::*;

  typedef struct packed {
    logic [31:0] insn;
    logic [63:0] pc;
    logic [63:0] pred_next;
  } nh_tb_payload_t;

  typedef logic [63:0] nh_tb_tag_t;

  // Address map of generated programs
  localparam longint unsigned CodeBase = 64'h0001_0000;
  localparam longint unsigned CodeStride = 64'h0001_0000;
  localparam longint unsigned DataBase = 64'h0010_0000;
  localparam longint unsigned DataStride = 64'h0000_1000;
  localparam longint unsigned SharedBase = 64'h0020_0000;
  localparam longint unsigned FaultBase = 64'h0F00_0000;
  localparam longint unsigned FaultSize = 64'h0000_1000;
  localparam logic [31:0] InsnExitLoop = 32'h0000_006F;

  // RISC-V exception causes
  localparam int CauseFetchFault = 1;
  localparam int CauseIllegal = 2;
  localparam int CauseBreak = 3;
  localparam int CauseLoadMisaligned = 4;
  localparam int CauseLoadFault = 5;
  localparam int CauseStoreMisaligned = 6;
  localparam int CauseStoreFault = 7;
  localparam int CauseEcall = 8;

  // Sparse byte memory shared by the cache, atomics and program loader
  class nh_tb_mem;
    static byte unsigned bytes[longint unsigned];

    static function void clear();
      bytes.delete();
    endfunction

    static function bit mapped(longint unsigned addr);
      return bytes.exists(addr);
    endfunction

    static function byte unsigned read8(longint unsigned addr);
      if (bytes.exists(addr)) return bytes[addr];
      return 8'h00;
    endfunction

    static function void write8(longint unsigned addr, byte unsigned value);
      bytes[addr] = value;
    endfunction

    static function longint unsigned read64(longint unsigned addr);
      longint unsigned value = 0;
      for (int i = 7; i >= 0; i--) value = (value << 8) | 64'(read8(addr + longint'(i)));
      return value;
    endfunction

    static function void write_masked(longint unsigned dword_addr, byte unsigned mask,
                                      longint unsigned data);
      for (int i = 0; i < 8; i++) begin
        if (mask[i]) write8(dword_addr + longint'(i), data[8*i+:8]);
      end
    endfunction

    static function logic [31:0] read32(longint unsigned addr);
      return {read8(addr + 3), read8(addr + 2), read8(addr + 1), read8(addr)};
    endfunction

    static function void write32(longint unsigned addr, logic [31:0] value);
      for (int i = 0; i < 4; i++) write8(addr + longint'(i), value[8*i+:8]);
    endfunction
  endclass

  // Error count and the events that the commit monitor hands to the reference. A speculative
  // write is logged when made, released or killed, and only the release makes it visible.
  typedef enum {
    STORE_PERFORMED,
    STORE_SPECULATIVE,
    STORE_RELEASED,
    STORE_KILLED
  } nh_tb_store_kind_e;

  typedef struct {
    int thread;
    longint unsigned addr;
    byte unsigned mask;
    longint unsigned data;
    longint unsigned cycle;
    bit atomic;
    nh_tb_store_kind_e kind;
  } nh_tb_store_t;

  class nh_tb_log;
    static int errors = 0;
    static longint unsigned cycle = 0;
    static nh_tb_store_t performed[$];

    static function void error(string msg);
      errors++;
      if (errors <= 50) $display("ERROR @%0d: %s", cycle, msg);
      else if (errors == 51) $display("ERROR: further errors are counted only");
    endfunction

    static function void store(int thread, longint unsigned addr, byte unsigned mask,
                               longint unsigned data, bit atomic,
                               nh_tb_store_kind_e kind = STORE_PERFORMED);
      nh_tb_store_t entry;
      entry.thread = thread;
      entry.addr   = addr;
      entry.mask   = mask;
      entry.data   = data;
      entry.cycle  = cycle;
      entry.atomic = atomic;
      entry.kind   = kind;
      performed.push_back(entry);
    endfunction
  endclass

  // LR reservations, one per thread, cleared by writes of anyone else
  class nh_tb_resv;
    static bit valid[MaxThreads];
    static longint unsigned addr[MaxThreads];

    static function void clear_all();
      foreach (valid[t]) valid[t] = 0;
    endfunction

    static function void write_seen(int writer, longint unsigned write_addr);
      foreach (valid[t]) begin
        if (t != writer && valid[t] && (addr[t] >> 3) == (write_addr >> 3)) valid[t] = 0;
      end
    endfunction
  endclass

  // Test knobs, set by each test before the run
  class nh_tb_knobs;
    // cache load port, percentages
    static int ld_miss_pct = 0;
    static int ld_retry_pct = 0;
    static int miss_lat_min = 20;
    static int miss_lat_max = 40;
    static bit fill_any_order = 1;
    // cache store port
    static int st_miss_pct = 0;
    static int st_retry_pct = 0;
    static int st_miss_every = 0;
    static int st_miss_lat = 40;
    // snoops from another core, per thousand cycles
    static int inval_rate = 0;
    static int other_write_rate = 0;
    // variable latencies
    static int div_lat_min = 6;
    static int div_lat_max = 20;
    static int amo_lat = 3;
    // front end
    static int pred_random_pct = 0;
    static int fe_bubble_pct = 0;
    // AGU fault range
    static longint unsigned fault_lo = FaultBase;
    static longint unsigned fault_hi = FaultBase + FaultSize;
    // store address results of uops killed in their result cycle are still driven
    static bit st_addr_in_flush = 0;

    static function void defaults();
      ld_miss_pct = 0;
      ld_retry_pct = 0;
      miss_lat_min = 20;
      miss_lat_max = 40;
      fill_any_order = 1;
      st_miss_pct = 0;
      st_retry_pct = 0;
      st_miss_every = 0;
      st_miss_lat = 40;
      inval_rate = 0;
      other_write_rate = 0;
      div_lat_min = 6;
      div_lat_max = 20;
      amo_lat = 3;
      pred_random_pct = 0;
      fe_bubble_pct = 0;
      fault_lo = FaultBase;
      fault_hi = FaultBase + FaultSize;
      st_addr_in_flush = 0;
    endfunction
  endclass

  // APB register addresses by thread
  function automatic apb_addr_t NH_CAP_ROB(int t);
    return NH_THREAD_BASE + apb_addr_t'(t) * NH_THREAD_STRIDE + NH_CAP_ROB_OFS;
  endfunction
  function automatic apb_addr_t NH_CAP_LQ(int t);
    return NH_THREAD_BASE + apb_addr_t'(t) * NH_THREAD_STRIDE + NH_CAP_LQ_OFS;
  endfunction
  function automatic apb_addr_t NH_CAP_SQ(int t);
    return NH_THREAD_BASE + apb_addr_t'(t) * NH_THREAD_STRIDE + NH_CAP_SQ_OFS;
  endfunction
  function automatic apb_addr_t NH_CAP_SCHED(int t);
    return NH_THREAD_BASE + apb_addr_t'(t) * NH_THREAD_STRIDE + NH_CAP_SCHED_OFS;
  endfunction
  function automatic apb_addr_t NH_CAP_SB(int t);
    return NH_THREAD_BASE + apb_addr_t'(t) * NH_THREAD_STRIDE + NH_CAP_SB_OFS;
  endfunction
  function automatic apb_addr_t NH_DRAIN(int t);
    return NH_THREAD_BASE + apb_addr_t'(t) * NH_THREAD_STRIDE + NH_DRAIN_OFS;
  endfunction
  function automatic apb_addr_t NH_CNT_COMMIT(int t);
    return NH_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_COMMIT_OFS;
  endfunction
  function automatic apb_addr_t NH_CNT_SB_STALL(int t);
    return NH_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_SB_STALL_OFS;
  endfunction
  function automatic apb_addr_t NH_CNT_MOVE_ELIM(int t);
    return NH_COUNTER_BASE + apb_addr_t'(t) * NH_COUNTER_STRIDE + NH_CNT_MOVE_ELIM_OFS;
  endfunction

  // Predictor control and counters, typed in from the register map rather than taken
  // from the design package, so a wrong address in the package shows up as a refusal
  localparam apb_addr_t TbMdpCtrlAddr = 12'h010;
  localparam apb_addr_t TbMdpCounterBase = 12'h300;
  localparam apb_addr_t TbMdpCounterStride = 12'h010;
  localparam int TbMdpIntervalLsb = 8;
  localparam int TbMdpIntervalHigh = 24;
  localparam int TbMdpIntervalLow = 8;

  function automatic apb_addr_t mdp_load_wait_addr(int t);
    return TbMdpCounterBase + apb_addr_t'(t) * TbMdpCounterStride;
  endfunction
  function automatic apb_addr_t mdp_store_wait_addr(int t);
    return TbMdpCounterBase + apb_addr_t'(t) * TbMdpCounterStride + 12'h004;
  endfunction
  function automatic apb_addr_t mdp_train_drop_addr(int t);
    return TbMdpCounterBase + apb_addr_t'(t) * TbMdpCounterStride + 12'h008;
  endfunction

  function automatic logic [31:0] mdp_ctrl_value(logic [3:0] enable, int interval);
    return 32'(enable) | (32'(interval) << TbMdpIntervalLsb);
  endfunction

  function automatic bit mdp_interval_reserved(int interval);
    return interval != 0 && (interval < TbMdpIntervalLow || interval > TbMdpIntervalHigh);
  endfunction

  // What NH_MDP_CTRL reads after an accepted write, with the enable bits of threads
  // above the configured count reading 0
  function automatic logic [31:0] mdp_ctrl_readback(logic [31:0] written, int threads);
    logic [31:0] enable_mask;
    enable_mask = (32'd1 << threads) - 1;
    return (written & enable_mask & 32'hF) | (written & (32'h1F << TbMdpIntervalLsb));
  endfunction

  // Move elimination control and counter, typed in from the register map like the
  // predictor's
  localparam apb_addr_t TbMoveCtrlAddr = 12'h014;
  localparam apb_addr_t TbMoveCounterBase = 12'h208;
  localparam int TbMoveClassLsb = 8;

  function automatic apb_addr_t move_elim_addr(int t);
    return TbMoveCounterBase + apb_addr_t'(t) * 12'h010;
  endfunction

  function automatic logic [31:0] move_ctrl_value(logic [3:0] enable, move_class_e classes);
    return 32'(enable) | (32'(classes) << TbMoveClassLsb);
  endfunction

  // Instruction fields
  function automatic logic [4:0] insn_rd(logic [31:0] insn);
    return insn[11:7];
  endfunction
  function automatic logic [4:0] insn_rs1(logic [31:0] insn);
    return insn[19:15];
  endfunction
  function automatic logic [4:0] insn_rs2(logic [31:0] insn);
    return insn[24:20];
  endfunction
  function automatic logic [63:0] imm_i(logic [31:0] insn);
    return {{52{insn[31]}}, insn[31:20]};
  endfunction
  function automatic logic [63:0] imm_s(logic [31:0] insn);
    return {{52{insn[31]}}, insn[31:25], insn[11:7]};
  endfunction
  function automatic logic [63:0] imm_b(logic [31:0] insn);
    return {{51{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
  endfunction
  function automatic logic [63:0] imm_u(logic [31:0] insn);
    return {{32{insn[31]}}, insn[31:12], 12'h000};
  endfunction
  function automatic logic [63:0] imm_j(logic [31:0] insn);
    return {{43{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
  endfunction

  function automatic areg_ref_t aref(bit valid, rclass_e rclass, logic [4:0] idx);
    areg_ref_t ref_out;
    ref_out.valid = valid && !(rclass == RC_INT && idx == 5'd0);
    ref_out.rclass = rclass;
    ref_out.idx = ref_out.valid ? areg_t'(idx) : '0;
    return ref_out;
  endfunction

  // Instruction address bits 16:1, as the uop carries them
  function automatic pc_t uop_pc(longint unsigned addr);
    return addr[PcW:1];
  endfunction

  function automatic nh_uop_t uop_base();
    nh_uop_t uop;
    uop = '0;
    uop.valid = 1'b1;
    uop.op = OP_ALU;
    uop.lat = LAT_1;
    uop.port = PORT_INT;
    uop.size = SIZE_D;
    return uop;
  endfunction

  function automatic nh_uop_t uop_illegal(int cause);
    nh_uop_t uop;
    uop = uop_base();
    uop.op = OP_SYSTEM;
    uop.port = PORT_NONE;
    uop.fe_exc = 1'b1;
    uop.fe_cause = cause_t'(cause);
    return uop;
  endfunction

  // RV64IMAD subset decode into a front-end uop
  function automatic nh_uop_t nh_tb_decode(logic [31:0] insn);
    nh_uop_t uop;
    logic [2:0] funct3;
    logic [6:0] funct7;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    uop = uop_base();
    funct3 = insn[14:12];
    funct7 = insn[31:25];
    rd = insn_rd(insn);
    rs1 = insn_rs1(insn);
    rs2 = insn_rs2(insn);

    unique case (insn[6:0])
      7'h37, 7'h17: uop.dst = aref(1, RC_INT, rd);

      7'h6F: begin
        uop.op   = OP_BRANCH;
        uop.port = PORT_BRANCH;
        uop.dst  = aref(1, RC_INT, rd);
      end

      7'h67: begin
        if (funct3 != 3'd0) return uop_illegal(CauseIllegal);
        uop.op = OP_BRANCH;
        uop.port = PORT_BRANCH;
        uop.src1 = aref(1, RC_INT, rs1);
        uop.dst = aref(1, RC_INT, rd);
        uop.needs_ckpt = 1'b1;
      end

      7'h63: begin
        if (funct3 == 3'd2 || funct3 == 3'd3) return uop_illegal(CauseIllegal);
        uop.op = OP_BRANCH;
        uop.port = PORT_BRANCH;
        uop.src1 = aref(1, RC_INT, rs1);
        uop.src2 = aref(1, RC_INT, rs2);
        uop.needs_ckpt = 1'b1;
      end

      7'h03, 7'h07: begin
        if (insn[6:0] == 7'h03 && funct3 == 3'd7) return uop_illegal(CauseIllegal);
        if (insn[6:0] == 7'h07 && funct3 != 3'd3) return uop_illegal(CauseIllegal);
        uop.op = OP_LOAD;
        uop.lat = LAT_4;
        uop.port = PORT_LOAD;
        uop.src1 = aref(1, RC_INT, rs1);
        uop.dst = aref(1, insn[6:0] == 7'h07 ? RC_FP : RC_INT, rd);
        uop.size = size_e'(funct3[1:0]);
        uop.mem_unsigned = funct3[2];
      end

      7'h23, 7'h27: begin
        if (insn[6:0] == 7'h23 && funct3[2]) return uop_illegal(CauseIllegal);
        if (insn[6:0] == 7'h27 && funct3 != 3'd3) return uop_illegal(CauseIllegal);
        uop.op   = OP_STORE;
        uop.port = PORT_STORE;
        uop.src1 = aref(1, RC_INT, rs1);
        uop.src2 = aref(1, insn[6:0] == 7'h27 ? RC_FP : RC_INT, rs2);
        uop.size = size_e'(funct3[1:0]);
      end

      7'h13, 7'h1B: begin
        if (insn[6:0] == 7'h1B && !(funct3 inside {3'd0, 3'd1, 3'd5}))
          return uop_illegal(CauseIllegal);
        uop.src1 = aref(1, RC_INT, rs1);
        uop.dst  = aref(1, RC_INT, rd);
        uop.is_move = insn[6:0] == 7'h13 && funct3 == 3'd0 && insn[31:20] == 12'd0 && rd != 5'd0;
      end

      7'h33, 7'h3B: begin
        uop.src1 = aref(1, RC_INT, rs1);
        uop.src2 = aref(1, RC_INT, rs2);
        uop.dst  = aref(1, RC_INT, rd);
        if (funct7 == 7'h01) begin
          uop.port = PORT_MULDIV;
          if (funct3[2]) begin
            uop.op  = OP_DIV;
            uop.lat = LAT_VAR;
          end else begin
            if (insn[6:0] == 7'h3B && funct3 != 3'd0) return uop_illegal(CauseIllegal);
            uop.op  = OP_MUL;
            uop.lat = LAT_3;
          end
        end else if (funct7 != 7'h00 && funct7 != 7'h20) begin
          return uop_illegal(CauseIllegal);
        end else if (insn[6:0] == 7'h33 && funct7 == 7'h00 && funct3 inside {3'd0, 3'd6} &&
                     (rs1 == 5'd0 || rs2 == 5'd0) && rd != 5'd0) begin
          uop.is_move = 1'b1;
          uop.src1 = aref(1, RC_INT, rs1 == 5'd0 ? rs2 : rs1);
          uop.src2 = aref(0, RC_INT, 5'd0);
        end
      end

      7'h0F: begin
        uop.op   = OP_FENCE;
        uop.port = PORT_BRANCH;
      end

      7'h73: begin
        if (insn == 32'h0000_0073) return uop_illegal(CauseEcall);
        if (insn == 32'h0010_0073) return uop_illegal(CauseBreak);
        return uop_illegal(CauseIllegal);
      end

      7'h2F: begin
        if (funct3 != 3'd2 && funct3 != 3'd3) return uop_illegal(CauseIllegal);
        uop.lat  = LAT_VAR;
        uop.port = PORT_MULDIV;
        uop.size = funct3 == 3'd2 ? SIZE_W : SIZE_D;
        uop.src1 = aref(1, RC_INT, rs1);
        uop.dst  = aref(1, RC_INT, rd);
        unique case (insn[31:27])
          5'b00010: begin
            if (rs2 != 5'd0) return uop_illegal(CauseIllegal);
            uop.op = OP_LR;
          end
          5'b00011: begin
            uop.op   = OP_SC;
            uop.src2 = aref(1, RC_INT, rs2);
          end
          5'b00000, 5'b00001, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100, 5'b11000,
              5'b11100: begin
            uop.op   = OP_AMO;
            uop.src2 = aref(1, RC_INT, rs2);
          end
          default: return uop_illegal(CauseIllegal);
        endcase
      end

      7'h53: begin
        uop.op   = OP_FP;
        uop.lat  = LAT_4;
        uop.port = PORT_FP;
        unique case (funct7)
          7'h01, 7'h05, 7'h09: begin
            uop.src1 = aref(1, RC_FP, rs1);
            uop.src2 = aref(1, RC_FP, rs2);
            uop.dst  = aref(1, RC_FP, rd);
          end
          7'h0D: begin
            uop.op   = OP_FPDIV;
            uop.lat  = LAT_VAR;
            uop.src1 = aref(1, RC_FP, rs1);
            uop.src2 = aref(1, RC_FP, rs2);
            uop.dst  = aref(1, RC_FP, rd);
          end
          7'h11: begin
            if (funct3 > 3'd2) return uop_illegal(CauseIllegal);
            uop.src1 = aref(1, RC_FP, rs1);
            uop.src2 = aref(1, RC_FP, rs2);
            uop.dst  = aref(1, RC_FP, rd);
            if (funct3 == 3'd0 && rs1 == rs2) begin
              uop.is_move = 1'b1;
              uop.src2 = aref(0, RC_FP, 5'd0);
            end
          end
          7'h61: begin
            if (rs2 > 5'd3) return uop_illegal(CauseIllegal);
            uop.src1 = aref(1, RC_FP, rs1);
            uop.dst  = aref(1, RC_INT, rd);
          end
          7'h69: begin
            if (rs2 > 5'd3) return uop_illegal(CauseIllegal);
            uop.src1 = aref(1, RC_INT, rs1);
            uop.dst  = aref(1, RC_FP, rd);
          end
          7'h71: begin
            if (rs2 != 5'd0 || funct3 != 3'd0) return uop_illegal(CauseIllegal);
            uop.src1 = aref(1, RC_FP, rs1);
            uop.dst  = aref(1, RC_INT, rd);
          end
          7'h79: begin
            if (rs2 != 5'd0 || funct3 != 3'd0) return uop_illegal(CauseIllegal);
            uop.src1 = aref(1, RC_INT, rs1);
            uop.dst  = aref(1, RC_FP, rd);
          end
          default: return uop_illegal(CauseIllegal);
        endcase
      end

      7'h0B: begin
        if (funct3 > 3'd1) return uop_illegal(CauseIllegal);
        uop.op = OP_MARKER;
        uop.port = PORT_NONE;
        uop.marker_begin = funct3 == 3'd0;
      end

      default: return uop_illegal(CauseIllegal);
    endcase
    return uop;
  endfunction

  // Doubles
  function automatic logic [63:0] fp_canon(real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    if (bits[62:52] == 11'h7FF && bits[51:0] != 0) bits = 64'h7FF8_0000_0000_0000;
    return bits;
  endfunction

  function automatic logic [63:0] sext32(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  // Double to integer on the bit pattern, kind 0 W, 1 WU, 2 L, 3 LU. The dynamic rounding
  // mode is taken as RNE, since the testbench keeps no frm.
  function automatic logic [63:0] fp_to_int(logic [63:0] bits, logic [1:0] kind, logic [2:0] rm);
    logic sign;
    logic [52:0] mantissa;
    logic [127:0] fixed;
    logic [127:0] magnitude;
    logic [63:0] fraction;
    logic [127:0] limit;
    bit round_up;
    bit is_signed;
    int shift;
    int width;

    // Magnitude and fraction
    sign = bits[63];
    mantissa = {bits[62:52] != 0, bits[51:0]};
    shift = int'(bits[62:52]) - 1075;
    fraction = '0;
    if (bits[62:52] == 11'h7FF) begin
      if (bits[51:0] != 0) sign = 1'b0;
      magnitude = 128'd1 << 100;
    end else if (shift >= 0) begin
      magnitude = shift > 70 ? 128'd1 << 100 : {75'd0, mantissa} << shift;
    end else if (shift >= -64) begin
      fixed = {11'd0, mantissa, 64'd0} >> (-shift);
      magnitude = {64'd0, fixed[127:64]};
      fraction = fixed[63:0];
    end else begin
      magnitude = '0;
      fraction  = {63'd0, mantissa != 0};
    end

    // Rounding
    unique case (rm)
      3'd1: round_up = 0;
      3'd2: round_up = sign && fraction != 0;
      3'd3: round_up = !sign && fraction != 0;
      3'd4: round_up = fraction[63];
      default: round_up = fraction[63] && (fraction[62:0] != 0 || magnitude[0]);
    endcase
    if (round_up) magnitude = magnitude + 1;

    // Saturation
    is_signed = !kind[0];
    width = kind[1] ? 64 : 32;
    if (is_signed) begin
      limit = (128'd1 << (width - 1)) - (sign ? 0 : 1);
      if (magnitude > limit) magnitude = limit;
      magnitude = sign ? -magnitude : magnitude;
    end else begin
      limit = (128'd1 << width) - 1;
      if (sign) magnitude = '0;
      else if (magnitude > limit) magnitude = limit;
    end
    return kind[1] ? magnitude[63:0] : sext32(magnitude[31:0]);
  endfunction

  function automatic logic [63:0] div_signed(logic [63:0] a, logic [63:0] b, bit rem);
    if (b == 0) return rem ? a : '1;
    if (a == 64'h8000_0000_0000_0000 && b == '1) return rem ? 64'd0 : a;
    return rem ? 64'($signed(a) % $signed(b)) : 64'($signed(a) / $signed(b));
  endfunction

  function automatic logic [63:0] div_unsigned(logic [63:0] a, logic [63:0] b, bit rem);
    if (b == 0) return rem ? a : '1;
    return rem ? a % b : a / b;
  endfunction

  function automatic logic [63:0] div_word(logic [63:0] a, logic [63:0] b, logic [2:0] funct3);
    logic [31:0] wa;
    logic [31:0] wb;
    logic [31:0] result;
    wa = a[31:0];
    wb = b[31:0];
    unique case (funct3)
      3'd4: begin
        if (wb == 0) result = '1;
        else if (wa == 32'h8000_0000 && wb == '1) result = wa;
        else result = 32'($signed(wa) / $signed(wb));
      end
      3'd5: result = wb == 0 ? '1 : wa / wb;
      3'd6: begin
        if (wb == 0) result = wa;
        else if (wa == 32'h8000_0000 && wb == '1) result = 0;
        else result = 32'($signed(wa) % $signed(wb));
      end
      default: result = wb == 0 ? wa : wa % wb;
    endcase
    return sext32(result);
  endfunction

  function automatic logic [63:0] mul_op(logic [63:0] a, logic [63:0] b, logic [2:0] funct3,
                                         bit word);
    logic [127:0] product;
    if (word) return sext32(32'(a[31:0] * b[31:0]));
    unique case (funct3)
      3'd0: return a * b;
      3'd1: product = 128'($signed({{64{a[63]}}, a}) * $signed({{64{b[63]}}, b}));
      3'd2: product = 128'($signed({{64{a[63]}}, a}) * $signed({64'd0, b}));
      default: product = {64'd0, a} * {64'd0, b};
    endcase
    return product[127:64];
  endfunction

  // Integer, branch, multiply, divide and FP result of one instruction.
  // Memory instructions are handled by the AGU and atomics models.
  function automatic void nh_tb_execute(input nh_tb_payload_t payload, input logic [63:0] a,
                                        input logic [63:0] b, output logic [63:0] result,
                                        output logic [63:0] next_pc);
    logic [31:0] insn;
    logic [2:0] funct3;
    logic [63:0] pc;
    logic [63:0] imm;
    logic [5:0] shamt;
    bit taken;
    insn = payload.insn;
    funct3 = insn[14:12];
    pc = payload.pc;
    next_pc = pc + 4;
    result = '0;
    shamt = insn[25:20];

    unique case (insn[6:0])
      7'h37:   result = imm_u(insn);
      7'h17:   result = pc + imm_u(insn);
      7'h6F: begin
        result  = pc + 4;
        next_pc = pc + imm_j(insn);
      end
      7'h67: begin
        result  = pc + 4;
        next_pc = (a + imm_i(insn)) & ~64'd1;
      end
      7'h63: begin
        unique case (funct3)
          3'd0: taken = a == b;
          3'd1: taken = a != b;
          3'd4: taken = $signed(a) < $signed(b);
          3'd5: taken = $signed(a) >= $signed(b);
          3'd6: taken = a < b;
          default: taken = a >= b;
        endcase
        if (taken) next_pc = pc + imm_b(insn);
      end
      7'h13: begin
        imm = imm_i(insn);
        unique case (funct3)
          3'd0: result = a + imm;
          3'd1: result = a << shamt;
          3'd2: result = {63'd0, $signed(a) < $signed(imm)};
          3'd3: result = {63'd0, a < imm};
          3'd4: result = a ^ imm;
          3'd5: result = insn[30] ? 64'($signed(a) >>> shamt) : a >> shamt;
          3'd6: result = a | imm;
          default: result = a & imm;
        endcase
      end
      7'h1B: begin
        imm = imm_i(insn);
        unique case (funct3)
          3'd0: result = sext32(32'(a[31:0] + imm[31:0]));
          3'd1: result = sext32(a[31:0] << shamt[4:0]);
          default:
          result = insn[30] ? sext32(32'($signed(a[31:0]) >>> shamt[4:0])) :
              sext32(a[31:0] >> shamt[4:0]);
        endcase
      end
      7'h33: begin
        if (insn[31:25] == 7'h01) begin
          if (funct3[2])
            result = funct3[0] ? div_unsigned(a, b, funct3[1]) : div_signed(a, b, funct3[1]);
          else result = mul_op(a, b, funct3, 0);
        end else begin
          unique case (funct3)
            3'd0: result = insn[30] ? a - b : a + b;
            3'd1: result = a << b[5:0];
            3'd2: result = {63'd0, $signed(a) < $signed(b)};
            3'd3: result = {63'd0, a < b};
            3'd4: result = a ^ b;
            3'd5: result = insn[30] ? 64'($signed(a) >>> b[5:0]) : a >> b[5:0];
            3'd6: result = a | b;
            default: result = a & b;
          endcase
        end
      end
      7'h3B: begin
        if (insn[31:25] == 7'h01) begin
          if (funct3[2]) result = div_word(a, b, funct3);
          else result = mul_op(a, b, funct3, 1);
        end else begin
          unique case (funct3)
            3'd0: result = sext32(insn[30] ? 32'(a[31:0] - b[31:0]) : 32'(a[31:0] + b[31:0]));
            3'd1: result = sext32(a[31:0] << b[4:0]);
            default:
            result = insn[30] ? sext32(32'($signed(a[31:0]) >>> b[4:0])) :
                sext32(a[31:0] >> b[4:0]);
          endcase
        end
      end
      7'h53: begin
        unique case (insn[31:25])
          7'h01:   result = fp_canon($bitstoreal(a) + $bitstoreal(b));
          7'h05:   result = fp_canon($bitstoreal(a) - $bitstoreal(b));
          7'h09:   result = fp_canon($bitstoreal(a) * $bitstoreal(b));
          7'h0D:   result = fp_canon($bitstoreal(a) / $bitstoreal(b));
          7'h11: begin
            // A move's uop names its source once, so b reads 0 there
            unique case (funct3)
              3'd0: result = insn[19:15] == insn[24:20] ? a : {b[63], a[62:0]};
              3'd1: result = {~b[63], a[62:0]};
              default: result = {a[63] ^ b[63], a[62:0]};
            endcase
          end
          7'h61:   result = fp_to_int(a, insn[21:20], funct3);
          7'h69: begin
            unique case (insn[21:20])
              2'd0: result = fp_canon($itor($signed(a[31:0])));
              2'd1: result = fp_canon($itor({32'd0, a[31:0]}));
              2'd2: result = fp_canon($itor($signed(a)));
              default: result = fp_canon($itor(a[63:1]) * 2.0 + $itor(a[0]));
            endcase
          end
          default: result = a;
        endcase
      end
      default: result = '0;
    endcase
  endfunction

  // Load value extraction from an aligned doubleword
  function automatic logic [63:0] load_extract(logic [63:0] dword, logic [2:0] offset, size_e size,
                                               bit is_unsigned);
    logic [63:0] shifted;
    shifted = dword >> (8 * offset);
    unique case (size)
      SIZE_B:  return is_unsigned ? {56'd0, shifted[7:0]} : {{56{shifted[7]}}, shifted[7:0]};
      SIZE_H:  return is_unsigned ? {48'd0, shifted[15:0]} : {{48{shifted[15]}}, shifted[15:0]};
      SIZE_W:  return is_unsigned ? {32'd0, shifted[31:0]} : sext32(shifted[31:0]);
      default: return shifted;
    endcase
  endfunction

  function automatic int size_bytes(size_e size);
    return 1 << int'(size);
  endfunction

endpackage
