-- =============================================================================
-- dup_pipeline.m : duplicate table lookup pipeline, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
-- Both banks have one set of one way, so every source shares a set in each
-- bank, and the stash has one slot. Ring lookups use source 0 and MARK uses
-- sources 1 and 2, so three sources fill the table. The interlink looks up
-- source 0 in the place it shares with MARK.
const
  NSEQ     : 4;
  HALF     : 2;
  WIN      : 2;
  NKEY     : 4;
  NLOC     : 3;       -- 0 bank 0, 1 bank 1, 2 stash
  LOC_ST   : 2;
  NGOOD    : 1;       -- committing frames per port
  URGENT   : 6;       -- ring wait that goes ahead of COMMITs and places
  ISSUE_MAX: 9;       -- ring request to issue, 5 in DANP
  DANP_MAX : 5;
  NDEF     : 4;       -- deferral registers of interlink frames
  NILGEN   : 4;

type
  seq_t    : 0..NSEQ-1;
  key_t    : 0..NKEY-1;
  port_t   : 0..1;
  rport_t  : 0..2;    -- requester: ring A, ring B, interlink
  req_t    : 0..2;    -- round robin over ring A, ring B, the interlink side
  gen_t    : 0..1;
  igen_t   : 0..NILGEN-1;
  def_t    : 0..NDEF-1;
  bit_t    : 0..WIN-1;
  loc_t    : 0..NLOC-1;
  kind_t   : enum { K_LOOKUP, K_COMMIT, K_MARK, K_SCRUB };
  vd_t     : enum { V_NEW, V_DUP, V_STALE, V_DEFER };
  res_t    : enum { R_NONE, R_OK, R_FAIL };
  env_t    : enum { E_IDLE, E_REQ, E_WAIT, E_ANS };

  entry_t : record
    valid : boolean;
    key   : key_t;
    top   : seq_t;
    rx    : array [port_t] of array [bit_t] of boolean;
    seen  : boolean;  -- coarse last-seen time, one bit
  end;

  table_t : array [loc_t] of entry_t;

  verdict_t : record
    vd    : vd_t;
    fwd   : boolean;
    wport : rport_t;
    wgen  : igen_t;
  end;

  op_t : record
    valid  : boolean;
    kind   : kind_t;
    port   : rport_t;
    key    : key_t;
    seq    : seq_t;
    fin    : boolean;      -- final at issue: the interlink, or a LAN port in DANP
    now    : boolean;      -- coarse time latched at issue
    -- stage 1 results
    hit    : array [loc_t] of boolean;
    same   : boolean;      -- previous operation updated this source
    waits  : boolean;      -- other port's frame pending
    wport  : port_t;
    wgen   : igen_t;
    res    : res_t;        -- outcome of that frame if its fate came
    good   : boolean;      -- a committing frame matches
    owngood: boolean;
    supp   : boolean;
    wmask  : array [port_t] of boolean;  -- interlink: ring copies it waits for
    taken  : boolean;      -- interlink: one of them was good
    heldhit: boolean;      -- a deferred interlink frame holds the number
    -- stage 2 results
    found  : boolean;
    loc    : loc_t;
    ent    : entry_t;
    rows   : table_t;      -- bank rows with the previous write applied
    -- expected outcome from the atomic reference
    expv   : verdict_t;
    xres   : res_t;        -- outcome of the frame the reference waits for
    xmask  : array [port_t] of boolean;  -- interlink: ring copies the reference waits for
    xtaken : boolean;
    expe   : entry_t;
  end;

  -- what the operation in stage 3 leaves for the one behind it
  last_t : record
    valid  : boolean;
    same   : boolean;      -- it was COMMIT or MARK and wrote an entry
    key    : key_t;
    loc    : loc_t;
    ent    : entry_t;
    wrote  : array [loc_t] of boolean;
    row    : table_t;
    kill   : array [loc_t] of boolean;
  end;

  pend_t : record
    valid : boolean;
    key   : key_t;
    seq   : seq_t;
    gen   : gen_t;
  end;

  good_t : record
    valid : boolean;
    key   : key_t;
    seq   : seq_t;
  end;

  settle_t : record
    valid : boolean;
    gen   : igen_t;
  end;

  -- deferred interlink frame, in the pipeline and in the reference
  held_t : record
    valid : boolean;
    rec   : boolean;   -- settled to be sent, record write not issued yet
    key   : key_t;
    seq   : seq_t;
    mask  : array [port_t] of boolean;
    taken : boolean;
    gen   : igen_t;
    due   : boolean;   -- settled, settlement not yet broadcast
  end;

  env_port_t : record
    st    : env_t;
    key   : key_t;
    seq   : seq_t;
    wait  : 0..ISSUE_MAX+1; -- cycles since the request arrived
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  tbl      : table_t;          -- RAM rows and stash
  ref      : table_t;          -- atomic reference, updated at issue
  rdata    : table_t;          -- RAM read data of the operation in stage 1
  s1       : op_t;
  s2       : op_t;
  s3       : op_t;
  last     : last_t;
  vout     : verdict_t;
  vout_v   : boolean;
  vout_p   : rport_t;

  phase    : boolean;          -- issue only in phase false
  rr       : req_t;
  now      : boolean;
  pend     : array [port_t] of pend_t;
  gen      : array [port_t] of gen_t;
  good     : array [port_t] of array [0..NGOOD-1] of good_t;
  settle   : array [port_t] of settle_t;
  supp     : good_t;
  supp_p   : port_t;

  env      : array [port_t] of env_port_t;
  mk_v     : boolean;
  mk_key   : key_t;
  mk_seq   : seq_t;
  scrub_v  : boolean;
  mix      : 1..5;             -- requesters that take part in this run

  il       : env_port_t;       -- interlink requester
  held     : array [def_t] of held_t;
  rheld    : array [def_t] of held_t;    -- the reference's deferred interlink frames
  settle_il: array [def_t] of settle_t;
  il_wait  : array [def_t] of settle_t;  -- interlink frames waiting for their settlement
  recq     : array [def_t] of def_t;     -- record writes owed, in settlement order
  reclen   : 0..NDEF;
  mark_turn: boolean;          -- MARK goes before the next interlink LOOKUP
  cfirst_b : boolean;          -- ring B's COMMIT was queued before ring A's

