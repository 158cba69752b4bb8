// Reference counts of one register class for move elimination
//
// Each register other than 0 counts its committed map entries less one. The
// registered commit lanes of a group are summed per register in one signed
// sum, and a register is freed when that sum falls below zero. The freeing
// lanes leave through a register as the free list's pushes, one cycle later.
// The push bits are worked out on a per-lane copy of the sum, so that the
// ranks do not wait for the per-register result, and the copies are asserted
// to agree.
module nh_refcount
  import nh_pkg::*;
#(
    parameter nh_cfg_t Cfg = NhCfgFull,
    parameter rclass_e Class = RC_INT,
    parameter int unsigned NumRegs = Cfg.int_pregs,
    parameter int unsigned NumAregs = Cfg.int_aregs
) (
    input logic clk_i,
    input logic rst_ni,

    input thread_t [CommitWidth-1:0] lane_thread_i,
    input logic    [CommitWidth-1:0] lane_inc_i,
    input preg_t   [CommitWidth-1:0] lane_inc_preg_i,
    input logic    [CommitWidth-1:0] lane_rel_i,
    input preg_t   [CommitWidth-1:0] lane_rel_preg_i,

    output logic    [CommitWidth-1:0]                push_o,
    output preg_t   [CommitWidth-1:0]                push_preg_o,
    output thread_t [CommitWidth-1:0]                push_thread_o,
    output logic    [CommitWidth-1:0][GroupCntW-1:0] push_rank_o,
    output logic    [Cfg.threads-1:0][GroupCntW-1:0] push_count_o,

    input  logic                                     walk_start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Register 0 is never counted
    input  logic [NumRegs-1:0]                       keep_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     idle_o,
    output logic [NumRegs-1:0][$clog2(NumAregs)-1:0] count_o
);

  localparam int unsigned Threads = Cfg.threads;
  // Integer x0 is never mapped, so an integer register has one entry fewer
  localparam int unsigned MaxRefs = (Class == RC_INT) ? NumAregs - 1 : NumAregs;
  localparam int unsigned MaxCount = MaxRefs - 1;
  localparam int unsigned CountW = $clog2(NumAregs);
  // Four increments on the largest count still fit, and so do four releases
  localparam int unsigned SumW = CountW + 2;
  localparam int unsigned FieldW = 3;
  localparam int unsigned Fields = (PregW + FieldW - 1) / FieldW;
  localparam int unsigned FieldLines = 1 << FieldW;

  typedef logic [CountW-1:0] count_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic [Fields-1:0][FieldLines-1:0] predecode_t;

  if (NumRegs > (1 << PregW) || NumAregs < 2 || (1 << CountW) <= MaxCount) begin : g_size_check
    $error("reference-count sizes do not fit the register fields");
  end

  function automatic predecode_t predecode(logic valid, preg_t preg);
    predecode_t lines;
    logic [Fields*FieldW-1:0] index;
    index = (Fields * FieldW)'(preg);
    for (int unsigned f = 0; f < Fields; f++) begin
      for (int unsigned l = 0; l < FieldLines; l++) begin
        lines[f][l] = index[f*FieldW+:FieldW] == FieldW'(l);
      end
    end
    lines[0] = valid ? lines[0] : '0;
    return lines;
  endfunction

  function automatic logic line_hit(predecode_t lines, int unsigned reg_index);
    logic hit;
    hit = 1'b1;
    for (int unsigned f = 0; f < Fields; f++) begin
      hit = hit && lines[f][(reg_index>>(f*FieldW))&(FieldLines-1)];
    end
    return hit;
  endfunction

  count_t [NumRegs-1:0] count_q;

  // Lane index decode
  predecode_t [CommitWidth-1:0] inc_lines;
  predecode_t [CommitWidth-1:0] rel_lines;
  logic [CommitWidth-1:0][NumRegs-1:0] inc_hit;
  logic [CommitWidth-1:0][NumRegs-1:0] rel_hit;

  for (genvar k = 0; k < CommitWidth; k++) begin : g_decode
    assign inc_lines[k] = predecode(lane_inc_i[k], lane_inc_preg_i[k]);
    assign rel_lines[k] = predecode(lane_rel_i[k], lane_rel_preg_i[k]);
    for (genvar r = 0; r < NumRegs; r++) begin : g_reg
      assign inc_hit[k][r] = line_hit(inc_lines[k], r);
      assign rel_hit[k][r] = line_hit(rel_lines[k], r);
    end
  end

  // Register path: every register's sum and next count
  sum_t [NumRegs-1:0] reg_sum;
  logic [NumRegs-1:0] reg_free;

  assign reg_sum[0]  = '0;
  assign reg_free[0] = 1'b0;
  assign count_q[0]  = '0;

  for (genvar r = 1; r < NumRegs; r++) begin : g_count
    logic [GroupCntW-1:0] incs;
    logic [GroupCntW-1:0] rels;
    count_t count_d;

    always_comb begin
      incs = '0;
      rels = '0;
      for (int unsigned k = 0; k < CommitWidth; k++) begin
        incs = incs + GroupCntW'(inc_hit[k][r]);
        rels = rels + GroupCntW'(rel_hit[k][r]);
      end
    end

    assign reg_sum[r] = SumW'(count_q[r]) + SumW'(incs) - SumW'(rels);
    assign reg_free[r] = reg_sum[r][SumW-1];
    assign count_d = reg_free[r] || (walk_start_i && !keep_i[r]) ? '0 : reg_sum[r][CountW-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) count_q[r] <= '0;
      else count_q[r] <= count_d;
    end
  end

  assign count_o = count_q;

  // Lane path: the sum of each lane's release register, worked out again
  // from a one-hot read of its count and the lane compares
  logic [CountW-1:0][NumRegs-1:0] count_bits;
  count_t [CommitWidth-1:0] lane_held;
  sum_t [CommitWidth-1:0] lane_sum;
  logic [CommitWidth-1:0] lane_first;
  logic [CommitWidth-1:0] push;

  for (genvar b = 0; b < CountW; b++) begin : g_count_bit
    for (genvar r = 0; r < NumRegs; r++) begin : g_reg
      assign count_bits[b][r] = count_q[r][b];
    end
    for (genvar k = 0; k < CommitWidth; k++) begin : g_lane
      assign lane_held[k][b] = |(rel_hit[k] & count_bits[b]);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < CommitWidth; k++) begin
      logic [GroupCntW-1:0] incs;
      logic [GroupCntW-1:0] rels;

      incs = '0;
      rels = '0;
      lane_first[k] = 1'b1;
      for (int unsigned j = 0; j < CommitWidth; j++) begin
        if (lane_inc_i[j] && lane_inc_preg_i[j] == lane_rel_preg_i[k]) incs = incs + 1'b1;
        if (lane_rel_i[j] && lane_rel_preg_i[j] == lane_rel_preg_i[k]) begin
          rels = rels + 1'b1;
          if (j < k) lane_first[k] = 1'b0;
        end
      end

      lane_sum[k] = SumW'(lane_held[k]) + SumW'(incs) - SumW'(rels);
      push[k] = lane_rel_i[k] && lane_sum[k][SumW-1] && lane_first[k];
    end
  end

  // Ranks among the pushes of each thread
  logic [CommitWidth-1:0][GroupCntW-1:0] rank;
  logic [Threads-1:0][GroupCntW-1:0] thread_pushes;

  always_comb begin
    for (int unsigned k = 0; k < CommitWidth; k++) begin
      rank[k] = '0;
      for (int unsigned j = 0; j < k; j++) begin
        rank[k] = rank[k] + GroupCntW'(push[j] && lane_thread_i[j] == lane_thread_i[k]);
      end
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      thread_pushes[t] = '0;
      for (int unsigned k = 0; k < CommitWidth; k++) begin
        thread_pushes[t] = thread_pushes[t] + GroupCntW'(push[k] && lane_thread_i[k] == thread_t'(t));
      end
    end
  end

  // Push stage
  logic [CommitWidth-1:0] push_q;
  preg_t [CommitWidth-1:0] push_preg_q;
  thread_t [CommitWidth-1:0] push_thread_q;
  logic [CommitWidth-1:0][GroupCntW-1:0] push_rank_q;
  logic [Threads-1:0][GroupCntW-1:0] push_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q        <= '0;
      push_preg_q   <= '0;
      push_thread_q <= '0;
      push_rank_q   <= '0;
      push_count_q  <= '0;
    end else begin
      push_q        <= push;
      push_preg_q   <= lane_rel_preg_i;
      push_thread_q <= lane_thread_i;
      push_rank_q   <= rank;
      push_count_q  <= thread_pushes;
    end
  end

  assign push_o        = push_q;
  assign push_preg_o   = push_preg_q;
  assign push_thread_o = push_thread_q;
  assign push_rank_o   = push_rank_q;
  assign push_count_o  = push_count_q;

  assign idle_o        = lane_inc_i == '0 && lane_rel_i == '0 && push_q == '0;

