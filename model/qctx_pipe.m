-- Queue context pipeline of tnv_qctx, cycle by cycle, against one operation at a time
--
-- Every cycle takes any one operation or none. The operation is applied at once to a
-- sequential copy of the contexts, and its expected result travels down the pipeline
-- and is compared with what the pipeline computes from its RAMs and forwards. Once the
-- pipeline drains, the RAMs must hold the sequential contexts.
--
-- This run has one SQ and one CQ of two entries each and up to three operations in
-- the pipeline, which meets every distance between two operations on a queue and
-- every order of the write stage and the last-written registers. It finishes in about
-- four minutes on eight cores. Left out, to stay within five minutes:
--   a second CQ, so the CQ read address never changes under a CreateSq ahead of the
--   operation (the unit testbench covers CreateSq followed by a doorbell, FETCH and
--   RESERVE at distances 1 to 4 onto a CQ other than the stale one);
--   queues of three or more entries, fetch limits below the queue size, CONSUME of
--   more than one entry, and the 8-entry block limit of FETCH, whose room is computed
--   from the forwarded fetch head like the wrap room;
--   function numbers, base addresses, priority class, vector and interrupt enable,
--   which only the create operations write (the doorbell function check is pure
--   compute);
--   the old fields of an invalid context, which the RTL keeps and no result shows, so
--   the model writes an invalid context as zeros;
--   the report register after the write stage, and the reset sweep, since the model
--   starts from swept RAMs.
-- Requesters are assumed correct where the RTL asserts it: POST only with a
-- reservation and a command in flight, CONSUME only over fetched entries, REWIND only
-- while some fetched entry is neither consumed nor completed. CLEAR does not keep the
-- CQ's count of attached SQs, so it is offered only for an SQ together with its own CQ
-- when no other SQ uses that CQ, as a controller reset that clears every queue
-- leaves it.

const
  NUM_SQ: 1;
  NUM_CQ: 1;
  MAX_M1: 3;
  SQ_M1: 1;
  CQ_M1: 1;
  BIG_LIMIT: 8;
  FETCH_LIMIT_ONE: false;
  MAX_IN_FLIGHT: 3;

type
  sq_id: 0 .. NUM_SQ - 1;
  cq_id: 0 .. NUM_CQ - 1;
  ptr: 0 .. MAX_M1;
  count_t: 0 .. MAX_M1 + 1;
  flight_t: 0 .. MAX_M1 + 1;
  attach_t: 0 .. NUM_SQ;
  limit_t: 1 .. BIG_LIMIT;

  op_kind: enum { SqDb, CqDb, Fetch, Consume, Rewind, Post, Reserve,
                  CreateSq, CreateCq, DeleteSq, DeleteCq, ClearPair };
  err_kind: enum { ENone, EInvalidDoorbell, EInvalidValue, ENoQueue, EInUse,
                   ECqFull, ENoEffect };

  sq_ctx: record
    valid: boolean;
    deleting: boolean;
    size_m1: ptr;
    tail: ptr;
    fetch_head: ptr;
    cons_head: ptr;
    avail: ptr;
    cq: cq_id;
    inflight: flight_t;
  end;

  cq_ctx: record
    valid: boolean;
    size_m1: ptr;
    tail: ptr;
    head: ptr;
    phase: boolean;
    credit: ptr;
    attached: attach_t;
  end;

  op_t: record
    kind: op_kind;
    sq: sq_id;
    cq: cq_id;
    value: ptr;
    pair: boolean;
    limit: limit_t;
    size_m1: ptr;
  end;

  res_t: record
    err: err_kind;
    count: count_t;
    slot: ptr;
    wrap_split: boolean;
    phase: boolean;
    sqhd: ptr;
    sq_avail: ptr;
    cq_credit: ptr;
    cq: cq_id;
  end;

  -- Stage 1 holds the SQ RAM read data
  stage1_t: record
    valid: boolean;
    op: op_t;
    sq_rd: sq_ctx;
    expect: res_t;
  end;

  -- Stage 2 holds the SQ word from stage 1 and the CQ RAM read data
  stage2_t: record
    valid: boolean;
    op: op_t;
    sq: sq_ctx;
    cq_num: cq_id;
    limit_cap: limit_t;
    cq_rd: cq_ctx;
    expect: res_t;
  end;

  -- Stage 3 writes; its result is checked as it is computed
  stage3_t: record
    valid: boolean;
    sq_num: sq_id;
    cq_num: cq_id;
    sq_write: boolean;
    cq_write: boolean;
    sq: sq_ctx;
    cq: cq_ctx;
  end;

