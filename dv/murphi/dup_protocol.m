-- =============================================================================
-- dup_protocol.m : duplicate table contract at message level
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  NSEQ     : 8;       -- 3-bit sequence numbers
  HALF     : 4;       -- ahead when 1 <= s - top < HALF
  WIN      : 2;       -- window bits, also the skew bound in frames
  AHEAD    : 3;       -- ring source runs at most this far past its oldest open number
  IL_AHEAD : 2;       -- the same in the interlink and skew runs
  NCOMMIT  : 2;
  NSETTLE  : 4;
  NSUPP    : 1;
  NHELD    : 1;       -- deferred frames a port holds
  OWN_GOOD : true;    -- a LOOKUP also checks its own port's committing frame
  YNEW     : 6;       -- number of the node's newest frame of its own source
  YGAP     : 2;
  NDEF     : 2;       -- deferred interlink frames open at once
  NILGEN   : 4;       -- generations of interlink LOOKUPs
  ILMAX    : 2;       -- interlink copies per run

  -- choices the model checks; each false variant fails (section 10.1 of the
  -- datasheet)
  IL_ALL   : true;    -- a deferred interlink frame waits for every pending ring copy
  IL_CMP   : true;    -- a ring LOOKUP compares the deferred interlink frame
  NO_STALE : true;    -- a frame judged stale queues no COMMIT and is never waited on
  IL_HELD  : true;    -- an interlink LOOKUP compares the deferred interlink frames

type
  seq_t    : 0..NSEQ-1;
  port_t   : 0..1;    -- 0 ring A, 1 ring B
  sport_t  : 0..2;    -- settlement port, 2 the interlink
  src_t    : 0..1;    -- 0 ring source, 1 source the node sends in (MARK)
  gen_t    : 0..1;
  igen_t   : 0..NILGEN-1;
  def_t    : 0..NDEF-1;
  bit_t    : 0..WIN-1;
  off_t    : 0..AHEAD;
  vd_t     : enum { V_NEW, V_DUP, V_STALE, V_DEFER };
  fst_t    : enum { F_IDLE, F_ISSUED, F_ANSWERED };
  -- time since the last refresh against the skew time: young, in the
  -- unit where either verdict is allowed, or old
  age_t    : enum { A_YOUNG, A_EDGE, A_OLD };
  ist_t    : enum { I_IDLE, I_WAIT, I_REC };
  qst_t    : enum { Q_WAIT, Q_SEND, Q_DROP };

  entry_t : record
    valid : boolean;
    top   : seq_t;
    rx    : array [port_t] of array [bit_t] of boolean;
    age   : age_t;
    far   : boolean;   -- top is far from every number held, after a sparse source's jump
  end;

  pend_t : record
    valid : boolean;
    src   : src_t;
    seq   : seq_t;
    gen   : gen_t;
    stale : boolean;   -- judged stale, so nothing waits on it
    swept : boolean;   -- looked up before a sweep restart, never committed
  end;

  commit_t : record
    port  : port_t;
    src   : src_t;
    seq   : seq_t;
    fresh : boolean;   -- queued after the last issue, so the arbiter has not seen it
  end;

  settle_t : record
    port : sport_t;
    gen  : igen_t;
    ok   : boolean;
  end;

  supp_t : record
    valid : boolean;
    port  : port_t;
    src   : src_t;
    seq   : seq_t;
  end;

  frame_t : record
    st    : fst_t;
    src   : src_t;
    seq   : seq_t;
    vd    : vd_t;
    wport : port_t;
    wgen  : gen_t;
    fz    : boolean;   -- judged stale in the unit where restart was also allowed
  end;

  -- the table's register of a deferred interlink frame
  il_t : record
    st    : ist_t;
    seq   : seq_t;
    wait  : array [port_t] of boolean;
    taken : boolean;
    gen   : igen_t;
    norec : boolean;   -- settled after a sweep restart, so never recorded
  end;

  -- interlink frame in the forwarding unit, waiting to leave in frame order
  ilq_t : record
    st  : qst_t;
    seq : seq_t;
    gen : igen_t;
  end;

  held_t : record
    valid : boolean;
    src   : src_t;
    seq   : seq_t;
    ok    : boolean;
    wport : port_t;
    wgen  : gen_t;
  end;

  -- ghost record of one open ring number
  num_t : record
    deliv    : 0..1;
    okany    : boolean;
    open     : 0..4;
  end;

  -- the one ring copy that goes round the ring and comes back
  circ_t : record
    st    : enum { C_NONE, C_ARMED, C_USED };
    port  : port_t;
    seq   : seq_t;
    lost  : boolean;    -- its suppression entry was replaced meanwhile
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  tbl      : array [src_t] of entry_t;
  pend     : array [port_t] of pend_t;
  gen      : array [port_t] of gen_t;
  cq       : array [0..NCOMMIT-1] of commit_t;
  cq_n     : 0..NCOMMIT;
  sq       : array [0..NSETTLE-1] of settle_t;
  sq_n     : 0..NSETTLE;
  supp     : array [0..NSUPP-1] of supp_t;
  supp_ptr : 0..NSUPP-1;
  fr       : array [port_t] of frame_t;
  held     : array [port_t] of held_t;   -- deferred frame waiting for a settlement

  -- ring source: numbers are kept relative to the oldest open one, which is
  -- always 0, so one situation at different numbers is one state
  nxt      : array [port_t] of off_t;
  num      : array [seq_t] of num_t;
  circ     : circ_t;

  -- interlink: table registers, frames held by the forwarding unit, numbers used
  il       : array [def_t] of il_t;
  ilq      : array [def_t] of ilq_t;
  ilq_n    : 0..NDEF;
  il_used  : array [seq_t] of boolean;
  il_left  : 0..ILMAX;
  swept    : boolean;   -- one sweep restart per interlink run
  il_floor : off_t;     -- interlink copies below it were lost in the sweep

  -- one run follows either a ring source or a source the node sends in,
  -- because the two share nothing in the table and their product is large
  ring     : boolean;
  il_on    : boolean;   -- ring run with the interlink requester
  skew_on  : boolean;   -- ring run with the skew time and a sparse source
  danp     : boolean;   -- LAN lookups final at issue

  -- local source: next number and copies still to come back
  yret     : array [seq_t] of array [port_t] of boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a - b + NSEQ) % NSEQ;
