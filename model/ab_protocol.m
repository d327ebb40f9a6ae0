-- A/B arbitration, sequence tracking, slots and tags of one venue

const
  NREC: 4;      -- records the venue publishes, alternating between the channels
  NCH: 2;       -- channels of the venue
  DEPTH: 1;     -- lane FIFO depth
  NFR: 4;       -- frame numbers, four times the FIFO depth
  NVT: 2;       -- verdict table entries, twice the FIFO depth
  NTAG: 1;      -- tags per lane, the FIFO depth
  NSLOT: 2;     -- speculation slots
  MAXFR: 2;     -- records per frame

type
  lane_t: scalarset(2);
  chan_t: 0..NCH-1;
  seq_t: 0..NREC+1;
  src_t: 0..NREC;
  frame_t: 0..NFR-1;
  vt_t: 0..NVT-1;
  tag_t: 0..NTAG-1;
  slot_t: 0..NSLOT-1;
  depth_t: 0..DEPTH;
  left_t: 0..MAXFR;
  verdict_e: enum { V_NONE, V_COMMIT, V_KILL };
  slot_e: enum { S_FREE, S_SPEC, S_COMMIT, S_KILL };
  action_e: enum { A_WAIT, A_KILLED, A_DUP, A_APPLY, A_GAP };

  rec_t: record
    chan: chan_t;
    seq: seq_t;
    frame: frame_t;
  end;

  parser_t: record
    src: src_t;                       -- next record of the venue stream
    open: boolean;
    left: left_t;                     -- records of the frame still to push
    bad: boolean;                     -- the frame will be killed
    numbered: boolean;
    cur: frame_t;
    next: frame_t;
    nrec: left_t;                     -- true records pushed in the frame
    carried: array[0..MAXFR-1] of src_t;
  end;

  fifo_t: record
    n: depth_t;
    e: array[0..DEPTH-1] of rec_t;
  end;

  chan_state_t: record
    c: seq_t;
    s: seq_t;
    owned: boolean;
    olane: lane_t;
    oframe: frame_t;
    sync: boolean;
    gepoch: 0..NREC+1;
  end;

  slot_state_t: record
    st: slot_e;
    lane: lane_t;
    frame: frame_t;
    n: 0..NREC;
    pend: array[0..NREC-1] of rec_t;  -- speculative records in forward order
  end;

  tag_state_t: record
    busy: boolean;
    frame: frame_t;
    verdict: verdict_e;
    closed: boolean;
    triggered: boolean;
    msgs: 0..1;
  end;

var
  parser: array[lane_t] of parser_t;
  fifo: array[lane_t] of fifo_t;
  chan: array[chan_t] of chan_state_t;
  vt: array[lane_t] of array[vt_t] of verdict_e;
  expired: array[lane_t] of boolean;
  openv: array[lane_t] of boolean;
  openf: array[lane_t] of frame_t;
  openvd: array[lane_t] of boolean;
  slotv: array[lane_t] of boolean;
  slotf: array[lane_t] of frame_t;
  slotid: array[lane_t] of slot_t;
  slot: array[slot_t] of slot_state_t;
  tag: array[lane_t] of array[tag_t] of tag_state_t;
  last: array[chan_t] of seq_t;
  lastv: array[chan_t] of boolean;
  eff: array[chan_t] of array[seq_t] of boolean;
  skipped: array[chan_t] of array[seq_t] of boolean;
  carried: array[chan_t] of array[seq_t] of boolean;

function rec_chan(i: src_t): chan_t;
begin
  return i % NCH;
end;

function rec_seq(i: src_t): seq_t;
begin
  return i / NCH;
end;

function vidx(f: frame_t): vt_t;
begin
  return f % NVT;
end;

function tidx(f: frame_t): tag_t;
begin
  return f % NTAG;
end;

function free_slot_exists(): boolean;
begin
  for i: slot_t do
    if slot[i].st = S_FREE then return true; endif;
  endfor;
  return false;
end;

