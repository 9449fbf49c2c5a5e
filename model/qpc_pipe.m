-- Context cache lookup and owning-unit pipeline

const
  QPS:     3;
  SLOTS:   2;    -- one set, two ways
  ENTRIES: 2;    -- wait entries built
  ITEMS:   3;    -- items per QP in a run
  IQ:      2;    -- issue queue into the owning unit
  PORTS:   2;    -- 0 network, 1 local

type
  qp_t:     0..QPS-1;
  slot_t:   0..SLOTS-1;
  entry_t:  0..ENTRIES-1;
  port_t:   0..PORTS-1;
  seq_t:    0..ITEMS;
  pin_t:    0..IQ+4;
  estate_t: enum { EFree, EVictim, EWriteback, EFill, EReplay };

  item_rec: record
    qpn:  qp_t;
    seq:  seq_t;
    slot: slot_t;
    val:  seq_t;     -- operand in execute, result in write
  end;

  stage_rec: record
    busy: boolean;
    it:   item_rec;
  end;

  slot_rec: record
    valid: boolean;
    qpn:   qp_t;
    val:   seq_t;
    pins:  pin_t;
  end;

  entry_rec: record
    st:     estate_t;
    qpn:    qp_t;
    slot:   slot_t;
    fill:   seq_t;
    parked: array [0..ITEMS-1] of seq_t;
    count:  0..ITEMS;
  end;

var
  slots:    array [slot_t] of slot_rec;
  entries:  array [entry_t] of entry_rec;
  nEntries: 1..ENTRIES;

  -- host memory and writebacks in flight
  mem:      array [qp_t] of seq_t;
  wbBusy:   array [qp_t] of boolean;
  wbVal:    array [qp_t] of seq_t;

  -- ports hold a refused item until it is taken
  held:     array [port_t] of record busy: boolean; qpn: qp_t; end;

  iq:       array [0..IQ-1] of item_rec;
  nIq:      0..IQ;
  rd:       stage_rec;
  ex:       stage_rec;
  wr:       stage_rec;

  -- checker state
  arrived:  array [qp_t] of seq_t;
  finished: array [qp_t] of seq_t;
  rest:     boolean;

function entryFor(q: qp_t): 0..ENTRIES;
begin
  for e: entry_t do
    if e < nEntries & entries[e].st != EFree & entries[e].qpn = q then
      return e;
    endif;
  endfor;
  return ENTRIES;
end;

function freeEntry(): 0..ENTRIES;
begin
  for e: entry_t do
    if e < nEntries & entries[e].st = EFree then
      return e;
    endif;
  endfor;
  return ENTRIES;
end;

function hitSlot(q: qp_t): 0..SLOTS;
begin
  for s: slot_t do
    if slots[s].valid & slots[s].qpn = q then
      return s;
    endif;
  endfor;
  return SLOTS;
end;

function reserved(s: slot_t): boolean;
begin
  for e: entry_t do
    if entries[e].st != EFree & entries[e].st != EVictim & entries[e].slot = s then
      return true;
    endif;
  endfor;
  return false;
end;

procedure pushIq(q: qp_t; sq: seq_t; s: slot_t);
begin
  assert nIq < IQ;
  iq[nIq].qpn := q;
  iq[nIq].seq := sq;
  iq[nIq].slot := s;
  nIq := nIq + 1;
  slots[s].pins := slots[s].pins + 1;
end;

procedure clearEntry(e: entry_t);
begin
  entries[e].st := EFree;
  undefine entries[e].qpn;
  undefine entries[e].slot;
  undefine entries[e].fill;
  undefine entries[e].parked;
  entries[e].count := 0;
end;

-- take one item from a port, or leave it held
procedure lookup(p: port_t; q: qp_t);
var e: 0..ENTRIES;
    s: 0..SLOTS;
begin
  held[p].busy := true;
  held[p].qpn := q;

  -- park behind an open wait entry, even on a valid tag
  e := entryFor(q);
  if e < ENTRIES then
    assert entries[e].count < ITEMS;
    entries[e].parked[entries[e].count] := arrived[q];
    entries[e].count := entries[e].count + 1;
    arrived[q] := arrived[q] + 1;
    held[p].busy := false;
    undefine held[p].qpn;
    return;
  endif;

  -- hit
  s := hitSlot(q);
  if s < SLOTS then
    if nIq < IQ then
      pushIq(q, arrived[q], s);
      arrived[q] := arrived[q] + 1;
      held[p].busy := false;
      undefine held[p].qpn;
    endif;
    return;
  endif;

  -- miss opens a wait entry, or is refused
  e := freeEntry();
  if e < ENTRIES then
    entries[e].st := EVictim;
    entries[e].qpn := q;
    entries[e].parked[0] := arrived[q];
    entries[e].count := 1;
    arrived[q] := arrived[q] + 1;
    held[p].busy := false;
    undefine held[p].qpn;
  endif;
