-- Queue protocol between one host driver and the controller, message by message
--
-- Two SQs share one CQ of three entries, and both carry fused pairs. SQ 0 also
-- carries asynchronous event requests, standing in for the admin SQ, so that an
-- event's RESERVE meets fetch reservations on one CQ. SQ 1 also carries plain
-- commands and can be deleted and created again. Context operations are atomic here, since the
-- pipeline that makes them so has a model of its own.
--
-- Left out, to keep the run within five minutes:
--   queues of more than three entries, so the 8-entry block limit never applies;
--   fetches of more than one SQE other than a pair fetch, so every fused first ends
--   its fetch and takes the REWIND path or waits for a later fetch;
--   plain commands on SQ 0, more than two command identifiers per SQ, more than
--   two fetch reads in flight and more than two writes on the host write channel;
--   a separate step for doorbells: the host rings the SQ tail doorbell with every
--   write and the CQ head doorbell with every entry it consumes;
--   the MSI-X message as a write of its own: it follows its entry on the same
--   write ID, so both land in one step;
--   command contents other than the fused bits and the event flag, and every
--   status (an aborted, failed or missing-fused command completes like any other);
--   the admin commands that create and delete queues, which appear as single host
--   steps, and the admin CQ on which their completions would go;
--   refetch after a read error, and function-level reset, which runs the same drain
--   as the controller reset modelled here;
--   a CQ of two entries, where a pair never gets two reservations (tnv_cmd then
--   completes both commands with Missing Fused Command, as the CQ_SIZE = 2 branch
--   below does, but that size is not run).

const
  NUM_SQ: 2;
  SQ_SIZE: 3;
  CQ_SIZE: 3;
  NUM_CID: 2;
  MAX_READS: 2;
  WRITE_DEPTH: 2;
  EVENT_SQ: 0;
  DELETE_SQ: 1;

type
  sq_id: 0 .. NUM_SQ - 1;
  holder_t: 0 .. NUM_SQ;
  slot_t: 0 .. SQ_SIZE - 1;
  cq_slot_t: 0 .. CQ_SIZE - 1;
  cid_t: 0 .. NUM_CID - 1;
  credit_t: 0 .. CQ_SIZE - 1;
  flight_t: 0 .. NUM_CID + SQ_SIZE;
  tally_t: 0 .. 16;
  read_index_t: 0 .. MAX_READS - 1;
  read_count_t: 0 .. MAX_READS;
  beat_t: 0 .. 1;
  fetch_count_t: 1 .. 2;
  write_index_t: 0 .. WRITE_DEPTH - 1;
  write_count_t: 0 .. WRITE_DEPTH;
  consume_t: 0 .. SQ_SIZE;

  fuse_t: enum { FuseNone, FuseFirst, FuseSecond };

  sqe_t: record
    cid: cid_t;
    fuse: fuse_t;
    event: boolean;
  end;

  -- Controller state of one command identifier
  cmd_t: enum { CmdIdle, CmdExec, CmdMoved, CmdEventWait, CmdEventHeld };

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

  read_t: record
    sq: sq_id;
    slot: slot_t;
    count: fetch_count_t;
    done: array [beat_t] of boolean;
    data: array [beat_t] of sqe_t;
  end;

  -- A fused first held by tnv_cmd at the end of a fetch
  held_t: record
    valid: boolean;
    slot: slot_t;
    cid: cid_t;
  end;

  -- A REWIND on its way to tnv_qctx
  rewind_t: record
    valid: boolean;
    slot: slot_t;
  end;

  write_kind_t: enum { WriteData, WriteEntry };

  write_t: record
    kind: write_kind_t;
    sq: sq_id;
    cid: cid_t;
    slot: cq_slot_t;
    phase: boolean;
    sqhd: slot_t;
  end;

  cqe_t: record
    phase: boolean;
    sq: sq_id;
    cid: cid_t;
    sqhd: slot_t;
  end;