-- Record becomes effective downstream: at most once and in order
procedure make_effective(r: rec_t);
begin
  assert !eff[r.chan][r.seq] "sequence number applied twice";
  assert !lastv[r.chan] | r.seq > last[r.chan] "sequence number applied out of order";
  eff[r.chan][r.seq] := true;
  last[r.chan] := r.seq;
  lastv[r.chan] := true;
end;

-- Resources a forwarded record needs: its tag and, when speculative, a slot
function resources_ok(l: lane_t; f: frame_t; v: verdict_e): boolean;
begin
  if !(openv[l] & openf[l] = f) then
    if tag[l][tidx(f)].busy then return false; endif;
  endif;
  if v = V_NONE & !(slotv[l] & slotf[l] = f) then
    if !free_slot_exists() then return false; endif;
  endif;
  return true;
end;

function head_action(l: lane_t): action_e;
var h: rec_t; v: verdict_e;
begin
  if fifo[l].n = 0 then return A_WAIT; endif;
  h := fifo[l].e[0];
  v := vt[l][vidx(h.frame)];
  if v = V_KILL then return A_KILLED; endif;
  -- An unsynchronized channel takes its first record only once the frame has committed
  if !chan[h.chan].sync then
    if v = V_COMMIT & resources_ok(l, h.frame, v) then return A_APPLY; endif;
    return A_WAIT;
  endif;
  if h.seq < chan[h.chan].c then return A_DUP; endif;
  if chan[h.chan].owned & !(chan[h.chan].olane = l & chan[h.chan].oframe = h.frame) then
    return A_WAIT;
  endif;
  if h.seq < chan[h.chan].s then return A_DUP; endif;
  if h.seq = chan[h.chan].s then
    if resources_ok(l, h.frame, v) then return A_APPLY; endif;
    return A_WAIT;
  endif;
  if expired[l] & v = V_COMMIT then
    if resources_ok(l, h.frame, v) then return A_GAP; endif;
  endif;
  return A_WAIT;
end;

function in_gap_hold(l: lane_t): boolean;
var h: rec_t;
begin
  if fifo[l].n = 0 | expired[l] then return false; endif;
  h := fifo[l].e[0];
  if vt[l][vidx(h.frame)] = V_KILL | !chan[h.chan].sync then return false; endif;
  if chan[h.chan].owned & !(chan[h.chan].olane = l & chan[h.chan].oframe = h.frame) then
    return false;
  endif;
  return h.seq > chan[h.chan].s;
end;

procedure pop(l: lane_t);
begin
  for i: 0..DEPTH-1 do
    if i < DEPTH-1 then fifo[l].e[i] := fifo[l].e[i+1]; endif;
  endfor;
  undefine fifo[l].e[DEPTH-1];
  fifo[l].n := fifo[l].n - 1;
  expired[l] := false;
end;

-- Forward a record: open its tag, take a slot when speculative
procedure forward(l: lane_t; h: rec_t; v: verdict_e);
var t: tag_t; k: slot_t; found: boolean;
begin
  t := tidx(h.frame);
  if !(openv[l] & openf[l] = h.frame) then
    -- A new frame closes the lane's open frame in the same step
    if openv[l] then tag[l][tidx(openf[l])].closed := true; endif;
    assert !tag[l][t].busy "tag reused while busy";
    tag[l][t].busy := true;
    tag[l][t].frame := h.frame;
    tag[l][t].verdict := v;
    tag[l][t].closed := false;
    tag[l][t].triggered := false;
    tag[l][t].msgs := 0;
    openv[l] := true;
    openf[l] := h.frame;
    openvd[l] := v != V_NONE;
  endif;
  assert tag[l][t].busy & tag[l][t].frame = h.frame "record forwarded under a foreign tag";
  if v = V_COMMIT then
    make_effective(h);
  else
    if !(slotv[l] & slotf[l] = h.frame) then
      found := false;
      for i: slot_t do
        if !found & slot[i].st = S_FREE then
          found := true;
          k := i;
        endif;
      endfor;
      assert found "no free slot";
      slot[k].st := S_SPEC;
      slot[k].lane := l;
      slot[k].frame := h.frame;
      slot[k].n := 0;
      slotv[l] := true;
      slotf[l] := h.frame;
      slotid[l] := k;
    endif;
    k := slotid[l];
    assert slot[k].st = S_SPEC & slot[k].lane = l & slot[k].frame = h.frame "speculative record on a foreign slot";
    slot[k].pend[slot[k].n] := h;
    slot[k].n := slot[k].n + 1;
  endif;