end;

function ahead(e : entry_t; s : seq_t) : boolean;
begin
  return !e.far & diff(s, e.top) >= 1 & diff(s, e.top) < HALF;
end;

function inwin(e : entry_t; s : seq_t) : boolean;
begin
  return !e.far & diff(e.top, s) < WIN;
end;

function other(p : port_t) : port_t;
begin
  return 1 - p;
end;

function reach() : off_t;
begin
  if il_on | skew_on then return IL_AHEAD; else return AHEAD; endif;
end;

function youngest_off() : off_t;
begin
  if nxt[0] > nxt[1] then return nxt[0]; else return nxt[1]; endif;
end;

-- one past the newest number seen on any path, the interlink included
function newest() : 0..NSEQ;
var n : 0..NSEQ;
begin
  n := youngest_off();
  for t : seq_t do
    if il_used[t] & t + 1 > n then n := t + 1; endif;
  endfor;
  return n;
end;

-- a copy coming back must not look ahead of the newest number sent
function yroom(s : seq_t) : boolean;
begin
  for o : seq_t do
    if (yret[o][0] | yret[o][1]) & diff(s, o) > HALF then return false; endif;
  endfor;
  for p : port_t do
    if fr[p].st != F_IDLE & fr[p].src = 1 & diff(s, fr[p].seq) > HALF then return false; endif;
  endfor;
  for i : 0..NCOMMIT-1 do
    if i < cq_n & cq[i].src = 1 & diff(s, cq[i].seq) > HALF then return false; endif;
  endfor;
  return true;
end;

function yopen() : 0..NSEQ;
var n : 0..NSEQ;
begin
  n := 0;
  for s : seq_t do
    if yret[s][0] | yret[s][1] then n := n + 1; endif;
  endfor;
  return n;
end;

-- a deferred or unrecorded interlink frame holds the number
function il_holds(s : seq_t) : boolean;
begin
  for k : def_t do
    if il[k].st != I_IDLE & il[k].seq = s then return true; endif;
  endfor;
  return false;
end;

function il_idle() : boolean;
begin
  for k : def_t do
    if il[k].st != I_IDLE then return false; endif;
  endfor;
  return ilq_n = 0;
end;

function il_free() : 0..NDEF;
begin
  for k : def_t do
    if il[k].st = I_IDLE then return k; endif;
  endfor;
  return NDEF;
end;

procedure clear_il(k : def_t);
begin
  il[k].st := I_IDLE; il[k].seq := 0; il[k].taken := false; il[k].gen := 0; il[k].norec := false;
  for q : port_t do il[k].wait[q] := false; endfor;
end;

function behind(e : entry_t; s : seq_t) : boolean;
begin
  return e.valid & !ahead(e, s) & !inwin(e, s);
end;

-- COMMIT, MARK and the interlink's write on the table. A number behind the
-- window restarts it when the entry is old, and changes nothing otherwise.
procedure apply(src : src_t; s : seq_t; mark : boolean; p : port_t);
var d : seq_t;
var e : entry_t;
begin
  e := tbl[src];
  if !e.valid | (behind(e, s) & e.age = A_OLD) then
    e.valid := true;
    e.top := s;
    e.far := false;
    for q : port_t do for i : bit_t do e.rx[q][i] := false; endfor; endfor;
  endif;

  if ahead(e, s) then
    d := diff(s, e.top);
    for q : port_t do
      for i := WIN - 1 to 0 by -1 do
        if i >= d then e.rx[q][i] := e.rx[q][i - d]; else e.rx[q][i] := false; endif;
      endfor;
    endfor;
    e.top := s;
  endif;

  if inwin(e, s) then
    if mark then
      e.rx[0][diff(e.top, s)] := true;
      e.rx[1][diff(e.top, s)] := true;
    else
      e.rx[p][diff(e.top, s)] := true;
    endif;
    e.age := A_YOUNG;
  endif;
  tbl[src] := e;
