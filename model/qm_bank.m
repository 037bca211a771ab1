-- Queue bank pipeline of one crosspoint, clock by clock (Queue bank, Schedule)

const
  DEPTH: 4;
  QUEUES: 2;
  AREA: DEPTH;
  -- 0 leaves out the memories' write-through, so a read that meets a write
  -- of the same word in one clock returns a stale word
  FORWARD: 1;
  -- 0 leaves out the scrubber
  SCRUB: 1;

type
  loc_t: 0..DEPTH-1;
  count_t: 0..DEPTH;
  queue_t: 0..QUEUES-1;
  phase_t: 0..7;
  row_t: 0..3;

  ptr_t: record
    head: loc_t;
    tail: loc_t;
  end;

  ghost_t: record
    len: count_t;
    cells: array [loc_t] of loc_t;
  end;

var
  phase: phase_t;
  row: row_t;

  -- flags in flops
  nonempty: array [queue_t] of boolean;
  last: array [queue_t] of boolean;

  -- memories
  ptr_ram: array [queue_t] of ptr_t;
  link_ram: array [loc_t] of loc_t;

  -- free list and allocation state
  fresh: count_t;
  free_head: loc_t;
  free_tail: loc_t;
  free_count: count_t;
  free_next: loc_t;
  occupancy: count_t;

  -- enqueue of the previous slot's arrival
  enq_valid: boolean;
  enq_queue: queue_t;
  enq_addr: loc_t;
  enq_was_empty: boolean;
  enq_ptr: ptr_t;
  enq_link_valid: boolean;
  enq_link_addr: loc_t;
  enq_link_data: loc_t;

  -- decision and dequeue
  dec_valid: boolean;
  dec_queue: queue_t;
  dec_last: boolean;
  dec_expect: loc_t;
  deq_ptr: ptr_t;
  deq_next: loc_t;
  deq_addr: loc_t;

  -- scrubber
  link_scrub_valid: boolean;
  link_scrub_addr: loc_t;
  link_scrub_data: loc_t;
  ptr_scrub_valid: boolean;
  ptr_scrub_addr: queue_t;
  ptr_scrub_data: ptr_t;

  -- reference queues
  ghost: array [queue_t] of ghost_t;

function live(a: loc_t): boolean;
begin
  for q: queue_t do
    for i: loc_t do
      if i < ghost[q].len then
        if ghost[q].cells[i] = a then
          return true;
        end;
      end;
    end;
  end;
  if dec_valid then
    if dec_expect = a then
      return true;
    end;
  end;
  return false;
end;

procedure ghost_push(q: queue_t; a: loc_t);
begin
  assert ghost[q].len < DEPTH "reference queue overflow";
  ghost[q].cells[ghost[q].len] := a;
  ghost[q].len := ghost[q].len + 1;
end;

function ghost_pop(q: queue_t): loc_t;
var
  a: loc_t;
begin
  a := ghost[q].cells[0];
  for i: loc_t do
    if i + 1 < ghost[q].len then
      ghost[q].cells[i] := ghost[q].cells[i + 1];
    end;
  end;
  ghost[q].len := ghost[q].len - 1;
  undefine ghost[q].cells[ghost[q].len];
  return a;
end;

-- Flags against the reference queues, as the arbiter samples them
procedure check_flags();
begin
  for q: queue_t do
    assert nonempty[q] = (ghost[q].len > 0) "non-empty flag wrong at phase 0";
    if nonempty[q] then
      assert last[q] = (ghost[q].len = 1) "last-cell flag wrong at phase 0";
    end;
  end;
end;

-- Free list walked through the link memory: distinct, not live, already
-- handed out by the fresh pointer, and every handed-out location accounted
procedure check_free_list();
var
  a: loc_t;
  seen: array [loc_t] of boolean;
  total: count_t;
