-- Split link between the two halves of one instance, one pair of rules per cell slot

const
  LINK_LATENCY: 1;
  DECISION_LEAD: 2 * LINK_LATENCY;
  REINIT_WINDOW: 2 * LINK_LATENCY;
  AREA_SMALL: 1;
  AREA_LARGE: 2;
  DRAIN_TIME: LINK_LATENCY + 1;
  DRAIN_TIMEOUT: LINK_LATENCY + 1;
  MAX_REQUESTS: 2;
  MAX_FENCES: 1;
  MAX_LOSSES: 0;
  MAX_RESETS: 0;
  RESIZES: true;
  DISABLES: true;
  EVENT_HALVES: 1;
  ROW1_POOL: 1;
  FIX_FOLLOWER_DROP: true;
  FIX_REINIT_WINDOW: true;
  FIX_JOINT_DECISIONS: true;
  FIX_LOSS_LINK_DOWN: true;
  WAIT_LIMIT: 4 * LINK_LATENCY + 1;

type
  half_t: 0..1;
  row_t: 0..1;
  output_t: 0..3;
  local_t: 0..1;
  addr_t: 0..AREA_LARGE - 1;
  count_t: 0..AREA_LARGE;
  area_t: AREA_SMALL..AREA_LARGE;
  fanout_t: 0..8;
  lead_t: 0..DECISION_LEAD;
  timer_t: 0..DRAIN_TIME + DRAIN_TIMEOUT + DECISION_LEAD;

  queue_t: record
    count: count_t;
    entry: array [addr_t] of addr_t;
  end;

  settings_t: record
    area: array [row_t] of area_t;
    enabled: array [output_t] of boolean;
  end;

  word_kind: enum { NO_WORD, REQUEST, READY, START, APPLY, ABORT, LINK_UP };
  loss_kind: enum { LOSE_MULTICAST, LOSE_COPIES, LOSE_WORD };

  -- everything one half sends in one slot
  bundle_t: record
    alive: boolean;
    up: boolean;
    settings: settings_t;
    multicast: boolean;
    address: addr_t;
    follower: array [local_t] of boolean;
    copies: array [local_t] of array [addr_t] of boolean;
    reinit: array [local_t] of boolean;
    word: word_kind;
    remaining: lead_t;
    lost: boolean;
    lost_kind: loss_kind;
  end;

  seq_phase: enum { IDLE, REQUESTED, STARTING, WAIT, EMPTY, DECIDED };
  request_kind: enum { RESIZE, DISABLE, ENABLE };

  sequencer_t: record
    phase: seq_phase;
    kind: request_kind;
    row: row_t;
    port: output_t;
    value: area_t;
    countdown: lead_t;
    timer: timer_t;
    apply: boolean;
    check: boolean;
    waited: 0..WAIT_LIMIT;
  end;

  link_state: enum { DOWN, UP };

  half_state: record
    in_reset: boolean;
    configured: boolean;
    settings: settings_t;
    link: link_state;
    joining: lead_t;
    seq: sequencer_t;
  end;

  departure_t: record
    valid: boolean;
    row: row_t;
    address: addr_t;
  end;

  step_t: enum { DEPART, ARRIVE };

var
  step: step_t;
  halves: array [half_t] of half_state;
  bits: array [row_t] of array [addr_t] of array [output_t] of boolean;
  queues: array [row_t] of array [output_t] of queue_t;
  fenced: array [row_t] of array [output_t] of boolean;
  reinit_due: array [row_t] of array [output_t] of boolean;
  history: array [row_t] of array [1..REINIT_WINDOW] of addr_t;
  line: array [half_t] of array [1..LINK_LATENCY] of bundle_t;
  departed: array [output_t] of departure_t;
  requests: 0..MAX_REQUESTS;
  fences: 0..MAX_FENCES;
  losses: 0..MAX_LOSSES;
  resets: 0..MAX_RESETS;

-- Numbering

function half_of(o: output_t): half_t;
begin
  return o / 2;
end;

function output_of(h: half_t; j: local_t): output_t;
begin
  return 2 * h + j;
end;

function local_of(o: output_t): local_t;
begin
  return o % 2;
end;

-- A fan-out names at most one output of each half: f / 3 is the owner's
-- output plus one, f % 3 the follower's, and 0 is no arrival.
function in_fanout(h: half_t; f: fanout_t; o: output_t): boolean;
begin
  if half_of(o) = h then
    return f / 3 = local_of(o) + 1;
  end;
  return f % 3 = local_of(o) + 1;
end;