var
  ram_sq: array [sq_id] of sq_ctx;
  ram_cq: array [cq_id] of cq_ctx;
  ref_sq: array [sq_id] of sq_ctx;
  ref_cq: array [cq_id] of cq_ctx;
  s1: stage1_t;
  s2: stage2_t;
  s3: stage3_t;
  lw_sq_valid: boolean;
  lw_sq_num: sq_id;
  lw_sq: sq_ctx;
  lw_cq_valid: boolean;
  lw_cq_num: cq_id;
  lw_cq: cq_ctx;

-- Ring arithmetic
function ring_diff(a: ptr; b: ptr; m1: ptr): ptr;
begin
  if a >= b then return a - b; else return a + m1 + 1 - b; endif;
end;

function ring_add(a: ptr; n: count_t; m1: ptr): ptr;
begin
  if a + n > m1 then return a + n - m1 - 1; else return a + n; endif;
end;

function min2(a: count_t; b: count_t): count_t;
begin
  if a < b then return a; else return b; endif;
end;

function cap(n: limit_t): count_t;
begin
  if n > MAX_M1 + 1 then return MAX_M1 + 1; else return n; endif;
end;

function cq_from_sq(k: op_kind): boolean;
begin
  return k = SqDb | k = Fetch | k = Consume | k = Rewind | k = Post | k = Reserve
       | k = DeleteSq;
end;

procedure clear_res(var r: res_t);
begin
  r.err := ENone; r.count := 0; r.slot := 0; r.wrap_split := false;
  r.phase := false; r.sqhd := 0; r.sq_avail := 0; r.cq_credit := 0; r.cq := 0;
end;

-- One operation on one SQ word and one CQ word, as the compute stage does it
procedure exec(op: op_t; limit_cap: limit_t; cq_num: cq_id; sq: sq_ctx; cq: cq_ctx;
               var sq_next: sq_ctx; var cq_next: cq_ctx;
               var sq_write: boolean; var cq_write: boolean; var r: res_t);
var
  need: count_t;
  room: count_t;
  take: count_t;
  n: count_t;
  seen: boolean;
  named: boolean;