begin
  for l: loc_t do
    seen[l] := false;
  end;
  total := 0;
  for q: queue_t do
    total := total + ghost[q].len;
  end;
  assert occupancy = total "occupancy differs from the cells queued";
  assert occupancy + free_count = fresh "a location is lost or counted twice";
  if free_count > 0 then
    assert !isundefined(free_head) "free head undefined";
    a := free_head;
    for i: loc_t do
      if i < free_count then
        assert a < fresh "free location above the fresh pointer";
        assert !seen[a] "location twice in the free list";
        assert !live(a) "live location in the free list";
        seen[a] := true;
        if i + 1 = free_count then
          assert a = free_tail "free tail is not the end of the list";
        else
          assert !isundefined(link_ram[a]) "free list link undefined";
          a := link_ram[a];
        end;
      end;
    end;
  end;
end;

procedure clock(decide: boolean; decide_queue: queue_t;
                arrive: boolean; arrive_queue: queue_t;
                link_scrub: loc_t; ptr_scrub: queue_t);
var
  a: loc_t;
  next_enq_valid: boolean;
  next_enq_queue: queue_t;
  next_enq_addr: loc_t;
  next_enq_was_empty: boolean;
  ptr_written: boolean;
  ptr_written_word: queue_t;
  link_written: boolean;
  link_written_word: loc_t;
  ptr_saved: ptr_t;
  link_saved: loc_t;
