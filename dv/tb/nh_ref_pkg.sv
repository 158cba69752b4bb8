// Reference model: one RV64IMA and FP-subset interpreter per thread over a reference memory
//
// The testbench reports every committed instruction in program order, and the
// model steps that thread's interpreter once and compares the PC and the
// destination. Stores are kept per thread and must be performed exactly once,
// in an order that the store buffer rules allow.
//
//   nh_ref_model ref = new(threads);
//   ref.load_image(thread, hex_file, start_pc)    memory image and start PC of a thread
//   ref.check_commit(thread, pc, has_dst, is_fp, areg, value)
//   ref.check_trap(thread, pc, cause)             trapping instruction, skipped to PC+4
//   ref.store_performed(thread, addr, mask, data) store seen on the cache store port
//   ref.errors(), ref.final_check()
//
//   nh_ref_regmap regs = new(threads, int_regs, fp_regs)
//   regs.rebuild(active), regs.commit(lane, thread, pc, class, areg, dst, old_dst, move, ...)
//   regs.end_cycle() after each cycle's commits, regs.reset(), regs.final_check()
//
// Optional settings: set_fault_range(lo, hi), set_shared_range(lo, hi),
// set_strict(thread, strict), set_strict_next(thread, strict), region_reset(thread),
// set_cycle(cycle), set_fe_trap(thread, pc, cause).
//
// Conventions shared with the testbench:
//   - has_dst is set only for a renamed destination, so never for integer x0.
//     areg is the architectural index and value the 64-bit register contents.
//   - ECALL and EBREAK are traps (causes 8 and 3). An ECALL with a7 = 93 ends
//     the thread, and may be reported with check_trap or check_commit. A
//     non-zero exit status in a0 is an error. A thread whose next instruction
//     is a jump to itself (0x0000006f) has also ended.
//   - Loads and stores trap when misaligned (4, 6) and when the address lies in
//     [fault_lo, fault_hi) or at or above 2^40 (5, 7). The default fault range
//     is 0x0F00_0000 to 0x0F00_1000.
//   - store_performed gets the byte address, the byte mask within the aligned
//     doubleword and the data in byte lanes (byte i of data is address
//     (addr & ~7) + i). Atomics and SC are not reported there.
//   - A region-mode store (committed while its thread is inside a region and
//     not strict) may perform before an older region-mode store unless their
//     bytes overlap. Every other store performs after every older store of
//     its thread.
//   - set_strict_next is a drain-policy change written while the thread runs. It
//     is taken at once outside a region and otherwise held until the region ends.
//   - An instruction given with set_fe_trap stands for one that the front end
//     marked with an exception. It traps with that cause and has no effect.
//   - Loads in the shared range take the value the testbench committed, for
//     tests whose threads race on data. Their order is the memory-order
//     checker's job. SC may always fail, and succeed only with a reservation.
//
// Images are $readmemh files of little-endian 64-bit words, in which each "@"
// address is the byte address divided by 8 (objcopy -O verilog
// --verilog-data-width=8).
//
// Commit log, written by the testbench with +COMMITLOG=file and read by
// dv/scripts/nh_commitlog.py. One event per line, fields separated by spaces,
// cycle and thread in decimal, the rest in hexadecimal without prefix:
//   C <cycle> <thread> <pc:16> <insn:8> <dst>       committed instruction, dst is
//                                                   x<n>=<value:16>, f<n>=<value:16> or -
//   T <cycle> <thread> <pc:16> <insn:8> <cause>     trapping instruction, cause in decimal
//   S <cycle> <thread> <addr:16> <mask:2> <data:16> store performed, as for store_performed
// The interpreter takes fields out of wider words all the time, so partly used
// variables are expected here.
/* verilator lint_off UNUSEDSIGNAL */
package nh_ref_pkg;

  localparam int MaxRefThreads = 4;
  localparam int MaxReported = 40;

  localparam longint unsigned CanonicalNan = 64'h7ff8_0000_0000_0000;
  localparam real TwoTo31 = 2147483648.0;
  localparam real TwoTo32 = 4294967296.0;
  localparam real TwoTo63 = 9223372036854775808.0;
  localparam real TwoTo64 = 18446744073709551616.0;

  localparam int CauseIllegal = 2;
  localparam int CauseBreak = 3;
  localparam int CauseLoadMisaligned = 4;
  localparam int CauseLoadFault = 5;
  localparam int CauseStoreMisaligned = 6;
  localparam int CauseStoreFault = 7;
  localparam int CauseEcall = 8;

  typedef struct {
    longint unsigned addr;
    byte unsigned mask;
    longint unsigned data;
    bit region;
    longint unsigned pc;
    longint unsigned seq;
  } nh_ref_store_t;

  // Outcome of one interpreted instruction
  typedef struct {
    longint unsigned pc;
    logic [31:0] insn;
    bit trap;
    int cause;
    bit finished;
    bit has_dst;
    bit is_fp;
    int areg;
    longint unsigned value;
  } nh_ref_step_t;

  // Floating-point helpers
  function automatic bit fp_is_nan(longint unsigned bits);
    return bits[62:52] == 11'h7ff && bits[51:0] != 0;
  endfunction

  function automatic longint unsigned fp_result(real value);
    longint unsigned bits;
    bits = $realtobits(value);
    if (fp_is_nan(bits)) return CanonicalNan;
    return bits;
  endfunction

  function automatic real round_integral(real value, int rm);
    real low;
    real fraction;
    low = $floor(value);
    fraction = value - low;
    case (rm)
      1: return value >= 0.0 ? low : $ceil(value);
      2: return low;
      3: return $ceil(value);
      4: begin
        if (fraction > 0.5) return low + 1.0;
        if (fraction < 0.5) return low;
        return value > 0.0 ? low + 1.0 : low;
      end
      default: begin
        if (fraction > 0.5) return low + 1.0;
        if (fraction < 0.5) return low;
        return (low / 2.0 == $floor(low / 2.0)) ? low : low + 1.0;
      end
    endcase
  endfunction

  // Double to integer with RISC-V saturation. kind: 0 W, 1 WU, 2 L, 3 LU.
  function automatic longint unsigned fcvt_to_int(longint unsigned bits, int kind, int rm);
    real value;
    real rounded;
    longint unsigned result;
    bit is_nan;
    bit negative_inf;
    bit positive_inf;
    is_nan = fp_is_nan(bits);
    negative_inf = bits == 64'hfff0_0000_0000_0000;
    positive_inf = bits == 64'h7ff0_0000_0000_0000;
    value = $bitstoreal(bits);
    rounded = (is_nan || negative_inf || positive_inf) ? 0.0 : round_integral(value, rm);
    case (kind)
      0: begin
        if (is_nan || positive_inf || rounded >= TwoTo31) result = 64'h7fff_ffff;
        else if (negative_inf || rounded < -TwoTo31) result = 64'hffff_ffff_8000_0000;
        else result = longint'(rounded);
        return {{32{result[31]}}, result[31:0]};
      end
      1: begin
        if (is_nan || positive_inf || rounded >= TwoTo32) result = 64'hffff_ffff;
        else if (negative_inf || rounded < 0.0) result = 0;
        else result = longint'(rounded);
        return {{32{result[31]}}, result[31:0]};
      end
      2: begin
        if (is_nan || positive_inf || rounded >= TwoTo63) return 64'h7fff_ffff_ffff_ffff;
        if (negative_inf || rounded < -TwoTo63) return 64'h8000_0000_0000_0000;
        return longint'(rounded);
      end
      default: begin
        if (is_nan || positive_inf || rounded >= TwoTo64) return 64'hffff_ffff_ffff_ffff;
        if (negative_inf || rounded < 0.0) return 0;
        if (rounded >= TwoTo63) return longint'(rounded - TwoTo63) + 64'h8000_0000_0000_0000;
        return longint'(rounded);
      end
    endcase
  endfunction

  // Integer to double, rounded to nearest even. kind as above.
  function automatic longint unsigned fcvt_from_int(longint unsigned value, int kind);
    longint unsigned half;
    case (kind)
      0: return $realtobits(real'(longint'({{32{value[31]}}, value[31:0]})));
      1: return $realtobits(real'(longint'({32'h0, value[31:0]})));
      2: return $realtobits(real'(longint'(value)));
      default: begin
        if (!value[63]) return $realtobits(real'(longint'(value)));
        // Keep the dropped bit as a sticky bit so the halving rounds once
        half = (value >> 1) | (value & 64'h1);
        return $realtobits(real'(longint'(half)) * 2.0);
      end
    endcase
  endfunction

  // Integer helpers
  function automatic longint unsigned sext32(longint unsigned value);
    return {{32{value[31]}}, value[31:0]};
  endfunction

  function automatic longint unsigned mul_high(longint unsigned a, longint unsigned b, bit a_signed,
                                               bit b_signed);
    logic [127:0] wide_a;
    logic [127:0] wide_b;
    logic [127:0] product;
    wide_a  = {(a_signed && a[63]) ? 64'hffff_ffff_ffff_ffff : 64'h0, a};
    wide_b  = {(b_signed && b[63]) ? 64'hffff_ffff_ffff_ffff : 64'h0, b};
    product = wide_a * wide_b;
    return product[127:64];
  endfunction

  // RISC-V division, including division by zero and overflow
  function automatic longint unsigned divide(longint unsigned a, longint unsigned b, bit is_signed,
                                             bit remainder);
    if (b == 0) return remainder ? a : 64'hffff_ffff_ffff_ffff;
    if (is_signed) begin
      if (a == 64'h8000_0000_0000_0000 && b == 64'hffff_ffff_ffff_ffff)
        return remainder ? 64'h0 : a;
      return remainder ? longint'($signed(a) % $signed(b)) : longint'($signed(a) / $signed(b));
    end
    return remainder ? a % b : a / b;
  endfunction

  function automatic longint unsigned divide_word(longint unsigned a, longint unsigned b,
                                                  bit is_signed, bit remainder);
    longint unsigned wide_a;
    longint unsigned wide_b;
    wide_a = is_signed ? sext32(a) : {32'h0, a[31:0]};
    wide_b = is_signed ? sext32(b) : {32'h0, b[31:0]};
    if (wide_b == 0) return remainder ? sext32(a) : 64'hffff_ffff_ffff_ffff;
    if (is_signed && a[31:0] == 32'h8000_0000 && b[31:0] == 32'hffff_ffff)
      return remainder ? 64'h0 : sext32(a);
    return sext32(divide(wide_a, wide_b, is_signed, remainder));
  endfunction

  // verilator lint_off DECLFILENAME
  // The model class lives in its package file, which the testbench imports whole
  class nh_ref_model;
    // verilator lint_on DECLFILENAME
    int threads;
    longint unsigned mem[longint unsigned];
    longint unsigned xreg[MaxRefThreads][32];
    longint unsigned freg[MaxRefThreads][32];
    longint unsigned pc[MaxRefThreads];
    bit started[MaxRefThreads];
    bit finished[MaxRefThreads];
    bit lost[MaxRefThreads];
    bit region[MaxRefThreads];
    bit strict[MaxRefThreads];
    bit strict_next[MaxRefThreads];
    bit strict_held[MaxRefThreads];
    bit resv_valid[MaxRefThreads];
    longint unsigned resv_addr[MaxRefThreads];
    longint unsigned commits[MaxRefThreads];
    longint unsigned store_seq[MaxRefThreads];
    nh_ref_store_t pending[MaxRefThreads][$];

    longint unsigned fault_lo;
    longint unsigned fault_hi;
    int fe_trap[MaxRefThreads][longint unsigned];
    longint unsigned shared_lo;
    longint unsigned shared_hi;
    longint unsigned cycle;
    int error_count;

    function new(int thread_count);
      if (thread_count < 1 || thread_count > MaxRefThreads)
        $fatal(1, "nh_ref_model: %0d threads are not supported", thread_count);
      threads = thread_count;
      fault_lo = 64'h0f00_0000;
      fault_hi = 64'h0f00_1000;
      shared_lo = 0;
      shared_hi = 0;
      cycle = 0;
      error_count = 0;
      for (int t = 0; t < MaxRefThreads; t++) begin
        foreach (xreg[t][r]) xreg[t][r] = 0;
        foreach (freg[t][r]) freg[t][r] = 0;
        pc[t] = 0;
        started[t] = 0;
        finished[t] = 0;
        lost[t] = 0;
        region[t] = 0;
        strict[t] = 0;
        strict_next[t] = 0;
        strict_held[t] = 0;
        resv_valid[t] = 0;
        resv_addr[t] = 0;
        commits[t] = 0;
        store_seq[t] = 0;
      end
    endfunction

    function void error(string msg);
      error_count++;
      if (error_count <= MaxReported) $display("REF ERROR @%0d: %s", cycle, msg);
      else if (error_count == MaxReported + 1) $display("REF: further errors are counted only");
    endfunction

    function int errors();
      return error_count;
    endfunction

    function void set_cycle(longint unsigned now);
      cycle = now;
    endfunction

    function void set_fault_range(longint unsigned lo, longint unsigned hi);
      fault_lo = lo;
      fault_hi = hi;
    endfunction

    function void set_fe_trap(int thread, longint unsigned trap_pc, int cause);
      fe_trap[thread][trap_pc] = cause;
    endfunction

    function void set_shared_range(longint unsigned lo, longint unsigned hi);
      shared_lo = lo;
      shared_hi = hi;
    endfunction

    function void set_strict(int thread, bit enable);
      strict[thread] = enable;
    endfunction

    function void set_strict_next(int thread, bit enable);
      strict_next[thread] = enable;
      strict_held[thread] = 1;
      take_policy(thread);
    endfunction

    function void take_policy(int thread);
      if (region[thread] || !strict_held[thread]) return;
      strict[thread] = strict_next[thread];
      strict_held[thread] = 0;
    endfunction

    // A thread restarted by reconfiguration starts outside any region
    function void region_reset(int thread);
      region[thread] = 0;
    endfunction

    // A thread that a mode change leaves out ends where it stands and commits nothing more
    function void stop_thread(int thread);
      finished[thread] = 1;
    endfunction

    // Memory image
    static function int hex_digit(byte c);
      if (c >= "0" && c <= "9") return int'(c) - int'("0");
      if (c >= "a" && c <= "f") return int'(c) - int'("a") + 10;
      if (c >= "A" && c <= "F") return int'(c) - int'("A") + 10;
      return -1;
    endfunction

    function void load_image(int thread, string hex_file, longint unsigned start_pc);
      int fd;
      string line;
      longint unsigned word_index;
      longint unsigned value;
      int digits;
      bit is_address;
      int line_number;
      if (thread < 0 || thread >= threads) begin
        error($sformatf("load_image: thread %0d out of range", thread));
        return;
      end
      fd = $fopen(hex_file, "r");
      if (fd == 0) begin
        error($sformatf("load_image: cannot open %s", hex_file));
        return;
      end
      word_index  = 0;
      line_number = 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        line_number++;
        digits = 0;
        value = 0;
        is_address = 0;
        // One extra step past the end flushes the last token
        for (int i = 0; i <= line.len(); i++) begin
          byte c;
          int  nibble;
          c = i < line.len() ? line[i] : 8'h20;
          nibble = hex_digit(c);
          if (c == "@" && digits == 0) begin
            is_address = 1;
          end else if (nibble >= 0) begin
            value = (value << 4) | longint'(nibble);
            digits++;
          end else if (c == " " || c == "\t" || c == "\n" || c == 8'h0d) begin
            if (is_address && digits > 0) begin
              word_index = value;
            end else if (digits == 16) begin
              mem[word_index] = value;
              word_index++;
            end else if (digits != 0 || is_address) begin
              error($sformatf("load_image: %s line %0d: bad token", hex_file, line_number));
            end
            digits = 0;
            value = 0;
            is_address = 0;
          end else begin
            error($sformatf("load_image: %s line %0d: unexpected character", hex_file, line_number
                  ));
            break;
          end
        end
      end
      $fclose(fd);
      pc[thread] = start_pc;
      started[thread] = 1;
      finished[thread] = 0;
      lost[thread] = 0;
    endfunction

    // Reference memory, little-endian, accesses within one doubleword
    function longint unsigned read_mem(longint unsigned addr, int bytes);
      longint unsigned word;
      longint unsigned value;
      int offset;
      word   = mem.exists(addr >> 3) ? mem[addr>>3] : 64'h0;
      offset = int'(addr & 7);
      value  = word >> (8 * offset);
      if (bytes < 8) value &= (64'h1 << (8 * bytes)) - 1;
      return value;
    endfunction

    function void write_mem(longint unsigned addr, int bytes, longint unsigned value);
      longint unsigned word;
      longint unsigned lane_mask;
      int offset;
      word = mem.exists(addr >> 3) ? mem[addr>>3] : 64'h0;
      offset = int'(addr & 7);
      lane_mask = bytes == 8 ? 64'hffff_ffff_ffff_ffff : (64'h1 << (8 * bytes)) - 1;
      word = (word & ~(lane_mask << (8 * offset))) | ((value & lane_mask) << (8 * offset));
      mem[addr>>3] = word;
    endfunction

    static function byte unsigned lane_byte_mask(longint unsigned addr, int bytes);
      byte unsigned mask;
      mask = bytes == 8 ? 8'hff : byte'((1 << bytes) - 1);
      return mask << (addr & 7);
    endfunction

    static function longint unsigned expand_mask(byte unsigned mask);
      longint unsigned lanes;
      lanes = 0;
      for (int i = 0; i < 8; i++) if (mask[i]) lanes |= 64'hff << (8 * i);
      return lanes;
    endfunction

    function bit in_shared(longint unsigned addr);
      return addr >= shared_lo && addr < shared_hi;
    endfunction

    // Trap cause of a data access, or 0 when it proceeds
    function int access_fault(longint unsigned addr, int bytes, bit is_store);
      if ((addr & (longint'(bytes) - 1)) != 0)
        return is_store ? CauseStoreMisaligned : CauseLoadMisaligned;
      if ((addr >= fault_lo && addr < fault_hi) || addr >= (64'h1 << 40))
        return is_store ? CauseStoreFault : CauseLoadFault;
      return 0;
    endfunction

    function void record_store(int thread, longint unsigned addr, int bytes, longint unsigned value,
                               longint unsigned store_pc);
      nh_ref_store_t entry;
      entry.addr = addr & ~64'h7;
      entry.mask = lane_byte_mask(addr, bytes);
      entry.data = (value << (8 * (addr & 7))) & expand_mask(entry.mask);
      entry.region = region[thread] && !strict[thread];
      entry.pc = store_pc;
      entry.seq = store_seq[thread]++;
      pending[thread].push_back(entry);
      write_mem(addr, bytes, value);
    endfunction

    // Execute one instruction. A load in the shared range takes given_value.
    function void step(int thread, bit given_valid, longint unsigned given_value,
                       output nh_ref_step_t r);
      logic [31:0] insn;
      logic [6:0] opcode;
      logic [2:0] funct3;
      logic [6:0] funct7;
      logic [4:0] rd;
      logic [4:0] rs1_idx;
      logic [4:0] rs2_idx;
      longint unsigned a;
      longint unsigned b;
      longint unsigned imm;
      longint unsigned next_pc;
      longint unsigned result;
      longint unsigned addr;
      bit write_int;
      bit write_fp;
      bit illegal;
      int bytes;
      int fault;

      r = '{default: 0};
      take_policy(thread);
      r.pc = pc[thread];
      insn = 32'(read_mem(pc[thread], 4));
      r.insn = insn;
      if (fe_trap[thread].exists(pc[thread])) begin
        r.trap = 1;
        r.cause = fe_trap[thread][pc[thread]];
        region[thread] = 0;
        pc[thread] = pc[thread] + 4;
        return;
      end
      opcode = insn[6:0];
      funct3 = insn[14:12];
      funct7 = insn[31:25];
      rd = insn[11:7];
      rs1_idx = insn[19:15];
      rs2_idx = insn[24:20];
      a = xreg[thread][rs1_idx];
      b = xreg[thread][rs2_idx];
      imm = {{52{insn[31]}}, insn[31:20]};
      next_pc = pc[thread] + 4;
      result = 0;
      write_int = 0;
      write_fp = 0;
      illegal = 0;
      fault = 0;

      case (opcode)
        7'h37: begin
          result = {{32{insn[31]}}, insn[31:12], 12'h0};
          write_int = 1;
        end
        7'h17: begin
          result = pc[thread] + {{32{insn[31]}}, insn[31:12], 12'h0};
          write_int = 1;
        end
        7'h6f: begin
          result = next_pc;
          write_int = 1;
          next_pc = pc[thread] + {{43{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
        end
        7'h67: begin
          if (funct3 != 0) illegal = 1;
          result = next_pc;
          write_int = 1;
          next_pc = (a + imm) & ~64'h1;
        end

        // Branches
        7'h63: begin
          bit taken;
          taken = 0;
          case (funct3)
            3'd0: taken = a == b;
            3'd1: taken = a != b;
            3'd4: taken = $signed(a) < $signed(b);
            3'd5: taken = $signed(a) >= $signed(b);
            3'd6: taken = a < b;
            3'd7: taken = a >= b;
            default: illegal = 1;
          endcase
          if (taken)
            next_pc = pc[thread] + {{51{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
        end

        // Loads
        7'h03, 7'h07: begin
          bit is_fp_load;
          is_fp_load = opcode == 7'h07;
          bytes = 1 << funct3[1:0];
          if ((!is_fp_load && funct3 == 3'd7) || (is_fp_load && funct3 != 3'd3)) begin
            illegal = 1;
          end else begin
            addr  = a + imm;
            fault = access_fault(addr, bytes, 0);
            if (fault == 0) begin
              if (in_shared(addr) && given_valid) result = given_value;
              else result = read_mem(addr, bytes);
              if (!funct3[2] && !is_fp_load)
                case (bytes)
                  1: result = {{56{result[7]}}, result[7:0]};
                  2: result = {{48{result[15]}}, result[15:0]};
                  4: result = sext32(result);
                  default: ;
                endcase
              if (is_fp_load) write_fp = 1;
              else write_int = 1;
            end
          end
        end

        // Stores
        7'h23, 7'h27: begin
          bytes = 1 << funct3[1:0];
          if ((opcode == 7'h23 && funct3[2]) || (opcode == 7'h27 && funct3 != 3'd3)) begin
            illegal = 1;
          end else begin
            addr  = a + {{52{insn[31]}}, insn[31:25], insn[11:7]};
            fault = access_fault(addr, bytes, 1);
            if (fault == 0)
              record_store(thread, addr, bytes, opcode == 7'h27 ? freg[thread][rs2_idx] : b,
                           pc[thread]);
          end
        end

        // Integer register-immediate
        7'h13: begin
          write_int = 1;
          case (funct3)
            3'd0: result = a + imm;
            3'd1: begin
              if (insn[31:26] != 0) illegal = 1;
              result = a << insn[25:20];
            end
            3'd2: result = {63'h0, $signed(a) < $signed(imm)};
            3'd3: result = {63'h0, a < imm};
            3'd4: result = a ^ imm;
            3'd5: begin
              if (insn[31:26] == 6'h00) result = a >> insn[25:20];
              else if (insn[31:26] == 6'h10) result = $signed(a) >>> insn[25:20];
              else illegal = 1;
            end
            3'd6: result = a | imm;
            default: result = a & imm;
          endcase
        end
        7'h1b: begin
          write_int = 1;
          case (funct3)
            3'd0: result = sext32(a + imm);
            3'd1: begin
              if (funct7 != 0) illegal = 1;
              result = sext32(a << insn[24:20]);
            end
            3'd5: begin
              if (funct7 == 7'h00) result = sext32({32'h0, a[31:0]} >> insn[24:20]);
              else if (funct7 == 7'h20) result = sext32(64'($signed(a[31:0]) >>> insn[24:20]));
              else illegal = 1;
            end
            default: illegal = 1;
          endcase
        end

        // Integer register-register, with multiply and divide
        7'h33: begin
          write_int = 1;
          if (funct7 == 7'h01) begin
            case (funct3)
              3'd0: result = a * b;
              3'd1: result = mul_high(a, b, 1, 1);
              3'd2: result = mul_high(a, b, 1, 0);
              3'd3: result = mul_high(a, b, 0, 0);
              3'd4: result = divide(a, b, 1, 0);
              3'd5: result = divide(a, b, 0, 0);
              3'd6: result = divide(a, b, 1, 1);
              default: result = divide(a, b, 0, 1);
            endcase
          end else if (funct7 == 7'h00) begin
            case (funct3)
              3'd0: result = a + b;
              3'd1: result = a << b[5:0];
              3'd2: result = {63'h0, $signed(a) < $signed(b)};
              3'd3: result = {63'h0, a < b};
              3'd4: result = a ^ b;
              3'd5: result = a >> b[5:0];
              3'd6: result = a | b;
              default: result = a & b;
            endcase
          end else if (funct7 == 7'h20 && funct3 == 3'd0) begin
            result = a - b;
          end else if (funct7 == 7'h20 && funct3 == 3'd5) begin
            result = $signed(a) >>> b[5:0];
          end else begin
            illegal = 1;
          end
        end
        7'h3b: begin
          write_int = 1;
          if (funct7 == 7'h01) begin
            case (funct3)
              3'd0: result = sext32(a * b);
              3'd4: result = divide_word(a, b, 1, 0);
              3'd5: result = divide_word(a, b, 0, 0);
              3'd6: result = divide_word(a, b, 1, 1);
              3'd7: result = divide_word(a, b, 0, 1);
              default: illegal = 1;
            endcase
          end else if (funct7 == 7'h00) begin
            case (funct3)
              3'd0: result = sext32(a + b);
              3'd1: result = sext32(a << b[4:0]);
              3'd5: result = sext32({32'h0, a[31:0]} >> b[4:0]);
              default: illegal = 1;
            endcase
          end else if (funct7 == 7'h20 && funct3 == 3'd0) begin
            result = sext32(a - b);
          end else if (funct7 == 7'h20 && funct3 == 3'd5) begin
            result = sext32(64'($signed(a[31:0]) >>> b[4:0]));
          end else begin
            illegal = 1;
          end
        end

        // Fences end a region
        7'h0f: begin
          if (funct3 > 3'd1) illegal = 1;
          else region[thread] = 0;
        end

        7'h73: begin
          if (insn == 32'h0000_0073) fault = CauseEcall;
          else if (insn == 32'h0010_0073) fault = CauseBreak;
          else illegal = 1;
        end

        // Region markers
        7'h0b: begin
          if (funct3 == 3'd0) region[thread] = 1;
          else if (funct3 == 3'd1) region[thread] = 0;
          else illegal = 1;
        end

        // Atomics
        7'h2f: begin
          logic [4:0] funct5;
          longint unsigned old_value;
          longint unsigned new_value;
          bit is_word;
          bit is_lr;
          bit is_sc;
          funct5 = insn[31:27];
          is_word = funct3 == 3'd2;
          is_lr = funct5 == 5'b00010;
          is_sc = funct5 == 5'b00011;
          bytes = is_word ? 4 : 8;
          addr = a;
          if ((funct3 != 3'd2 && funct3 != 3'd3) || (is_lr && rs2_idx != 0) ||
              !(funct5 inside {5'b00000, 5'b00001, 5'b00010, 5'b00011, 5'b00100, 5'b01000,
                               5'b01100, 5'b10000, 5'b10100, 5'b11000, 5'b11100})) begin
            illegal = 1;
          end else begin
            fault = access_fault(addr, bytes, !is_lr);
          end
          if (!illegal && fault == 0) begin
            region[thread] = 0;
            write_int = 1;
            if (in_shared(addr) && given_valid) old_value = given_value;
            else old_value = read_mem(addr, bytes);
            if (is_word) old_value = sext32(old_value);
            if (is_lr) begin
              result = old_value;
              resv_valid[thread] = 1;
              resv_addr[thread] = addr;
            end else if (is_sc) begin
              // Failure is always legal, success needs the reservation
              if (given_valid) begin
                result = given_value;
                if (given_value > 1)
                  error($sformatf("thread %0d pc %h: SC result %0d", thread, pc[thread], given_value
                        ));
                else if (given_value == 0 && !(resv_valid[thread] && resv_addr[thread] == addr))
                  error($sformatf(
                        "thread %0d pc %h: SC succeeded without a reservation", thread, pc[thread]
                        ));
              end else begin
                result = resv_valid[thread] && resv_addr[thread] == addr ? 0 : 1;
              end
              if (result == 0) write_mem(addr, bytes, b);
              resv_valid[thread] = 0;
            end else begin
              longint unsigned op_a;
              longint unsigned op_b;
              op_a = old_value;
              op_b = is_word ? sext32(b) : b;
              case (funct5)
                5'b00001: new_value = op_b;
                5'b00000: new_value = op_a + op_b;
                5'b00100: new_value = op_a ^ op_b;
                5'b01100: new_value = op_a & op_b;
                5'b01000: new_value = op_a | op_b;
                5'b10000: new_value = $signed(op_a) < $signed(op_b) ? op_a : op_b;
                5'b10100: new_value = $signed(op_a) > $signed(op_b) ? op_a : op_b;
                5'b11000: begin
                  if (is_word) new_value = op_a[31:0] < op_b[31:0] ? op_a : op_b;
                  else new_value = op_a < op_b ? op_a : op_b;
                end
                default: begin
                  if (is_word) new_value = op_a[31:0] > op_b[31:0] ? op_a : op_b;
                  else new_value = op_a > op_b ? op_a : op_b;
                end
              endcase
              result = old_value;
              write_mem(addr, bytes, new_value);
            end
          end
        end

        // Double-precision subset
        7'h53: begin
          real fa;
          real fb;
          fa = $bitstoreal(freg[thread][rs1_idx]);
          fb = $bitstoreal(freg[thread][rs2_idx]);
          if (funct3 inside {3'd5, 3'd6}) illegal = 1;
          case (funct7)
            7'h01: begin
              result   = fp_result(fa + fb);
              write_fp = 1;
            end
            7'h05: begin
              result   = fp_result(fa - fb);
              write_fp = 1;
            end
            7'h09: begin
              result   = fp_result(fa * fb);
              write_fp = 1;
            end
            7'h0d: begin
              result   = fp_result(fa / fb);
              write_fp = 1;
            end
            7'h11: begin
              longint unsigned sign_a;
              longint unsigned sign_b;
              sign_a   = freg[thread][rs1_idx];
              sign_b   = freg[thread][rs2_idx];
              write_fp = 1;
              case (funct3)
                3'd0: result = {sign_b[63], sign_a[62:0]};
                3'd1: result = {~sign_b[63], sign_a[62:0]};
                3'd2: result = {sign_a[63] ^ sign_b[63], sign_a[62:0]};
                default: illegal = 1;
              endcase
            end
            7'h61: begin
              if (rs2_idx > 3) illegal = 1;
              result = fcvt_to_int(freg[thread][rs1_idx], int'(rs2_idx),
                                   funct3 == 3'd7 ? 0 : int'(funct3));
              write_int = 1;
            end
            7'h69: begin
              if (rs2_idx > 3) illegal = 1;
              result   = fcvt_from_int(a, int'(rs2_idx));
              write_fp = 1;
            end
            7'h71: begin
              if (funct3 != 0 || rs2_idx != 0) illegal = 1;
              result = freg[thread][rs1_idx];
              write_int = 1;
            end
            7'h79: begin
              if (funct3 != 0 || rs2_idx != 0) illegal = 1;
              result   = a;
              write_fp = 1;
            end
            default: illegal = 1;
          endcase
        end

        default: illegal = 1;
      endcase

      if (illegal) fault = CauseIllegal;

      // Trapping instruction: no effect, resume at the next one
      if (fault != 0) begin
        r.trap = 1;
        r.cause = fault;
        region[thread] = 0;
        if (fault == CauseEcall && xreg[thread][17] == 93) begin
          r.finished = 1;
          if (xreg[thread][10] != 0)
            error($sformatf("thread %0d: program exited with status %0d", thread, xreg[thread][10]
                  ));
        end
        pc[thread] = pc[thread] + 4;
        return;
      end

      if (write_int && rd != 0) begin
        xreg[thread][rd] = result;
        r.has_dst = 1;
        r.areg = int'(rd);
        r.value = result;
      end
      if (write_fp) begin
        freg[thread][rd] = result;
        r.has_dst = 1;
        r.is_fp = 1;
        r.areg = int'(rd);
        r.value = result;
      end
      pc[thread] = next_pc;
    endfunction

    function bit usable(string what, int thread);
      if (thread < 0 || thread >= threads) begin
        error($sformatf("%s: thread %0d out of range", what, thread));
        return 0;
      end
      if (!started[thread]) begin
        error($sformatf("%s: thread %0d has no program", what, thread));
        return 0;
      end
      if (finished[thread]) begin
        error($sformatf("%s: thread %0d already finished", what, thread));
        return 0;
      end
      return !lost[thread];
    endfunction

    // A PC mismatch stops the checks of that thread, since every later
    // instruction would differ as well
    function bit same_pc(int thread, longint unsigned got, longint unsigned expected);
      if (got == expected) return 1;
      error($sformatf("thread %0d: committed pc %h, expected %h", thread, got, expected));
      lost[thread] = 1;
      return 0;
    endfunction

    function void check_commit(int thread, longint unsigned commit_pc, bit has_dst, bit is_fp,
                               int areg, longint unsigned value);
      nh_ref_step_t r;
      if (!usable("check_commit", thread)) return;
      step(thread, has_dst, value, r);
      if (!same_pc(thread, commit_pc, r.pc)) return;
      commits[thread]++;
      if (r.finished) begin
        finished[thread] = 1;
        return;
      end
      if (r.trap) begin
        error($sformatf(
              "thread %0d commit_pc %h (%h): committed, expected trap cause %0d",
              thread,
              commit_pc,
              r.insn,
              r.cause
              ));
        return;
      end
      if (has_dst != r.has_dst) begin
        error($sformatf(
              "thread %0d commit_pc %h (%h): destination %s, expected %s",
              thread,
              commit_pc,
              r.insn,
              has_dst ? "written" : "none",
              r.has_dst ? "written" : "none"
              ));
        return;
      end
      if (!has_dst) return;
      if (is_fp != r.is_fp || areg != r.areg || value != r.value)
        error($sformatf(
              "thread %0d commit_pc %h (%h): %s%0d = %h, expected %s%0d = %h",
              thread,
              commit_pc,
              r.insn,
              is_fp ? "f" : "x",
              areg,
              value,
              r.is_fp ? "f" : "x",
              r.areg,
              r.value
              ));
    endfunction

    function void check_trap(int thread, longint unsigned commit_pc, int cause);
      nh_ref_step_t r;
      if (!usable("check_trap", thread)) return;
      step(thread, 0, 0, r);
      if (!same_pc(thread, commit_pc, r.pc)) return;
      commits[thread]++;
      if (!r.trap)
        error($sformatf(
              "thread %0d commit_pc %h (%h): trap cause %0d, expected none",
              thread,
              commit_pc,
              r.insn,
              cause
              ));
      else if (cause != r.cause)
        error($sformatf(
              "thread %0d commit_pc %h (%h): trap cause %0d, expected %0d",
              thread,
              commit_pc,
              r.insn,
              cause,
              r.cause
              ));
      if (r.finished) finished[thread] = 1;
    endfunction

    // Match a performed store with the oldest committed one of equal content
    function void store_performed(int thread, longint unsigned addr, byte unsigned mask,
                                  longint unsigned data);
      longint unsigned aligned;
      longint unsigned lanes;
      int match;
      aligned = addr & ~64'h7;
      lanes   = expand_mask(mask);
      if (thread < 0 || thread >= threads) begin
        error($sformatf("store_performed: thread %0d out of range", thread));
        return;
      end
      if (lost[thread]) return;
      match = -1;
      foreach (pending[thread][k]) begin
        if (pending[thread][k].addr == aligned && pending[thread][k].mask == mask &&
            pending[thread][k].data == (data & lanes)) begin
          match = k;
          break;
        end
      end
      if (match < 0) begin
        error($sformatf(
              "thread %0d: performed store %h mask %h data %h matches no committed store",
              thread,
              aligned,
              mask,
              data & lanes
              ));
        return;
      end
      for (int j = 0; j < match; j++) begin
        nh_ref_store_t older;
        nh_ref_store_t younger;
        older   = pending[thread][j];
        younger = pending[thread][match];
        if (!younger.region || !older.region) begin
          error($sformatf(
                "thread %0d: store at pc %h performed before older store at pc %h",
                thread,
                younger.pc,
                older.pc
                ));
          break;
        end
        if (older.addr == younger.addr && (older.mask & younger.mask) != 0) begin
          error($sformatf(
                "thread %0d: store at pc %h passed overlapping store at pc %h",
                thread,
                younger.pc,
                older.pc
                ));
          break;
        end
      end
      pending[thread].delete(match);
    endfunction

    function int pending_stores(int thread);
      return pending[thread].size();
    endfunction

    function void final_check();
      for (int t = 0; t < threads; t++) begin
        if (!started[t]) continue;
        if (lost[t]) begin
          error($sformatf("thread %0d: stopped checking after a pc mismatch", t));
          continue;
        end
        // A thread parked on a jump to itself has ended as well
        if (!finished[t] && read_mem(pc[t], 4) != 64'h0000_006f)
          error($sformatf(
                "thread %0d: ended after %0d instructions without its exit, next pc %h",
                t,
                commits[t],
                pc[t]
                ));
        foreach (pending[t][k])
        error($sformatf(
              "thread %0d: store at pc %h to %h mask %h never performed",
              t,
              pending[t][k].pc,
              pending[t][k].addr,
              pending[t][k].mask
              ));
      end
      for (int t = 0; t < threads; t++)
      if (started[t]) $display("REF: thread %0d committed %0d instructions", t, commits[t]);
      $display("REF: %0d errors", error_count);
    endfunction
  endclass


  // Physical registers as the commit reports show them. A committed uop with a
  // destination releases the old mapping of its register, and an eliminated move
  // shares its source's register, so we count the committed map entries that hold
  // each register and free it when the count reaches zero. A thread's free list is a
  // FIFO: every register a committed uop took was read from its list in commit
  // order, and every freed register is written at the tail, in the order of the
  // lowest commit lane that released it. After a rebuild the order of the list is
  // the walk's, which we do not model, so the first entries of each list are taken
  // on trust and every later one must be the register we freed. A leaked register
  // or one freed twice then shows as a register out of its place.
  localparam int MaxRefPregs = 512;
  localparam int RefClasses = 2;

  typedef struct {
    int thread;
    int rclass;
    int preg;
    int lane;
  } nh_ref_push_t;

  class nh_ref_regmap;
    int threads;
    int num_regs[RefClasses];
    int quota[RefClasses];
    int map[MaxRefThreads][RefClasses][32];
    int holders[RefClasses][MaxRefPregs];
    int owner[RefClasses][MaxRefPregs];
    bit in_list[RefClasses][MaxRefPregs];
    int first_release[RefClasses][MaxRefPregs];
    int list[MaxRefThreads][RefClasses][$];
    int unlisted[MaxRefThreads][RefClasses];
    logic [MaxRefThreads-1:0] active;
    nh_ref_push_t pushes[$];
    int released[$];
    longint unsigned moves[MaxRefThreads];
    longint unsigned copies[MaxRefThreads];
    longint unsigned order_checks[MaxRefThreads];
    longint unsigned shared_peak[RefClasses];
    longint unsigned cycle;
    int error_count;

    function new(int thread_count, int int_regs, int fp_regs);
      threads = thread_count;
      num_regs[0] = int_regs;
      num_regs[1] = fp_regs;
      error_count = 0;
      cycle = 0;
      reset();
    endfunction

    function void error(string msg);
      error_count++;
      if (error_count <= MaxReported) $display("REGS ERROR @%0d: %s", cycle, msg);
      else if (error_count == MaxReported + 1) $display("REGS: further errors are counted only");
    endfunction

    function int errors();
      return error_count;
    endfunction

    static function string reg_name(int rclass, int areg);
      return $sformatf("%s%0d", rclass == 1 ? "f" : "x", areg);
    endfunction

    // Every map back to register 0, as after reset and before its build
    function void reset();
      for (int t = 0; t < MaxRefThreads; t++) begin
        moves[t] = 0;
        copies[t] = 0;
        order_checks[t] = 0;
        for (int c = 0; c < RefClasses; c++) begin
          for (int a = 0; a < 32; a++) map[t][c][a] = 0;
          list[t][c].delete();
          unlisted[t][c] = 0;
        end
      end
      for (int c = 0; c < RefClasses; c++) begin
        shared_peak[c] = 0;
        for (int p = 0; p < MaxRefPregs; p++) begin
          holders[c][p] = 0;
          owner[c][p] = -1;
          in_list[c][p] = 0;
          first_release[c][p] = -1;
        end
      end
      active = '0;
      pushes.delete();
      released.delete();
    endfunction

    function int distinct_held(int thread, int rclass);
      int count;
      count = 0;
      for (int p = 1; p < num_regs[rclass]; p++)
        if (holders[rclass][p] > 0 && owner[rclass][p] == thread) count++;
      return count;
    endfunction

    function void release_reg(int thread, int rclass, int preg, int lane);
      if (preg == 0) return;
      if (holders[rclass][preg] <= 0) begin
        error($sformatf("register %0d/%0d released by thread %0d with no committed holder",
                        rclass, preg, thread));
        return;
      end
      if (first_release[rclass][preg] < 0) begin
        first_release[rclass][preg] = lane;
        released.push_back(rclass * MaxRefPregs + preg);
      end
      holders[rclass][preg]--;
      if (holders[rclass][preg] == 0) begin
        pushes.push_back('{thread: thread, rclass: rclass, preg: preg, lane: lane});
        owner[rclass][preg] = -1;
      end
    endfunction

    // New free lists from the surviving maps. A thread that has left the mode since the
    // last rebuild loses its maps, even when it is active again, and a thread that stayed
    // active keeps them.
    function void rebuild(logic [MaxRefThreads-1:0] new_active, logic [MaxRefThreads-1:0] left);
      int count;
      count = 0;
      for (int t = 0; t < threads; t++) if (new_active[t]) count++;
      if (count == 0) return;
      if (pushes.size() != 0) end_cycle();
      for (int c = 0; c < RefClasses; c++) begin
        quota[c] = (num_regs[c] - 1) / count;
        for (int p = 0; p < MaxRefPregs; p++) in_list[c][p] = 0;
      end
      for (int t = 0; t < threads; t++) begin
        for (int c = 0; c < RefClasses; c++) begin
          list[t][c].delete();
          if (!new_active[t] || left[t]) begin
            for (int a = 0; a < 32; a++) begin
              if (map[t][c][a] != 0) begin
                holders[c][map[t][c][a]]--;
                if (holders[c][map[t][c][a]] == 0) owner[c][map[t][c][a]] = -1;
              end
              map[t][c][a] = 0;
            end
          end
        end
      end
      for (int t = 0; t < threads; t++) begin
        for (int c = 0; c < RefClasses; c++) begin
          int entries;
          unlisted[t][c] = new_active[t] ? quota[c] - distinct_held(t, c) : 0;
          entries = 0;
          for (int a = 0; a < 32; a++) if (map[t][c][a] != 0) entries++;
          if (entries > distinct_held(t, c))
            $display("REGS: rebuild keeps %0d registers of class %0d for %0d map entries of thread %0d",
                     distinct_held(t, c), c, entries, t);
        end
      end
      pushes.delete();
      active = new_active;
    endfunction

    // A register a committed uop took from its thread's list
    function void take_from_list(int thread, int rclass, int preg, longint unsigned tag);
      if (unlisted[thread][rclass] > 0) begin
        if (in_list[rclass][preg])
          error($sformatf("thread %0d pc %h took register %0d/%0d ahead of its place in the list",
                          thread, tag, rclass, preg));
        unlisted[thread][rclass]--;
        return;
      end
      order_checks[thread]++;
      if (list[thread][rclass].size() == 0) begin
        error($sformatf("thread %0d pc %h took register %0d/%0d from an empty list",
                        thread, tag, rclass, preg));
        return;
      end
      if (list[thread][rclass][0] != preg) begin
        error($sformatf(
              "thread %0d pc %h took register %0d/%0d, the list has %0d next (%0d entries)",
              thread, tag, rclass, preg, list[thread][rclass][0], list[thread][rclass].size()));
        // Step past the register taken, so that one fault is reported once
        foreach (list[thread][rclass][k]) begin
          if (list[thread][rclass][k] == preg) begin
            list[thread][rclass].delete(k);
            in_list[rclass][preg] = 0;
            return;
          end
        end
        return;
      end
      void'(list[thread][rclass].pop_front());
      in_list[rclass][preg] = 0;
    endfunction

    // One commit slot with a destination. src_valid clear means a move from x0.
    function void commit(int lane, int thread, longint unsigned tag, int rclass, int areg,
                         int dst, int old_dst, bit move, bit marked, bit src_valid, int src_areg);
      int expected;
      if (active == '0) error($sformatf("thread %0d pc %h committed before any build", thread, tag));
      if (dst < 0 || dst >= num_regs[rclass]) begin
        error($sformatf("thread %0d pc %h: register %0d/%0d out of range", thread, tag, rclass, dst));
        return;
      end
      if (old_dst != map[thread][rclass][areg])
        error($sformatf("thread %0d pc %h releases register %0d/%0d, %s was mapped to %0d",
                        thread, tag, rclass, old_dst, reg_name(rclass, areg),
                        map[thread][rclass][areg]));

      if (marked) copies[thread]++;
      if (move) begin
        moves[thread]++;
        expected = src_valid ? map[thread][rclass][src_areg] : 0;
        if (!marked)
          error($sformatf("thread %0d pc %h: commit slot has move set on an unmarked uop",
                          thread, tag));
        else if (dst != expected)
          error($sformatf("thread %0d pc %h: move shares register %0d/%0d, %s holds %0d",
                          thread, tag, rclass, dst,
                          src_valid ? reg_name(rclass, src_areg) : "x0", expected));
        if (dst != 0) begin
          if (holders[rclass][dst] == 0 || owner[rclass][dst] != thread)
            error($sformatf("thread %0d pc %h: move shares register %0d/%0d, which no map of the thread holds",
                            thread, tag, rclass, dst));
          holders[rclass][dst]++;
          owner[rclass][dst] = thread;
          if (longint'(holders[rclass][dst]) > shared_peak[rclass])
            shared_peak[rclass] = longint'(holders[rclass][dst]);
        end
      end else begin
        if (dst == 0)
          error($sformatf("thread %0d pc %h maps register 0 without a move", thread, tag));
        else if (holders[rclass][dst] > 0)
          error($sformatf("thread %0d pc %h took register %0d/%0d, held by %0d maps of thread %0d",
                          thread, tag, rclass, dst, holders[rclass][dst], owner[rclass][dst]));
        else if (first_release[rclass][dst] >= 0)
          error($sformatf("thread %0d pc %h took register %0d/%0d, released in the same cycle",
                          thread, tag, rclass, dst));
        if (dst != 0) begin
          take_from_list(thread, rclass, dst, tag);
          holders[rclass][dst] = 1;
          owner[rclass][dst] = thread;
        end
      end

      release_reg(thread, rclass, map[thread][rclass][areg], lane);
      map[thread][rclass][areg] = dst;
    endfunction

    // Pushes of the cycle's commits, each at the lowest lane that released its register
    function void end_cycle();
      for (int lane = 0; lane < 4; lane++) begin
        foreach (pushes[k]) begin
          nh_ref_push_t push;
          push = pushes[k];
          if (first_release[push.rclass][push.preg] != lane) continue;
          if (holders[push.rclass][push.preg] != 0) continue;
          list[push.thread][push.rclass].push_back(push.preg);
          in_list[push.rclass][push.preg] = 1;
        end
      end
      foreach (released[k]) first_release[released[k] / MaxRefPregs][released[k] % MaxRefPregs] = -1;
      released.delete();
      pushes.delete();
    endfunction

    // Every register other than 0 is in one list, held by the maps of one thread, or
    // among the entries the walk placed, and each thread owns its quota
    function void final_check();
      int count[RefClasses][MaxRefPregs];
      int first_owner[RefClasses][MaxRefPregs];
      int seen[RefClasses][MaxRefPregs];
      if (pushes.size() != 0) end_cycle();
      if (active == '0) return;
      for (int c = 0; c < RefClasses; c++) begin
        for (int p = 0; p < MaxRefPregs; p++) begin
          count[c][p] = 0;
          first_owner[c][p] = -1;
          seen[c][p] = 0;
        end
      end
      for (int t = 0; t < threads; t++) begin
        for (int c = 0; c < RefClasses; c++) begin
          for (int a = 0; a < 32; a++) begin
            int p;
            p = map[t][c][a];
            if (p == 0) continue;
            count[c][p]++;
            if (first_owner[c][p] < 0) first_owner[c][p] = t;
            else if (first_owner[c][p] != t)
              error($sformatf("register %0d/%0d is held by threads %0d and %0d", c, p,
                              first_owner[c][p], t));
          end
          foreach (list[t][c][k]) seen[c][list[t][c][k]]++;
        end
      end
      for (int c = 0; c < RefClasses; c++) begin
        for (int p = 1; p < num_regs[c]; p++) begin
          if (count[c][p] != holders[c][p])
            error($sformatf("register %0d/%0d has %0d holders, %0d map entries hold it", c, p,
                            holders[c][p], count[c][p]));
          if (seen[c][p] > 1 || (seen[c][p] == 1 && count[c][p] > 0))
            error($sformatf("register %0d/%0d is listed %0d times and held %0d times", c, p,
                            seen[c][p], count[c][p]));
        end
      end
      for (int t = 0; t < threads; t++) begin
        if (!active[t]) continue;
        for (int c = 0; c < RefClasses; c++) begin
          int owned;
          owned = unlisted[t][c] + list[t][c].size() + distinct_held(t, c);
          if (owned != quota[c])
            error($sformatf("thread %0d owns %0d registers of class %0d, quota %0d", t, owned, c,
                            quota[c]));
        end
      end
      for (int t = 0; t < threads; t++)
        if (active[t] || copies[t] != 0)
          $display("REGS: thread %0d eliminated %0d of %0d copies, %0d list order checks", t,
                   moves[t], copies[t], order_checks[t]);
      $display("REGS: most maps on one register %0d integer, %0d FP; %0d errors", shared_peak[0],
               shared_peak[1], error_count);
    endfunction
  endclass

endpackage
/* verilator lint_on UNUSEDSIGNAL */
