-- Forward progress of the cache lanes and the transmit loop

const
  QPS:       2;      -- two QPs share one cache way
  WQES:      1;      -- WQEs posted per QP
  SESSIONS:  1;      -- transmit sessions
  GRANTS:    0;      -- scheduler's grant limit, 0 for none
  TXQ_CAP:   1;      -- destination buffer for bsr_req_tx
  COMPQ_CAP: 2;      -- destination buffer for bsr_req_comp
  APQ_CAP:   1;      -- append queue between the two units
  PARK_CAP:  3;      -- parked items of one wait entry
  WAITS:     2;      -- wait entries

  -- rules that break the loops; each can be turned off to see the
  -- counterexample it removes
  DECLINE:     true;   -- bsr_req_tx takes a GRANT without a free session
  OWNER_WAIT:  true;   -- a local item for a full buffer goes back to its source
  GRANT_BACK:  true;   -- a refused GRANT goes back to the scheduler
  FEEDBACK_PIN: true;  -- feedback of bsr_req_comp pins its way until decided
  STOP_ITEM:   true;   -- a move to ERR sends STOP to bsr_req_tx after QPERR

type
  qp_t:    0..QPS-1;
  cnt_t:   0..WQES;
  kind_t:  enum { KGrant, KCredit, KRewind, KTimer, KResp, KCmd, KQperr, KStop };
  dest_t:  enum { DTx, DComp, DNone };
  src_t:   enum { SSched, SComp, STimer, SCmd };
  phase_t: enum { PNone, PVictim, PFill, PReady };

  item_t: record
    kind: kind_t;
    qpn:  qp_t;
  end;

  srcbuf_t: record
    busy:      boolean;
    it:        item_t;
    inLane:    boolean;   -- issued and not yet decided
    blocked:   boolean;   -- waits for a wait entry or a park place
    ownerWait: boolean;   -- waits for room in its destination buffer
    dest:      dest_t;
  end;

  stage_t: record
    busy:   boolean;
    it:     item_t;
    replay: boolean;
    src:    src_t;
  end;

var
  -- cache
  slotValid: boolean;
  slotQpn:   qp_t;
  slotHeld:  boolean;    -- taken by a fill in progress
  pins:      0..10;
  -- one wait entry per QP, so that a miss always finds one
  waitPhase: array [qp_t] of phase_t;
  park:      array [qp_t] of array [0..PARK_CAP-1] of item_t;
  parkCount: array [qp_t] of 0..PARK_CAP;
  replaying: array [qp_t] of 0..1;

  src:       array [src_t] of srcbuf_t;
  netBuf:    record busy: boolean; it: item_t; end;
  local:     stage_t;
  net:       stage_t;

  -- destination buffers and the replays that hold room in them
  txq:       array [0..TXQ_CAP-1] of item_t;
  txqCount:  0..TXQ_CAP;
  txqRes:    0..TXQ_CAP;
  compq:     array [0..COMPQ_CAP-1] of item_t;
  compqCount: 0..COMPQ_CAP;
  compqRes:  0..COMPQ_CAP;

  -- scheduler
  ready:     array [qp_t] of boolean;
  granted:   array [qp_t] of boolean;
  grantsOut: 0..QPS;

  -- bsr_req_tx
  sessBusy:  array [0..SESSIONS-1] of boolean;
  sessQpn:   array [0..SESSIONS-1] of qp_t;
  sent:      array [qp_t] of cnt_t;
  posted:    array [qp_t] of cnt_t;

  -- appends, bsr_req_comp and its feedback, one CREDIT and one REWIND
  -- pending per QP
  apq:       array [0..APQ_CAP-1] of record qpn: qp_t; late: boolean; end;
  apqCount:  0..APQ_CAP;
  pendCredit: array [qp_t] of boolean;
  pendRewind: array [qp_t] of boolean;
  outstanding: array [qp_t] of cnt_t;
  retired:   array [qp_t] of cnt_t;
  respFlight: array [qp_t] of cnt_t;
  timerUsed: array [qp_t] of boolean;

  -- firmware ERROR of one QP and its error steps
  cmdUsed:   boolean;
  cmdStep:   0..1;
  halted:    array [qp_t] of boolean;
  flushed:   array [qp_t] of boolean;

  rest:      boolean;