-- -----------------------------------------------------------------------------
-- Entry arithmetic, shared by the pipeline and the reference
-- -----------------------------------------------------------------------------
function diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a - b + NSEQ) % NSEQ;
end;

procedure clear_entry(var e : entry_t);
begin
  e.valid := false; e.key := 0; e.top := 0; e.seen := false;
  for q : port_t do for i : bit_t do e.rx[q][i] := false; endfor; endfor;
end;

function update(e0 : entry_t; found : boolean; key : key_t; s : seq_t; mark : boolean;
                p : rport_t; t : boolean) : entry_t;
var e : entry_t;
var d : seq_t;
begin
  e := e0;
  if !found then
    clear_entry(e);
    e.valid := true; e.key := key; e.top := s;
  endif;
  d := diff(s, e.top);
  if d >= 1 & d < HALF then
    for q : port_t do
      for i := WIN - 1 to 0 by -1 do
        if i >= d then e.rx[q][i] := e.rx[q][i - d]; else e.rx[q][i] := false; endif;
      endfor;
    endfor;
    e.top := s;
  endif;
  if diff(e.top, s) < WIN then
    if mark then
      e.rx[0][diff(e.top, s)] := true; e.rx[1][diff(e.top, s)] := true;
    elsif p < 2 then
      e.rx[p][diff(e.top, s)] := true;
    endif;
  endif;
  e.seen := t;
  return e;
end;

-- verdict from the table alone, and the forward flag
function classify(e : entry_t; found : boolean; s : seq_t; p : rport_t;
                  supp_hit : boolean; owngood : boolean) : verdict_t;
var v : verdict_t;
var d : seq_t;
var b : seq_t;
begin
  v.wport := 0; v.wgen := 0; v.fwd := true;
  d := diff(s, e.top);
  b := diff(e.top, s);
  if !found then
    v.vd := V_NEW;
  elsif d >= 1 & d < HALF then
    v.vd := V_NEW;
  elsif b < WIN then
    if e.rx[0][b] | e.rx[1][b] then v.vd := V_DUP; else v.vd := V_NEW; endif;
    if p < 2 then
      if e.rx[p][b] then v.fwd := false; endif;
    endif;
  else
    v.vd := V_STALE;
    v.fwd := false;
  endif;
  if supp_hit | owngood then v.fwd := false; endif;
  return v;
end;

-- where COMMIT or MARK puts a new source: emptier bank, then stash, then evict
function alloc(t : table_t) : loc_t;
begin
  if !t[0].valid then return 0; endif;
  if !t[1].valid then return 1; endif;
  return LOC_ST;
end;

function find(t : table_t; k : key_t) : 0..NLOC;
begin
  for l : loc_t do
    if t[l].valid & t[l].key = k then return l; endif;
  endfor;
  return NLOC;
end;

-- -----------------------------------------------------------------------------
-- Reference: one operation at its issue, on the reference table
-- -----------------------------------------------------------------------------
procedure ref_write(k : key_t; s : seq_t; mark : boolean; p : rport_t; t : boolean);
var l : 0..NLOC;
var e : entry_t;
begin
  l := find(ref, k);
  if l < NLOC then e := ref[l]; else clear_entry(e); endif;
  e := update(e, l < NLOC, k, s, mark, p, t);
  if l < NLOC then ref[l] := e; else ref[alloc(ref)] := e; endif;
end;

-- a frame that a good fate dropped holds nothing while its settlement is owed
function ref_holds(k : key_t; s : seq_t) : boolean;
begin
  for j : def_t do
    if rheld[j].valid & !rheld[j].due & rheld[j].key = k & rheld[j].seq = s then return true; endif;
  endfor;
  return false;
end;

procedure reference(var o : op_t; waits : boolean; wgen : gen_t; good : boolean;
                    owngood : boolean; supp_hit : boolean; wmask : array [port_t] of boolean);
var l : 0..NLOC;
var e : entry_t;
var j : 0..NDEF;
begin
  l := find(ref, o.key);
  clear_entry(o.expe);
  if l < NLOC then e := ref[l]; else clear_entry(e); endif;

  if o.kind = K_LOOKUP & o.port = 2 then
    -- interlink: final at issue, written as MARK when new, else deferred
    o.expv := classify(e, l < NLOC, o.seq, o.port, false, false);
    for q : port_t do o.xmask[q] := false; endfor;
    o.xtaken := false;
    if o.expv.vd = V_NEW then
      if good | ref_holds(o.key, o.seq) then
        o.expv.vd := V_DUP;
      elsif wmask[0] | wmask[1] then
        o.expv.vd := V_DEFER; o.expv.wport := 2; o.expv.wgen := o.wgen;
        for q : port_t do o.xmask[q] := wmask[q]; endfor;
        j := NDEF;
        for i : def_t do
          if !rheld[i].valid & j = NDEF then j := i; endif;
        endfor;
        if j = NDEF then error "reference holds too many deferred interlink frames"; endif;
        rheld[j].valid := true; rheld[j].rec := false; rheld[j].key := o.key; rheld[j].seq := o.seq;
        rheld[j].taken := false; rheld[j].gen := o.wgen;
        for q : port_t do rheld[j].mask[q] := wmask[q]; endfor;
      else
        ref_write(o.key, o.seq, true, 2, o.now);
      endif;
    endif;
  elsif o.kind = K_LOOKUP & o.fin then
    -- LAN port in DANP: final at issue, the port's path written when new
    o.expv := classify(e, l < NLOC, o.seq, o.port, supp_hit, owngood);
    if o.expv.vd = V_NEW then ref_write(o.key, o.seq, false, o.port, o.now); endif;
  elsif o.kind = K_LOOKUP then
    o.expv := classify(e, l < NLOC, o.seq, o.port, supp_hit, owngood);
    if o.expv.vd = V_NEW then
      if good then
        o.expv.vd := V_DUP;
      elsif waits then
        o.expv.vd := V_DEFER; o.expv.wport := 1 - o.port; o.expv.wgen := wgen;
      endif;
    endif;
    -- the number is held by a deferred interlink frame
    if o.expv.vd != V_STALE & ref_holds(o.key, o.seq) then
      o.expv.vd := V_DUP; o.expv.fwd := false;
    endif;
  elsif o.kind = K_SCRUB then
    for i : loc_t do
      if ref[i].valid & ref[i].seen != o.now then clear_entry(ref[i]); endif;
    endfor;
  else
    o.expe := update(e, l < NLOC, o.key, o.seq, o.kind = K_MARK, o.port, o.now);
    if l < NLOC then
      ref[l] := o.expe;
    else
      ref[alloc(ref)] := o.expe;
    endif;
  endif;
