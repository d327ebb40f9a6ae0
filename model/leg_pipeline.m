-- Leg state, fan-out, undo and scrub pipeline of one slice, cycle by cycle

const
  NLEG: 2;      -- leg 0 is a normal leg of weight 1, leg 1 is the basket's ETF leg
  NSLOT: 2;
  MAXSEQ: 2;    -- ticks of leg 0; a tick's price is its sequence number
  ETFSEQ: 1;    -- ticks of the ETF leg
  QD: 2;        -- records between tracker and leg state
  WQD: 2;       -- walk queue of the fan-out engine
  PIPE: 2;      -- crossbar and bank latency in cycles
  ETF_LEG: 1;
  PASSES: 1;    -- scrub or swap passes in one run
  STALES: 1;    -- legs the scanner may find stale in one run

type
  leg_t: 0..NLEG-1;
  slot_t: scalarset(NSLOT);
  price_t: 0..MAXSEQ;
  seq_t: 0..MAXSEQ+1;
  delta_t: -MAXSEQ..MAXSEQ;
  nav_t: -4*MAXSEQ..4*MAXSEQ+1;
  fchg_t: -1..1;
  fsum_t: -2..3;
  count_t: -2..4*MAXSEQ;
  slot_e: enum { S_FREE, S_SPEC, S_COMMIT, S_KILL };
  walk_e: enum { W_TICK, W_UNDO, W_STATUS };
  phase_e: enum { P_IDLE, P_READ, P_BARRIER };

  rec_t: record
    leg: leg_t;
    price: price_t;
    spec: boolean;
    slot: slot_t;
  end;

  leg_s: record
    price: price_t;
    stale: boolean;
    cfresh: boolean;   -- counted fresh, as the baskets last saw it
  end;

  entry_t: record
    valid: boolean;
    leg: leg_t;
    slot: slot_t;
    sprice: price_t;
    scfresh: boolean;
  end;

  walk_t: record
    kind: walk_e;
    leg: leg_t;
    delta: delta_t;
    etf: price_t;      -- ETF fields written by ticks and undos, not by status walks
    fchg: fchg_t;
    spec: boolean;
    first: boolean;
    slot: slot_t;
    mark: boolean;
    mpass: boolean;    -- pass number of the mark, modulo 2
    pre: boolean;      -- in flight when the drain barrier began
    hit: boolean;      -- the basket's entry was kept at issue
  end;

  view_t: record
    price: price_t;
    cfresh: boolean;
    spec: boolean;
    slot: slot_t;
  end;

  capture_t: record
    nav: nav_t;
    cov: fsum_t;
    bad: fsum_t;
    etfw: boolean;
    etf: price_t;
    cnt: array[slot_t] of count_t;
  end;

  source_t: record
    c: seq_t;
    s: seq_t;
    owned: boolean;
    oslot: slot_t;
  end;

var
  swap: boolean;             -- the run's passes are weight swaps instead of scrubs
  src: array[leg_t] of source_t;
  slotst: array[slot_t] of slot_e;
  inq_n: 0..QD;
  inq: array[0..QD-1] of rec_t;
  legram: array[leg_t] of leg_s;
  sb: array[leg_t] of entry_t;
  wq_n: 0..WQD;
  wq: array[0..WQD-1] of walk_t;
  pipe_v: array[0..PIPE-1] of boolean;
  pipe: array[0..PIPE-1] of walk_t;
  stales: 0..STALES;

  -- Basket row: NAV, coverage of leg 0, bad-critical count of the ETF leg, ETF price, purity state
  nav: nav_t;
  cov: fsum_t;
  bad: fsum_t;
  etf: price_t;
  mask: array[slot_t] of boolean;
  cnt: array[slot_t] of count_t;
  wset: boolean;             -- weight set 1 holds leg 0, set 0 only the ETF leg
  rebuilding: boolean;

  -- Scrub pass
  passes: 0..PASSES;
  phase: phase_e;
  pass_no: boolean;
  cursor: 0..NLEG;           -- legs read so far in this pass, in list order
  rd: array[leg_t] of view_t;
  dcap: capture_t;

function sb_find(l: leg_t): 0..NLEG;
begin
  for i: leg_t do
    if sb[i].valid & sb[i].leg = l then return i; endif;
  endfor;
  return NLEG;
