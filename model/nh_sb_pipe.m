-- Store buffer pipeline, one clock per rule, at one core with two threads and two lines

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

  policy_t: enum { STRICT, REGION, REGION_RETAIN };
  sb_state_t: enum { SB_WAIT, SB_MISS, SB_DONE };
  answer_t: enum { ANS_HIT, ANS_MISS, ANS_RETRY };
  quiesce_t: enum { Q_RUN, Q_WAIT, Q_RELEASE, Q_DONE };
  op_t: enum { OP_BEGIN, OP_ST, OP_END, OP_FENCE, OP_NONE };
  pc_t: 0..PROG_LEN;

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
    send_wait: 0..NUM_THREADS;
    hist: array [hist_idx_t] of hist_rec_t;
    hist_cnt: hist_cnt_t;
  end;

  sb_rec_t: record
    slots: array [slot_t] of slot_rec_t;
    older: array [slot_t] of array [slot_t] of boolean;
    held: array [slot_t] of boolean;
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

-- Queries on the registered state
function same_thread_older(s: slot_t; k: slot_t): boolean;
begin
  return sb.slots[k].valid & sb.slots[k].thread = sb.slots[s].thread & sb.older[k][s];
end;

function eligible(s: slot_t): boolean;
begin
  if !sb.slots[s].valid | sb.slots[s].state != SB_WAIT then return false; endif;
  return !exists k: slot_t do
    same_thread_older(s, k) & sb.slots[k].state != SB_DONE
    & (sb.slots[s].sync | sb.slots[k].sync | sb.slots[k].addr = sb.slots[s].addr)
  endexists;
end;

function thread_eligible(t: thread_t): boolean;
begin
  return exists s: slot_t do eligible(s) & sb.slots[s].thread = t endexists;
end;

function oldest_eligible(t: thread_t): slot_t;
var pick: slot_t;
begin
  for s: slot_t do
    if eligible(s) & sb.slots[s].thread = t
       & !exists k: slot_t do eligible(k) & same_thread_older(s, k) endexists then
      pick := s;
    endif;
  endfor;
  return pick;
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
      for k: slot_t do sb.older[s][k] := false; endfor;
    endfor;
    sb.rr := 0;
    for t: thread_t do
      sb.threads[t].pc := 0;
      sb.threads[t].region := false;
      if cfg = 1 then sb.threads[t].policy := REGION; else sb.threads[t].policy := REGION_RETAIN; endif;
          sb.threads[t].quiesce := Q_RUN;
      sb.threads[t].send_wait := 0;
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