var
  -- Host memory and driver
  sq_mem: array [sq_id] of array [slot_t] of sqe_t;
  cq_mem: array [cq_slot_t] of cqe_t;
  host_sq_valid: array [sq_id] of boolean;
  host_tail: array [sq_id] of slot_t;
  host_head: array [sq_id] of slot_t;
  host_cq_head: cq_slot_t;
  host_phase: boolean;
  host_deleting: boolean;
  host_event_out: boolean;
  resetting: boolean;

  -- Ghost state for the checks
  outstanding: array [sq_id] of array [cid_t] of boolean;
  accepted: array [sq_id] of array [cid_t] of boolean;
  data_seen: array [sq_id] of array [cid_t] of boolean;
  unread_slot: array [sq_id] of array [slot_t] of boolean;
  unconsumed_cqe: array [cq_slot_t] of boolean;
  is_event: array [sq_id] of array [cid_t] of boolean;
  reset_allowed: boolean;

  -- tnv_qctx
  sq_ctx: array [sq_id] of sq_ctx_t;
  cq_ctx: cq_ctx_t;

  -- tnv_arb
  parked: array [sq_id] of boolean;
  marked: array [sq_id] of boolean;
  holder: holder_t;

  -- Fetch reads in issue order
  reads: array [read_index_t] of read_t;
  read_count: read_count_t;

  -- tnv_cmd and tnv_cpl
  cmd: array [sq_id] of array [cid_t] of cmd_t;
  held: array [sq_id] of held_t;
  rewind: array [sq_id] of rewind_t;
  lone_second_ok: array [sq_id] of boolean;
  consume_due: array [sq_id] of consume_t;
  event_pending: boolean;

  -- Host write channel: data, entries and messages on one ordered ID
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

function pair_need(q: sq_id): credit_t;
begin
  if marked[q] then
    return 2;
  else
    return 1;
  endif;
end;

function later_read_of(q: sq_id; from: read_count_t): boolean;
begin
  for i: read_index_t do
    if i >= from & i < read_count & reads[i].sq = q then
      return true;
    endif;
  endfor;
  return false;
end;

function any_read_of(q: sq_id): boolean;
begin
  return later_read_of(q, 0);
end;

-- SQ tail doorbell, rung with every write
procedure ring_sq(q: sq_id);
begin
  assert sq_ctx[q].valid & !sq_ctx[q].deleting "doorbell to an SQ the host thinks is live";
  sq_ctx[q].tail := host_tail[q];
end;

-- Arbiter wake: only the parked SQs of the CQ whose credit now covers them
procedure wake_parked();
begin
  for q: sq_id do
    if parked[q] & sq_ctx[q].valid & cq_ctx.credit >= pair_need(q) then
      parked[q] := false;
    endif;
  endfor;
end;

procedure release_holder(q: sq_id);
begin
  if holder = q then
    holder := NUM_SQ;
  endif;
end;

procedure push_write(kind: write_kind_t; q: sq_id; c: cid_t; s: cq_slot_t; p: boolean;
                     h: slot_t);
begin
  assert write_count < WRITE_DEPTH "write channel overflow";
  writes[write_count].kind := kind;
  writes[write_count].sq := q;
  writes[write_count].cid := c;
  writes[write_count].slot := s;
  writes[write_count].phase := p;
  writes[write_count].sqhd := h;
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

-- tnv_cmd takes one command: it holds a tag and a CQ reservation from here on
procedure accept(q: sq_id; e: sqe_t);
begin
  assert cmd[q][e.cid] = CmdIdle "SQE for a command identifier already in flight";
  assert outstanding[q][e.cid] "SQE of a command the host did not submit";
  accepted[q][e.cid] := true;
  consume_due[q] := consume_due[q] + 1;
  if e.event then
    -- An event request gives back its reservation at decode, and leaves the
    -- SQ's in-flight count
    cmd[q][e.cid] := CmdEventWait;
    cq_ctx.credit := cq_ctx.credit + 1;
    sq_ctx[q].inflight := sq_ctx[q].inflight - 1;
    wake_parked();
  else
    cmd[q][e.cid] := CmdExec;
  endif;
end;

procedure clear_sq_ghost(q: sq_id);
begin
  for s: slot_t do
    unread_slot[q][s] := false;
    undefine sq_mem[q][s];
  endfor;
end;