end;

-- every issue lets the arbiter see the commits queued before it
procedure issued();
begin
  for i : 0..NCOMMIT-1 do
    if i < cq_n then cq[i].fresh := false; endif;
  endfor;
end;

function commit_waiting() : boolean;
begin
  for i : 0..NCOMMIT-1 do
    if i < cq_n & !cq[i].fresh then return true; endif;
  endfor;
  return false;
end;

-- the pipeline issues a port's COMMIT and broadcasts its settlement
-- before that port's next verdict, so its next fate never finds them queued
function port_queued(p : port_t) : boolean;
begin
  for i : 0..NCOMMIT-1 do
    if i < cq_n & cq[i].port = p then return true; endif;
  endfor;
  for i : 0..NSETTLE-1 do
    if i < sq_n & sq[i].port = p then return true; endif;
  endfor;
  return false;
end;

function waited(q : port_t; g : gen_t) : boolean;
begin
  for p : port_t do
    if fr[p].st != F_IDLE & fr[p].vd = V_DEFER & fr[p].wport = q & fr[p].wgen = g then return true; endif;
    for k : 0..NHELD-1 do
      if held[p].valid & held[p].wport = q & held[p].wgen = g then return true; endif;
    endfor;
  endfor;
  return false;
end;

procedure deliver(src : src_t; s : seq_t);
begin
  if src = 1 then error "frame sent in by the node delivered back"; endif;
  if num[s].deliv = 1 then error "ring number delivered or injected twice"; endif;
  num[s].deliv := 1;
end;

procedure close(src : src_t; s : seq_t);
begin
  if src = 0 then
    if num[s].open = 0 then error "ring copy closed twice"; endif;
    num[s].open := num[s].open - 1;
  endif;
end;

-- The table's 4-bit generation never names two open interlink frames, so
-- the model takes the lowest value not in use, which keeps one situation one
-- state.
function il_newgen() : igen_t;
var used : boolean;
begin
  for g : igen_t do
    used := false;
    for k : def_t do
      if il[k].st != I_IDLE & il[k].gen = g then used := true; endif;
      if k < ilq_n & ilq[k].st = Q_WAIT & ilq[k].gen = g then used := true; endif;
    endfor;
    for i : 0..NSETTLE-1 do
      if i < sq_n & sq[i].port = 2 & sq[i].gen = g then used := true; endif;
    endfor;
    if !used then return g; endif;
  endfor;
  error "no free interlink generation";
  return 0;
end;

-- decided interlink frames leave from the head of the queue, in frame order
procedure il_drain();
begin
  while ilq_n > 0 & ilq[0].st != Q_WAIT do
    if ilq[0].st = Q_SEND then deliver(0, ilq[0].seq); endif;
    close(0, ilq[0].seq);
    for i : def_t do
      if i < NDEF - 1 then ilq[i] := ilq[i + 1]; endif;
    endfor;
    ilq[NDEF - 1].st := Q_WAIT; ilq[NDEF - 1].seq := 0; ilq[NDEF - 1].gen := 0;
    ilq_n := ilq_n - 1;
  endwhile;
end;

-- LOOKUP: verdict, forward flag and in-flight register
procedure lookup(p : port_t; src : src_t; s : seq_t; arm : boolean);
var e : entry_t;
var vd : vd_t;
var fwd : boolean;
var win : boolean;
var q : port_t;
begin
  e := tbl[src];
  win := false;
  fr[p].fz := false;
  if !e.valid then
    vd := V_NEW;
  elsif ahead(e, s) then
    vd := V_NEW;
  elsif inwin(e, s) then
    win := true;
    if e.rx[0][diff(e.top, s)] | e.rx[1][diff(e.top, s)] then vd := V_DUP; else vd := V_NEW; endif;
  elsif e.age = A_OLD then
    vd := V_NEW;
  else
    vd := V_STALE;
    fr[p].fz := e.age = A_EDGE;
  endif;

  fwd := true;
  if win then
    if e.rx[p][diff(e.top, s)] then fwd := false; endif;
  endif;
  for i : 0..NSUPP-1 do
    if supp[i].valid & supp[i].port = p & supp[i].src = src & supp[i].seq = s then fwd := false; endif;
  endfor;
  if vd = V_STALE then fwd := false; endif;

  -- in-flight registers of the other port, then committing frames
  q := other(p);
  fr[p].wport := q;
  fr[p].wgen := 0;
  if vd = V_NEW then
    if pend[q].valid & (!pend[q].stale | !NO_STALE) & pend[q].src = src & pend[q].seq = s then
      vd := V_DEFER;
      fr[p].wgen := pend[q].gen;
    endif;
    for i : 0..NCOMMIT-1 do
      if i < cq_n & cq[i].src = src & cq[i].seq = s & (cq[i].port != p | OWN_GOOD) then
        vd := V_DUP;
      endif;
    endfor;
  endif;
  if OWN_GOOD then
    for i : 0..NCOMMIT-1 do
      if i < cq_n & cq[i].port = p & cq[i].src = src & cq[i].seq = s then fwd := false; endif;
    endfor;
  endif;

  -- a deferred or unrecorded interlink frame has taken the number, or a ring
  -- copy pending at its LOOKUP will
  if IL_CMP & vd != V_STALE & src = 0 & il_holds(s) then
    vd := V_DUP;
    fwd := false;
  endif;

  -- forwarding checks
  if fwd & src = 1 then error "frame sent in by the node forwarded again"; endif;
  if arm & fwd & circ.st = C_NONE then
    circ.st := C_ARMED; circ.port := p; circ.seq := s; circ.lost := false;
  elsif circ.st = C_ARMED & circ.port = p & circ.seq = s & src = 0 then
    -- second pass of the circulating copy
    if fwd & !circ.lost then error "ring frame forwarded twice in one direction"; endif;
    circ.st := C_USED;
  endif;

  -- only a DEFER can change before it is returned, so the others are
  -- returned at once to keep the model small
  if vd = V_DEFER then fr[p].st := F_ISSUED; else fr[p].st := F_ANSWERED; endif;
  fr[p].src := src;
  fr[p].seq := s;
  fr[p].vd := vd;
  gen[p] := (gen[p] + 1) % 2;
  pend[p].valid := true;
  pend[p].src := src;
  pend[p].seq := s;
  pend[p].gen := gen[p];
  pend[p].stale := vd = V_STALE;
  pend[p].swept := false;
  issued();
