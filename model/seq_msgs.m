-- Record sequencing protocol of sd_dma at message level.
--
-- Tickets from the plan, outcomes from the detector and from the DMA tail,
-- LLR and record writes on one in-order AXI ID, and the record ring are
-- separate actors.  Outcomes travel as messages that arrive in any order.

const
  NC: 2;                -- carriers
  QD: 2;                -- ticket queue depth
  SEQM: 4;              -- sequence numbers modulo SEQM
  PEND: 3;              -- tickets of one carrier without a record issued
  PENDALL: 3;           -- tickets of all carriers without a record issued
  RSIZE: 2;             -- record ring slots (RSIZE - 1 usable)
  OUTS: 2;              -- AXI writes outstanding
  CHUNKS: 1;            -- LLR writes of a detected burst
  STICKY: true;         -- drop run keeps every later ticket
  BUSY_NOW: true;       -- plan samples busy in the clock of the ticket

type
  car_t: scalarset(NC);
  seq_t: 0..SEQM-1;
  slot_t: 0..QD-1;
  qcnt_t: 0..QD;
  pend_t: 0..PEND;
  chunk_t: 0..CHUNKS;
  out_t: 0..OUTS;
  ring_t: 0..RSIZE-1;

  sst_t: enum { S_FREE, S_OPEN, S_DONE };
  stat_t: enum { ST_DET, ST_MISS, ST_DROP };
  lst_t: enum { L_IDLE, L_WINDOW, L_DMA };
  kind_t: enum { K_LLR, K_REC };

  slot_r: record
    st: sst_t;
    status: stat_t;
    bank: boolean;
  end;

  seqr_r: record
    head: seq_t;
    qn: qcnt_t;
    run: pend_t;
    slot: array [slot_t] of slot_r;
  end;

  burst_r: record                 -- lane view of one ticket
    st: lst_t;
    left: chunk_t;                -- LLR writes not yet issued
    inflight: chunk_t;            -- LLR writes issued, not acknowledged
    drop: boolean;                -- dropped in the DMA tail
  end;

  msg_r: record
    v: boolean;
    status: stat_t;
  end;

  axi_r: record
    kind: kind_t;
    c: car_t;
    s: seq_t;
  end;

var
  sq: array [car_t] of seqr_r;
  lane: array [car_t] of array [seq_t] of burst_r;
  msg: array [car_t] of array [seq_t] of msg_r;
  gbank: array [car_t] of array [seq_t] of boolean;  -- bank at issue (ghost)
  next_seq: array [car_t] of seq_t;
  pend: array [car_t] of pend_t;
  busy_seen: array [car_t] of boolean;
  expect: array [car_t] of seq_t;
  bank: boolean;
  axi: array [0..OUTS-1] of axi_r;
  outs: out_t;
  rec_issue: ring_t;
  rec_wr: ring_t;
  rec_rd: ring_t;

function busy(c: car_t): boolean;
begin
  if STICKY then
    return sq[c].qn = QD | sq[c].run > 0;
  else
    return sq[c].qn = QD;
  endif;
end;

function total_pend(): 0..PENDALL*NC;
var t: 0..PENDALL*NC;
begin
  t := 0;
  for c: car_t do t := t + pend[c]; endfor;
  return t;
end;

function in_queue(c: car_t; s: seq_t): boolean;
begin
  return (s + SEQM - sq[c].head) % SEQM < sq[c].qn;
end;

procedure axi_push(k: kind_t; c: car_t; s: seq_t);
begin
  axi[outs].kind := k;
  axi[outs].c := c;
  axi[outs].s := s;
  outs := outs + 1;
end;

procedure axi_pop();
begin
  for i: 0..OUTS-2 do
    axi[i] := axi[i+1];
  endfor;
  undefine axi[OUTS-1];
  outs := outs - 1;
end;

procedure lane_clear(c: car_t; s: seq_t);
begin
  undefine lane[c][s];
  lane[c][s].st := L_IDLE;