end;

-- a reference DEFER takes the outcome of a fate that comes before its verdict
procedure ref_fate(var o : op_t; fate_v : array [port_t] of boolean; fate_ok : array [port_t] of boolean);
begin
  if o.valid & o.kind = K_LOOKUP & o.port < 2 & o.expv.vd = V_DEFER & o.xres = R_NONE &
     fate_v[o.expv.wport] then
    if fate_ok[o.expv.wport] then o.xres := R_OK; else o.xres := R_FAIL; endif;
  endif;
end;

-- a LOOKUP final at issue writes in stage 3 when it is new
function lk_writes(o : op_t) : boolean;
var v : verdict_t;
begin
  if !o.valid | o.kind != K_LOOKUP | !o.fin then return false; endif;
  if o.port < 2 then
    v := classify(o.ent, o.found, o.seq, o.port, o.supp, o.owngood);
    return v.vd = V_NEW;
  endif;
  v := classify(o.ent, o.found, o.seq, o.port, false, false);
  return v.vd = V_NEW & !o.good & !o.taken & !o.heldhit & !o.wmask[0] & !o.wmask[1];
end;

-- an interlink LOOKUP decides on the fates up to its stage 2
procedure ref_fate_il(var o : op_t; fate_v : array [port_t] of boolean; fate_ok : array [port_t] of boolean);
begin
  if o.valid & o.kind = K_LOOKUP & o.port = 2 & o.expv.vd = V_DEFER then
    for q : port_t do
      if o.xmask[q] & fate_v[q] then
        o.xmask[q] := false;
        if fate_ok[q] then o.xtaken := true; endif;
      endif;
    endfor;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
procedure clear_op(var o : op_t);
begin
  o.valid := false; o.kind := K_LOOKUP; o.port := 0; o.key := 0; o.seq := 0; o.fin := false; o.now := false;
  for l : loc_t do o.hit[l] := false; clear_entry(o.rows[l]); endfor;
  o.same := false; o.waits := false; o.wport := 0; o.wgen := 0; o.res := R_NONE;
  o.good := false; o.owngood := false; o.supp := false;
  for q : port_t do o.wmask[q] := false; o.xmask[q] := false; endfor;
  o.taken := false; o.heldhit := false; o.xtaken := false;
  o.found := false; o.loc := 0; clear_entry(o.ent);
  o.expv.vd := V_NEW; o.expv.fwd := false; o.expv.wport := 0; o.expv.wgen := 0; o.xres := R_NONE;
  clear_entry(o.expe);
end;

procedure clear_last(var x : last_t);
begin
  x.valid := false; x.same := false; x.key := 0; x.loc := 0; clear_entry(x.ent);
  for l : loc_t do x.wrote[l] := false; x.kill[l] := false; clear_entry(x.row[l]); endfor;
end;

procedure clear_held(var h : held_t);
begin
  h.valid := false; h.rec := false; h.key := 0; h.seq := 0; h.taken := false; h.gen := 0; h.due := false;
  for q : port_t do h.mask[q] := false; endfor;
end;

-- The interlink generation is a 4-bit counter that takes the next of 4
-- values that no unsettled register and no interlink LOOKUP in stages 1 to 3
-- holds. That search succeeds when at most 3 are held at an issue, which is
-- checked here. Only equality between generations matters, so the model
-- gives the lowest free value, which keeps states apart less.
function il_nextgen() : igen_t;
var used  : boolean;
var count : 0..NILGEN;
var pick  : 0..NILGEN;
var o     : op_t;
begin
  count := 0;
  pick := NILGEN;
  for g : igen_t do
    used := false;
    for k : def_t do
      if held[k].valid & !held[k].rec & held[k].gen = g then used := true; endif;
      if settle_il[k].valid & settle_il[k].gen = g then used := true; endif;
      if il_wait[k].valid & il_wait[k].gen = g then used := true; endif;
    endfor;
    for x : 0..2 do
      if x = 0 then o := s1; elsif x = 1 then o := s2; else o := s3; endif;
      if o.valid & o.kind = K_LOOKUP & o.port = 2 & o.wgen = g then used := true; endif;
    endfor;
    if used then count := count + 1; elsif pick = NILGEN then pick := g; endif;
  endfor;
  if count >= NDEF then error "interlink generations held at an issue leave none of the next four free"; endif;
  return pick;
end;

-- mix 0, the ring ports alone, is the part of mix 3 without an interlink
-- request, so the run starts at mix 1
ruleset m : 1..5 do
startstate
begin
  mix := m;
  il.st := E_IDLE; il.key := 0; il.seq := 0; il.wait := 0;
  reclen := 0; mark_turn := false; cfirst_b := false;
  for k : def_t do
    recq[k] := 0;
    clear_held(held[k]); clear_held(rheld[k]);
    settle_il[k].valid := false; settle_il[k].gen := 0;
    il_wait[k].valid := false; il_wait[k].gen := 0;
  endfor;
  for l : loc_t do clear_entry(tbl[l]); clear_entry(ref[l]); clear_entry(rdata[l]); endfor;
  clear_op(s1); clear_op(s2); clear_op(s3); clear_last(last);
  vout.vd := V_NEW; vout.fwd := false; vout.wport := 0; vout.wgen := 0;
  vout_v := false; vout_p := 0;
  phase := false; rr := 0; now := false;
  for p : port_t do
    pend[p].valid := false; pend[p].key := 0; pend[p].seq := 0; pend[p].gen := 0;
    gen[p] := 0;
    for i : 0..NGOOD-1 do good[p][i].valid := false; good[p][i].key := 0; good[p][i].seq := 0; endfor;
    settle[p].valid := false; settle[p].gen := 0;
    env[p].st := E_IDLE; env[p].key := 0; env[p].seq := 0; env[p].wait := 0;
  endfor;
  supp.valid := false; supp.key := 0; supp.seq := 0; supp_p := 0;
  mk_v := false; mk_key := 1; mk_seq := 0;
  scrub_v := false;