end;

-- DANP: a LAN frame is looked up at its end, good, and the LOOKUP is final
procedure lookup_final(p : port_t; s : seq_t);
var e : entry_t;
var vd : vd_t;
var edge : boolean;
begin
  e := tbl[0];
  edge := false;
  if !e.valid | ahead(e, s) then
    vd := V_NEW;
  elsif inwin(e, s) then
    if e.rx[0][diff(e.top, s)] | e.rx[1][diff(e.top, s)] then vd := V_DUP; else vd := V_NEW; endif;
  elsif e.age = A_OLD then
    vd := V_NEW;
  else
    vd := V_STALE;
    edge := e.age = A_EDGE;
  endif;
  if !edge then num[s].okany := true; endif;
  if vd = V_NEW then
    apply(0, s, false, p);
    deliver(0, s);
  endif;
  issued();
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
-- runs: 0 the node's own source, 1 ring source with a copy that comes round
-- again, 2 ring source with the interlink and a sweep restart, 3 ring source
-- with the skew time, 4 DANP LAN source with the skew time
ruleset r : 0..4 do
startstate
begin
  ring := r != 0;
  il_on := r = 2;
  skew_on := r >= 3;
  danp := r = 4;
  for s : src_t do
    tbl[s].valid := false;
    tbl[s].top := 0;
    tbl[s].age := A_YOUNG;
    tbl[s].far := false;
    for q : port_t do for i : bit_t do tbl[s].rx[q][i] := false; endfor; endfor;
  endfor;
  for p : port_t do
    pend[p].valid := false; pend[p].src := 0; pend[p].seq := 0; pend[p].gen := 0;
    pend[p].stale := false; pend[p].swept := false;
    gen[p] := 0;
    fr[p].st := F_IDLE; fr[p].src := 0; fr[p].seq := 0; fr[p].vd := V_NEW;
    fr[p].wport := 0; fr[p].wgen := 0; fr[p].fz := false;
    for k : 0..NHELD-1 do
      held[p].valid := false; held[p].src := 0; held[p].seq := 0;
      held[p].ok := false; held[p].wport := 0; held[p].wgen := 0;
    endfor;
    nxt[p] := 0;
  endfor;
  for i : 0..NCOMMIT-1 do
    cq[i].port := 0; cq[i].src := 0; cq[i].seq := 0; cq[i].fresh := false;
  endfor;
  cq_n := 0;
  for i : 0..NSETTLE-1 do sq[i].port := 0; sq[i].gen := 0; sq[i].ok := false; endfor;
  sq_n := 0;
  for i : 0..NSUPP-1 do supp[i].valid := false; supp[i].port := 0; supp[i].src := 0; supp[i].seq := 0; endfor;
  supp_ptr := 0;
  for s : seq_t do
    num[s].deliv := 0; num[s].okany := false; num[s].open := 0;
    for q : port_t do yret[s][q] := false; endfor;
    il_used[s] := false;
  endfor;
  circ.st := C_NONE; circ.port := 0; circ.seq := 0; circ.lost := false;
  for k : def_t do
    clear_il(k);
    ilq[k].st := Q_WAIT; ilq[k].seq := 0; ilq[k].gen := 0;
  endfor;
  ilq_n := 0;
  if r = 2 then il_left := ILMAX; else il_left := 0; endif;
  swept := false;
  il_floor := 0;
end;
endruleset;

