-- Reliable-connection go-back-N protocol

const
  NWQE:     4;   -- send queue work requests
  SLOTS:    2;   -- send queue ring
  PSNS:     8;   -- 3-bit PSN
  HALF:     4;
  LINK:     2;   -- packets each link holds
  LOSSES:   2;   -- channel faults allowed in a run
  RETRY:    2;
  RNR_INF:  7;   -- RNR count that never runs out
  NSEND:    2;   -- receive queue work requests the sends need
  MAXLEN:   3;

type
  psn_t:    0..PSNS-1;
  wqe_t:    0..NWQE-1;
  count_t:  0..NWQE;
  slot_t:   0..SLOTS-1;
  len_t:    0..MAXLEN;
  rq_t:     0..NSEND-1;
  rqcnt_t:  0..NSEND;
  kind_t:   enum { KSend, KRead, KAtomic };
  wstate_t: enum { WIdle, WPosted, WStarted, WOk, WErr, WFlush };
  rop_t:    enum { RAck, RNakSeq, RNakRnr, RRead, RAtomic };

  wqe_rec: record
    st:   wstate_t;
    fpsn: psn_t;
    got:  len_t;      -- read or atomic responses taken in order
  end;

  slot_rec: record
    used: boolean;
    w:    wqe_t;
  end;

  req_pkt: record
    op:  kind_t;
    psn: psn_t;
    w:   wqe_t;       -- checker only
    off: len_t;       -- packet offset, or first response of a read
  end;

  resp_pkt: record
    op:  rop_t;
    psn: psn_t;
    aeth: boolean;
    msn: count_t;
    w:   wqe_t;       -- checker only
  end;

  stream_rec: record
    op:   kind_t;
    psn:  psn_t;
    rem:  len_t;
    first: boolean;
    w:    wqe_t;
  end;

var
  -- requester
  wq:       array [wqe_t] of wqe_rec;
  sq:       array [slot_t] of slot_rec;
  posted:   count_t;
  started:  count_t;
  retired:  count_t;
  npsn:     psn_t;
  ackPsn:   psn_t;
  txW:      count_t;
  txOff:    len_t;
  lastMsn:  count_t;
  retry:    0..RETRY;
  rnrLimit: 0..RNR_INF;
  rnr:      0..RNR_INF;
  rnrWait:  boolean;
  rnrPsn:   psn_t;
  gap:      boolean;
  gapPsn:   psn_t;
  qpErr:    boolean;

  -- responder
  ePsn:     psn_t;
  msn:      count_t;
  rqPosted: rqcnt_t;
  rqCons:   rqcnt_t;
  inMsg:    boolean;
  bound:    rq_t;
  nakSent:  boolean;
  ackPend:  boolean;
  nakPend:  boolean;
  nakRnr:   boolean;
  nakPsn:   psn_t;
  atomPend: boolean;
  replay:   record valid: boolean; present: boolean; psn: psn_t; w: wqe_t; end;
  streams:  array [0..1] of stream_rec;
  nstreams: 0..2;

  -- links
  reqQ:     array [0..LINK-1] of req_pkt;
  nreq:     0..LINK;
  respQ:    array [0..LINK-1] of resp_pkt;
  nresp:    0..LINK;
  faults:   0..LOSSES;

  -- checker state
  exec:     array [wqe_t] of 0..2;
  readOk:   array [wqe_t] of boolean;
  rqUse:    array [rq_t] of 0..2;
  early:    boolean;   -- the retry timer fired with a packet still in flight
  rnrOut:   boolean;   -- the RNR counter ran out
  rest:     boolean;

-- workload
function kindOf(w: wqe_t): kind_t;
begin
  switch w
    case 1: return KRead;
    case 2: return KAtomic;
  else
    return KSend;
  endswitch;
end;

function lenOf(w: wqe_t): len_t;
begin
  switch w
    case 0: return 2;
    case 1: return 3;
  else
    return 1;
  endswitch;
end;

function add(p: psn_t; n: 0..PSNS): psn_t;
begin
  return (p + n) % PSNS;
