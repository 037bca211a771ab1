-- Ingress credit protocol of one input, one rule per cell slot

const
  NUM_DOMAINS: 2;
  LIMIT_MAX: 2;
  MODULUS: 3;
  CELL_DELAY: 1;
  CREDIT_DELAY: 1;
  RECORD_DELAY: 1;
  REFRESH_PERIOD: 3;
  REVOKE_REPEATS: 2;
  DRAIN_TIME: 6;
  AGE_LIMIT: 6;
  MAX_LOSSES: 1;
  MAX_CRC_ERRORS: 0;
  MAX_RESETS: 0;
  MODE_CHANGES: true;

type
  domain_t: 0..NUM_DOMAINS - 1;
  total_t: 0..MODULUS - 1;
  count_t: 0..LIMIT_MAX;
  limit_t: 1..LIMIT_MAX;
  repeat_t: 0..REVOKE_REPEATS;
  domain_set: array [domain_t] of boolean;

  cell_t: record
    valid: boolean;
    domain: domain_t;
  end;

  update_t: record
    valid: boolean;
    domain: domain_t;
    total: total_t;
    revoke: boolean;
  end;

  control_kind: enum { NO_CONTROL, REVOKE, GRANT };

  record_t: record
    departed: domain_set;
    control: control_kind;
    target: domain_set;
    amount: array [domain_t] of count_t;
  end;

  coalescer_t: record
    total: array [domain_t] of total_t;
    frozen: domain_set;
    repeats: array [domain_t] of repeat_t;
    changed: domain_set;
    refresh_next: domain_t;
    repeat_next: domain_t;
    change_next: domain_t;
    refresh_count: 0..REFRESH_PERIOD - 1;
  end;

  ingress_t: record
    credits: array [domain_t] of count_t;
    seen: array [domain_t] of total_t;
  end;

  drain_phase: enum { IDLE, WAIT, EMPTY };
  drain_kind: enum { ENABLE, RESYNC, MODE };

  drain_t: record
    phase: drain_phase;
    kind: drain_kind;
    target: domain_set;
    timer: 0..DRAIN_TIME;
    new_limit: limit_t;
  end;

  fault_t: enum { NO_FAULT, LOSE_UPDATE, CORRUPT_HEADER };

var
  ingress: ingress_t;
  cell_line: array [0..CELL_DELAY] of cell_t;
  credit_line: array [0..CREDIT_DELAY] of update_t;
  record_line: array [1..RECORD_DELAY] of record_t;
  occupancy: array [domain_t] of count_t;
  limit: array [domain_t] of limit_t;
  enabled: boolean;
  coalescer: coalescer_t;
  drain: drain_t;
  resync_pending: boolean;
  losses: 0..MAX_LOSSES;
  crc_errors: 0..MAX_CRC_ERRORS;
  resets: 0..MAX_RESETS;
  age: array [domain_t] of 0..AGE_LIMIT;

-- Arithmetic on running totals

function modulo(value: 0..255): total_t;
begin
  return value % MODULUS;
end;

function distance(ahead: total_t; behind: total_t): total_t;
begin
  return (ahead + MODULUS - behind) % MODULUS;
end;

-- Idle entries

procedure clear_cell(var cell: cell_t);
begin
  cell.valid := false;
  undefine cell.domain;
end;

procedure clear_update(var update: update_t);
begin
  update.valid := false;
  undefine update.domain;
  undefine update.total;
  undefine update.revoke;
end;

procedure clear_record(var rec: record_t);
begin
  for d: domain_t do
    rec.departed[d] := false;
  end;
  rec.control := NO_CONTROL;
  undefine rec.target;
  undefine rec.amount;
end;

procedure drain_idle();
begin
  drain.phase := IDLE;
  undefine drain.kind;
  undefine drain.target;
  undefine drain.timer;
  undefine drain.new_limit;
end;

procedure reset_core();
begin
  for d: domain_t do
    occupancy[d] := 0;
    coalescer.total[d] := 0;
    coalescer.frozen[d] := true;
    coalescer.repeats[d] := REVOKE_REPEATS;
    coalescer.changed[d] := false;
    undefine age[d];
  end;
  coalescer.refresh_next := 0;
  coalescer.repeat_next := 0;
  coalescer.change_next := 0;
  coalescer.refresh_count := 0;
  for i: 1..RECORD_DELAY do
    clear_record(record_line[i]);
  end;
  drain_idle();
  resync_pending := false;
  enabled := false;