-- Queues

procedure clear_queue(var q: queue_t);
begin
  q.count := 0;
  undefine q.entry;
end;

function holds(q: queue_t; a: addr_t): boolean;
begin
  for i: addr_t do
    if i < q.count then
      if q.entry[i] = a then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure push(var q: queue_t; a: addr_t);
begin
  if holds(q, a) then
    error "copy queued twice";
  end;
  q.entry[q.count] := a;
  q.count := q.count + 1;
end;

procedure pop(var q: queue_t; var a: addr_t);
begin
  a := q.entry[0];
  for i: addr_t do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

-- Idle entries

procedure clear_bundle(var b: bundle_t);
begin
  b.alive := false;
  undefine b.up;
  undefine b.settings;
  b.multicast := false;
  undefine b.address;
  undefine b.follower;
  for j: local_t do
    b.reinit[j] := false;
    for a: addr_t do
      b.copies[j][a] := false;
    end;
  end;
  b.word := NO_WORD;
  undefine b.remaining;
  b.lost := false;
  undefine b.lost_kind;
end;

function has_copies(b: bundle_t): boolean;
begin
  for j: local_t do
    if b.reinit[j] then
      return true;
    end;
    for a: addr_t do
      if b.copies[j][a] then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure seq_idle(h: half_t);
begin
  halves[h].seq.phase := IDLE;
  undefine halves[h].seq.kind;
  undefine halves[h].seq.row;
  undefine halves[h].seq.port;
  undefine halves[h].seq.value;
  undefine halves[h].seq.countdown;
  undefine halves[h].seq.timer;
  undefine halves[h].seq.apply;
  undefine halves[h].seq.check;
  undefine halves[h].seq.waited;
end;

-- Views of one half

function flushing(h: half_t; o: output_t): boolean;
begin
  if halves[h].seq.phase != EMPTY & halves[h].seq.phase != DECIDED then
    return false;
  end;
  if halves[h].seq.kind != DISABLE then
    return false;
  end;
  return halves[h].seq.port = o;
end;

function enabled(h: half_t; o: output_t): boolean;
begin
  return halves[h].configured & halves[h].settings.enabled[o];
end;

-- The owner's filter of a multicast fan-out
function passes(h: half_t; r: row_t; o: output_t): boolean;
begin
  if half_of(o) != h & halves[h].link != UP then
    return false;
  end;
  if half_of(o) = h & reinit_due[r][o] then
    return false;
  end;
  if !enabled(h, o) then
    return false;
  end;
  if FIX_FOLLOWER_DROP & flushing(h, o) then
    return false;
  end;
  return true;
end;

-- A follower answers a copy that it cannot queue at once.
function refuses(h: half_t; r: row_t; o: output_t): boolean;
begin
  if !FIX_FOLLOWER_DROP then
    return false;
  end;
  return !enabled(h, o) | flushing(h, o) | fenced[r][o] | reinit_due[r][o];
end;

function can_depart(r: row_t; o: output_t): boolean;
var
  h: half_t;
begin
  h := half_of(o);
  if halves[h].in_reset | fenced[r][o] | queues[r][o].count = 0 then
    return false;
  end;
  return enabled(h, o) | flushing(h, o);
end;

-- Arrivals of a row stop LINK_LATENCY slots before the end of the drain
-- time, so that the follower's empty check sees the last copy.
function row_open(r: row_t): boolean;
var
  h: half_t;
begin
  h := r;
  if halves[h].in_reset | !halves[h].configured then
    return false;
  end;
  if reinit_due[r][output_of(h, 0)] & reinit_due[r][output_of(h, 1)] then
    return false;
  end;
  if halves[h].seq.phase = IDLE | halves[h].seq.phase = REQUESTED |
     halves[h].seq.phase = STARTING then
    return true;
  end;
  if halves[h].seq.kind != RESIZE then
    return true;
  end;
  if halves[h].seq.row != r then
    return true;
  end;
  if halves[h].seq.phase = WAIT then
    return halves[h].seq.timer > LINK_LATENCY;
  end;
  return false;
end;

-- Row 1 uses only the first ROW1_POOL addresses of its area, 0 or 1.
function first_free(r: row_t): count_t;
var
  free: boolean;
begin
  for a: addr_t do
    if a < halves[r].settings.area[r] & (r = 0 | a < ROW1_POOL) then
      free := true;
      for o: output_t do
        if bits[r][a][o] then
          free := false;
        end;
      end;
      if free then
        return a;
      end;
    end;
  end;
  return AREA_LARGE;
end;