begin
  sq_next := sq; cq_next := cq; sq_write := false; cq_write := false;
  clear_res(r);
  switch op.kind
  case SqDb:
    if !sq.valid | sq.deleting then
      r.err := EInvalidDoorbell;
    elsif op.value > sq.size_m1
        | ring_diff(op.value, sq.cons_head, sq.size_m1)
          < ring_diff(sq.tail, sq.cons_head, sq.size_m1) then
      r.err := EInvalidValue;
    else
      sq_next.avail := sq.avail + ring_diff(op.value, sq.tail, sq.size_m1);
      sq_next.tail := op.value;
      sq_write := true;
    endif;
  case CqDb:
    if !cq.valid then
      r.err := EInvalidDoorbell;
    elsif op.value > cq.size_m1
        | ring_diff(op.value, cq.head, cq.size_m1) > ring_diff(cq.tail, cq.head, cq.size_m1) then
      r.err := EInvalidValue;
    else
      cq_next.credit := cq.credit + ring_diff(op.value, cq.head, cq.size_m1);
      cq_next.head := op.value;
      cq_write := true;
    endif;
  case Fetch:
    if op.pair then need := 2; else need := 1; endif;
    room := sq.size_m1 + 1 - sq.fetch_head;
    if !sq.valid | !cq.valid then
      r.err := ENoQueue;
    elsif sq.deleting | sq.avail < need then
      r.err := ENoEffect;
    elsif cq.credit < need then
      r.err := ECqFull;
    else
      take := min2(min2(sq.avail, cq.credit), min2(limit_cap, room));
      if take < need then n := need; else n := take; endif;
      r.count := n;
      r.slot := sq.fetch_head;
      r.wrap_split := op.pair & room = 1;
      sq_next.fetch_head := ring_add(sq.fetch_head, n, sq.size_m1);
      sq_next.avail := sq.avail - n;
      sq_next.inflight := sq.inflight + n;
      cq_next.credit := cq.credit - n;
      sq_write := true; cq_write := true;
    endif;
  case Consume:
    if !sq.valid then
      r.err := ENoQueue;
    else
      sq_next.cons_head := ring_add(sq.cons_head, op.value, sq.size_m1);
      r.sqhd := sq_next.cons_head;
      sq_write := true;
    endif;
  case Rewind:
    if !sq.valid | !cq.valid then
      r.err := ENoQueue;
    elsif op.value > sq.size_m1 | sq.fetch_head != ring_add(op.value, 1, sq.size_m1) then
      r.err := ENoEffect;
    else
      sq_next.fetch_head := op.value;
      sq_next.avail := sq.avail + 1;
      sq_next.inflight := sq.inflight - 1;
      cq_next.credit := cq.credit + 1;
      sq_write := true; cq_write := true;
    endif;
  case Post:
    if !sq.valid | !cq.valid then
      r.err := ENoQueue;
    else
      r.slot := cq.tail;
      r.phase := cq.phase;
      r.sqhd := sq.cons_head;
      sq_next.inflight := sq.inflight - 1;
      r.count := sq_next.inflight;
      cq_next.tail := ring_add(cq.tail, 1, cq.size_m1);
      if cq.tail = cq.size_m1 then cq_next.phase := !cq.phase; endif;
      sq_write := true; cq_write := true;
    endif;
  case Reserve:
    if !sq.valid | !cq.valid then
      r.err := ENoQueue;
    elsif cq.credit = 0 then
      r.err := ECqFull;
    else
      cq_next.credit := cq.credit - 1;
      cq_write := true;
    endif;
  case CreateSq:
    if sq.valid then
      r.err := EInUse;
    elsif !cq.valid then
      r.err := ENoQueue;
    else
      sq_next.valid := true; sq_next.deleting := false; sq_next.size_m1 := op.size_m1;
      sq_next.tail := 0; sq_next.fetch_head := 0; sq_next.cons_head := 0;
      sq_next.avail := 0; sq_next.cq := op.cq; sq_next.inflight := 0;
      cq_next.attached := cq.attached + 1;
      sq_write := true; cq_write := true;
    endif;
  case CreateCq:
    if cq.valid then
      r.err := EInUse;
    else
      cq_next.valid := true; cq_next.size_m1 := op.size_m1; cq_next.tail := 0;
      cq_next.head := 0; cq_next.phase := true; cq_next.credit := op.size_m1;
      cq_next.attached := 0;
      cq_write := true;
    endif;
  case DeleteSq:
    if !sq.valid then
      r.err := ENoQueue;
    elsif sq.inflight != 0 then
      r.err := EInUse;
      r.count := sq.inflight;
      sq_next.deleting := true;
      sq_write := true;
    else
      sq_next.valid := false; sq_next.deleting := false;
      sq_write := true;
      if cq.valid then
        cq_next.attached := cq.attached - 1;
        cq_write := true;
      endif;
    endif;
  case DeleteCq:
    if !cq.valid then
      r.err := ENoQueue;
    elsif cq.attached != 0 then
      r.err := EInUse;
    else
      cq_next.valid := false;
      cq_write := true;
    endif;
  case ClearPair:
    sq_next.valid := false; sq_next.deleting := false; cq_next.valid := false;
    sq_write := true; cq_write := true;
  endswitch;

  -- State fields of the result
  if op.kind = SqDb then seen := sq.valid & !sq.deleting; else seen := sq.valid; endif;
  if cq_from_sq(op.kind) then named := seen; else named := true; endif;
  if named then r.cq := cq_num; endif;
  if op.kind != CqDb & op.kind != CreateCq & op.kind != DeleteCq & sq_next.valid
     & (op.kind != SqDb | seen) then
    r.sq_avail := sq_next.avail;
  endif;
  if named & cq_next.valid then r.cq_credit := cq_next.credit; endif;