end;

-- Apply a record in sequence, speculatively or committed
procedure apply_in_sequence(l: lane_t; gap: boolean);
var h: rec_t; v: verdict_e;
begin
  h := fifo[l].e[0];
  v := vt[l][vidx(h.frame)];
  if !chan[h.chan].sync then
    for q: seq_t do
      if q < h.seq then skipped[h.chan][q] := true; endif;
    endfor;
  endif;
  if gap then
    for q: seq_t do
      if q >= chan[h.chan].s & q < h.seq then skipped[h.chan][q] := true; endif;
    endfor;
    chan[h.chan].gepoch := chan[h.chan].gepoch + 1;
  endif;
  if v = V_COMMIT then
    chan[h.chan].c := h.seq + 1;
    chan[h.chan].s := h.seq + 1;
    chan[h.chan].owned := false;
    undefine chan[h.chan].olane;
    undefine chan[h.chan].oframe;
    chan[h.chan].sync := true;
  else
    assert chan[h.chan].sync "speculative record on an unsynchronized channel";
    chan[h.chan].s := h.seq + 1;
    chan[h.chan].owned := true;
    chan[h.chan].olane := l;
    chan[h.chan].oframe := h.frame;
  endif;
  forward(l, h, v);
  pop(l);
end;

-- Verdict side path, seen by the tracker and the frame controller at once
procedure verdict(l: lane_t; f: frame_t; kill: boolean);
var v: verdict_e;
begin
  if kill then v := V_KILL; else v := V_COMMIT; endif;
  assert vt[l][vidx(f)] = V_NONE "verdict table entry still in use";
  vt[l][vidx(f)] := v;
  vt[l][(f + DEPTH) % NVT] := V_NONE;
  for c: chan_t do
    if chan[c].owned & chan[c].olane = l & chan[c].oframe = f then
      if kill then
        chan[c].s := chan[c].c;
      else
        chan[c].c := chan[c].s;
      endif;
      chan[c].owned := false;
      undefine chan[c].olane;
      undefine chan[c].oframe;
    endif;
  endfor;
  for k: slot_t do
    if slot[k].st = S_SPEC & slot[k].lane = l & slot[k].frame = f then
      if kill then
        slot[k].st := S_KILL;
      else
        slot[k].st := S_COMMIT;
        for i: 0..NREC-1 do
          if i < slot[k].n then make_effective(slot[k].pend[i]); endif;
        endfor;
      endif;
      slot[k].n := 0;
      undefine slot[k].pend;
    endif;
  endfor;
  if openv[l] & openf[l] = f then openvd[l] := true; endif;
  if tag[l][tidx(f)].busy & tag[l][tidx(f)].frame = f then
    assert tag[l][tidx(f)].verdict = V_NONE "second verdict for a tag";
    tag[l][tidx(f)].verdict := v;
  endif;
end;

function lane_done(l: lane_t): boolean;
begin
  return parser[l].src = NREC & !parser[l].open & fifo[l].n = 0;
end;

function quiet(): boolean;
begin
  for l: lane_t do
    if !lane_done(l) | openv[l] then return false; endif;
    for t: tag_t do
      if tag[l][t].busy then return false; endif;
    endfor;
  endfor;
  for k: slot_t do
    if slot[k].st != S_FREE then return false; endif;
  endfor;
  return true;
end;