end;

-- pick an unpinned, unreserved slot and write it back
procedure chooseVictim(e: entry_t);
var s: 0..SLOTS;
    old: qp_t;
begin
  s := SLOTS;
  for c: slot_t do
    if s = SLOTS & !slots[c].valid & !reserved(c) then s := c; endif;
  endfor;
  for c: slot_t do
    if s = SLOTS & slots[c].pins = 0 & !reserved(c) then s := c; endif;
  endfor;
  if s = SLOTS then return; endif;

  assert slots[s].pins = 0 "victim slot is pinned";
  if slots[s].valid then
    old := slots[s].qpn;
    assert !wbBusy[old];
    wbBusy[old] := true;
    wbVal[old] := slots[s].val;
    slots[s].valid := false;
    undefine slots[s].qpn;
    undefine slots[s].val;
  endif;
  entries[e].slot := s;
  entries[e].st := EWriteback;
end;

-- items of a QP taken so far or held at a port
function issued(q: qp_t): 0..ITEMS + PORTS;
var n: 0..ITEMS + PORTS;
begin
  n := arrived[q];
  for p: port_t do
    if held[p].busy then
      if held[p].qpn = q then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

------------------------------------------------------------------------
-- one clock
------------------------------------------------------------------------

ruleset netNew: 0..QPS do
ruleset locNew: 0..QPS do
ruleset fillDone: boolean do
ruleset wbDone: 0..QPS do
rule "clock"
  -- a new item only on an idle port, and only while the QP has items left
  (netNew = QPS | (!held[0].busy & issued(netNew) < ITEMS)) &
  (locNew = QPS | (!held[1].busy & issued(locNew) < ITEMS &
                   (netNew != locNew | issued(locNew) + 1 < ITEMS))) &
  (wbDone = QPS | wbBusy[wbDone])
==>
var opnd: seq_t;
    replayed: boolean;
    it: item_rec;
    q: qp_t;
begin
  -- write stage
  if wr.busy then
    slots[wr.it.slot].val := wr.it.val;
    slots[wr.it.slot].pins := slots[wr.it.slot].pins - 1;
    finished[wr.it.qpn] := finished[wr.it.qpn] + 1;
  endif;

  -- execute stage
  wr := ex;
  if ex.busy then
    assert ex.it.seq = ex.it.val "item executed out of per-QP order";
    wr.it.val := ex.it.val + 1;
  endif;

  -- read stage with bypass from execute and write
  ex := rd;
  if rd.busy then
    assert slots[rd.it.slot].valid & slots[rd.it.slot].qpn = rd.it.qpn "item reads a slot of another QP";
    if wr.busy & wr.it.slot = rd.it.slot then
      opnd := wr.it.val;
    else
      opnd := slots[rd.it.slot].val;
    endif;
    ex.it.val := opnd;
  endif;

  -- issue queue head enters read
  if nIq > 0 then
    rd.busy := true;
    rd.it := iq[0];
    for i := 0 to IQ - 2 do
      if i + 1 < nIq then iq[i] := iq[i + 1]; endif;
    endfor;
    nIq := nIq - 1;
    undefine iq[nIq];
  else
    rd.busy := false;
    undefine rd.it;
  endif;

  -- host writeback response
  if wbDone != QPS then
    mem[wbDone] := wbVal[wbDone];
    wbBusy[wbDone] := false;
    undefine wbVal[wbDone];
  endif;

  -- host fill response, oldest fill first
  if fillDone then
    for e: entry_t do
      if fillDone & entries[e].st = EFill then
        q := entries[e].qpn;
        assert entries[e].fill = finished[q] "fill returned stale context";
        slots[entries[e].slot].valid := true;
        slots[entries[e].slot].qpn := q;
        slots[entries[e].slot].val := entries[e].fill;
        undefine entries[e].fill;
        entries[e].st := EReplay;
        fillDone := false;
      endif;
    endfor;
  endif;

  -- replay lane goes ahead of the ports
  replayed := false;
  for e: entry_t do
    if !replayed & entries[e].st = EReplay & nIq < IQ then
      pushIq(entries[e].qpn, entries[e].parked[0], entries[e].slot);
      for i := 0 to ITEMS - 2 do
        if i + 1 < entries[e].count then
          entries[e].parked[i] := entries[e].parked[i + 1];
        endif;
      endfor;
      entries[e].count := entries[e].count - 1;
      undefine entries[e].parked[entries[e].count];
      if entries[e].count = 0 then
        clearEntry(e);
      endif;
      replayed := true;
    endif;
  endfor;

  -- ports, network first so a same-cycle miss merges
  if !replayed then
    if held[0].busy then
      lookup(0, held[0].qpn);
    elsif netNew != QPS then
      lookup(0, netNew);
    endif;
    if held[1].busy then
      lookup(1, held[1].qpn);
    elsif locNew != QPS then
      lookup(1, locNew);
    endif;
  else
    if netNew != QPS then held[0].busy := true; held[0].qpn := netNew; endif;
    if locNew != QPS then held[1].busy := true; held[1].qpn := locNew; endif;
  endif;

  -- victims see this cycle's pins; fills wait for a writeback of the same QP
  for e: entry_t do
    if entries[e].st = EVictim then
      chooseVictim(e);
    elsif entries[e].st = EWriteback & !wbBusy[entries[e].qpn] then
      entries[e].fill := mem[entries[e].qpn];
      entries[e].st := EFill;
    endif;
  endfor;