begin
  ptr_written := false;
  link_written := false;

  if phase = 0 then
    check_flags();
    check_free_list();
  end;

  -- Writes of this clock, seen by the reads of this clock (write-through, the
  -- only forwarding). A word whose value no longer matters is undefined, so
  -- any use of it fails.

  -- scrubber write-back at 6 and 0 of what it read, so a write between the
  -- two would be lost
  if (phase = 6 | phase = 0) & ptr_scrub_valid then
    if isundefined(ptr_scrub_data.head) then
      undefine ptr_ram[ptr_scrub_addr];
    else
      ptr_ram[ptr_scrub_addr] := ptr_scrub_data;
    end;
    ptr_written := true;
    ptr_written_word := ptr_scrub_addr;
    ptr_scrub_valid := false;
    undefine ptr_scrub_addr;
    undefine ptr_scrub_data;
  end;
  if (phase = 6 | phase = 0) & link_scrub_valid then
    if isundefined(link_scrub_data) then
      undefine link_ram[link_scrub_addr];
    else
      link_ram[link_scrub_addr] := link_scrub_data;
    end;
    link_written := true;
    link_written_word := link_scrub_addr;
    link_scrub_valid := false;
    undefine link_scrub_addr;
    undefine link_scrub_data;
  end;

  -- enqueue link write, two clocks after the pointer read, from the registered tail
  if phase = row + 2 & enq_link_valid then
    link_ram[enq_link_addr] := enq_link_data;
    link_written := true;
    link_written_word := enq_link_addr;
    enq_link_valid := false;
    undefine enq_link_addr;
    undefine enq_link_data;
  end;

  -- enqueue pointer write, one clock after the pointer read
  if phase = row + 1 & enq_valid then
    ptr_written := true;
    ptr_written_word := enq_queue;
    if enq_was_empty then
      ptr_ram[enq_queue].head := enq_addr;
      ptr_ram[enq_queue].tail := enq_addr;
    else
      assert !isundefined(enq_ptr.head) & !isundefined(enq_ptr.tail) "enqueue read a stale pointer";
      enq_link_valid := true;
      enq_link_addr := enq_ptr.tail;
      enq_link_data := enq_addr;
      ptr_ram[enq_queue].head := enq_ptr.head;
      ptr_ram[enq_queue].tail := enq_addr;
    end;
    enq_valid := false;
    undefine enq_queue;
    undefine enq_addr;
    undefine enq_was_empty;
    undefine enq_ptr;
  end;

  -- dequeue: new head written at 7, or the pointer word dropped when the
  -- queue empties; the last-cell flag is refreshed before this clock's
  -- arrivals set it
  if phase = 7 & dec_valid then
    if dec_last then
      undefine ptr_ram[dec_queue];
    else
      assert !isundefined(deq_next) "dequeue followed a stale link";
      ptr_ram[dec_queue].head := deq_next;
      ptr_written := true;
      ptr_written_word := dec_queue;
      last[dec_queue] := (deq_next = deq_ptr.tail);
    end;
  end;

  -- Phase 7: allocation from the registered arrival, flags, then the push
  next_enq_valid := false;
  if phase = 7 then
    if arrive & occupancy < AREA then
      if fresh < DEPTH then
        a := fresh;
        fresh := fresh + 1;
      else
        assert free_count > 0 "no location below the area size";
        a := free_head;
        if free_count >= 2 then
          assert !isundefined(free_next) "pop without a prefetched next";
          free_head := free_next;
        else
          undefine free_head;
          undefine free_tail;
        end;
        free_count := free_count - 1;
      end;
      assert !live(a) "allocated a live location";
      undefine link_ram[a];
      occupancy := occupancy + 1;
      ghost_push(arrive_queue, a);
      next_enq_valid := true;
      next_enq_queue := arrive_queue;
      next_enq_addr := a;
      next_enq_was_empty := !nonempty[arrive_queue];
      last[arrive_queue] := !nonempty[arrive_queue];
      nonempty[arrive_queue] := true;
    end;
    undefine free_next;

    if dec_valid then
      if free_count = 0 then
        free_head := deq_addr;
      else
        link_ram[free_tail] := deq_addr;
        link_written := true;
        link_written_word := free_tail;
      end;
      free_tail := deq_addr;
      free_count := free_count + 1;
      undefine link_ram[deq_addr];
      occupancy := occupancy - 1;
      dec_valid := false;
      undefine dec_queue;
      undefine dec_last;
      undefine dec_expect;
      undefine deq_ptr;
      undefine deq_next;
      undefine deq_addr;
    end;
  end;

  -- Reads of this clock

  -- without forwarding, the word written in this clock reads stale
  if FORWARD = 0 & ptr_written then
    if isundefined(ptr_ram[ptr_written_word].head) then
      undefine ptr_saved;
    else
      ptr_saved := ptr_ram[ptr_written_word];
    end;
    undefine ptr_ram[ptr_written_word];
  end;
  if FORWARD = 0 & link_written then
    if isundefined(link_ram[link_written_word]) then
      undefine link_saved;
    else
      link_saved := link_ram[link_written_word];
    end;
    undefine link_ram[link_written_word];
  end;

  -- enqueue pointer read and free-list prefetch in the row's phase
  if phase = row & enq_valid & !enq_was_empty then
    assert !isundefined(ptr_ram[enq_queue].head) "enqueue reads a stale pointer";
    enq_ptr := ptr_ram[enq_queue];
  end;
  if phase = row & free_count >= 2 then
    assert !isundefined(link_ram[free_head]) "prefetch reads a stale link";
    free_next := link_ram[free_head];
  end;

  -- dequeue: pointer read at 4, link read at 5
  if phase = 4 & dec_valid then
    dec_last := last[dec_queue];
    if last[dec_queue] then
      nonempty[dec_queue] := false;
    end;
    assert !isundefined(ptr_ram[dec_queue].head) "dequeue reads a stale pointer";
    deq_ptr := ptr_ram[dec_queue];
  end;
  if phase = 5 & dec_valid then
    assert !isundefined(deq_ptr.head) "dequeue read a stale pointer";
    deq_addr := deq_ptr.head;
    assert deq_addr = dec_expect "dequeue out of order";
  end;
  if phase = 6 & dec_valid then
    if !dec_last then
      assert !isundefined(link_ram[deq_ptr.head]) "dequeue reads a stale link";
      deq_next := link_ram[deq_ptr.head];
    end;
  end;

  -- scrubber reads at 5 and 7
  if SCRUB = 1 & (phase = 5 | phase = 7) then
    link_scrub_valid := true;
    link_scrub_addr := link_scrub;
    if isundefined(link_ram[link_scrub]) then
      undefine link_scrub_data;
    else
      link_scrub_data := link_ram[link_scrub];
    end;
  end;
  if SCRUB = 1 & (phase = 5 | phase = 7) then
    ptr_scrub_valid := true;
    ptr_scrub_addr := ptr_scrub;
    if isundefined(ptr_ram[ptr_scrub].head) then
      undefine ptr_scrub_data;
    else
      ptr_scrub_data := ptr_ram[ptr_scrub];
    end;
  end;

  -- arbiter decision, sampled at phase 0 and presented at 4
  if phase = 0 & decide then
    assert nonempty[decide_queue] "decision on an empty queue";
    dec_valid := true;
    dec_queue := decide_queue;
    dec_expect := ghost_pop(decide_queue);
  end;

  if FORWARD = 0 & ptr_written then
    if isundefined(ptr_saved.head) then
      undefine ptr_ram[ptr_written_word];
    else
      ptr_ram[ptr_written_word] := ptr_saved;
    end;
  end;
  if FORWARD = 0 & link_written then
    if isundefined(link_saved) then
      undefine link_ram[link_written_word];
    else
      link_ram[link_written_word] := link_saved;
    end;
  end;

  if next_enq_valid then
    enq_valid := true;
    enq_queue := next_enq_queue;
    enq_addr := next_enq_addr;
    enq_was_empty := next_enq_was_empty;
  end;

  phase := (phase + 1) % 8;
