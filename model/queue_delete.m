-- SQ deletion, fused REWIND and SQE reads again, as tnv_cmd builds them
--
-- One SQ and its CQ of three entries, with plain commands and fused pairs. The
-- host deletes the SQ while its reads, commands and REWIND are on their way,
-- and creates it again. The model follows the RTL of tnv_cmd and tnv_arb where
-- the protocol model takes the rules as specified:
--   a REWIND goes to the queue context only after tnv_arb has taken its notice,
--   and from then until the result tnv_arb fetches nothing of the SQ;
--   the last stage takes no SQE of the SQ while a REWIND is out;
--   a command of a deleting SQ that tnv_cmd completes itself waits in the late
--   buffer until the CONSUME over its slot has gone to the queue context; when
--   the late buffer is full it takes the front buffer if nothing but its own
--   take holds up that CONSUME, and is otherwise sent back to be read again;
--   a fused partner read back from the command table waits in the last stage
--   for room instead;
--   a Compare left alone by its REWIND on a deleting SQ takes the late buffer
--   only, and when that is full the oldest completion there leaves without
--   waiting for its CONSUME;
--   commands run by the movers complete without waiting for any CONSUME, and
--   may do so as soon as they are taken;
--   the queue context counts each fetched SQE twice in flight, once until its
--   entry is written and once until its CONSUME is applied, and the Delete
--   completes only once that count is zero;
--   a failed SQE read is read again, the consumed head waits at its slot, and
--   CONSUME moves over the slots taken so far, in slot order.
--
-- Left out, to keep the run within five minutes:
--   the late buffer holds one completion and the front buffer one (8 and 2 in
--   the RTL), so that two commands fill them;
--   one failed read in each life of the SQ, on a plain command only, and a read
--   again that never fails, so the third failure and its Data Transfer Error
--   completion with CID FFFFh are not reached;
--   a second SQ, asynchronous events and controller reset, which the queue
--   protocol model has;
--   timing: a CONSUME reaches the queue context in the step that forms it,
--   any number of steps after the take, which stands for its wait in tnv_cmd,
--   and tnv_cmd's check of a REWIND a cycle late only delays the SQ;
--   the Delete's kill search and its parked place: it may complete in any
--   step once the count is zero;
--   fetches of more than one SQE other than a pair fetch, and the doorbell and
--   MSI-X simplifications of the queue protocol model.

const
  SQ_SIZE: 4;
  CQ_SIZE: 4;
  NUM_CID: 3;
  MAX_READS: 2;
  WRITE_DEPTH: 2;
  LATE_DEPTH: 1;
  FRONT_DEPTH: 1;

type
  slot_t: 0 .. SQ_SIZE - 1;
  cq_slot_t: 0 .. CQ_SIZE - 1;
  cid_t: 0 .. NUM_CID - 1;
  credit_t: 0 .. CQ_SIZE - 1;
  flight_t: 0 .. 2 * (NUM_CID + SQ_SIZE);
  tally_t: 0 .. 16;
  read_index_t: 0 .. MAX_READS - 1;
  read_count_t: 0 .. MAX_READS;
  beat_t: 0 .. 1;
  fetch_count_t: 1 .. 2;
  write_index_t: 0 .. WRITE_DEPTH - 1;
  write_count_t: 0 .. WRITE_DEPTH;
  late_index_t: 0 .. LATE_DEPTH - 1;
  late_count_t: 0 .. LATE_DEPTH;
  front_index_t: 0 .. FRONT_DEPTH - 1;
  front_count_t: 0 .. FRONT_DEPTH;
  consume_t: 0 .. SQ_SIZE;

  fuse_t: enum { FuseNone, FuseFirst, FuseSecond };

  sqe_t: record
    cid: cid_t;
    fuse: fuse_t;
  end;

  -- Controller state of one command identifier
  cmd_t: enum { CmdIdle, CmdExec, CmdMoved, CmdLate };

  sq_ctx_t: record
    valid: boolean;
    deleting: boolean;
    tail: slot_t;
    fetch_head: slot_t;
    cons_head: slot_t;
    inflight: flight_t;
  end;

  cq_ctx_t: record
    tail: cq_slot_t;
    head: cq_slot_t;
    phase: boolean;
    credit: credit_t;
  end;

  -- A fetch, or a read again of one slot, which holds no reservation of its own
  read_t: record
    slot: slot_t;
    count: fetch_count_t;
    again: boolean;
    next: beat_t;
    done: array [beat_t] of boolean;
    bad: array [beat_t] of boolean;
    data: array [beat_t] of sqe_t;
  end;

  held_t: record
    valid: boolean;
    slot: slot_t;
    cid: cid_t;
  end;

  rewind_t: record
    valid: boolean;
    noticed: boolean;
    slot: slot_t;
  end;

  -- A completion waiting for the CONSUME over its slot
  late_t: record
    cid: cid_t;
    slot: slot_t;
    forced: boolean;
  end;

  write_kind_t: enum { WriteData, WriteEntry };

  write_t: record
    kind: write_kind_t;
    cid: cid_t;
    slot: cq_slot_t;
    phase: boolean;
    sqhd: slot_t;
    moved: boolean;
  end;

  cqe_t: record
    phase: boolean;
    cid: cid_t;
    sqhd: slot_t;
    moved: boolean;
  end;

