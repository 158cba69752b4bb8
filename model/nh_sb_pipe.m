-- Store buffer pipeline with a registered store request, one clock per rule, at one core with two threads and two lines

const
  NUM_THREADS: 2;
  NUM_ADDRS: 2;
  NUM_SLOTS: 3;
  SB_CAP: 2;
  HIST_LEN: 3;
  PROG_LEN: 5;

type
  thread_t: 0..NUM_THREADS-1;
  addr_t: 0..NUM_ADDRS-1;
  slot_t: 0..NUM_SLOTS-1;
  hist_idx_t: 0..HIST_LEN-1;
  hist_cnt_t: 0..HIST_LEN;
  store_in_t: 0..NUM_THREADS*NUM_ADDRS;
  marker_in_t: 0..NUM_THREADS;
  done_in_t: 0..NUM_SLOTS;

  policy_t: enum { STRICT, REGION, REGION_RETAIN };
  sb_state_t: enum { SB_WAIT, SB_MISS, SB_DONE };
  answer_t: enum { ANS_HIT, ANS_MISS, ANS_RETRY };
  quiesce_t: enum { Q_RUN, Q_WAIT, Q_RELEASE, Q_DONE };
  op_t: enum { OP_BEGIN, OP_ST, OP_END, OP_FENCE, OP_NONE };
  pc_t: 0..PROG_LEN;

  slot_set_t: array [slot_t] of boolean;

  slot_rec_t: record
    valid: boolean;
    thread: thread_t;
    addr: addr_t;
    sync: boolean;
    state: sb_state_t;
    retain: boolean;
    hist: hist_idx_t;
  end;

  hist_rec_t: record
    addr: addr_t;
    sync: boolean;
    performed: boolean;
  end;

  thread_rec_t: record
    pc: pc_t;
    region: boolean;
    policy: policy_t;
    quiesce: quiesce_t;
    passed: 0..NUM_THREADS-1;
    hist: array [hist_idx_t] of hist_rec_t;
    hist_cnt: hist_cnt_t;
  end;

  request_rec_t: record
    valid: boolean;
    slot: slot_t;
    thread: thread_t;
    addr: addr_t;
  end;

  report_rec_t: record
    valid: boolean;
    slot: slot_t;
  end;

  sb_rec_t: record
    slots: array [slot_t] of slot_rec_t;
    older: array [slot_t] of slot_set_t;
    block: array [slot_t] of slot_set_t;
    held: slot_set_t;
    req: request_rec_t;
    req_vec: slot_set_t;
    report: report_rec_t;
    rr: thread_t;
    threads: array [thread_t] of thread_rec_t;
  end;

var
  sb: sb_rec_t;
  ender: op_t;
  quiesces_left: 0..1;

-- Thread 0 runs begin, st, st, region end, st, where the region end is an end marker
-- or a fence. Thread 1 runs st, begin, st, end. Each store picks its line when it
-- commits.
function prog_op(t: thread_t; pc: pc_t): op_t;
begin
  if t = 1 then
    switch pc
      case 0, 2: return OP_ST;
      case 1: return OP_BEGIN;
      case 3: return OP_END;
    else return OP_NONE;
    endswitch;
  endif;
  switch pc
    case 0: return OP_BEGIN;
    case 1, 2, 4: return OP_ST;
    case 3: return ender;
  else return OP_NONE;
  endswitch;
end;

-- Input decode
function store_thread(st: store_in_t): thread_t;
begin
  return (st - 1) / NUM_ADDRS;
end;

function store_addr(st: store_in_t): addr_t;
begin
  return (st - 1) % NUM_ADDRS;
end;

-- Queries on the registered state
function same_thread_older(s: slot_t; k: slot_t): boolean;
begin
  return sb.slots[k].valid & sb.slots[k].thread = sb.slots[s].thread & sb.older[k][s];
end;

function unperformed(k: slot_t): boolean;
begin
  return sb.slots[k].valid & sb.slots[k].state != SB_DONE;
end;

function eligible(s: slot_t): boolean;
begin
  if !sb.slots[s].valid | sb.slots[s].state != SB_WAIT then return false; endif;
  return !exists k: slot_t do sb.block[s][k] & unperformed(k) endexists;
end;

function thread_count(t: thread_t): 0..NUM_SLOTS;
var n: 0..NUM_SLOTS;
begin
  n := 0;
  for s: slot_t do
    if sb.slots[s].valid & sb.slots[s].thread = t then n := n + 1; endif;
  endfor;
  return n;
