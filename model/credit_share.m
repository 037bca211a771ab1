-- Credit protocol of one sharing crosspoint with two sub-port domains, one rule per cell slot

const
  NUM_DOMAINS: 2;
  GUARANTEE: 1;
  RANGE: 4;
  RANGE_SMALL: 3;
  UC_LIMIT: 3;
  SHIFT: 1;
  MODULUS: 4;
  CELL_DELAY: 1;
  CREDIT_DELAY: 1;
  RECORD_DELAY: 1;
  REFRESH_PERIOD: 3;
  REVOKE_REPEATS: 2;
  DRAIN_TIME: 6;
  AGE_LIMIT: 6;
  STARVE_LIMIT: 6;
  MAX_LOSSES: 1;
  MAX_CRC_ERRORS: 0;
  MAX_RESETS: 0;
  RESIZES: true;
  DISABLES: false;
  RECALLS: false;
  APPLY_RESET: true;
  TAKE_FLOOR: true;
  FLAGS_EVERY_SLOT: true;
  RECALL_CHECKS: true;

type
  domain_t: 0..NUM_DOMAINS - 1;
  total_t: 0..MODULUS - 1;
  count_t: 0..UC_LIMIT;
  range_t: RANGE_SMALL..RANGE;
  pool_t: -(NUM_DOMAINS * UC_LIMIT)..RANGE;
  threshold_t: -64..64;
  return_t: 0..2;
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
    returned: array [domain_t] of return_t;
    control: control_kind;
    target: domain_set;
    amount: count_t;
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

  bank_t: record
    alloc: array [domain_t] of count_t;
    lend: domain_set;
    take: domain_set;
    range: range_t;
    marked: domain_set;
  end;

  drain_phase: enum { IDLE, WAIT, EMPTY, GRANTS };
  drain_kind: enum { ENABLE, RESYNC, RESIZE, DISABLE, RECALL };

  drain_t: record
    phase: drain_phase;
    kind: drain_kind;
    target: domain_set;
    timer: 0..DRAIN_TIME;
    new_range: range_t;
  end;

  fault_t: enum { NO_FAULT, LOSE_UPDATE, CORRUPT_HEADER };

var
  ingress: ingress_t;
  cell_line: array [0..CELL_DELAY] of cell_t;
  credit_line: array [0..CREDIT_DELAY] of update_t;
  record_line: array [1..RECORD_DELAY] of record_t;
  occupancy: array [domain_t] of count_t;
  bank: bank_t;
  enabled: boolean;
  coalescer: coalescer_t;
  drain: drain_t;
  resync_pending: boolean;
  losses: 0..MAX_LOSSES;
  crc_errors: 0..MAX_CRC_ERRORS;
  resets: 0..MAX_RESETS;
  age: array [domain_t] of 0..AGE_LIMIT;
  starve: array [domain_t] of 0..STARVE_LIMIT;

-- Arithmetic on running totals

function modulo(value: 0..255): total_t;
begin
  return value % MODULUS;
end;

function distance(ahead: total_t; behind: total_t): total_t;
begin
  return (ahead + MODULUS - behind) % MODULUS;
end;

-- Allocations

function free_pool(): pool_t;
var
  pool: pool_t;
begin
  pool := bank.range;
  for d: domain_t do
    pool := pool - bank.alloc[d];
  end;
  return pool;
end;

function threshold(): threshold_t;
var
  scaled: threshold_t;
begin
  scaled := free_pool();
  for i: 0..3 do
    if i < SHIFT then
      scaled := scaled * 2;
    end;
  end;
  return GUARANTEE + scaled;
end;

procedure evaluate();
var
  pool: pool_t;
  level: threshold_t;
begin
  pool := free_pool();
  level := threshold();
  for d: domain_t do
    bank.lend[d] := bank.alloc[d] < level & bank.alloc[d] < UC_LIMIT & pool >= 1;
    bank.take[d] := bank.alloc[d] > level & (bank.alloc[d] > GUARANTEE | !TAKE_FLOOR);
  end;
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
    rec.returned[d] := 0;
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
  undefine drain.new_range;
end;

procedure reset_core();
begin
  for d: domain_t do
    occupancy[d] := 0;
    coalescer.total[d] := 0;
    coalescer.frozen[d] := true;
    coalescer.repeats[d] := REVOKE_REPEATS;
    coalescer.changed[d] := false;
    bank.alloc[d] := GUARANTEE;
    bank.marked[d] := false;
    undefine age[d];
    undefine starve[d];
  end;
  bank.range := RANGE;
  evaluate();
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

