// Rename R1: group fit for every thread and the take decision
//
// For each thread we cut the offered group before its second checkpoint and
// check the fit of every prefix of the group (first one, two, three or four
// lanes) against the free counts in parallel with the cut, so the cut only picks
// one prefix answer. The preferred eligible thread is then taken. We also work
// out the eliminated moves, free-list ranks and intra-group bypass of every
// thread so that R2 only has to mux.
//
// The module is kept as its own hierarchy in synthesis. The take is a
// port-to-port path with a short budget, and inside this module it is the
// deepest logic, so the mapper optimizes it for delay. The wide R2 data mux in
// the parent is driven from select_o, which keeps its fanout off the port pins.
(* keep_hierarchy *)
module nh_rename_group
  import nh_pkg::*;
#(
    parameter  int unsigned Threads = MaxThreads,
    localparam int unsigned Fields  = 3
) (
    input nh_uop_t       [Threads-1:0][GroupWidth-1:0] uop_i,
    input logic          [Threads-1:0]                 offered_i,
    input nh_move_ctrl_t                               move_i,

    input cap_t [Threads-1:0]                 rob_avail_i,
    input cap_t [Threads-1:0]                 lq_avail_i,
    input cap_t [Threads-1:0]                 sq_avail_i,
    input logic [Threads-1:0][GroupWidth-1:0] sched_room_a_i,
    input logic [Threads-1:0][GroupWidth-1:0] sched_room_i,
    input logic [Threads-1:0][     PregW-1:0] fl_avail_int_i,
    input logic [Threads-1:0][     PregW-1:0] fl_avail_fp_i,
    input logic [Threads-1:0]                 ckpt_ok_i,

    // ahead_i[t][u]: thread t goes before thread u when both are eligible
    input logic [Threads-1:0][Threads-1:0] ahead_i,

    // Take, for the front-end and free-list ports only
    output logic                    fe_take_valid_o,
    output thread_t                 fe_take_thread_o,
    output logic    [GroupCntW-1:0] fe_take_count_o,

    // Take, one-hot, for the R2 registers
    output logic [Threads-1:0] select_o,

    output logic [Threads-1:0][GroupWidth-1:0]                             take_o,
    output logic [Threads-1:0][ GroupCntW-1:0]                             take_count_o,
    output logic [Threads-1:0]                                             ckpt_o,
    output logic [Threads-1:0][           1:0]                             ckpt_slot_o,
    output logic [Threads-1:0][GroupWidth-1:0]                             elim_o,
    output logic [Threads-1:0][GroupWidth-1:0]                             pop_int_o,
    output logic [Threads-1:0][GroupWidth-1:0]                             pop_fp_o,
    output logic [Threads-1:0][GroupWidth-1:0][       1:0]                 int_rank_o,
    output logic [Threads-1:0][GroupWidth-1:0][       1:0]                 fp_rank_o,
    output logic [Threads-1:0][GroupWidth-1:0][Fields-1:0][GroupWidth-1:0] bypass_o
);

  localparam int unsigned FieldSrc1 = 0;
  localparam int unsigned FieldSrc2 = 1;
  localparam int unsigned FieldDst = 2;

  typedef logic [GroupWidth-1:0] lanes_t;

  function automatic logic same_areg(areg_ref_t a, areg_ref_t b);
    return a.valid && b.valid && a.rclass == b.rclass && a.idx == b.idx;
  endfunction

  // Set bits of a group, as a thermometer: at_least[k-1] when k or more
  function automatic lanes_t at_least(lanes_t bits);
    lanes_t therm;
    for (int unsigned k = 1; k <= GroupWidth; k++) begin
      therm[k-1] = 32'(nh_group_count(bits)) >= k;
    end
    return therm;
  endfunction

  function automatic lanes_t threshold(int unsigned avail);
    lanes_t therm;
    for (int unsigned k = 1; k <= GroupWidth; k++) therm[k-1] = avail >= k;
    return therm;
  endfunction

  function automatic logic fits_in(lanes_t bits, lanes_t room);
    return (at_least(bits) & ~room) == '0;
  endfunction

  // Lane classes, before the cut
  lanes_t [Threads-1:0] lane_load;
  lanes_t [Threads-1:0] lane_store;
  lanes_t [Threads-1:0] lane_sched;
  lanes_t [Threads-1:0] lane_sched_a;
  lanes_t [Threads-1:0] lane_int;
  lanes_t [Threads-1:0] lane_fp;
  lanes_t [Threads-1:0] lane_ckpt;
  lanes_t [Threads-1:0] lane_move;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        lane_load[t][j] = uop_i[t][j].op == OP_LOAD && !uop_i[t][j].fe_exc;
        lane_store[t][j] = uop_i[t][j].op == OP_STORE && !uop_i[t][j].fe_exc;
        lane_sched[t][j] = uop_i[t][j].op != OP_MARKER && !uop_i[t][j].fe_exc;
        lane_sched_a[t][j] = lane_sched[t][j] &&
            (uop_i[t][j].port == PORT_BRANCH || uop_i[t][j].port == PORT_STORE || uop_i[t][j].op == OP_FENCE);
        lane_int[t][j] = uop_i[t][j].dst.valid && uop_i[t][j].dst.rclass == RC_INT && uop_i[t][j].dst.idx != '0;
        lane_fp[t][j] = uop_i[t][j].dst.valid && uop_i[t][j].dst.rclass == RC_FP;
        lane_ckpt[t][j] = uop_i[t][j].needs_ckpt;
        lane_move[t][j] = uop_i[t][j].is_move && !uop_i[t][j].fe_exc && move_i.enable[t] &&
            (move_i.classes == MOVE_CLASS_BOTH ||
             (move_i.classes == MOVE_CLASS_INT && uop_i[t][j].dst.rclass == RC_INT) ||
             (move_i.classes == MOVE_CLASS_FP && uop_i[t][j].dst.rclass == RC_FP));
      end
    end
  end

  // Cut before a second checkpoint or at the first empty slot. Every taken
  // lane with a destination writes the map, by a pop or as an eliminated move.
  lanes_t [Threads-1:0] write;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      logic open;
      open = 1'b1;
      ckpt_o[t] = 1'b0;
      ckpt_slot_o[t] = '0;
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        if (!uop_i[t][j].valid || (lane_ckpt[t][j] && ckpt_o[t])) open = 1'b0;
        take_o[t][j] = open;
        if (open && lane_ckpt[t][j] && !ckpt_o[t]) begin
          ckpt_o[t] = 1'b1;
          ckpt_slot_o[t] = 2'(j);
        end
      end
      take_count_o[t] = nh_group_count(take_o[t]);
      write[t] = take_o[t] & (lane_int[t] | lane_fp[t]);
    end
  end

  // Room thermometers
  lanes_t [Threads-1:0] room_rob;
  lanes_t [Threads-1:0] room_lq;
  lanes_t [Threads-1:0] room_sq;
  lanes_t [Threads-1:0] room_sched_a;
  lanes_t [Threads-1:0] room_sched;
  lanes_t [Threads-1:0] room_int;
  lanes_t [Threads-1:0] room_fp;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      room_rob[t] = threshold(32'(rob_avail_i[t]));
      room_lq[t] = threshold(32'(lq_avail_i[t]));
      room_sq[t] = threshold(32'(sq_avail_i[t]));
      room_sched_a[t] = sched_room_a_i[t];
      room_sched[t] = sched_room_i[t];
      room_int[t] = threshold(32'(fl_avail_int_i[t]));
      room_fp[t] = threshold(32'(fl_avail_fp_i[t]));
    end
  end

  // Fit of every prefix
  lanes_t [Threads-1:0] prefix_fits;
  logic   [Threads-1:0] fits;
  logic   [Threads-1:0] eligible;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned n = 1; n <= GroupWidth; n++) begin
        lanes_t first;
        logic   queues;
        logic   sched;
        logic   regs;
        first = lanes_t'((1 << n) - 1);
        queues = fits_in(first, room_rob[t]) && fits_in(lane_load[t] & first, room_lq[t]) &&
            fits_in(lane_store[t] & first, room_sq[t]);
        sched = fits_in(lane_sched_a[t] & first, room_sched_a[t]) &&
            fits_in(lane_sched[t] & first, room_sched[t]);
        regs = fits_in(lane_int[t] & first, room_int[t]) && fits_in(lane_fp[t] & first, room_fp[t]);
        prefix_fits[t][n-1] = queues && sched && regs &&
            ((lane_ckpt[t] & first) == '0 || ckpt_ok_i[t]);
      end
      fits[t] = (take_o[t] & ~prefix_fits[t]) == '0;
      eligible[t] = offered_i[t] && take_o[t][0] && fits[t];
    end
  end

  // Take the eligible thread that goes before every other eligible one
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      select_o[t] = eligible[t];
      for (int unsigned u = 0; u < Threads; u++) begin
        if (u != t && eligible[u] && !ahead_i[t][u]) select_o[t] = 1'b0;
      end
    end
  end

  // Port copy as AND-OR of the one-hot select
  always_comb begin
    fe_take_valid_o  = |eligible;
    fe_take_thread_o = '0;
    fe_take_count_o  = '0;
    for (int unsigned t = 0; t < Threads; t++) begin
      if (select_o[t]) begin
        fe_take_thread_o = fe_take_thread_o | thread_t'(t);
        fe_take_count_o  = fe_take_count_o | take_count_o[t];
      end
    end
  end

  // Bypass selects name the youngest older lane that writes the field
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        areg_ref_t field[Fields];
        field[FieldSrc1] = uop_i[t][j].src1;
        field[FieldSrc2] = uop_i[t][j].src2;
        field[FieldDst]  = uop_i[t][j].dst;
        for (int unsigned f = 0; f < Fields; f++) begin
          bypass_o[t][j][f] = '0;
          for (int unsigned i = 0; i < j; i++) begin
            if (write[t][i] && same_areg(field[f], uop_i[t][i].dst)) begin
              bypass_o[t][j][f] = GroupWidth'(1'b1) << i;
            end
          end
        end
        if (!write[t][j]) bypass_o[t][j][FieldDst] = '0;
      end
    end
  end

  // Eliminated moves, decided in lane order. A move whose source comes from
  // an older eliminated move of the group is executed instead, so that R2
  // never has to chain two eliminations through its bypass.
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      lanes_t elim;
      elim = '0;
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        elim[j] = write[t][j] && lane_move[t][j] && (bypass_o[t][j][FieldSrc1] & elim) == '0;
      end
      elim_o[t] = elim;
      pop_int_o[t] = take_o[t] & lane_int[t] & ~elim;
      pop_fp_o[t] = take_o[t] & lane_fp[t] & ~elim;
    end
  end

  // Free-list ranks count the real pops only
  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      logic [GroupCntW-1:0] int_rank;
      logic [GroupCntW-1:0] fp_rank;
      int_rank = '0;
      fp_rank  = '0;
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        int_rank_o[t][j] = int_rank[1:0];
        fp_rank_o[t][j] = fp_rank[1:0];
        int_rank = int_rank + GroupCntW'(pop_int_o[t][j]);
        fp_rank = fp_rank + GroupCntW'(pop_fp_o[t][j]);
      end
    end
  end

`ifndef SYNTHESIS
  // The prefix fit gives the same answer as plain compares on the cut group
  logic [Threads-1:0] fits_plain;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      int unsigned sched_a;
      int unsigned sched_all;
      logic queues;
      logic sched;
      logic regs;
      sched_a = 32'(nh_group_count(take_o[t] & lane_sched_a[t]));
      sched_all = 32'(nh_group_count(take_o[t] & lane_sched[t]));
      queues = 32'(take_count_o[t]) <= 32'(rob_avail_i[t]) &&
          32'(nh_group_count(take_o[t] & lane_load[t])) <= 32'(lq_avail_i[t]) &&
          32'(nh_group_count(take_o[t] & lane_store[t])) <= 32'(sq_avail_i[t]);
      sched = sched_a <= 32'(nh_group_count(sched_room_a_i[t])) &&
          sched_all <= 32'(nh_group_count(sched_room_i[t]));
      regs = 32'(nh_group_count(take_o[t] & lane_int[t])) <= 32'(fl_avail_int_i[t]) &&
          32'(nh_group_count(take_o[t] & lane_fp[t])) <= 32'(fl_avail_fp_i[t]);
      fits_plain[t] = queues && sched && regs && (!ckpt_o[t] || ckpt_ok_i[t]);
    end
  end

  a_fits_plain :
  assert final (fits == fits_plain);

  a_select_one :
  assert final ($onehot0(select_o) && (|select_o) == fe_take_valid_o);

  // Eliminated moves
  logic elim_legal;

  always_comb begin
    elim_legal = 1'b1;
    for (int unsigned t = 0; t < Threads; t++) begin
      if ((elim_o[t] & ~write[t]) != '0 || ((pop_int_o[t] | pop_fp_o[t]) & elim_o[t]) != '0)
        elim_legal = 1'b0;
      for (int unsigned j = 0; j < GroupWidth; j++) begin
        if (elim_o[t][j] && (!uop_i[t][j].is_move || uop_i[t][j].fe_exc || !move_i.enable[t] ||
                             (bypass_o[t][j][FieldSrc1] & elim_o[t]) != '0))
          elim_legal = 1'b0;
      end
    end
  end

  a_elim_legal :
  assert final (elim_legal);
`endif

endmodule