end;

function sb_free(): 0..NLEG;
begin
  for i: leg_t do
    if !sb[i].valid then return i; endif;
  endfor;
  return NLEG;
end;

function slot_busy(k: slot_t): boolean;
begin
  for i: 0..QD-1 do
    if i < inq_n & inq[i].spec & inq[i].slot = k then return true; endif;
  endfor;
  for i: leg_t do
    if sb[i].valid & sb[i].slot = k then return true; endif;
  endfor;
  for i: 0..WQD-1 do
    if i < wq_n & wq[i].spec & wq[i].slot = k then return true; endif;
  endfor;
  for i: 0..PIPE-1 do
    if pipe_v[i] & pipe[i].spec & pipe[i].slot = k then return true; endif;
  endfor;
  return false;
end;

function barrier_busy(): boolean;
begin
  for i: 0..WQD-1 do
    if i < wq_n & wq[i].pre then return true; endif;
  endfor;
  for i: 0..PIPE-1 do
    if pipe_v[i] & pipe[i].pre then return true; endif;
  endfor;
  return false;
end;

function quiet(): boolean;
begin
  if inq_n != 0 | wq_n != 0 | phase != P_IDLE then return false; endif;
  for i: 0..PIPE-1 do if pipe_v[i] then return false; endif; endfor;
  for i: leg_t do if sb[i].valid then return false; endif; endfor;
  for k: slot_t do if slotst[k] != S_FREE then return false; endif; endfor;
  return true;
end;

-- Weight of leg 0 in the basket's active set
function leg0_in(): boolean;
begin
  return !swap | wset;
end;

function b2i(b: boolean): 0..1;
begin
  if b then return 1; else return 0; endif;
end;

procedure leg_write(l: leg_t; p: price_t; cf: boolean);
begin
  assert p > legram[l].price "leg tick applied twice or out of order";
  legram[l].price := p;
  legram[l].stale := false;
  legram[l].cfresh := cf;
end;

procedure wq_push(w: walk_t);
begin
  wq[wq_n] := w;
  wq_n := wq_n + 1;
end;

procedure clear_capture();
begin
  dcap.nav := 0;
  dcap.cov := 0;
  dcap.bad := 0;
  dcap.etfw := false;
  undefine dcap.etf;
  for k: slot_t do dcap.cnt[k] := 0; endfor;
end;

-- The bank applies one update and, for a marked update of the open pass, the same change to D
procedure bank_apply(w: walk_t);
var capture: boolean; dc: -1..1;
begin
  if !w.hit then return; endif;
  capture := phase != P_IDLE & w.mark & w.mpass = pass_no;
  dc := 0;
  if w.leg = ETF_LEG then
    bad := bad - w.fchg;
    if w.kind != W_STATUS then etf := w.etf; endif;
  else
    nav := nav + w.delta;
    cov := cov + w.fchg;
  endif;
  if w.spec then
    if w.kind = W_TICK then
      if !mask[w.slot] then cnt[w.slot] := 0; endif;
      mask[w.slot] := true;
      if w.first then dc := 1; endif;
    else
      -- A basket in a swap may take the undo of a tick walked in the old set before the check sets its count
      assert rebuilding | (mask[w.slot] & cnt[w.slot] > 0) "undo reached a basket before its tick";
      if !mask[w.slot] then cnt[w.slot] := 0; endif;
      mask[w.slot] := true;
      dc := -1;
    endif;
    cnt[w.slot] := cnt[w.slot] + dc;
  endif;
  if capture then
    if w.leg = ETF_LEG then
      dcap.bad := dcap.bad - w.fchg;
      if w.kind != W_STATUS then
        dcap.etfw := true;
        dcap.etf := w.etf;
      endif;
    else
      dcap.nav := dcap.nav + w.delta;
      dcap.cov := dcap.cov + w.fchg;
    endif;
    if w.spec then dcap.cnt[w.slot] := dcap.cnt[w.slot] + dc; endif;
  endif;
end;