function pool_empty(r: row_t): boolean;
begin
  return first_free(r) = AREA_LARGE;
end;

-- A copy of (r, a) at o anywhere in the two halves or on the link
function copy_exists(r: row_t; a: addr_t; o: output_t): boolean;
var
  s: half_t;
begin
  if holds(queues[r][o], a) then
    return true;
  end;
  if departed[o].valid then
    if departed[o].row = r & departed[o].address = a then
      return true;
    end;
  end;
  s := r;
  if half_of(o) != s then
    for i: 1..LINK_LATENCY do
      if line[s][i].multicast then
        if line[s][i].address = a & line[s][i].follower[local_of(o)] then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function protected(r: row_t; a: addr_t): boolean;
begin
  if !FIX_REINIT_WINDOW then
    return false;
  end;
  for i: 1..REINIT_WINDOW do
    if !isundefined(history[r][i]) then
      if history[r][i] = a then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Link down

procedure go_down(h: half_t);
var
  r: row_t;
begin
  halves[h].link := DOWN;
  undefine halves[h].joining;

  -- follower copies of the partner's row are lost
  r := 1 - h;
  for j: local_t do
    clear_queue(queues[r][output_of(h, j)]);
  end;

  -- partner bits of the own row
  for a: addr_t do
    for j: local_t do
      bits[h][a][output_of(1 - h, j)] := false;
    end;
  end;
  for i: 1..REINIT_WINDOW do
    undefine history[h][i];
  end;
end;

procedure reset_half(h: half_t);
begin
  halves[h].in_reset := true;
  halves[h].configured := false;
  for r: row_t do
    halves[h].settings.area[r] := AREA_SMALL;
    for j: local_t do
      clear_queue(queues[r][output_of(h, j)]);
      fenced[r][output_of(h, j)] := false;
      reinit_due[r][output_of(h, j)] := false;
    end;
  end;
  for o: output_t do
    halves[h].settings.enabled[o] := false;
  end;
  for a: addr_t do
    for o: output_t do
      bits[h][a][o] := false;
    end;
  end;
  for i: 1..REINIT_WINDOW do
    undefine history[h][i];
  end;
  halves[h].link := DOWN;
  undefine halves[h].joining;
  seq_idle(h);
end;

-- Settings of a request, at phase 0 of its apply slot

procedure apply_request(h: half_t);
begin
  switch halves[h].seq.kind
  case RESIZE:
    halves[h].settings.area[halves[h].seq.row] := halves[h].seq.value;
    for j: local_t do
      reinit_due[halves[h].seq.row][output_of(h, j)] := true;
    end;
  case DISABLE:
    halves[h].settings.enabled[halves[h].seq.port] := false;
    if half_of(halves[h].seq.port) = h then
      for r: row_t do
        reinit_due[r][halves[h].seq.port] := true;
      end;
    end;
  case ENABLE:
    halves[h].settings.enabled[halves[h].seq.port] := true;
  end;
  seq_idle(h);
end;

-- Empty check of the covered crosspoints, a fenced one counting as empty
function covered_empty(h: half_t): boolean;
var
  o: output_t;
begin
  for j: local_t do
    o := output_of(h, j);
    for r: row_t do
      if queues[r][o].count > 0 & !fenced[r][o] then
        if halves[h].seq.kind = RESIZE then
          if halves[h].seq.row = r then
            return false;
          end;
        elsif halves[h].seq.kind = DISABLE then
          if halves[h].seq.port = o then
            return false;
          end;
        end;
      end;
    end;
  end;
  return true;
end;

procedure decide(h: half_t; apply: boolean; lead: lead_t);
begin
  halves[h].seq.phase := DECIDED;
  halves[h].seq.apply := apply;
  halves[h].seq.countdown := lead;
  undefine halves[h].seq.timer;
  undefine halves[h].seq.check;
end;

