// Front end: fetch from the program image, decode, predict, follow redirects
module nh_tb_fe
  import nh_pkg::*;
  import nh_tb_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    output logic [Cfg.threads-1:0] fe_valid_o,
    output nh_uop_t [Cfg.threads-1:0][GroupWidth-1:0] fe_uop_o,
    output nh_tb_payload_t fe_payload_o[Cfg.threads][GroupWidth],
    output nh_tb_tag_t fe_tag_o[Cfg.threads][GroupWidth],
    input logic fe_take_valid_i,
    input thread_t fe_take_thread_i,
    input logic [GroupCntW-1:0] fe_take_count_i,

    input nh_flush_t  [NumFlushes-1:0] flush_i,
    input nh_tb_tag_t                  flush_tag_i[NumFlushes]
);

  localparam int Threads = Cfg.threads;
  localparam int BufferDepth = 8;

  typedef struct {
    nh_uop_t uop;
    nh_tb_payload_t payload;
  } fetched_t;

  fetched_t buffer[Threads][$];
  longint unsigned fetch_pc[Threads];
  bit fetch_stop[Threads];
  // Written only by the test through start and stop_all
  bit running[Threads];
  bit drop_buffer[Threads];
  longint unsigned exit_pc[Threads];
  int taken_uops[Threads];
  longint unsigned bubbles;

  // Front-end exceptions that a test puts on decoded uops, by PC
  int fault_cause[longint unsigned];

  // Test control
  function automatic void start(int thread, longint unsigned pc, longint unsigned exit_at);
    running[thread] = 1;
    exit_pc[thread] = exit_at;
    fetch_pc[thread] = pc;
    fetch_stop[thread] = 0;
    drop_buffer[thread] = 0;
    buffer[thread].delete();
  endfunction

  // The test calls this at a clock edge, possibly ahead of the take of that edge, so the
  // clocked block empties the buffers once it has popped the last taken group
  function automatic void stop_all();
    for (int t = 0; t < Threads; t++) begin
      running[t] = 0;
      drop_buffer[t] = 1;
    end
  endfunction

  function automatic fetched_t fetch_one(int thread);
    fetched_t item;
    longint unsigned pc;
    logic [31:0] insn;
    bit taken;
    pc = fetch_pc[thread];
    item.payload.pc = pc;
    if (!nh_tb_mem::mapped(pc) || pc[1:0] != 0) begin
      item.uop = uop_illegal(CauseFetchFault);
      item.uop.pc = uop_pc(pc);
      item.payload.insn = '0;
      item.payload.pred_next = pc + 4;
      fetch_stop[thread] = 1;
      return item;
    end
    insn = nh_tb_mem::read32(pc);
    item.payload.insn = insn;
    item.uop = nh_tb_decode(insn);
    item.uop.pc = uop_pc(pc);
    item.payload.pred_next = pc + 4;
    unique case (insn[6:0])
      7'h63: begin
        if (int'($urandom % 100) < nh_tb_knobs::pred_random_pct) taken = $urandom % 2 == 1;
        else taken = insn[31];
        if (taken) item.payload.pred_next = pc + imm_b(insn);
      end
      7'h6F:   item.payload.pred_next = pc + imm_j(insn);
      default: ;
    endcase
    if (insn == InsnExitLoop || pc == exit_pc[thread] || item.uop.fe_exc && insn[6:0] != 7'h73)
      fetch_stop[thread] = 1;

    // Fetch goes on past an injected exception, so younger uops follow it into rename
    if (fault_cause.exists(pc)) begin
      item.uop.fe_exc   = 1'b1;
      item.uop.fe_cause = cause_t'(fault_cause[pc]);
    end
    fetch_pc[thread] = item.payload.pred_next;
    return item;
  endfunction

  // With offer_in_reset set, a started thread fetches and offers its groups while rst_ni
  // is low, so the block sees a group offered in every cycle of the reset and the build
  bit offer_in_reset = 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni && !offer_in_reset) begin
      for (int t = 0; t < Threads; t++) begin
        buffer[t].delete();
        fetch_stop[t] = 0;
        drop_buffer[t] = 0;
        taken_uops[t] = 0;
      end
      bubbles = 0;
    end else begin
      // Take
      if (fe_take_valid_i) begin
        int t;
        int count;
        t = int'(fe_take_thread_i);
        count = int'(fe_take_count_i);
        if (t >= Threads || !fe_valid_o[t] || count == 0 || count > GroupWidth ||
            count > buffer[t].size())
          nh_tb_log::error($sformatf("front end: bad take of %0d uops from thread %0d", count, t));
        else begin
          for (int i = 0; i < count; i++) void'(buffer[t].pop_front());
          taken_uops[t] += count;
        end
      end

      // Buffers of stopped threads, emptied after the take of this edge
      for (int t = 0; t < Threads; t++) begin
        if (drop_buffer[t]) buffer[t].delete();
        drop_buffer[t] = 0;
      end

      // Redirect
      for (int f = 0; f < NumFlushes; f++) begin
        if (flush_i[f].valid && int'(flush_i[f].thread) < Threads) begin
          int t;
          t = int'(flush_i[f].thread);
          buffer[t].delete();
          fetch_stop[t] = 0;
          if (flush_i[f].kind == FLUSH_BRANCH) fetch_pc[t] = flush_i[f].target;
          else if (flush_i[f].reason != REASON_EXCEPTION) fetch_pc[t] = flush_tag_i[f];
          else if (flush_tag_i[f] == exit_pc[t]) fetch_stop[t] = 1;
          else fetch_pc[t] = flush_tag_i[f] + 4;
        end
      end

      // Fetch up to a group per thread, with a bubble now and then
      for (int t = 0; t < Threads; t++) begin
        bit bubble;
        bubble = running[t] && int'($urandom % 100) < nh_tb_knobs::fe_bubble_pct;
        if (running[t] && bubble && buffer[t].size() < BufferDepth && !fetch_stop[t]) bubbles++;
        if (running[t] && !bubble) begin
          for (int i = 0; i < GroupWidth; i++) begin
            if (buffer[t].size() < BufferDepth && !fetch_stop[t]) buffer[t].push_back(fetch_one(t));
          end
        end
      end
    end

    // Group presented to rename in the next cycle
    for (int t = 0; t < Threads; t++) begin
      fe_valid_o[t] <= (rst_ni || offer_in_reset) && running[t] && buffer[t].size() > 0;
      for (int i = 0; i < GroupWidth; i++) begin
        fe_uop_o[t][i] <= '0;
        fe_payload_o[t][i] <= '0;
        fe_tag_o[t][i] <= '0;
        if ((rst_ni || offer_in_reset) && i < buffer[t].size()) begin
          fe_uop_o[t][i] <= buffer[t][i].uop;
          fe_payload_o[t][i] <= buffer[t][i].payload;
          fe_tag_o[t][i] <= buffer[t][i].payload.pc;
        end
      end
    end
  end

endmodule
