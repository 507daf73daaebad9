-- Ring engine pipeline model

const
  FLOWS: 2;
  UNITS: 4;
  ROWS: 2;
  PERIOD: 8;
  READY0: 32;
  WRITE0: 19;
  ROW_CYCLES: 4;
  SKEW_UNITS: 4;
  -- One cycle stands for 64 samples. At this scale the earlier limit
  -- 16 SkewRows - 1,800, above the present one, leaves 15 cycles from a
  -- deadline to the overwrite of the first row.
  DEADLINE: 4;
  DECIDE_LATENCY: 5;
  RX_SLOTS: 2;
  WRITER_SLOTS: 4;
  TX_PACKETS: 4;
  TX_BOUND: 6;
  EARLY_WINDOW: 2;
  LATE_WINDOW: 3;
  CORRUPT: 2;
  TSTART: 29;
  -- The ring_lock target of make model sets FROM_RESET to start unlocked from
  -- a reset. Otherwise the flows are already tracked at TSTART.
  FROM_RESET: false;
  LOCK_LAST: 35;
  TMAX: 84;

type
  flow_t: 0..FLOWS - 1;
  unit_t: 0..UNITS - 1;
  next_t: 0..UNITS;
  time_t: 0..TMAX;
  flit_t: 0..ROWS + 1;
  rx_slot_t: 0..RX_SLOTS - 1;
  rx_ref_t: 0..RX_SLOTS;
  rx_state_t: enum {FREE, FILLING, COMPLETE, DECIDED};
  stage_t: 0..DECIDE_LATENCY - 1;
  init_t: 0..3;
  writer_slot_t: 0..WRITER_SLOTS - 1;
  writer_count_t: 0..WRITER_SLOTS;
  tx_slot_t: 0..TX_PACKETS - 1;
  tx_count_t: 0..TX_PACKETS;

  rx_entry_t: record
    state: rx_state_t;
    locked: boolean;
    flow: flow_t;
    ts: unit_t;
    crc_ok: boolean;
    skip: boolean;
    first_done: boolean;
    age: 0..1;
    -- Units below due_below were due at the arrival, and early is the early
    -- check made at the arrival
    due_below: next_t;
    early: boolean;
  end;

  -- A decision writes the units from first to last, last being the accepted
  -- or generated one. A lost first unit is generated and the others are skips.
  decision_t: record
    valid: boolean;
    flow: flow_t;
    first: unit_t;
    last: unit_t;
    new_next: next_t;
    last_skip: boolean;
    from_rx: boolean;
    rx: rx_ref_t;
    drop: boolean;
  end;

  tx_entry_t: record
    flits: flit_t;
    written: flit_t;
  end;

var
  now: time_t;
  corrupted: 0..CORRUPT;

  -- time base and restart of the flows, init counting the restart cycles
  locked: boolean;
  arm: boolean;
  init: init_t;
  tracking: boolean;
  restart_next: next_t;
  -- ghost: first locked cycle
  locked_at: time_t;

  -- upstream sender
  up_next: array [flow_t] of next_t;
  up_busy: boolean;
  up_flow: flow_t;
  up_ts: unit_t;
  up_left: flit_t;
  up_crc_ok: boolean;
  up_skip: boolean;

  -- receive queue
  rx: array [rx_slot_t] of rx_entry_t;
  rx_in: rx_ref_t;
  rx_dropping: boolean;

  -- flow table and decision pipeline
  next: array [flow_t] of next_t;
  scan: flow_t;
  scan_turn: boolean;
  pipe: array [stage_t] of decision_t;
  -- Units due at the arrival of the first packet that found none of its flow
  -- waiting, kept while packets of the flow wait
  hold_due: array [flow_t] of next_t;

  -- writer and transmit queue
  writer: array [writer_slot_t] of decision_t;
  writer_count: writer_count_t;
  unit_now: next_t;
  flit_now: flit_t;
  tx: array [tx_slot_t] of tx_entry_t;
  tx_count: tx_count_t;

  -- ghost: next unit expected on the link per flow
  out_next: array [flow_t] of next_t;

function ready(t: unit_t): time_t;
begin
  return READY0 + PERIOD * t;
end;

function row_written(t: unit_t; r: 0..ROWS - 1): time_t;
begin
  return WRITE0 + PERIOD * t + ROW_CYCLES * r;
end;

function tx_flits(): 0..TX_PACKETS * (ROWS + 1);
var total: 0..TX_PACKETS * (ROWS + 1);
begin
  total := 0;
  for i: tx_slot_t do
    if i < tx_count then total := total + tx[i].written; endif;
  end;
  return total;