end;

-- distance of p above the acknowledge cursor
function rel(p: psn_t): psn_t;
begin
  return (p + PSNS - ackPsn) % PSNS;
end;

function outCount(): psn_t;
begin
  return rel(npsn);
end;

-- first started read or atomic still waiting for data
function awaited(): count_t;
begin
  for w: wqe_t do
    if w >= retired & w < started & kindOf(w) != KSend & wq[w].got < lenOf(w) then
      return w;
    endif;
  endfor;
  return NWQE;
end;

function expected(w: wqe_t): psn_t;
begin
  return add(wq[w].fpsn, wq[w].got);
end;

procedure pushReq(op: kind_t; psn: psn_t; w: wqe_t; off: len_t);
begin
  assert nreq < LINK;
  reqQ[nreq].op := op;
  reqQ[nreq].psn := psn;
  reqQ[nreq].w := w;
  reqQ[nreq].off := off;
  nreq := nreq + 1;
end;

procedure popReq();
begin
  for i := 0 to LINK - 2 do
    reqQ[i] := reqQ[i + 1];
  endfor;
  nreq := nreq - 1;
  undefine reqQ[nreq];
end;

procedure pushResp(op: rop_t; psn: psn_t; aeth: boolean; w: wqe_t; hasW: boolean);
begin
  assert nresp < LINK;
  respQ[nresp].op := op;
  respQ[nresp].psn := psn;
  respQ[nresp].aeth := aeth;
  if aeth then respQ[nresp].msn := msn; endif;
  if hasW then respQ[nresp].w := w; endif;
  nresp := nresp + 1;
end;

procedure popResp();
begin
  for i := 0 to LINK - 2 do
    respQ[i] := respQ[i + 1];
  endfor;
  nresp := nresp - 1;
  undefine respQ[nresp];
end;

procedure pushStream(op: kind_t; psn: psn_t; n: len_t; w: wqe_t);
begin
  assert nstreams < 2;
  streams[nstreams].op := op;
  streams[nstreams].psn := psn;
  streams[nstreams].rem := n;
  streams[nstreams].first := true;
  streams[nstreams].w := w;
  nstreams := nstreams + 1;
end;

procedure popStream();
begin
  streams[0] := streams[1];
  undefine streams[1];
  nstreams := nstreams - 1;
end;

------------------------------------------------------------------------
-- requester
------------------------------------------------------------------------

procedure complete(w: wqe_t; st: wstate_t);
begin
  assert w = retired "completion out of posting order";
  if st = WOk then
    if kindOf(w) = KRead then
      assert readOk[w] "read completed without the responder reading";
    else
      assert exec[w] = 1 "completed WQE not executed exactly once";
    endif;
  endif;
  wq[w].st := st;
  undefine wq[w].fpsn;
  undefine wq[w].got;
  sq[w % SLOTS].used := false;
  undefine sq[w % SLOTS].w;
  retired := retired + 1;
end;

procedure clearTx();
begin
  txW := retired;
  txOff := 0;
  rnrWait := false;
  undefine rnrPsn;
  gap := false;
  undefine gapPsn;
end;

-- exhausted counter: error the oldest WQE, flush the rest
procedure fail();
begin
  complete(retired, WErr);
  while retired < posted do
    complete(retired, WFlush);
  endwhile;
  qpErr := true;
  clearTx();
  undefine txW;
  undefine txOff;
  undefine npsn;
  undefine ackPsn;
  undefine lastMsn;
  undefine retry;
  undefine rnr;
end;

procedure retire();
var w: wqe_t;
    ready: boolean;
begin
  ready := true;
  while ready & retired < started do
    w := retired;
    ready := w + 1 <= lastMsn;
    if kindOf(w) != KSend & wq[w].got < lenOf(w) then
      ready := false;
    endif;
    if ready then
      -- move the cursor past a WQE retired by MSN alone
      if rel(add(wq[w].fpsn, lenOf(w))) <= outCount() & rel(add(wq[w].fpsn, lenOf(w))) > 0 then
        ackPsn := add(wq[w].fpsn, lenOf(w));
      endif;
      complete(w, WOk);
    endif;
  endwhile;

  -- keep the resend position off freed slots
  if !qpErr & txW < retired then
    txW := retired;
    txOff := 0;
  endif;
