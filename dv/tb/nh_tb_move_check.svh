// Register accounting at the commit port and the move elimination variants, included in nh_tb_top

nh_ref_regmap regmap;
initial regmap = new(Threads, int'(Cfg.int_pregs), int'(Cfg.fp_pregs));
logic [Threads-1:0] move_enable = '0;

// Every commit slot with a destination goes through the register accounting. The
// lists are rebuilt at the first commit after the live thread mask has changed,
// since no thread commits while a mode change rebuilds them. A thread that left the
// mask in between has been started again with its maps at register 0.
logic [Threads-1:0] regmap_active_seen;
logic [Threads-1:0] regmap_left;
bit regmap_changed;

always @(posedge clk) begin
  regmap.cycle = cycle;
  if (!rst_n) begin
    regmap.reset();
    regmap_active_seen = '0;
    regmap_left = '0;
    regmap_changed = 0;
  end else begin
    bit any_commit;
    if (active != regmap_active_seen) begin
      regmap_left |= regmap_active_seen & ~active;
      regmap_active_seen = active;
      regmap_changed = 1;
    end
    any_commit = 0;
    for (int s = 0; s < CommitWidth; s++) if (commit[s].valid) any_commit = 1;
    if (any_commit && regmap_changed && active != '0) begin
      regmap.rebuild(4'(active), 4'(regmap_left));
      regmap_left = '0;
      regmap_changed = 0;
    end

    for (int s = 0; s < CommitWidth; s++) begin
      nh_commit_t slot;
      nh_uop_t decoded;
      slot = commit[s];
      if (!slot.valid) continue;
      decoded = nh_tb_decode(nh_tb_mem::read32(commit_tag[s]));
      if (slot.move && !slot.dst_areg.valid)
        nh_tb_log::error($sformatf("thread %0d pc %h: move set on a commit without a destination",
                                   slot.thread, commit_tag[s]));
      if (!slot.dst_areg.valid) continue;
      if (!slot.dst.valid || slot.dst.rclass != slot.dst_areg.rclass) begin
        nh_tb_log::error($sformatf("thread %0d pc %h: destination register of the wrong class",
                                   slot.thread, commit_tag[s]));
        continue;
      end
      regmap.commit(s, int'(slot.thread), commit_tag[s], int'(slot.dst.rclass),
                    int'(slot.dst_areg.idx), int'(slot.dst.idx), int'(slot.old_dst), slot.move,
                    decoded.is_move, decoded.src1.valid, int'(decoded.src1.idx));
    end
    regmap.end_cycle();
  end
end

task automatic regmap_final_check();
  regmap.final_check();
  nh_tb_log::errors += regmap.errors();
endtask

// A name <test>_move runs that test with move elimination enabled on every thread and
// copies among the generated instructions. It fails unless every thread that ran a
// program eliminated a move and each counter equals the moves seen at the commit port.
function automatic string move_base_name(string name);
  string base;
  if (name.len() <= 5 || name.substr(name.len() - 5, name.len() - 1) != "_move") return name;
  base = name.substr(0, name.len() - 6);
  unique case (base)
    "random_smt1", "random_smt2", "random_smt4", "mode_change", "mode_change_down",
        "model_crosscheck":
    return base;
    default: return name;
  endcase
endfunction

function automatic logic [Threads-1:0] move_variant_threads(string base);
  unique case (base)
    "random_smt1": return 4'b0001;
    "random_smt2", "mode_change": return 4'b0011;
    default: return '1;
  endcase
endfunction

function automatic void move_mix(int weight);
  for (int t = 0; t < Threads; t++) gen[t].weight[K_MOVE] = weight;
endfunction

task automatic move_enable_all();
  logic [31:0] value;
  logic [31:0] written;
  written = move_ctrl_value(4'hF, MOVE_CLASS_BOTH);
  nh_cfg_write(TbMoveCtrlAddr, written);
  config_commit();
  nh_cfg_read(TbMoveCtrlAddr, value);
  if (value != written)
    nh_tb_log::error($sformatf("NH_MOVE_CTRL reads %h after a write of %h", value, written));
  move_enable = '1;
  $display("move: elimination enabled on every thread");
endtask

// Counters against the commit port, then the figures of the run
task automatic move_counter_check(logic [Threads-1:0] running, bit need_moves);
  for (int t = 0; t < Threads; t++) begin
    logic [31:0] value;
    nh_cfg_read(move_elim_addr(t), value);
    measure($sformatf("moves_eliminated_t%0d", t), real'(value));
    if (longint'(value) != regmap.moves[t])
      nh_tb_log::error($sformatf("NH_CNT_MOVE_ELIM(%0d) reads %0d, the commit port showed %0d",
                                 t, value, regmap.moves[t]));
    if (need_moves && running[t] && value == 0)
      nh_tb_log::error($sformatf("thread %0d eliminated no move", t));
  end
endtask

task automatic move_variant_start(input string name, output string base);
  base = move_base_name(name);
  if (name == "rv64" && $test$plusargs("MOVE_ENABLE")) begin
    move_enable_all();
  end else if (base != name) begin
    if (base != "model_crosscheck") move_enable_all();
    move_mix(8);
  end
endtask

// +MOVE_ENABLE on an RV64 run fails a thread that ran a program without an eliminated move
task automatic move_variant_finish(string name, string base);
  logic [Threads-1:0] running;
  if (move_enable == '0) return;
  if (name == "rv64") begin
    for (int t = 0; t < Threads; t++) running[t] = thread_used[t];
    move_counter_check(running, 1);
  end else begin
    move_counter_check(move_variant_threads(base), 1);
  end
endtask
