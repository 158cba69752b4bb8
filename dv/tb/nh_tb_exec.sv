// Register file, execution units and AGUs around the issue ports
module nh_tb_exec
  import nh_pkg::*;
  import nh_tb_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    input nh_issue_t      [ NumIssuePorts-1:0] issue_i,
    input nh_tb_payload_t                      issue_payload_i[NumIssuePorts],
    input nh_flush_t      [    NumFlushes-1:0] flush_i,
    input nh_resolve_t    [   NumResolves-1:0] resolve_i,
    input nh_prf_write_t  [NumLoadResults-1:0] load_result_i,

    output nh_exec_result_t [NumExecPorts-1:0] exec_result_o,
    output nh_slot_req_t    [NumExecPorts-1:0] exec_slot_req_o,
    input  logic            [NumExecPorts-1:0] exec_slot_gnt_i,
    output nh_addr_result_t [NumAddrPorts-1:0] addr_result_o,
    output nh_atomic_wr_t                      atomic_wr_o
);

  localparam int unsigned MaxPregs = Cfg.int_pregs > Cfg.fp_pregs ? Cfg.int_pregs : Cfg.fp_pregs;
  localparam int unsigned PipeDepth = 4;
  // Nothing in the issue contract limits variable-latency uops in flight on a port
  // except the ROB, so the queue holds one per ROB entry
  localparam int unsigned VarDepth = Cfg.rob_entries;
  localparam logic [63:0] UnwrittenValue = 64'hBAD0_BAD0_BAD0_BAD0;

  typedef struct packed {
    logic valid;
    thread_t thread;
    rob_idx_t rob_idx;
    br_mask_t br_mask;
    preg_ref_t dst;
    xdata_t value;
    logic exc;
    cause_t cause;
  } pipe_entry_t;

  typedef struct packed {
    logic valid;
    nh_issue_t issue;
    nh_tb_payload_t payload;
    xdata_t src1;
    xdata_t src2;
    logic exc;
    cause_t cause;
    longint unsigned ready_cycle;
  } var_entry_t;

  // Register file
  xdata_t prf[2][MaxPregs];

  function automatic xdata_t prf_read(preg_ref_t ref_in);
    if (!ref_in.valid) return '0;
    return prf[ref_in.rclass][ref_in.idx];
  endfunction

  function automatic bit killed(thread_t thread, br_mask_t mask);
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush_i[f].valid && flush_i[f].thread == thread &&
          (flush_i[f].kind == FLUSH_THREAD || mask[flush_i[f].ckpt]))
        return 1;
    end
    return 0;
  endfunction

  function automatic br_mask_t resolved(thread_t thread, br_mask_t mask);
    br_mask_t out_mask = mask;
    for (int r = 0; r < NumResolves; r++) begin
      if (resolve_i[r].valid && resolve_i[r].thread == thread) out_mask[resolve_i[r].ckpt] = 1'b0;
    end
    return out_mask;
  endfunction

  pipe_entry_t pipe[NumExecPorts][PipeDepth];
  var_entry_t var_queue[NumExecPorts][VarDepth];
  logic [NumExecPorts-1:0] req_active;
  logic [NumExecPorts-1:0] req_shown;
  int unsigned req_slot[NumExecPorts];
  int unsigned req_shown_slot[NumExecPorts];
  longint unsigned cycle;
  bit written_now[logic [PregW:0]];

  // Results of this cycle
  nh_exec_result_t result_now[NumExecPorts];
  nh_prf_write_t write_now[NumExecPorts];
  logic [NumExecPorts-1:0] var_grant_now;
  int result_sources[NumExecPorts];

  always_comb begin
    for (int p = 0; p < NumExecPorts; p++) begin
      xdata_t value;
      xdata_t next_pc;
      nh_issue_t iss;
      result_now[p] = '0;
      write_now[p] = '0;
      var_grant_now[p] = 1'b0;
      result_sources[p] = 0;
      iss = issue_i[p];

      // latency one, straight from the issue port
      if (iss.valid && iss.lat == LAT_1 && !killed(iss.thread, iss.br_mask)) begin
        nh_tb_execute(issue_payload_i[p], prf_read(iss.src1), prf_read(iss.src2), value, next_pc);
        result_sources[p]++;
        result_now[p].valid   = 1'b1;
        result_now[p].thread  = iss.thread;
        result_now[p].rob_idx = iss.rob_idx;
        if (iss.op == OP_BRANCH && iss.ckpt_valid) begin
          result_now[p].br_valid = 1'b1;
          result_now[p].br_mispredict = next_pc != issue_payload_i[p].pred_next;
          result_now[p].ckpt = iss.ckpt;
          result_now[p].br_target = next_pc;
        end
        write_now[p].valid = iss.dst.valid;
        write_now[p].dst   = iss.dst;
        write_now[p].data  = value;
      end

      // fixed-latency pipe
      if (pipe[p][0].valid && !killed(pipe[p][0].thread, pipe[p][0].br_mask)) begin
        result_sources[p]++;
        if (result_sources[p] == 1) begin
          result_now[p].valid = 1'b1;
          result_now[p].thread = pipe[p][0].thread;
          result_now[p].rob_idx = pipe[p][0].rob_idx;
          result_now[p].exc = pipe[p][0].exc;
          result_now[p].cause = pipe[p][0].cause;
          write_now[p].valid = pipe[p][0].dst.valid;
          write_now[p].dst = pipe[p][0].dst;
          write_now[p].data = pipe[p][0].value;
        end
      end

      // granted variable-latency result
      if (exec_slot_gnt_i[p] && req_shown[p] && var_queue[p][req_shown_slot[p]].valid && !killed(
              var_queue[p][req_shown_slot[p]].issue.thread,
              var_queue[p][req_shown_slot[p]].issue.br_mask
          )) begin
        result_sources[p]++;
        var_grant_now[p] = 1'b1;
        if (result_sources[p] == 1) begin
          result_now[p].valid = 1'b1;
          result_now[p].thread = var_queue[p][req_shown_slot[p]].issue.thread;
          result_now[p].rob_idx = var_queue[p][req_shown_slot[p]].issue.rob_idx;
          result_now[p].exc = var_queue[p][req_shown_slot[p]].exc;
          result_now[p].cause = var_queue[p][req_shown_slot[p]].cause;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumExecPorts; p++) begin
      exec_result_o[p]   = result_now[p];
      exec_slot_req_o[p] = '0;
      if (req_active[p] && !exec_slot_gnt_i[p] && var_queue[p][req_slot[p]].valid) begin
        exec_slot_req_o[p].valid = 1'b1;
        exec_slot_req_o[p].dst   = var_queue[p][req_slot[p]].issue.dst;
      end
    end
  end

  // Address exceptions of an atomic, checked at issue
  function automatic logic [CauseW:0] atomic_check(nh_issue_t iss, xdata_t addr);
    logic is_load;
    is_load = iss.op == OP_LR;
    if (addr % 64'(size_bytes(iss.size)) != 0)
      return {1'b1, cause_t'(is_load ? CauseLoadMisaligned : CauseStoreMisaligned)};
    if ((addr >= nh_tb_knobs::fault_lo && addr < nh_tb_knobs::fault_hi) || addr >= 64'd1 << PaddrW)
      return {1'b1, cause_t'(is_load ? CauseLoadFault : CauseStoreFault)};
    return '0;
  endfunction

  // Atomics perform at their grant, so a killed one leaves memory alone
  function automatic void atomic_execute(input var_entry_t entry, output xdata_t value,
                                         output logic wrote);
    longint unsigned addr;
    longint unsigned dword_addr;
    longint unsigned old_dword;
    xdata_t old_value;
    xdata_t new_value;
    logic [4:0] funct5;
    int thread;
    byte unsigned mask;
    addr = entry.src1;
    funct5 = entry.payload.insn[31:27];
    thread = int'(entry.issue.thread);
    wrote = 0;
    value = '0;
    new_value = '0;
    dword_addr = addr & ~64'd7;
    old_dword = nh_tb_mem::read64(dword_addr);
    old_value = load_extract(old_dword, addr[2:0], entry.issue.size, 0);
    mask = nh_byte_mask(entry.issue.size, addr[2:0]);

    unique case (entry.issue.op)
      OP_LR: begin
        value = old_value;
        nh_tb_resv::valid[thread] = 1;
        nh_tb_resv::addr[thread] = addr;
        return;
      end
      OP_SC: begin
        if (nh_tb_resv::valid[thread] && nh_tb_resv::addr[thread] == addr) begin
          value = 0;
          new_value = entry.src2;
          wrote = 1;
        end else begin
          value = 1;
        end
        nh_tb_resv::valid[thread] = 0;
      end
      default: begin
        value = old_value;
        wrote = 1;
        unique case (funct5)
          5'b00000: new_value = old_value + entry.src2;
          5'b00001: new_value = entry.src2;
          5'b00100: new_value = old_value ^ entry.src2;
          5'b01100: new_value = old_value & entry.src2;
          5'b01000: new_value = old_value | entry.src2;
          default: begin
            xdata_t a;
            xdata_t b;
            bit less_signed;
            bit less_unsigned;
            a = old_value;
            b = entry.issue.size == SIZE_W ? sext32(entry.src2[31:0]) : entry.src2;
            less_signed = $signed(a) < $signed(b);
            less_unsigned = entry.issue.size == SIZE_W ? a[31:0] < b[31:0] : a < b;
            unique case (funct5)
              5'b10000: new_value = less_signed ? a : b;
              5'b10100: new_value = less_signed ? b : a;
              5'b11000: new_value = less_unsigned ? a : b;
              default:  new_value = less_unsigned ? b : a;
            endcase
          end
        endcase
      end
    endcase

    if (wrote) begin
      xdata_t lanes;
      lanes = new_value << (8 * addr[2:0]);
      nh_tb_mem::write_masked(dword_addr, mask, lanes);
      nh_tb_resv::write_seen(thread, addr);
      nh_tb_log::store(thread, dword_addr, mask, lanes, 1);
    end
  endfunction


  // Result, PRF write and pipe advance
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < 2; c++) begin
        for (int r = 0; r < int'(MaxPregs); r++) prf[c][r] <= r == 0 ? '0 : UnwrittenValue;
      end
      for (int p = 0; p < NumExecPorts; p++) begin
        for (int d = 0; d < PipeDepth; d++) pipe[p][d] <= '0;
        for (int v = 0; v < VarDepth; v++) var_queue[p][v] <= '0;
        req_slot[p] <= 0;
        req_shown_slot[p] <= 0;
      end
      req_active <= '0;
      req_shown <= '0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      written_now.delete();

      for (int p = 0; p < NumExecPorts; p++) begin
        nh_issue_t iss;
        pipe_entry_t entry;
        xdata_t value;
        xdata_t next_pc;
        iss = issue_i[p];

        if (result_sources[p] > 1)
          nh_tb_log::error($sformatf("exec port %0d: %0d results in one cycle", p, result_sources[p]
                           ));

        // PRF write of this cycle's result
        if (write_now[p].valid) prf_write(write_now[p].dst, write_now[p].data, "exec");

        // Advance the pipe, kill and resolve
        for (int d = 0; d < PipeDepth - 1; d++) begin
          entry = pipe[p][d+1];
          if (entry.valid && killed(entry.thread, entry.br_mask)) entry.valid = 1'b0;
          entry.br_mask = resolved(entry.thread, entry.br_mask);
          pipe[p][d] <= entry;
        end
        pipe[p][PipeDepth-1] <= '0;

        // New fixed-latency uop
        if (iss.valid && (iss.lat == LAT_3 || iss.lat == LAT_4) && !killed(
                iss.thread, iss.br_mask
            )) begin
          int slot;
          nh_tb_execute(issue_payload_i[p], prf_read(iss.src1), prf_read(iss.src2), value, next_pc);
          entry = '0;
          entry.valid = 1'b1;
          entry.thread = iss.thread;
          entry.rob_idx = iss.rob_idx;
          entry.br_mask = resolved(iss.thread, iss.br_mask);
          entry.dst = iss.dst;
          entry.value = value;
          slot = iss.lat == LAT_3 ? 1 : 2;
          if (pipe[p][slot+1].valid)
            nh_tb_log::error($sformatf(
                             "exec port %0d: latency clash at issue of rob %0d", p, iss.rob_idx));
          pipe[p][slot] <= entry;
        end

        // Granted variable-latency uop
        if (var_grant_now[p]) begin
          var_entry_t ventry;
          logic wrote;
          ventry = var_queue[p][req_shown_slot[p]];
          if (ventry.exc) begin
            value = '0;
          end else if (ventry.issue.op inside {OP_AMO, OP_LR, OP_SC}) begin
            atomic_execute(ventry, value, wrote);
          end else begin
            nh_tb_execute(ventry.payload, ventry.src1, ventry.src2, value, next_pc);
          end
          if (!ventry.exc && ventry.issue.dst.valid) prf_write(ventry.issue.dst, value, "var");
          var_queue[p][req_shown_slot[p]].valid <= 1'b0;
        end else if (exec_slot_gnt_i[p] && !req_shown[p]) begin
          nh_tb_log::error($sformatf("exec port %0d: slot grant without a request", p));
        end

        // Kill and resolve queued variable-latency uops
        for (int v = 0; v < VarDepth; v++) begin
          if (var_queue[p][v].valid && !(var_grant_now[p] && req_shown_slot[p] == v)) begin
            if (killed(var_queue[p][v].issue.thread, var_queue[p][v].issue.br_mask))
              var_queue[p][v].valid <= 1'b0;
            else
              var_queue[p][v].issue.br_mask <= resolved(
                  var_queue[p][v].issue.thread, var_queue[p][v].issue.br_mask
              );
          end
        end

        // New variable-latency uop
        if (iss.valid && iss.lat == LAT_VAR && !killed(iss.thread, iss.br_mask)) begin
          int free_slot;
          var_entry_t ventry;
          free_slot = -1;
          for (int v = VarDepth - 1; v >= 0; v--) begin
            if (!var_queue[p][v].valid && !(req_active[p] && req_slot[p] == v)) free_slot = v;
          end
          ventry = '0;
          ventry.valid = 1'b1;
          ventry.issue = iss;
          ventry.issue.br_mask = resolved(iss.thread, iss.br_mask);
          ventry.payload = issue_payload_i[p];
          ventry.src1 = prf_read(iss.src1);
          ventry.src2 = prf_read(iss.src2);
          if (iss.op inside {OP_AMO, OP_LR, OP_SC})
            {ventry.exc, ventry.cause} = atomic_check(iss, ventry.src1);
          ventry.ready_cycle = cycle + longint'(iss.op inside {OP_AMO, OP_LR, OP_SC} ?
              nh_tb_knobs::amo_lat :
              nh_tb_knobs::div_lat_min + $urandom_range(
              0, nh_tb_knobs::div_lat_max - nh_tb_knobs::div_lat_min));
          if (free_slot < 0) nh_tb_log::error($sformatf("exec port %0d: variable queue full", p));
          else var_queue[p][free_slot] <= ventry;
        end

        // Slot request for the next cycle
        req_shown[p] <= exec_slot_req_o[p].valid;
        req_shown_slot[p] <= req_slot[p];
        if (req_active[p] && (var_grant_now[p] || !var_queue[p][req_slot[p]].valid || killed(
                var_queue[p][req_slot[p]].issue.thread, var_queue[p][req_slot[p]].issue.br_mask
            ) || (exec_slot_gnt_i[p] && req_shown[p]))) begin
          req_active[p] <= 1'b0;
        end else if (!req_active[p]) begin
          longint unsigned oldest;
          int pick;
          pick   = -1;
          oldest = '1;
          for (int v = 0; v < VarDepth; v++) begin
            if (var_queue[p][v].valid && var_queue[p][v].ready_cycle <= cycle &&
                var_queue[p][v].ready_cycle < oldest &&
                !killed(
                    var_queue[p][v].issue.thread, var_queue[p][v].issue.br_mask
                ) && !(var_grant_now[p] && req_shown_slot[p] == v)) begin
              oldest = var_queue[p][v].ready_cycle;
              pick   = v;
            end
          end
          if (pick >= 0) begin
            req_active[p] <= 1'b1;
            req_slot[p]   <= pick;
          end
        end
      end

      // Load results
      for (int l = 0; l < NumLoadResults; l++) begin
        if (load_result_i[l].valid) prf_write(load_result_i[l].dst, load_result_i[l].data, "load");
      end
    end
  end

  // Never register 0, never past the class size, one write per register and cycle

  task automatic prf_write(preg_ref_t dst, xdata_t data, string source);
    if (dst.idx == '0) begin
      nh_tb_log::error($sformatf("%s write to physical register 0 of class %0d", source, dst.rclass
                       ));
      return;
    end
    if (int'(dst.idx) >= (dst.rclass == RC_INT ? int'(Cfg.int_pregs) : int'(Cfg.fp_pregs))) begin
      nh_tb_log::error($sformatf("%s write to register %0d out of range", source, dst.idx));
      return;
    end
    if (written_now.exists({dst.rclass, dst.idx}))
      nh_tb_log::error($sformatf(
                       "%s and another result write register %0d of class %0d in one cycle",
                       source,
                       dst.idx,
                       dst.rclass
                       ));
    written_now[{dst.rclass, dst.idx}] = 1;
    prf[dst.rclass][dst.idx] <= data;
  endtask

  // Address generation, result in the cycle after issue
  nh_addr_result_t agu_next[NumAddrPorts];
  nh_addr_result_t agu_reg[NumAddrPorts];
  br_mask_t issue_mask_at_agu[NumAddrPorts];

  always_comb begin
    for (int k = 0; k < NumAddrPorts; k++) begin
      nh_issue_t iss;
      logic [63:0] addr;
      logic is_store;
      int bytes;
      iss = issue_i[ISSUE_LD0+k];
      is_store = issue_payload_i[ISSUE_LD0+k].insn[5];
      agu_next[k] = '0;
      if (iss.valid && !killed(iss.thread, iss.br_mask)) begin
        addr = prf_read(iss.src1) + (is_store ? imm_s(issue_payload_i[ISSUE_LD0+k].insn) :
                                     imm_i(issue_payload_i[ISSUE_LD0+k].insn));
        bytes = size_bytes(iss.size);
        agu_next[k].valid = 1'b1;
        agu_next[k].thread = iss.thread;
        agu_next[k].rob_idx = iss.rob_idx;
        agu_next[k].lq_idx = iss.lq_idx;
        agu_next[k].sq_idx = iss.sq_idx;
        agu_next[k].paddr = paddr_t'(addr);
        agu_next[k].size = iss.size;
        agu_next[k].data = is_store ? prf_read(iss.src2) : '0;
        if (addr % 64'(bytes) != 0) begin
          agu_next[k].exc   = 1'b1;
          agu_next[k].cause = cause_t'(is_store ? CauseStoreMisaligned : CauseLoadMisaligned);
        end else if ((addr >= nh_tb_knobs::fault_lo && addr < nh_tb_knobs::fault_hi) ||
                     addr >= 64'd1 << PaddrW) begin
          agu_next[k].exc   = 1'b1;
          agu_next[k].cause = cause_t'(is_store ? CauseStoreFault : CauseLoadFault);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumAddrPorts; k++) agu_reg[k] <= '0;
    end else begin
      for (int k = 0; k < NumAddrPorts; k++) begin
        agu_reg[k] <= agu_next[k];
        agu_reg[k].valid <= agu_next[k].valid;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NumAddrPorts; k++) begin
      addr_result_o[k] = agu_reg[k];
      if (killed(
              agu_reg[k].thread, issue_mask_at_agu[k]
          ) && !(k == NumAddrPorts - 1 && nh_tb_knobs::st_addr_in_flush))
        addr_result_o[k].valid = 1'b0;
    end
  end

  // Branch mask of each address in flight, for kills in its result cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumAddrPorts; k++) issue_mask_at_agu[k] <= '0;
    end else begin
      for (int k = 0; k < NumAddrPorts; k++)
      issue_mask_at_agu[k] <= resolved(issue_i[ISSUE_LD0+k].thread, issue_i[ISSUE_LD0+k].br_mask);
    end
  end

  // Atomic write, reported in the cycle the AMO or a successful SC performs
  nh_atomic_wr_t atomic_wr_now;

  always_comb begin
    atomic_wr_now = '0;
    for (int p = 0; p < NumExecPorts; p++) begin
      var_entry_t entry;
      entry = var_queue[p][req_shown_slot[p]];
      if (var_grant_now[p] && !entry.exc && (entry.issue.op == OP_AMO ||
          (entry.issue.op == OP_SC && nh_tb_resv::valid[entry.issue.thread] &&
           nh_tb_resv::addr[entry.issue.thread] == entry.src1))) begin
        atomic_wr_now.valid  = 1'b1;
        atomic_wr_now.thread = entry.issue.thread;
        atomic_wr_now.line   = line_t'(entry.src1 >> LineOffsetW);
      end
    end
  end

  // The report is held from the falling edge. Driven straight from the grant,
  // it raced the clock edge that retires the granted entry and clears the
  // reservation, so whether the LQ saw it depended on process order.
  always_ff @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) atomic_wr_o <= '0;
    else atomic_wr_o <= atomic_wr_now;
  end

endmodule
