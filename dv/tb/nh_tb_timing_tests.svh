// Dispatch-flush and commit-release tests, included in nh_tb_top

// ROB mirror. We rebuild every thread's ROB partition from the ports alone. A take
// gets the next indices from the tail, a branch flush moves the tail to the entry
// after the branch and a thread flush moves it to the head, as the specification
// places them. Every issue, commit report and flush must then name a live entry
// with the right PC, so a killed uop that issues or commits is caught at once.
typedef struct {
  bit live;
  bit issued;
  bit scheduled;
  logic [63:0] pc;
  nh_uop_t uop;
  int lane;
  longint unsigned take_cycle;
  longint unsigned flush_cycle;
  preg_ref_t dst;
  bit pops;
} track_entry_t;

typedef enum byte {
  PREG_FREE,
  PREG_INFLIGHT,
  PREG_MAPPED
} preg_state_e;

localparam int TrackRegs = Cfg.int_pregs > Cfg.fp_pregs ? Cfg.int_pregs : Cfg.fp_pregs;

bit track_on;
track_entry_t track_rob[Cfg.rob_entries];
int track_base[Threads];
int track_size;
int track_head[Threads];
int track_tail[Threads];
int track_count[Threads];
int track_rob_cap[Threads];
int track_sched_cap[Threads];
int track_half_share;
int track_quota[2];

// Register ownership, as far as the ports show it
preg_state_e preg_state[2][TrackRegs];
int preg_holders[2][TrackRegs];
int preg_thread[2][TrackRegs];
int preg_rob[2][TrackRegs];
preg_t track_committed_map[Threads][2][32];
int track_mapped[Threads][2];
int track_inflight[Threads][2];
int track_in_use_max[Threads][2];
logic [63:0] track_fill_pc[Threads][2];

// Scheduler uops taken and not yet issued, in all and for each half alone
int track_waiting[Threads];
int track_waiting_a[Threads];
int track_waiting_b[Threads];

// The take of the cycle before, allocated after this cycle's commit reports
bit pending_valid;
int pending_thread;
int pending_count;
nh_uop_t pending_uop[GroupWidth];
logic [63:0] pending_pc[GroupWidth];
longint unsigned pending_cycle;

// Takes of the last three cycles per thread, bit 0 the cycle before
logic [2:0] track_took[Threads];
longint unsigned track_last_report[Threads];
longint unsigned track_branch_flush[Threads];
longint unsigned track_thread_flush[Threads];

// A reconfiguration flush can meet commits made at its own edge, which are reported in the
// next cycle. These uops stay live until then, and the ROB cap set by the test applies from
// the flush on.
int track_late[Threads];
int track_cap_next[Threads];

// Situations counted at the ports
longint unsigned seen_flush_take_same[4];
longint unsigned seen_thread_flush_take_same[4];
longint unsigned seen_flush_take_other[3];
longint unsigned seen_thread_flush_take_other[3];
longint unsigned seen_mispredict_lane[GroupWidth];
longint unsigned seen_mispredict_cut;
longint unsigned seen_flush_rob_full;
longint unsigned seen_flush_sched_full;
longint unsigned seen_two_flushes;
longint unsigned seen_free_low_cycles[2];
longint unsigned seen_flush_free_low;
longint unsigned seen_branch_flush_with_commit;
longint unsigned seen_thread_flush_after_commit;
longint unsigned seen_thread_flush_gap[9];
longint unsigned seen_reissues;
longint unsigned seen_unissued_commits;

function automatic int track_next(int thread, int index);
  return index + 1 == track_base[thread] + track_size ? track_base[thread] : index + 1;
endfunction

function automatic bit track_writes(nh_uop_t uop);
  return uop.dst.valid && !(uop.dst.rclass == RC_INT && uop.dst.idx == 0);
endfunction

// Free registers of a thread and class as the ports show them
function automatic int track_free(int thread, int rclass);
  return track_quota[rclass] - track_mapped[thread][rclass] - track_inflight[thread][rclass];
endfunction