end;

-- Transmit link, one flit per cycle from a complete packet

procedure send_flit();
begin
  if tx_count > 0 & tx[0].written = tx[0].flits then
    tx[0].written := tx[0].written - 1;
    tx[0].flits := tx[0].flits - 1;
    if tx[0].flits = 0 then
      for i: tx_slot_t do
        if i + 1 < tx_count then tx[i] := tx[i + 1]; endif;
      end;
      tx_count := tx_count - 1;
      undefine tx[tx_count];
    endif;
  endif;
end;

-- Writer, one flit per cycle

procedure free_rx(slot: rx_slot_t);
begin
  undefine rx[slot];
  rx[slot].state := FREE;
end;

procedure write_flit();
var d: decision_t;
var full: boolean;
begin
  if unit_now = UNITS then
    if writer_count = 0 then return; endif;
    unit_now := writer[0].first;
    flit_now := 0;
  endif;
  d := writer[0];
  full := (unit_now = d.first | unit_now = d.last) & !(unit_now = d.last & d.last_skip);

  -- Header flit opens a packet on the queue
  if flit_now = 0 then
    assert unit_now = out_next[d.flow] "a unit is lost or sent twice";
    out_next[d.flow] := out_next[d.flow] + 1;
    assert tx_count < TX_PACKETS "transmit queue model too small";
    tx[tx_count].written := 0;
    tx[tx_count].flits := full ? ROWS + 1 : 1;
    tx_count := tx_count + 1;
  else
    assert now >= row_written(unit_now, flit_now - 1) "a skew row is read before it is written";
    assert now < row_written(unit_now, flit_now - 1) + SKEW_UNITS * PERIOD
      "a skew row is overwritten before its unit is read";
  endif;
  tx[tx_count - 1].written := tx[tx_count - 1].written + 1;
  assert tx_flits() <= TX_BOUND "transmit queue above two packets";

  -- Step to the next flit, unit or decision
  if flit_now + 1 < tx[tx_count - 1].flits then
    flit_now := flit_now + 1;
  elsif unit_now < d.last then
    unit_now := unit_now + 1;
    flit_now := 0;
  else
    if d.rx < RX_SLOTS then free_rx(d.rx); endif;
    for i: writer_slot_t do
      if i + 1 < writer_count then writer[i] := writer[i + 1]; endif;
    end;
    writer_count := writer_count - 1;
    undefine writer[writer_count];
    unit_now := UNITS;
    flit_now := 0;
  endif;
end;

-- Decision pipeline, next is read at the first stage and written at the last

procedure retire();
var d: decision_t;
begin
  d := pipe[DECIDE_LATENCY - 1];
  for s: stage_t do
    if s > 0 then pipe[DECIDE_LATENCY - s] := pipe[DECIDE_LATENCY - 1 - s]; endif;
  end;
  undefine pipe[0];
  pipe[0].valid := false;
  assert !(d.valid & init != 0) "a decision leaves the pipeline while the flows restart";
  if d.valid & d.drop then
    free_rx(d.rx);
  elsif d.valid then
    next[d.flow] := d.new_next;
    assert writer_count < WRITER_SLOTS "job queue overflow";
    writer[writer_count] := d;
    writer_count := writer_count + 1;
  endif;
end;

function in_flight(f: flow_t): boolean;
begin
  return exists s: stage_t do pipe[s].valid & pipe[s].flow = f end;
end;

function receive_in_flight(): boolean;
begin
  return exists s: stage_t do pipe[s].valid & pipe[s].from_rx end;
end;

function decisions_in_flight(): 0..DECIDE_LATENCY;
var total: 0..DECIDE_LATENCY;
begin
  total := 0;
  for s: stage_t do
    if pipe[s].valid then total := total + 1; endif;
  end;
  return total;
end;

function waiting(f: flow_t): boolean;
begin
  return exists i: rx_slot_t do rx[i].state = COMPLETE & rx[i].crc_ok & rx[i].flow = f end;
end;

function due_count(at: time_t): next_t;
var total: next_t;
begin
  total := 0;
  for u: unit_t do
    if at >= ready(u) + DEADLINE then total := total + 1; endif;
  end;
  return total;
end;

function oldest_complete(): rx_ref_t;
var pick: rx_ref_t;
begin
  pick := RX_SLOTS;
  for i: rx_slot_t do
    if rx[i].state = COMPLETE then
      if pick = RX_SLOTS then
        pick := i;
      elsif rx[i].age < rx[pick].age then
        pick := i;
      endif;
    endif;
  end;
  return pick;