end;
endruleset;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- ia, ib : 0 nothing, 1 fate ok, 2 fate failed, 3..4 new request for number
--          ia - 3, 5..6 fate ok and new request for number ia - 5. Ring B
--          asks for number 0 only, which still gives both orders of age.
-- im     : 0 nothing, 1..2 MARK request for source im, 4 SCRUB becomes due,
--          5 SCRUB becomes due and the coarse time advances
-- Each run takes one of five mixes, to keep it small: ring A with MARK of two
-- more sources, which fills the stash (mix 1); ring A with MARK of one source
-- and SCRUB (mix 2); the ring ports with the interlink and both fates, all on
-- number 0 (mix 3); ring A on number 1 and ring B on number 0 with the
-- interlink on either, where im = 1..2 asks for number im - 1 (mix 5); and
-- the LAN ports of DANP, whose LOOKUPs are final at issue, on numbers 0 and 1
-- (mix 4). A LAN port asks again only after its verdict, because its next
-- frame ends at least 21 cycles later. With MARK every fate is good. In mix 5
-- no port gives a fate and a request in one cycle, and ring A's fates are
-- good, to keep the run within five minutes.
ruleset ia : 0..6; ib : 0..6; im : 0..5 do
rule "clock"
  (mix != 3 | ((im = 0 | (im = 1 & il.st = E_IDLE & exists k : def_t do !il_wait[k].valid endexists)) &
               ia != 4 & ia != 6)) &
  (mix != 5 | ((im = 0 | (im <= 2 & il.st = E_IDLE & exists k : def_t do !il_wait[k].valid endexists)) &
               ia != 2 & ia != 3 & ia != 5 & ia != 6 & ib != 5)) &
  (mix = 4 | ia = 0 | ((ia >= 3 & ia <= 4) & env[0].st = E_IDLE) | (!(ia >= 3 & ia <= 4) & env[0].st = E_ANS)) &
  (mix = 4 | ib = 0 | ((ib >= 3 & ib <= 4) & env[1].st = E_IDLE) | (!(ib >= 3 & ib <= 4) & env[1].st = E_ANS)) &
  (mix != 4 | ((ia = 0 | ((ia = 3 | ia = 4) & env[0].st = E_IDLE)) &
               (ib = 0 | ((ib = 3 | ib = 4) & env[1].st = E_IDLE)) & im = 0)) &
  (mix = 4 | (ib != 4 & ib != 6)) &
  (mix = 3 | mix = 5 | (ia != 2 & ib != 2 & ib != 5)) &
  (mix > 2 | ib = 0) &
  (im = 0 | mix = 3 | mix = 5 | (mix = 1 & im <= 2 & !mk_v) | (mix = 2 & im = 1 & !mk_v) | (mix = 2 & im >= 4 & !scrub_v))