-- -----------------------------------------------------------------------------
-- Ring source: copies arrive in order on each port, skew at most WIN frames
-- -----------------------------------------------------------------------------
-- arm picks the copy that will also come round the ring a second time. The
-- message model treats both ports alike, so that copy is taken on ring A.
ruleset p : port_t; arm : boolean do
  rule "ring copy looked up"
    fr[p].st = F_IDLE & !commit_waiting() & ring & !danp & nxt[p] < reach() & nxt[p] < nxt[other(p)] + WIN &
    (!arm | (p = 0 & circ.st = C_NONE & !skew_on & !il_on))
  ==>
  var s : seq_t;
  begin
    s := nxt[p];
    num[s].open := num[s].open + 1;
    nxt[p] := nxt[p] + 1;
    lookup(p, 0, s, arm);
  end;
endruleset;

-- a bad LAN frame takes no LOOKUP, so it is a lost copy
ruleset p : port_t do
  rule "LAN copy looked up"
    danp & nxt[p] < AHEAD & nxt[p] < nxt[other(p)] + WIN
  ==>
  var s : seq_t;
  begin
    s := nxt[p];
    nxt[p] := nxt[p] + 1;
    lookup_final(p, s);
  end;
endruleset;

ruleset p : port_t do
  rule "ring copy lost"
    ring & nxt[p] < reach() & nxt[p] < nxt[other(p)] + WIN
  ==>
  begin
    nxt[p] := nxt[p] + 1;
  end;

  -- the armed copy comes back on the same port, as late as the skew allows
  rule "ring copy seen again"
    fr[p].st = F_IDLE & !commit_waiting() & ring & circ.st = C_ARMED & circ.port = p &
    circ.seq + WIN >= newest()
  ==>
  begin
    num[circ.seq].open := num[circ.seq].open + 1;
    lookup(p, 0, circ.seq, false);
  end;
endruleset;

rule "ring number closed"
  ring & nxt[0] > 0 & nxt[1] > 0 & num[0].open = 0
==>
begin
  if num[0].okany & num[0].deliv = 0 then error "intact ring frame never delivered"; endif;
  for i : 0..NSUPP-1 do
    if supp[i].valid & supp[i].src = 0 & supp[i].seq = 0 then
      supp[i].valid := false; supp[i].port := 0; supp[i].src := 0; supp[i].seq := 0;
    endif;
  endfor;

  -- renumber so that the next open number is 0
  for s : seq_t do
    if s < NSEQ - 1 then num[s] := num[s + 1]; endif;
  endfor;
  num[NSEQ - 1].deliv := 0; num[NSEQ - 1].okany := false; num[NSEQ - 1].open := 0;
  for s : seq_t do
    if s < NSEQ - 1 then il_used[s] := il_used[s + 1]; endif;
  endfor;
  il_used[NSEQ - 1] := false;
  for k : def_t do
    if il[k].st != I_IDLE then il[k].seq := diff(il[k].seq, 1); endif;
    if k < ilq_n then ilq[k].seq := diff(ilq[k].seq, 1); endif;
  endfor;
  if tbl[0].valid then tbl[0].top := diff(tbl[0].top, 1); endif;
  for p : port_t do
    if pend[p].valid & pend[p].src = 0 then pend[p].seq := diff(pend[p].seq, 1); endif;
    if fr[p].st != F_IDLE & fr[p].src = 0 then fr[p].seq := diff(fr[p].seq, 1); endif;
    for k : 0..NHELD-1 do
      if held[p].valid & held[p].src = 0 then held[p].seq := diff(held[p].seq, 1); endif;
    endfor;
  endfor;
  for i : 0..NCOMMIT-1 do
    if i < cq_n & cq[i].src = 0 then cq[i].seq := diff(cq[i].seq, 1); endif;
  endfor;
  for i : 0..NSUPP-1 do
    if supp[i].valid & supp[i].src = 0 then supp[i].seq := diff(supp[i].seq, 1); endif;
  endfor;
  if circ.st = C_ARMED then
    if circ.seq = 0 then
      circ.st := C_USED; circ.port := 0; circ.seq := 0; circ.lost := false;
    else
      circ.seq := circ.seq - 1;
    endif;
  endif;
  nxt[0] := nxt[0] - 1;
  nxt[1] := nxt[1] - 1;
  if il_floor > 0 then il_floor := il_floor - 1; endif;
end;

-- -----------------------------------------------------------------------------
-- Local source: MARK, then copies come back on both ports, maybe late
-- -----------------------------------------------------------------------------
-- The node's numbers skip one between frames of this source, so the older of
-- two open numbers is behind the window when its copies come back. The new
-- number is always YNEW and the older ones are renumbered after each MARK.
procedure yshift();
begin
  for s : seq_t do
    for q : port_t do
      if s < NSEQ - YGAP then yret[s][q] := yret[s + YGAP][q]; else yret[s][q] := false; endif;
    endfor;
  endfor;
  if tbl[1].valid then tbl[1].top := diff(tbl[1].top, YGAP); endif;
  for p : port_t do
    if pend[p].valid & pend[p].src = 1 then pend[p].seq := diff(pend[p].seq, YGAP); endif;
    if fr[p].st != F_IDLE & fr[p].src = 1 then fr[p].seq := diff(fr[p].seq, YGAP); endif;
    if held[p].valid & held[p].src = 1 then held[p].seq := diff(held[p].seq, YGAP); endif;
  endfor;
  for i : 0..NCOMMIT-1 do
    if i < cq_n & cq[i].src = 1 then cq[i].seq := diff(cq[i].seq, YGAP); endif;
  endfor;
  for i : 0..NSUPP-1 do
    if supp[i].valid & supp[i].src = 1 then supp[i].seq := diff(supp[i].seq, YGAP); endif;
  endfor;
