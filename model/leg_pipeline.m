-- Leg state, fan-out and undo pipeline of one slice, cycle by cycle

const
  NLEG: 2;      -- leg 0 is a normal leg of weight 1, leg 1 is the basket's ETF leg
  NSLOT: 2;
  MAXSEQ: 2;    -- ticks per leg; a tick's price is its sequence number
  QD: 2;        -- records between tracker and leg state
  WQD: 2;       -- walk queue of the fan-out engine
  PIPE: 2;      -- crossbar and bank latency in cycles
  ETF_LEG: 1;

type
  leg_t: 0..NLEG-1;
  slot_t: 0..NSLOT-1;
  price_t: 0..MAXSEQ;
  seq_t: 0..MAXSEQ+1;
  delta_t: -MAXSEQ..MAXSEQ;
  nav_t: -4*MAXSEQ..4*MAXSEQ;
  count_t: 0..4*MAXSEQ;
  slot_e: enum { S_FREE, S_SPEC, S_COMMIT, S_KILL };
  walk_e: enum { W_TICK, W_UNDO };

  rec_t: record
    leg: leg_t;
    price: price_t;
    spec: boolean;
    slot: slot_t;
  end;

  entry_t: record
    valid: boolean;
    leg: leg_t;
    slot: slot_t;
    cprice: price_t;
    sprice: price_t;
  end;

  walk_t: record
    kind: walk_e;
    leg: leg_t;
    delta: delta_t;
    etf: price_t;
    spec: boolean;
    first: boolean;
    slot: slot_t;
  end;

  source_t: record
    c: seq_t;
    s: seq_t;
    owned: boolean;
    oslot: slot_t;
  end;

var
  src: array[leg_t] of source_t;
  slotst: array[slot_t] of slot_e;
  inq_n: 0..QD;
  inq: array[0..QD-1] of rec_t;
  legram: array[leg_t] of price_t;
  sb: array[leg_t] of entry_t;
  wq_n: 0..WQD;
  wq: array[0..WQD-1] of walk_t;
  pipe_v: array[0..PIPE-1] of boolean;
  pipe: array[0..PIPE-1] of walk_t;
  nav: nav_t;
  etf: price_t;
  mask: array[slot_t] of boolean;
  cnt: array[slot_t] of count_t;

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

function quiet(): boolean;
begin
  if inq_n != 0 | wq_n != 0 then return false; endif;
  for i: 0..PIPE-1 do if pipe_v[i] then return false; endif; endfor;
  for i: leg_t do if sb[i].valid then return false; endif; endfor;
  for k: slot_t do if slotst[k] != S_FREE then return false; endif; endfor;
  return true;
end;

procedure leg_write(l: leg_t; p: price_t);
begin
  assert p > legram[l] "leg tick applied twice or out of order";
  legram[l] := p;
end;

procedure wq_push(w: walk_t);
begin
  wq[wq_n] := w;
  wq_n := wq_n + 1;
end;

procedure bank_apply(w: walk_t);
begin
  if w.leg = ETF_LEG then
    etf := w.etf;
  else
    nav := nav + w.delta;
  endif;
  if w.spec then
    if w.kind = W_TICK then
      if !mask[w.slot] then cnt[w.slot] := 0; endif;
      mask[w.slot] := true;
      if w.first then cnt[w.slot] := cnt[w.slot] + 1; endif;
    else
      assert mask[w.slot] & cnt[w.slot] > 0 "undo reached a basket before its tick";
      cnt[w.slot] := cnt[w.slot] - 1;
    endif;
  endif;
end;

procedure make_walk(var w: walk_t; kind: walk_e; l: leg_t; d: delta_t; e: price_t; spec: boolean; k: slot_t);
begin
  w.first := true;
  w.kind := kind;
  w.leg := l;
  w.delta := d;
  w.etf := e;
  w.spec := spec;
  if spec then w.slot := k; else undefine w.slot; endif;
end;

startstate "reset"
begin
  for l: leg_t do
    src[l].c := 1;
    src[l].s := 1;
    src[l].owned := false;
    undefine src[l].oslot;
    legram[l] := 0;
    sb[l].valid := false;
    undefine sb[l].leg;
    undefine sb[l].slot;
    undefine sb[l].cprice;
    undefine sb[l].sprice;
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
  nav := 0;
  etf := 0;