var
  -- Host memory and driver
  sq_mem: array [slot_t] of sqe_t;
  cq_mem: array [cq_slot_t] of cqe_t;
  host_sq_valid: boolean;
  host_tail: slot_t;
  host_head: slot_t;
  host_cq_head: cq_slot_t;
  host_phase: boolean;
  host_deleting: boolean;
  fail_left: boolean;
  seen_bounce: boolean;
  seen_partner: boolean;

  -- Ghost state for the checks
  outstanding: array [cid_t] of boolean;
  accepted: array [cid_t] of boolean;
  data_seen: array [cid_t] of boolean;
  unread_slot: array [slot_t] of boolean;
  unconsumed_cqe: array [cq_slot_t] of boolean;

  -- tnv_qctx
  sq_ctx: sq_ctx_t;
  cq_ctx: cq_ctx_t;

  -- tnv_arb
  parked: boolean;
  marked: boolean;

  -- Reads in issue order
  reads: array [read_index_t] of read_t;
  read_count: read_count_t;

  -- tnv_cmd
  cmd: array [cid_t] of cmd_t;
  held: held_t;
  rewind: rewind_t;
  orphan: boolean;
  lone_second_ok: boolean;
  taken: array [slot_t] of boolean;
  reread: array [slot_t] of boolean;
  late: array [late_index_t] of late_t;
  late_count: late_count_t;
  front: array [front_index_t] of late_t;
  front_count: front_count_t;

  -- Host write channel
  writes: array [write_index_t] of write_t;
  write_count: write_count_t;

-- Helpers

function next_slot(s: slot_t): slot_t;
begin
  return (s + 1) % SQ_SIZE;
end;

function slot_plus(s: slot_t; n: consume_t): slot_t;
begin
  return (s + n) % SQ_SIZE;
end;

function sq_distance(first: slot_t; last: slot_t): consume_t;
begin
  return (last + SQ_SIZE - first) % SQ_SIZE;
end;

function next_cq_slot(s: cq_slot_t): cq_slot_t;
begin
  return (s + 1) % CQ_SIZE;
end;

function cq_posted(): credit_t;
begin
  return (cq_ctx.tail + CQ_SIZE - cq_ctx.head) % CQ_SIZE;
end;

function pair_need(): credit_t;
begin
  if marked then
    return 2;
  else
    return 1;
  endif;
end;

-- A later fetch opens an entry of its own; a read again does not
function any_fetch(): boolean;
begin
  for i: read_index_t do
    if i < read_count & !reads[i].again then
      return true;
    endif;
  endfor;
  return false;
end;

function later_fetch(): boolean;
begin
  for i: read_index_t do
    if i >= 1 & i < read_count & !reads[i].again then
      return true;
    endif;
  endfor;
  return false;
end;

-- The CONSUME over this slot has gone to the queue context
function consumed(s: slot_t): boolean;
begin
  return sq_distance(sq_ctx.cons_head, s) >= sq_distance(sq_ctx.cons_head, sq_ctx.fetch_head);
end;

-- Nothing but this slot's own take holds up the CONSUME over it
function front_ok(s: slot_t): boolean;
begin
  for n: consume_t do
    if n < sq_distance(sq_ctx.cons_head, s) & !taken[slot_plus(sq_ctx.cons_head, n)] then
      return false;
    endif;
  endfor;
  return true;
