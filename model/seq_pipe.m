-- Record sequencer of sd_dma, clock by clock.
--
-- One rule is one clock.  Its parameters are the inputs of that clock: a
-- ticket, a miss, a DMA outcome (with or without an LLR allocation), a write
-- response and a software read of the record ring.  The state holds the
-- sequencer registers and tables, the select stage, the two stages of the
-- record table read, the record buffer and the AXI writes in flight.
--
-- Sequence numbers, allocation ends and record ring pointers matter only
-- relative to each other, so every clock ends by moving them to a fixed
-- origin (procedure relative), and states that differ only by such a shift
-- are stored once.

const
  NC: 2;                -- carriers
  QD: 2;                -- ticket queue depth
  SEQM: 4;              -- sequence numbers modulo SEQM
  PEND: 3;              -- tickets of all carriers without a record issued
  RSIZE: 2;             -- record ring slots
  OUTS: 2;              -- AXI write limit, reached from 3 ring slots
  ALLOCM: 4;            -- allocation ends modulo ALLOCM
  STALL: true;          -- no select while a record is in the table read or buffer

type
  car_t: 0..NC-1;
  cin_t: 0..NC;         -- NC means no input
  seq_t: 0..SEQM-1;
  slot_t: 0..QD-1;
  qcnt_t: 0..QD;
  pend_t: 0..PEND;
  ring_t: 0..RSIZE-1;
  out_t: 0..OUTS;
  alloc_t: 0..ALLOCM-1;

  sst_t: enum { S_FREE, S_OPEN, S_DONE };

  slot_r: record
    st: sst_t;
    alloc: boolean;             -- burst took LLR ring space
    alloc_end: alloc_t;         -- ring offset after its allocation
    noalloc: boolean;           -- a later burst allocated first (ghost)
  end;

  stage_r: record
    v: boolean;
    c: car_t;
    s: seq_t;
    run: boolean;
    alloc: boolean;
    alloc_end: alloc_t;
    expect_next: alloc_t;       -- RING_NEXT from the ghost (ghost)
  end;

var
  head: array [car_t] of seq_t;
  qn: array [car_t] of qcnt_t;
  run: array [car_t] of pend_t;
  slot: array [car_t] of array [slot_t] of slot_r;
  last_next: array [car_t] of alloc_t;
  rr: car_t;
  p1: stage_r;
  p2: stage_r;
  buf: stage_r;
  outs: out_t;
  rec_issue: ring_t;
  rec_wr: ring_t;
  rec_rd: ring_t;
  -- plan and ghosts
  next_seq: array [car_t] of seq_t;
  pend: pend_t;
  alloc_cnt: array [car_t] of alloc_t;
  g_next: array [car_t] of alloc_t;
  expect: array [car_t] of seq_t;

function busy(c: car_t): boolean;
begin
  return qn[c] = QD | run[c] > 0;
end;

function head_ready(c: car_t): boolean;
begin
  return (qn[c] > 0 & slot[c][head[c] % QD].st = S_DONE) | (qn[c] = 0 & run[c] > 0);
end;

function in_queue(c: car_t; s: seq_t): boolean;
begin
  return (s + SEQM - head[c]) % SEQM < qn[c];
end;

procedure clear_stage(var x: stage_r);
begin
  undefine x;
  x.v := false;
end;

procedure shift_stage(var x: stage_r; c: car_t; da: alloc_t; ds: seq_t);
begin
  if x.v then
    if x.c = c then
      x.s := (x.s + SEQM - ds) % SEQM;
      x.expect_next := (x.expect_next + ALLOCM - da) % ALLOCM;
      if !isundefined(x.alloc_end) then
        x.alloc_end := (x.alloc_end + ALLOCM - da) % ALLOCM;
      endif;
    endif;
  endif;
end;

-- Each carrier's allocation ends move so that its last RING_NEXT is 0, and
-- its sequence numbers by a multiple of QD so that the head is below QD,
-- which keeps every slot index.  The ring pointers move so that the software
-- read pointer is 0.  Every check compares values of one kind and carrier.
procedure relative();
var
  da: alloc_t;
  ds: seq_t;
  dr: ring_t;