function destOf(k: kind_t): dest_t;
begin
  if k = KGrant | k = KCredit | k = KRewind | k = KStop then return DTx; endif;
  if k = KCmd then return DNone; endif;
  return DComp;
end;

function txRoom(): boolean;
begin
  return txqCount + txqRes < TXQ_CAP;
end;

function compRoom(): boolean;
begin
  return compqCount + compqRes < COMPQ_CAP;
end;

function destRoom(d: dest_t): boolean;
begin
  if d = DNone then return true; endif;
  if d = DTx then return txRoom(); endif;
  return compRoom();
end;

-- a replayed command's error items take any place not holding an item
function rawRoom(d: dest_t): boolean;
begin
  if d = DTx then return txqCount < TXQ_CAP; endif;
  return compqCount < COMPQ_CAP;
end;

procedure pushDest(it: item_t);
begin
  if destOf(it.kind) = DTx then
    assert txqCount < TXQ_CAP "push into a full buffer for bsr_req_tx";
    txq[txqCount] := it;
    txqCount := txqCount + 1;
  else
    assert compqCount < COMPQ_CAP "push into a full buffer for bsr_req_comp";
    compq[compqCount] := it;
    compqCount := compqCount + 1;
  endif;
  pins := pins + 1;
end;

procedure popTx();
begin
  for i: 0..TXQ_CAP-1 do if i + 1 < TXQ_CAP then txq[i] := txq[i+1]; endif; endfor;
  undefine txq[TXQ_CAP-1];
  txqCount := txqCount - 1;
end;

procedure popComp();
begin
  for i: 0..COMPQ_CAP-1 do if i + 1 < COMPQ_CAP then compq[i] := compq[i+1]; endif; endfor;
  undefine compq[COMPQ_CAP-1];
  compqCount := compqCount - 1;
end;

procedure popAp();
begin
  for i: 0..APQ_CAP-1 do if i + 1 < APQ_CAP then apq[i] := apq[i+1]; endif; endfor;
  undefine apq[APQ_CAP-1];
  apqCount := apqCount - 1;
end;

-- a new item merges with the pending one of its kind
procedure pushEv(k: kind_t; q: qp_t);
begin
  if k = KRewind then pendRewind[q] := true; else pendCredit[q] := true; endif;
end;

function evPending(q: qp_t): boolean;
begin
  return pendRewind[q] | pendCredit[q];
end;

function feedbackPins(q: qp_t): boolean;
begin
  return evPending(q) | (src[SComp].busy & src[SComp].it.qpn = q);
end;

procedure unblockAll();
begin
  for s: src_t do src[s].blocked := false; endfor;
end;

-- the source keeps an item until its decision, and a refusal rewinds it
procedure commit(s: src_t);
begin
  src[s].busy := false;
  src[s].inLane := false;
  undefine src[s].it;
end;

procedure sendBack(s: src_t; it: item_t; ownerWait: boolean);
begin
  src[s].inLane := false;
  if ownerWait then
    src[s].ownerWait := true;
    src[s].dest := destOf(it.kind);
  else
    src[s].blocked := true;
  endif;
end;

-- a session end or a declined GRANT returns the QP to the scheduler
procedure sessionEnd(q: qp_t);
begin
  granted[q] := false;
  if GRANTS > 0 then grantsOut := grantsOut - 1; endif;
  ready[q] := sent[q] < posted[q] & !halted[q];
end;

function entryFree(): boolean;
var opened: 0..QPS;
begin
  opened := 0;
  for q: qp_t do
    if waitPhase[q] != PNone then opened := opened + 1; endif;
  endfor;
  return opened < WAITS;
end;

-- a refused GRANT ends like a declined session
procedure grantBack(s: src_t; it: item_t);
begin
  commit(s);
  sessionEnd(it.qpn);