end;

-- One clock: inp chooses a record (NLEG for none), mode its slot (NSLOT for committed),
-- vslot a verdict (NSLOT for none)
ruleset inp: 0..NLEG; mode: 0..NSLOT; vslot: 0..NSLOT; vkill: boolean do
  rule "clock"
    (inp = NLEG -> mode = NSLOT) &
    (vslot = NSLOT -> !vkill) &
    (vslot < NSLOT -> slotst[vslot] = S_SPEC) &
    (inp < NLEG ->
      (inq_n < QD & src[inp].s <= MAXSEQ &
       (src[inp].owned -> mode = src[inp].oslot) &
       (mode < NSLOT -> slotst[mode] != S_COMMIT & slotst[mode] != S_KILL)))
  ==>
  var w: walk_t; h: rec_t; e: 0..NLEG; f: 0..NLEG; done: boolean; r: rec_t;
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
          leg_write(sb[i].leg, sb[i].sprice);
          sb[i].valid := false;
          undefine sb[i].leg; undefine sb[i].slot; undefine sb[i].cprice; undefine sb[i].sprice;
          done := true;
        elsif slotst[sb[i].slot] = S_KILL & wq_n < WQD then
          make_walk(w, W_UNDO, sb[i].leg, sb[i].cprice - sb[i].sprice, sb[i].cprice, true, sb[i].slot);
          wq_push(w);
          sb[i].valid := false;
          undefine sb[i].leg; undefine sb[i].slot; undefine sb[i].cprice; undefine sb[i].sprice;
          done := true;
        endif;
      endif;
    endfor;

    -- Leg state takes the head record unless it stalls
    if inq_n > 0 then
      h := inq[0];
      e := sb_find(h.leg);
      done := false;
      if h.spec & slotst[h.slot] = S_KILL then
        done := true;
      elsif e < NLEG then
        if h.spec & sb[e].slot = h.slot & wq_n < WQD then
          -- A chained tick is not counted again in the basket's slot count
          make_walk(w, W_TICK, h.leg, h.price - sb[e].sprice, h.price, true, h.slot);
          w.first := false;
          wq_push(w);
          sb[e].sprice := h.price;
          done := true;
        endif;
      elsif wq_n < WQD then
        if h.spec & slotst[h.slot] = S_SPEC then
          f := sb_free();
          assert f < NLEG "speculation buffer full";
          sb[f].valid := true;
          sb[f].leg := h.leg;
          sb[f].slot := h.slot;
          sb[f].cprice := legram[h.leg];
          sb[f].sprice := h.price;
          make_walk(w, W_TICK, h.leg, h.price - legram[h.leg], h.price, true, h.slot);
        else
          make_walk(w, W_TICK, h.leg, h.price - legram[h.leg], h.price, h.spec, h.slot);
          leg_write(h.leg, h.price);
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
      if mode < NSLOT then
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
    if vslot < NSLOT then
      if vkill then slotst[vslot] := S_KILL; else slotst[vslot] := S_COMMIT; endif;
      for l: leg_t do
        if src[l].owned & src[l].oslot = vslot then
          if vkill then src[l].s := src[l].c; else src[l].c := src[l].s; endif;
          src[l].owned := false;
          undefine src[l].oslot;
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
    assert slotst[k] = S_COMMIT | !mask[k] | cnt[k] = 0 "killed slot released with an un-undone contribution";
    slotst[k] := S_FREE;
    mask[k] := false;
    cnt[k] := 0;
  end;
endruleset;

invariant "exact values when quiet"
  quiet() -> (nav = legram[0] & etf = legram[ETF_LEG] &
              forall l: leg_t do legram[l] = src[l].c - 1 endforall);

invariant "mask clear when quiet"
  quiet() -> forall k: slot_t do !mask[k] endforall;

invariant "buffer entry only under a live slot"
  forall i: leg_t do sb[i].valid -> slotst[sb[i].slot] != S_FREE endforall;

liveness "pipeline can always drain"
  quiet();