end;

procedure progress(p: psn_t);
begin
  if rel(p) > 0 & rel(p) <= outCount() then
    ackPsn := p;
    retry := RETRY;
    rnr := rnrLimit;
  endif;
end;

procedure takeMsn(m: count_t);
begin
  if m > lastMsn then lastMsn := m; endif;
end;

-- restart transmission at p
procedure rewind(p: psn_t);
var found: boolean;
begin
  found := false;
  gap := true;
  gapPsn := p;
  if p = npsn then
    txW := started;
    txOff := 0;
    found := true;
  else
    for w: wqe_t do
      if !found & w >= retired & w < started then
        if (p + PSNS - wq[w].fpsn) % PSNS < lenOf(w) then
          txW := w;
          txOff := (p + PSNS - wq[w].fpsn) % PSNS;
          found := true;
        endif;
      endif;
    endfor;
  endif;
  assert found "rewind to a PSN no WQE holds";
end;

-- timeout, NAK-sequence or implied NAK
procedure retryAt(p: psn_t);
begin
  if retry = 0 then
    fail();
  else
    retry := retry - 1;
    rewind(p);
  endif;
end;

-- response above the expected read or atomic response
procedure impliedNak(e: psn_t);
begin
  if gap & gapPsn = e then
    return;
  endif;
  progress(e);
  retryAt(e);
end;

-- a response at or above a send gap acknowledges the resend
procedure closeGap(q: psn_t);
begin
  if gap then
    if rel(q) >= rel(gapPsn) then
      gap := false;
      undefine gapPsn;
    endif;
  endif;
end;

procedure onAck(q: psn_t; m: count_t);
var a: count_t;
begin
  if rel(q) >= outCount() then
    return;
  endif;
  a := awaited();
  if a < NWQE then
    if rel(q) >= rel(expected(a)) then
      impliedNak(expected(a));
      if !qpErr then retire(); endif;
      return;
    endif;
  endif;
  closeGap(q);
  progress(add(q, 1));
  takeMsn(m);
  retire();
end;

procedure onNakSeq(p: psn_t; m: count_t);
var a: count_t;
begin
  if rnrWait & p = rnrPsn then
    return;
  endif;
  if rel(p) >= outCount() then
    return;
  endif;
  a := awaited();
  if a < NWQE then
    if rel(p) > rel(expected(a)) then
      impliedNak(expected(a));
      if !qpErr then retire(); endif;
      return;
    endif;
  endif;
  progress(p);
  takeMsn(m);
  retire();
  if gap & gapPsn = p then
    return;
  endif;
  retryAt(p);
end;

procedure onNakRnr(p: psn_t; m: count_t);
var a: count_t;
begin
  if rel(p) >= outCount() then
    return;
  endif;
  if rnrWait & p = rnrPsn then
    return;
  endif;
  -- an RNR NAK above missing read or atomic data is an implied NAK too
  a := awaited();
  if a < NWQE then
    if rel(p) > rel(expected(a)) then
      impliedNak(expected(a));
      if !qpErr then retire(); endif;
      return;
    endif;
  endif;
  progress(p);
  takeMsn(m);
  retire();
  if rnrLimit != RNR_INF & rnr = 0 then
    rnrOut := true;
    fail();
  else
    if rnrLimit != RNR_INF then rnr := rnr - 1; endif;
    rnrWait := true;
    rnrPsn := p;
  endif;
end;