-- Form a walk; it is marked when its leg has been read in the open pass
procedure make_walk(var w: walk_t; kind: walk_e; l: leg_t; d: delta_t; e: price_t; fc: fchg_t);
begin
  w.first := true;
  w.kind := kind;
  w.leg := l;
  w.delta := d;
  if kind = W_STATUS then undefine w.etf; else w.etf := e; endif;
  w.fchg := fc;
  w.spec := false;
  undefine w.slot;
  w.mark := phase != P_IDLE & l < cursor;
  if w.mark then w.mpass := pass_no; else undefine w.mpass; endif;
  w.pre := false;
  undefine w.hit;
end;

function fchange(was: boolean; now: boolean): fchg_t;
begin
  if was = now then return 0; elsif now then return 1; else return -1; endif;
end;

procedure sb_clear(i: leg_t);
begin
  sb[i].valid := false;
  undefine sb[i].leg;
  undefine sb[i].slot;
  undefine sb[i].sprice;
  undefine sb[i].scfresh;
end;

procedure close_pass();
begin
  phase := P_IDLE;
  cursor := 0;
  undefine rd;
  undefine dcap;
  rebuilding := false;
end;

procedure reset(sw: boolean);
begin
  swap := sw;
  for l: leg_t do
    src[l].c := 1;
    src[l].s := 1;
    src[l].owned := false;
    undefine src[l].oslot;
    legram[l].price := 0;
    legram[l].stale := false;
    legram[l].cfresh := true;
    sb_clear(l);
  endfor;
  for k: slot_t do
    slotst[k] := S_FREE;
    mask[k] := false;
    cnt[k] := 0;
  endfor;
  inq_n := 0;
  undefine inq;
  wq_n := 0;
  undefine wq;
  for i: 0..PIPE-1 do pipe_v[i] := false; endfor;
  undefine pipe;
  stales := 0;
  nav := 0;
  cov := sw ? 0 : 1;
  bad := 0;
  etf := 0;
  wset := false;
  rebuilding := false;
  passes := 0;
  phase := P_IDLE;
  pass_no := false;
  cursor := 0;
  undefine rd;
  undefine dcap;
end;

ruleset kind: boolean do
  startstate "reset"
  begin
    reset(kind);
  end;
endruleset;