end;

function done(): boolean;
begin
  for q: qp_t do
    if retired[q] < posted[q] & !flushed[q] then return false; endif;
    if granted[q] then return false; endif;
  endfor;
  return !local.busy & !net.busy & !netBuf.busy & txqCount = 0 & compqCount = 0 &
      !(exists q: qp_t do evPending(q) endexists) & apqCount = 0 & (forall q: qp_t do waitPhase[q] = PNone endforall) &
      !src[SSched].busy & !src[SComp].busy & !src[STimer].busy & !src[SCmd].busy & pins = 0;
end;

------------------------------------------------------------------------
-- scheduler

ruleset q: qp_t do
  rule "scheduler grants"
    ready[q] & !granted[q] & !src[SSched].busy & (GRANTS = 0 | grantsOut < GRANTS)
  ==>
  begin
    src[SSched].busy := true;
    src[SSched].it.kind := KGrant;
    src[SSched].it.qpn := q;
    src[SSched].inLane := false;
    src[SSched].blocked := false;
    src[SSched].ownerWait := false;
    ready[q] := false;
    granted[q] := true;
    if GRANTS > 0 then grantsOut := grantsOut + 1; endif;
  end;
endruleset;

------------------------------------------------------------------------
-- local lane: issue a replay or a source's item, then decide it

function replayReady(q: qp_t): boolean;
begin
  return waitPhase[q] = PReady & parkCount[q] > 0 & replaying[q] = 0 &
      destRoom(destOf(park[q][0].kind));
end;

ruleset q: qp_t do
  rule "replay enters the local lane"
    !local.busy & replayReady(q)
  ==>
  begin
    local.busy := true;
    local.it := park[q][0];
    local.replay := true;
    undefine local.src;
    for i: 0..PARK_CAP-1 do if i + 1 < PARK_CAP then park[q][i] := park[q][i+1]; endif; endfor;
    undefine park[q][PARK_CAP-1];
    parkCount[q] := parkCount[q] - 1;
    replaying[q] := 1;
    unblockAll();
    if destOf(local.it.kind) = DTx then txqRes := txqRes + 1;
    elsif destOf(local.it.kind) = DComp then compqRes := compqRes + 1;
    endif;
  end;
endruleset;

ruleset s: src_t do
  rule "source item enters the local lane"
    !local.busy & src[s].busy & !src[s].inLane & !src[s].blocked & !src[s].ownerWait &
    !(exists q: qp_t do replayReady(q) endexists)
  ==>
  begin
    local.busy := true;
    local.it := src[s].it;
    local.replay := false;
    local.src := s;
    src[s].inLane := true;
  end;

  rule "owner room frees a waiting source"
    src[s].ownerWait & destRoom(src[s].dest)
  ==>
  begin
    src[s].ownerWait := false;
    undefine src[s].dest;
  end;
endruleset;

-- Push the error item of the command's current step. The lane stalls on
-- the command until the step's buffer has room.
procedure cmdPush(it: item_t);
var e: item_t;
begin
  e.qpn := it.qpn;
  if cmdStep = 0 then
    e.kind := KQperr;
  else
    e.kind := KStop;
  endif;
  pushDest(e);
end;

function cmdRoom(replay: boolean): boolean;
var d: dest_t;
begin
  if cmdStep = 0 then d := DComp; else d := DTx; endif;
  if replay then return rawRoom(d); endif;
  return destRoom(d);
end;

-- the step after the last ends the command
procedure cmdAdvance();
begin
  if cmdStep = 0 then
    cmdStep := 1;
  else
    cmdStep := 0;
  endif;
end;

-- release the lane of a finished command
procedure cmdEnd(q: qp_t);
begin
  if local.replay then
    replaying[q] := 0;
  else
    commit(local.src);
  endif;
  local.busy := false;
  undefine local.it;
  undefine local.replay;
  undefine local.src;
end;

rule "local decision"
  local.busy