procedure init_all();
begin
  resetting := false;
  host_deleting := false;
  host_event_out := false;
  host_cq_head := 0;
  host_phase := true;
  for q: sq_id do
    host_sq_valid[q] := true;
    host_tail[q] := 0;
    host_head[q] := 0;
    sq_ctx[q].valid := true;
    sq_ctx[q].deleting := false;
    sq_ctx[q].tail := 0;
    sq_ctx[q].fetch_head := 0;
    sq_ctx[q].cons_head := 0;
    sq_ctx[q].inflight := 0;
    parked[q] := false;
    marked[q] := false;
    held[q].valid := false;
    undefine held[q].slot;
    undefine held[q].cid;
    rewind[q].valid := false;
    undefine rewind[q].slot;
    lone_second_ok[q] := false;
    consume_due[q] := 0;
    clear_sq_ghost(q);
    for c: cid_t do
      outstanding[q][c] := false;
      accepted[q][c] := false;
      data_seen[q][c] := false;
      is_event[q][c] := false;
      cmd[q][c] := CmdIdle;
    endfor;
  endfor;
  cq_ctx.tail := 0;
  cq_ctx.head := 0;
  cq_ctx.phase := true;
  cq_ctx.credit := CQ_SIZE - 1;
  for s: cq_slot_t do
    cq_mem[s].phase := false;
    undefine cq_mem[s].sq;
    undefine cq_mem[s].cid;
    undefine cq_mem[s].sqhd;
    unconsumed_cqe[s] := false;
  endfor;
  holder := NUM_SQ;
  read_count := 0;
  for i: read_index_t do
    undefine reads[i];
  endfor;
  write_count := 0;
  for i: write_index_t do
    undefine writes[i];
  endfor;
  event_pending := false;
end;

-- Runs with a controller reset check the drain, and runs without one check that
-- every command can complete, since a reset would otherwise end every stuck command
ruleset with_reset: boolean do
  startstate "empty queues"
    reset_allowed := with_reset;
    init_all();
  end;
endruleset;

-- ---------------------------------------------------------------------------
-- Host driver
-- ---------------------------------------------------------------------------

-- One command, written at the host's tail
ruleset q: sq_id; c: cid_t do
  rule "host writes an SQE"
    q != EVENT_SQ &
    !resetting & host_sq_valid[q] & !(q = DELETE_SQ & host_deleting) &
    !outstanding[q][c] & next_slot(host_tail[q]) != host_head[q]
  ==>
  begin
    assert !unread_slot[q][host_tail[q]] "host reuses a slot whose SQE is not yet read";
    sq_mem[q][host_tail[q]].cid := c;
    sq_mem[q][host_tail[q]].fuse := FuseNone;
    sq_mem[q][host_tail[q]].event := false;
    unread_slot[q][host_tail[q]] := true;
    outstanding[q][c] := true;
    host_tail[q] := next_slot(host_tail[q]);
    ring_sq(q);
  end;
endruleset;

-- A fused Compare and Write in adjacent slots
ruleset q: sq_id do
  rule "host writes a fused pair"
    !resetting & host_sq_valid[q] & !(q = DELETE_SQ & host_deleting) &
    !outstanding[q][0] & !outstanding[q][1] &
    slot_plus(host_tail[q], 2) != host_head[q] & next_slot(host_tail[q]) != host_head[q]
  ==>
  var t: slot_t;
  begin
    t := host_tail[q];
    assert !unread_slot[q][t] & !unread_slot[q][next_slot(t)]
      "host reuses a slot whose SQE is not yet read";
    sq_mem[q][t].cid := 0;
    sq_mem[q][t].fuse := FuseFirst;
    sq_mem[q][t].event := false;
    sq_mem[q][next_slot(t)].cid := 1;
    sq_mem[q][next_slot(t)].fuse := FuseSecond;
    sq_mem[q][next_slot(t)].event := false;
    unread_slot[q][t] := true;
    unread_slot[q][next_slot(t)] := true;
    outstanding[q][0] := true;
    outstanding[q][1] := true;
    host_tail[q] := slot_plus(t, 2);
    ring_sq(q);
  end;
endruleset;

