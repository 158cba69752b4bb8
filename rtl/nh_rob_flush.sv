// Thread flush requests raised from the reorder buffer head
module nh_rob_flush
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type fe_tag_t = logic [31:0],
    localparam int unsigned Threads = Cfg.threads
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    [Threads-1:0] thread_active_i,
    input logic    [Threads-1:0] flush_thread_i,
    input logic    [Threads-1:0] head_present_i,
    input op_e     [Threads-1:0] head_op_i,
    // Mark of the head load, only for a load that holds an LQ entry
    input logic    [Threads-1:0] head_redo_i,
    input logic    [Threads-1:0] head_snoop_i,
    input logic    [Threads-1:0] head_done_i,
    input logic    [Threads-1:0] head_exc_i,
    input cause_t  [Threads-1:0] head_cause_i,
    input fe_tag_t               head_tag_i     [Threads],
    input logic    [Threads-1:0] sb_drained_i,
    input logic    [Threads-1:0] quiesce_flush_i,

    output nh_flush_req_t [Threads-1:0] req_o,
    output fe_tag_t                     req_tag_o     [Threads],
    output logic          [Threads-1:0] commit_block_o
);

  nh_flush_req_t [Threads-1:0] req_q;
  fe_tag_t [Threads-1:0] req_tag_q;
  nh_flush_req_t [Threads-1:0] req_raise;

  // Raise by priority: exception, ordering or snoop redo, quiesce
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      // An LR has no memory effect but its reservation, so it is flushed like
      // a load and never holds a quiesce behind a fill of unbounded latency.
      automatic logic atomic = head_op_i[t] == OP_AMO || head_op_i[t] == OP_SC;
      req_raise[t] = '0;
      if (!req_q[t].valid && head_present_i[t]) begin
        if (head_done_i[t] && head_exc_i[t] && sb_drained_i[t]) begin
          req_raise[t].valid  = 1'b1;
          req_raise[t].reason = REASON_EXCEPTION;
          req_raise[t].cause  = head_cause_i[t];
        end else if (head_redo_i[t]) begin
          req_raise[t].valid  = 1'b1;
          req_raise[t].reason = head_snoop_i[t] ? REASON_SNOOP : REASON_ORDER;
        end else if (quiesce_flush_i[t] && !atomic) begin
          req_raise[t].valid  = 1'b1;
          req_raise[t].reason = REASON_RECONFIG;
        end
      end
      // A quiesce request may find a completed head, which must not commit
      // under it, so the head tag we send stays the oldest uop flushed.
      commit_block_o[t] = req_q[t].valid || req_raise[t].valid;
    end
  end

  // Requests stay up until the thread flush is seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (flush_thread_i[t] || !thread_active_i[t]) begin
          req_q[t] <= '0;
        end else if (req_raise[t].valid) begin
          req_q[t] <= req_raise[t];
        end
      end
    end
  end

  // The tag is qualified by the request valid bit and needs no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Threads; t++) begin
      if (req_raise[t].valid) begin
        req_tag_q[t] <= head_tag_i[t];
      end
    end
  end

  assign req_o = req_q;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      req_tag_o[t] = req_tag_q[t];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar t = 0; t < Threads; t++) begin : g_thread_checks
    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (req_q[t].valid && !flush_thread_i[t] && thread_active_i[t]) |=>
        (req_q[t].valid && $stable(
        req_q[t]
    ) && $stable(
        req_tag_q[t]
    )));

    a_request_from_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_raise[t].valid |-> head_present_i[t] && thread_active_i[t]);
  end
`endif

endmodule
