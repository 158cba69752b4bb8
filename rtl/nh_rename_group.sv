// Rename R1 work on the group one thread offers
//
// We cut the group before its second checkpoint, check that what is left fits
// in every resource, and work out the free-list rank of each destination and
// the intra-group bypass, so that R2 only has to mux. Resource checks compare
// the group's counts against thresholds of the free counts, which keeps adders
// off the path from the front end to the take.
module nh_rename_group
  import nh_pkg::*;
#(
    localparam int unsigned Fields = 3
) (
    input nh_uop_t [GroupWidth-1:0] uop_i,

    input cap_t             rob_avail_i,
    input cap_t             lq_avail_i,
    input cap_t             sq_avail_i,
    input cap_t             sched_avail_a_i,
    input cap_t             sched_avail_b_i,
    input logic [PregW-1:0] fl_avail_int_i,
    input logic [PregW-1:0] fl_avail_fp_i,
    input logic             ckpt_ok_i,

    output logic [GroupWidth-1:0]                             take_o,
    output logic [ GroupCntW-1:0]                             take_count_o,
    output logic                                              ckpt_o,
    output logic [           1:0]                             ckpt_slot_o,
    output logic                                              fits_o,
    output logic [GroupWidth-1:0]                             pop_int_o,
    output logic [GroupWidth-1:0]                             pop_fp_o,
    output logic [GroupWidth-1:0][       1:0]                 int_rank_o,
    output logic [GroupWidth-1:0][       1:0]                 fp_rank_o,
    output logic [GroupWidth-1:0][Fields-1:0][GroupWidth-1:0] bypass_o
);

  // Bypass fields per uop
  localparam int unsigned FieldSrc1 = 0;
  localparam int unsigned FieldSrc2 = 1;
  localparam int unsigned FieldDst = 2;

  function automatic logic same_areg(areg_ref_t a, areg_ref_t b);
    return a.valid && b.valid && a.rclass == b.rclass && a.idx == b.idx;
  endfunction

  // Set bits of a group, as a thermometer: at_least[k-1] when k or more
  function automatic logic [GroupWidth-1:0] at_least(logic [GroupWidth-1:0] bits);
    logic [GroupWidth-1:0] therm;
    for (int unsigned k = 1; k <= GroupWidth; k++) begin
      therm[k-1] = 32'(nh_group_count(bits)) >= k;
    end
    return therm;
  endfunction

  function automatic logic [GroupWidth-1:0] threshold(int unsigned avail);
    logic [GroupWidth-1:0] therm;
    for (int unsigned k = 1; k <= GroupWidth; k++) therm[k-1] = avail >= k;
    return therm;
  endfunction

  // Half A and B together, without an adder
  function automatic logic [GroupWidth-1:0] threshold_sum(int unsigned a, int unsigned b);
    logic [GroupWidth-1:0] therm;
    for (int unsigned k = 1; k <= GroupWidth; k++) begin
      therm[k-1] = 1'b0;
      for (int unsigned i = 0; i <= k; i++) begin
        if (a >= i && b >= k - i) therm[k-1] = 1'b1;
      end
    end
    return therm;
  endfunction

  function automatic logic fits_in(logic [GroupWidth-1:0] bits, logic [GroupWidth-1:0] room);
    return (at_least(bits) & ~room) == '0;
  endfunction

  logic [GroupWidth-1:0] loads;
  logic [GroupWidth-1:0] stores;
  logic [GroupWidth-1:0] sched_all;
  logic [GroupWidth-1:0] sched_a;

  // Cut before a second branch or at the first empty slot
  always_comb begin
    logic open;
    open = 1'b1;
    ckpt_o = 1'b0;
    ckpt_slot_o = '0;
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      if (!uop_i[j].valid || (uop_i[j].needs_ckpt && ckpt_o)) open = 1'b0;
      take_o[j] = open;
      if (open && uop_i[j].needs_ckpt && !ckpt_o) begin
        ckpt_o = 1'b1;
        ckpt_slot_o = 2'(j);
      end
    end
    take_count_o = nh_group_count(take_o);
  end

  // Resource check
  always_comb begin
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      loads[j] = take_o[j] && uop_i[j].op == OP_LOAD && !uop_i[j].fe_exc;
      stores[j] = take_o[j] && uop_i[j].op == OP_STORE && !uop_i[j].fe_exc;
      sched_all[j] = take_o[j] && uop_i[j].op != OP_MARKER && !uop_i[j].fe_exc;
      sched_a[j] = sched_all[j] && (uop_i[j].port == PORT_BRANCH ||
          uop_i[j].port == PORT_STORE || uop_i[j].op == OP_FENCE);
      pop_int_o[j] = take_o[j] && uop_i[j].dst.valid && uop_i[j].dst.rclass == RC_INT &&
          uop_i[j].dst.idx != '0;
      pop_fp_o[j] = take_o[j] && uop_i[j].dst.valid && uop_i[j].dst.rclass == RC_FP;
    end
    fits_o = fits_in(take_o, threshold(32'(rob_avail_i))) &&
        fits_in(loads, threshold(32'(lq_avail_i))) && fits_in(stores, threshold(32'(sq_avail_i))) &&
        fits_in(sched_a, threshold(32'(sched_avail_a_i))) &&
        fits_in(sched_all, threshold_sum(32'(sched_avail_a_i), 32'(sched_avail_b_i))) &&
        fits_in(pop_int_o, threshold(32'(fl_avail_int_i))) &&
        fits_in(pop_fp_o, threshold(32'(fl_avail_fp_i))) && (!ckpt_o || ckpt_ok_i);
  end

  // Free-list ranks and bypass selects
  always_comb begin
    logic [GroupCntW-1:0] int_rank;
    logic [GroupCntW-1:0] fp_rank;
    int_rank = '0;
    fp_rank  = '0;
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      int_rank_o[j] = int_rank[1:0];
      fp_rank_o[j] = fp_rank[1:0];
      int_rank = int_rank + GroupCntW'(pop_int_o[j]);
      fp_rank = fp_rank + GroupCntW'(pop_fp_o[j]);
    end
    for (int unsigned j = 0; j < GroupWidth; j++) begin
      areg_ref_t field[Fields];
      field[FieldSrc1] = uop_i[j].src1;
      field[FieldSrc2] = uop_i[j].src2;
      field[FieldDst]  = uop_i[j].dst;
      for (int unsigned f = 0; f < Fields; f++) begin
        bypass_o[j][f] = '0;
        for (int unsigned i = 0; i < j; i++) begin
          if ((pop_int_o[i] || pop_fp_o[i]) && same_areg(field[f], uop_i[i].dst)) begin
            bypass_o[j][f] = GroupWidth'(1'b1) << i;
          end
        end
      end
      if (!(pop_int_o[j] || pop_fp_o[j])) bypass_o[j][FieldDst] = '0;
    end
  end

`ifndef SYNTHESIS
  // The thresholds give the same answer as the plain compares
  logic fits_plain;
  logic queues_plain;
  logic sched_plain;
  logic regs_plain;
  always_comb begin
    queues_plain = 32'(take_count_o) <= 32'(rob_avail_i) && 32'(nh_group_count(loads)) <=
        32'(lq_avail_i) && 32'(nh_group_count(stores)) <= 32'(sq_avail_i);
    sched_plain = 32'(nh_group_count(sched_a)) <= 32'(sched_avail_a_i) &&
        32'(nh_group_count(sched_all)) <= 32'(sched_avail_a_i) + 32'(sched_avail_b_i);
    regs_plain = 32'(nh_group_count(pop_int_o)) <= 32'(fl_avail_int_i) &&
        32'(nh_group_count(pop_fp_o)) <= 32'(fl_avail_fp_i);
    fits_plain = queues_plain && sched_plain && regs_plain && (!ckpt_o || ckpt_ok_i);
  end

  a_fits_plain :
  assert final (fits_o == fits_plain);
`endif

endmodule