==>
var fate_v   : array [port_t] of boolean;
var fate_ok  : array [port_t] of boolean;
var n1, n2, n3 : op_t;
var nlast    : last_t;
var o        : op_t;
var e        : entry_t;
var v        : verdict_t;
var nvout    : verdict_t;
var nvout_v  : boolean;
var nvout_p  : rport_t;
var l        : loc_t;
var q        : port_t;
var grant    : 0..6;    -- 0 A, 1 B, 2 MARK, 3 COMMIT, 4 SCRUB, 5 interlink, 6 record
var nheld    : array [def_t] of held_t;
var kd       : 0..NDEF;
var hold     : boolean;
var hdone    : boolean;
var ilask    : boolean;
var nbusy    : 0..NDEF+3;
var urgent   : array [port_t] of boolean;
var first    : port_t;
var bk       : 0..NDEF;
var keepa, keepb : boolean;
var rwmask   : array [port_t] of boolean;
var cport    : port_t;
var issue    : boolean;
var younger  : array [port_t] of boolean;
var k        : 0..NGOOD;
var done     : boolean;
var rwaits, rgood, rowngood, rsupp : boolean;
var rwgen    : gen_t;
begin
  fate_v[0] := (ia >= 1 & ia <= 2) | ia >= 5;  fate_ok[0] := ia = 1 | ia >= 5;
  fate_v[1] := (ib >= 1 & ib <= 2) | ib >= 5;  fate_ok[1] := ib = 1 | ib >= 5;

  -- -------------------------------------------------------------------------
  -- settlement broadcast of this cycle, after every DEFER naming it
  -- -------------------------------------------------------------------------
  keepa := good[0][0].valid;
  keepb := good[1][0].valid;
  done := false;
  for p : port_t do
    if !done & settle[p].valid then
      done := true;
      if vout_v & vout.vd = V_DEFER & vout.wport = p & vout.wgen = settle[p].gen then
        error "settlement in the cycle of the DEFER that waits for it";
      endif;
      for x : 0..2 do
        if x = 0 then o := s1; elsif x = 1 then o := s2; else o := s3; endif;
        if o.valid & o.kind = K_LOOKUP & o.waits & o.res = R_NONE & o.wport = p & o.wgen = settle[p].gen then
          error "settlement before the DEFER that waits for it";
        endif;
      endfor;
      settle[p].valid := false;
    endif;
  endfor;
  -- interlink settlements after the ring's, the lowest register first
  bk := NDEF;
  for k : def_t do
    if !done & settle_il[k].valid then
      done := true;
      if vout_v & vout_p = 2 & vout.vd = V_DEFER & vout.wgen = settle_il[k].gen then
        error "interlink settlement in the cycle of its DEFER";
      endif;
      for x : 0..2 do
        if x = 0 then o := s1; elsif x = 1 then o := s2; else o := s3; endif;
        if o.valid & o.kind = K_LOOKUP & o.port = 2 & o.wgen = settle_il[k].gen then
          error "interlink settlement before its verdict";
        endif;
      endfor;
      hold := false;
      for j : def_t do
        if il_wait[j].valid & il_wait[j].gen = settle_il[k].gen then
          if hold then error "one settlement for two interlink frames"; endif;
          hold := true;
          il_wait[j].valid := false; il_wait[j].gen := 0;
        endif;
      endfor;
      if !hold then error "interlink settlement that no frame waits for"; endif;
      bk := k;
      settle_il[k].valid := false; settle_il[k].gen := 0;
    endif;
  endfor;

  -- -------------------------------------------------------------------------
  -- stage 3: compute, write back, verdict
  -- -------------------------------------------------------------------------
  clear_last(nlast);
  nvout_v := false; nvout_p := 0;
  nvout.vd := V_NEW; nvout.fwd := false; nvout.wport := 0; nvout.wgen := 0;
  ref_fate(s3, fate_v, fate_ok);
  nheld := held;

  -- A register settled to be sent joins the record writes when its
  -- settlement goes out. One settled to be dropped is kept only for that
  -- settlement and answers no compare.
  if bk < NDEF then
    if !held[bk].due then error "interlink settlement of a register not settled"; endif;
    if held[bk].taken then
      clear_held(nheld[bk]);
      kd := NDEF;
      for j : def_t do
        if rheld[j].valid & rheld[j].due & rheld[j].gen = held[bk].gen then kd := j; endif;
      endfor;
      if kd = NDEF then error "reference holds no dropped frame for this settlement"; endif;
      clear_held(rheld[kd]);
    else
      nheld[bk].due := false; nheld[bk].rec := true; nheld[bk].gen := 0;
    endif;
  endif;
  if s3.valid then
    o := s3;
    nlast.valid := true;
    nlast.key := o.key;
    if o.kind = K_LOOKUP & o.fin then
      if o.port = 2 then
        -- interlink: decided on the fates up to stage 2, written as MARK when new
        v := classify(o.ent, o.found, o.seq, o.port, false, false);
        if v.vd = V_NEW then
          if o.good | o.taken | o.heldhit then
            v.vd := V_DUP;
          elsif o.wmask[0] | o.wmask[1] then
            v.vd := V_DEFER; v.wport := 2; v.wgen := o.wgen;
            kd := NDEF;
            for k : def_t do
              if !held[k].valid & kd = NDEF then kd := k; endif;
            endfor;
            if kd = NDEF then error "no free register for a deferred interlink frame"; endif;
            nheld[kd].valid := true; nheld[kd].rec := false; nheld[kd].key := o.key;
            nheld[kd].seq := o.seq; nheld[kd].gen := o.wgen; nheld[kd].taken := o.taken;
            for r : port_t do
              nheld[kd].mask[r] := o.wmask[r] & !fate_v[r];
              if o.wmask[r] & fate_v[r] & fate_ok[r] then nheld[kd].taken := true; endif;
            endfor;
          endif;
        endif;
        v.fwd := v.vd = V_NEW;
        if o.expv.vd = V_DEFER & o.xtaken then o.expv.vd := V_DUP;
        elsif o.expv.vd = V_DEFER & !o.xmask[0] & !o.xmask[1] then o.expv.vd := V_NEW;
        endif;
        o.expv.fwd := o.expv.vd = V_NEW;
        if v.vd != o.expv.vd then error "interlink verdict differs from the atomic reference"; endif;
      else
        -- LAN port in DANP: no compare with frames in flight, none are
        v := classify(o.ent, o.found, o.seq, o.port, o.supp, o.owngood);
        if v.vd != o.expv.vd then error "verdict differs from the atomic reference"; endif;
        if v.fwd != o.expv.fwd then error "forward flag differs from the atomic reference"; endif;
      endif;
      nvout := v; nvout_v := true; nvout_p := o.port;
      if v.vd = V_NEW then
        e := update(o.ent, o.found, o.key, o.seq, o.port = 2, o.port, o.now);
        if o.found then
          l := o.loc;
        elsif !o.rows[0].valid then
          l := 0;
        elsif !o.rows[1].valid then
          l := 1;
        else
          l := LOC_ST;
          if tbl[LOC_ST].valid then nlast.kill[LOC_ST] := true; endif;
        endif;
        nlast.same := true;
        nlast.loc := l;
        nlast.ent := e;
        if l != LOC_ST then
          nlast.wrote[l] := true;
          nlast.row[l] := e;
        endif;
        tbl[l] := e;
      endif;
    elsif o.kind = K_LOOKUP then
      v := classify(o.ent, o.found, o.seq, o.port, o.supp, o.owngood);
      if v.vd != V_STALE & o.heldhit then
        v.vd := V_DUP; v.fwd := false;
      elsif v.vd = V_NEW then
        if o.good then
          v.vd := V_DUP;
        elsif o.waits then
          if o.res = R_NONE & fate_v[o.wport] then
            if fate_ok[o.wport] then o.res := R_OK; else o.res := R_FAIL; endif;
          endif;
          if o.res = R_OK then v.vd := V_DUP;
          elsif o.res = R_FAIL then v.vd := V_NEW;
          else v.vd := V_DEFER; v.wport := o.wport; v.wgen := o.wgen;
          endif;
        endif;
      endif;
      nvout := v; nvout_v := true; nvout_p := o.port;

      -- against the reference, its DEFER resolved by the same fates
      if o.expv.vd = V_DEFER & o.xres = R_OK then o.expv.vd := V_DUP;
      elsif o.expv.vd = V_DEFER & o.xres = R_FAIL then o.expv.vd := V_NEW;
      endif;
      if v.vd != o.expv.vd then error "verdict differs from the atomic reference"; endif;
      if v.fwd != o.expv.fwd then error "forward flag differs from the atomic reference"; endif;
      if v.vd = V_DEFER & (v.wport != o.expv.wport | v.wgen != o.expv.wgen) then
        error "DEFER names another frame than the reference";
      endif;
    elsif o.kind = K_SCRUB then
      for i : loc_t do
        if i = LOC_ST then e := tbl[LOC_ST]; else e := o.rows[i]; endif;
        if e.valid & e.seen != o.now then
          nlast.kill[i] := true;
          clear_entry(e);
        endif;
        if i != LOC_ST then nlast.wrote[i] := true; nlast.row[i] := e; endif;
        tbl[i] := e;
      endfor;
    else
      e := update(o.ent, o.found, o.key, o.seq, o.kind = K_MARK, o.port, o.now);
      if e != o.expe then error "COMMIT or MARK wrote an entry the reference does not hold"; endif;
      if o.found then
        l := o.loc;
      elsif !o.rows[0].valid then
        l := 0;
      elsif !o.rows[1].valid then
        l := 1;
      else
        l := LOC_ST;
        if tbl[LOC_ST].valid then nlast.kill[LOC_ST] := true; endif;
      endif;
      nlast.same := true;
      nlast.loc := l;
      nlast.ent := e;
      if l != LOC_ST then
        nlast.wrote[l] := true;
        nlast.row[l] := e;
      endif;
      tbl[l] := e;
    endif;
  endif;

  -- -------------------------------------------------------------------------
  -- stage 2: apply the previous operation, select the entry
  -- -------------------------------------------------------------------------
  n3 := s2;
  ref_fate(n3, fate_v, fate_ok);
  if s2.valid then
    o := n3;
    for i : loc_t do
      if i != LOC_ST & last.valid & last.wrote[i] then o.rows[i] := last.row[i]; endif;
      if last.valid & last.kill[i] then o.hit[i] := false; endif;
    endfor;
    o.found := false; o.loc := 0; clear_entry(o.ent);
    if o.same then
      o.found := true; o.loc := last.loc; o.ent := last.ent;
    else
      for i : loc_t do
        if o.hit[i] then
          o.found := true; o.loc := i;
          if i = LOC_ST then o.ent := tbl[LOC_ST]; else o.ent := o.rows[i]; endif;
        endif;
      endfor;
    endif;
    if o.kind = K_LOOKUP & o.port < 2 & o.waits & o.res = R_NONE & fate_v[o.wport] then
      if fate_ok[o.wport] then o.res := R_OK; else o.res := R_FAIL; endif;
    endif;
    if o.kind = K_LOOKUP & o.port = 2 then
      for r : port_t do
        if o.wmask[r] & fate_v[r] then
          o.wmask[r] := false;
          if fate_ok[r] then o.taken := true; endif;
        endif;
      endfor;
    endif;
    -- A register both taken and settled was taken by a fate up to this
    -- LOOKUP's issue cycle, so it no longer holds the number.
    if o.kind = K_LOOKUP then
      o.heldhit := false;
      for k : def_t do
        if held[k].valid & !(held[k].taken & held[k].due) & held[k].key = o.key & held[k].seq = o.seq then
          o.heldhit := true;
        endif;
      endfor;
    endif;
    ref_fate_il(o, fate_v, fate_ok);

    -- Stage 3 reads only the valid bits of the rows, except SCRUB, so the
    -- rest is cleared to keep states apart.
    for i : loc_t do
      o.hit[i] := false;
      if o.kind != K_SCRUB then
        hold := o.rows[i].valid;
        clear_entry(o.rows[i]);
        o.rows[i].valid := hold;
      endif;
    endfor;
    o.same := false;
    n3 := o;
  endif;

  -- -------------------------------------------------------------------------
  -- stage 1: compare with RAM rows, stash and in-flight registers
  -- -------------------------------------------------------------------------
  n2 := s1;
  ref_fate(n2, fate_v, fate_ok);
  ref_fate_il(n2, fate_v, fate_ok);
  if s1.valid then
    o := n2;
    for i : loc_t do
      if i = LOC_ST then e := tbl[LOC_ST]; else e := rdata[i]; o.rows[i] := rdata[i]; endif;
      o.hit[i] := e.valid & e.key = o.key;
    endfor;
    o.same := (s3.valid & (s3.kind = K_COMMIT | s3.kind = K_MARK) | lk_writes(s3)) & s3.key = o.key;
    if o.kind = K_LOOKUP & o.port = 2 then
      -- the interlink waits for every ring copy in flight, less this cycle's fates
      for r : port_t do
        o.wmask[r] := false;
        if pend[r].valid & pend[r].key = o.key & pend[r].seq = o.seq then
          if fate_v[r] then
            if fate_ok[r] then o.taken := true; endif;
          else
            o.wmask[r] := true;
          endif;
        endif;
        for i : 0..NGOOD-1 do
          if good[r][i].valid & good[r][i].key = o.key & good[r][i].seq = o.seq then o.good := true; endif;
        endfor;
      endfor;
    elsif o.kind = K_LOOKUP then
      q := 1 - o.port;
      if pend[q].valid & pend[q].key = o.key & pend[q].seq = o.seq then
        o.waits := true; o.wport := q; o.wgen := pend[q].gen;
        if fate_v[q] then
          if fate_ok[q] then o.res := R_OK; else o.res := R_FAIL; endif;
        endif;
      endif;
      for p : port_t do
        for i : 0..NGOOD-1 do
          if good[p][i].valid & good[p][i].key = o.key & good[p][i].seq = o.seq then
            o.good := true;
            if p = o.port then o.owngood := true; endif;
          endif;
        endfor;
      endfor;
      o.supp := supp.valid & supp_p = o.port & supp.key = o.key & supp.seq = o.seq;
    endif;
    n2 := o;
  endif;

  -- -------------------------------------------------------------------------
  -- stage 0: arbitration and issue
  -- -------------------------------------------------------------------------
  clear_op(n1);
  issue := false;
  grant := 0;
  cport := 0;
  younger[0] := false; younger[1] := false;
  -- older number first on one source, ring A first on the same number
  if env[0].st = E_REQ & env[1].st = E_REQ & env[0].key = env[1].key then
    if diff(env[0].seq, env[1].seq) >= HALF | env[0].seq = env[1].seq then younger[1] := true;
    else younger[0] := true;
    endif;
  endif;
  -- interlink gate: registers in use and interlink LOOKUPs that may still
  -- defer
  nbusy := 0;
  for k : def_t do
    if held[k].valid then nbusy := nbusy + 1; endif;
  endfor;
  for x : 0..2 do
    if x = 0 then o := s1; elsif x = 1 then o := s2; else o := s3; endif;
    if o.valid & o.kind = K_LOOKUP & o.port = 2 then nbusy := nbusy + 1; endif;
  endfor;
  ilask := il.st = E_REQ & nbusy < NDEF;
  for p : port_t do
    urgent[p] := env[p].st = E_REQ & env[p].wait >= URGENT;
  endfor;

  if !phase then
    if urgent[0] | urgent[1] then
      -- ring LOOKUP of 6 cycles first, the other ring port when it is held
      -- back, the pointer order when both waited that long
      if urgent[1] & (!urgent[0] | rr = 1) then first := 1; else first := 0; endif;
      issue := true;
      if younger[first] then grant := 1 - first; else grant := first; endif;
    elsif good[0][0].valid & (!good[1][0].valid | !cfirst_b) then
      issue := true; grant := 3; cport := 0;
    elsif good[1][0].valid then
      issue := true; grant := 3; cport := 1;
    else
      for i := 2 to 0 by -1 do
        if ((rr + i) % 3 = 0 & env[0].st = E_REQ & !younger[0]) |
           ((rr + i) % 3 = 1 & env[1].st = E_REQ & !younger[1]) |
           ((rr + i) % 3 = 2 & (mk_v | reclen > 0 | ilask)) then
          issue := true; grant := (rr + i) % 3;
        endif;
      endfor;
      -- the interlink side: record writes first, then the LOOKUP and MARK in turn
      if issue & grant = 2 then
        if reclen > 0 then grant := 6;
        elsif ilask & (!mk_v | !mark_turn) then grant := 5;
        endif;
      endif;
      if !issue & scrub_v then issue := true; grant := 4; endif;
    endif;
  endif;

  if issue then
    n1.valid := true;
    n1.now := now;
    if grant <= 1 then
      n1.kind := K_LOOKUP; n1.port := grant; n1.key := env[grant].key; n1.seq := env[grant].seq;
      n1.fin := mix = 4;
      -- a ring port held back for the older number of the other port is
      -- served next, or MARK could pass it twice
      if younger[1 - grant] then rr := 1 - grant; else rr := (grant + 1) % 3; endif;
    elsif grant = 5 then
      n1.kind := K_LOOKUP; n1.port := 2; n1.key := il.key; n1.seq := il.seq; n1.fin := true;
      n1.wgen := il_nextgen();
      rr := 0;
      mark_turn := true;
    elsif grant = 6 then
      -- record writes in settlement order, the pointer kept on the side
      kd := recq[0];
      if !held[kd].rec then error "record write of a register not settled to be sent"; endif;
      n1.kind := K_MARK; n1.port := 2; n1.key := held[kd].key; n1.seq := held[kd].seq;
      clear_held(nheld[kd]);
      for x : def_t do
        if x < NDEF - 1 then recq[x] := recq[x + 1]; else recq[x] := 0; endif;
      endfor;
      reclen := reclen - 1;
      for k : def_t do
        if rheld[k].valid & rheld[k].rec & rheld[k].key = n1.key & rheld[k].seq = n1.seq then
          clear_held(rheld[k]);
        endif;
      endfor;
    elsif grant = 2 then
      n1.kind := K_MARK; n1.key := mk_key; n1.seq := mk_seq;
      if ilask then rr := 2; else rr := 0; endif;
      mark_turn := false;
      mk_v := false; mk_key := 1; mk_seq := 0;
    elsif grant = 3 then
      n1.kind := K_COMMIT; n1.port := cport; n1.key := good[cport][0].key; n1.seq := good[cport][0].seq;
    else
      n1.kind := K_SCRUB;
      scrub_v := false;
    endif;


  endif;

  -- RAM read of the issued operation; writes happen only in the other phase.
  -- Read data that no stage needs any more is cleared to keep states apart.
  for i : loc_t do
    if issue & i != LOC_ST then rdata[i] := tbl[i]; else clear_entry(rdata[i]); endif;
  endfor;

  -- -------------------------------------------------------------------------
  -- registers: fates, pending and committing frames
  -- -------------------------------------------------------------------------
  for p : port_t do
    if fate_v[p] then
      if !pend[p].valid then error "fate with no frame in flight"; endif;
      if settle[p].valid then error "settlement of a port overwritten"; endif;
      settle[p].valid := true; settle[p].gen := pend[p].gen;
      if fate_ok[p] then
        k := NGOOD;
        for i := NGOOD - 1 to 0 by -1 do
          if !good[p][i].valid then k := i; endif;
        endfor;
        if k = NGOOD then error "committing frames overflow"; endif;
        good[p][k].valid := true; good[p][k].key := pend[p].key; good[p][k].seq := pend[p].seq;
      else
        supp.valid := true; supp.key := pend[p].key; supp.seq := pend[p].seq; supp_p := p;
      endif;
      pend[p].valid := false; pend[p].key := 0; pend[p].seq := 0; pend[p].gen := 0;
    endif;
  endfor;

  -- deferred interlink frames: settled from their registers, then this
  -- cycle's fates
  for k : def_t do
    if held[k].valid & !held[k].rec & !held[k].due then
      hdone := held[k].taken | (!held[k].mask[0] & !held[k].mask[1]);
      if hdone then
        if settle_il[k].valid then error "interlink settlement overwritten"; endif;
        settle_il[k].valid := true; settle_il[k].gen := held[k].gen;
        nheld[k].due := true;
        for r : port_t do nheld[k].mask[r] := false; endfor;
      else
        for r : port_t do
          if nheld[k].mask[r] & fate_v[r] then
            nheld[k].mask[r] := false;
            if fate_ok[r] then nheld[k].taken := true; endif;
          endif;
        endfor;
      endif;
    endif;
  endfor;

  -- The reference's deferred interlink frame ends with the fates of this
  -- cycle. Settled while its LOOKUP is in stage 1 or 2, it is dropped, or
  -- written now, as the LOOKUP will be NEW. Settled later, a dropped frame
  -- releases the number at once and waits only for its settlement, and a
  -- sent frame holds the number until its record write.
  for k : def_t do
    if rheld[k].valid & !rheld[k].rec & !rheld[k].due then
      for r : port_t do
        if rheld[k].mask[r] & fate_v[r] then
          rheld[k].mask[r] := false;
          if fate_ok[r] then rheld[k].taken := true; endif;
        endif;
      endfor;
      if rheld[k].taken then
        if (s1.valid & s1.kind = K_LOOKUP & s1.port = 2 & s1.wgen = rheld[k].gen) |
           (s2.valid & s2.kind = K_LOOKUP & s2.port = 2 & s2.wgen = rheld[k].gen) then
          clear_held(rheld[k]);
        else
          rheld[k].due := true;
          for r : port_t do rheld[k].mask[r] := false; endfor;
        endif;
      elsif !rheld[k].mask[0] & !rheld[k].mask[1] then
        if (s1.valid & s1.kind = K_LOOKUP & s1.port = 2 & s1.wgen = rheld[k].gen) |
           (s2.valid & s2.kind = K_LOOKUP & s2.port = 2 & s2.wgen = rheld[k].gen) then
          ref_write(rheld[k].key, rheld[k].seq, true, 2, now);
          clear_held(rheld[k]);
        else
          rheld[k].rec := true; rheld[k].gen := 0;
        endif;
      endif;
    endif;
  endfor;

  -- reference of the issued operation, on the registers after this cycle's fates
  if issue then
    rwaits := false; rwgen := 0; rgood := false; rowngood := false; rsupp := false;
    for r : port_t do rwmask[r] := false; endfor;
    if n1.kind = K_LOOKUP & n1.port = 2 then
      for r : port_t do
        if pend[r].valid & pend[r].key = n1.key & pend[r].seq = n1.seq then rwmask[r] := true; endif;
        for i : 0..NGOOD-1 do
          if good[r][i].valid & good[r][i].key = n1.key & good[r][i].seq = n1.seq then rgood := true; endif;
        endfor;
      endfor;
    elsif n1.kind = K_LOOKUP then
      q := 1 - n1.port;
      if pend[q].valid & pend[q].key = n1.key & pend[q].seq = n1.seq then
        rwaits := true; rwgen := pend[q].gen;
      endif;
      for p : port_t do
        for i : 0..NGOOD-1 do
          if good[p][i].valid & good[p][i].key = n1.key & good[p][i].seq = n1.seq then
            rgood := true;
            if p = n1.port then rowngood := true; endif;
          endif;
        endfor;
      endfor;
      rsupp := supp.valid & supp_p = n1.port & supp.key = n1.key & supp.seq = n1.seq;
    endif;
    reference(n1, rwaits, rwgen, rgood, rowngood, rsupp, rwmask);
  endif;

  keepa := keepa & !(issue & grant = 3 & cport = 0);
  keepb := keepb & !(issue & grant = 3 & cport = 1);
  if issue & grant = 3 then
    -- the COMMIT is issued, so every later operation sees it in the table
    for i : 0..NGOOD-1 do
      if i < NGOOD - 1 then good[cport][i] := good[cport][i + 1]; endif;
    endfor;
    good[cport][NGOOD - 1].valid := false; good[cport][NGOOD - 1].key := 0; good[cport][NGOOD - 1].seq := 0;
  endif;
  if issue & grant <= 1 & !n1.fin then
    gen[grant] := (gen[grant] + 1) % 2;
    pend[grant].valid := true; pend[grant].key := n1.key; pend[grant].seq := n1.seq;
    pend[grant].gen := gen[grant];
  endif;

  -- COMMITs in fate order, ring A first on fates in one cycle
  if good[0][0].valid & good[1][0].valid then
    if !(keepa & keepb) then cfirst_b := keepb; endif;
  else
    cfirst_b := false;
  endif;

  -- -------------------------------------------------------------------------
  -- requesters
  -- -------------------------------------------------------------------------
  -- The wait counts cycles from the request's arrival to its issue. The
  -- verdict follows the issue by exactly 4 cycles, so it is not counted on.
  for p : port_t do
    if env[p].st = E_REQ then
      if env[p].wait <= ISSUE_MAX then env[p].wait := env[p].wait + 1; endif;
    endif;
    if issue & grant = p then env[p].st := E_WAIT; env[p].key := 0; env[p].seq := 0; env[p].wait := 0; endif;
    -- a fate comes in the cycle after the verdict at the earliest
    if vout_v & vout_p = p & mix != 4 then env[p].st := E_ANS; endif;
    if nvout_v & nvout_p = p & mix = 4 then env[p].st := E_IDLE; endif;
    if fate_v[p] then env[p].st := E_IDLE; env[p].key := 0; env[p].seq := 0; endif;
  endfor;
  if issue & grant = 5 then il.st := E_WAIT; il.key := 0; il.seq := 0; endif;
  if nvout_v & nvout_p = 2 then
    il.st := E_IDLE;
    if nvout.vd = V_DEFER then
      kd := NDEF;
      for k : def_t do
        if !il_wait[k].valid & kd = NDEF then kd := k; endif;
      endfor;
      if kd = NDEF then error "forwarding unit holds too many deferred interlink frames"; endif;
      il_wait[kd].valid := true; il_wait[kd].gen := nvout.wgen;
    endif;
  endif;
  if (mix = 3 | mix = 5) & im >= 1 then il.st := E_REQ; il.key := 0; il.seq := im - 1; endif;
  if ia >= 3 then env[0].st := E_REQ; env[0].key := 0; env[0].seq := (ia - 3) % 2; env[0].wait := 0; endif;
  if ib >= 3 then env[1].st := E_REQ; env[1].key := 0; env[1].seq := (ib - 3) % 2; env[1].wait := 0; endif;
  if mix <= 2 & im >= 1 & im <= 3 then mk_v := true; mk_key := im; mk_seq := 0; endif;
  if im >= 4 then scrub_v := true; endif;
  if im = 5 then now := !now; endif;

  -- record write queued by this cycle's settlement, requested from the next
  if bk < NDEF then
    if !held[bk].taken then recq[reclen] := bk; reclen := reclen + 1; endif;
  endif;

  -- the last write matters only to an operation entering stage 2
  if n2.valid then last := nlast; else clear_last(last); endif;
  s3 := n3;
  s2 := n2;
  s1 := n1;
  held := nheld;
  vout_v := nvout_v;
  vout := nvout;
  vout_p := nvout_p;
  phase := !phase;
end;
endruleset;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "one valid copy of each source"
  forall i : loc_t do forall j : loc_t do
    i = j | !tbl[i].valid | !tbl[j].valid | tbl[i].key != tbl[j].key
  endforall endforall;

invariant "table equals the reference when the pipeline is empty"
  s1.valid | s2.valid | s3.valid | exists k : def_t do held[k].valid endexists | tbl = ref;

invariant "issues are two cycles apart"
  !(s1.valid & s2.valid);

invariant "ring request issued within 9 cycles, 5 in DANP"
  forall p : port_t do
    env[p].st != E_REQ | env[p].wait <= (mix = 4 ? DANP_MAX : ISSUE_MAX)
  endforall;