`ifndef SYNTHESIS
  // Sum and count bounds, and the two paths against each other
  logic sum_in_bound;
  logic count_in_bound;
  logic lanes_agree;
  logic frees_pushed;

  always_comb begin
    sum_in_bound   = 1'b1;
    count_in_bound = 1'b1;
    for (int unsigned r = 1; r < NumRegs; r++) begin
      if ($signed(reg_sum[r]) < -1 || $signed(reg_sum[r]) > $signed(SumW'(MaxCount)))
        sum_in_bound = 1'b0;
      if (32'(count_q[r]) > MaxCount) count_in_bound = 1'b0;
    end

    lanes_agree = 1'b1;
    for (int unsigned k = 0; k < CommitWidth; k++) begin
      if (lane_rel_i[k] && 32'(lane_rel_preg_i[k]) < NumRegs &&
          lane_sum[k] != reg_sum[lane_rel_preg_i[k]])
        lanes_agree = 1'b0;
    end

    frees_pushed = 1'b1;
    for (int unsigned r = 1; r < NumRegs; r++) begin
      logic [GroupCntW-1:0] pushes;
      pushes = '0;
      for (int unsigned k = 0; k < CommitWidth; k++) begin
        pushes = pushes + GroupCntW'(push[k] && lane_rel_preg_i[k] == preg_t'(r));
      end
      if (pushes != GroupCntW'(reg_free[r])) frees_pushed = 1'b0;
    end
  end

  a_sum_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_in_bound)
  else $error("reference sum outside -1 to %0d", MaxCount);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_in_bound)
  else $error("stored reference count above %0d", MaxCount);

  a_lanes_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_agree)
  else $error("lane sum differs from the register sum");

  a_frees_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frees_pushed)
  else $error("freed register not pushed exactly once");

  for (genvar k = 0; k < CommitWidth; k++) begin : g_lane_check
    a_no_inc_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_inc_i[k] |-> lane_inc_preg_i[k] != '0 && 32'(lane_inc_preg_i[k]) < NumRegs)
    else $error("increment of register 0 or out of range on lane %0d", k);

    a_no_rel_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_rel_i[k] |-> lane_rel_preg_i[k] != '0 && 32'(lane_rel_preg_i[k]) < NumRegs)
    else $error("release of register 0 or out of range on lane %0d", k);

    a_thread_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_inc_i[k] || lane_rel_i[k] |-> 32'(lane_thread_i[k]) < Threads);

    // A pushed register was freed on the register path, so its stored
    // count is zero in the push stage
    a_push_count_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push_q[k] |-> count_q[push_preg_q[k]] == '0)
    else $error("register pushed with a positive count on lane %0d", k);
  end

  a_walk_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_start_i |-> idle_o)
  else $error("rebuild walk started with a count decision in flight");
`endif

endmodule