-- One clock: inp chooses a record (NLEG for none), spec and mode its slot, vgo and vslot a verdict,
-- rdop gives leg state to the scrub read instead of the head record
ruleset inp: 0..NLEG; spec: boolean; mode: slot_t; vgo: boolean; vslot: slot_t; vkill: boolean; rdop: boolean do
  rule "clock"
    (inp = NLEG -> !spec) &
    (!vgo -> !vkill) &
    (vgo -> slotst[vslot] = S_SPEC) &
    (rdop -> phase = P_READ) &
    (inp < NLEG ->
      (inq_n < QD & src[inp].s <= (inp = ETF_LEG ? ETFSEQ : MAXSEQ) &
       (src[inp].owned -> spec & mode = src[inp].oslot) &
       (spec -> slotst[mode] != S_COMMIT & slotst[mode] != S_KILL)))
  ==>
  var w: walk_t; h: rec_t; e: 0..NLEG; f: 0..NLEG; done: boolean; r: rec_t; l: leg_t; cp: leg_s;
  begin
    -- Bank applies the oldest update, the pipe shifts, the engine issues one walk
    if pipe_v[PIPE-1] then bank_apply(pipe[PIPE-1]); endif;
    for i: 0..PIPE-2 do
      pipe_v[PIPE-1-i] := pipe_v[PIPE-2-i];
      pipe[PIPE-1-i] := pipe[PIPE-2-i];
    endfor;
    if wq_n > 0 then
      pipe_v[0] := true;
      pipe[0] := wq[0];
      -- During a swap the engine keeps the entry only if the basket is on the list's set
      pipe[0].hit := wq[0].leg = ETF_LEG | leg0_in();
      for i: 0..WQD-2 do wq[i] := wq[i+1]; endfor;
      undefine wq[WQD-1];
      wq_n := wq_n - 1;
    else
      pipe_v[0] := false;
      undefine pipe[0];
    endif;
    if !pipe_v[PIPE-1] then undefine pipe[PIPE-1]; endif;

    -- Speculation buffer: commit writes the leg, kill queues its undo before leaving
    done := false;
    for i: leg_t do
      if !done & sb[i].valid then
        if slotst[sb[i].slot] = S_COMMIT then
          leg_write(sb[i].leg, sb[i].sprice, sb[i].scfresh);
          sb_clear(i);
          done := true;
        elsif slotst[sb[i].slot] = S_KILL & wq_n < WQD then
          cp := legram[sb[i].leg];
          make_walk(w, W_UNDO, sb[i].leg, cp.price - sb[i].sprice, cp.price, fchange(sb[i].scfresh, cp.cfresh));
          w.spec := true;
          w.slot := sb[i].slot;
          wq_push(w);
          sb_clear(i);
          done := true;
        endif;
      endif;
    endfor;

    if rdop then
      -- Scrub read of the next list leg, in the slot the head record would have used
      if cursor = 0 & !leg0_in() then l := 1; else l := cursor; endif;
      e := sb_find(l);
      if e < NLEG then
        rd[l].price := sb[e].sprice;
        rd[l].cfresh := sb[e].scfresh;
        rd[l].spec := true;
        rd[l].slot := sb[e].slot;
      else
        rd[l].price := legram[l].price;
        rd[l].cfresh := legram[l].cfresh;
        rd[l].spec := false;
        undefine rd[l].slot;
      endif;
      cursor := l + 1;
      if cursor = NLEG then
        -- Last read: the barrier waits for every walk formed up to now
        phase := P_BARRIER;
        for i: 0..WQD-1 do if i < wq_n then wq[i].pre := true; endif; endfor;
        for i: 0..PIPE-1 do if pipe_v[i] then pipe[i].pre := true; endif; endfor;
      endif;
    elsif inq_n > 0 then
      -- Leg state takes the head record unless it stalls
      h := inq[0];
      e := sb_find(h.leg);
      done := false;
      if h.spec & slotst[h.slot] = S_KILL then
        done := true;
      elsif e < NLEG then
        if h.spec & sb[e].slot = h.slot & wq_n < WQD then
          -- A chained tick is not counted again in the basket's slot count
          make_walk(w, W_TICK, h.leg, h.price - sb[e].sprice, h.price, fchange(sb[e].scfresh, true));
          w.spec := true;
          w.slot := h.slot;
          w.first := false;
          wq_push(w);
          sb[e].sprice := h.price;
          sb[e].scfresh := true;
          done := true;
        endif;
      elsif wq_n < WQD then
        cp := legram[h.leg];
        make_walk(w, W_TICK, h.leg, h.price - cp.price, h.price, fchange(cp.cfresh, true));
        if h.spec then
          w.spec := true;
          w.slot := h.slot;
        endif;
        if h.spec & slotst[h.slot] = S_SPEC then
          f := sb_free();
          assert f < NLEG "speculation buffer full";
          sb[f].valid := true;
          sb[f].leg := h.leg;
          sb[f].slot := h.slot;
          sb[f].sprice := h.price;
          sb[f].scfresh := true;
        else
          leg_write(h.leg, h.price, true);
        endif;
        wq_push(w);
        done := true;
      endif;
      if done then
        for i: 0..QD-2 do inq[i] := inq[i+1]; endfor;
        undefine inq[QD-1];
        inq_n := inq_n - 1;
      endif;
    endif;

    -- Tracker forwards a record
    if inp < NLEG then
      r.leg := inp;
      r.price := src[inp].s;
      if spec then
        r.spec := true;
        r.slot := mode;
        slotst[mode] := S_SPEC;
        src[inp].s := src[inp].s + 1;
        src[inp].owned := true;
        src[inp].oslot := mode;
      else
        r.spec := false;
        undefine r.slot;
        src[inp].s := src[inp].s + 1;
        src[inp].c := src[inp].s;
      endif;
      inq[inq_n] := r;
      inq_n := inq_n + 1;
    endif;

    -- Verdict of a slot
    if vgo then
      if vkill then slotst[vslot] := S_KILL; else slotst[vslot] := S_COMMIT; endif;
      for j: leg_t do
        if src[j].owned & src[j].oslot = vslot then
          if vkill then src[j].s := src[j].c; else src[j].c := src[j].s; endif;
          src[j].owned := false;
          undefine src[j].oslot;
        endif;
      endfor;
    endif;
  end;
endruleset;