ruleset c: cid_t do
  rule "host writes an event request"
    c = 0 & !resetting & !host_event_out & !outstanding[EVENT_SQ][c] &
    next_slot(host_tail[EVENT_SQ]) != host_head[EVENT_SQ]
  ==>
  var t: slot_t;
  begin
    t := host_tail[EVENT_SQ];
    assert !unread_slot[EVENT_SQ][t] "host reuses a slot whose SQE is not yet read";
    sq_mem[EVENT_SQ][t].cid := c;
    sq_mem[EVENT_SQ][t].fuse := FuseNone;
    sq_mem[EVENT_SQ][t].event := true;
    unread_slot[EVENT_SQ][t] := true;
    outstanding[EVENT_SQ][c] := true;
    is_event[EVENT_SQ][c] := true;
    host_event_out := true;
    host_tail[EVENT_SQ] := next_slot(t);
    ring_sq(EVENT_SQ);
  end;
endruleset;

-- The host consumes entries by phase, and takes SQHD from each
rule "host consumes a completion entry"
  !resetting & cq_mem[host_cq_head].phase = host_phase
==>
var e: cqe_t;
begin
  e := cq_mem[host_cq_head];
  assert outstanding[e.sq][e.cid] "completion for a command that is not outstanding";
  if is_event[e.sq][e.cid] then
    host_event_out := false;
    is_event[e.sq][e.cid] := false;
  else
    assert data_seen[e.sq][e.cid] "completion entry overtook its data";
  endif;
  outstanding[e.sq][e.cid] := false;
  accepted[e.sq][e.cid] := false;
  data_seen[e.sq][e.cid] := false;
  if host_sq_valid[e.sq] then
    host_head[e.sq] := e.sqhd;
  endif;
  unconsumed_cqe[host_cq_head] := false;
  undefine cq_mem[host_cq_head].sq;
  undefine cq_mem[host_cq_head].cid;
  undefine cq_mem[host_cq_head].sqhd;
  host_cq_head := next_cq_slot(host_cq_head);
  if host_cq_head = 0 then
    host_phase := !host_phase;
  endif;

  -- CQ head doorbell: CQ_DOORBELL returns the credit and wakes parked SQs
  assert cq_posted() >= 1 "CQ head doorbell past the tail";
  cq_ctx.head := host_cq_head;
  cq_ctx.credit := cq_ctx.credit + 1;
  wake_parked();
end;

-- Delete I/O SQ: fetch stops and doorbells to the SQ become invalid
rule "host deletes SQ 1"
  !resetting & host_sq_valid[DELETE_SQ] & !host_deleting
==>
begin
  host_deleting := true;
  sq_ctx[DELETE_SQ].deleting := true;
end;

rule "host creates SQ 1 again"
  !resetting & !host_sq_valid[DELETE_SQ] &
  !outstanding[DELETE_SQ][0] & !outstanding[DELETE_SQ][1]
==>
begin
  host_sq_valid[DELETE_SQ] := true;
  host_tail[DELETE_SQ] := 0;
  host_head[DELETE_SQ] := 0;
  clear_sq_ghost(DELETE_SQ);
  sq_ctx[DELETE_SQ].valid := true;
  sq_ctx[DELETE_SQ].deleting := false;
  sq_ctx[DELETE_SQ].tail := 0;
  sq_ctx[DELETE_SQ].fetch_head := 0;
  sq_ctx[DELETE_SQ].cons_head := 0;
  sq_ctx[DELETE_SQ].inflight := 0;
end;

-- Controller reset: CC.EN cleared
rule "host clears CC.EN"
  !resetting & reset_allowed
==>
begin
  resetting := true;
end;

-- ---------------------------------------------------------------------------
-- tnv_arb and FETCH
-- ---------------------------------------------------------------------------