procedure reset_all();
begin
  for l: lane_t do
    parser[l].src := 0;
    parser[l].open := false;
    undefine parser[l].left;
    undefine parser[l].bad;
    parser[l].numbered := false;
    undefine parser[l].cur;
    parser[l].next := 0;
    parser[l].nrec := 0;
    undefine parser[l].carried;
    fifo[l].n := 0;
    undefine fifo[l].e;
    for i: vt_t do vt[l][i] := V_NONE; endfor;
    expired[l] := false;
    openv[l] := false;
    undefine openf[l];
    undefine openvd[l];
    slotv[l] := false;
    undefine slotf[l];
    undefine slotid[l];
    for t: tag_t do
      tag[l][t].busy := false;
      undefine tag[l][t].frame;
      undefine tag[l][t].verdict;
      undefine tag[l][t].closed;
      undefine tag[l][t].triggered;
      undefine tag[l][t].msgs;
    endfor;
  endfor;
  for c: chan_t do
    undefine chan[c].c;
    undefine chan[c].s;
    chan[c].owned := false;
    undefine chan[c].olane;
    undefine chan[c].oframe;
    chan[c].sync := false;
    chan[c].gepoch := 0;
    undefine last[c];
    lastv[c] := false;
    for q: seq_t do
      eff[c][q] := false;
      skipped[c][q] := false;
      carried[c][q] := false;
    endfor;
  endfor;
  for k: slot_t do
    slot[k].st := S_FREE;
    undefine slot[k].lane;
    undefine slot[k].frame;
    slot[k].n := 0;
    undefine slot[k].pend;
  endfor;
end;

startstate "reset"
  reset_all();
end;

-- Parser: frames, losses, corruption and verdicts
ruleset l: lane_t; n: 1..MAXFR; bad: boolean do
  rule "frame starts"
    !parser[l].open & parser[l].src < NREC
  ==>
  begin
    parser[l].open := true;
    if n > NREC - parser[l].src then parser[l].left := NREC - parser[l].src; else parser[l].left := n; endif;
    parser[l].bad := bad;
    parser[l].numbered := false;
    parser[l].nrec := 0;
  end;
endruleset;

ruleset l: lane_t do
  rule "frame lost on this lane"
    !parser[l].open & parser[l].src < NREC
  ==>
  begin
    parser[l].src := parser[l].src + 1;
  end;
endruleset;

-- A corrupted sequence number is either 0 or beyond the stream
ruleset l: lane_t; corrupt: 0..NREC+1 do
  rule "record pushed"
    parser[l].open & parser[l].left > 0 & (corrupt = NREC + 1 | (parser[l].bad & (corrupt = 0 | corrupt = NREC)))
  ==>
  var r: rec_t;
  begin
    if fifo[l].n = DEPTH then
      -- Overflow kills the frame; a frame without a number sends no verdict
      if parser[l].numbered then verdict(l, parser[l].cur, true); endif;
      parser[l].src := parser[l].src + parser[l].left;
      parser[l].open := false;
      undefine parser[l].left;
      undefine parser[l].bad;
      parser[l].numbered := false;
      undefine parser[l].cur;
      parser[l].nrec := 0;
      undefine parser[l].carried;
    else
      if !parser[l].numbered then
        parser[l].cur := parser[l].next;
        parser[l].next := (parser[l].next + 1) % NFR;
        parser[l].numbered := true;
      endif;
      r.chan := rec_chan(parser[l].src);
      if corrupt = NREC + 1 then r.seq := rec_seq(parser[l].src); else r.seq := corrupt; endif;
      r.frame := parser[l].cur;
      fifo[l].e[fifo[l].n] := r;
      fifo[l].n := fifo[l].n + 1;
      parser[l].carried[parser[l].nrec] := parser[l].src;
      parser[l].nrec := parser[l].nrec + 1;
      parser[l].src := parser[l].src + 1;
      parser[l].left := parser[l].left - 1;
    endif;
  end;
endruleset;

ruleset l: lane_t do
  rule "frame committed"
    parser[l].open & !parser[l].bad & parser[l].left = 0 & parser[l].numbered
  ==>
  begin
    verdict(l, parser[l].cur, false);
    for i: 0..MAXFR-1 do
      if i < parser[l].nrec then
        carried[rec_chan(parser[l].carried[i])][rec_seq(parser[l].carried[i])] := true;
      endif;
    endfor;
    parser[l].open := false;
    undefine parser[l].left;
    undefine parser[l].bad;
    parser[l].numbered := false;
    undefine parser[l].cur;
    parser[l].nrec := 0;
    undefine parser[l].carried;
  end;

  rule "frame killed"
    parser[l].open & parser[l].bad
  ==>
  begin
    if parser[l].numbered then verdict(l, parser[l].cur, true); endif;
    parser[l].src := parser[l].src + parser[l].left;
    parser[l].open := false;
    undefine parser[l].left;
    undefine parser[l].bad;
    parser[l].numbered := false;
    undefine parser[l].cur;
    parser[l].nrec := 0;
    undefine parser[l].carried;
  end;
