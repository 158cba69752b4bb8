// Reorder buffer payload banks and the per-thread commit window
//
// The payload sits in four RAM banks by index, one entry of a group per bank.
// Commit reads it through a window of one register per thread and bank, which
// each bank refills a cycle ahead, so the four oldest entries of every thread
// are on hand without a RAM read in the commit cycle.
module nh_rob_window
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter type payload_t = logic,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned Rows = Cfg.rob_entries / GroupWidth,
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [Threads-1:0]                                 thread_active_i,
    input logic     [Threads-1:0]                                 flush_any_i,
    input logic                                                   repartition_i,
    input rob_idx_t [Threads-1:0]                                 head_i,
    input logic     [Threads-1:0][GroupWidth-1:0][GroupWidth-1:0] slot_bank_i,
    input logic     [Threads-1:0][      RowW-1:0]                 head_row1_i,
    input logic     [Threads-1:0][      RowW-1:0]                 head_row2_i,
    input logic     [Threads-1:0][     RobIdxW:0]                 count_i,
    input logic     [Threads-1:0][     RobIdxW:0]                 written_i,
    input thread_t                                                first_i,

    // Dispatch writes
    input logic     [GroupWidth-1:0]           bank_we_i,
    input logic     [GroupWidth-1:0][RowW-1:0] bank_waddr_i,
    input payload_t [GroupWidth-1:0]           bank_wdata_i,

    // Commit
    input  logic     [Threads-1:0][ GroupCntW-1:0] take_count_i,
    output rob_idx_t [Threads-1:0][GroupWidth-1:0] slot_idx_o,
    output payload_t [Threads-1:0][GroupWidth-1:0] slot_payload_o,
    output logic     [Threads-1:0][GroupWidth-1:0] slot_present_o
);

  localparam int unsigned Banks = GroupWidth;
  localparam int unsigned PayloadW = $bits(payload_t);
  localparam int unsigned ThreadIdxW = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned ReadGroups = 3;

  typedef logic [RobIdxW:0] dist_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [ThreadIdxW-1:0] thread_sel_t;

  function automatic row_t row_of(rob_idx_t idx);
    return row_t'(idx >> 2);
  endfunction

  // Payload banks
  logic [Banks-1:0] bank_re;
  row_t [Banks-1:0] bank_raddr;
  payload_t [Banks-1:0] bank_rdata;
  logic [Banks-1:0] read_valid_q;
  thread_t [Banks-1:0] read_thread_q;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    nh_ram_1r1w #(
        .Depth (Rows),
        .data_t(payload_t)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (bank_we_i[b]),
        .waddr_i(bank_waddr_i[b]),
        .wdata_i(bank_wdata_i[b]),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Window registers. The bank's read data stands in for an empty register
  // when the read was for that thread.
  payload_t [Threads-1:0][Banks-1:0] window_q;
  logic [Threads-1:0][Banks-1:0] window_valid_q;
  logic [Threads-1:0][Banks-1:0] in_flight;
  logic [Threads-1:0][Banks-1:0] bank_avail;
  payload_t [Threads-1:0][Banks-1:0] bank_payload;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        in_flight[t][b] = read_valid_q[b] && 32'(read_thread_q[b]) == t;
        bank_avail[t][b] = window_valid_q[t][b] || in_flight[t][b];
        bank_payload[t][b] = window_valid_q[t][b] ? window_q[t][b] : bank_rdata[b];
      end
    end
  end

  // Window slots in age order. Slot j sits in bank head + j, on the head row
  // or, past the last bank, on the next row of the partition. The payload is
  // picked by the one-hot slot bank kept beside the head.
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        automatic logic [2:0] step = {1'b0, head_i[t][1:0]} + 3'(j);
        automatic row_t row = step[2] ? head_row1_i[t] : row_of(head_i[t]);
        automatic logic [PayloadW-1:0] payload = '0;
        slot_idx_o[t][j] = rob_idx_t'({row, step[1:0]});
        for (int unsigned b = 0; b < Banks; b++) begin
          payload = payload | (slot_bank_i[t][j][b] ? PayloadW'(bank_payload[t][b]) : '0);
        end
        slot_payload_o[t][j] = payload_t'(payload);
        slot_present_o[t][j] = (dist_t'(j) < count_i[t]) && |(slot_bank_i[t][j] & bank_avail[t]);
      end
    end
  end

  // Window entries consumed by this cycle's commits
  logic [Threads-1:0][Banks-1:0] consumed;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        automatic logic [1:0] slot = 2'(b) - head_i[t][1:0];
        consumed[t][b] = {1'b0, slot} < take_count_i[t];
      end
    end
  end

  thread_sel_t [Banks-1:0] read_pick;
  logic [Banks-1:0][Threads-1:0] read_empty;
  logic [Banks-1:0][Threads-1:0] read_front;
  logic [Threads-1:0][Banks-1:0] dropped_q;

  // Window refill. A bank reads for a thread whose register is empty first,
  // then ahead for one whose full register has lost no read, and last for one
  // that has. This cycle's commit comes too late for the RAM's read address,
  // so a thread whose read ahead was dropped because its register stayed
  // ranks last until the register goes. That keeps a waiting thread from
  // taking the bank from a streaming one. Threads are tried in turn from the
  // commit pointer within each group.
  always_comb begin
    bank_re = '0;
    bank_raddr = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      automatic logic [Threads-1:0] want_empty = '0;
      automatic logic [Threads-1:0] want_fresh = '0;
      automatic logic [Threads-1:0] want_ahead = '0;
      automatic logic [ReadGroups-1:0][Threads-1:0] wants;
      automatic row_t [Threads-1:0] target;
      automatic thread_sel_t pick = '0;
      automatic logic found = 1'b0;
      for (int unsigned t = 0; t < Threads; t++) begin
        automatic logic [1:0] slot = 2'(b) - head_i[t][1:0];
        automatic dist_t held = dist_t'(window_valid_q[t][b]) + dist_t'(in_flight[t][b]);
        automatic dist_t rel = dist_t'(slot) + (held << 2);
        automatic
        logic
        readable = thread_active_i[t] && !flush_any_i[t] && held < dist_t'(2) && rel < written_i[t];
        // The next entry of the bank is on the head row, or one row on if the
        // bank lies before the head bank, and one more row on if held
        if (held != '0) begin
          target[t] = (2'(b) >= head_i[t][1:0]) ? head_row1_i[t] : head_row2_i[t];
        end else begin
          target[t] = (2'(b) >= head_i[t][1:0]) ? row_of(head_i[t]) : head_row1_i[t];
        end
        want_empty[t] = readable && held == '0;
        want_fresh[t] = readable && held != '0 && !dropped_q[t][b];
        want_ahead[t] = readable && held != '0;
      end
      wants = {want_ahead, want_fresh, want_empty};
      for (int unsigned group = 0; group < ReadGroups; group++) begin
        for (int unsigned step = 0; step < Threads; step++) begin
          automatic thread_sel_t t = thread_sel_t'((32'(first_i) + step) & (Threads - 1));
          if (!found && wants[group][t]) begin
            found = 1'b1;
            pick  = t;
          end
        end
      end
      bank_re[b] = found;
      bank_raddr[b] = target[pick];
      read_pick[b] = pick;
      read_empty[b] = want_empty;
      read_front[b] = want_empty | want_fresh;
    end
  end

  // A read is lost when it arrives for a full register that stays
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        for (int unsigned b = 0; b < Banks; b++) begin
          dropped_q[t][b] <= !flush_any_i[t] && !repartition_i && !consumed[t][b] &&
              (dropped_q[t][b] || (window_valid_q[t][b] && in_flight[t][b]));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= '0;
      read_thread_q  <= '0;
      window_valid_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        read_valid_q[b]  <= bank_re[b] && !repartition_i;
        read_thread_q[b] <= thread_t'(read_pick[b]);
      end
      for (int unsigned t = 0; t < Threads; t++) begin
        for (int unsigned b = 0; b < Banks; b++) begin
          if (flush_any_i[t] || repartition_i) begin
            window_valid_q[t][b] <= 1'b0;
          end else if (window_valid_q[t][b]) begin
            if (consumed[t][b]) begin
              window_valid_q[t][b] <= in_flight[t][b];
            end
          end else begin
            window_valid_q[t][b] <= in_flight[t][b] && !consumed[t][b];
          end
        end
      end
    end
  end

  // The window payload is qualified by its valid bit and needs no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (in_flight[t][b] && (!window_valid_q[t][b] || consumed[t][b])) begin
          window_q[t][b] <= bank_rdata[b];
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    a_read_for_live_thread :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_re[b] |-> thread_active_i[read_pick[b]] && !flush_any_i[read_pick[b]]);

    a_dropped_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        |read_front[b] |-> bank_re[b] && read_front[b][read_pick[b]]);

    a_empty_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        |read_empty[b] |-> bank_re[b] && read_empty[b][read_pick[b]]);
  end

  // An empty register stays empty until its thread gets the bank, and the
  // commit pointer reaches every active thread within one turn
  typedef logic [ThreadIdxW:0] wait_t;
  wait_t [Threads-1:0][Banks-1:0] empty_wait_q;
  int unsigned active_threads;

  assign active_threads = unsigned'($countones(thread_active_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_wait_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        for (int unsigned b = 0; b < Banks; b++) begin
          if (read_empty[b][t] && !(bank_re[b] && 32'(read_pick[b]) == t)) begin
            empty_wait_q[t][b] <= empty_wait_q[t][b] + wait_t'(1);
          end else begin
            empty_wait_q[t][b] <= '0;
          end
        end
      end
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_thread_checks
    for (genvar b = 0; b < Banks; b++) begin : g_refill_checks
      a_refill_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          read_empty[b][t] |-> 32'(empty_wait_q[t][b]) < active_threads);
    end
  end
`endif

endmodule