function cells_in_flight(d: domain_t): 0..255;
var
  cells: 0..255;
begin
  cells := 0;
  for i: 0..CELL_DELAY do
    if cell_line[i].valid then
      if cell_line[i].domain = d then
        cells := cells + 1;
      end;
    end;
  end;
  return cells;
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

  sum := credits + occupancy[d] + distance(coalescer.total[d], seen) + cells_in_flight(d);
  for i: 1..RECORD_DELAY do
    sum := sum + record_line[i].returned[d];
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

-- A live domain with no credit at the interface and no cell in the core must
-- get a credit back within STARVE_LIMIT slots.
procedure watch_starve(d: domain_t);
begin
  if in_window(d) | ingress.credits[d] > 0 | occupancy[d] > 0 | cells_in_flight(d) > 0 then
    undefine starve[d];
  elsif isundefined(starve[d]) then
    starve[d] := 0;
  elsif starve[d] = STARVE_LIMIT then
    error "domain left without credit";
  else
    starve[d] := starve[d] + 1;
  end;
end;

-- Coalescer

procedure absorb(rec: record_t);
begin
  for d: domain_t do
    if rec.returned[d] > 0 & !coalescer.frozen[d] then
      coalescer.total[d] := modulo(coalescer.total[d] + rec.returned[d]);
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
        coalescer.total[d] := modulo(coalescer.total[d] + rec.amount);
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
    if ingress.credits[d] + distance(update.total, ingress.seen[d]) > UC_LIMIT then
      error "update takes the interface beyond the limit";
    end;
    ingress.credits[d] := ingress.credits[d] + distance(update.total, ingress.seen[d]);
  end;
  ingress.seen[d] := update.total;
end;

-- Bank

-- The departure returns what the flags of the previous slot say.
procedure depart(d: domain_t);
var
  returned: return_t;
begin
  occupancy[d] := occupancy[d] - 1;
  if bank.lend[d] then
    bank.alloc[d] := bank.alloc[d] + 1;
    returned := 2;
  elsif bank.take[d] then
    bank.alloc[d] := bank.alloc[d] - 1;
    returned := 0;
  else
    returned := 1;
  end;
  record_line[RECORD_DELAY].returned[d] := returned;
end;

function recall_candidate(d: domain_t): boolean;
begin
  if bank.alloc[d] <= GUARANTEE | occupancy[d] != 0 then
    return false;
  end;
  if !RECALL_CHECKS then
    return true;
  end;
  return enabled & !draining(d);
end;

procedure unmark(target: domain_set);
begin
  if RECALL_CHECKS then
    for d: domain_t do
      if target[d] then
        bank.marked[d] := false;
      end;
    end;
  end;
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

function one_domain(d: domain_t): domain_set;
var
  target: domain_set;
begin
  for e: domain_t do
    target[e] := e = d;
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
  unmark(target);
end;

-- One grant per slot. It sets the allocation to the guarantee or the
-- occupancy after this slot's departure, whichever is larger.
procedure grant_next();
var
  d: domain_t;
  found: boolean;
begin
  found := false;
  for e: domain_t do
    if !found & drain.target[e] then
      d := e;
      found := true;
    end;
  end;

  -- only live domains are granted, but a recall grants its domain as it is
  if drain.kind = ENABLE then
    enabled := true;
  elsif !enabled & drain.kind != RECALL then
    drain_idle();
    return;
  elsif !enabled then
    error "grant for a domain that is not live";
  end;
  if record_line[RECORD_DELAY].control != NO_CONTROL then
    error "two control records in one slot";
  end;

  if occupancy[d] > GUARANTEE then
    bank.alloc[d] := occupancy[d];
  else
    bank.alloc[d] := GUARANTEE;
  end;
  record_line[RECORD_DELAY].control := GRANT;
  record_line[RECORD_DELAY].target := one_domain(d);
  record_line[RECORD_DELAY].amount := bank.alloc[d] - occupancy[d];
  unmark(one_domain(d));

  drain.target[d] := false;
  found := false;
  for e: domain_t do
    found := found | drain.target[e];
  end;
  if !found then
    drain_idle();
  end;
end;

procedure apply_settings();
begin
  if drain.kind = RESIZE then
    bank.range := drain.new_range;
  elsif drain.kind = DISABLE then
    enabled := false;
  end;
  for d: domain_t do
    if drain.target[d] & APPLY_RESET then
      bank.alloc[d] := GUARANTEE;
    end;
  end;
  unmark(drain.target);

  -- after a disable nothing is live
  if drain.kind = DISABLE then
    drain_idle();
  else
    drain.phase := GRANTS;
  end;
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