end;

function places(s: slot_t): tally_t;
begin
  if front_ok(s) then
    return (LATE_DEPTH - late_count) + (FRONT_DEPTH - front_count);
  else
    return LATE_DEPTH - late_count;
  endif;
end;

procedure ring_sq();
begin
  assert sq_ctx.valid & !sq_ctx.deleting "doorbell to an SQ the host thinks is live";
  sq_ctx.tail := host_tail;
end;

procedure push_write(kind: write_kind_t; c: cid_t; s: cq_slot_t; p: boolean; h: slot_t;
                     m: boolean);
begin
  assert write_count < WRITE_DEPTH "write channel overflow";
  writes[write_count].kind := kind;
  writes[write_count].cid := c;
  writes[write_count].slot := s;
  writes[write_count].phase := p;
  writes[write_count].sqhd := h;
  writes[write_count].moved := m;
  write_count := write_count + 1;
end;

procedure pop_write();
begin
  for i: write_index_t do
    if i + 1 < write_count then
      writes[i] := writes[i + 1];
    endif;
  endfor;
  write_count := write_count - 1;
  undefine writes[write_count];
end;

procedure pop_read();
begin
  for i: read_index_t do
    if i + 1 < read_count then
      reads[i] := reads[i + 1];
    endif;
  endfor;
  read_count := read_count - 1;
  undefine reads[read_count];
end;

procedure push_read(s: slot_t; n: fetch_count_t; a: boolean);
begin
  reads[read_count].slot := s;
  reads[read_count].count := n;
  reads[read_count].again := a;
  reads[read_count].next := 0;
  for b: beat_t do
    reads[read_count].done[b] := false;
    reads[read_count].bad[b] := false;
    undefine reads[read_count].data[b];
  endfor;
  read_count := read_count + 1;
end;

procedure clear_held();
begin
  held.valid := false;
  undefine held.slot;
  undefine held.cid;
end;

-- tnv_cmd takes one SQE for the back end
procedure accept(c: cid_t; s: slot_t);
begin
  assert cmd[c] = CmdIdle "SQE for a command identifier already in flight";
  assert outstanding[c] "SQE of a command the host did not submit";
  accepted[c] := true;
  taken[s] := true;
  cmd[c] := CmdExec;
end;

-- tnv_cmd completes a deleting SQ's command itself: late buffer first, then the
-- front buffer where the caller found that allowed
procedure complete_late(c: cid_t; s: slot_t; to_front: boolean);
begin
  assert cmd[c] = CmdIdle "SQE for a command identifier already in flight";
  assert outstanding[c] "SQE of a command the host did not submit";
  accepted[c] := true;
  taken[s] := true;
  cmd[c] := CmdLate;
  if late_count < LATE_DEPTH then
    late[late_count].cid := c;
    late[late_count].slot := s;
    late[late_count].forced := false;
    late_count := late_count + 1;
  else
    assert to_front & front_count < FRONT_DEPTH "deleting SQ's completion without a place";
    front[front_count].cid := c;
    front[front_count].slot := s;
    front[front_count].forced := false;
    front_count := front_count + 1;
  endif;
end;

procedure clear_sq_ghost();
begin
  for s: slot_t do
    unread_slot[s] := false;
    taken[s] := false;
    reread[s] := false;
    undefine sq_mem[s];
  endfor;
end;

procedure post(c: cid_t; m: boolean);
begin
  assert next_cq_slot(cq_ctx.tail) != cq_ctx.head "entry posted into a full CQ";
  assert sq_ctx.valid "POST for an SQ that is gone";
  push_write(WriteEntry, c, cq_ctx.tail, cq_ctx.phase, sq_ctx.cons_head, m);
  cq_ctx.tail := next_cq_slot(cq_ctx.tail);
  if cq_ctx.tail = 0 then
    cq_ctx.phase := !cq_ctx.phase;
  endif;
  sq_ctx.inflight := sq_ctx.inflight - 1;
  cmd[c] := CmdIdle;
end;

procedure pop_late();
begin
  for i: late_index_t do
    if i + 1 < late_count then
      late[i] := late[i + 1];
    endif;
  endfor;
  late_count := late_count - 1;
  undefine late[late_count];