end;

function pool_count(): 0..NUM_SLOTS;
var n: 0..NUM_SLOTS;
begin
  n := 0;
  for s: slot_t do
    if sb.slots[s].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function all_performed(t: thread_t): boolean;
begin
  return forall s: slot_t do
    !(sb.slots[s].valid & sb.slots[s].thread = t) | sb.slots[s].state = SB_DONE
  endforall;
end;

function retained_oldest(s: slot_t): boolean;
begin
  return sb.slots[s].valid & sb.slots[s].retain & sb.slots[s].state = SB_DONE
    & !exists k: slot_t do same_thread_older(s, k) endexists;
end;

function releasable(t: thread_t; s: slot_t): boolean;
begin
  return retained_oldest(s) & (sb.slots[s].thread = t | thread_count(t) < SB_CAP);
end;

-- The marker a thread would commit, after its store of the same cycle if any
function mk_op(t: thread_t; after_store: boolean): op_t;
var op: op_t;
begin
  if after_store then
    op := prog_op(t, sb.threads[t].pc + 1);
  else
    op := prog_op(t, sb.threads[t].pc);
  endif;
  if op = OP_ST then return OP_NONE; endif;
  return op;
end;

-- Oldest member of a set that holds slots of one thread
procedure pick_oldest(set: slot_set_t; var found: boolean; var pick: slot_t);
begin
  found := false;
  for s: slot_t do
    if set[s] & !exists k: slot_t do set[k] & same_thread_older(s, k) endexists then
      found := true;
      pick := s;
    endif;
  endfor;
end;

-- Ghost order check, against program order rather than the slots
procedure perform(var n: sb_rec_t; s: slot_t);
begin
  alias th: n.threads[sb.slots[s].thread]; h: sb.slots[s].hist do
    assert !th.hist[h].performed "store performed twice";
    for k: hist_idx_t do
      if k < h then
        if !th.hist[k].performed then
          assert !th.hist[h].sync & !th.hist[k].sync & th.hist[k].addr != th.hist[h].addr
            "store performed ahead of an older store it must follow";
        endif;
      endif;
    endfor;
    th.hist[h].performed := true;
    undefine th.hist[h].addr;
    undefine th.hist[h].sync;
  endalias;
end;

-- REGION_RETAIN with an end marker, and REGION with a fence
ruleset cfg: 0..1 do
  startstate "reset"
  begin
    undefine sb;
    if cfg = 1 then ender := OP_FENCE; else ender := OP_END; endif;
    for s: slot_t do
      sb.slots[s].valid := false;
      sb.held[s] := false;
      sb.req_vec[s] := false;
      for k: slot_t do
        sb.older[s][k] := false;
        sb.block[s][k] := false;
      endfor;
    endfor;
    sb.req.valid := false;
    sb.report.valid := false;
    sb.rr := 0;
    for t: thread_t do
      sb.threads[t].pc := 0;
      sb.threads[t].region := false;
      if cfg = 1 then sb.threads[t].policy := REGION; else sb.threads[t].policy := REGION_RETAIN; endif;
      sb.threads[t].quiesce := Q_RUN;
      sb.threads[t].passed := 0;
      sb.threads[t].hist_cnt := 0;
    endfor;
    quiesces_left := 1;
  end;
end;

-- A quiesce request arrives between clock edges and is taken by the next cycle
ruleset t: thread_t do
  rule "quiesce request"
    quiesces_left > 0 & sb.threads[t].quiesce = Q_RUN
  ==>
  begin
    sb.threads[t].quiesce := Q_WAIT;
    quiesces_left := 0;
  end;
end;