end;

procedure start(f: flow_t; t: unit_t; new_next: next_t; last_skip: boolean; from_rx: boolean;
                slot: rx_ref_t);
begin
  pipe[0].valid := true;
  pipe[0].flow := f;
  pipe[0].first := t;
  pipe[0].last := t;
  pipe[0].new_next := new_next;
  pipe[0].last_skip := last_skip;
  pipe[0].from_rx := from_rx;
  pipe[0].rx := slot;
  pipe[0].drop := false;
end;

-- A packet that arrived unlocked is dropped as early in the last stage

procedure start_drop(slot: rx_slot_t);
begin
  start(rx[slot].flow, rx[slot].ts, rx[slot].ts, false, true, slot);
  pipe[0].drop := true;
  rx[slot].state := DECIDED;
end;

procedure decide();
var slot: rx_ref_t;
var f: flow_t;
var t: unit_t;
var scan_want: boolean;
begin
  -- Hold every candidate while the job queue could not take it
  if writer_count + decisions_in_flight() >= WRITER_SLOTS then return; endif;

  -- Take turns with the scan, one received packet in the pipeline at a time.
  -- Received packets are picked while unlocked too, and none from the lock
  -- until the flows restart, so that the pipeline empties for the restart.
  scan_want := tracking & !arm & init = 0;
  slot := oldest_complete();
  if slot < RX_SLOTS & !(arm & locked) & init = 0 & !(scan_turn & scan_want)
     & !receive_in_flight() & !in_flight(rx[slot].flow) then
    scan_turn := scan_want;
    f := rx[slot].flow;
    t := rx[slot].ts;
    if !rx[slot].crc_ok then
      free_rx(slot);
      return;
    endif;
    if !rx[slot].locked then
      start_drop(slot);
      return;
    endif;

    -- Units due at the arrival go first, whatever the packet's outcome, each
    -- generated as its deadline requires, and leave the first generation of
    -- the catch-up to the next
    if next[f] < rx[slot].due_below & !rx[slot].first_done then
      start(f, next[f], next[f] + 1, false, true, RX_SLOTS);
      return;
    endif;
    if t < next[f] | rx[slot].early then
      free_rx(slot);
      return;
    endif;

    -- A catch-up handles one lost unit per pass, the first one generated
    if t > next[f] then
      start(f, next[f], next[f] + 1, rx[slot].first_done, true, RX_SLOTS);
      rx[slot].first_done := true;
      return;
    endif;
    rx[slot].state := DECIDED;
    start(f, t, t + 1, rx[slot].skip, true, slot);
    return;
  endif;

  -- Scan one flow per cycle for a passed deadline, passing a flow in flight
  -- or one whose waiting packet arrived before the deadline
  if !scan_want then return; endif;
  f := scan;
  scan := (scan + 1) % FLOWS;
  scan_turn := false;
  if in_flight(f) | next[f] >= UNITS then return; endif;
  if waiting(f) & next[f] >= hold_due[f] then return; endif;
  t := next[f];
  if now >= ready(t) + DEADLINE then
    start(f, t, t + 1, false, false, RX_SLOTS);
  endif;
end;

-- Receive store and forward, a full queue drops the packet at its header

procedure receive_header(f: flow_t; t: unit_t; ok: boolean; skip: boolean);
var slot: rx_ref_t;
begin
  slot := RX_SLOTS;
  for i: rx_slot_t do
    if rx[i].state = FREE & slot = RX_SLOTS then slot := i; endif;
  end;
  rx_in := slot;
  rx_dropping := slot = RX_SLOTS;
  if slot < RX_SLOTS then
    for i: rx_slot_t do
      if rx[i].state != FREE then rx[i].age := 0; endif;
    end;
    rx[slot].state := FILLING;
    rx[slot].locked := false;
    rx[slot].flow := f;
    rx[slot].ts := t;
    rx[slot].crc_ok := ok;
    rx[slot].skip := skip;
    rx[slot].first_done := false;
    rx[slot].age := 1;
    rx[slot].due_below := 0;
    rx[slot].early := false;
  endif;
end;

