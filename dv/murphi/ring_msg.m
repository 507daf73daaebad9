-- Ring message model

const
  NODES: 3;
  UNITS: 3;
  SPACING: 2;
  READY0: 1;
  LAUNCH: 0;
  DEADLINE_MIDDLE: 5;
  DEADLINE_TAIL: 7;
  HOP_LIMIT: 3;
  LINK_SLOTS: 3;
  FAULTS: 2;
  TMAX: 14;

type
  node_t: 0..NODES - 1;
  node_or_none_t: 0..NODES;
  unit_t: 0..UNITS - 1;
  next_t: 0..UNITS;
  dir_t: 0..1;
  time_t: 0..TMAX;
  epoch_t: 0..1;
  hops_t: 0..HOP_LIMIT;
  slot_t: 0..LINK_SLOTS - 1;
  count_t: 0..LINK_SLOTS;
  role_t: enum {OFF, HEAD, MIDDLE, TAIL};
  kind_t: enum {DATA, SKIP};
  fault_t: enum {NONE, STOPPED, STREAM_EPOCH, BEAM_EPOCH};

  packet_t: record
    kind: kind_t;
    ts: unit_t;
    beam_epoch: epoch_t;
    stream_epoch: epoch_t;
    crc_ok: boolean;
    hops: hops_t;
    contributors: array [node_t] of boolean;
    -- ghost: epochs and timestamp of every contribution summed in
    sum_ts: unit_t;
    sum_beam_epoch: epoch_t;
    sum_stream_epoch: epoch_t;
    mixed: boolean;
  end;

  link_t: record
    up: boolean;
    count: count_t;
    slots: array [slot_t] of packet_t;
  end;

var
  now: time_t;
  faults: 0..FAULTS;

  -- settings, chosen once in the start state
  switch_unit: next_t;
  middle_off: boolean;
  lag_node: node_or_none_t;
  fault_node: node_or_none_t;
  fault_kind: fault_t;
  fault_from: unit_t;

  -- link (n, d) leaves node n in direction d
  links: array [node_t] of array [dir_t] of link_t;
  next: array [node_t] of array [dir_t] of next_t;

  -- ghost: actions per unit and tail outputs
  handled: array [node_t] of array [dir_t] of array [unit_t] of 0..2;
  tail_out: array [node_t] of array [dir_t] of array [unit_t] of 0..2;
  last_out: array [node_t] of array [dir_t] of next_t;

-- Settings of a unit

function dir_of(t: unit_t): dir_t;
begin
  if t < switch_unit then return 0; else return 1; endif;
end;

function role(n: node_t; t: unit_t): role_t;
var position: node_t;
begin
  if dir_of(t) = 0 then position := n; else position := NODES - 1 - n; endif;
  if position = 0 then return HEAD; endif;
  if position = NODES - 1 then return TAIL; endif;
  if middle_off then return OFF; endif;
  return MIDDLE;
end;

function member(n: node_t; d: dir_t; t: unit_t): boolean;
begin
  return role(n, t) != OFF & dir_of(t) = d;
end;

function local_time(n: node_t): time_t;
begin
  if n = lag_node & now > 0 then return now - 1; endif;
  return now;
end;

function ready(t: unit_t): time_t;
begin
  return READY0 + SPACING * t;
end;

function deadline(n: node_t; t: unit_t): time_t;
begin
  if role(n, t) = HEAD then return ready(t) + LAUNCH; endif;
  if role(n, t) = MIDDLE then return ready(t) + DEADLINE_MIDDLE; endif;
  return ready(t) + DEADLINE_TAIL;
end;

function local_present(n: node_t; t: unit_t): boolean;
begin
  return !(fault_kind = STOPPED & n = fault_node & t >= fault_from);
end;

function local_stream_epoch(n: node_t; t: unit_t): epoch_t;
begin
  if fault_kind = STREAM_EPOCH & n = fault_node & t >= fault_from then return 1; endif;
  return 0;
end;

function local_beam_epoch(n: node_t; t: unit_t): epoch_t;
begin
  if fault_kind = BEAM_EPOCH & n = fault_node & t >= fault_from then return 1; endif;
  return 0;
end;

function neighbour(n: node_t; d: dir_t): node_t;
begin
  if d = 0 then return (n + 1) % NODES; else return (n + NODES - 1) % NODES; endif;
end;

-- Queue a packet on a link or hand it to the tail output