ruleset q: sq_id do
  rule "arbiter issues FETCH"
    !resetting & sq_ctx[q].valid & !sq_ctx[q].deleting &
    sq_ctx[q].tail != sq_ctx[q].fetch_head & !parked[q] &
    (holder = NUM_SQ | holder = q) & read_count < MAX_READS
  ==>
  var avail: consume_t;
  var count: fetch_count_t;
  var head: slot_t;
  begin
    avail := sq_distance(sq_ctx[q].fetch_head, sq_ctx[q].tail);
    head := sq_ctx[q].fetch_head;
    if cq_ctx.credit < pair_need(q) then
      -- QerrCqFull: park until this CQ's credit comes back
      parked[q] := true;
      if marked[q] & holder = NUM_SQ then
        holder := q;
      endif;
    else
      if marked[q] then
        assert avail >= 2 "marked SQ without its pair below the tail";
        count := 2;
      else
        -- The fetch limit is one SQE, so every fused first ends its fetch
        count := 1;
      endif;
      reads[read_count].sq := q;
      reads[read_count].slot := head;
      reads[read_count].count := count;
      for b: beat_t do
        reads[read_count].done[b] := false;
        undefine reads[read_count].data[b];
      endfor;
      read_count := read_count + 1;
      sq_ctx[q].fetch_head := slot_plus(head, count);
      sq_ctx[q].inflight := sq_ctx[q].inflight + count;
      cq_ctx.credit := cq_ctx.credit - count;
      marked[q] := false;
      release_holder(q);
    endif;
  end;
endruleset;

-- Host memory answers the reads in any order
ruleset i: read_index_t; b: beat_t do
  rule "host memory returns an SQE"
    i < read_count & b < reads[i].count & !reads[i].done[b]
  ==>
  var s: slot_t;
  begin
    s := slot_plus(reads[i].slot, b);
    reads[i].done[b] := true;
    if !resetting then
      assert unread_slot[reads[i].sq][s] "fetch read of a slot the host may have reused";
      reads[i].data[b] := sq_mem[reads[i].sq][s];
    endif;
  end;
endruleset;

-- The reorder buffer hands reads to tnv_cmd in issue order. tnv_cmd takes nothing
-- more of an SQ while its REWIND is out, since a later fetch may carry the partner.
rule "tnv_cmd takes the oldest fetch"
  read_count > 0 & reads[0].done[0] & (reads[0].count = 1 | reads[0].done[1]) &
  !rewind[reads[0].sq].valid
==>
var q: sq_id;
var e: sqe_t;
var first: sqe_t;
var s: slot_t;
begin
  q := reads[0].sq;
  if !resetting then
    for b: beat_t do
      if b < reads[0].count then
        e := reads[0].data[b];
        s := slot_plus(reads[0].slot, b);
        if held[q].valid then
          -- The partner of a held fused first, from a later fetch or from this one
          assert e.fuse = FuseSecond "held fused first not followed by its partner";
          first.cid := held[q].cid;
          first.fuse := FuseFirst;
          first.event := false;
          accept(q, first);
          accept(q, e);
          held[q].valid := false;
          undefine held[q].slot;
          undefine held[q].cid;
        elsif e.fuse = FuseSecond then
          assert lone_second_ok[q] "fused second without its first";
          lone_second_ok[q] := false;
          accept(q, e);
        elsif e.fuse = FuseFirst & b + 1 = reads[0].count then
          if CQ_SIZE = 2 then
            -- A pair can never hold two reservations: both complete with
            -- Missing Fused Command
            accept(q, e);
            lone_second_ok[q] := true;
          else
            held[q].valid := true;
            held[q].slot := s;
            held[q].cid := e.cid;
            -- REWIND only when no later fetch of the SQ is in flight
            if !later_read_of(q, 1) then
              rewind[q].valid := true;
              rewind[q].slot := s;
            endif;
          endif;
        elsif e.fuse = FuseFirst then
          held[q].valid := true;
          held[q].slot := s;
          held[q].cid := e.cid;
        else
          accept(q, e);
        endif;
      endif;
    endfor;
  endif;
  pop_read();
end;

-- CONSUME moves the SQHD over the SQEs tnv_cmd has taken
ruleset q: sq_id do
  rule "tnv_qctx applies CONSUME"
    consume_due[q] > 0
  ==>
  begin
    assert sq_ctx[q].valid "CONSUME for an SQ that is gone";
    assert consume_due[q] <= sq_distance(sq_ctx[q].cons_head, sq_ctx[q].fetch_head)
      "SQHD passes a slot whose SQE has not returned";
    for n: consume_t do
      if n < consume_due[q] then
        unread_slot[q][slot_plus(sq_ctx[q].cons_head, n)] := false;
        undefine sq_mem[q][slot_plus(sq_ctx[q].cons_head, n)];
      endif;
    endfor;
    sq_ctx[q].cons_head := slot_plus(sq_ctx[q].cons_head, consume_due[q]);
    consume_due[q] := 0;
  end;