end;

procedure pop_front();
begin
  for i: front_index_t do
    if i + 1 < front_count then
      front[i] := front[i + 1];
    endif;
  endfor;
  front_count := front_count - 1;
  undefine front[front_count];
end;

procedure init_all();
begin
  seen_bounce := false;
  seen_partner := false;
  host_deleting := false;
  host_cq_head := 0;
  host_phase := true;
  host_sq_valid := true;
  host_tail := 0;
  host_head := 0;
  fail_left := true;
  sq_ctx.valid := true;
  sq_ctx.deleting := false;
  sq_ctx.tail := 0;
  sq_ctx.fetch_head := 0;
  sq_ctx.cons_head := 0;
  sq_ctx.inflight := 0;
  parked := false;
  marked := false;
  clear_held();
  rewind.valid := false;
  rewind.noticed := false;
  undefine rewind.slot;
  orphan := false;
  lone_second_ok := false;
  clear_sq_ghost();
  for c: cid_t do
    outstanding[c] := false;
    accepted[c] := false;
    data_seen[c] := false;
    cmd[c] := CmdIdle;
  endfor;
  cq_ctx.tail := 0;
  cq_ctx.head := 0;
  cq_ctx.phase := true;
  cq_ctx.credit := CQ_SIZE - 1;
  for s: cq_slot_t do
    cq_mem[s].phase := false;
    undefine cq_mem[s].cid;
    undefine cq_mem[s].sqhd;
    undefine cq_mem[s].moved;
    unconsumed_cqe[s] := false;
  endfor;
  read_count := 0;
  for i: read_index_t do
    undefine reads[i];
  endfor;
  late_count := 0;
  for i: late_index_t do
    undefine late[i];
  endfor;
  front_count := 0;
  for i: front_index_t do
    undefine front[i];
  endfor;
  write_count := 0;
  for i: write_index_t do
    undefine writes[i];
  endfor;
end;

startstate "empty queue"
  init_all();
end;

-- ---------------------------------------------------------------------------
-- Host driver
-- ---------------------------------------------------------------------------

ruleset c: cid_t do
  rule "host writes an SQE"
    host_sq_valid & !host_deleting & !outstanding[c] & next_slot(host_tail) != host_head
  ==>
  begin
    assert !unread_slot[host_tail] "host reuses a slot whose SQE is not yet read";
    sq_mem[host_tail].cid := c;
    sq_mem[host_tail].fuse := FuseNone;
    unread_slot[host_tail] := true;
    outstanding[c] := true;
    host_tail := next_slot(host_tail);
    ring_sq();
  end;
endruleset;

rule "host writes a fused pair"
  host_sq_valid & !host_deleting & !outstanding[0] & !outstanding[1] &
  slot_plus(host_tail, 2) != host_head & next_slot(host_tail) != host_head
==>
var t: slot_t;
begin
  t := host_tail;
  assert !unread_slot[t] & !unread_slot[next_slot(t)]
    "host reuses a slot whose SQE is not yet read";
  sq_mem[t].cid := 0;
  sq_mem[t].fuse := FuseFirst;
  sq_mem[next_slot(t)].cid := 1;
  sq_mem[next_slot(t)].fuse := FuseSecond;
  unread_slot[t] := true;
  unread_slot[next_slot(t)] := true;
  outstanding[0] := true;
  outstanding[1] := true;
  host_tail := slot_plus(t, 2);
  ring_sq();
end;

rule "host consumes a completion entry"
  cq_mem[host_cq_head].phase = host_phase
==>
var e: cqe_t;
begin
  e := cq_mem[host_cq_head];
  assert outstanding[e.cid] "completion for a command that is not outstanding";
  if e.moved then
    assert data_seen[e.cid] "completion entry overtook its data";
  endif;
  outstanding[e.cid] := false;
  accepted[e.cid] := false;
  data_seen[e.cid] := false;
  if host_sq_valid then
    host_head := e.sqhd;
  endif;
  unconsumed_cqe[host_cq_head] := false;
  undefine cq_mem[host_cq_head].cid;
  undefine cq_mem[host_cq_head].sqhd;
  undefine cq_mem[host_cq_head].moved;
  host_cq_head := next_cq_slot(host_cq_head);
  if host_cq_head = 0 then
    host_phase := !host_phase;
  endif;
  assert cq_posted() >= 1 "CQ head doorbell past the tail";
  cq_ctx.head := host_cq_head;
  cq_ctx.credit := cq_ctx.credit + 1;
  if parked & sq_ctx.valid & cq_ctx.credit >= pair_need() then
    parked := false;
  endif;