procedure onData(op: rop_t; q: psn_t; aeth: boolean; m: count_t; w: wqe_t);
var a: count_t;
begin
  a := awaited();
  if a < NWQE then
    if q = expected(a) then
      assert w = a "response matched to the wrong WQE";
      assert (op = RRead) = (kindOf(a) = KRead) "response kind does not match WQE";
      wq[a].got := wq[a].got + 1;
      if gap & gapPsn = q then
        gap := false;
        undefine gapPsn;
      endif;
      closeGap(q);
      progress(add(q, 1));
      if aeth then takeMsn(m); endif;
      retire();
      return;
    endif;
  endif;
  if rel(q) >= outCount() then
    return;
  endif;
  if a < NWQE then
    if rel(q) > rel(expected(a)) then
      impliedNak(expected(a));
      if !qpErr then retire(); endif;
      return;
    endif;
    -- repeat of data already taken
    return;
  endif;
  error "read or atomic response with nothing awaited";
end;

------------------------------------------------------------------------
-- responder
------------------------------------------------------------------------

procedure newRequest(pk: req_pkt);
begin
  switch pk.op
  case KSend:
    if pk.off = 0 then
      if inMsg then error "send first inside a message"; endif;
      if rqCons = rqPosted then
        nakPend := true;
        nakRnr := true;
        nakPsn := ePsn;
        nakSent := true;
        return;
      endif;
      rqUse[rqCons] := rqUse[rqCons] + 1;
      assert rqUse[rqCons] = 1 "receive WQE consumed twice";
      bound := rqCons;
      rqCons := rqCons + 1;
      inMsg := true;
    else
      if !inMsg then error "send middle or last outside a message"; endif;
    endif;
    if pk.off + 1 = lenOf(pk.w) then
      exec[pk.w] := exec[pk.w] + 1;
      msn := msn + 1;
      inMsg := false;
      undefine bound;
      ackPend := true;
    endif;
    ePsn := add(ePsn, 1);
  case KRead:
    if inMsg then error "read inside a send message"; endif;
    readOk[pk.w] := true;
    msn := msn + 1;
    ackPend := false;
    pushStream(KRead, pk.psn, lenOf(pk.w) - pk.off, pk.w);
    ePsn := add(ePsn, lenOf(pk.w) - pk.off);
  case KAtomic:
    if inMsg then error "atomic inside a send message"; endif;
    ackPend := false;
    atomPend := true;
    replay.valid := true;
    replay.present := false;
    replay.psn := pk.psn;
    replay.w := pk.w;
    ePsn := add(ePsn, 1);
  endswitch;
  nakSent := false;
end;

procedure dupRequest(pk: req_pkt);
begin
  switch pk.op
  case KSend:
    ackPend := true;
  case KRead:
    pushStream(KRead, pk.psn, lenOf(pk.w) - pk.off, pk.w);
  case KAtomic:
    if replay.valid & replay.psn = pk.psn & replay.present then
      assert replay.w = pk.w;
      cover "atomic replayed" true;
      pushStream(KAtomic, pk.psn, 1, pk.w);
    else
      error "duplicate atomic with no replay entry";
    endif;
  endswitch;
end;

------------------------------------------------------------------------
-- rules
------------------------------------------------------------------------

rule "post send WQE"
  posted < NWQE & !sq[posted % SLOTS].used
==>
begin
  sq[posted % SLOTS].used := true;
  sq[posted % SLOTS].w := posted;
  wq[posted].st := WPosted;
  posted := posted + 1;
  if qpErr then
    complete(posted - 1, WFlush);
  endif;
end;

rule "transmit"
  !qpErr & !rnrWait & nreq < LINK & txW < posted &
  (txW < started | rel(add(npsn, lenOf(txW) - 1)) < HALF)
==>
var w: wqe_t;
begin
  w := txW;
  if w = started then
    wq[w].st := WStarted;
    wq[w].fpsn := npsn;
    wq[w].got := 0;
    npsn := add(npsn, lenOf(w));
    started := started + 1;
  endif;
  assert sq[w % SLOTS].used & sq[w % SLOTS].w = w "transmitter fetched a reused slot";
  pushReq(kindOf(w), add(wq[w].fpsn, txOff), w, txOff);
  if kindOf(w) = KSend & txOff + 1 < lenOf(w) then
    txOff := txOff + 1;
  else
    txW := txW + 1;
    txOff := 0;
  endif;