begin
  for c: car_t do
    da := last_next[c];
    ds := head[c] - head[c] % QD;
    alloc_cnt[c] := (alloc_cnt[c] + ALLOCM - da) % ALLOCM;
    g_next[c] := (g_next[c] + ALLOCM - da) % ALLOCM;
    last_next[c] := 0;
    for i: slot_t do
      if !isundefined(slot[c][i].alloc_end) then
        slot[c][i].alloc_end := (slot[c][i].alloc_end + ALLOCM - da) % ALLOCM;
      endif;
    endfor;
    head[c] := (head[c] + SEQM - ds) % SEQM;
    next_seq[c] := (next_seq[c] + SEQM - ds) % SEQM;
    expect[c] := (expect[c] + SEQM - ds) % SEQM;
    shift_stage(p1, c, da, ds);
    shift_stage(p2, c, da, ds);
    shift_stage(buf, c, da, ds);
  endfor;
  dr := rec_rd;
  rec_rd := 0;
  rec_wr := (rec_wr + RSIZE - dr) % RSIZE;
  rec_issue := (rec_issue + RSIZE - dr) % RSIZE;
end;

ruleset tc: cin_t; tdrop: boolean; mc: cin_t; mslot: slot_t; dc: cin_t; dslot: slot_t; dalloc: boolean;
        bresp: boolean; swrd: boolean do
  rule "clock"
    (tc = NC | pend < PEND) & (tc != NC | !tdrop)
    & (mc = NC | slot[mc][mslot].st = S_OPEN)
    & (dc = NC | (slot[dc][dslot].st = S_OPEN & (!dalloc | !slot[dc][dslot].noalloc)))
    & (dc != NC | !dalloc)
    & !(mc != NC & dc != NC & mc = dc & mslot = dslot)
    & (!bresp | outs > 0)
    & (!swrd | rec_rd != rec_wr)
  ==>
  var
    sel: cin_t;
    cc: car_t;
    nhead: array [car_t] of seq_t;
    nqn: array [car_t] of qcnt_t;
    nrun: array [car_t] of pend_t;
    nslot: array [car_t] of array [slot_t] of slot_r;
    ring_full: boolean;
    value: alloc_t;
    sl: slot_t;
    to_run: boolean;
    take: boolean;
  begin
    nhead := head;
    nqn := qn;
    nrun := run;
    nslot := slot;

    -- AXI: record issue from the buffer and write responses
    take := buf.v & outs < OUTS;
    if bresp then
      rec_wr := (rec_wr + 1) % RSIZE;
      outs := outs - 1;
    endif;
    if take then
      outs := outs + 1;
      clear_stage(buf);
    endif;
    if swrd then
      rec_rd := (rec_rd + 1) % RSIZE;
    endif;

    -- ASSEMBLY: RING_NEXT from the table read or the carrier's last value
    if p2.v then
      if p2.run | !p2.alloc then
        value := last_next[p2.c];
      else
        value := p2.alloc_end;
      endif;
      if value != p2.expect_next then
        error "RING_NEXT differs from the allocations up to the record";
      endif;
      last_next[p2.c] := value;
      if buf.v then
        error "record buffer overrun";
      endif;
      buf := p2;
    endif;
    p2 := p1;

    -- SELECT: round robin over carriers with a ready head, ring not full
    ring_full := (rec_issue + 1) % RSIZE = rec_rd;
    sel := NC;
    if !ring_full & (!STALL | (!p1.v & !p2.v & !buf.v)) then
      for k: car_t do
        cc := (rr + k) % NC;
        if sel = NC & head_ready(cc) then
          sel := cc;
        endif;
      endfor;
    endif;
    if sel = NC then
      clear_stage(p1);
    else
      cc := sel;
      if head[cc] != expect[cc] then
        error "record out of sequence order";
      endif;
      expect[cc] := (head[cc] + 1) % SEQM;
      p1.v := true;
      p1.c := cc;
      p1.s := head[cc];
      p1.run := qn[cc] = 0;
      sl := head[cc] % QD;
      if qn[cc] > 0 then
        p1.alloc := slot[cc][sl].alloc;
        if slot[cc][sl].alloc then
          p1.alloc_end := slot[cc][sl].alloc_end;
          g_next[cc] := slot[cc][sl].alloc_end;
        else
          undefine p1.alloc_end;
        endif;
        undefine nslot[cc][sl];
        nslot[cc][sl].st := S_FREE;
        nqn[cc] := nqn[cc] - 1;
      else
        undefine p1.alloc;
        undefine p1.alloc_end;
        nrun[cc] := nrun[cc] - 1;
      endif;
      p1.expect_next := g_next[cc];
      nhead[cc] := (head[cc] + 1) % SEQM;
      rec_issue := (rec_issue + 1) % RSIZE;
      pend := pend - 1;
      rr := (cc + 1) % NC;
    endif;

    -- OUTCOMES: a miss and a DMA outcome may arrive in one clock
    if mc != NC then
      nslot[mc][mslot].st := S_DONE;
    endif;
    if dc != NC then
      sl := dslot;
      nslot[dc][sl].st := S_DONE;
      if dalloc then
        -- headers arrive in sequence order, so older open bursts can no
        -- longer allocate
        alloc_cnt[dc] := (alloc_cnt[dc] + 1) % ALLOCM;
        nslot[dc][sl].alloc := true;
        nslot[dc][sl].alloc_end := alloc_cnt[dc];
        for i: slot_t do
          if nslot[dc][i].st = S_OPEN & (i + QD - head[dc] % QD) % QD < (sl + QD - head[dc] % QD) % QD then
            nslot[dc][i].noalloc := true;
          endif;
        endfor;
      endif;
    endif;

    -- TICKET: busy is a function of the registers of this clock
    if tc != NC then
      cc := tc;
      if next_seq[cc] != (head[cc] + qn[cc] + run[cc]) % SEQM then
        error "ticket out of sequence";
      endif;
      to_run := busy(cc);
      if to_run then
        nrun[cc] := nrun[cc] + 1;
      else
        sl := (head[cc] + qn[cc]) % QD;
        if nslot[cc][sl].st != S_FREE then
          error "ticket slot in use";
        endif;
        if tdrop then
          nslot[cc][sl].st := S_DONE;
        else
          nslot[cc][sl].st := S_OPEN;
        endif;
        nslot[cc][sl].alloc := false;
        undefine nslot[cc][sl].alloc_end;
        nslot[cc][sl].noalloc := false;
        nqn[cc] := nqn[cc] + 1;
      endif;
      next_seq[cc] := (next_seq[cc] + 1) % SEQM;
      pend := pend + 1;
    endif;

    head := nhead;
    qn := nqn;
    run := nrun;
    slot := nslot;
    relative();
  end;
endruleset;

startstate
begin
  for c: car_t do
    head[c] := 0;
    qn[c] := 0;
    run[c] := 0;
    for i: slot_t do
      undefine slot[c][i];
      slot[c][i].st := S_FREE;
    endfor;
    last_next[c] := 0;
    next_seq[c] := 0;
    alloc_cnt[c] := 0;
    g_next[c] := 0;
    expect[c] := 0;
  endfor;
  rr := 0;
  clear_stage(p1);
  clear_stage(p2);
  clear_stage(buf);
  outs := 0;
  rec_issue := 0;
  rec_wr := 0;
  rec_rd := 0;
  pend := 0;
end;

invariant "every ticket without a record issued is queued or in a run"
  pend = qn[0] + run[0] + qn[1] + run[1];

invariant "free slots are exactly those outside the queue"
  forall c: car_t do forall i: slot_t do
    (slot[c][i].st = S_FREE) = ((i + QD - head[c] % QD) % QD >= qn[c])
  endforall endforall;

invariant "record writes outstanding within the usable ring slots"
  outs <= RSIZE - 1;