procedure upstream_flit();
begin
  if !up_busy then return; endif;
  up_left := up_left - 1;
  if up_left = 0 then
    up_busy := false;
    undefine up_flow;
    undefine up_ts;
    undefine up_crc_ok;
    undefine up_skip;
    -- No unit is due or ready at an arrival while unlocked
    if !rx_dropping & rx_in < RX_SLOTS then
      if rx[rx_in].crc_ok & !waiting(rx[rx_in].flow) then
        hold_due[rx[rx_in].flow] := locked ? due_count(now) : 0;
      endif;
      rx[rx_in].state := COMPLETE;
      rx[rx_in].locked := locked;
      rx[rx_in].due_below := locked ? due_count(now) : 0;
      rx[rx_in].early := !locked | now < ready(rx[rx_in].ts);
    endif;
    rx_in := RX_SLOTS;
    rx_dropping := false;
  endif;
end;

-- Restart the flows at the first locked cycle with an empty pipeline. The
-- first next is written two cycles later and the scan starts two after that.

function first_not_ready(at: time_t): next_t;
var total: next_t;
begin
  total := 0;
  for u: unit_t do
    if at >= ready(u) then total := total + 1; endif;
  end;
  return total;
end;

procedure restart_step(init_start: boolean);
begin
  if init = 2 then
    for f: flow_t do
      next[f] := restart_next;
      out_next[f] := restart_next;
    end;
  endif;
  if init_start then
    arm := false;
    restart_next := first_not_ready(now);
  elsif init = 3 then
    tracking := true;
  endif;
  if init_start then
    init := 1;
  elsif init = 0 | init = 3 then
    init := 0;
  else
    init := init + 1;
  endif;
end;

procedure clock();
var init_start: boolean;
begin
  init_start := arm & locked & init = 0 & decisions_in_flight() = 0;
  send_flit();
  write_flit();
  retire();
  decide();
  upstream_flit();
  restart_step(init_start);
  now := now + 1;
end;

procedure clear_state();
begin
  now := TSTART;
  corrupted := 0;
  for f: flow_t do
    up_next[f] := 0;
    next[f] := 0;
    hold_due[f] := 0;
    out_next[f] := 0;
  end;
  up_busy := false;
  undefine up_flow;
  undefine up_ts;
  up_left := 0;
  undefine up_crc_ok;
  undefine up_skip;
  for i: rx_slot_t do
    undefine rx[i];
    rx[i].state := FREE;
  end;
  rx_in := RX_SLOTS;
  rx_dropping := false;
  scan := 0;
  scan_turn := false;
  for s: stage_t do
    undefine pipe[s];
    pipe[s].valid := false;
  end;
  undefine writer;
  writer_count := 0;
  unit_now := UNITS;
  flit_now := 0;
  undefine tx;
  tx_count := 0;
  init := 0;
  restart_next := 0;
end;

-- From a reset the time base locks at any cycle up to LOCK_LAST, while the
-- upstream node already sends

startstate "start"
  clear_state();
  locked := !FROM_RESET;
  locked_at := TSTART;
  arm := FROM_RESET;
  tracking := !FROM_RESET;
end;

-- Upstream sends a header now, in order per flow, maybe skipping units

ruleset f: flow_t; t: unit_t; ok: boolean; skip: boolean do
  rule "upstream header"
    now < TMAX & (locked | now < LOCK_LAST) & !up_busy & t >= up_next[f]
    & now + EARLY_WINDOW >= ready(t) & now <= ready(t) + DEADLINE + LATE_WINDOW
    & (ok | corrupted < CORRUPT)
  ==>
    if !ok then corrupted := corrupted + 1; endif;
    up_next[f] := t + 1;
    up_busy := true;
    up_flow := f;
    up_ts := t;
    up_left := skip ? 1 : ROWS + 1;
    up_crc_ok := ok;
    up_skip := skip;
    receive_header(f, t, ok, skip);
    clock();
  end;
endruleset;

-- Otherwise the link idles or carries the packet in progress

rule "cycle"
  now < TMAX & (locked | now < LOCK_LAST)
==>
  clock();
end;

rule "lock"
  !locked & now <= LOCK_LAST
==>
  locked := true;
  locked_at := now;
end;

rule "finished"
  now = TMAX
==>
end;

invariant "every unit sent by the end"
  now = TMAX -> forall f: flow_t do out_next[f] = UNITS end;

invariant "transmit queue drained by the end"
  now = TMAX -> tx_count = 0;

-- Received packets never hold off the restart of the flows

invariant "flows restart within the pipeline latency of the lock"
  (locked & arm) -> now <= locked_at + DECIDE_LATENCY;

invariant "flows tracked by the end"
  now = TMAX -> tracking;