end;

rule "host deletes the SQ"
  host_sq_valid & !host_deleting
==>
begin
  host_deleting := true;
  sq_ctx.deleting := true;
end;

-- Once every entry is consumed, the queues are created again from empty
rule "host creates the queues again"
  !host_sq_valid & write_count = 0 &
  forall c: cid_t do !outstanding[c] endforall &
  forall s: cq_slot_t do !unconsumed_cqe[s] endforall
==>
begin
  init_all();
end;

-- ---------------------------------------------------------------------------
-- tnv_arb
-- ---------------------------------------------------------------------------

rule "arbiter issues FETCH"
  sq_ctx.valid & !sq_ctx.deleting & sq_ctx.tail != sq_ctx.fetch_head & !parked &
  !(rewind.valid & rewind.noticed) & read_count < MAX_READS
==>
var count: fetch_count_t;
begin
  if cq_ctx.credit < pair_need() then
    parked := true;
  else
    if marked then
      assert sq_distance(sq_ctx.fetch_head, sq_ctx.tail) >= 2
        "marked SQ without its pair below the tail";
      count := 2;
    else
      count := 1;
    endif;
    push_read(sq_ctx.fetch_head, count, false);
    sq_ctx.fetch_head := slot_plus(sq_ctx.fetch_head, count);
    sq_ctx.inflight := sq_ctx.inflight + 2 * count;
    cq_ctx.credit := cq_ctx.credit - count;
    marked := false;
  endif;
end;

ruleset s: slot_t do
  rule "arbiter issues a read again"
    reread[s] & read_count < MAX_READS
  ==>
  begin
    reread[s] := false;
    push_read(s, 1, true);
  end;
endruleset;

-- The notice is taken only while no FETCH of the SQ is on its way, which a
-- FETCH that is one step here always is
rule "arbiter takes the REWIND notice"
  rewind.valid & !rewind.noticed
==>
begin
  rewind.noticed := true;
end;

-- ---------------------------------------------------------------------------
-- Host memory
-- ---------------------------------------------------------------------------

ruleset i: read_index_t; b: beat_t do
  rule "host memory returns an SQE"
    i < read_count & b < reads[i].count & !reads[i].done[b]
  ==>
  var s: slot_t;
  begin
    s := slot_plus(reads[i].slot, b);
    assert unread_slot[s] "read of a slot the host may have reused";
    reads[i].done[b] := true;
    reads[i].data[b] := sq_mem[s];
  end;

  rule "host memory fails a read"
    i < read_count & b < reads[i].count & !reads[i].done[b] & !reads[i].again & fail_left &
    sq_mem[slot_plus(reads[i].slot, b)].fuse = FuseNone
  ==>
  begin
    reads[i].done[b] := true;
    reads[i].bad[b] := true;
    fail_left := false;
  end;
endruleset;

-- ---------------------------------------------------------------------------
-- tnv_cmd last stage
-- ---------------------------------------------------------------------------

function read_ready(): boolean;
begin
  return read_count > 0 & reads[0].done[0] & (reads[0].count = 1 | reads[0].done[1]) &
    !rewind.valid;
end;

-- A live SQ: the whole read in one step
rule "tnv_cmd takes the oldest read"
  read_ready() & !sq_ctx.deleting
==>
var e: sqe_t;
var s: slot_t;
begin
  for b: beat_t do
    if b < reads[0].count then
      e := reads[0].data[b];
      s := slot_plus(reads[0].slot, b);
      if reads[0].bad[b] then
        reread[s] := true;
      elsif reads[0].again then
        accept(e.cid, s);
      elsif held.valid then
        assert e.fuse = FuseSecond "held fused first not followed by its partner";
        accept(held.cid, held.slot);
        accept(e.cid, s);
        clear_held();
      elsif e.fuse = FuseSecond then
        assert lone_second_ok "fused second without its first";
        lone_second_ok := false;
        accept(e.cid, s);
      elsif e.fuse = FuseFirst & b + 1 = reads[0].count then
        held.valid := true;
        held.slot := s;
        held.cid := e.cid;
        if !later_fetch() then
          rewind.valid := true;
          rewind.noticed := false;
          rewind.slot := s;
        endif;
      elsif e.fuse = FuseFirst then
        held.valid := true;
        held.slot := s;
        held.cid := e.cid;
      else
        accept(e.cid, s);
      endif;
    endif;
  endfor;
  pop_read();
