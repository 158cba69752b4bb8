// One load pipe from the address result to the outcome (pipe cycles 2 to 5)
//
// A load enters in cycle 2, either from the scheduler's address result or as a
// re-send that the LQ put in a reserved slot. In cycle 3 it sends the cache
// request and the SQ and SB search, in cycle 4 it merges the answers, writes
// its result and tells the LQ what the entry does next, and in cycle 5 a load
// from the scheduler reports its outcome and completes.
module nh_lq_pipe
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type ld_req_t = nh_ld_req_t,
    parameter type ld_rsp_t = nh_ld_rsp_t
) (
    input logic clk_i,
    // Only the assertions sample rst_ni synchronously, for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Cycle 2: address result or re-send, and the entry it names
    // The store data field of a load address result is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_addr_result_t addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            resend_valid_i,
    input lq_idx_t         resend_idx_i,
    input thread_t         entry_thread_i,
    input rob_idx_t        entry_rob_idx_i,
    input preg_ref_t       entry_dst_i,
    input size_e           entry_size_i,
    input logic            entry_unsigned_i,
    input sq_idx_t         entry_sq_idx_i,
    input paddr_t          entry_paddr_i,

    input logic           [Cfg.lq_entries-1:0] kill_i,
    input logic           [Cfg.lq_entries-1:0] stale_i,
    // Flush kills on the result ports, by checkpoint
    // Only the thread, kind and checkpoint of a flush are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_flush_t      [    NumFlushes-1:0] flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input br_mask_t                            s3_kills_i,
    input br_mask_t                            ckpt_taken_i,
    // Only the thread of a perform report matters to a waiting load
    /* verilator lint_off UNUSEDSIGNAL */
    input nh_sb_perform_t                      sb_perform_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Cycle 3
    output ld_req_t     ld_req_o,
    output nh_fwd_req_t fwd_req_o,
    output logic        search_o,
    output logic        read_o,
    output lq_idx_t     s3_idx_o,

    // Cycle 4
    input  ld_rsp_t       ld_rsp_i,
    // SQ stores have never performed
    /* verilator lint_off UNUSEDSIGNAL */
    input  nh_fwd_rsp_t   sq_fwd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  nh_fwd_rsp_t   sb_fwd_rsp_i,
    output nh_prf_write_t load_result_o,
    output logic          s4_event_o,
    output lq_idx_t       s4_idx_o,
    output logic          s4_done_o,
    output logic          s4_wake_o,
    output logic          s4_miss_o,
    output logic          s4_wait_store_o,
    output logic          s4_resend_o,
    output logic          s4_read_o,
    output logic          stale_set_o,

    // Cycle 5
    output nh_ld_outcome_t outcome_o,
    output nh_complete_t   complete_o
);

  localparam int unsigned EntrySelW = $clog2(Cfg.lq_entries);

  // Array selects use only the low bits of an index field at reduced sizes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [EntrySelW-1:0] esel(lq_idx_t index);
    return index[EntrySelW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic valid;
    logic live;
    logic first;
    lq_idx_t idx;
    thread_t thread;
    rob_idx_t rob_idx;
    preg_ref_t dst;
    size_e size;
    logic is_unsigned;
    sq_idx_t sq_idx;
    paddr_t paddr;
    logic exc;
    cause_t cause;
  } stage3_t;

  typedef struct packed {
    logic valid;
    logic live;
    logic first;
    lq_idx_t idx;
    thread_t thread;
    rob_idx_t rob_idx;
    preg_ref_t dst;
    size_e size;
    logic is_unsigned;
    logic [2:0] offset;
    logic exc;
    cause_t cause;
    logic sent;
    logic perform_seen;
    br_mask_t kills;
  } stage4_t;

  typedef struct packed {
    logic valid;
    logic ok;
    logic complete;
    lq_idx_t idx;
    thread_t thread;
    rob_idx_t rob_idx;
    logic exc;
    cause_t cause;
    br_mask_t kills;
  } stage5_t;

  stage3_t s3_q;
  stage4_t s4_q;
  stage5_t s5_q;

  // Cycle 2
  stage3_t s3_d;
  logic resend_take;

  assign resend_take = resend_valid_i && !kill_i[esel(resend_idx_i)];

  always_comb begin
    s3_d = '0;
    s3_d.thread = entry_thread_i;
    s3_d.rob_idx = entry_rob_idx_i;
    s3_d.dst = entry_dst_i;
    s3_d.size = entry_size_i;
    s3_d.is_unsigned = entry_unsigned_i;
    s3_d.sq_idx = entry_sq_idx_i;
    s3_d.paddr = entry_paddr_i;
    if (addr_i.valid) begin
      s3_d.valid = 1'b1;
      s3_d.first = 1'b1;
      s3_d.live = !kill_i[esel(addr_i.lq_idx)];
      s3_d.idx = addr_i.lq_idx;
      s3_d.thread = addr_i.thread;
      s3_d.rob_idx = addr_i.rob_idx;
      s3_d.size = addr_i.size;
      s3_d.paddr = addr_i.paddr;
      s3_d.exc = addr_i.exc;
      s3_d.cause = addr_i.cause;
    end else if (resend_take) begin
      s3_d.valid = 1'b1;
      s3_d.live  = 1'b1;
      s3_d.idx   = resend_idx_i;
    end
  end

  // Cycle 3: cache request and store search
  logic s3_alive;
  logic s3_send;
  logic s3_search;
  logic perform_own3;

  assign s3_alive = s3_q.valid && s3_q.live && !s3_q.exc;
  assign s3_search = s3_alive;
  assign s3_send = s3_alive && !stale_i[esel(s3_q.idx)];
  assign perform_own3 = sb_perform_i.valid && sb_perform_i.thread == s3_q.thread;

  always_comb begin
    ld_req_o = '0;
    ld_req_o.valid = s3_send;
    ld_req_o.thread = s3_q.thread;
    ld_req_o.lq_idx = s3_q.idx;
    ld_req_o.paddr = s3_q.paddr;
    ld_req_o.size = s3_q.size;

    fwd_req_o.valid = s3_search;
    fwd_req_o.thread = s3_q.thread;
    fwd_req_o.paddr = s3_q.paddr;
    fwd_req_o.mask = nh_byte_mask(s3_q.size, s3_q.paddr[2:0]);
    fwd_req_o.sq_idx = s3_q.sq_idx;
  end

  assign search_o = s3_search;
  assign read_o   = s3_send;
  assign s3_idx_o = s3_q.idx;

  // Cycle 4: merge. The SQ holds younger stores than the SB, so its answer
  // wins whenever it found any overlap.
  logic   s4_kill;
  logic   s4_alive;
  logic   cache_hit;
  logic   cache_miss;
  logic   forward_full;
  logic   forward_fail;
  logic   data_ok;
  xdata_t merged;
  logic   perform_own4;

  // The flush kill of cycles 4 and 5 is a select of the registered checkpoint
  // bits by the flush, not a look-up in the decoded kill vector, because a
  // flush arrives late and both result ports leave the block in that cycle.
  assign s4_kill = nh_flush_kills(s4_q.thread, s4_q.kills, flush_i);
  assign s4_alive = s4_q.valid && s4_q.live && !s4_kill;
  assign cache_hit = s4_q.sent && ld_rsp_i.valid && ld_rsp_i.status == CACHE_HIT;
  assign cache_miss = s4_q.sent && ld_rsp_i.valid && ld_rsp_i.status == CACHE_MISS;
  assign perform_own4 = sb_perform_i.valid && sb_perform_i.thread == s4_q.thread;

  always_comb begin
    if (sq_fwd_rsp_i.overlap) begin
      forward_full = sq_fwd_rsp_i.full;
      forward_fail = !sq_fwd_rsp_i.full;
      merged = sq_fwd_rsp_i.data;
    end else begin
      forward_full = sb_fwd_rsp_i.overlap && sb_fwd_rsp_i.full;
      forward_fail = sb_fwd_rsp_i.overlap && !sb_fwd_rsp_i.full && !sb_fwd_rsp_i.performed;
      merged = sb_fwd_rsp_i.overlap && sb_fwd_rsp_i.full ? sb_fwd_rsp_i.data : ld_rsp_i.data;
    end
    if (s4_q.exc) begin
      forward_full = 1'b0;
      forward_fail = 1'b0;
    end
    data_ok = forward_full || (!forward_fail && cache_hit);
  end

  always_comb begin
    load_result_o.valid = s4_alive && data_ok && s4_q.dst.valid;
    load_result_o.dst = s4_q.dst;
    load_result_o.data = nh_align_load(merged, s4_q.offset, s4_q.size, s4_q.is_unsigned);

    s4_event_o = s4_alive;
    s4_idx_o = s4_q.idx;
    s4_done_o = 1'b0;
    s4_wake_o = 1'b0;
    s4_miss_o = 1'b0;
    s4_wait_store_o = 1'b0;
    s4_resend_o = 1'b0;
    if (s4_q.exc) s4_done_o = 1'b1;
    else if (data_ok) begin
      s4_done_o = s4_q.first;
      s4_wake_o = !s4_q.first;
    end else if (forward_fail) begin
      // A store that performed since the search may be the one we wait for
      if (s4_q.perform_seen || perform_own4) s4_resend_o = 1'b1;
      else s4_wait_store_o = 1'b1;
    end else if (cache_miss) s4_miss_o = 1'b1;
    else s4_resend_o = 1'b1;
    s4_read_o   = s4_alive && !s4_q.exc && data_ok;

    // Miss data will still come back for a request that is not waiting on it
    stale_set_o = cache_miss && !(s4_alive && s4_miss_o);
  end

  // Cycle 5: outcome and completion of loads from the scheduler
  assign outcome_o.valid = s5_q.valid;
  assign outcome_o.ok = s5_q.ok;

  logic s5_kill;

  assign s5_kill = nh_flush_kills(s5_q.thread, s5_q.kills, flush_i);

  always_comb begin
    complete_o.valid = s5_q.complete && !s5_kill;
    complete_o.thread = s5_q.thread;
    complete_o.rob_idx = s5_q.rob_idx;
    complete_o.exc = s5_q.exc;
    complete_o.cause = s5_q.cause;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
      s4_q <= '0;
      s5_q <= '0;
    end else begin
      s3_q <= s3_d;

      s4_q.valid <= s3_q.valid;
      s4_q.live <= s3_q.live && !kill_i[esel(s3_q.idx)];
      s4_q.first <= s3_q.first;
      s4_q.idx <= s3_q.idx;
      s4_q.thread <= s3_q.thread;
      s4_q.rob_idx <= s3_q.rob_idx;
      s4_q.dst <= s3_q.dst;
      s4_q.size <= s3_q.size;
      s4_q.is_unsigned <= s3_q.is_unsigned;
      s4_q.offset <= s3_q.paddr[2:0];
      s4_q.exc <= s3_q.exc;
      s4_q.cause <= s3_q.cause;
      s4_q.sent <= s3_send;
      s4_q.perform_seen <= perform_own3;
      s4_q.kills <= s3_kills_i & ~ckpt_taken_i;

      // A killed load reports ok so that its shadow is simply confirmed
      s5_q.valid <= s4_q.valid && s4_q.first;
      s5_q.ok <= !s4_alive || s4_q.exc || data_ok;
      s5_q.complete <= s4_alive && s4_q.first && (s4_q.exc || data_ok);
      s5_q.idx <= s4_q.idx;
      s5_q.thread <= s4_q.thread;
      s5_q.rob_idx <= s4_q.rob_idx;
      s5_q.exc <= s4_q.exc;
      s5_q.cause <= s4_q.cause;
      s5_q.kills <= s4_q.kills & ~ckpt_taken_i;
    end
  end

`ifndef SYNTHESIS
  a_one_entry_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(addr_i.valid && resend_valid_i));

  a_no_request_on_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_req_o.valid |-> !stale_i[esel(
      ld_req_o.lq_idx
  )]);

  a_answer_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_q.sent |-> ld_rsp_i.valid);

  a_no_answer_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_rsp_i.valid |-> s4_q.sent);

  a_no_request_with_exception :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_q.valid && s3_q.exc |-> !ld_req_o.valid);

  a_s4_kill_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s4_q.valid && s4_q.live |-> s4_kill == kill_i[esel(
      s4_q.idx
  )]);

  a_s5_kill_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s5_q.complete |-> s5_kill == kill_i[esel(
      s5_q.idx
  )]);

  a_one_next_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_event_o |-> $onehot(
      {s4_done_o, s4_wake_o, s4_miss_o, s4_wait_store_o, s4_resend_o}
  ));
`endif

endmodule