procedure emit(n: node_t; d: dir_t; var p: packet_t);
begin
  assert !p.mixed "a partial sum mixes timestamps or epochs";
  if role(n, p.ts) = TAIL & dir_of(p.ts) = d then
    assert tail_out[n][d][p.ts] = 0 "a unit leaves the tail twice";
    assert last_out[n][d] <= p.ts "the tail output is out of order";
    tail_out[n][d][p.ts] := tail_out[n][d][p.ts] + 1;
    last_out[n][d] := p.ts + 1;
    return;
  endif;
  if !links[n][d].up then return; endif;
  assert links[n][d].count < LINK_SLOTS "link model too small";
  links[n][d].slots[links[n][d].count] := p;
  links[n][d].count := links[n][d].count + 1;
end;

procedure mark_handled(n: node_t; d: dir_t; t: unit_t);
begin
  assert t = next[n][d] "a unit is handled out of order";
  assert handled[n][d][t] = 0 "a unit is handled twice";
  handled[n][d][t] := 1;
  next[n][d] := t + 1;
end;

-- Generate unit t from the local contribution alone

procedure generate(n: node_t; d: dir_t; t: unit_t);
var p: packet_t;
begin
  undefine p;
  p.kind := DATA;
  p.ts := t;
  p.beam_epoch := local_beam_epoch(n, t);
  p.stream_epoch := local_stream_epoch(n, t);
  p.crc_ok := true;
  p.hops := 0;
  for i: node_t do p.contributors[i] := false; end;
  p.mixed := false;
  p.sum_ts := t;
  p.sum_beam_epoch := p.beam_epoch;
  p.sum_stream_epoch := p.stream_epoch;
  if local_present(n, t) then p.contributors[n] := true; endif;
  mark_handled(n, d, t);
  emit(n, d, p);
end;

procedure skip(n: node_t; d: dir_t; t: unit_t);
var p: packet_t;
begin
  undefine p;
  p.kind := SKIP;
  p.ts := t;
  p.beam_epoch := local_beam_epoch(n, t);
  p.stream_epoch := local_stream_epoch(n, t);
  p.crc_ok := true;
  p.hops := 0;
  for i: node_t do p.contributors[i] := false; end;
  p.mixed := false;
  p.sum_ts := t;
  p.sum_beam_epoch := p.beam_epoch;
  p.sum_stream_epoch := p.stream_epoch;
  mark_handled(n, d, t);
  emit(n, d, p);
end;

procedure bump_hops(var p: packet_t);
begin
  if p.hops < HOP_LIMIT then p.hops := p.hops + 1; endif;
end;

function scan_due(n: node_t; d: dir_t): boolean;
var t: unit_t;
begin
  if next[n][d] >= UNITS then return false; endif;
  t := next[n][d];
  if !member(n, d, t) then return local_time(n) >= ready(t); endif;
  return local_time(n) >= deadline(n, t);
end;

-- Receive checks, in the order of the specification

procedure receive(n: node_t; d: dir_t; p: packet_t);
var t: unit_t;
var q: packet_t;
var first: boolean;
var skipped: 0..UNITS;
begin
  q := p;
  t := p.ts;
  if !p.crc_ok then return; endif;

  -- Units that were due at the arrival go first, as the scan takes them,
  -- whatever the packet's own outcome
  while scan_due(n, d) do
    if !member(n, d, next[n][d]) then
      mark_handled(n, d, next[n][d]);
    else
      generate(n, d, next[n][d]);
    endif;
  end;
  if p.hops >= HOP_LIMIT then return; endif;

  -- Forward a beam this node is off for
  if role(n, t) = OFF then
    bump_hops(q);
    emit(n, d, q);
    return;
  endif;

  if !(role(n, t) = MIDDLE | role(n, t) = TAIL) | dir_of(t) != d then return; endif;

  if t < next[n][d] then return; endif;
  if local_time(n) < ready(t) then return; endif;
  if p.beam_epoch != local_beam_epoch(n, t) | p.stream_epoch != local_stream_epoch(n, t) then
    return;
  endif;

  -- Catch up on the units lost upstream
  first := true;
  skipped := 0;
  while next[n][d] < t do
    if !member(n, d, next[n][d]) then
      mark_handled(n, d, next[n][d]);
    elsif first then
      first := false;
      generate(n, d, next[n][d]);
    else
      skipped := skipped + 1;
      skip(n, d, next[n][d]);
    endif;
  end;
  assert SPACING * (skipped + 1) < deadline(n, t) - ready(t) "catch-up burst above the deadline bound";

  -- Combine, forward or pass on the skip
  mark_handled(n, d, t);
  bump_hops(q);
  if p.kind = DATA & local_present(n, t) then
    q.contributors[n] := true;
    if q.sum_ts != t | q.sum_beam_epoch != local_beam_epoch(n, t)
       | q.sum_stream_epoch != local_stream_epoch(n, t) then
      q.mixed := true;
    endif;
  endif;
  emit(n, d, q);