end;

procedure clear_sq(var s: sq_ctx);
begin
  s.valid := false; s.deleting := false; s.size_m1 := 0; s.tail := 0;
  s.fetch_head := 0; s.cons_head := 0; s.avail := 0; s.cq := 0; s.inflight := 0;
end;

procedure clear_cq(var c: cq_ctx);
begin
  c.valid := false; c.size_m1 := 0; c.tail := 0; c.head := 0; c.phase := false;
  c.credit := 0; c.attached := 0;
end;

procedure check_res(got: res_t; want: res_t);
begin
  if got.err != want.err then error "err differs"; endif;
  if got.count != want.count then error "count differs"; endif;
  if got.slot != want.slot then error "slot differs"; endif;
  if got.wrap_split != want.wrap_split then error "wrap_split differs"; endif;
  if got.phase != want.phase then error "phase differs"; endif;
  if got.sqhd != want.sqhd then error "sqhd differs"; endif;
  if got.sq_avail != want.sq_avail then error "sq_avail differs"; endif;
  if got.cq_credit != want.cq_credit then error "cq_credit differs"; endif;
  if got.cq != want.cq then error "cq differs"; endif;
end;

-- One clock: stages from the back to the front, reads before the write
procedure cycle(accept: boolean; op: op_t);
var
  n1: stage1_t;
  n2: stage2_t;
  n3: stage3_t;
  sq2: sq_ctx;
  cq2: cq_ctx;
  sq1: sq_ctx;
  cq_addr: cq_id;
  ref_cq_num: cq_id;
  ref_sq_next: sq_ctx;
  ref_cq_next: cq_ctx;
  ref_sq_write: boolean;
  ref_cq_write: boolean;
  want: res_t;
  got: res_t;
