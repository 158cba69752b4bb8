// Random-stimulus run of the rename and free-list harness with its SVA enabled
module nh_fv_regs_tb;
  import nh_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic                              clk;
  logic                              rst_n;

  logic        [1:0]                 fe_valid;
  nh_uop_t     [1:0][GroupWidth-1:0] fe_uop;
  logic        [1:0][           1:0] commit_count;
  logic        [1:0]                 flush_valid;
  flush_kind_e [1:0]                 flush_kind;
  logic        [1:0][           1:0] flush_pick;
  logic                              resolve_valid;
  logic        [2:0]                 resolve_pick;
  logic                              move_write;
  logic        [1:0]                 move_enable;
  move_class_e                       move_classes;

  nh_fv_regs #(
      .Cfg(NhCfgProof)
  ) u_fv (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fe_valid_i     (fe_valid),
      .fe_uop_i       (fe_uop),
      .commit_count_i (commit_count),
      .flush_valid_i  (flush_valid),
      .flush_kind_i   (flush_kind),
      .flush_pick_i   (flush_pick),
      .resolve_valid_i(resolve_valid),
      .resolve_pick_i (resolve_pick),
      .move_write_i   (move_write),
      .move_enable_i  (move_enable),
      .move_classes_i (move_classes)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic drive();
    for (int t = 0; t < 2; t++) begin
      fe_valid[t] = $urandom_range(0, 3) != 0;
      for (int k = 0; k < GroupWidth; k++) begin
        fe_uop[t][k] = '0;
        case ($urandom_range(
            0, 9
        ))
          0, 1: fe_uop[t][k].op = OP_BRANCH;
          2: fe_uop[t][k].op = OP_LOAD;
          3: fe_uop[t][k].op = OP_STORE;
          default: fe_uop[t][k].op = OP_ALU;
        endcase
        fe_uop[t][k].port = PORT_INT;
        fe_uop[t][k].src1 = '{
            valid: 1'($urandom),
            rclass: rclass_e'($urandom),
            idx: areg_t'($urandom)
        };
        fe_uop[t][k].src2 = '{
            valid: 1'($urandom),
            rclass: rclass_e'($urandom),
            idx: areg_t'($urandom)
        };
        fe_uop[t][k].dst = '{
            valid: $urandom_range(0, 4) != 0,
            rclass: rclass_e'($urandom),
            idx: areg_t'($urandom)
        };
        fe_uop[t][k].fe_exc = $urandom_range(0, 99) == 0;
        fe_uop[t][k].is_move = $urandom_range(0, 2) == 0;
      end
      commit_count[t] = 2'($urandom);
      flush_valid[t]  = $urandom_range(0, 4) == 0;
      flush_kind[t]   = $urandom_range(0, 4) == 0 ? FLUSH_THREAD : FLUSH_BRANCH;
      flush_pick[t]   = 2'($urandom);
    end
    resolve_valid = $urandom_range(0, 7) == 0;
    resolve_pick  = 3'($urandom);

    // Mostly enabled, with a change every few dozen cycles
    move_write = $urandom_range(0, 39) == 0;
    move_enable = $urandom_range(0, 3) == 0 ? 2'($urandom) : 2'b11;
    move_classes = move_class_e'($urandom_range(0, 3));
  endtask

  int unsigned commits;
  int unsigned renamed;
  int unsigned branch_flushes;
  int unsigned moves;
  int unsigned zero_moves;
  int unsigned shared_max;

  initial begin
    rst_n = 1'b0;
    drive();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    commits = 0;
    renamed = 0;
    branch_flushes = 0;
    moves = 0;
    zero_moves = 0;
    shared_max = 0;
    for (int unsigned n = 0; n < Cycles; n++) begin
      @(posedge clk);
      for (int s = 0; s < CommitWidth; s++) begin
        if (u_fv.commit[s].valid && u_fv.commit[s].dst.valid) commits++;
      end
      for (int k = 0; k < GroupWidth; k++) begin
        if (u_fv.disp_uop[k].valid && u_fv.disp_uop[k].dst.valid) renamed++;
      end
      branch_flushes += $countones(u_fv.flush_branch_now);
      for (int s = 0; s < CommitWidth; s++) begin
        if (u_fv.commit[s].valid && u_fv.commit[s].move) begin
          moves++;
          if (u_fv.commit[s].dst.idx == '0) zero_moves++;
        end
      end
      for (int c = 0; c < 2; c++) begin
        for (int p = 1; p < NhCfgProof.int_pregs; p++) begin
          if (32'(u_fv.fl_ref_count[c][p]) > shared_max) shared_max = 32'(u_fv.fl_ref_count[c][p]);
        end
      end
      #1 drive();
    end
    $display("regs harness: %0d renamed, %0d committed destinations, %0d branch flushes", renamed,
             commits, branch_flushes);
    $display("regs harness: %0d eliminated moves committed, %0d of them from register 0, highest count %0d",
             moves, zero_moves, shared_max);
    if (commits == 0 || branch_flushes == 0) $fatal(1, "regs harness: no commits or flushes");
    if (moves == 0 || zero_moves == 0 || shared_max < 2)
      $fatal(1, "regs harness: no eliminated move, none from register 0, or no register with two extra entries");
    $display("PASS");
    $finish;
  end

endmodule