function automatic void track_start(smt_mode_e mode, int rob_cap[Threads], int sched_cap[Threads]);
  int count;
  count = mode == SMT1 ? 1 : mode == SMT2 ? 2 : 4;
  track_size = int'(Cfg.rob_entries) / count;
  track_half_share = int'(Cfg.sched_half_entries) / count;
  track_quota[RC_INT] = (int'(Cfg.int_pregs) - 1) / count;
  track_quota[RC_FP] = (int'(Cfg.fp_pregs) - 1) / count;
  foreach (track_rob[i]) track_rob[i] = '{default: 0};
  for (int c = 0; c < 2; c++) begin
    for (int p = 0; p < TrackRegs; p++) begin
      preg_state[c][p]  = PREG_FREE;
      preg_holders[c][p] = 0;
      preg_thread[c][p] = -1;
      preg_rob[c][p]    = -1;
    end
  end
  for (int t = 0; t < Threads; t++) begin
    track_base[t] = t < count ? t * track_size : 0;
    track_head[t] = track_base[t];
    track_tail[t] = track_base[t];
    track_count[t] = 0;
    track_rob_cap[t] = rob_cap[t] == 0 ? track_size : rob_cap[t];
    track_sched_cap[t] = sched_cap[t] == 0 ? 2 * track_half_share : sched_cap[t];
    track_waiting[t] = 0;
    track_waiting_a[t] = 0;
    track_waiting_b[t] = 0;
    track_took[t] = '0;
    track_last_report[t] = 0;
    track_branch_flush[t] = 0;
    track_thread_flush[t] = 0;
    track_late[t] = 0;
    track_cap_next[t] = track_rob_cap[t];
    for (int c = 0; c < 2; c++) begin
      track_mapped[t][c] = 0;
      track_inflight[t][c] = 0;
      track_in_use_max[t][c] = 0;
      track_fill_pc[t][c] = '1;
      for (int a = 0; a < 32; a++) track_committed_map[t][c][a] = '0;
    end
  end
  pending_valid = 0;
  track_on = 1;
endfunction

// Scheduler counts of one entry leaving the waiting state
function automatic void track_unwait(int index);
  int t;
  t = index / track_size;
  if (!track_rob[index].scheduled || track_rob[index].issued) return;
  track_waiting[t]--;
  if (track_rob[index].uop.port inside {PORT_BRANCH, PORT_STORE}) track_waiting_a[t]--;
  if (track_rob[index].uop.port inside {PORT_MULDIV, PORT_FP}) track_waiting_b[t]--;
endfunction

function automatic void track_kill(int thread, int index);
  track_unwait(index);
  if (track_rob[index].pops) track_inflight[thread][track_rob[index].uop.dst.rclass]--;
  if (track_rob[index].issued && track_rob[index].dst.valid) begin
    preg_ref_t dst;
    dst = track_rob[index].dst;
    if (preg_state[dst.rclass][dst.idx] == PREG_INFLIGHT && preg_rob[dst.rclass][dst.idx] == index)
      preg_state[dst.rclass][dst.idx] = PREG_FREE;
  end
  track_rob[index].live = 0;
endfunction

function automatic void track_issue(int port);
  nh_issue_t iss;
  int t;
  int i;
  iss = issue[port];
  t   = int'(iss.thread);
  i   = int'(iss.rob_idx);
  if (i < track_base[t] || i >= track_base[t] + track_size) begin
    nh_tb_log::error(
        $sformatf("issue port %0d: thread %0d ROB index %0d is outside its partition", port, t, i));
    return;
  end
  if (!track_rob[i].live) begin
    nh_tb_log::error($sformatf(
                     "issue port %0d: thread %0d ROB %0d (pc %h) is not a live uop",
                     port,
                     t,
                     i,
                     issue_payload[port].pc
                     ));
    return;
  end
  if (track_rob[i].pc != issue_payload[port].pc) begin
    nh_tb_log::error($sformatf(
                     "issue port %0d: thread %0d ROB %0d carries pc %h, taken as %h",
                     port,
                     t,
                     i,
                     issue_payload[port].pc,
                     track_rob[i].pc
                     ));
    return;
  end
  if (cycle < track_rob[i].take_cycle + 4)
    nh_tb_log::error($sformatf(
                     "issue port %0d: thread %0d ROB %0d issued %0d cycles after its take",
                     port,
                     t,
                     i,
                     cycle - track_rob[i].take_cycle
                     ));
  if (track_rob[i].issued) begin
    seen_reissues++;
    if (track_rob[i].dst != iss.dst)
      nh_tb_log::error($sformatf("thread %0d ROB %0d issued again with another destination", t, i));
    return;
  end
  track_unwait(i);
  track_rob[i].issued = 1;
  track_rob[i].dst = iss.dst;
  if (iss.dst.valid) begin
    int c;
    int p;
    c = int'(iss.dst.rclass);
    p = int'(iss.dst.idx);
    if (p == 0) nh_tb_log::error($sformatf("thread %0d ROB %0d writes register 0", t, i));
    else if (preg_state[c][p] == PREG_INFLIGHT)
      nh_tb_log::error($sformatf(
                       "register %0d/%0d given to thread %0d ROB %0d is held by thread %0d ROB %0d",
                       c,
                       p,
                       t,
                       i,
                       preg_thread[c][p],
                       preg_rob[c][p]
                       ));
    else if (preg_state[c][p] == PREG_MAPPED)
      nh_tb_log::error($sformatf(
                       "register %0d/%0d given to thread %0d ROB %0d is mapped to x%0d of thread %0d",
                       c,
                       p,
                       t,
                       i,
                       preg_rob[c][p],
                       preg_thread[c][p]
                       ));
    preg_state[c][p]  = PREG_INFLIGHT;
    preg_thread[c][p] = t;
    preg_rob[c][p]    = i;
  end
endfunction

function automatic void track_commit(int slot);
  nh_commit_t report;
  int t;
  int i;
  report = commit[slot];
  t = int'(report.thread);
  i = track_head[t];
  track_last_report[t] = cycle;
  if (track_count[t] == 0 || !track_rob[i].live) begin
    nh_tb_log::error($sformatf(
                     "thread %0d committed %h with nothing live at its head", t, commit_tag[slot]));
    return;
  end
  if (track_rob[i].pc != commit_tag[slot])
    nh_tb_log::error($sformatf(
                     "thread %0d committed %h, its head ROB %0d holds %h",
                     t,
                     commit_tag[slot],
                     i,
                     track_rob[i].pc
                     ));
  if (track_rob[i].flush_cycle != 0 && cycle < track_rob[i].flush_cycle + 2)
    nh_tb_log::error($sformatf(
                     "mispredicted branch %h reported %0d cycles after its flush",
                     track_rob[i].pc,
                     cycle - track_rob[i].flush_cycle
                     ));
  if (cycle == track_branch_flush[t] + 1) seen_branch_flush_with_commit++;
  if (track_rob[i].scheduled && !track_rob[i].issued) seen_unissued_commits++;
  track_unwait(i);
  if (track_writes(track_rob[i].uop)) begin
    int c;
    int a;
    preg_t old;
    c = int'(track_rob[i].uop.dst.rclass);
    a = int'(track_rob[i].uop.dst.idx);
    if (track_rob[i].pops) track_inflight[t][c]--;
    if (!report.dst_areg.valid || report.dst_areg != track_rob[i].uop.dst || !report.dst.valid ||
        report.dst.rclass != track_rob[i].uop.dst.rclass)
      nh_tb_log::error(
          $sformatf("thread %0d commit of %h reports the wrong destination", t, commit_tag[slot]));
    else begin
      if (track_rob[i].issued && track_rob[i].dst != report.dst)
        nh_tb_log::error($sformatf(
                         "thread %0d commit of %h reports register %0d, it issued with %0d",
                         t,
                         commit_tag[slot],
                         report.dst.idx,
                         track_rob[i].dst.idx
                         ));
      old = report.old_dst;
      if (old != track_committed_map[t][c][a])
        nh_tb_log::error($sformatf(
                         "thread %0d commit of %h releases register %0d/%0d, %s%0d was mapped to %0d",
                         t,
                         commit_tag[slot],
                         c,
                         old,
                         c == RC_FP ? "f" : "x",
                         a,
                         track_committed_map[t][c][a]
                         ));
      // An eliminated move shares its source's register, register 0 included
      if (report.move) begin
        areg_ref_t source;
        preg_t shared;
        source = track_rob[i].uop.src1;
        shared = source.valid ? track_committed_map[t][c][source.idx] : '0;
        if (report.dst.idx != shared)
          nh_tb_log::error($sformatf(
                           "thread %0d move %h shares register %0d/%0d, its source holds %0d",
                           t,
                           commit_tag[slot],
                           c,
                           report.dst.idx,
                           shared
                           ));
        if (report.dst.idx != 0) preg_holders[c][report.dst.idx]++;
      end
      if (track_committed_map[t][c][a] != 0) begin
        preg_holders[c][track_committed_map[t][c][a]]--;
        if (preg_holders[c][track_committed_map[t][c][a]] <= 0) begin
          preg_holders[c][track_committed_map[t][c][a]] = 0;
          preg_state[c][track_committed_map[t][c][a]] = PREG_FREE;
          track_mapped[t][c]--;
        end
      end
      if (!report.move && report.dst.idx == 0)
        nh_tb_log::error($sformatf("thread %0d commit of %h maps register 0", t, commit_tag[slot]));
      else if (!report.move) begin
        if (preg_state[c][report.dst.idx] == PREG_MAPPED)
          nh_tb_log::error($sformatf(
                           "thread %0d commit of %h maps register %0d/%0d, already mapped to x%0d of thread %0d",
                           t,
                           commit_tag[slot],
                           c,
                           report.dst.idx,
                           preg_rob[c][report.dst.idx],
                           preg_thread[c][report.dst.idx]
                           ));
        preg_state[c][report.dst.idx]  = PREG_MAPPED;
        preg_holders[c][report.dst.idx] = 1;
        preg_thread[c][report.dst.idx] = t;
        preg_rob[c][report.dst.idx]    = a;
        track_mapped[t][c]++;
      end
      track_committed_map[t][c][a] = report.dst.idx;
    end
  end else if (report.dst_areg.valid) begin
    nh_tb_log::error(
        $sformatf(
        "thread %0d commit of %h reports a destination it does not have", t, commit_tag[slot]));
  end
  track_rob[i].live = 0;
  track_head[t] = track_next(t, i);
  track_count[t]--;
endfunction

// The take of the cycle before goes in behind the commits reported now, which were made
// at the edge of that take at the latest
function automatic void track_allocate();
  int t;
  t = pending_thread;
  for (int k = 0; k < pending_count; k++) begin
    int i;
    i = track_tail[t];
    if (track_count[t] >= track_rob_cap[t]) begin
      nh_tb_log::error($sformatf(
                       "thread %0d took a uop beyond its ROB cap of %0d", t, track_rob_cap[t]));
      return;
    end
    if (track_rob[i].live) begin
      nh_tb_log::error($sformatf("thread %0d took ROB %0d while it is live", t, i));
      return;
    end
    track_rob[i] = '{default: 0};
    track_rob[i].live = 1;
    track_rob[i].pc = pending_pc[k];
    track_rob[i].uop = pending_uop[k];
    track_rob[i].lane = k;
    track_rob[i].take_cycle = pending_cycle;
    // A move that may be eliminated takes no scheduler entry and pops nothing, so the
    // scheduler and quota bounds leave it out
    track_rob[i].scheduled = pending_uop[k].port != PORT_NONE && !pending_uop[k].fe_exc &&
        !(pending_uop[k].is_move && move_enable[t]);
    if (track_rob[i].scheduled) begin
      track_waiting[t]++;
      if (pending_uop[k].port inside {PORT_BRANCH, PORT_STORE}) track_waiting_a[t]++;
      if (pending_uop[k].port inside {PORT_MULDIV, PORT_FP}) track_waiting_b[t]++;
    end
    track_rob[i].pops = track_writes(pending_uop[k]) && !(pending_uop[k].is_move && move_enable[t]);
    if (track_rob[i].pops) track_inflight[t][pending_uop[k].dst.rclass]++;
    for (int c = 0; c < 2; c++)
    if (pending_pc[k] == track_fill_pc[t][c]) track_in_use_max[t][c] = 0;
    track_tail[t] = track_next(t, i);
    track_count[t]++;
  end
endfunction

// Bounds that hold once the take of the cycle before is in: the ROB and scheduler caps,
// each scheduler half's share, and the register quota of each class
function automatic void track_bounds();
  for (int t = 0; t < Threads; t++) begin
    if (track_count[t] > track_rob_cap[t])
      nh_tb_log::error(
          $sformatf(
          "thread %0d holds %0d uops over its ROB cap of %0d", t, track_count[t], track_rob_cap[t]
          ));
    if (track_waiting[t] > track_sched_cap[t])
      nh_tb_log::error($sformatf(
                       "thread %0d has %0d uops waiting, scheduler cap %0d",
                       t,
                       track_waiting[t],
                       track_sched_cap[t]
                       ));
    if (track_waiting_a[t] > track_half_share || track_waiting_b[t] > track_half_share)
      nh_tb_log::error($sformatf(
                       "thread %0d has %0d and %0d one-half uops waiting, share %0d",
                       t,
                       track_waiting_a[t],
                       track_waiting_b[t],
                       track_half_share
                       ));
    for (int c = 0; c < 2; c++) begin
      int in_use;
      in_use = track_mapped[t][c] + track_inflight[t][c];
      if (in_use > track_in_use_max[t][c]) track_in_use_max[t][c] = in_use;
      if (in_use > track_quota[c])
        nh_tb_log::error(
            $sformatf(
            "thread %0d holds %0d registers of class %0d, quota %0d", t, in_use, c, track_quota[c]
            ));
    end
  end
endfunction

function automatic void track_flush(int f);
  int t;
  int i;
  t = int'(flush[f].thread);
  i = int'(flush[f].rob_idx);

  // Timing of the flush against takes and commits
  for (int d = 1; d <= 3; d++) begin
    if (track_took[t][d-1]) begin
      seen_flush_take_same[d]++;
      if (flush[f].kind == FLUSH_THREAD) seen_thread_flush_take_same[d]++;
    end
  end
  for (int d = 0; d <= 2; d++) begin
    bit other;
    other = 0;
    for (int u = 0; u < Threads; u++) begin
      if (u != t && (d == 0 ? fe_take_valid && int'(fe_take_thread) == u : track_took[u][d-1]))
        other = 1;
    end
    if (other) begin
      seen_flush_take_other[d]++;
      if (flush[f].kind == FLUSH_THREAD) seen_thread_flush_take_other[d]++;
    end
  end
  if (track_count[t] >= track_rob_cap[t] - GroupWidth) seen_flush_rob_full++;
  if (track_waiting[t] >= track_sched_cap[t] - 2 * GroupWidth ||
      track_waiting_a[t] >= track_half_share - GroupWidth ||
      track_waiting_b[t] >= track_half_share - GroupWidth)
    seen_flush_sched_full++;
  if (track_free(t, RC_INT) < GroupWidth || track_free(t, RC_FP) < GroupWidth)
    seen_flush_free_low++;

  if (flush[f].kind == FLUSH_BRANCH) begin
    if (i < track_base[t] || i >= track_base[t] + track_size || !track_rob[i].live ||
        !track_rob[i].uop.needs_ckpt) begin
      nh_tb_log::error($sformatf("branch flush of thread %0d names ROB %0d, not a live branch", t, i
                       ));
      return;
    end
    seen_mispredict_lane[track_rob[i].lane]++;
    track_rob[i].flush_cycle = cycle;
    track_branch_flush[t] = cycle;
    for (int k = track_next(t, i); k != track_tail[t]; k = track_next(t, k)) begin
      if (track_rob[k].take_cycle == track_rob[i].take_cycle) seen_mispredict_cut++;
      track_kill(t, k);
      track_count[t]--;
    end
    track_tail[t] = track_next(t, i);
  end else if (flush[f].reason == REASON_RECONFIG) begin
    track_reconfig_flush(f);
  end else begin
    if (track_count[t] == 0 || i != track_head[t] || track_rob[i].pc != flush_tag[f]) begin
      nh_tb_log::error($sformatf(
                       "thread flush of thread %0d names ROB %0d tag %h, its head is ROB %0d %h",
                       t,
                       i,
                       flush_tag[f],
                       track_head[t],
                       track_rob[track_head[t]].pc
                       ));
    end
    if (track_last_report[t] != 0) begin
      seen_thread_flush_gap[cycle-track_last_report[t]<8?cycle-track_last_report[t] : 8]++;
      if (cycle - track_last_report[t] <= 3) seen_thread_flush_after_commit++;
    end
    track_thread_flush[t] = cycle;
    for (int k = 0; k < track_count[t]; k++) begin
      track_kill(t, track_head[t]);
      track_head[t] = track_next(t, track_head[t]);
    end
    track_count[t] = 0;
    track_head[t]  = i;
    track_tail[t]  = i;
  end
endfunction

function automatic void track_reconfig_flush(int f);
  int t;
  int i;
  int ahead;
  int k;
  t = int'(flush[f].thread);
  i = int'(flush[f].rob_idx);
  ahead = 0;
  k = track_head[t];
  while (ahead < track_count[t] && k != i) begin
    k = track_next(t, k);
    ahead++;
  end
  if (k != i || ahead > CommitWidth) begin
    nh_tb_log::error($sformatf(
                     "reconfiguration flush of thread %0d names ROB %0d, head %0d holds %0d uops",
                     t,
                     i,
                     track_head[t],
                     track_count[t]
                     ));
    return;
  end
  if (ahead < track_count[t] && track_rob[i].pc != flush_tag[f])
    nh_tb_log::error($sformatf(
                     "reconfiguration flush of thread %0d carries tag %h, ROB %0d holds %h",
                     t,
                     flush_tag[f],
                     i,
                     track_rob[i].pc
                     ));
  track_thread_flush[t] = cycle;
  track_late[t] = ahead;
  for (int n = ahead; n < track_count[t]; n++) begin
    track_kill(t, k);
    k = track_next(t, k);
  end
  track_count[t] = ahead;
  track_tail[t] = i;
  track_rob_cap[t] = track_cap_next[t];
endfunction

always @(posedge clk) begin
  if (rst_n && track_on) begin
    int flushes;

    // Issues of this cycle may still name uops that a flush of this cycle kills
    for (int p = 0; p < NumIssuePorts; p++) if (issue[p].valid) track_issue(p);

    // Commit reports, with the rules of a flush that meets them
    for (int s = 0; s < CommitWidth; s++) begin
      if (commit[s].valid) begin
        int t;
        t = int'(commit[s].thread);
        for (int f = 0; f < NumFlushes; f++)
        if (flush[f].valid && flush[f].kind == FLUSH_THREAD && int'(flush[f].thread) == t &&
            flush[f].reason != REASON_RECONFIG)
          nh_tb_log::error($sformatf(
                           "thread %0d commit reported in the cycle of its thread flush", t));
        if (track_thread_flush[t] != 0 && cycle == track_thread_flush[t] + 1) begin
          if (track_late[t] > 0) track_late[t]--;
          else
            nh_tb_log::error($sformatf(
                             "thread %0d commit reported in the cycle after its thread flush", t));
        end
        track_commit(s);
      end
    end
    for (int t = 0; t < Threads; t++) begin
      if (track_late[t] > 0 && cycle == track_thread_flush[t] + 1) begin
        nh_tb_log::error($sformatf(
                         "thread %0d: %0d uops ahead of its reconfiguration flush were not reported",
                         t,
                         track_late[t]
                         ));
        track_late[t] = 0;
      end
    end

    if (pending_valid) track_allocate();
    pending_valid = 0;
    track_bounds();
    for (int c = 0; c < 2; c++) begin
      bit low;
      low = 0;
      for (int t = 0; t < Threads; t++) if (track_free(t, c) < GroupWidth) low = 1;
      if (low) seen_free_low_cycles[c]++;
    end

    // Flushes
    flushes = 0;
    for (int f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid) begin
        flushes++;
        track_flush(f);
        if (fe_take_valid && fe_take_thread == flush[f].thread)
          nh_tb_log::error(
              $sformatf("thread %0d had a group taken in the cycle of its flush", flush[f].thread));
      end
    end
    if (flushes > 1) seen_two_flushes++;

    // Take of this cycle
    if (fe_take_valid) begin
      pending_valid  = 1;
      pending_thread = int'(fe_take_thread);
      pending_count  = int'(fe_take_count);
      pending_cycle  = cycle;
      for (int k = 0; k < GroupWidth; k++) begin
        pending_uop[k] = fe_uop[fe_take_thread][k];
        pending_pc[k]  = fe_tag[fe_take_thread][k];
      end
    end
    for (int t = 0; t < Threads; t++)
    track_took[t] = {track_took[t][1:0], fe_take_valid && int'(fe_take_thread) == t};
  end
end

function automatic void track_report();
  $display("KNOB flush_take_same d1 %0d d2 %0d d3 %0d (thread flushes %0d %0d %0d)",
           seen_flush_take_same[1], seen_flush_take_same[2], seen_flush_take_same[3],
           seen_thread_flush_take_same[1], seen_thread_flush_take_same[2],
           seen_thread_flush_take_same[3]);
  $display("KNOB flush_take_other d0 %0d d1 %0d d2 %0d (thread flushes %0d %0d %0d)",
           seen_flush_take_other[0], seen_flush_take_other[1], seen_flush_take_other[2],
           seen_thread_flush_take_other[0], seen_thread_flush_take_other[1],
           seen_thread_flush_take_other[2]);
  $display("KNOB mispredict_lane %0d %0d %0d %0d, in-group kills %0d", seen_mispredict_lane[0],
           seen_mispredict_lane[1], seen_mispredict_lane[2], seen_mispredict_lane[3],
           seen_mispredict_cut);
  $display("KNOB flush_rob_full %0d flush_sched_full %0d two_flushes %0d", seen_flush_rob_full,
           seen_flush_sched_full, seen_two_flushes);
  $display("KNOB free_low_cycles int %0d fp %0d flush_free_low %0d", seen_free_low_cycles[0],
           seen_free_low_cycles[1], seen_flush_free_low);
  $display("KNOB branch_flush_with_commit %0d thread_flush_after_commit %0d",
           seen_branch_flush_with_commit, seen_thread_flush_after_commit);
  $display(
      "KNOB thread flush cycles after the last commit report 1: %0d 2: %0d 3: %0d 4: %0d 5: %0d 6: %0d 7: %0d more: %0d",
      seen_thread_flush_gap[1], seen_thread_flush_gap[2], seen_thread_flush_gap[3],
      seen_thread_flush_gap[4], seen_thread_flush_gap[5], seen_thread_flush_gap[6],
      seen_thread_flush_gap[7], seen_thread_flush_gap[8]);
  $display("KNOB reissues %0d unissued_commits %0d", seen_reissues, seen_unissued_commits);
  for (int t = 0; t < Threads; t++)
  $display(
      "KNOB thread %0d registers in use at most int %0d fp %0d",
      t,
      track_in_use_max[t][RC_INT],
      track_in_use_max[t][RC_FP]
  );
endfunction

function automatic void track_require(string name, longint unsigned count);
  measure(name, real'(count));
  if (count == 0) nh_tb_log::error($sformatf("%s never happened", name));
endfunction

// Programs

// A divide into x29 and a branch on it, so the branch resolves only once the ROB and the
// scheduler have filled behind it. The fillers that wait on x29 write only x11 to x20,
// and the others read and write only x1 to x10, so that these never wait.
function automatic void emit_slow_branch(int thread, int fillers, int dependent_pct);
  int lead;
  emit_div(thread, RegAddr, 1 + int'($urandom % 25), 1 + int'($urandom % 25));
  lead = int'($urandom % 4);
  for (int k = 0; k < lead; k++) emit_addi(thread, 21 + k, 21 + k, k + 1);
  gen[thread].emit(enc_b(8 + 4 * int'($urandom % 3), 0, RegAddr, int'($urandom % 2)));
  for (int k = 0; k < fillers + 2; k++) begin
    if (int'($urandom % 100) < dependent_pct) begin
      int rd;
      rd = 11 + int'($urandom % 10);
      emit_add(thread, rd, RegAddr, rd);
    end else begin
      emit_addi(thread, 1 + int'($urandom % 10), 1 + int'($urandom % 10), int'($urandom % 100));
    end
  end
endfunction

// Illegal instruction, or a misaligned load or store. Fetch stops behind the first
// only, so the others meet younger groups still being taken.
function automatic void emit_trap(int thread);
  int pick;
  pick = int'($urandom % 3);
  unique case (pick)
    0: gen[thread].emit(32'h0000_0000);
    1:
    gen[thread].emit(enc_i(gen[thread].mem_offset(3) | 1, RegBase, 3, 1 + int'($urandom % 20), 'h03
                     ));
    default:
    gen[thread].emit(enc_s(gen[thread].mem_offset(3) | 2, 1 + int'($urandom % 20), RegBase, 2, 'h23
                     ));
  endcase
endfunction

// A slow branch takes its filler count and its share of waiting fillers from the ranges
function automatic void dispatch_program(int thread, int blocks, int slow_pct, int trap_pct,
                                         int fillers_min, int fillers_max, int dependent_min,
                                         int dependent_max);
  gen[thread].start(thread);
  for (int b = 0; b < blocks; b++) begin
    int draw;
    draw = int'($urandom % 100);
    if (draw < slow_pct) begin
      int fillers;
      int dependent;
      fillers   = fillers_min + int'($urandom % (fillers_max - fillers_min + 1));
      dependent = dependent_min;
      if (dependent_max > dependent_min)
        dependent += int'($urandom % (dependent_max - dependent_min + 1));
      emit_slow_branch(thread, fillers, dependent);
    end else if (draw < slow_pct + trap_pct) emit_trap(thread);
    else if (draw < slow_pct + trap_pct + 4) emit_order_pair(thread);
    else gen[thread].gen_segment(4 + int'($urandom % 12));
  end
  gen[thread].finish();
endfunction

// A load that may miss, a branch on its value, then a burst of independent writes of one
// class, so that the free list of that class runs dry behind the load and the branch
// resolves as the burst starts to commit
function automatic void emit_register_burst(int thread, int writes, bit fp);
  emit_ld(thread, 5, 8 * int'($urandom % 32), RegBase);
  gen[thread].emit(enc_b(8 + 4 * int'($urandom % 3), 0, 5, int'($urandom % 2)));
  for (int k = 0; k < writes + 2; k++) begin
    if (fp)
      gen[thread].emit(enc_r(
                       'h01, 16 + int'($urandom % 16), 16 + int'($urandom % 16), 0, k % 16, 'h53));
    else emit_addi(thread, 6 + k % 20, 0, k);
  end
endfunction

// A store whose address waits on a load that may miss, and a younger load from the same
// doubleword that reads first, so the load is flushed for the order as the store commits
function automatic void emit_order_pair(int thread);
  int offset;
  offset = 8 * int'($urandom % 16);
  emit_ld(thread, 5, 8 * int'($urandom % 32), RegBase);
  gen[thread].emit(enc_r(0, 0, 5, 7, 6, 'h33));
  emit_add(thread, 6, 6, RegBase);
  emit_sd(thread, 7, offset, 6);
  emit_ld(thread, 8, offset, RegBase);
  emit_add(thread, 9, 8, 9);
endfunction

// Every register of both classes mapped, a trap so that the thread is empty and the
// blocker starts a group, then writes behind the blocker until the free list is empty.
// The writes are independent, so they leave the scheduler and hold only registers. The
// integer fill is what 31 mappings and the blocker leave of the quota, the FP fill what
// 32 mappings leave, and eight more writes wait for registers.
function automatic void emit_quota_fill(int thread, bit fp);
  int fill;
  fill = fp ? track_quota[RC_FP] - 32 : track_quota[RC_INT] - 31 - 1;
  for (int r = 1; r < 32; r++) emit_addi(thread, r, r, 0);
  for (int f = 0; f < 32; f++) gen[thread].emit(enc_r('h11, f, f, 0, f, 'h53));
  gen[thread].emit(32'h0000_0000);
  track_fill_pc[thread][fp] = next_pc(thread);
  emit_blocker(thread);
  for (int k = 0; k < fill + 8; k++) begin
    if (fp) gen[thread].emit(enc_r('h01, 16 + k % 16, 16 + (k + 5) % 16, 0, k % 16, 'h53));
    else emit_addi(thread, 1 + k % 25, 0, k);
  end
endfunction

function automatic void release_program(int thread, int length);
  gen[thread].start(thread);
  while (gen[thread].code.size() < length) begin
    int draw;
    draw = int'($urandom % 100);
    if (draw < 35) emit_register_burst(thread, 20 + int'($urandom % 40), $urandom % 2 == 1);
    else if (draw < 42) emit_trap(thread);
    else if (draw < 50) emit_order_pair(thread);
    else gen[thread].gen_segment(4 + int'($urandom % 16));
  end
  emit_quota_fill(thread, 0);
  emit_quota_fill(thread, 1);
  gen[thread].finish();
endfunction

// Tests

// SMT1: mispredicts at every lane of a group, with the next groups in R2 and D, the ROB
// and scheduler full behind slow branches, and traps while rename still takes groups
task automatic run_dispatch_flush_smt1();
  bit used[Threads];
  int caps[Threads];
  nh_tb_knobs::pred_random_pct = 60;
  nh_tb_knobs::div_lat_min = 80;
  nh_tb_knobs::div_lat_max = 240;
  nh_tb_knobs::ld_miss_pct = 10;
  mix(40, 3, 0, 12, 8, 30, 3, 0, 0, 0, 0, 0, 0);
  window(64);
  for (int t = 0; t < Threads; t++) begin
    used[t] = t == 0;
    caps[t] = 0;
  end
  dispatch_program(0, 700, 15, 6, 120, 260, 10, 70);
  track_start(SMT1, caps, caps);
  start_programs(used);
  wait_programs(400000);
  finish_check();
  track_report();
  for (int lane = 0; lane < GroupWidth; lane++)
    track_require($sformatf("mispredict_lane%0d", lane), seen_mispredict_lane[lane]);
  track_require("flush_with_r2_group", seen_flush_take_same[1]);
  track_require("flush_with_d_group", seen_flush_take_same[2]);
  track_require("thread_flush_with_r2_group", seen_thread_flush_take_same[1]);
  track_require("thread_flush_with_d_group", seen_thread_flush_take_same[2]);
  track_require("flush_rob_full", seen_flush_rob_full);
  track_require("flush_sched_full", seen_flush_sched_full);
endtask

// SMT4: thread flushes while the other threads keep rename busy, with a ROB and a
// scheduler cap below the partition on thread 1
task automatic run_dispatch_flush_smt4();
  bit used[Threads];
  int rob_caps[Threads];
  int sched_caps[Threads];
  nh_tb_knobs::pred_random_pct = 50;
  nh_tb_knobs::div_lat_min = 30;
  nh_tb_knobs::div_lat_max = 120;
  nh_tb_knobs::ld_miss_pct = 10;
  mix(50, 3, 0, 12, 8, 20, 3, 0, 0, 0, 0, 0, 0);
  window(64);
  for (int t = 0; t < Threads; t++) begin
    used[t] = 1;
    rob_caps[t] = t == 1 ? 40 : 0;
    sched_caps[t] = t == 1 ? 12 : 0;
  end
  nh_cfg_write(NH_CAP_ROB(1), 32'(rob_caps[1]));
  nh_cfg_write(NH_CAP_SCHED(1), 32'(sched_caps[1]));
  set_mode(SMT4);
  dispatch_program(0, 300, 15, 6, 1, 50, 50, 50);
  dispatch_program(1, 300, 20, 6, 1, 50, 50, 50);
  dispatch_program(2, 300, 5, 4, 1, 30, 50, 50);
  dispatch_program(3, 300, 10, 15, 1, 30, 50, 50);
  track_start(SMT4, rob_caps, sched_caps);
  start_programs(used);
  wait_programs(400000);
  finish_check();
  track_report();
  track_require("thread_flush_with_other_take", seen_thread_flush_take_other[0]);
  track_require("thread_flush_with_other_r2_group", seen_thread_flush_take_other[1]);
  track_require("thread_flush_with_other_d_group", seen_thread_flush_take_other[2]);
  track_require("flush_with_r2_group", seen_flush_take_same[1]);
  track_require("flush_with_d_group", seen_flush_take_same[2]);
  track_require("two_flushes_one_cycle", seen_two_flushes);
  track_require("flush_rob_full", seen_flush_rob_full);
  track_require("flush_sched_full", seen_flush_sched_full);
endtask

// SMT4: register bursts behind missing loads run the free lists dry, branches on the
// loads flush as the bursts commit, and traps follow commits closely. At the end every
// thread fills its integer and then its FP quota behind a divide, and must hold exactly
// the quota, so a register lost or freed twice on the way shows.
task automatic run_commit_release_flush();
  bit used[Threads];
  int caps[Threads];
  nh_tb_knobs::pred_random_pct = 50;
  nh_tb_knobs::ld_miss_pct = 40;
  nh_tb_knobs::miss_lat_min = 30;
  nh_tb_knobs::miss_lat_max = 90;
  nh_tb_knobs::div_lat_min = 300;
  nh_tb_knobs::div_lat_max = 300;
  mix(45, 5, 0, 15, 6, 15, 2, 12, 0, 0, 0, 0, 0);
  window(64);
  for (int t = 0; t < Threads; t++) begin
    used[t] = 1;
    caps[t] = 0;
  end
  set_mode(SMT4);
  track_start(SMT4, caps, caps);
  for (int t = 0; t < Threads; t++) release_program(t, 4000);
  start_programs(used);
  wait_programs(400000);
  finish_check();
  track_report();
  track_require("free_low_cycles_int", seen_free_low_cycles[RC_INT]);
  track_require("free_low_cycles_fp", seen_free_low_cycles[RC_FP]);
  track_require("flush_free_low", seen_flush_free_low);
  track_require("branch_flush_with_commit", seen_branch_flush_with_commit);
  track_require("thread_flush_after_commit", seen_thread_flush_after_commit);
  for (int t = 0; t < Threads; t++) begin
    for (int c = 0; c < 2; c++) begin
      if (track_in_use_max[t][c] != track_quota[c])
        nh_tb_log::error($sformatf(
                         "thread %0d held at most %0d registers of class %0d, quota %0d",
                         t,
                         track_in_use_max[t][c],
                         c,
                         track_quota[c]
                         ));
    end
  end
endtask