end;

-- Credit accounting

function control_pending(d: domain_t): boolean;
begin
  for i: 1..RECORD_DELAY do
    if record_line[i].control != NO_CONTROL then
      if record_line[i].target[d] then
        return true;
      end;
    end;
  end;
  return false;
end;

function draining(d: domain_t): boolean;
begin
  if drain.phase = IDLE then
    return false;
  end;
  return drain.target[d];
end;

-- The sum is not checked from a revoke until its grant has reached the coalescer.
function in_window(d: domain_t): boolean;
begin
  return !enabled | resync_pending | coalescer.frozen[d] | draining(d) | control_pending(d);
end;

-- Updates still on the link are applied in order, so a revoke in flight counts.
function credit_sum(d: domain_t): 0..255;
var
  credits: 0..255;
  seen: total_t;
  sum: 0..255;
begin
  credits := ingress.credits[d];
  seen := ingress.seen[d];
  for i: 0..CREDIT_DELAY do
    if credit_line[i].valid then
      if credit_line[i].domain = d then
        if credit_line[i].revoke then
          credits := 0;
        else
          credits := credits + distance(credit_line[i].total, seen);
        end;
        seen := credit_line[i].total;
      end;
    end;
  end;

  sum := credits + occupancy[d] + distance(coalescer.total[d], seen);
  for i: 0..CELL_DELAY do
    if cell_line[i].valid then
      if cell_line[i].domain = d then
        sum := sum + 1;
      end;
    end;
  end;
  for i: 1..RECORD_DELAY do
    if record_line[i].departed[d] then
      sum := sum + 1;
    end;
  end;
  return sum;
end;

function newest_total(d: domain_t): total_t;
var
  total: total_t;
begin
  total := ingress.seen[d];
  for i: 0..CREDIT_DELAY do
    if credit_line[i].valid then
      if credit_line[i].domain = d then
        total := credit_line[i].total;
      end;
    end;
  end;
  return total;
end;

-- Credits that sit in the coalescer must leave within AGE_LIMIT slots.
procedure watch(d: domain_t);
begin
  if in_window(d) | coalescer.total[d] = newest_total(d) then
    undefine age[d];
  elsif isundefined(age[d]) then
    age[d] := 0;
  elsif age[d] = AGE_LIMIT then
    error "credits held in the coalescer beyond the bound";
  else
    age[d] := age[d] + 1;
  end;
end;

-- Coalescer

procedure absorb(rec: record_t);
begin
  for d: domain_t do
    if rec.departed[d] & !coalescer.frozen[d] then
      coalescer.total[d] := modulo(coalescer.total[d] + 1);
      coalescer.changed[d] := true;
    end;
  end;

  if rec.control = REVOKE then
    for d: domain_t do
      if rec.target[d] then
        coalescer.frozen[d] := true;
        coalescer.repeats[d] := REVOKE_REPEATS;
      end;
    end;
  elsif rec.control = GRANT then
    for d: domain_t do
      if rec.target[d] then
        if !coalescer.frozen[d] then
          error "grant for a domain that is not frozen";
        end;
        coalescer.total[d] := modulo(coalescer.total[d] + rec.amount[d]);
        coalescer.frozen[d] := false;
        coalescer.repeats[d] := 0;
        coalescer.changed[d] := true;
      end;
    end;
  end;
end;

procedure send_update(d: domain_t);
begin
  credit_line[CREDIT_DELAY].valid := true;
  credit_line[CREDIT_DELAY].domain := d;
  credit_line[CREDIT_DELAY].total := coalescer.total[d];
  credit_line[CREDIT_DELAY].revoke := coalescer.frozen[d];
end;

procedure refresh_turn();
var
  d: domain_t;
begin
  d := coalescer.refresh_next;
  coalescer.refresh_next := (d + 1) % NUM_DOMAINS;
  coalescer.changed[d] := false;
  send_update(d);
end;

procedure pick_update();
var
  done: boolean;
  d: domain_t;