end;

-- nothing in flight and nothing the requester could still send
function stalled(): boolean;
begin
  return nreq = 0 & nresp = 0 & nstreams = 0 & !ackPend & !nakPend & !atomPend &
         !(txW < posted & (txW < started | rel(add(npsn, lenOf(txW) - 1)) < HALF));
end;

rule "retry timer"
  !qpErr & !rnrWait & retired < started
==>
begin
  if !stalled() then
    early := true;
  endif;
  gap := false;
  undefine gapPsn;
  retryAt(ackPsn);
end;

rule "RNR timer"
  !qpErr & rnrWait
==>
var p: psn_t;
begin
  -- ACKs taken during the wait may have moved the cursor past the RNR PSN
  p := rnrPsn;
  if rel(p) > outCount() then
    p := ackPsn;
  endif;
  rnrWait := false;
  undefine rnrPsn;
  rewind(p);
end;

rule "requester takes response"
  nresp > 0
==>
var pk: resp_pkt;
begin
  pk := respQ[0];
  popResp();
  if qpErr then return; endif;
  switch pk.op
  case RAck:    onAck(pk.psn, pk.msn);
  case RNakSeq: onNakSeq(pk.psn, pk.msn);
  case RNakRnr: onNakRnr(pk.psn, pk.msn);
  case RRead, RAtomic:
    if pk.aeth then
      onData(pk.op, pk.psn, true, pk.msn, pk.w);
    else
      onData(pk.op, pk.psn, false, 0, pk.w);
    endif;
  endswitch;
end;

rule "post receive WQE"
  rqPosted < NSEND
==>
begin
  rqPosted := rqPosted + 1;
end;

rule "responder takes request"
  nreq > 0 & !nakPend & !atomPend & nstreams < 2
==>
var pk: req_pkt;
    d: psn_t;
begin
  pk := reqQ[0];
  popReq();
  d := (pk.psn + PSNS - ePsn) % PSNS;
  if d = 0 then
    newRequest(pk);
  elsif d >= HALF then
    dupRequest(pk);
  else
    -- out of sequence
    if !nakSent then
      nakPend := true;
      nakRnr := false;
      nakPsn := ePsn;
      nakSent := true;
    endif;
  endif;
end;

rule "responder executes atomic"
  atomPend & nstreams < 2
==>
begin
  exec[replay.w] := exec[replay.w] + 1;
  msn := msn + 1;
  replay.present := true;
  atomPend := false;
  pushStream(KAtomic, replay.psn, 1, replay.w);
end;

rule "responder sends data"
  nstreams > 0 & nresp < LINK
==>
var s: stream_rec;
begin
  s := streams[0];
  if s.op = KRead then
    pushResp(RRead, s.psn, s.first | s.rem = 1, s.w, true);
  else
    pushResp(RAtomic, s.psn, true, s.w, true);
  endif;
  if s.rem = 1 then
    popStream();
  else
    streams[0].psn := add(s.psn, 1);
    streams[0].rem := s.rem - 1;
    streams[0].first := false;
  endif;
end;

rule "responder sends ACK"
  ackPend & !nakPend & nstreams = 0 & !atomPend & nresp < LINK
==>
begin
  pushResp(RAck, add(ePsn, PSNS - 1), true, 0, false);
  ackPend := false;
end;

rule "responder sends NAK"
  nakPend & nstreams = 0 & nresp < LINK
==>
begin
  if nakRnr then
    pushResp(RNakRnr, nakPsn, true, 0, false);
  else
    pushResp(RNakSeq, nakPsn, true, 0, false);
  endif;
  nakPend := false;
  undefine nakRnr;
  undefine nakPsn;
end;

------------------------------------------------------------------------
-- channel faults
------------------------------------------------------------------------

rule "drop request"
  faults < LOSSES & nreq > 0
==>
begin
  faults := faults + 1;
  popReq();
end;