begin
  undefine n1; undefine n2; undefine n3;
  n1.valid := false; n2.valid := false; n3.valid := false;

  -- Stage 2: forward from the write stage and the last words, compute
  if s2.valid then
    sq2 := s2.sq;
    if s3.valid & s3.sq_write & s3.sq_num = s2.op.sq then sq2 := s3.sq; endif;
    cq2 := s2.cq_rd;
    if s3.valid & s3.cq_write & s3.cq_num = s2.cq_num then cq2 := s3.cq;
    elsif lw_cq_valid & lw_cq_num = s2.cq_num then cq2 := lw_cq;
    endif;
    n3.valid := true;
    n3.sq_num := s2.op.sq;
    n3.cq_num := s2.cq_num;
    exec(s2.op, s2.limit_cap, s2.cq_num, sq2, cq2, n3.sq, n3.cq, n3.sq_write, n3.cq_write,
         got);
    if !n3.sq.valid then clear_sq(n3.sq); endif;
    if !n3.cq.valid then clear_cq(n3.cq); endif;
    check_res(got, s2.expect);
  endif;

  -- Stage 1: forward into the SQ word, pick the CQ, read it
  if s1.valid then
    sq1 := s1.sq_rd;
    if s3.valid & s3.sq_write & s3.sq_num = s1.op.sq then sq1 := s3.sq;
    elsif lw_sq_valid & lw_sq_num = s1.op.sq then sq1 := lw_sq;
    endif;
    if !cq_from_sq(s1.op.kind) then
      cq_addr := s1.op.cq;
    elsif s2.valid & s2.op.kind = CreateSq & s2.op.sq = s1.op.sq & !sq2.valid & cq2.valid then
      cq_addr := s2.op.cq;
    else
      cq_addr := sq1.cq;
    endif;
    n2.valid := true;
    n2.op := s1.op;
    n2.sq := sq1;
    n2.cq_num := cq_addr;
    n2.limit_cap := cap(s1.op.limit);
    n2.cq_rd := ram_cq[cq_addr];
    n2.expect := s1.expect;
  endif;

  -- Stage 0: read the SQ, and apply the operation to the sequential copy
  if accept then
    n1.valid := true;
    n1.op := op;
    n1.sq_rd := ram_sq[op.sq];
    if cq_from_sq(op.kind) then ref_cq_num := ref_sq[op.sq].cq; else ref_cq_num := op.cq; endif;
    exec(op, cap(op.limit), ref_cq_num, ref_sq[op.sq], ref_cq[ref_cq_num], ref_sq_next,
         ref_cq_next, ref_sq_write, ref_cq_write, want);
    if ref_sq_write then
      ref_sq[op.sq] := ref_sq_next;
      if !ref_sq_next.valid then clear_sq(ref_sq[op.sq]); endif;
    endif;
    if ref_cq_write then
      ref_cq[ref_cq_num] := ref_cq_next;
      if !ref_cq_next.valid then clear_cq(ref_cq[ref_cq_num]); endif;
    endif;
    n1.expect := want;
  endif;

  -- Stage 3: write, keep the last words
  if s3.valid then
    if s3.sq_write then
      ram_sq[s3.sq_num] := s3.sq;
      lw_sq_valid := true; lw_sq_num := s3.sq_num; lw_sq := s3.sq;
    endif;
    if s3.cq_write then
      ram_cq[s3.cq_num] := s3.cq;
      lw_cq_valid := true; lw_cq_num := s3.cq_num; lw_cq := s3.cq;
    endif;
  endif;

  s1 := n1; s2 := n2; s3 := n3;
end;

function idle_op(): op_t;
var o: op_t;
begin
  o.kind := ClearPair; o.sq := 0; o.cq := 0; o.value := 0; o.pair := false; o.limit := 1;
  o.size_m1 := 0;
  return o;
end;

startstate
begin
  for q: sq_id do clear_sq(ram_sq[q]); clear_sq(ref_sq[q]); endfor;
  for c: cq_id do clear_cq(ram_cq[c]); clear_cq(ref_cq[c]); endfor;
  undefine s1; undefine s2; undefine s3;
  s1.valid := false; s2.valid := false; s3.valid := false;
  lw_sq_valid := false; lw_cq_valid := false;
  undefine lw_sq_num; undefine lw_sq; undefine lw_cq_num; undefine lw_cq;
end;

function room_for_one(): boolean;
var n: 0 .. 2;
begin
  n := 0;
  if s1.valid then n := n + 1; endif;
  if s2.valid then n := n + 1; endif;
  return n < MAX_IN_FLIGHT;
end;

-- Operations offered each cycle, or none
rule "bubble"
  true
==>
begin
  cycle(false, idle_op());
end;

ruleset q: sq_id; v: ptr do
  rule "sq doorbell"
    room_for_one() & (true)
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := SqDb; o.sq := q; o.value := v;
    cycle(true, o);
  end;

  rule "rewind"
    room_for_one() & (ref_sq[q].valid & ref_sq[q].fetch_head != ref_sq[q].cons_head & ref_sq[q].inflight != 0
    & (ring_add(v, 1, ref_sq[q].size_m1) = ref_sq[q].fetch_head | v = ref_sq[q].fetch_head))
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := Rewind; o.sq := q; o.value := v;
    cycle(true, o);
  end;

  rule "consume"
    room_for_one() & (ref_sq[q].valid & v = 1
    & v <= ring_diff(ref_sq[q].fetch_head, ref_sq[q].cons_head, ref_sq[q].size_m1))
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := Consume; o.sq := q; o.value := v;
    cycle(true, o);
  end;