==>
var it: item_t; s: src_t;
begin
  it := local.it;
  if it.kind = KCmd & (local.replay | cmdStep = 1 | (waitPhase[it.qpn] = PNone & slotValid & slotQpn = it.qpn)) then
    if cmdRoom(local.replay) then
      cmdPush(it);
      if cmdStep = 1 then
        cmdEnd(it.qpn);
      endif;
      cmdAdvance();
      if !STOP_ITEM & cmdStep = 1 then
        -- without the STOP the command ends after QPERR
        cmdStep := 0;
        cmdEnd(it.qpn);
      endif;
    endif;
  elsif local.replay then
    -- room was reserved when the replay entered
    pushDest(it);
    if destOf(it.kind) = DTx then txqRes := txqRes - 1; else compqRes := compqRes - 1; endif;
    replaying[it.qpn] := 0;
    local.busy := false;
    undefine local.it;
    undefine local.replay;
  else
    s := local.src;
    if waitPhase[it.qpn] != PNone then
      if parkCount[it.qpn] < PARK_CAP then
        park[it.qpn][parkCount[it.qpn]] := it;
        parkCount[it.qpn] := parkCount[it.qpn] + 1;
        commit(s);
      elsif GRANT_BACK & it.kind = KGrant then
        grantBack(s, it);
      else
        sendBack(s, it, false);
      endif;
      local.busy := false;
    elsif slotValid & slotQpn = it.qpn then
      if destRoom(destOf(it.kind)) then
        pushDest(it);
        commit(s);
        local.busy := false;
      elsif OWNER_WAIT then
        sendBack(s, it, true);
        local.busy := false;
      endif;
      -- otherwise the lane stalls on this item
    elsif entryFree() then
      waitPhase[it.qpn] := PVictim;
      park[it.qpn][0] := it;
      parkCount[it.qpn] := 1;
      commit(s);
      local.busy := false;
    elsif GRANT_BACK & it.kind = KGrant then
      grantBack(s, it);
      local.busy := false;
    else
      sendBack(s, it, false);
      local.busy := false;
    endif;
    if !local.busy then
      undefine local.it;
      undefine local.replay;
      undefine local.src;
    endif;
  endif;
end;

------------------------------------------------------------------------
-- network lane: responses for bsr_req_comp, stalled by a full buffer

ruleset q: qp_t do
  rule "response arrives"
    !netBuf.busy & outstanding[q] > respFlight[q]
  ==>
  begin
    respFlight[q] := respFlight[q] + 1;
    netBuf.busy := true;
    netBuf.it.kind := KResp;
    netBuf.it.qpn := q;
  end;
endruleset;

rule "network item enters its lane"
  !net.busy & netBuf.busy
==>
begin
  net.busy := true;
  net.it := netBuf.it;
  net.replay := false;
  netBuf.busy := false;
  undefine netBuf.it;
end;

rule "network decision"
  net.busy
==>
var it: item_t;
begin
  it := net.it;
  if waitPhase[it.qpn] != PNone then
    if parkCount[it.qpn] < PARK_CAP then
      park[it.qpn][parkCount[it.qpn]] := it;
      parkCount[it.qpn] := parkCount[it.qpn] + 1;
      net.busy := false;
    endif;
  elsif slotValid & slotQpn = it.qpn then
    if compRoom() then
      pushDest(it);
      net.busy := false;
    endif;
  elsif entryFree() then
    waitPhase[it.qpn] := PVictim;
    park[it.qpn][0] := it;
    parkCount[it.qpn] := 1;
    net.busy := false;
  endif;
  if !net.busy then
    undefine net.it;
    undefine net.replay;
  endif;
end;

------------------------------------------------------------------------
-- wait entry: victim, fill, replay and close