-- Phase 0 of the next slot: countdowns, starts, applies and the empty check
procedure next_slot(h: half_t);
begin
  if !isundefined(halves[h].joining) then
    if halves[h].joining > 0 then
      halves[h].joining := halves[h].joining - 1;
    end;
  end;

  switch halves[h].seq.phase
  case REQUESTED:
    if halves[h].seq.waited = WAIT_LIMIT then
      error "request waits for its partner beyond the bound";
    end;
    halves[h].seq.waited := halves[h].seq.waited + 1;
  case STARTING:
    halves[h].seq.countdown := halves[h].seq.countdown - 1;
    if halves[h].seq.countdown = 0 then
      undefine halves[h].seq.countdown;
      if halves[h].seq.kind = ENABLE then
        apply_request(h);
      else
        halves[h].seq.phase := WAIT;
        halves[h].seq.timer := DRAIN_TIME;
      end;
    end;
  case WAIT:
    halves[h].seq.timer := halves[h].seq.timer - 1;
    if halves[h].seq.timer = 0 then
      halves[h].seq.phase := EMPTY;
      if h = 1 & FIX_JOINT_DECISIONS then
        halves[h].seq.timer := DRAIN_TIMEOUT + DECISION_LEAD;
      else
        halves[h].seq.timer := DRAIN_TIMEOUT;
      end;
    end;
  case EMPTY:
    if halves[h].seq.timer > 0 then
      halves[h].seq.timer := halves[h].seq.timer - 1;
    end;
  case DECIDED:
    halves[h].seq.countdown := halves[h].seq.countdown - 1;
    if halves[h].seq.countdown = 0 then
      if halves[h].seq.apply then
        apply_request(h);
      else
        seq_idle(h);
      end;
    end;
  end;

  if halves[h].seq.phase = EMPTY then
    halves[h].seq.check := covered_empty(h);
  end;
end;

-- Sequencer decisions of a slot, from what the slot brought over the link
procedure sequence(h: half_t; heard: word_kind; var out: bundle_t);
var
  joint: boolean;
  alone: boolean;
begin
  joint := halves[h].link = UP;
  alone := halves[h].link = DOWN & isundefined(halves[h].joining);

  switch halves[h].seq.phase
  case REQUESTED:
    if joint then
      if h = 0 & heard = REQUEST then
        halves[h].seq.phase := STARTING;
        undefine halves[h].seq.waited;
        halves[h].seq.countdown := DECISION_LEAD;
      elsif h = 1 then
        out.word := REQUEST;
      end;
    elsif alone then
      halves[h].seq.phase := STARTING;
      undefine halves[h].seq.waited;
      halves[h].seq.countdown := 1;
    end;
  case EMPTY:
    if joint & FIX_JOINT_DECISIONS then
      if h = 0 then
        if halves[h].seq.check & heard = READY then
          decide(h, true, DECISION_LEAD);
        elsif halves[h].seq.timer = 0 then
          decide(h, false, DECISION_LEAD);
        end;
      else
        if halves[h].seq.check then
          out.word := READY;
        end;
        if halves[h].seq.timer = 0 then
          go_down(h);
        end;
      end;
    elsif joint then
      if halves[h].seq.check then
        out.word := READY;
      end;
      if halves[h].seq.check & heard = READY then
        decide(h, true, 2);
      elsif halves[h].seq.timer = 0 then
        decide(h, false, 1);
      end;
    else
      if halves[h].seq.check then
        decide(h, true, 2);
      elsif halves[h].seq.timer = 0 then
        decide(h, false, 1);
      end;
    end;
  end;

  -- half 0 repeats every decision in each slot until its slot
  if h = 0 & joint & out.word = NO_WORD then
    if halves[h].seq.phase = STARTING then
      out.word := START;
      out.remaining := halves[h].seq.countdown;
    elsif halves[h].seq.phase = DECIDED & FIX_JOINT_DECISIONS then
      if halves[h].seq.apply then
        out.word := APPLY;
      else
        out.word := ABORT;
      end;
      out.remaining := halves[h].seq.countdown;
    end;
  end;
end;

-- Half 1 takes the first good copy of a decision, and every later copy
-- must name the same slot.
procedure hear_decision(h: half_t; b: bundle_t);
var
  left: 0..DECISION_LEAD;
  phase: seq_phase;
begin
  if b.remaining <= LINK_LATENCY then
    return;
  end;
  left := b.remaining - LINK_LATENCY;
  phase := halves[h].seq.phase;

  if b.word = START then
    if phase = REQUESTED then
      halves[h].seq.phase := STARTING;
      undefine halves[h].seq.waited;
      halves[h].seq.countdown := left;
    elsif phase = STARTING then
      if halves[h].seq.countdown != left then
        error "decision copies disagree";
      end;
    else
      error "start decision outside a request";
    end;
  else
    if phase = EMPTY then
      decide(h, b.word = APPLY, left);
    elsif phase = DECIDED then
      if halves[h].seq.countdown != left | halves[h].seq.apply != (b.word = APPLY) then
        error "decision copies disagree";
      end;
    else
      error "apply or abort decision outside a drain";
    end;
  end;
end;