endruleset;

-- REWIND races any FETCH of the same SQ that tnv_qctx takes first
ruleset q: sq_id do
  rule "tnv_qctx applies REWIND"
    rewind[q].valid
  ==>
  begin
    rewind[q].valid := false;
    if sq_ctx[q].fetch_head = next_slot(rewind[q].slot) then
      -- tnv_cmd kept the Compare until this result, so it is still held
      assert held[q].valid & held[q].slot = rewind[q].slot
        "REWIND takes back a fused first that was already paired";
      sq_ctx[q].fetch_head := rewind[q].slot;
      sq_ctx[q].inflight := sq_ctx[q].inflight - 1;
      cq_ctx.credit := cq_ctx.credit + 1;
      held[q].valid := false;
      undefine held[q].slot;
      undefine held[q].cid;
      if !resetting then
        marked[q] := true;
        if holder = NUM_SQ then
          holder := q;
        endif;
      endif;
      wake_parked();
    else
      -- No effect: the partner comes with the later fetch
      assert resetting | !held[q].valid | any_read_of(q)
        "held fused first waits for a fetch that does not exist";
    endif;
    undefine rewind[q].slot;
  end;
endruleset;

-- ---------------------------------------------------------------------------
-- Command execution and completion
-- ---------------------------------------------------------------------------

ruleset q: sq_id; c: cid_t do
  rule "mover writes the command data"
    !resetting & cmd[q][c] = CmdExec & write_count < WRITE_DEPTH
  ==>
  begin
    push_write(WriteData, q, c, 0, false, 0);
    cmd[q][c] := CmdMoved;
  end;

  -- POST, then the entry and its MSI-X message behind the data. The message goes
  -- right behind its entry on the same write ID, so both travel as one write here.
  rule "tnv_cpl posts the completion"
    !resetting & (cmd[q][c] = CmdMoved | cmd[q][c] = CmdEventHeld) &
    consume_due[q] = 0 & write_count < WRITE_DEPTH
  ==>
  begin
    assert next_cq_slot(cq_ctx.tail) != cq_ctx.head "entry posted into a full CQ";
    push_write(WriteEntry, q, c, cq_ctx.tail, cq_ctx.phase, sq_ctx[q].cons_head);
    cq_ctx.tail := next_cq_slot(cq_ctx.tail);
    if cq_ctx.tail = 0 then
      cq_ctx.phase := !cq_ctx.phase;
    endif;
    if cmd[q][c] = CmdMoved then
      sq_ctx[q].inflight := sq_ctx[q].inflight - 1;
    endif;
    cmd[q][c] := CmdIdle;
  end;

  -- Controller reset drops every command without a completion
  rule "reset drops a command"
    resetting & cmd[q][c] != CmdIdle
  ==>
  begin
    cmd[q][c] := CmdIdle;
  end;
endruleset;

rule "event raised"
  !resetting & !event_pending &
  exists c: cid_t do cmd[EVENT_SQ][c] = CmdEventWait endexists
==>
begin
  event_pending := true;
end;

-- RESERVE just before POST; a full CQ stalls only this completion
ruleset c: cid_t do
  rule "tnv_cpl reserves for an event"
    !resetting & cmd[EVENT_SQ][c] = CmdEventWait & event_pending & cq_ctx.credit > 0
  ==>
  begin
    cq_ctx.credit := cq_ctx.credit - 1;
    cmd[EVENT_SQ][c] := CmdEventHeld;
    event_pending := false;
  end;
endruleset;

-- Ordered host writes land in host memory
rule "host write lands"
  write_count > 0