begin
  done := false;

  -- forced refresh
  if coalescer.refresh_count = 0 then
    refresh_turn();
    done := true;
  end;

  -- revoke repeats
  for i: 0..NUM_DOMAINS - 1 do
    if !done then
      d := (coalescer.repeat_next + i) % NUM_DOMAINS;
      if coalescer.repeats[d] > 0 then
        coalescer.repeats[d] := coalescer.repeats[d] - 1;
        coalescer.repeat_next := (d + 1) % NUM_DOMAINS;
        send_update(d);
        done := true;
      end;
    end;
  end;

  -- changed domains
  for i: 0..NUM_DOMAINS - 1 do
    if !done then
      d := (coalescer.change_next + i) % NUM_DOMAINS;
      if coalescer.changed[d] & !coalescer.frozen[d] then
        coalescer.changed[d] := false;
        coalescer.change_next := (d + 1) % NUM_DOMAINS;
        send_update(d);
        done := true;
      end;
    end;
  end;

  -- idle refresh
  if !done then
    refresh_turn();
  end;

  coalescer.refresh_count := (coalescer.refresh_count + 1) % REFRESH_PERIOD;
end;

-- Ingress interface

procedure receive(update: update_t);
var
  d: domain_t;
begin
  d := update.domain;
  if update.revoke then
    ingress.credits[d] := 0;
  else
    if ingress.credits[d] + distance(update.total, ingress.seen[d]) > LIMIT_MAX then
      error "update takes the interface beyond every limit";
    end;
    ingress.credits[d] := ingress.credits[d] + distance(update.total, ingress.seen[d]);
  end;
  ingress.seen[d] := update.total;
end;

-- Drain sequencer

function all_domains(): domain_set;
var
  target: domain_set;
begin
  for d: domain_t do
    target[d] := true;
  end;
  return target;
end;

-- Revoke and grant ride behind the credit records of their slot, so the
-- coalescer sees them in the order the core made them.
procedure revoke(target: domain_set);
begin
  if record_line[RECORD_DELAY].control != NO_CONTROL then
    error "two control records in one slot";
  end;
  record_line[RECORD_DELAY].control := REVOKE;
  record_line[RECORD_DELAY].target := target;
end;

-- Every grant is the limit minus the occupancy after this slot's departures.
procedure grant();
begin
  if record_line[RECORD_DELAY].control != NO_CONTROL then
    error "two control records in one slot";
  end;
  record_line[RECORD_DELAY].control := GRANT;
  record_line[RECORD_DELAY].target := drain.target;
  for d: domain_t do
    if drain.target[d] then
      record_line[RECORD_DELAY].amount[d] := limit[d] - occupancy[d];
    end;
  end;
  drain_idle();
end;

procedure start_drain(kind: drain_kind; target: domain_set);
begin
  drain.phase := WAIT;
  drain.kind := kind;
  drain.target := target;
  drain.timer := DRAIN_TIME;
  if kind != ENABLE then
    revoke(target);
  end;
end;

procedure advance_drain();
var
  empty: boolean;
begin
  if drain.phase = WAIT then
    drain.timer := drain.timer - 1;
    if drain.timer = 0 then
      if drain.kind = MODE then
        drain.phase := EMPTY;
      else
        if drain.kind = ENABLE then
          enabled := true;
        end;
        grant();
      end;
    end;
  end;

  if drain.phase = EMPTY then
    empty := true;
    for d: domain_t do
      if drain.target[d] & occupancy[d] != 0 then
        empty := false;
      end;
    end;
    if empty then
      for d: domain_t do
        if drain.target[d] then
          limit[d] := drain.new_limit;
        end;
      end;
      grant();
    end;
  end;

  if drain.phase = IDLE & resync_pending & record_line[RECORD_DELAY].control = NO_CONTROL then
    resync_pending := false;
    start_drain(RESYNC, all_domains());
  end;
end;

-- Choices that would change nothing are pruned.

function cell_arrives(): boolean;
begin
  if CELL_DELAY = 0 then
    return true;
  end;
  return cell_line[0].valid;
end;

-- With no credit delay the update of this slot is not known yet, so the
-- send is kept and a send without credit does nothing.
function credits_due(d: domain_t; lose: boolean): 0..255;
begin
  if CREDIT_DELAY = 0 then
    return 1;
  end;
  if lose | !credit_line[0].valid then
    return ingress.credits[d];
  end;
  if credit_line[0].domain != d then
    return ingress.credits[d];
  end;
  if credit_line[0].revoke then
    return 0;
  end;
  return ingress.credits[d] + distance(credit_line[0].total, ingress.seen[d]);