-- A request that has not started yet does not hold back the link.
function not_started(h: half_t): boolean;
begin
  return halves[h].seq.phase = IDLE | halves[h].seq.phase = REQUESTED;
end;

-- What arrives at half h in this slot
procedure receive(h: half_t; var out: bundle_t; var heard: word_kind);
var
  b: bundle_t;
  r: row_t;
  o: output_t;
  take: boolean;
begin
  b := line[1 - h][1];
  heard := NO_WORD;

  if halves[h].link = UP then
    if b.lost & FIX_LOSS_LINK_DOWN then
      go_down(h);
      return;
    end;
    if !b.alive then
      go_down(h);
      return;
    end;
    if !b.up then
      go_down(h);
      return;
    end;
  else
    -- the link comes up in the announced slot when both halves agree
    if !isundefined(halves[h].joining) then
      if halves[h].joining = 0 then
        undefine halves[h].joining;
        if b.alive & !b.lost & not_started(h) then
          if b.up & b.settings = halves[h].settings then
            halves[h].link := UP;
          end;
        end;
      end;
      return;
    end;
    if b.lost | !b.alive then
      return;
    end;
    if h = 0 & b.up = false & halves[h].configured & not_started(h) then
      if b.settings = halves[h].settings then
        halves[h].joining := DECISION_LEAD;
        out.word := LINK_UP;
        out.remaining := DECISION_LEAD;
      end;
    elsif h = 1 & b.word = LINK_UP & not_started(h) then
      if b.remaining > LINK_LATENCY then
        halves[h].joining := b.remaining - LINK_LATENCY;
      end;
    end;
    return;
  end;

  -- copy records for the own row, then reinit records
  r := h;
  take := !b.lost | b.lost_kind != LOSE_COPIES;
  for j: local_t do
    o := output_of(1 - h, j);
    for a: addr_t do
      if b.copies[j][a] & take then
        if !bits[r][a][o] then
          error "copy record for a clear bit";
        end;
        bits[r][a][o] := false;
      end;
    end;
  end;
  for j: local_t do
    o := output_of(1 - h, j);
    if b.reinit[j] & take then
      for a: addr_t do
        if !protected(r, a) then
          bits[r][a][o] := false;
        end;
      end;
    end;
  end;

  -- multicast record of the partner's row
  r := 1 - h;
  if b.multicast & (!b.lost | b.lost_kind != LOSE_MULTICAST) then
    for j: local_t do
      o := output_of(h, j);
      if b.follower[j] then
        if refuses(h, r, o) then
          if out.copies[j][b.address] then
            error "two copy records for one copy";
          end;
          out.copies[j][b.address] := true;
        else
          push(queues[r][o], b.address);
        end;
      end;
    end;
  end;

  -- drain words
  if b.lost & b.lost_kind = LOSE_WORD then
    return;
  end;
  heard := b.word;
  if h = 1 then
    if b.word = START | (FIX_JOINT_DECISIONS & (b.word = APPLY | b.word = ABORT)) then
      hear_decision(h, b);
    end;
  end;
end;

procedure allocate(r: row_t; f: fanout_t; var out: bundle_t);
var
  h: half_t;
  a: addr_t;
  sent: boolean;
begin
  h := r;
  a := first_free(r);
  sent := false;
  for j: local_t do
    out.follower[j] := false;
  end;
  for o: output_t do
    if in_fanout(h, f, o) & passes(h, r, o) then
      if copy_exists(r, a, o) then
        error "address allocated while a copy is queued";
      end;
      bits[r][a][o] := true;
      if half_of(o) = h then
        push(queues[r][o], a);
      else
        out.follower[local_of(o)] := true;
        sent := true;
      end;
    end;
  end;
  if sent then
    out.multicast := true;
    out.address := a;
    if FIX_REINIT_WINDOW then
      history[r][1] := a;
    end;
  else
    undefine out.follower;
  end;
end;

function fanout_taken(r: row_t; f: fanout_t): boolean;
var
  any: boolean;
begin
  any := false;
  for o: output_t do
    if in_fanout(r, f, o) & passes(r, r, o) then
      any := true;
    end;
  end;
  return any;
end;

-- Reinitialize at the end of the slot
procedure reinit_crosspoints(h: half_t; var out: bundle_t);
var
  o: output_t;
  removed: boolean;