==>
var w: write_t;
begin
  w := writes[0];
  switch w.kind
  case WriteData:
    assert outstanding[w.sq][w.cid] "data for a command that is not outstanding";
    data_seen[w.sq][w.cid] := true;
  case WriteEntry:
    assert !unconsumed_cqe[w.slot] "entry written over one the host has not consumed";
    cq_mem[w.slot].phase := w.phase;
    cq_mem[w.slot].sq := w.sq;
    cq_mem[w.slot].cid := w.cid;
    cq_mem[w.slot].sqhd := w.sqhd;
    unconsumed_cqe[w.slot] := true;
    -- The MSI-X message lands behind its entry
    assert cq_mem[w.slot].phase = w.phase "MSI-X message ahead of its entry";
  endswitch;
  pop_write();
end;

-- ---------------------------------------------------------------------------
-- SQ deletion and controller reset
-- ---------------------------------------------------------------------------

rule "Delete I/O SQ completes"
  !resetting & sq_ctx[DELETE_SQ].valid & sq_ctx[DELETE_SQ].deleting &
  sq_ctx[DELETE_SQ].inflight = 0
==>
begin
  assert !any_read_of(DELETE_SQ) "deleted SQ still has a fetch read";
  assert !held[DELETE_SQ].valid "deleted SQ still has a held fused first";
  assert consume_due[DELETE_SQ] = 0 "CONSUME still due for a deleted SQ";
  for c: cid_t do
    assert cmd[DELETE_SQ][c] = CmdIdle "SQ deleted before a command it fetched completed";
    -- Commands never fetched end with the SQ and get no entry
    if outstanding[DELETE_SQ][c] & !accepted[DELETE_SQ][c] then
      outstanding[DELETE_SQ][c] := false;
      data_seen[DELETE_SQ][c] := false;
    endif;
  endfor;
  sq_ctx[DELETE_SQ].valid := false;
  sq_ctx[DELETE_SQ].deleting := false;
  parked[DELETE_SQ] := false;
  marked[DELETE_SQ] := false;
  release_holder(DELETE_SQ);
  lone_second_ok[DELETE_SQ] := false;
  host_sq_valid[DELETE_SQ] := false;
  host_deleting := false;
end;

-- CSTS.RDY clears only after every read, command, operation and write has drained
rule "controller reset completes"
  resetting & read_count = 0 & write_count = 0 &
  consume_due[0] = 0 & consume_due[1] = 0 &
  !rewind[0].valid & !rewind[1].valid &
  cmd[0][0] = CmdIdle & cmd[0][1] = CmdIdle & cmd[1][0] = CmdIdle & cmd[1][1] = CmdIdle
==>
begin
  init_all();
end;

-- ---------------------------------------------------------------------------
-- Invariants
-- ---------------------------------------------------------------------------

function reservations(): tally_t;
var n: tally_t;
begin
  n := 0;
  for i: read_index_t do
    if i < read_count then
      n := n + reads[i].count;
    endif;
  endfor;
  for q: sq_id do
    if held[q].valid then
      n := n + 1;
    endif;
    for c: cid_t do
      if cmd[q][c] = CmdExec | cmd[q][c] = CmdMoved | cmd[q][c] = CmdEventHeld then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n;
end;

function fetched_of(q: sq_id): tally_t;
var n: tally_t;
begin
  n := 0;
  for i: read_index_t do
    if i < read_count & reads[i].sq = q then
      n := n + reads[i].count;
    endif;
  endfor;
  if held[q].valid then
    n := n + 1;
  endif;
  for c: cid_t do
    if cmd[q][c] = CmdExec | cmd[q][c] = CmdMoved then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Credit is the CQ size minus one, minus posted entries, minus reservations held by
-- fetched SQEs, held fused firsts, commands in flight and reserved events
invariant "CQ credit accounting"
  resetting | cq_ctx.credit + cq_posted() + reservations() = CQ_SIZE - 1;

invariant "SQ in-flight count"
  resetting | forall q: sq_id do sq_ctx[q].inflight = fetched_of(q) endforall;

invariant "only a marked SQ holds the CQ"
  forall q: sq_id do holder = q -> marked[q] endforall;

-- From every state the host can see all of its commands complete, and in runs with a
-- reset, a reset in progress can always finish
liveness "every command can complete and a reset can finish"
  reset_allowed & !resetting |
  !reset_allowed & forall q: sq_id do forall c: cid_t do !outstanding[q][c] endforall endforall;
