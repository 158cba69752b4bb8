// Map-level model and commit stimulus of the reference-count unit testbench
package tb_refcount_pkg;
  import nh_pkg::*;

  localparam int Classes = 2;
  localparam int MaxAregs = 32;

  // One commit lane as both classes see it
  typedef struct {
    bit valid;
    int thread;
    bit has_dst;
    int rclass;
    int areg;
    int dst;
    int old_dst;
    bit move;
  } lane_t;

  typedef lane_t group_t[CommitWidth];

  // Register freed by a group, with the thread whose list takes it
  typedef struct {
    int preg;
    int thread;
  } release_t;

  // Case counts seen by the model, per class
  typedef struct {
    int groups;
    int moves;
    int moves_to_zero;
    int frees;
    int double_release;
    int four_moves_one_reg;
    int count_at_bound;
    int bound_kept;
    int free_after_shared;
    int shared_release_kept;
    int free_in_group;
    int rebuilds;
    int rebuild_kept_counts;
    int rebuild_cleared_counts;
  } events_t;

  // The model keeps the committed maps of every thread and nothing else. A
  // register's count and its free are worked out from the maps alone, so the
  // model never forms the count arithmetic of the unit.
  class refcount_model;
    int rclass;
    int num_regs;
    int first_areg;
    int num_aregs;
    int bound;
    int map[MaxThreads][MaxAregs];
    int stimulus_errors;
    events_t ev;

    function new(int rclass, int num_regs, int num_aregs);
      this.rclass = rclass;
      this.num_regs = num_regs;
      this.num_aregs = num_aregs;
      // Integer x0 is never renamed
      first_areg = rclass == RC_INT ? 1 : 0;
      bound = num_aregs - first_areg - 1;
      ev = '{default: 0};
      reset();
    endfunction

    function void reset();
      foreach (map[t, a]) map[t][a] = 0;
    endfunction

    // Committed map entries that hold each register
    function void tally(ref int refs[], ref int holder[]);
      refs   = new[num_regs];
      holder = new[num_regs];
      foreach (holder[p]) holder[p] = -1;
      for (int t = 0; t < MaxThreads; t++) begin
        for (int a = first_areg; a < num_aregs; a++) begin
          int preg;
          preg = map[t][a];
          if (preg == 0) continue;
          if (holder[preg] >= 0 && holder[preg] != t) begin
            stimulus_errors++;
            $display("ERROR stimulus: register %0d held by threads %0d and %0d", preg,
                     holder[preg], t);
          end
          refs[preg]++;
          holder[preg] = t;
        end
      end
    endfunction

    function int count(int preg);
      int refs  [];
      int holder[];
      tally(refs, holder);
      return preg == 0 || refs[preg] == 0 ? 0 : refs[preg] - 1;
    endfunction

    function void counts(ref int result[]);
      int refs  [];
      int holder[];
      tally(refs, holder);
      result = new[num_regs];
      foreach (result[p]) result[p] = p == 0 || refs[p] == 0 ? 0 : refs[p] - 1;
    endfunction

    // Apply one commit group in lane order. A register is freed when the
    // group released it and no committed map entry holds it afterwards.
    function void commit(group_t group, ref release_t freed[$]);
      int refs_before[];
      int refs_after[];
      int holder[];
      int released[int];
      int release_thread[int];
      int moved[int];

      freed.delete();
      tally(refs_before, holder);
      foreach (group[s]) begin
        if (group[s].valid && group[s].has_dst && group[s].rclass == rclass) begin
          ev.groups++;
          break;
        end
      end

      for (int s = 0; s < CommitWidth; s++) begin
        lane_t lane;
        lane = group[s];
        if (!lane.valid || !lane.has_dst || lane.rclass != rclass) continue;
        if (lane.old_dst != map[lane.thread][lane.areg]) begin
          stimulus_errors++;
          $display("ERROR stimulus: lane %0d old mapping %0d, map holds %0d", s, lane.old_dst,
                   map[lane.thread][lane.areg]);
        end
        if (lane.move) begin
          ev.moves++;
          if (lane.dst == 0) ev.moves_to_zero++;
          else begin
            bit held;
            held = 1'b0;
            for (int a = first_areg; a < num_aregs; a++) held |= map[lane.thread][a] == lane.dst;
            if (!held) begin
              stimulus_errors++;
              $display("ERROR stimulus: lane %0d moves register %0d that thread %0d does not hold",
                       s, lane.dst, lane.thread);
            end
            moved[lane.dst] = moved.exists(lane.dst) ? moved[lane.dst] + 1 : 1;
          end
        end else if (lane.dst == 0 || refs_before[lane.dst] != 0) begin
          stimulus_errors++;
          $display("ERROR stimulus: lane %0d new register %0d is not in flight", s, lane.dst);
        end
        if (lane.old_dst != 0) begin
          released[lane.old_dst] = released.exists(lane.old_dst) ? released[lane.old_dst] + 1 : 1;
          release_thread[lane.old_dst] = lane.thread;
        end
        map[lane.thread][lane.areg] = lane.dst;
      end

      tally(refs_after, holder);
      foreach (released[preg]) begin
        if (released[preg] > 1) ev.double_release++;
        if (refs_after[preg] == 0) begin
          freed.push_back('{preg: preg, thread: release_thread[preg]});
          ev.frees++;
          if (refs_before[preg] > 1) ev.free_after_shared++;
          if (refs_before[preg] == 0) ev.free_in_group++;
        end else if (refs_before[preg] > 1) begin
          ev.shared_release_kept++;
        end
      end
      foreach (moved[preg]) if (moved[preg] == CommitWidth) ev.four_moves_one_reg++;
      for (int preg = 1; preg < num_regs; preg++) begin
        if (refs_after[preg] - 1 == bound) begin
          ev.count_at_bound++;
          if (refs_before[preg] - 1 == bound && (released.exists(preg) || moved.exists(preg)))
            ev.bound_kept++;
        end
      end
    endfunction

    // A rebuild resets the maps of every thread that does not continue. The
    // registers that no continuing map holds go to the new lists.
    function void rebuild(bit keep[MaxThreads], ref bit walked[]);
      int refs[];
      int holder[];
      bit cleared;
      bit kept;

      tally(refs, holder);
      cleared = 1'b0;
      kept = 1'b0;
      walked = new[num_regs];
      for (int preg = 1; preg < num_regs; preg++) begin
        walked[preg] = holder[preg] < 0 || !keep[holder[preg]];
        if (refs[preg] > 1 && walked[preg]) cleared = 1'b1;
        if (refs[preg] > 1 && !walked[preg]) kept = 1'b1;
      end
      for (int t = 0; t < MaxThreads; t++) begin
        if (!keep[t]) for (int a = 0; a < MaxAregs; a++) map[t][a] = 0;
      end
      ev.rebuilds++;
      if (cleared) ev.rebuild_cleared_counts++;
      if (kept) ev.rebuild_kept_counts++;
    endfunction
  endclass

  // The driver keeps its own committed maps and a free pool per class, and
  // makes legal commit groups from them
  class refcount_driver;
    int num_regs[Classes];
    int num_aregs;
    int threads;
    int map[Classes][MaxThreads][MaxAregs];
    int pool[Classes][$];
    int returning[Classes][$];
    int return_cycle[Classes][$];
    int cycle;

    // Knobs
    int lanes_percent;
    int move_percent;
    int fp_percent;
    int nodst_percent;
    int hot_aregs;
    int converge_percent;
    int one_thread_percent;

    function new(int int_regs, int fp_regs);
      num_regs[RC_INT] = int_regs;
      num_regs[RC_FP] = fp_regs;
      num_aregs = MaxAregs;
      threads = 1;
      lanes_percent = 80;
      move_percent = 30;
      fp_percent = 40;
      nodst_percent = 15;
      hot_aregs = 8;
      converge_percent = 0;
      one_thread_percent = 50;
      reset();
    endfunction

    function void reset();
      foreach (map[c, t, a]) map[c][t][a] = 0;
      for (int c = 0; c < Classes; c++) begin
        pool[c].delete();
        returning[c].delete();
        return_cycle[c].delete();
        for (int p = 1; p < num_regs[c]; p++) pool[c].push_back(p);
        pool[c].shuffle();
      end
      cycle = 0;
    endfunction

    function int first_areg(int rclass);
      return rclass == RC_INT ? 1 : 0;
    endfunction

    function int pick_areg(int rclass);
      int first;
      first = first_areg(rclass);
      if ($urandom_range(99) < 80)
        return first + $urandom_range(
            hot_aregs - 1 < num_aregs - 1 - first ? hot_aregs - 1 : num_aregs - 1 - first
        );
      return $urandom_range(num_aregs - 1, first);
    endfunction

    // Areg of the thread that holds its most shared register
    function int busiest_areg(int rclass, int thread);
      int refs[int];
      int best;
      int best_refs;
      best = first_areg(rclass);
      best_refs = 0;
      for (int a = first_areg(rclass); a < num_aregs; a++) begin
        int preg;
        preg = map[rclass][thread][a];
        if (preg == 0) continue;
        refs[preg] = refs.exists(preg) ? refs[preg] + 1 : 1;
        if (refs[preg] > best_refs) begin
          best_refs = refs[preg];
          best = a;
        end
      end
      return best;
    endfunction

    // Freed registers come back to the pool some cycles after their push
    function void give_back(int rclass, int preg, int delay);
      returning[rclass].push_back(preg);
      return_cycle[rclass].push_back(cycle + delay);
    endfunction

    function void tick();
      cycle++;
      for (int c = 0; c < Classes; c++) begin
        while (return_cycle[c].size() > 0 && return_cycle[c][0] <= cycle) begin
          pool[c].push_back(returning[c].pop_front());
          void'(return_cycle[c].pop_front());
        end
      end
    endfunction

    // Lane builders, which update the driver's maps in lane order
    function lane_t op(int thread, int rclass, int areg);
      lane_t lane;
      lane = '{
          valid: 1'b1,
          thread: thread,
          has_dst: 1'b1,
          rclass: rclass,
          areg: areg,
          dst: 0,
          old_dst: map[rclass][thread][areg],
          move: 1'b0
      };
      if (pool[rclass].size() == 0) begin
        lane.has_dst = 1'b0;
        return lane;
      end
      lane.dst = pool[rclass].pop_front();
      map[rclass][thread][areg] = lane.dst;
      return lane;
    endfunction

    function lane_t move(int thread, int rclass, int areg, int source);
      lane_t lane;
      lane = '{
          valid: 1'b1,
          thread: thread,
          has_dst: 1'b1,
          rclass: rclass,
          areg: areg,
          dst: map[rclass][thread][source],
          old_dst: map[rclass][thread][areg],
          move: 1'b1
      };
      map[rclass][thread][areg] = lane.dst;
      return lane;
    endfunction

    function lane_t no_dst(int thread);
      return
      '{
          valid: 1'b1,
          thread: thread,
          has_dst: 1'b0,
          rclass: RC_INT,
          areg: 0,
          dst: 0,
          old_dst: 0,
          move: 1'b0
      }
      ;
    endfunction

    function lane_t idle_lane();
      return
      '{
          valid: 1'b0,
          thread: 0,
          has_dst: 1'b0,
          rclass: RC_INT,
          areg: 0,
          dst: 0,
          old_dst: 0,
          move: 1'b0
      }
      ;
    endfunction

    function void idle(ref group_t group);
      for (int s = 0; s < CommitWidth; s++) group[s] = idle_lane();
    endfunction

    // One random group
    function void random_group(ref group_t group);
      int lanes;
      int group_thread;
      idle(group);
      if ($urandom_range(99) >= lanes_percent) return;
      lanes = $urandom_range(CommitWidth, 1);
      group_thread = $urandom_range(threads - 1);
      for (int s = 0; s < lanes; s++) begin
        int thread;
        int rclass;
        int areg;
        thread = $urandom_range(99) < one_thread_percent ? group_thread :
            $urandom_range(threads - 1);
        if ($urandom_range(99) < nodst_percent) begin
          group[s] = no_dst(thread);
          continue;
        end
        rclass = $urandom_range(99) < fp_percent ? RC_FP : RC_INT;
        areg   = pick_areg(rclass);
        if ($urandom_range(99) < move_percent) begin
          int source;
          source = $urandom_range(99) < converge_percent ? busiest_areg(rclass, thread) :
              pick_areg(rclass);
          group[s] = move(thread, rclass, areg, source);
        end else begin
          group[s] = op(thread, rclass, areg);
        end
      end
    endfunction

    // A rebuild resets the maps of the threads that stop. Their registers and
    // every pool go back to one pool, as the walk would place them.
    // Registers that a stopped thread held come first in the new pool, so
    // they are soon taken again with the count the walk left them.
    function void rebuild(bit keep[MaxThreads], int new_threads);
      for (int c = 0; c < Classes; c++) begin
        bit held[];
        bit dropped[];
        held = new[num_regs[c]];
        dropped = new[num_regs[c]];
        for (int t = 0; t < MaxThreads; t++) begin
          for (int a = 0; a < MaxAregs; a++) begin
            if (keep[t]) held[map[c][t][a]] = 1'b1;
            else dropped[map[c][t][a]] = 1'b1;
          end
          if (!keep[t]) for (int a = 0; a < MaxAregs; a++) map[c][t][a] = 0;
        end
        pool[c].delete();
        returning[c].delete();
        return_cycle[c].delete();
        for (int p = 1; p < num_regs[c]; p++) if (!held[p] && !dropped[p]) pool[c].push_back(p);
        pool[c].shuffle();
        for (int p = 1; p < num_regs[c]; p++) if (dropped[p]) pool[c].push_front(p);
      end
      threads = new_threads;
    endfunction
  endclass

endpackage