rule "duplicate request"
  faults < LOSSES & nreq > 0 & nreq < LINK
==>
begin
  faults := faults + 1;
  for i := LINK - 1 to 1 by -1 do
    if i <= nreq then reqQ[i] := reqQ[i - 1]; endif;
  endfor;
  nreq := nreq + 1;
end;

rule "drop response"
  faults < LOSSES & nresp > 0
==>
begin
  faults := faults + 1;
  popResp();
end;

rule "duplicate response"
  faults < LOSSES & nresp > 0 & nresp < LINK
==>
begin
  faults := faults + 1;
  for i := LINK - 1 to 1 by -1 do
    if i <= nresp then respQ[i] := respQ[i - 1]; endif;
  endfor;
  nresp := nresp + 1;
end;

------------------------------------------------------------------------
-- end of run
------------------------------------------------------------------------

function allDone(): boolean;
begin
  return retired = NWQE;
end;

function quiet(): boolean;
begin
  return allDone() & nreq = 0 & nresp = 0 & nstreams = 0 & !ackPend & !nakPend &
         !atomPend & rqPosted = NSEND;
end;

-- keep the finished state from reading as a deadlock
rule "rest"
  quiet()
==>
begin
  rest := !rest;
end;

------------------------------------------------------------------------
-- start
------------------------------------------------------------------------

ruleset start: 0..1 do
ruleset unlimited: boolean do
startstate "reset"
begin
  for w: wqe_t do
    wq[w].st := WIdle;
    undefine wq[w].fpsn;
    undefine wq[w].got;
    exec[w] := 0;
    readOk[w] := false;
  endfor;
  for s: slot_t do
    sq[s].used := false;
    undefine sq[s].w;
  endfor;
  posted := 0;
  started := 0;
  retired := 0;
  -- start near the top of the PSN space so the run wraps
  if start = 0 then npsn := 0; else npsn := 6; endif;
  ackPsn := npsn;
  txW := 0;
  txOff := 0;
  lastMsn := 0;
  retry := RETRY;
  if unlimited then rnrLimit := RNR_INF; else rnrLimit := 1; endif;
  rnr := rnrLimit;
  rnrWait := false;
  undefine rnrPsn;
  gap := false;
  undefine gapPsn;
  qpErr := false;

  ePsn := npsn;
  msn := 0;
  rqPosted := 0;
  rqCons := 0;
  inMsg := false;
  undefine bound;
  nakSent := false;
  ackPend := false;
  nakPend := false;
  undefine nakRnr;
  undefine nakPsn;
  atomPend := false;
  replay.valid := false;
  replay.present := false;
  undefine replay.psn;
  undefine replay.w;
  undefine streams;
  nstreams := 0;
  for r: rq_t do rqUse[r] := 0; endfor;

  undefine reqQ;
  nreq := 0;
  undefine respQ;
  nresp := 0;
  faults := 0;
  early := false;
  rnrOut := false;
  rest := false;
end;
end;
end;

------------------------------------------------------------------------
-- properties
------------------------------------------------------------------------

invariant "completions in posting order"
  forall w: wqe_t do
    (w < retired) = (wq[w].st = WOk | wq[w].st = WErr | wq[w].st = WFlush)
  end;

invariant "cursor never passes missing read or atomic data"
  qpErr | awaited() = NWQE | rel(expected(awaited())) < outCount();

invariant "outstanding PSNs below half the window"
  qpErr | outCount() <= HALF;

invariant "faults alone never exhaust the retry counter"
  qpErr -> (early | rnrOut);

invariant "responder MSN never passes the posted SSNs"
  msn <= started;

liveness "every posted WQE completes"
  allDone();


cover "outstanding range wraps" !qpErr & npsn < ackPsn;
cover "read retried mid-range" nreq > 0 & reqQ[0].op = KRead & reqQ[0].off > 0;
cover "RNR wait"           rnrWait;
cover "all succeed"        allDone() & forall w: wqe_t do wq[w].st = WOk end;
cover "error completion"   qpErr;