-- Release once nothing of the slot is in flight; clears the slot in every basket mask
ruleset k: slot_t do
  rule "slot released"
    (slotst[k] = S_COMMIT | slotst[k] = S_KILL) & !slot_busy(k)
  ==>
  begin
    -- A rebuilding basket's count is only settled by its swap check
    assert slotst[k] = S_COMMIT | rebuilding | !mask[k] | cnt[k] = 0 "killed slot released with an un-undone contribution";
    slotst[k] := S_FREE;
    mask[k] := false;
    cnt[k] := 0;
    -- A pass forgets the slot too, or its check would count a slot that is no longer in use
    if phase != P_IDLE then
      dcap.cnt[k] := 0;
      for j: leg_t do
        if !isundefined(rd[j].spec) then
          if rd[j].spec then
            if rd[j].slot = k then
              rd[j].spec := false;
              undefine rd[j].slot;
            endif;
          endif;
        endif;
      endfor;
    endif;
  end;
endruleset;

-- Scanner finds an idle leg stale and walks the loss of freshness
ruleset l: leg_t do
  rule "leg goes stale"
    stales < STALES & sb_find(l) = NLEG & legram[l].price > 0 & !legram[l].stale & wq_n < WQD
  ==>
  var w: walk_t;
  begin
    stales := stales + 1;
    legram[l].stale := true;
    if legram[l].cfresh then
      make_walk(w, W_STATUS, l, 0, 0, -1);
      wq_push(w);
      legram[l].cfresh := false;
    endif;
  end;
endruleset;

-- A drained run starts again, so only a wedged pipeline can stutter
rule "run ends"
  quiet()
==>
begin
  reset(swap);
end;

-- A pass opens in the bank; a swap also flips the basket's weight set and marks it rebuilding
rule "pass opens"
  phase = P_IDLE & passes < PASSES
==>
begin
  passes := passes + 1;
  pass_no := !pass_no;
  phase := P_READ;
  cursor := 0;
  clear_capture();
  if swap then
    rebuilding := true;
    wset := !wset;
  endif;
end;

-- Check access once the barrier has drained: compare the row with expected + D, write on a mismatch
rule "check access"
  phase = P_BARRIER & !barrier_busy()
==>
var tnav: nav_t; tcov: fsum_t; tbad: fsum_t; tetf: price_t; same: boolean; c: count_t;
begin
  tnav := dcap.nav;
  tcov := dcap.cov;
  if leg0_in() then
    tnav := tnav + rd[0].price;
    tcov := tcov + b2i(rd[0].cfresh);
  endif;
  tbad := dcap.bad + 1 - b2i(rd[ETF_LEG].cfresh);
  if dcap.etfw then tetf := dcap.etf; else tetf := rd[ETF_LEG].price; endif;
  same := nav = tnav & cov = tcov & bad = tbad & etf = tetf;
  if swap then
    nav := tnav;
    cov := tcov;
    bad := tbad;
    etf := tetf;
    for k: slot_t do
      c := dcap.cnt[k];
      for j: leg_t do
        if (j = ETF_LEG | leg0_in()) & rd[j].spec then
          if rd[j].slot = k then c := c + 1; endif;
        endif;
      endfor;
      cnt[k] := c;
      mask[k] := mask[k] | c != 0;
    endfor;
  else
    assert same "scrub check disagrees with the row";
    if !same then
      nav := tnav;
      cov := tcov;
      bad := tbad;
      etf := tetf;
    endif;
  endif;
  close_pass();
end;

invariant "exact values when quiet"
  quiet() ->
    ((leg0_in() -> nav = legram[0].price & cov = b2i(legram[0].cfresh)) &
     (!leg0_in() -> nav = 0 & cov = 0) &
     etf = legram[ETF_LEG].price & bad = 1 - b2i(legram[ETF_LEG].cfresh) &
     forall l: leg_t do legram[l].price = src[l].c - 1 endforall);

invariant "mask clear when quiet"
  quiet() -> forall k: slot_t do !mask[k] & cnt[k] = 0 endforall;

invariant "buffer entry only under a live slot"
  forall i: leg_t do sb[i].valid -> slotst[sb[i].slot] != S_FREE endforall;

invariant "purity state only for a slot in use"
  forall k: slot_t do slotst[k] = S_FREE -> (!mask[k] & cnt[k] = 0) endforall;