end;

function departs(set: 0..3; d: domain_t): boolean;
begin
  return (set / (d + 1)) % 2 = 1;
end;

-- One cell slot

ruleset send: 0..NUM_DOMAINS do
ruleset departures: 0..3 do
ruleset fault: fault_t do
  rule "slot"
    (fault != LOSE_UPDATE | losses < MAX_LOSSES) &
    (fault != CORRUPT_HEADER | (crc_errors < MAX_CRC_ERRORS & enabled & cell_arrives())) &
    (send = NUM_DOMAINS | credits_due(send, fault = LOSE_UPDATE) > 0) &
    (!departs(departures, 0) | occupancy[0] > 0) &
    (!departs(departures, 1) | occupancy[1] > 0)
  ==>
  var
    cell: cell_t;
    update: update_t;
  begin
    -- records from the core
    absorb(record_line[1]);
    for i: 1..RECORD_DELAY do
      if i < RECORD_DELAY then
        record_line[i] := record_line[i + 1];
      end;
    end;
    clear_record(record_line[RECORD_DELAY]);

    -- egress header update
    pick_update();
    update := credit_line[0];
    for i: 0..CREDIT_DELAY do
      if i < CREDIT_DELAY then
        credit_line[i] := credit_line[i + 1];
      end;
    end;
    clear_update(credit_line[CREDIT_DELAY]);
    if update.valid then
      if fault = LOSE_UPDATE then
        losses := losses + 1;
      else
        receive(update);
      end;
    end;

    -- interface sends
    if send < NUM_DOMAINS then
      if ingress.credits[send] > 0 then
        ingress.credits[send] := ingress.credits[send] - 1;
        cell_line[CELL_DELAY].valid := true;
        cell_line[CELL_DELAY].domain := send;
      end;
    end;

    -- departures see only cells queued before this slot
    for d: domain_t do
      if departs(departures, d) then
        occupancy[d] := occupancy[d] - 1;
        record_line[RECORD_DELAY].departed[d] := true;
      end;
    end;

    -- arrival
    cell := cell_line[0];
    for i: 0..CELL_DELAY do
      if i < CELL_DELAY then
        cell_line[i] := cell_line[i + 1];
      end;
    end;
    clear_cell(cell_line[CELL_DELAY]);
    if cell.valid & enabled then
      if fault = CORRUPT_HEADER then
        crc_errors := crc_errors + 1;
        resync_pending := true;
      elsif occupancy[cell.domain] = limit[cell.domain] then
        error "credit violation";
      else
        occupancy[cell.domain] := occupancy[cell.domain] + 1;
      end;
    end;

    advance_drain();

    for d: domain_t do
      watch(d);
    end;
  end;
end; end; end;

-- Requests between slots

ruleset d: domain_t do
  rule "mode change"
    MODE_CHANGES & enabled & drain.phase = IDLE & !resync_pending &
    record_line[RECORD_DELAY].control = NO_CONTROL
  ==>
  var
    target: domain_set;
  begin
    for e: domain_t do
      target[e] := e = d;
    end;
    start_drain(MODE, target);
    drain.new_limit := LIMIT_MAX + 1 - limit[d];
  end;
end;

-- No revoke here, because every domain has been frozen since the reset.
rule "port enable"
  !enabled & drain.phase = IDLE
==>
begin
  start_drain(ENABLE, all_domains());
end;

rule "drain time-out"
  drain.phase = EMPTY
==>
begin
  grant();
end;

-- The interface and both delay lines keep their contents.
rule "core reset"
  resets < MAX_RESETS
==>
begin
  resets := resets + 1;
  reset_core();
end;

startstate "power up"
begin
  for d: domain_t do
    ingress.credits[d] := 0;
    ingress.seen[d] := 0;
    limit[d] := d + 1;
  end;
  for i: 0..CELL_DELAY do
    clear_cell(cell_line[i]);
  end;
  for i: 0..CREDIT_DELAY do
    clear_update(credit_line[i]);
  end;
  reset_core();
  losses := 0;
  crc_errors := 0;
  resets := 0;
end;

invariant "credit sum"
  forall d: domain_t do
    in_window(d) | credit_sum(d) = limit[d]
  end;

invariant "frozen only while draining"
  forall d: domain_t do
    !coalescer.frozen[d] | !enabled | draining(d) | control_pending(d)
  end;