begin
  for j: local_t do
    o := output_of(h, j);
    for r: row_t do
      if reinit_due[r][o] then
        if queues[r][o].count > 0 & !fenced[r][o] then
          error "reinit discards a queued copy";
        end;
        removed := queues[r][o].count > 0;
        clear_queue(queues[r][o]);
        fenced[r][o] := false;
        reinit_due[r][o] := false;
        if r = h then
          for a: addr_t do
            bits[r][a][o] := false;
          end;
        elsif removed then
          out.reinit[j] := true;
        end;
      end;
    end;
  end;
end;

-- Slot, part 1: each output decides one departure or flush discard from
-- the cells queued before this slot. 0 is none, 1 + r a copy of row r.

ruleset c0: 0..2 do
ruleset c1: 0..2 do
ruleset c2: 0..2 do
ruleset c3: 0..2 do
  rule "departures"
    step = DEPART &
    (c0 = 0 | can_depart(c0 - 1, 0)) &
    (c1 = 0 | can_depart(c1 - 1, 1)) &
    (c2 = 0 | can_depart(c2 - 1, 2)) &
    (c3 = 0 | can_depart(c3 - 1, 3))
  ==>
  var
    choice: 0..2;
    a: addr_t;
  begin
    for o: output_t do
      switch o
      case 0: choice := c0;
      case 1: choice := c1;
      case 2: choice := c2;
      else choice := c3;
      end;
      if choice > 0 then
        pop(queues[choice - 1][o], a);
        departed[o].valid := true;
        departed[o].row := choice - 1;
        departed[o].address := a;
      end;
    end;
    step := ARRIVE;
  end;
end; end; end; end;

-- Slot, part 2: arrivals, the link and the sequencers. 0 is no arrival.

ruleset f0: fanout_t do
ruleset f1: 0..8 * ROW1_POOL do
  rule "arrivals and link"
    step = ARRIVE &
    (f0 = 0 | (row_open(0) & !pool_empty(0) & fanout_taken(0, f0))) &
    (f1 = 0 | (row_open(1) & !pool_empty(1) & fanout_taken(1, f1)))
  ==>
  var
    out: array [half_t] of bundle_t;
    heard: word_kind;
    f: fanout_t;
    d: departure_t;
  begin
    for h: half_t do
      clear_bundle(out[h]);
      if !halves[h].in_reset then
        -- allocation history of the own row
        for i: 1..REINIT_WINDOW do
          if i < REINIT_WINDOW then
            if isundefined(history[h][REINIT_WINDOW - i]) then
              undefine history[h][REINIT_WINDOW - i + 1];
            else
              history[h][REINIT_WINDOW - i + 1] := history[h][REINIT_WINDOW - i];
            end;
          end;
        end;
        undefine history[h][1];

        if h = 0 then
          f := f0;
        else
          f := f1;
        end;
        if f != 0 then
          allocate(h, f, out[h]);
        end;

        receive(h, out[h], heard);

        -- departures of the slot clear their bits or send copy records
        for j: local_t do
          d := departed[output_of(h, j)];
          if d.valid then
            if d.row = h then
              bits[h][d.address][output_of(h, j)] := false;
            elsif halves[h].link = UP then
              if out[h].copies[j][d.address] then
                error "two copy records for one copy";
              end;
              out[h].copies[j][d.address] := true;
            end;
          end;
        end;

        sequence(h, heard, out[h]);
        if h = 0 & halves[h].link = DOWN & !isundefined(halves[h].joining) then
          if halves[h].joining > 0 then
            out[h].word := LINK_UP;
            out[h].remaining := halves[h].joining;
          end;
        end;
        reinit_crosspoints(h, out[h]);

        -- a half that is down sends only its alive word
        out[h].alive := true;
        out[h].up := halves[h].link = UP | !isundefined(halves[h].joining);
        out[h].settings := halves[h].settings;
        if halves[h].link = DOWN then
          out[h].multicast := false;
          undefine out[h].address;
          undefine out[h].follower;
          for j: local_t do
            out[h].reinit[j] := false;
            for a: addr_t do
              out[h].copies[j][a] := false;
            end;
          end;
          if out[h].word != LINK_UP then
            out[h].word := NO_WORD;
            undefine out[h].remaining;
          end;
        end;
        if out[h].word = NO_WORD | out[h].word = REQUEST | out[h].word = READY then
          undefine out[h].remaining;
        end;

        next_slot(h);
      end;
    end;

    for o: output_t do
      departed[o].valid := false;
      undefine departed[o].row;
      undefine departed[o].address;
    end;

    for s: half_t do
      for i: 1..LINK_LATENCY do
        if i < LINK_LATENCY then
          line[s][i] := line[s][i + 1];
        end;
      end;
      line[s][LINK_LATENCY] := out[s];
    end;
    step := DEPART;
  end;