endruleset;

ruleset c: cq_id; v: ptr do
  rule "cq doorbell"
    room_for_one() & (true)
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := CqDb; o.cq := c; o.value := v;
    cycle(true, o);
  end;
endruleset;

ruleset q: sq_id; p: boolean; l: limit_t do
  rule "fetch"
    room_for_one() & (l = BIG_LIMIT | (l = 1 & FETCH_LIMIT_ONE))
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := Fetch; o.sq := q; o.pair := p; o.limit := l;
    cycle(true, o);
  end;
endruleset;

ruleset q: sq_id do
  rule "post"
    room_for_one() & (ref_sq[q].valid & ref_cq[ref_sq[q].cq].valid & ref_sq[q].inflight != 0
    & ref_cq[ref_sq[q].cq].credit
      + ring_diff(ref_cq[ref_sq[q].cq].tail, ref_cq[ref_sq[q].cq].head,
                  ref_cq[ref_sq[q].cq].size_m1)
      < ref_cq[ref_sq[q].cq].size_m1)
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := Post; o.sq := q;
    cycle(true, o);
  end;

  rule "reserve"
    room_for_one() & (true)
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := Reserve; o.sq := q;
    cycle(true, o);
  end;

  rule "delete sq"
    room_for_one() & (true)
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := DeleteSq; o.sq := q;
    cycle(true, o);
  end;
endruleset;

ruleset q: sq_id; c: cq_id; s: ptr do
  rule "create sq"
    room_for_one() & (s = SQ_M1)
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := CreateSq; o.sq := q; o.cq := c; o.size_m1 := s;
    cycle(true, o);
  end;

  rule "clear"
    room_for_one() & (s = 0 & (!ref_sq[q].valid | ref_sq[q].cq = c)
    & forall other: sq_id do other = q | !ref_sq[other].valid | ref_sq[other].cq != c endforall)
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := ClearPair; o.sq := q; o.cq := c;
    cycle(true, o);
  end;
endruleset;

ruleset c: cq_id; s: ptr do
  rule "create cq"
    room_for_one() & (s = CQ_M1)
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := CreateCq; o.cq := c; o.size_m1 := s;
    cycle(true, o);
  end;

  rule "delete cq"
    room_for_one() & (s = 0)
  ==>
  var o: op_t;
  begin
    o := idle_op(); o.kind := DeleteCq; o.cq := c;
    cycle(true, o);
  end;
endruleset;

-- Once drained, the RAMs hold the sequential contexts
invariant "drained RAMs match"
  (s1.valid | s2.valid | s3.valid)
  | (forall q: sq_id do
       ram_sq[q].valid = ref_sq[q].valid
       & (ram_sq[q].valid ->
          ram_sq[q].deleting = ref_sq[q].deleting & ram_sq[q].tail = ref_sq[q].tail
          & ram_sq[q].fetch_head = ref_sq[q].fetch_head
          & ram_sq[q].cons_head = ref_sq[q].cons_head & ram_sq[q].avail = ref_sq[q].avail
          & ram_sq[q].cq = ref_sq[q].cq & ram_sq[q].inflight = ref_sq[q].inflight)
     endforall
     & forall c: cq_id do
       ram_cq[c].valid = ref_cq[c].valid
       & (ram_cq[c].valid ->
          ram_cq[c].tail = ref_cq[c].tail & ram_cq[c].head = ref_cq[c].head
          & ram_cq[c].phase = ref_cq[c].phase & ram_cq[c].credit = ref_cq[c].credit
          & ram_cq[c].attached = ref_cq[c].attached)
     endforall);

invariant "credit within size"
  forall c: cq_id do
    ref_cq[c].valid -> ref_cq[c].credit + ring_diff(ref_cq[c].tail, ref_cq[c].head,
                                                   ref_cq[c].size_m1) <= ref_cq[c].size_m1
  endforall;