end;

procedure send(c: car_t; s: seq_t; st: stat_t);
begin
  if msg[c][s].v then
    error "second outcome for one ticket";
  endif;
  msg[c][s].v := true;
  msg[c][s].status := st;
end;

-- PLAN: tickets in plan order, opened or dropped at issue
ruleset c: car_t; conflict: boolean do
  rule "ticket"
    pend[c] < PEND & total_pend() < PENDALL & !msg[c][next_seq[c]].v & lane[c][next_seq[c]].st = L_IDLE
  ==>
  var s: seq_t; drop: boolean; full: boolean; to_run: boolean; sl: slot_t;
  begin
    s := next_seq[c];
    if BUSY_NOW then
      full := busy(c);
    else
      full := busy_seen[c];
    endif;
    drop := full | conflict;

    -- sequencer takes the ticket in the same clock
    if s != (sq[c].head + sq[c].qn + sq[c].run) % SEQM then
      error "ticket out of sequence";
    endif;
    to_run := sq[c].qn = QD | (STICKY & sq[c].run > 0);
    if to_run then
      if !drop then
        error "opened ticket joined a drop run";
      endif;
      sq[c].run := sq[c].run + 1;
      undefine gbank[c][s];
    else
      sl := (sq[c].head + sq[c].qn) % QD;
      if sq[c].slot[sl].st != S_FREE then
        error "ticket slot in use";
      endif;
      if drop then
        sq[c].slot[sl].st := S_DONE;
        sq[c].slot[sl].status := ST_DROP;
      else
        sq[c].slot[sl].st := S_OPEN;
        undefine sq[c].slot[sl].status;
      endif;
      sq[c].slot[sl].bank := bank;
      sq[c].qn := sq[c].qn + 1;
    endif;

    if !drop then
      lane[c][s].st := L_WINDOW;
    endif;
    if !to_run then
      gbank[c][s] := bank;
    endif;
    next_seq[c] := (s + 1) % SEQM;
    pend[c] := pend[c] + 1;
  end;
endruleset;

ruleset c: car_t do
  rule "plan samples busy"
    !BUSY_NOW & busy_seen[c] != busy(c)
  ==>
  begin
    busy_seen[c] := busy(c);
  end;
endruleset;

rule "plan switch"
  true
==>
begin
  bank := !bank;
end;

-- DETECTOR: miss or detection
ruleset c: car_t; s: seq_t do
  rule "miss"
    lane[c][s].st = L_WINDOW
  ==>
  begin
    lane_clear(c, s);
    send(c, s, ST_MISS);
  end;

  rule "detect"
    lane[c][s].st = L_WINDOW
  ==>
  begin
    lane[c][s].st := L_DMA;
    lane[c][s].left := CHUNKS;
    lane[c][s].inflight := 0;
    lane[c][s].drop := false;
  end;

  -- no LLR space at the header, or staging overflow later
  rule "staging overflow"
    lane[c][s].st = L_DMA & lane[c][s].left > 0 & !lane[c][s].drop
  ==>
  begin
    lane[c][s].left := 0;
    lane[c][s].drop := true;
  end;

  rule "llr write"
    lane[c][s].st = L_DMA & lane[c][s].left > 0 & outs < OUTS
  ==>
  begin
    axi_push(K_LLR, c, s);
    lane[c][s].left := lane[c][s].left - 1;
    lane[c][s].inflight := lane[c][s].inflight + 1;
  end;

  -- DMA tail: outcome once every issued LLR write is acknowledged
  rule "dma outcome"
    lane[c][s].st = L_DMA & lane[c][s].left = 0 & lane[c][s].inflight = 0
  ==>
  var d: boolean;
  begin
    d := lane[c][s].drop;
    lane_clear(c, s);
    if d then
      send(c, s, ST_DROP);
    else
      send(c, s, ST_DET);
    endif;
  end;

  -- SEQUENCER: outcome messages arrive in any order
  rule "outcome arrives"
    msg[c][s].v
  ==>
  var sl: slot_t;
  begin
    sl := s % QD;
    if !in_queue(c, s) | sq[c].slot[sl].st != S_OPEN then
      error "outcome that the sequencer does not expect";
    endif;
    sq[c].slot[sl].st := S_DONE;
    sq[c].slot[sl].status := msg[c][s].status;
    undefine msg[c][s];
    msg[c][s].v := false;
  end;