end; end;

-- Events between slots

ruleset r: row_t do
ruleset v: area_t do
  rule "joint resize"
    RESIZES & step = DEPART & requests < MAX_REQUESTS &
    !halves[0].in_reset & !halves[1].in_reset &
    halves[0].configured & halves[1].configured &
    halves[0].seq.phase = IDLE & halves[1].seq.phase = IDLE &
    (halves[0].settings.area[r] != v | halves[1].settings.area[r] != v) &
    (halves[0].link = DOWN | halves[0].settings.area[r] != v)
  ==>
  begin
    requests := requests + 1;
    for h: half_t do
      if halves[h].settings.area[r] != v then
        halves[h].seq.phase := REQUESTED;
        halves[h].seq.waited := 0;
        halves[h].seq.kind := RESIZE;
        halves[h].seq.row := r;
        halves[h].seq.value := v;
      end;
    end;
  end;
end; end;

ruleset h: half_t do
  rule "joint disable"
    DISABLES & step = DEPART & requests < MAX_REQUESTS &
    (EVENT_HALVES = 2 | h = 1) &
    !halves[0].in_reset & !halves[1].in_reset &
    halves[0].configured & halves[1].configured &
    halves[0].seq.phase = IDLE & halves[1].seq.phase = IDLE &
    enabled(0, output_of(h, 0)) & enabled(1, output_of(h, 0))
  ==>
  begin
    requests := requests + 1;
    for g: half_t do
      halves[g].seq.phase := REQUESTED;
      halves[g].seq.waited := 0;
      halves[g].seq.kind := DISABLE;
      halves[g].seq.port := output_of(h, 0);
    end;
  end;

  rule "joint enable"
    DISABLES & step = DEPART & requests < MAX_REQUESTS &
    (EVENT_HALVES = 2 | h = 1) &
    !halves[0].in_reset & !halves[1].in_reset &
    halves[0].configured & halves[1].configured &
    halves[0].seq.phase = IDLE & halves[1].seq.phase = IDLE &
    (!enabled(0, output_of(h, 0)) | !enabled(1, output_of(h, 0)))
  ==>
  begin
    requests := requests + 1;
    for g: half_t do
      if !enabled(g, output_of(h, 0)) then
        halves[g].seq.phase := REQUESTED;
        halves[g].seq.waited := 0;
        halves[g].seq.kind := ENABLE;
        halves[g].seq.port := output_of(h, 0);
      end;
    end;
  end;

  -- A double-bit error in the records that arrive at half h in the next slot
  ruleset k: loss_kind do
    rule "double error"
      step = DEPART & losses < MAX_LOSSES & halves[h].link = UP & !line[1 - h][1].lost &
      ((FIX_LOSS_LINK_DOWN & k = LOSE_MULTICAST) |
       (!FIX_LOSS_LINK_DOWN & k = LOSE_MULTICAST & line[1 - h][1].multicast) |
       (!FIX_LOSS_LINK_DOWN & k = LOSE_COPIES & has_copies(line[1 - h][1])) |
       (!FIX_LOSS_LINK_DOWN & k = LOSE_WORD & line[1 - h][1].word != NO_WORD))
    ==>
    begin
      losses := losses + 1;
      line[1 - h][1].lost := true;
      line[1 - h][1].lost_kind := k;
    end;
  end;

  rule "reset"
    step = DEPART & resets < MAX_RESETS & !halves[h].in_reset
  ==>
  begin
    resets := resets + 1;
    reset_half(h);
  end;

  rule "reset ends"
    step = DEPART & halves[h].in_reset
  ==>
  begin
    halves[h].in_reset := false;
  end;

  -- Software writes the settings of a chip that came out of reset.
  ruleset v0: area_t do
  ruleset v1: area_t do
    rule "settings written"
      step = DEPART & !halves[h].in_reset & !halves[h].configured
    ==>
    begin
      halves[h].configured := true;
      halves[h].settings.area[0] := v0;
      halves[h].settings.area[1] := v1;
      for o: output_t do
        halves[h].settings.enabled[o] := true;
      end;
    end;
  end; end;
end;

-- A double error fences a follower crosspoint, and a later drain of its
-- column reinitializes it at the end of a slot.
ruleset r: row_t do
ruleset j: local_t do
  rule "fence"
    step = DEPART & fences < MAX_FENCES & (EVENT_HALVES = 2 | r = 0) &
    !halves[1 - r].in_reset & !fenced[r][output_of(1 - r, j)]
  ==>
  begin
    fences := fences + 1;
    fenced[r][output_of(1 - r, j)] := true;
  end;

  rule "reinit of a fenced crosspoint"
    step = DEPART & fenced[r][output_of(1 - r, j)] & !reinit_due[r][output_of(1 - r, j)]
  ==>
  begin
    reinit_due[r][output_of(1 - r, j)] := true;
  end;