ruleset q: qp_t do
  -- The way is a victim with no pins and no wait entry of its own QP.
  -- Feedback of bsr_req_comp keeps the pin of the item that made it until
  -- the cache decides it, so pending feedback and feedback in the source
  -- buffer pin the way. Without that pin, the writeback of the way waits
  -- until no feedback of its QP is pending.
  rule "victim way has no pins"
    waitPhase[q] = PVictim & !slotHeld &
    (!slotValid | (pins = 0 & waitPhase[slotQpn] = PNone &
                   (FEEDBACK_PIN ? !feedbackPins(slotQpn) : !evPending(slotQpn))))
  ==>
  begin
    slotHeld := true;
    slotValid := false;
    undefine slotQpn;
    waitPhase[q] := PFill;
  end;

  rule "fill installs the QP"
    waitPhase[q] = PFill
  ==>
  begin
    slotHeld := false;
    slotValid := true;
    slotQpn := q;
    waitPhase[q] := PReady;
  end;

  rule "wait entry closes"
    waitPhase[q] = PReady & parkCount[q] = 0 & replaying[q] = 0
  ==>
  begin
    waitPhase[q] := PNone;
    unblockAll();
  end;
endruleset;

------------------------------------------------------------------------
-- bsr_req_tx

rule "bsr_req_tx takes an item"
  txqCount > 0 &
  (DECLINE | txq[0].kind != KGrant | exists i: 0..SESSIONS-1 do !sessBusy[i] endexists)
==>
var it: item_t; placed: boolean;
begin
  it := txq[0];
  popTx();
  if it.kind = KStop then
    -- end the QP's session at once and start no other
    halted[it.qpn] := true;
    ready[it.qpn] := false;
    for i: 0..SESSIONS-1 do
      if sessBusy[i] & sessQpn[i] = it.qpn then
        sessBusy[i] := false;
        undefine sessQpn[i];
        pins := pins - 1;
        sessionEnd(it.qpn);
      endif;
    endfor;
    pins := pins - 1;
  elsif it.kind = KGrant & halted[it.qpn] then
    pins := pins - 1;
    sessionEnd(it.qpn);
  elsif it.kind = KGrant then
    placed := false;
    for i: 0..SESSIONS-1 do
      if !placed & !sessBusy[i] then
        sessBusy[i] := true;
        sessQpn[i] := it.qpn;
        placed := true;
      endif;
    endfor;
    if !placed then
      pins := pins - 1;
      sessionEnd(it.qpn);
    endif;
  else
    -- a REWIND or CREDIT wakes a QP without a session
    if it.kind = KRewind & !granted[it.qpn] & sent[it.qpn] < posted[it.qpn] & !halted[it.qpn] then
      ready[it.qpn] := true;
    endif;
    pins := pins - 1;
  endif;
end;

ruleset i: 0..SESSIONS-1 do
  rule "session appends its WQE"
    sessBusy[i] & sent[sessQpn[i]] < posted[sessQpn[i]] & apqCount < APQ_CAP
  ==>
  var q: qp_t;
  begin
    q := sessQpn[i];
    apq[apqCount].qpn := q;
    apq[apqCount].late := false;
    apqCount := apqCount + 1;
    sent[q] := sent[q] + 1;
    outstanding[q] := outstanding[q] + 1;
  end;

  -- A session ends at a packet commit (quantum spent or SQ empty), which
  -- it cannot reach while its append waits for room.
  rule "session ends"
    sessBusy[i] & (sent[sessQpn[i]] = posted[sessQpn[i]] | apqCount < APQ_CAP)
  ==>
  var q: qp_t;
  begin
    q := sessQpn[i];
    sessBusy[i] := false;
    undefine sessQpn[i];
    pins := pins - 1;
    sessionEnd(q);
  end;
endruleset;

------------------------------------------------------------------------
-- bsr_req_comp

rule "bsr_req_comp takes an item"
  compqCount > 0
==>
var it: item_t;
begin
  it := compq[0];
  popComp();
  pins := pins - 1;
  if it.kind = KQperr then
    -- the record walk completes every WQE of the QP
    flushed[it.qpn] := true;
  elsif it.kind = KResp then
    respFlight[it.qpn] := respFlight[it.qpn] - 1;
    if outstanding[it.qpn] > 0 then
      outstanding[it.qpn] := outstanding[it.qpn] - 1;
      retired[it.qpn] := retired[it.qpn] + 1;
      pushEv(KCredit, it.qpn);
    endif;
  else
    -- timer expiry: rewind to the oldest WQE not yet acknowledged
    if outstanding[it.qpn] > 0 then
      pushEv(KRewind, it.qpn);
    endif;
  endif;