end;

procedure pop(n: node_t; d: dir_t);
begin
  for i: slot_t do
    if i + 1 < links[n][d].count then
      links[n][d].slots[i] := links[n][d].slots[i + 1];
    endif;
  end;
  links[n][d].count := links[n][d].count - 1;
  undefine links[n][d].slots[links[n][d].count];
end;

-- Only the links inside the chain carry packets
function chain_link(n: node_t; d: dir_t): boolean;
begin
  return (d = 0 & n < NODES - 1) | (d = 1 & n > 0);
end;


startstate "settings"
  now := 0;
  faults := 0;
  switch_unit := 0;
  middle_off := false;
  lag_node := NODES;
  fault_node := NODES;
  fault_kind := NONE;
  fault_from := 0;
  for n: node_t do
    for d: dir_t do
      links[n][d].up := true;
      links[n][d].count := 0;
      undefine links[n][d].slots;
      next[n][d] := 0;
      last_out[n][d] := 0;
      for t: unit_t do
        handled[n][d][t] := 0;
        tail_out[n][d][t] := 0;
      end;
    end;
  end;
end;

-- Choose the settings once, before time starts

ruleset k: next_t; off: boolean; lag: node_or_none_t do
  rule "choose beam"
    now = 0 & faults = 0 & switch_unit = 0 & !middle_off & lag_node = NODES & fault_kind = NONE
    & (k = 1 | k = UNITS) & (lag = NODES | lag = 1)
  ==>
    switch_unit := k;
    middle_off := off;
    lag_node := lag;
    now := 1;
  end;
endruleset;

ruleset n: node_t; kind: fault_t; from: unit_t do
  rule "choose local fault"
    now = 1 & fault_kind = NONE & kind != NONE & faults = 0 & n > 0 & from < 2
    & forall a: node_t do forall b: dir_t do next[a][b] = 0 end end
  ==>
    fault_kind := kind;
    fault_node := n;
    fault_from := from;
  end;
endruleset;

-- Scan: pass, launch or give up waiting

ruleset n: node_t; d: dir_t do
  rule "scan"
    now > 0 & scan_due(n, d)
  ==>
  var t: unit_t;
  begin
    t := next[n][d];
    if !member(n, d, t) then
      mark_handled(n, d, t);
    else
      generate(n, d, t);
    endif;
  end;

  rule "deliver"
    now > 0 & links[n][d].count > 0
  ==>
  var p: packet_t;
  begin
    p := links[n][d].slots[0];
    pop(n, d);
    receive(neighbour(n, d), d, p);
  end;

  rule "lose packet"
    now > 0 & links[n][d].count > 0 & faults < FAULTS
  ==>
    faults := faults + 1;
    pop(n, d);
  end;

  rule "corrupt packet"
    links[n][d].count > 0 & faults < FAULTS & links[n][d].slots[0].crc_ok
  ==>
    faults := faults + 1;
    links[n][d].slots[0].crc_ok := false;
  end;

  rule "link down"
    now > 0 & chain_link(n, d) & links[n][d].up & faults < FAULTS
  ==>
    faults := faults + 1;
    links[n][d].up := false;
    links[n][d].count := 0;
    undefine links[n][d].slots;
  end;

  rule "link up"
    now > 0 & !links[n][d].up
  ==>
    links[n][d].up := true;
  end;
endruleset;

-- Advance time once nothing is due

rule "tick"
  now > 0 & now < TMAX & !exists n: node_t do exists d: dir_t do scan_due(n, d) end end
==>
  now := now + 1;
end;

rule "finished"
  now = TMAX & forall n: node_t do forall d: dir_t do links[n][d].count = 0 end end
==>
end;

-- Every unit is handled once and in order

invariant "handled once, in order"
  forall n: node_t do forall d: dir_t do forall t: unit_t do
    (t < next[n][d] -> handled[n][d][t] = 1) & (t >= next[n][d] -> handled[n][d][t] = 0)
  end end end;

-- Every unit leaves its tail by its deadline

invariant "tail output by the deadline"
  forall t: unit_t do
    now > ready(t) + DEADLINE_TAIL + 1
    -> forall n: node_t do forall d: dir_t do
         (role(n, t) = TAIL & dir_of(t) = d) -> tail_out[n][d][t] = 1
       end end
  end;

invariant "output only at the tail"
  forall n: node_t do forall d: dir_t do forall t: unit_t do
    tail_out[n][d][t] > 0 -> (role(n, t) = TAIL & dir_of(t) = d)
  end end end;