-- One clock. Inputs: which thread commits its next store (and the line it writes),
-- which thread commits its next marker or fence, the cache answer to this cycle's
-- send, and a done for one held slot. A store and a marker of one thread may commit
-- together, the marker last.
ruleset st_valid: boolean; st_thread: thread_t; st_addr: addr_t;
        mk_valid: boolean; mk_thread: thread_t; ans: answer_t; dn_valid: boolean; dn: slot_t do
  rule "cycle"
    (st_valid | (st_thread = 0 & st_addr = 0))
    & (mk_valid | mk_thread = 0)
    & (dn_valid | dn = 0)
    & (ans = ANS_HIT | thread_eligible(0) | thread_eligible(1))
    & (!dn_valid | sb.held[dn])
    & (!st_valid | (sb.threads[st_thread].quiesce = Q_RUN
                    & prog_op(st_thread, sb.threads[st_thread].pc) = OP_ST))
    & (!mk_valid | (sb.threads[mk_thread].quiesce = Q_RUN
                    & mk_op(mk_thread, st_valid & st_thread = mk_thread) != OP_NONE))
    & (!mk_valid | mk_op(mk_thread, st_valid & st_thread = mk_thread) != OP_FENCE
       | (all_performed(mk_thread) & !(st_valid & st_thread = mk_thread)))
  ==>
  var
    nxt: sb_rec_t;
    send: boolean;
    send_thread: thread_t;
    send_slot: slot_t;
    room: boolean;
    free_slot: slot_t;
    found: boolean;
    released: boolean;
    release_slot: slot_t;
    leave: array [slot_t] of boolean;
    sync: boolean;
    h: hist_idx_t;
    mk: op_t;
  begin
    nxt := sb;

    -- done from the cache
    if dn_valid then
      assert sb.slots[dn].valid & sb.slots[dn].state = SB_MISS "done for a slot not waiting on a miss";
      perform(nxt, dn);
      nxt.slots[dn].state := SB_DONE;
      nxt.held[dn] := false;
    endif;

    -- store port, round robin over threads, oldest eligible entry first
    send := false;
    if thread_eligible(sb.rr) then
      send := true;
      send_thread := sb.rr;
    elsif thread_eligible(1 - sb.rr) then
      send := true;
      send_thread := 1 - sb.rr;
    endif;
    for t: thread_t do
      if thread_eligible(t) & !(send & send_thread = t) then
        nxt.threads[t].send_wait := sb.threads[t].send_wait + 1;
        assert nxt.threads[t].send_wait < NUM_THREADS "eligible thread passed over twice";
      else
        nxt.threads[t].send_wait := 0;
      endif;
    endfor;
    if send then
      send_slot := oldest_eligible(send_thread);
      nxt.rr := 1 - send_thread;
      switch ans
        case ANS_HIT:
          perform(nxt, send_slot);
          nxt.slots[send_slot].state := SB_DONE;
        case ANS_MISS:
          nxt.slots[send_slot].state := SB_MISS;
          nxt.held[send_slot] := true;
        case ANS_RETRY:
      endswitch;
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
      found := false;
      for s: slot_t do
        if !found & !sb.slots[s].valid then
          free_slot := s;
          found := true;
        endif;
      endfor;
      if room then
        sync := !sb.threads[st_thread].region | sb.threads[st_thread].policy = STRICT;
        h := sb.threads[st_thread].hist_cnt;
        nxt.threads[st_thread].hist[h].addr := st_addr;
        nxt.threads[st_thread].hist[h].sync := sync;
        nxt.threads[st_thread].hist[h].performed := false;
        nxt.threads[st_thread].hist_cnt := h + 1;
        nxt.slots[free_slot].valid := true;
        nxt.slots[free_slot].thread := st_thread;
        nxt.slots[free_slot].addr := st_addr;
        nxt.slots[free_slot].sync := sync;
        nxt.slots[free_slot].state := SB_WAIT;
        nxt.slots[free_slot].retain := !sync & sb.threads[st_thread].policy = REGION_RETAIN;
        nxt.slots[free_slot].hist := h;
        for k: slot_t do
          nxt.older[k][free_slot] := sb.slots[k].valid & !leave[k];
          nxt.older[free_slot][k] := false;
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
    if mk_valid then
      mk := mk_op(mk_thread, st_valid & st_thread = mk_thread & room);
      if mk = OP_NONE then
        -- the store ahead of the marker did not get in
        mk := OP_NONE;
      else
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

-- The cache holds exactly the slots that the buffer has as missed
invariant "cache and buffer agree"
  forall s: slot_t do
    sb.held[s] = (sb.slots[s].valid & sb.slots[s].state = SB_MISS)
  endforall;

-- The oldest unperformed entry of each thread can always be sent or is in the cache
invariant "oldest entry never blocked"
  forall s: slot_t do
    !(sb.slots[s].valid & sb.slots[s].state = SB_WAIT
      & !exists k: slot_t do same_thread_older(s, k) & sb.slots[k].state != SB_DONE endexists)
    | eligible(s)
  endforall;

invariant "retained entries were region stores"
  forall s: slot_t do
    !(sb.slots[s].valid & sb.slots[s].retain) | !sb.slots[s].sync
  endforall;