end;

rule "bsr_req_comp takes an append"
  apqCount > 0
==>
begin
  popAp();
end;

-- the slots with pending feedback drain in any order, a REWIND ahead of the
-- CREDIT of its QP
ruleset q: qp_t do
  rule "feedback leaves for the cache"
    evPending(q) & !src[SComp].busy
  ==>
  begin
    src[SComp].busy := true;
    src[SComp].it.qpn := q;
    if pendRewind[q] then
      src[SComp].it.kind := KRewind;
      pendRewind[q] := false;
    else
      src[SComp].it.kind := KCredit;
      pendCredit[q] := false;
    endif;
    src[SComp].inLane := false;
    src[SComp].blocked := false;
    src[SComp].ownerWait := false;
  end;
endruleset;

------------------------------------------------------------------------
-- timer

ruleset q: qp_t do
  rule "timer expires"
    outstanding[q] > 0 & !timerUsed[q] & !src[STimer].busy
  ==>
  begin
    timerUsed[q] := true;
    src[STimer].busy := true;
    src[STimer].it.kind := KTimer;
    src[STimer].it.qpn := q;
    src[STimer].inLane := false;
    src[STimer].blocked := false;
    src[STimer].ownerWait := false;
  end;
endruleset;

------------------------------------------------------------------------
-- firmware ERROR

ruleset q: qp_t do
  rule "firmware issues ERROR"
    !cmdUsed & !src[SCmd].busy
  ==>
  begin
    cmdUsed := true;
    src[SCmd].busy := true;
    src[SCmd].it.kind := KCmd;
    src[SCmd].it.qpn := q;
    src[SCmd].inLane := false;
    src[SCmd].blocked := false;
    src[SCmd].ownerWait := false;
  end;
endruleset;

rule "rest"
  done()
==>
begin
  rest := !rest;
end;

startstate "reset"
begin
  slotValid := false;
  undefine slotQpn;
  slotHeld := false;
  pins := 0;
  for q: qp_t do
    waitPhase[q] := PNone;
    parkCount[q] := 0;
    replaying[q] := 0;
  endfor;
  undefine park;
  for s: src_t do
    src[s].busy := false;
    undefine src[s].it;
    src[s].inLane := false;
    src[s].blocked := false;
    src[s].ownerWait := false;
    undefine src[s].dest;
  endfor;
  netBuf.busy := false;
  undefine netBuf.it;
  local.busy := false;
  undefine local.it;
  undefine local.replay;
  undefine local.src;
  net.busy := false;
  undefine net.it;
  undefine net.replay;
  undefine net.src;
  undefine txq;
  txqCount := 0;
  txqRes := 0;
  undefine compq;
  compqCount := 0;
  compqRes := 0;
  grantsOut := 0;
  for q: qp_t do
    ready[q] := true;
    granted[q] := false;
    sent[q] := 0;
    posted[q] := WQES;
    outstanding[q] := 0;
    retired[q] := 0;
    timerUsed[q] := false;
    respFlight[q] := 0;
    pendCredit[q] := false;
    pendRewind[q] := false;
  endfor;
  for i: 0..SESSIONS-1 do
    sessBusy[i] := false;
    undefine sessQpn[i];
  endfor;
  undefine apq;
  apqCount := 0;
  cmdUsed := false;
  cmdStep := 0;
  for q: qp_t do
    halted[q] := false;
    flushed[q] := false;
  endfor;
  rest := false;
end;

invariant "reserved room is never taken by another item"
  txqCount + txqRes <= TXQ_CAP & compqCount + compqRes <= COMPQ_CAP;

liveness "every item is eventually taken and every WQE retires"
  done();