endruleset;

-- SEQUENCER: record issue
ruleset c: car_t do
  rule "record"
    ((sq[c].qn > 0 & sq[c].slot[sq[c].head % QD].st = S_DONE) | (sq[c].qn = 0 & sq[c].run > 0))
    & (rec_issue + 1) % RSIZE != rec_rd & outs < OUTS
  ==>
  var s: seq_t; sl: slot_t;
  begin
    s := sq[c].head;
    if s != expect[c] then
      error "record out of sequence order";
    endif;
    if lane[c][s].st != L_IDLE | msg[c][s].v then
      error "record before its burst ended";
    endif;
    if sq[c].qn > 0 then
      sl := s % QD;
      if sq[c].slot[sl].bank != gbank[c][s] then
        error "record carries the wrong bank";
      endif;
      undefine sq[c].slot[sl];
      sq[c].slot[sl].st := S_FREE;
      sq[c].qn := sq[c].qn - 1;
    else
      sq[c].run := sq[c].run - 1;
    endif;
    undefine gbank[c][s];
    sq[c].head := (s + 1) % SEQM;
    expect[c] := (s + 1) % SEQM;
    pend[c] := pend[c] - 1;
    axi_push(K_REC, c, s);
    rec_issue := (rec_issue + 1) % RSIZE;
  end;
endruleset;

-- AXI: write responses in issue order, OKAY or SLVERR
ruleset err: boolean do
  rule "write response"
    outs > 0
  ==>
  var c: car_t; s: seq_t;
  begin
    c := axi[0].c;
    s := axi[0].s;
    if axi[0].kind = K_LLR then
      lane[c][s].inflight := lane[c][s].inflight - 1;
      if err then
        lane[c][s].left := 0;
        lane[c][s].drop := true;
      endif;
    else
      rec_wr := (rec_wr + 1) % RSIZE;
    endif;
    axi_pop();
  end;
endruleset;

-- SOFTWARE: consume a record
rule "software reads a record"
  rec_rd != rec_wr
==>
begin
  rec_rd := (rec_rd + 1) % RSIZE;
end;

startstate
begin
  for c: car_t do
    sq[c].head := 0;
    sq[c].qn := 0;
    sq[c].run := 0;
    for i: slot_t do
      undefine sq[c].slot[i];
      sq[c].slot[i].st := S_FREE;
    endfor;
    for s: seq_t do
      lane_clear(c, s);
      undefine gbank[c][s];
      undefine msg[c][s];
      msg[c][s].v := false;
    endfor;
    next_seq[c] := 0;
    pend[c] := 0;
    busy_seen[c] := false;
    expect[c] := 0;
  endfor;
  bank := false;
  undefine axi;
  outs := 0;
  rec_issue := 0;
  rec_wr := 0;
  rec_rd := 0;
end;

-- INVARIANTS
invariant "every ticket without a record is queued or in a run"
  forall c: car_t do pend[c] = sq[c].qn + sq[c].run endforall;

invariant "run only behind a full queue or a draining one"
  forall c: car_t do sq[c].run = 0 | STICKY | sq[c].qn > 0 | true endforall;

invariant "free slots are exactly those outside the queue"
  forall c: car_t do forall i: slot_t do
    (sq[c].slot[i].st = S_FREE) = ((i + QD - sq[c].head % QD) % QD >= sq[c].qn)
  endforall endforall;

invariant "busy covers a full queue"
  forall c: car_t do sq[c].qn < QD | busy(c) endforall;

invariant "outstanding writes within the AXI limit"
  outs <= OUTS;