procedure serve_recall();
var
  d: domain_t;
  found: boolean;
begin
  found := false;
  for e: domain_t do
    if !found & bank.marked[e] then
      d := e;
      found := true;
    end;
  end;

  if found then
    bank.marked[d] := false;
    if !RECALL_CHECKS | recall_candidate(d) then
      start_drain(RECALL, one_domain(d));
    end;
  end;
end;

procedure advance_drain();
var
  empty: boolean;
begin
  if drain.phase = WAIT then
    drain.timer := drain.timer - 1;
    if drain.timer = 0 then
      if drain.kind = RESIZE | drain.kind = DISABLE then
        drain.phase := EMPTY;
      else
        drain.phase := GRANTS;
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
      apply_settings();
    end;
  end;

  if drain.phase = GRANTS then
    grant_next();
  end;

  if drain.phase = IDLE & record_line[RECORD_DELAY].control = NO_CONTROL then
    if resync_pending then
      resync_pending := false;
      start_drain(RESYNC, all_domains());
    elsif RECALLS then
      serve_recall();
    end;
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

-- One cell slot, with at most one departure from the crosspoint

ruleset send: 0..NUM_DOMAINS do
ruleset departure: 0..NUM_DOMAINS do
ruleset fault: fault_t do
  rule "slot"
    (fault != LOSE_UPDATE | losses < MAX_LOSSES) &
    (fault != CORRUPT_HEADER | (crc_errors < MAX_CRC_ERRORS & enabled & cell_arrives())) &
    (send = NUM_DOMAINS | credits_due(send, fault = LOSE_UPDATE) > 0) &
    (departure = NUM_DOMAINS | occupancy[departure] > 0)
  ==>
  var
    cell: cell_t;
    update: update_t;
    moved: boolean;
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

    -- departure sees only cells queued before this slot
    moved := departure < NUM_DOMAINS;
    if moved then
      depart(departure);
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
      elsif occupancy[cell.domain] >= bank.alloc[cell.domain] then
        error "credit violation";
      else
        occupancy[cell.domain] := occupancy[cell.domain] + 1;
      end;
    end;

    advance_drain();

    -- Without the fix only the departing crosspoint is evaluated.
    if FLAGS_EVERY_SLOT | moved then
      evaluate();
    end;

    for d: domain_t do
      watch(d);
      watch_starve(d);
    end;
  end;
end; end; end;

-- Requests between slots

function other_range(): range_t;
begin
  if bank.range = RANGE then
    return RANGE_SMALL;
  end;
  return RANGE;
end;

rule "resize"
  RESIZES & enabled & drain.phase = IDLE & !resync_pending &
  record_line[RECORD_DELAY].control = NO_CONTROL
==>
begin
  start_drain(RESIZE, all_domains());
  drain.new_range := other_range();
end;

-- A resize of a disabled port applies at once, with no revoke and no grant.
rule "resize while disabled"
  RESIZES & !enabled & drain.phase = IDLE
==>
begin
  bank.range := other_range();
  for d: domain_t do
    if APPLY_RESET then
      bank.alloc[d] := GUARANTEE;
    end;
  end;
  unmark(all_domains());
  if FLAGS_EVERY_SLOT then
    evaluate();
  end;
end;

rule "port disable"
  DISABLES & enabled & drain.phase = IDLE & !resync_pending &
  record_line[RECORD_DELAY].control = NO_CONTROL
==>
begin
  start_drain(DISABLE, all_domains());
end;

-- No revoke here, because every domain has been frozen since the reset or
-- the disable.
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
  drain.phase := GRANTS;
end;

-- The look may come in any slot and takes any domain without queued cells
-- as idle, which covers every period and every arrival pattern.
rule "recall look"
  RECALLS
==>
begin
  for d: domain_t do
    if recall_candidate(d) then
      bank.marked[d] := true;
    end;
  end;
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
    in_window(d) | credit_sum(d) = bank.alloc[d]
  end;

invariant "allocations within the range"
  free_pool() >= 0;

invariant "allocation between guarantee and limit"
  forall d: domain_t do
    bank.alloc[d] >= GUARANTEE & bank.alloc[d] <= UC_LIMIT
  end;

invariant "frozen only while draining"
  forall d: domain_t do
    !coalescer.frozen[d] | !enabled | draining(d) | control_pending(d)
  end;