end;

rule "frame sent into the ring"
  !ring & !commit_waiting() & yopen() < 2 & yroom(YNEW)
==>
begin
  apply(1, YNEW, true, 0);
  yret[YNEW][0] := true;
  yret[YNEW][1] := true;
  yshift();
  issued();
end;

ruleset p : port_t; s : seq_t do
  -- one of the two copies comes back, on either port, to keep the model small
  rule "sent frame comes back"
    !ring & fr[p].st = F_IDLE & !commit_waiting() & yret[s][p]
  ==>
  begin
    yret[s][0] := false;
    yret[s][1] := false;
    lookup(p, 1, s, false);
  end;

endruleset;

-- -----------------------------------------------------------------------------
-- Table side: verdicts, COMMIT, settlements
-- -----------------------------------------------------------------------------
ruleset p : port_t do
  rule "verdict returned"
    fr[p].st = F_ISSUED
  ==>
  begin
    fr[p].st := F_ANSWERED;
  end;
endruleset;

ruleset i : 0..NCOMMIT-1 do
  rule "COMMIT issued"
    i < cq_n
  ==>
  begin
    apply(cq[i].src, cq[i].seq, false, cq[i].port);
    for k : 0..NCOMMIT-2 do
      if k >= i then cq[k] := cq[k + 1]; endif;
    endfor;
    cq[NCOMMIT - 1].port := 0; cq[NCOMMIT - 1].src := 0; cq[NCOMMIT - 1].seq := 0;
    cq[NCOMMIT - 1].fresh := false;
    cq_n := cq_n - 1;
    issued();
  end;
endruleset;

rule "settlement broadcast"
  sq_n > 0
==>
var st : settle_t;
var found : boolean;
begin
  st := sq[0];
  for k : 0..NSETTLE-2 do sq[k] := sq[k + 1]; endfor;
  sq[NSETTLE - 1].port := 0; sq[NSETTLE - 1].gen := 0; sq[NSETTLE - 1].ok := false;
  sq_n := sq_n - 1;

  -- a DEFER not yet returned is answered resolved instead, and one that
  -- was returned before its frame's fate takes the outcome directly
  -- the interlink frame held by the forwarding unit
  if st.port = 2 then
    found := false;
    for i : def_t do
      if i < ilq_n & ilq[i].st = Q_WAIT & ilq[i].gen = st.gen then
        if found then error "one settlement for two interlink frames"; endif;
        found := true;
        if st.ok then ilq[i].st := Q_DROP; else ilq[i].st := Q_SEND; endif;
      endif;
    endfor;
    if !found then error "interlink settlement that no frame waits for"; endif;
    il_drain();
  endif;

  for p : port_t do
    if fr[p].st != F_IDLE & fr[p].vd = V_DEFER & fr[p].wport = st.port & fr[p].wgen = st.gen then
      if st.ok then fr[p].vd := V_DUP; else fr[p].vd := V_NEW; endif;
    endif;
    for k : 0..NHELD-1 do
      if held[p].valid & held[p].wport = st.port & held[p].wgen = st.gen then
        if !st.ok & held[p].ok then deliver(held[p].src, held[p].seq); endif;
        close(held[p].src, held[p].seq);
        held[p].valid := false; held[p].src := 0; held[p].seq := 0;
        held[p].ok := false; held[p].wport := 0; held[p].wgen := 0;
      endif;
    endfor;

  endfor;
end;