end;
end;
end;
end;
end;

-- keep the finished state from reading as a deadlock
rule "rest"
  forall q: qp_t do finished[q] = ITEMS end
==>
begin
  rest := !rest;
end;

------------------------------------------------------------------------
-- start
------------------------------------------------------------------------

ruleset n: 1..ENTRIES do
startstate "reset"
begin
  for s: slot_t do
    slots[s].valid := false;
    undefine slots[s].qpn;
    undefine slots[s].val;
    slots[s].pins := 0;
  endfor;
  for e: entry_t do
    clearEntry(e);
  endfor;
  nEntries := n;
  for q: qp_t do
    mem[q] := 0;
    wbBusy[q] := false;
    undefine wbVal[q];
    arrived[q] := 0;
    finished[q] := 0;
  endfor;
  for p: port_t do
    held[p].busy := false;
    undefine held[p].qpn;
  endfor;
  undefine iq;
  nIq := 0;
  rd.busy := false;
  undefine rd.it;
  ex.busy := false;
  undefine ex.it;
  wr.busy := false;
  undefine wr.it;
  rest := false;
end;
end;

------------------------------------------------------------------------
-- properties
------------------------------------------------------------------------

function inFlight(q: qp_t): seq_t;
var n: seq_t;
begin
  n := 0;
  for i := 0 to IQ - 1 do
    if i < nIq then
      if iq[i].qpn = q then n := n + 1; endif;
    endif;
  endfor;
  if rd.busy then if rd.it.qpn = q then n := n + 1; endif; endif;
  if ex.busy then if ex.it.qpn = q then n := n + 1; endif; endif;
  if wr.busy then if wr.it.qpn = q then n := n + 1; endif; endif;
  for e: entry_t do
    if entries[e].st != EFree then
      if entries[e].qpn = q then n := n + entries[e].count; endif;
    endif;
  endfor;
  return n;
end;

invariant "no item lost or duplicated"
  forall q: qp_t do arrived[q] = finished[q] + inFlight(q) end;

invariant "pinned or reserved slot keeps its tag"
  forall s: slot_t do
    (slots[s].pins > 0 -> slots[s].valid)
  end;

invariant "one wait entry per QP"
  forall e: entry_t do forall f: entry_t do
    (e != f & entries[e].st != EFree & entries[f].st != EFree) -> entries[e].qpn != entries[f].qpn
  end end;

invariant "replaying entry owns a valid slot"
  forall e: entry_t do
    entries[e].st = EReplay ->
      (slots[entries[e].slot].valid & slots[entries[e].slot].qpn = entries[e].qpn)
  end;

liveness "every item finishes"
  forall q: qp_t do finished[q] = ITEMS end;

cover "both ports holding an item" held[0].busy & held[1].busy;
cover "item parked on a valid tag"
  exists e: entry_t do entries[e].st = EReplay & entries[e].count = ITEMS end;
cover "fill waits for writeback"
  exists e: entry_t do entries[e].st = EWriteback & wbBusy[entries[e].qpn] end;