end;

-- A deleting SQ: one SQE a step, each completed here as aborted. A held
-- partner is read back first and waits for a place, and the SQE that read it
-- back follows in the next step. Any other SQE that finds no place is sent
-- back to be read again, without using a try.
function deleting_step_ok(): boolean;
var s: slot_t;
begin
  s := slot_plus(reads[0].slot, reads[0].next);
  if !reads[0].bad[reads[0].next] & held.valid & !orphan & !reads[0].again then
    return places(s) >= 1;
  else
    return true;
  endif;
end;

rule "tnv_cmd takes an SQE of a deleting SQ"
  read_ready() & sq_ctx.deleting & deleting_step_ok()
==>
var e: sqe_t;
var s: slot_t;
var b: beat_t;
var step: boolean;
begin
  b := reads[0].next;
  e := reads[0].data[b];
  s := slot_plus(reads[0].slot, b);
  step := true;
  if reads[0].bad[b] then
    reread[s] := true;
  elsif held.valid & !orphan & !reads[0].again then
    complete_late(held.cid, held.slot, front_ok(s));
    clear_held();
    step := false;
    seen_partner := true;
  elsif places(s) >= 1 then
    complete_late(e.cid, s, front_ok(s));
  else
    reread[s] := true;
    seen_bounce := true;
  endif;
  if step then
    if b + 1 < reads[0].count then
      reads[0].next := b + 1;
    else
      pop_read();
    endif;
  endif;
end;

-- CONSUME moves the consumed head over the slots taken so far, in slot order
rule "CONSUME goes to the queue context"
  sq_ctx.cons_head != sq_ctx.fetch_head & taken[sq_ctx.cons_head]
==>
var h: slot_t;
begin
  assert sq_ctx.valid "CONSUME for an SQ that is gone";
  h := sq_ctx.cons_head;
  while h != sq_ctx.fetch_head & taken[h] do
    taken[h] := false;
    unread_slot[h] := false;
    undefine sq_mem[h];
    h := next_slot(h);
    sq_ctx.inflight := sq_ctx.inflight - 1;
  endwhile;
  sq_ctx.cons_head := h;
end;

rule "queue context applies REWIND"
  rewind.valid & rewind.noticed
==>
begin
  rewind.valid := false;
  rewind.noticed := false;
  if sq_ctx.fetch_head = next_slot(rewind.slot) then
    assert held.valid & held.slot = rewind.slot "REWIND takes back a paired fused first";
    sq_ctx.fetch_head := rewind.slot;
    sq_ctx.inflight := sq_ctx.inflight - 2;
    cq_ctx.credit := cq_ctx.credit + 1;
    clear_held();
    marked := !sq_ctx.deleting;
    if parked & cq_ctx.credit >= pair_need() then
      parked := false;
    endif;
  elsif held.valid & !any_fetch() then
    -- Left alone: Missing Fused Command, and on a deleting SQ through the late
    -- buffer only
    if sq_ctx.deleting then
      orphan := true;
    else
      accept(held.cid, held.slot);
      clear_held();
    endif;
  endif;
  undefine rewind.slot;
end;

rule "orphan Compare takes the late buffer"
  orphan & late_count < LATE_DEPTH
==>
begin
  complete_late(held.cid, held.slot, false);
  clear_held();
  orphan := false;
end;

-- The late buffer is full and a completion waits: the oldest one leaves
-- without waiting for its CONSUME
rule "late buffer lets its oldest completion go"
  orphan & late_count = LATE_DEPTH & !late[0].forced
==>
begin
  late[0].forced := true;
end;

-- ---------------------------------------------------------------------------
-- Execution and completion
-- ---------------------------------------------------------------------------