-- -----------------------------------------------------------------------------
-- Forwarding unit: fate of each answered frame
-- -----------------------------------------------------------------------------
ruleset p : port_t; ok : boolean do
  rule "fate"
    fr[p].st = F_ANSWERED & !port_queued(p) & (fr[p].vd != V_DEFER | !held[p].valid)
  ==>
  var k : 0..NHELD;
  var s : seq_t;
  var src : src_t;
  var sw : boolean;
  begin
    src := fr[p].src;
    s := fr[p].seq;
    if !pend[p].valid then error "fate with no frame in flight"; endif;
    sw := pend[p].swept;

    pend[p].valid := false;
    pend[p].src := 0; pend[p].seq := 0; pend[p].gen := 0; pend[p].stale := false; pend[p].swept := false;
    if ok & (fr[p].vd != V_STALE | !NO_STALE) & !sw then
      if cq_n = NCOMMIT then error "commit queue overflow"; endif;
      cq[cq_n].port := p; cq[cq_n].src := src; cq[cq_n].seq := s; cq[cq_n].fresh := true;
      cq_n := cq_n + 1;
    endif;
    if ok & src = 0 & !fr[p].fz then num[s].okany := true; endif;
    if ok then
    else
      if supp[supp_ptr].valid & supp[supp_ptr].src = 0 then
        if circ.st = C_ARMED & circ.port = supp[supp_ptr].port & circ.seq = supp[supp_ptr].seq then
          circ.lost := true;
        endif;
      endif;
      supp[supp_ptr].valid := true;
      supp[supp_ptr].port := p;
      supp[supp_ptr].src := src;
      supp[supp_ptr].seq := s;
      supp_ptr := (supp_ptr + 1) % NSUPP;
    endif;
    -- the deferred interlink frame waits for this frame
    for j : def_t do
      if il[j].st = I_WAIT & il[j].wait[p] then
        il[j].wait[p] := false;
        if ok then il[j].taken := true; endif;
        if il[j].taken | (!il[j].wait[0] & !il[j].wait[1]) then
          if sq_n = NSETTLE then error "settlement queue overflow"; endif;
          sq[sq_n].port := 2; sq[sq_n].gen := il[j].gen; sq[sq_n].ok := il[j].taken;
          sq_n := sq_n + 1;
          if il[j].taken | il[j].norec then clear_il(j); else il[j].st := I_REC; endif;
        endif;
      endif;
    endfor;

    -- a settlement that no frame waits for changes nothing, so it is
    -- broadcast at once
    if waited(p, gen[p]) then
      if sq_n = NSETTLE then error "settlement queue overflow"; endif;
      sq[sq_n].port := p; sq[sq_n].gen := gen[p]; sq[sq_n].ok := ok;
      sq_n := sq_n + 1;
    endif;

    -- delivery to the interlink
    if fr[p].vd = V_NEW then
      if ok then deliver(src, s); endif;
      close(src, s);
    elsif fr[p].vd = V_DEFER then
      k := NHELD;
      for i := NHELD - 1 to 0 by -1 do
        if !held[p].valid then k := i; endif;
      endfor;
      if k = NHELD then error "no room to hold a deferred frame"; endif;
      held[p].valid := true;
      held[p].src := src;
      held[p].seq := s;
      held[p].ok := ok;
      held[p].wport := fr[p].wport;
      held[p].wgen := fr[p].wgen;
    else
      close(src, s);
    endif;

    fr[p].st := F_IDLE; fr[p].src := 0; fr[p].seq := 0; fr[p].vd := V_NEW;
    fr[p].wport := 0; fr[p].wgen := 0; fr[p].fz := false;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Interlink: copies of ring numbers in order, ended good, looked up in the
-- MARK place, several deferred at once
-- -----------------------------------------------------------------------------
-- A number may come twice from the interlink, and later numbers may be looked
-- up while earlier ones are deferred. Copies older than the sweep are lost.
ruleset s : seq_t do
  rule "interlink copy looked up"
    il_left > 0 & !commit_waiting() & ilq_n < NDEF & s < IL_AHEAD &
    s >= il_floor &
    s <= youngest_off() & s + WIN >= newest() & s < nxt[0] + WIN & s < nxt[1] + WIN &
    forall t : seq_t do t <= s | !il_used[t] endforall
  ==>
  var e : entry_t;
  var vd : vd_t;
  var w : array [port_t] of boolean;
  var k : 0..NDEF;
  var g : igen_t;
  begin
    il_used[s] := true;
    il_left := il_left - 1;
    e := tbl[0];
    if !e.valid | ahead(e, s) then
      vd := V_NEW;
    elsif inwin(e, s) then
      if e.rx[0][diff(e.top, s)] | e.rx[1][diff(e.top, s)] then vd := V_DUP; else vd := V_NEW; endif;
    elsif e.age = A_OLD then
      vd := V_NEW;
    else
      vd := V_STALE;
    endif;
    -- a copy judged stale in the unit where either verdict is allowed counts as lost
    if !(vd = V_STALE & e.age = A_EDGE) then num[s].okany := true; endif;

    for q : port_t do w[q] := false; endfor;
    if vd = V_NEW then
      for i : 0..NCOMMIT-1 do
        if i < cq_n & cq[i].src = 0 & cq[i].seq = s then vd := V_DUP; endif;
      endfor;
    endif;
    if vd = V_NEW & IL_HELD & il_holds(s) then vd := V_DUP; endif;
    if vd = V_NEW then
      for q : port_t do
        if pend[q].valid & (!pend[q].stale | !NO_STALE) & pend[q].src = 0 & pend[q].seq = s then
          w[q] := true;
          vd := V_DEFER;
        endif;
      endfor;
      if !IL_ALL & w[0] then w[1] := false; endif;
    endif;

    num[s].open := num[s].open + 1;
    ilq[ilq_n].seq := s;
    ilq[ilq_n].gen := 0;
    if vd = V_NEW then
      apply(0, s, true, 0);
      ilq[ilq_n].st := Q_SEND;
    elsif vd = V_DEFER then
      k := il_free();
      if k = NDEF then error "no free register for a deferred interlink frame"; endif;
      g := il_newgen();
      il[k].st := I_WAIT; il[k].seq := s; il[k].taken := false; il[k].gen := g;
      il[k].norec := false;
      for q : port_t do il[k].wait[q] := w[q]; endfor;
      ilq[ilq_n].st := Q_WAIT;
      ilq[ilq_n].gen := g;
    else
      ilq[ilq_n].st := Q_DROP;
    endif;
    ilq_n := ilq_n + 1;
    il_drain();
    issued();
  end;