-- One clock. Inputs: the committing store (its thread and line, 0 for none), the
-- thread committing its next marker or fence (0 for none), the cache status, and a
-- done for a held slot (0 for none). The status is free also in cycles without a
-- request, where the buffer must ignore it. A store and a marker of one thread may
-- commit together, the marker last.
ruleset store_in: store_in_t; marker_in: marker_in_t; ans: answer_t; done_in: done_in_t do
  rule "cycle"
    (done_in = 0 | sb.held[done_in - 1])
    & (store_in = 0
       | (sb.threads[store_thread(store_in)].quiesce = Q_RUN
          & prog_op(store_thread(store_in), sb.threads[store_thread(store_in)].pc) = OP_ST))
    & (marker_in = 0
       | (sb.threads[marker_in - 1].quiesce = Q_RUN
          & mk_op(marker_in - 1, store_in > 0 & store_thread(store_in) = marker_in - 1) != OP_NONE))
    & (marker_in = 0
       | mk_op(marker_in - 1, store_in > 0 & store_thread(store_in) = marker_in - 1) != OP_FENCE
       | (all_performed(marker_in - 1) & !(store_in > 0 & store_thread(store_in) = marker_in - 1)))
  ==>
  var
    nxt: sb_rec_t;
    st_valid: boolean;
    st_thread: thread_t;
    mk_thread: thread_t;
    dn_valid: boolean;
    dn: slot_t;
    req_slots: slot_set_t;
    hit_now: boolean;
    hold_next: boolean;
    keep: slot_set_t;
    base: slot_set_t;
    set: slot_set_t;
    ready: array [thread_t] of boolean;
    other: boolean;
    found: boolean;
    pick: slot_t;
    chosen: boolean;
    choice: slot_t;
    choice_thread: thread_t;
    after_hit: boolean;
    b2b: boolean;
    b2b_slot: slot_t;
    room: boolean;
    free_slot: slot_t;
    released: boolean;
    release_slot: slot_t;
    leave: slot_set_t;
    sync: boolean;
    h: hist_idx_t;
    mk: op_t;
  begin
    nxt := sb;
    st_valid := store_in > 0;
    if st_valid then st_thread := store_thread(store_in); endif;
    if marker_in > 0 then mk_thread := marker_in - 1; endif;
    dn_valid := done_in > 0;
    if dn_valid then dn := done_in - 1; endif;

    -- cache side: the store on the port and the done
    if sb.req.valid then
      switch ans
        case ANS_HIT:
          perform(nxt, sb.req.slot);
        case ANS_MISS:
          nxt.held[sb.req.slot] := true;
        case ANS_RETRY:
      endswitch;
    endif;
    if dn_valid then
      perform(nxt, dn);
      nxt.held[dn] := false;
    endif;

    -- buffer side: answer to the registered request
    hit_now := false;
    for s: slot_t do
      req_slots[s] := sb.req_vec[s] & sb.req.valid;
      if req_slots[s] then
        switch ans
          case ANS_HIT:
            nxt.slots[s].state := SB_DONE;
            hit_now := true;
          case ANS_MISS:
            nxt.slots[s].state := SB_MISS;
          case ANS_RETRY:
        endswitch;
      endif;
    endfor;

    -- done, performed at once
    if dn_valid then
      assert sb.slots[dn].valid & sb.slots[dn].state = SB_MISS "done for a slot not waiting on a miss";
      nxt.slots[dn].state := SB_DONE;
    endif;

    -- perform reports, one a cycle with hit ahead of held ahead of done
    assert !(hit_now & sb.report.valid) "hit while a done report is held";
    hold_next := dn_valid & (hit_now | sb.report.valid);
    nxt.report.valid := hold_next;
    if hold_next then
      nxt.report.slot := dn;
    else
      undefine nxt.report.slot;
    endif;

    -- eligible with and without the request performed
    for s: slot_t do
      keep[s] := sb.slots[s].valid & sb.slots[s].state = SB_WAIT
        & !exists k: slot_t do sb.block[s][k] & unperformed(k) endexists;
      base[s] := sb.slots[s].valid & sb.slots[s].state = SB_WAIT
        & !exists k: slot_t do sb.block[s][k] & unperformed(k) & !sb.req_vec[k] endexists;
    endfor;

    -- other threads first, round robin from rr
    for t: thread_t do
      ready[t] := (!sb.req.valid | t != sb.req.thread)
        & exists s: slot_t do keep[s] & sb.slots[s].thread = t endexists;
    endfor;
    chosen := false;
    for i: thread_t do
      if !chosen & ready[(sb.rr + i) % NUM_THREADS] then
        for s: slot_t do
          set[s] := keep[s] & sb.slots[s].thread = (sb.rr + i) % NUM_THREADS;
        endfor;
        pick_oldest(set, chosen, choice);
      endif;
    endfor;
    other := chosen;

    -- own thread of the request last, candidate picked by the answer
    if sb.req.valid then
      for s: slot_t do
        switch ans
          case ANS_HIT:
            set[s] := base[s] & !sb.req_vec[s];
          case ANS_MISS:
            set[s] := keep[s] & !sb.req_vec[s];
          case ANS_RETRY:
            set[s] := keep[s];
        endswitch;
        set[s] := set[s] & sb.slots[s].thread = sb.req.thread;
      endfor;
      pick_oldest(set, found, pick);
      ready[sb.req.thread] := found;
      if !other & found then
        chosen := true;
        choice := pick;
      endif;
    endif;

    -- request register, dropped while a done report is held
    if chosen & !hold_next then
      choice_thread := sb.slots[choice].thread;
      nxt.req.valid := true;
      nxt.req.slot := choice;
      nxt.req.thread := choice_thread;
      nxt.req.addr := sb.slots[choice].addr;
      for s: slot_t do nxt.req_vec[s] := s = choice; endfor;
      nxt.rr := (choice_thread + 1) % NUM_THREADS;
    else
      nxt.req.valid := false;
      undefine nxt.req.slot;
      undefine nxt.req.thread;
      undefine nxt.req.addr;
      for s: slot_t do nxt.req_vec[s] := false; endfor;
    endif;

    -- fairness over registered requests
    for t: thread_t do
      if !ready[t] then
        nxt.threads[t].passed := 0;
      elsif nxt.req.valid then
        if choice_thread = t then
          nxt.threads[t].passed := 0;
        else
          assert sb.threads[t].passed + 1 < NUM_THREADS "ready thread passed over twice";
          nxt.threads[t].passed := sb.threads[t].passed + 1;
        endif;
      endif;
    endfor;

    -- port never idle while a store is eligible whatever the answer
    if !hold_next & exists s: slot_t do
         eligible(s) & !(sb.req.valid & s = sb.req.slot) endexists then
      assert nxt.req.valid "eligible store not requested";
    endif;

    -- back to back after a hit when no other thread is ready
    after_hit := sb.req.valid & ans = ANS_HIT & !hold_next
      & !exists s: slot_t do eligible(s) & sb.slots[s].thread != sb.req.thread endexists;
    if after_hit then
      for s: slot_t do
        set[s] := sb.slots[s].valid & sb.slots[s].thread = sb.req.thread
          & sb.slots[s].state = SB_WAIT & s != sb.req.slot
          & forall k: slot_t do
              !sb.block[s][k] | k = sb.req.slot | !unperformed(k)
            endforall;
      endfor;
      pick_oldest(set, b2b, b2b_slot);
      if b2b then
        assert nxt.req.valid & nxt.req.slot = b2b_slot "store after a hit not requested back to back";
      endif;
    endif;

    -- retire every performed entry whose older entries of its thread all go too
    for s: slot_t do
      leave[s] := sb.slots[s].valid & sb.slots[s].state = SB_DONE & !sb.slots[s].retain
        & forall k: slot_t do
            !same_thread_older(s, k) | (sb.slots[k].state = SB_DONE & !sb.slots[k].retain)
          endforall;
    endfor;

    -- entry at commit, or a release when the store finds no room
    released := false;
    if st_valid then
      room := thread_count(st_thread) < SB_CAP & pool_count() < NUM_SLOTS;
      if room then
        for s: slot_t do
          if !sb.slots[s].valid then free_slot := s; endif;
        endfor;
        sync := !sb.threads[st_thread].region | sb.threads[st_thread].policy = STRICT;
        h := sb.threads[st_thread].hist_cnt;
        nxt.threads[st_thread].hist[h].addr := store_addr(store_in);
        nxt.threads[st_thread].hist[h].sync := sync;
        nxt.threads[st_thread].hist[h].performed := false;
        nxt.threads[st_thread].hist_cnt := h + 1;
        nxt.slots[free_slot].valid := true;
        nxt.slots[free_slot].thread := st_thread;
        nxt.slots[free_slot].addr := store_addr(store_in);
        nxt.slots[free_slot].sync := sync;
        nxt.slots[free_slot].state := SB_WAIT;
        nxt.slots[free_slot].retain := !sync & sb.threads[st_thread].policy = REGION_RETAIN;
        nxt.slots[free_slot].hist := h;
        for k: slot_t do
          nxt.older[k][free_slot] := sb.slots[k].valid & !leave[k];
          nxt.older[free_slot][k] := false;
          nxt.block[free_slot][k] := sb.slots[k].valid & !leave[k] & sb.slots[k].thread = st_thread
            & (sync | sb.slots[k].sync | sb.slots[k].addr = store_addr(store_in));
        endfor;
        nxt.threads[st_thread].pc := sb.threads[st_thread].pc + 1;
      else
        for s: slot_t do
          if !released & releasable(st_thread, s) then
            released := true;
            release_slot := s;
          endif;
        endfor;
        if released then
          leave[release_slot] := true;
        endif;
      endif;
    endif;

    -- markers, after the store of the same cycle
    mk := OP_NONE;
    if marker_in > 0 then
      mk := mk_op(mk_thread, st_valid & st_thread = mk_thread & room);
      if mk != OP_NONE then
        nxt.threads[mk_thread].pc := nxt.threads[mk_thread].pc + 1;
      endif;
    endif;
    if mk = OP_BEGIN then
      nxt.threads[mk_thread].region := true;
    elsif mk = OP_END | mk = OP_FENCE then
      nxt.threads[mk_thread].region := false;
      for s: slot_t do
        if nxt.slots[s].valid & nxt.slots[s].thread = mk_thread then
          nxt.slots[s].retain := false;
        endif;
      endfor;
    endif;

    -- quiesce: wait for every entry performed, release the retained ones, then finish
    for t: thread_t do
      switch sb.threads[t].quiesce
        case Q_WAIT:
          if all_performed(t) then
            nxt.threads[t].quiesce := Q_RELEASE;
            for s: slot_t do
              if nxt.slots[s].valid & nxt.slots[s].thread = t then
                nxt.slots[s].retain := false;
              endif;
            endfor;
          endif;
        case Q_RELEASE:
          nxt.threads[t].quiesce := Q_DONE;
        case Q_DONE:
          assert thread_count(t) = 0 "quiesce finished with entries of the thread left";
          nxt.threads[t].quiesce := Q_RUN;
      endswitch;
    endfor;

    -- slots free at the edge
    for s: slot_t do
      if leave[s] then
        assert sb.threads[sb.slots[s].thread].hist[sb.slots[s].hist].performed "entry left unperformed";
        undefine nxt.slots[s];
        nxt.slots[s].valid := false;
        for k: slot_t do
          nxt.older[s][k] := false;
          nxt.older[k][s] := false;
          nxt.block[s][k] := false;
          nxt.block[k][s] := false;
        endfor;
      endif;
    endfor;

    sb := nxt;
  end;