end;

-- Phase 0: the arbiter may decide on any non-empty queue
ruleset q: queue_t do
  rule "decide"
    phase = 0 & nonempty[q]
  ==>
  begin
    clock(true, q, false, 0, 0, 0);
  end;
end;

rule "no decision"
  phase = 0
==>
begin
  clock(false, 0, false, 0, 0, 0);
end;

-- Phases 1 to 4 and 6: nothing to choose
rule "step"
  phase = 1 | phase = 2 | phase = 3 | phase = 4 | phase = 6
==>
begin
  clock(false, 0, false, 0, 0, 0);
end;

-- Phase 5: scrubber addresses
ruleset l: loc_t; p: queue_t do
  rule "scrub"
    phase = 5
  ==>
  begin
    clock(false, 0, false, 0, l, p);
  end;
end;

-- Phase 7: arrival (or none) and both scrubber addresses
ruleset q: queue_t; l: loc_t; p: queue_t do
  rule "arrival"
    phase = 7
  ==>
  begin
    clock(false, 0, true, q, l, p);
  end;
end;

ruleset l: loc_t; p: queue_t do
  rule "no arrival"
    phase = 7
  ==>
  begin
    clock(false, 0, false, 0, l, p);
  end;
end;

-- Reset: flags clear, free list empty, fresh pointer at the area base, and
-- every memory word written by the init sweep
-- The row picks the phases of the enqueue and the free-list prefetch
ruleset r: row_t do
  startstate "reset"
  begin
    phase := 0;
    row := r;
    for q: queue_t do
      nonempty[q] := false;
      last[q] := false;
      ptr_ram[q].head := 0;
      ptr_ram[q].tail := 0;
      ghost[q].len := 0;
      undefine ghost[q].cells;
    end;
    for l: loc_t do
      link_ram[l] := 0;
    end;
    fresh := 0;
    undefine free_head;
    undefine free_tail;
    free_count := 0;
    undefine free_next;
    occupancy := 0;
    enq_valid := false;
    undefine enq_queue;
    undefine enq_addr;
    undefine enq_was_empty;
    undefine enq_ptr;
    enq_link_valid := false;
    undefine enq_link_addr;
    undefine enq_link_data;
    dec_valid := false;
    undefine dec_queue;
    undefine dec_last;
    undefine dec_expect;
    undefine deq_ptr;
    undefine deq_next;
    undefine deq_addr;
    link_scrub_valid := false;
    undefine link_scrub_addr;
    undefine link_scrub_data;
    ptr_scrub_valid := false;
    undefine ptr_scrub_addr;
    undefine ptr_scrub_data;
  end;
end;