end; end;

startstate "both halves up"
begin
  step := DEPART;
  for h: half_t do
    halves[h].in_reset := false;
    halves[h].configured := true;
    for r: row_t do
      halves[h].settings.area[r] := AREA_LARGE;
    end;
    for o: output_t do
      halves[h].settings.enabled[o] := true;
    end;
    halves[h].link := UP;
    undefine halves[h].joining;
    seq_idle(h);
    for i: 1..LINK_LATENCY do
      clear_bundle(line[h][i]);
      line[h][i].alive := true;
      line[h][i].up := true;
      line[h][i].settings := halves[h].settings;
    end;
  end;
  for r: row_t do
    for a: addr_t do
      for o: output_t do
        bits[r][a][o] := false;
      end;
    end;
    for o: output_t do
      clear_queue(queues[r][o]);
      fenced[r][o] := false;
      reinit_due[r][o] := false;
    end;
    for i: 1..REINIT_WINDOW do
      undefine history[r][i];
    end;
  end;
  for o: output_t do
    departed[o].valid := false;
    undefine departed[o].row;
    undefine departed[o].address;
  end;
  requests := 0;
  fences := 0;
  losses := 0;
  resets := 0;
end;

-- Checks

function records_in_flight(): boolean;
begin
  for s: half_t do
    for i: 1..LINK_LATENCY do
      if line[s][i].multicast then
        return true;
      end;
      for j: local_t do
        if line[s][i].reinit[j] then
          return true;
        end;
        for a: addr_t do
          if line[s][i].copies[j][a] then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

function drained(): boolean;
begin
  if step != DEPART | records_in_flight() then
    return false;
  end;
  if halves[0].link != halves[1].link then
    return false;
  end;
  for r: row_t do
    for o: output_t do
      if queues[r][o].count > 0 | reinit_due[r][o] then
        return false;
      end;
    end;
  end;
  return true;
end;

function all_free(): boolean;
begin
  for r: row_t do
    for a: addr_t do
      for o: output_t do
        if bits[r][a][o] then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

invariant "address leaked after a drain"
  !drained() | all_free();

invariant "halves hold different areas while the link is up"
  halves[0].link = DOWN | halves[1].link = DOWN |
  halves[0].settings.area = halves[1].settings.area;

invariant "copy queued at a disabled output"
  forall r: row_t do forall o: output_t do
    queues[r][o].count = 0 | enabled(half_of(o), o) | flushing(half_of(o), o) |
    reinit_due[r][o]
  end end;

invariant "own copy without its bit"
  step != DEPART |
  forall r: row_t do forall a: addr_t do forall j: local_t do
    bits[r][a][output_of(r, j)] = holds(queues[r][output_of(r, j)], a)
  end end end;

invariant "follower copy without its bit"
  forall r: row_t do forall a: addr_t do forall j: local_t do
    halves[r].link != UP | !holds(queues[r][output_of(1 - r, j)], a) |
    bits[r][a][output_of(1 - r, j)]
  end end end;

-- Every run must reach the events its constants allow.

cover "joint resize applied"
  !RESIZES | MAX_REQUESTS = 0 |
  (halves[0].link = UP & halves[1].link = UP & halves[0].settings.area[0] != AREA_LARGE);

cover "joint disable applied"
  !DISABLES | MAX_REQUESTS = 0 |
  (halves[0].link = UP & halves[1].link = UP & !enabled(0, 2) & !enabled(1, 2));

cover "fenced follower crosspoint with a copy"
  MAX_FENCES = 0 | queues[0][2].count + queues[0][3].count > 0 & (fenced[0][2] | fenced[0][3]);

cover "reinit record beside a protected address"
  MAX_FENCES = 0 | !FIX_REINIT_WINDOW |
  exists j: local_t do line[1][1].reinit[j] &
    exists a: addr_t do protected(0, a) & bits[0][a][output_of(1, j)] end
  end;

cover "both halves up again"
  MAX_RESETS + MAX_LOSSES = 0 |
  (halves[0].link = UP & halves[1].link = UP & resets + losses > 0);

cover "row 1 copy at the follower"
  ROW1_POOL = 0 | queues[1][0].count + queues[1][1].count > 0;