end;

-- Retained entries exist only inside a region of their thread
invariant "retain only in region"
  forall s: slot_t do
    !(sb.slots[s].valid & sb.slots[s].retain) | sb.threads[sb.slots[s].thread].region
  endforall;

invariant "retained entries were region stores"
  forall s: slot_t do
    !(sb.slots[s].valid & sb.slots[s].retain) | !sb.slots[s].sync
  endforall;

-- The cache holds exactly the slots that the buffer has as missed
invariant "cache and buffer agree"
  forall s: slot_t do
    sb.held[s] = (sb.slots[s].valid & sb.slots[s].state = SB_MISS)
  endforall;

-- A slot counts as performed exactly when the cache has performed its store
invariant "buffer and history agree"
  forall s: slot_t do
    !sb.slots[s].valid
    | (sb.slots[s].state = SB_DONE) = sb.threads[sb.slots[s].thread].hist[sb.slots[s].hist].performed
  endforall;

-- The oldest unperformed entry of each thread is eligible, requested or in the cache
invariant "oldest entry never blocked"
  forall s: slot_t do
    !(unperformed(s) & !exists k: slot_t do same_thread_older(s, k) & unperformed(k) endexists)
    | sb.slots[s].state = SB_MISS | (sb.req.valid & sb.req.slot = s) | eligible(s)
  endforall;

invariant "request names a waiting slot with its blockers performed"
  !sb.req.valid
  | (eligible(sb.req.slot)
     & sb.slots[sb.req.slot].thread = sb.req.thread
     & sb.slots[sb.req.slot].addr = sb.req.addr);

invariant "request slot one-hot with the valid bit"
  forall s: slot_t do
    sb.req_vec[s] = (sb.req.valid & sb.req.slot = s)
  endforall;

-- The report held back reads a slot that is still there and performed
invariant "held report names a performed slot"
  !sb.report.valid
  | (sb.slots[sb.report.slot].valid & sb.slots[sb.report.slot].state = SB_DONE);