ruleset c: cid_t do
  rule "mover writes the command data"
    cmd[c] = CmdExec & write_count < WRITE_DEPTH
  ==>
  begin
    push_write(WriteData, c, 0, false, 0, false);
    cmd[c] := CmdMoved;
  end;

  rule "tnv_cpl posts a moved command"
    cmd[c] = CmdMoved & write_count < WRITE_DEPTH
  ==>
  begin
    post(c, true);
  end;
endruleset;

rule "late buffer releases its oldest completion"
  late_count > 0 & (late[0].forced | consumed(late[0].slot)) & write_count < WRITE_DEPTH
==>
begin
  post(late[0].cid, false);
  pop_late();
end;

rule "front buffer releases its oldest completion"
  front_count > 0 & consumed(front[0].slot) & write_count < WRITE_DEPTH &
  !(late_count > 0 & (late[0].forced | consumed(late[0].slot)))
==>
begin
  post(front[0].cid, false);
  pop_front();
end;

rule "host write lands"
  write_count > 0
==>
var w: write_t;
begin
  w := writes[0];
  switch w.kind
  case WriteData:
    assert outstanding[w.cid] "data for a command that is not outstanding";
    data_seen[w.cid] := true;
  case WriteEntry:
    assert !unconsumed_cqe[w.slot] "entry written over one the host has not consumed";
    cq_mem[w.slot].phase := w.phase;
    cq_mem[w.slot].cid := w.cid;
    cq_mem[w.slot].sqhd := w.sqhd;
    cq_mem[w.slot].moved := w.moved;
    unconsumed_cqe[w.slot] := true;
  endswitch;
  pop_write();
end;

-- The Delete completes once every command of the SQ has its entry written and
-- every slot fetched is consumed
rule "Delete I/O SQ completes"
  sq_ctx.valid & sq_ctx.deleting & sq_ctx.inflight = 0
==>
begin
  assert read_count = 0 "deleted SQ still has a read";
  assert !held.valid "deleted SQ still has a held fused first";
  assert !rewind.valid "deleted SQ still has a REWIND out";
  assert !orphan "deleted SQ still has an orphan Compare";
  assert late_count = 0 & front_count = 0 "deleted SQ still has a late completion";
  for s: slot_t do
    assert !taken[s] "CONSUME still due for a deleted SQ";
    assert !reread[s] "deleted SQ still has a slot to read again";
  endfor;
  for c: cid_t do
    assert cmd[c] = CmdIdle "SQ deleted before a command it fetched completed";
    if outstanding[c] & !accepted[c] then
      outstanding[c] := false;
      data_seen[c] := false;
    endif;
  endfor;
  sq_ctx.valid := false;
  sq_ctx.deleting := false;
  parked := false;
  marked := false;
  lone_second_ok := false;
  host_sq_valid := false;
  host_deleting := false;
end;

-- ---------------------------------------------------------------------------
-- Invariants
-- ---------------------------------------------------------------------------

-- Fetched SQEs, each holding a reservation until its POST or REWIND
function fetched(): tally_t;
var n: tally_t;
begin
  n := 0;
  for i: read_index_t do
    if i < read_count then
      n := n + reads[i].count - reads[i].next;
    endif;
  endfor;
  for s: slot_t do
    if reread[s] then
      n := n + 1;
    endif;
  endfor;
  if held.valid then
    n := n + 1;
  endif;
  for c: cid_t do
    if cmd[c] != CmdIdle then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

invariant "CQ credit accounting"
  cq_ctx.credit + cq_posted() + fetched() = CQ_SIZE - 1;

invariant "SQ in-flight count"
  !sq_ctx.valid |
  sq_ctx.inflight = fetched() + sq_distance(sq_ctx.cons_head, sq_ctx.fetch_head);

invariant "late completions wait for their CONSUME"
  forall i: late_index_t do i < late_count -> cmd[late[i].cid] = CmdLate endforall;

-- The RTL completes such a Compare through the late buffer, and pushes out the
-- oldest completion there when it is full. The model shows the case unreachable.
invariant "no Compare is left alone by its REWIND"
  !orphan;

liveness "every command can complete"
  forall c: cid_t do !outstanding[c] endforall;

cover "a deleting SQ's SQE sent back to be read again" seen_bounce;
cover "front buffer used" front_count > 0;
cover "partner read back on a deleting SQ" seen_partner;