endruleset;

-- Tracker: lane heads
ruleset l: lane_t do
  rule "head decided"
    head_action(l) != A_WAIT
  ==>
  var a: action_e;
  begin
    a := head_action(l);
    switch a
    case A_KILLED, A_DUP:
      pop(l);
    case A_APPLY:
      apply_in_sequence(l, false);
    case A_GAP:
      apply_in_sequence(l, true);
    endswitch;
  end;

  rule "gap hold expires"
    in_gap_hold(l)
  ==>
  begin
    expired[l] := true;
  end;

  -- The open frame is closed once no record of it can follow
  rule "tag closed"
    openv[l] &
    (fifo[l].n = 0 -> openvd[l]) &
    (fifo[l].n > 0 -> (fifo[l].e[0].frame != openf[l] | vt[l][vidx(fifo[l].e[0].frame)] = V_KILL))
  ==>
  begin
    assert tag[l][tidx(openf[l])].busy & tag[l][tidx(openf[l])].frame = openf[l] "close of a tag not open";
    tag[l][tidx(openf[l])].closed := true;
    openv[l] := false;
    undefine openf[l];
    undefine openvd[l];
  end;
endruleset;

-- Frame controller: triggers, drains and releases
ruleset l: lane_t; t: tag_t do
  rule "trigger leaves"
    tag[l][t].busy & !tag[l][t].triggered
  ==>
  begin
    tag[l][t].triggered := true;
  end;

  rule "tag drained"
    tag[l][t].busy & tag[l][t].closed & tag[l][t].verdict != V_NONE
  ==>
  begin
    if tag[l][t].triggered then
      assert tag[l][t].msgs = 0 "second verdict message for one tag use";
      tag[l][t].msgs := 1;
    endif;
    tag[l][t].busy := false;
    undefine tag[l][t].frame;
    undefine tag[l][t].verdict;
    undefine tag[l][t].closed;
    undefine tag[l][t].triggered;
    undefine tag[l][t].msgs;
  end;
endruleset;

ruleset k: slot_t do
  rule "slot drained"
    slot[k].st = S_COMMIT | slot[k].st = S_KILL
  ==>
  begin
    slot[k].st := S_FREE;
    undefine slot[k].lane;
    undefine slot[k].frame;
    for l: lane_t do
      if slotv[l] & slotid[l] = k then
        slotv[l] := false;
        undefine slotf[l];
        undefine slotid[l];
      endif;
    endfor;
  end;
endruleset;

rule "traffic finished"
  quiet()
==>
begin
  for c: chan_t do
    for q: seq_t do
      assert !carried[c][q] | eff[c][q] | skipped[c][q] "committed record neither applied nor skipped";
    endfor;
  endfor;
  reset_all();
end;

-- Invariants
invariant "committed never ahead of speculative"
  forall c: chan_t do chan[c].sync -> chan[c].c <= chan[c].s endforall;

invariant "unowned channel has S = C"
  forall c: chan_t do (chan[c].sync & !chan[c].owned) -> chan[c].c = chan[c].s endforall;

invariant "owner has no verdict yet"
  forall c: chan_t do
    chan[c].owned -> vt[chan[c].olane][vidx(chan[c].oframe)] = V_NONE
  endforall;

invariant "unsynchronized channel is not owned"
  forall c: chan_t do !chan[c].sync -> !chan[c].owned endforall;

invariant "slot held by at most one frame"
  forall i: slot_t do forall j: slot_t do
    (i != j & slot[i].st = S_SPEC & slot[j].st = S_SPEC) ->
      !(slot[i].lane = slot[j].lane & slot[i].frame = slot[j].frame)
  endforall endforall;