endruleset;

-- record writes of frames settled to be sent, in any order
ruleset k : def_t do
  rule "interlink frame recorded"
    il[k].st = I_REC & !commit_waiting()
  ==>
  begin
    apply(0, il[k].seq, true, 0);
    clear_il(k);
    issued();
  end;
endruleset;

-- A mode change: the ports are disabled, so copies not yet looked up are
-- lost. The table, COMMIT queue and suppression list are cleared. Frames in
-- flight still get their fates and settlements but are never committed, and
-- a deferred interlink frame is settled but never recorded.
rule "sweep restart"
  il_on & !swept
==>
var y : off_t;
begin
  swept := true;
  y := newest();
  nxt[0] := y;
  nxt[1] := y;
  il_floor := y;
  tbl[0].valid := false; tbl[0].top := 0; tbl[0].age := A_YOUNG; tbl[0].far := false;
  for q : port_t do for i : bit_t do tbl[0].rx[q][i] := false; endfor; endfor;
  for i : 0..NCOMMIT-1 do
    cq[i].port := 0; cq[i].src := 0; cq[i].seq := 0; cq[i].fresh := false;
  endfor;
  cq_n := 0;
  for i : 0..NSUPP-1 do supp[i].valid := false; supp[i].port := 0; supp[i].src := 0; supp[i].seq := 0; endfor;
  supp_ptr := 0;
  for p : port_t do
    if pend[p].valid then pend[p].swept := true; endif;
  endfor;
  for k : def_t do
    if il[k].st = I_REC then clear_il(k);
    elsif il[k].st = I_WAIT then il[k].norec := true;
    endif;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- Time against the skew time, and a sparse source
-- -----------------------------------------------------------------------------
-- The entry leaves A_YOUNG only when every copy of the numbers sent so far
-- has arrived and been committed, because the skew time is above the A/B
-- skew and far above a frame. A_EDGE is the unit in which the table may
-- judge either way.
rule "skew time passes"
  skew_on & tbl[0].valid & tbl[0].age != A_OLD &
  (tbl[0].age = A_EDGE |
   (nxt[0] = nxt[1] & circ.st != C_ARMED & cq_n = 0 & !pend[0].valid & !pend[1].valid &
    il_idle()))
==>
begin
  if tbl[0].age = A_YOUNG then
    tbl[0].age := A_EDGE;
    for s : seq_t do
      if s < youngest_off() then il_used[s] := true; endif;
    endfor;
  else
    tbl[0].age := A_OLD;
  endif;
end;

-- a source seen rarely comes back with a number far behind the window
rule "sparse source jumps"
  skew_on & tbl[0].valid & tbl[0].age != A_YOUNG & !tbl[0].far & newest() = 0 &
  circ.st != C_ARMED & cq_n = 0 & il_idle()
==>
begin
  tbl[0].far := true;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
-- numbers ahead of the table's top, or of a queued COMMIT, by half the space
-- or more do not occur: with 16-bit numbers they take 32,768 lost frames
function near(s : seq_t) : boolean;
begin
  return diff(AHEAD - 1, s) < HALF;
end;

assume "ring numbers stay within half the space of the table"
  (!tbl[0].valid | near(tbl[0].top) | tbl[0].far) &
  forall k : def_t do il[k].st = I_IDLE | near(il[k].seq) endforall &
  forall i : 0..NCOMMIT-1 do i >= cq_n | cq[i].src != 0 | near(cq[i].seq) endforall;

-- every frame that waits on another has that frame's settlement still to
-- come: the frame is in flight, or its settlement is queued
function coming(q : port_t; g : gen_t) : boolean;
begin
  if pend[q].valid & pend[q].gen = g then return true; endif;
  for i : 0..NSETTLE-1 do
    if i < sq_n & sq[i].port = q & sq[i].gen = g then return true; endif;
  endfor;
  return false;
end;

invariant "every deferred frame has its settlement to come"
  forall p : port_t do
    (fr[p].st = F_IDLE | fr[p].vd != V_DEFER | coming(fr[p].wport, fr[p].wgen)) &
    forall k : 0..NHELD-1 do !held[p].valid | coming(held[p].wport, held[p].wgen) endforall
  endforall &
  forall i : def_t do
    i >= ilq_n | ilq[i].st != Q_WAIT |
    exists k : def_t do il[k].st = I_WAIT & il[k].gen = ilq[i].gen endexists |
    exists j : 0..NSETTLE-1 do j < sq_n & sq[j].port = 2 & sq[j].gen = ilq[i].gen endexists
  endforall;
