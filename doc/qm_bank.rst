Queue bank
==========

The queue manager is built from ``NUM_BANK_GROUPS * NUM_OUTPUTS`` queue banks.
Bank (b, o) holds the queues of rows 4b to 4b + 3 of output column o: 32
unicast queues (sub-port, class) and 8 multicast queues (class) per row. A
queue is a linked list over the locations of its crosspoint. Its head and tail
sit in the pointer memory and the next pointer of each cell in the link
memory. The free list of each crosspoint is threaded through the same link
memory, and the unicast address manager (``rdg_ucam``, one per bank) keeps its
head, tail and count in flops, beside the fresh pointer and the area
counters.

Bank index b * NUM_OUTPUTS + o names a bank in the memory error event vectors
and in error injection.

A bank is split into these modules:

=================== ==========================================================
module              contents
=================== ==========================================================
``rdg_qm_bank``     configuration copies, flags and fences, arrivals and
                    decisions, the enqueue and dequeue pipeline and its memory
                    requests, cells lost at a reinit
``rdg_ucam``        fresh pointers, free lists and area counters
``rdg_qm_share``    allocations, lend and take-back flags, granted, arrival and
                    mark bits of the unicast domains (Dynamic sharing)
``rdg_qm_memories`` the pointer and link memories and the error injector
                    between their write ports and the RAMs
``rdg_qm_mem``      one memory: its per-row SEC-DED fields, the init sweep's
                    writes, the scrubber, and the read and write port selection
``rdg_qm_inject``   test error injection
``rdg_qm_report``   failing rows and words of each clock, and their reports
=================== ==========================================================

The two memories used to have their own copies of the write port selection (the
init sweep first, then the bank's write, then the scrubber). They did the same
thing for different widths and depths, so both now come from ``rdg_qm_mem``.
The bank still picks which of its own writers (enqueue or dequeue on the
pointer memory, enqueue link or free-list push on the link memory) is the
functional write of a clock, because that choice is part of the schedule below.

In port mode a unicast cell joins queue (0, class) and counts in area 0,
whatever sub-port its header carries, because the arbiter serves only sub-port
0 there. A departure decrements the area of its queue.

The bank works from registered copies of the sub-port mode and of each row's
unicast size and area size, one clock behind ``subport_mode_i`` and
``mc_area_i``. Both inputs reach every bank of a column or a row, and with the
copies the allocation starts at a local register and a compare instead of
behind that broadcast. The clock of delay is never seen, because the inputs
change only while the crosspoint is idle (in a drain, or before traffic).
Assertions check that no unicast arrival, departure or decision of the bank
meets a copy that is still one clock behind. The fresh pointer's base address
is still taken from ``mc_area_i`` directly.

Each bank keeps a phase register and an aligned register of its own
(``phase_q``, ``aligned_q``), which load ``phase_next_i`` and
``aligned_next_i`` from the slot timer in every clock and reset to phase 0
and not aligned, as the timer does. All logic of the bank reads these
copies, and ``phase_i`` and ``aligned_i`` serve only the assertions
``a_phase_copy`` (out of reset) and ``a_phase_copy_in_reset`` (from the
second clock of a reset on), which check that the copies equal them. The
testbenches drive the next phase one clock ahead of the phase, and the unit
testbench (``tb_qm``) also compares the copies of every bank with its own
phase and aligned flag. ``look_i`` still comes from the recall unit, whose
look is the timer's phase 7 and feeds only the mark and arrival bits of the
sharing block.

The decision reaches the banks in the same way. The arbiter of column o keeps
one copy of its decision register per bank of the column, loaded in the same
clock, so each copy drives the ``decision_i`` of one bank.

A change of a row's multicast area empties that row's pools in the clock after
it: the free list is emptied and the fresh pointer restarts at the new area.
This is what a direct write of ``MC_AREA[i]`` while input i is disabled needs,
and it is harmless in a resize, where the area changes at the end of phase 0 of
slot A and the crosspoint is reinitialized at phase 7 of the same slot. In both
cases the row holds no unicast cell that is still counted, except in a fenced
crosspoint, which the reinit then clears.

Memories
--------

Both memories are 1R1W register files with a write mask per row field. A read
returns its word in the next clock. A read and a write of one word in the same
clock return the newly written fields (write-through), and the schedule relies
on that in two places (see below). Every field carries its own extended
Hamming code, so a row's write never touches another row's check bits.

=============== ============= ===================================== =====================
memory          words         field per row                         full size (32 loc.)
=============== ============= ===================================== =====================
link            XP_DEPTH      next pointer (ADDR_W) + SEC-DED       128 x 48 (32 x 40)
pointer         XP_QUEUES     head, tail (2 ADDR_W) + one SEC-DED   40 x 80 (40 x 60)
=============== ============= ===================================== =====================

At full size the link memory is one fakeregfile_128x64 and the pointer memory
two fakeregfile_64x64. At 32 locations they are one fakeregfile_32x46 and one
fakeregfile_64x64.

Flags
-----

Each queue has a non-empty flag and a last-cell flag in flops. The arbiter
samples the non-empty flags at phase 0, and they are exact there: a queue is
non-empty when it holds a cell whose header arrived in an earlier slot and
that no earlier decision has taken, and its last-cell flag is set when it
holds exactly one such cell.

An arrival sets the non-empty flag at the end of phase 7 and sets the
last-cell flag when the queue was empty, or clears it otherwise. A decision
(valid during phase 4) clears the non-empty flag at the end of phase 4 when
the last-cell flag is set. Otherwise the bank follows the link and, at the end
of phase 7, sets the last-cell flag when the new head equals the tail. The
tail read at phase 4 already includes the arrival of the previous slot, and an
arrival of the current slot to the same queue clears the flag in the same
clock, which wins.

For example, a queue holds cell 9 and a cell arrives for it in slot t. The
flags at phase 0 of slot t + 1 show non-empty and not last. The decision of
slot t + 1 takes cell 9, reads the new tail written by the enqueue at phase 4,
follows the link of 9 to the new cell and sets the last-cell flag at phase 7,
so the arbiter sees one cell at phase 0 of slot t + 2.

Schedule
--------

The enqueues of slot t's arrivals run in slot t + 1. Row r reads its pointer
word at phase r, writes head and tail at r + 1, and writes the link of the old
tail at r + 2. A row whose queue was empty at phase 7 writes head and tail
without reading and writes no link. The dequeue of slot u's decision reads the
pointer word at phase 4, follows the link of the head at 6 and writes the new
head at 7. The free-list prefetch of row r reads the link of the free head at
phase r, so the pop at phase 7 needs no read.

===== ======================= ======================= ========================= =========================
phase pointer read            pointer write           link read                 link write
===== ======================= ======================= ========================= =========================
0     enqueue row 0           scrub write-back        prefetch row 0            scrub write-back
1     enqueue row 1           enqueue row 0           prefetch row 1
2     enqueue row 2           enqueue row 1           prefetch row 2            enqueue row 0
3     enqueue row 3           enqueue row 2           prefetch row 3            enqueue row 1
4     dequeue (head, tail)    enqueue row 3                                     enqueue row 2
5     scrub                                           scrub                     enqueue row 3
6                             scrub write-back        dequeue (next of head)    scrub write-back
7     scrub                   dequeue (new head)      scrub                     free-list push
===== ======================= ======================= ========================= =========================

Flag updates, allocations and events:

===== ===============================================================================
phase action at the end of the phase
===== ===============================================================================
0     arbiter has sampled the flags; store commands of slot t - 1 taken
4     decision registered with its contended bit and the queue's last-cell flag;
      non-empty cleared when last-cell is set
5     head and tail of the dequeue registered; the decided area's count compared
      with the unicast backlog threshold
6     dequeue record registered, with the contended bit, the last-cell flag and
      the unicast backlog bit
7     last-cell refreshed from the new head and the tail; allocations from the
      registered arrivals, flags set (an arrival overrides the refresh of its
      queue); then the departure's free-list push and area decrement, so a
      location freed in slot u is never allocated to a header of slot u; a
      reinit overrides all of them for its crosspoint
===== ===============================================================================

The area counts change only at the end of phase 7, so the compare in phase 5
sees the state at the decision's sample point, before the slot's allocations
and its own departure, as congestion marking needs. In port mode every
unicast cell counts in area 0.

Decoded read data is registered before it drives a memory address or write
enable. Only the write data of the clock after a read depends on the decoder
(the enqueue's head and tail, the dequeue's new head and the scrubber's
write-back). So a pointer or link word with a double error is still written,
and its crosspoint is fenced in the same clock. For the same reason the
free-list push writes the link of the old free tail whenever the list was not
empty, without waiting for the pop of the same clock. When that pop takes the
only free location, the write lands in the link of a cell just allocated,
which nothing reads before the enqueue of the cell behind it rewrites it.

Two reads depend on write-through. Row 3 writes its enqueue at phase 4, the
clock in which the dequeue reads its pointer word, so a cell that arrived to an
empty queue in slot t can leave on the decision of slot t + 1. The scrubber's
write-back at phase 0 can meet row 0's enqueue read of the same word.

A scrubber read at phase 5 is written back at phase 6, and one at phase 7 at
the next phase 0. The write port belongs to the scrubber in both, so no
functional write can fall between read and write-back. The write-back rewrites
every field of the word, corrected and re-encoded. With two scrub reads per
slot on each memory a full pass takes ``XP_DEPTH / 2`` slots on the link memory
and 20 slots on the pointer memory.

Every functional read is gated by the flags or counts, so nothing reads a word
whose value no longer matters. In particular the prefetch runs only when the
free list holds at least two locations, and the dequeue of a last cell follows
no link.

Waiting clocks
~~~~~~~~~~~~~~

A slot strobe out of phase stretches the slot: after phase 7 the phase vector
stays all zero for one or more waiting clocks, and phase 0 follows them. The
bank does nothing in a waiting clock and keeps its state through it. Every
pipeline register loads under its phase, so the enqueues of phases 0 to 4 still
find the arrivals registered at phase 7, and no other memory access crosses the
wait. The exception is the scrubber's phase 7 read, whose word is written back
at phase 0. The macros' read data does not hold through a clock with no read,
so ``rdg_qm_mem`` reads the same word again in every waiting clock, and the
word of the last read comes back at phase 0. No functional access uses the
memories in a waiting clock.

Errors
------

Every field read is decoded. A single error is corrected in flight and counted
(``ram_single_o``) where the field is written back: by the scrubber, by an
enqueue rewriting its pointer field, or by a dequeue rewriting its head. A
single error in a link field read by a prefetch or a dequeue is left to the
scrubber. ``ram_single_o`` is one pulse per corrected word, and pulses that
meet in one clock are sent in the following clocks.

A double error fences the crosspoint of the failing field. The fence stops
allocation (arrivals are dropped and reported on ``fence_drop_o``) and the
arbiter masks the crosspoint. The flags stay as they are. The first double
error of a crosspoint is reported on ``ram_double_o`` with its row, output,
memory and word. A scrubber read reports once per word, naming the lowest
failing row, and fences every failing row. A report that meets another in one
clock follows in the next. A dequeue whose pointer read fails gives no dequeue
record and pushes nothing, because its head is unknown. An enqueue whose
pointer read fails writes no link.

Error injection flips bit ``bit_index`` (and the bit above it, wrapping inside
the field, for a double error) of every enabled field of the bank's next write
to the chosen memory, and raises ``inject_done_o`` in the following clock. The
request is taken once and ignored until ``arm`` drops. Bit numbers at or above
the field width flip nothing. Note that a scrubber write-back enables every
field, so an injection that lands on one hits all four rows.

Reinit
------

The drain sequencer reinitializes a crosspoint when it applies a multicast
resize or a disable and when it clears a fence. It raises ``reinit_i`` for the
crosspoint during phase 7 (one clock) of the apply slot. At the end of that
phase the crosspoint's 40 queues are empty, its fence is clear, its free list is
empty, its fresh pointer is at ``MC_AREA[i]`` (the live value, which a resize
changed at the end of phase 0 of the same slot) and its area counters are zero.
An arrival to it in that phase is refused as a fence drop, and the departure
of that phase still leaves. The memories are not touched, because no queue or
free-list word of the crosspoint is read again before it is written.

A reinit empties the multicast queues too, so it is used only where every
queue of the crosspoint is empty (a resize or a disable waits for that) or where
the crosspoint is fenced. A mode change and a resync reinitialize only the
fenced crosspoints: for the others the drain leaves the unicast queues empty
and the area counters at zero, and the fresh pointer and free list stay valid
because the unicast range does not change.

When the crosspoint was fenced, the bank reports the cells it dropped in
``cells_lost_o`` during the clock after that phase 7 (phase 0, or the first
waiting clock of a stretched slot): the unicast and multicast cells
still queued, counting a dequeue that was refused for a pointer error as lost.
Cells dropped from a crosspoint that was not fenced are not counted. The
scrubber rewrites a word with a double error when it finds it, so a fence is
cleared for good once the scrubber has passed the bad word. A drain time above
``XP_DEPTH / 2`` slots covers that.

Discard and occupancy lookup
----------------------------

A decision with ``discard`` set (a flush) dequeues its cell and frees its
location like any other. The bank only copies the bit into the dequeue record,
so the data-slice command unit and the egress header builder can leave the
cell out.

The ingress credit manager asks for the four unicast area counts of one
crosspoint per slot (``occ_query_i``, valid during phase 0) and gets them
during phase 3 (``uc_occupancy_o``). Each bank hands its area counter flops to
``rdg_qm_occupancy``, which registers the query at the end of phase 0, picks
the queried row in every column at phase 1 (a 64-way mux at full size) and the
queried column at phase 2 (a 16-way mux). The counters change only at the end
of phase 7, so the answer holds the counts before the departures of the slot,
including every allocation and reinit up to the previous slot. In port mode
areas 1 to 3 read zero. The answer register is loaded at the end of phase 2
and cleared at the end of phase 3, so it reads zero in every other clock.
Waiting clocks come only after phase 7, so they never fall inside the lookup.

Allocations and recall marks
----------------------------

A crosspoint shares when its column is in sub-port mode with the enable of
``share_cfg_i`` set. Each of its four unicast domains then has an allocation A
in place of the fixed area size, and ``rdg_ucam`` refuses an arrival when the
area count is at A instead of at ``floor(U / 4)``. The rules are those of
Dynamic sharing in the interface specification. This section covers how the
bank keeps them. ``rdg_qm_share`` holds, per domain:

=========== ====== ==============================================================
state       bits   meaning
=========== ====== ==============================================================
A           7      allocation, stored as A - 1 in ``log2 XP_DEPTH`` bits
lend, take  2      flags for the arbiter, ``share_flags_o``
granted     1      set by a grant to the domain, cleared by a revoke covering it
arrival     1      an accepted arrival since the last look
mark        1      ``recall_mark_o``, an idle domain holding loans
=========== ====== ==============================================================

A lies between G >= 1 and U <= ``XP_DEPTH`` wherever it is used, so the stored
value fits the width of an address, which is 12 flops per domain and 49,152 in
the 256 banks at full size. On top of that each bank keeps 38 flops: copies of
``share_cfg_i`` and ``uc_limit_i``, the control record and the departure flags
of the slot, a pending bit per row and the evaluator requests.

The bank works from registered copies of the sub-port mode, the multicast
areas, ``share_cfg_i`` and ``uc_limit_i``, as it already did for the first two.
G of row r is ``rdg_pkg::share_guarantee`` of those copies, the same function
the ingress credit manager uses for the amount of a grant. A change of any
copy sets the pending bit of the rows it affects, and the next aligned phase 7
resets their allocations. A change seen in a phase 7 clock itself waits for
the next slot, because the copies are new only after that clock.

Everything changes at the end of the aligned phase 7 clock, with this priority
for each domain:

1. Apply reset: ``reinit_i`` of the row, or its pending bit. All four A = G.
2. Grant of the slot's control record (kind grant, scope domain, not
   multicast, this column, a row of this bank): A = max(G, n), where n is the
   area count before the slot's departure, less one when the slot's decision
   departs from that domain.
3. Departure of the slot's unicast decision: A + 1 with lend, A - 1 with take.

Grants and departures change nothing at a crosspoint that does not share, and
neither do the decision's flags there. Only the apply reset acts everywhere,
so A = G at every crosspoint that does not share. The departure is taken from
the decision of phase 4 and not from the dequeue record, because the ingress
credit manager makes its record from the decision, also when the dequeue is
refused at a fence.

The flags are registered and change only at the end of phase 1. Two evaluators
compute them for the departing row and for the granted row, each from the four
allocations of that row: F = U - sum(A), T = G + F * 2^k, lend when A < T,
A < L and F >= 1, take when A > T and A > G. The departing row and the
control record's row are still in their phase 4 registers at phase 1. A row of
an apply reset needs no evaluator, since all its allocations are G: lend is
U > 4G and G < L, and take is clear. A slot has at most one departure and one
grant per bank, so every row whose allocations changed is covered. For example,
with U = 16, G = 1 and k = 0, domains B, C and D at 4 and A at 3 after a loan,
F is 1, T is 2 and every domain has take set. A grant of A with one cell queued
sets A = 1, and at the next phase 1 the evaluator of the granted row gives
F = 3, T = 4 and lend for A, so its next departure returns its credit with a
loan instead of taking it back (model case share_3).

The revoke of the slot's control record clears granted for every domain it
covers: the four domains of a row for scope input, all sixteen for scope
output of this column, or one domain. A look (``look_i`` in the aligned
phase 7 clock) uses the state at the end of the slot. It sets the mark of
every domain of a sharing crosspoint that is granted, has A > G, an empty area
after the slot's arrivals and departure, and no arrival bit, and then clears
every arrival bit. A mark is cleared by a revoke covering the domain or an
accepted arrival. A grant or an apply reset never meets a standing mark,
because each comes after a revoke of its domains (interface specification,
Dynamic sharing), so neither clears one, and the assertion
``a_grant_apply_unmarked`` checks that in every simulation. ``recall_clear_o``
shows, in the phase 7 clock, the marks that go at the end of it, so that the
recall picker can drop an offer that lost its mark in the same clock.

=============== ====== ================================================ ===============================
port            dir    type                                             meaning
=============== ====== ================================================ ===============================
share_cfg_i     in     share_cfg_t                                      ``SHARE_LIVE`` of the column
uc_limit_i      in     logic [LIMIT_W-1:0]                              ``UC_LIMIT`` of the column
ctrl_i          in     ctrl_record_t                                    own control record, valid
                                                                        during phase 4
look_i          in     logic                                            phase 7 clock of a look slot
share_flags_o   out    share_flags_t [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]  flops, change at the end of
                                                                        phase 1
recall_mark_o   out    logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]          flops, change at the end of
                                                                        phase 7
recall_clear_o  out    logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0]          phase 7 clock: this mark is
                                                                        cleared at its end
=============== ====== ================================================ ===============================

Assertions check, at sharing crosspoints with no change pending, that at
every phase 0 the allocations add up to at most U, G <= A <= L and the area
count is at most A, that from phase 2 on the flags equal a fresh evaluation,
and that lend and take are never set together.

Reset and init
--------------

Reset clears the flags, fences, free lists, fresh pointers and area counters,
sets every allocation to 1 and clears the sharing flags, granted, arrival and
mark bits. The copies of the settings reset to zero, so every row applies at
its first aligned phase 7.
The init sweep then writes every word of both memories with zero, a valid code
word, one word per clock for ``max(XP_DEPTH, XP_QUEUES)`` clocks (128 at full
size, 40 at 32 locations). The bank ignores arrivals and decisions until the
sweep ends and the slot timer is aligned.

Model
-----

The schedule was model-checked before the RTL was written (model ``qm_bank``).
The model runs one crosspoint with two queues and four locations, its free
list, fresh pointer and area counter, clock by clock through the eight phases
above, with the write-through as the only forwarding. The start state picks
the row, which sets the phases of its enqueue and prefetch. Arrivals and
decisions are free, except that a decision picks a queue whose non-empty flag
is set at phase 0, and the scrubber reads any word in each of its phases and
writes back what it read. A memory word whose value no longer matters is made
undefined, so any use of a stale word is an error.

It checks that the flags are exact at phase 0, that every dequeue gives the
head of a reference queue (FIFO order), that no allocation hands out a live
location, and that the free list walked through the link memory is distinct,
holds no live location and, with the queued cells, accounts for every location
the fresh pointer has handed out. The full run has 108,840 states and takes
under a second. With three queues it has 800,680 states and takes 14 seconds. Multicast enqueues, error handling and reset are left out,
because they use the same memory schedule.

With the write-through left out the model fails in two ways, kept as directed
cases ``qm_1`` (scrubber write-back meets the row 0 enqueue read) and ``qm_2``
(row 3 enqueue write meets the dequeue read). Both are directed tests of the
bank testbench.

Unit ports
----------

``rdg_qm`` holds every bank and gathers their records. The store commands are
registered at the end of phase 7 and held to the end of phase 0, through any
waiting clocks, because the data-slice command unit takes them at phase 0. The
arrival events and the lost-cell counts are registered at the end of phase 7
too, but they are counted in every clock, so they last only the clock after
phase 7 (marked "after 7" below), which is phase 0 unless the slot is
stretched.

======================= ====== ============================================ ==========================================
port                    dir    type                                         meaning
======================= ====== ============================================ ==========================================
clk_i, rst_ni           in     logic
phase_i                 in     logic [SLOT_CYCLES-1:0]                      one-hot phase, zero in a waiting clock
phase_next_i            in     logic [SLOT_CYCLES-1:0]                      phase_i of the next clock
aligned_i               in     logic                                        slot timer aligned
aligned_next_i          in     logic                                        aligned_i of the next clock
arrival_i               in     arrival_t [NUM_INPUTS-1:0]                   valid during phase 7
mc_alloc_i              in     mc_alloc_t [NUM_INPUTS-1:0]                  valid during phase 7
subport_mode_i          in     port_mode_e [NUM_OUTPUTS-1:0]                changes only while idle
mc_area_i               in     logic [NUM_INPUTS-1:0][COUNT_W-1:0]          M_i, changes only while idle
decision_i              in     decision_t [NUM_OUTPUTS-1:0]                 valid during phase 4, one copy of
                               [NUM_BANK_GROUPS-1:0]                        the decision of output o per bank,
                                                                            bank (g, o) reads [o][g]
reinit_i                in     logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]      during phase 7, one clock
scrub_enable_i          in     logic
occ_query_i             in     occ_query_t                                  valid during phase 0
inject_i                in     inject_t                                     held until inject_done_o
inject_done_o           out    logic                                        one clock after the flipped write
init_done_o             out    logic                                        init sweep finished
nonempty_o              out    logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]      flops, read at phase 0
                               [XP_QUEUES-1:0]
fence_o                 out    logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0]      flops
store_o                 out    store_cmd_t [NUM_INPUTS-1:0]                 end of phase 7 to end of phase 0
dequeue_o               out    dequeue_t [NUM_OUTPUTS-1:0]                  valid during phase 7 of the decision slot
accepted_o              out    logic [NUM_INPUTS-1:0]                       after 7, one per accepted arrival
violation_o             out    violation_t [NUM_INPUTS-1:0]                 after 7, unicast area full
fence_drop_o            out    logic [NUM_INPUTS-1:0]                       after 7, an arrival met a fence
ram_single_o            out    logic [NUM_BANKS-1:0]                        one pulse per corrected word, per bank
ram_double_o            out    ram_error_t [NUM_BANKS-1:0]                  one clock, per bank
cells_lost_o            out    logic [NUM_BANKS-1:0][COUNT_W+1:0]           after 7, cells of a fenced crosspoint
                                                                            dropped by a reinit
uc_occupancy_o          out    logic [NUM_SUBPORTS-1:0][COUNT_W-1:0]        phase 3, area counts of the queried
                                                                            crosspoint
======================= ====== ============================================ ==========================================

``dequeue_o`` carries ``discard`` from its decision. ``rdg_qm_bank`` also has
``area_count_o`` (``logic [BANK_ROWS-1:0][NUM_SUBPORTS-1:0][COUNT_W-1:0]``),
its area counter flops, for the lookup.

Verification
------------

The bank testbench (``tb_qm_bank``) drives one bank, bank (1, 1) at the
reduced sizes, against reference queues written in the testbench: a plain
queue per crosspoint queue, a set of live locations, area counts and fresh
pointers. It predicts the location of a unicast cell while the crosspoint's
fresh pointer is below ``XP_DEPTH`` (it starts at ``MC_AREA[i]`` after a reset,
a reinit or an area change). For a location from the free list it checks that
the location lies in the unicast range and is not live, which covers a location
freed in the same slot. It checks every outcome (enqueue, violation with its
area, fence drop), every dequeue record (with its discard bit) against the
reference head, every non-empty flag and every area count at phase 0, and the
cells lost at a reinit of a fenced crosspoint. Decisions pick a random
non-empty, unfenced queue and carry a random discard bit. The random and reset
tests also take a row out of traffic now and then, as a disable does: the row
drains, is reinitialized and gets a new multicast area directly, and its next
unicast cells must start at the new area. Every test starts from a random state
with a reset and has a cycle watchdog.

=============== ==============================================================================
test            stimulus
=============== ==============================================================================
random          four rows at 70 % and 15 % load in turns of 200 slots, unicast and multicast,
                random port mode and multicast areas, full areas, random reinits (some in
                the slot of an arrival or a departure of the crosspoint), area changes
throughput      four arrivals and one decision every slot, full size, 120 slots
errors          single and double errors in both memories, some into free-list pushes, and a
                reinit of every fenced crosspoint once the scrubber has passed it
scrub           single errors only, the scrubber finds and counts them
reset           resets at random clocks in mid-traffic, every row arrives in the first slot
                after the init sweep, and nothing is taken while reset is asserted
one_queue       one queue fed one cell per slot and drained every slot
qm_1, qm_2      the model's counterexamples
share           sub-port mode with sharing, arrivals only to granted domains (some sub-ports
                fall silent in turns of 250 slots), decisions carrying the reference's flags,
                grants, revokes of a domain, a row or the column, recalls of marked domains,
                records for other banks, looks in 12 % of the slots, row reinits and area
                changes, and drains of the column whose apply changes the settings with every
                row reinitialized or, after the column has emptied, as a direct write
share_case      the sharing model's cases share_1 (resize with loans out), share_3 (take-back
                flag cleared by a grant with a cell queued) and share_4 (the same through the
                apply of a resize), on row 0
=============== ==============================================================================

The sharing tests run a reference of their own (``share_ref`` in
``qm_ref_pkg``), written from Dynamic sharing: it computes G, F, T and the
flags afresh from the allocations whenever it is asked, and applies resets,
grants, departures, revokes and looks at the end of each slot. The testbench
checks every allocation at phase 0, every flag at phase 2, the granted and
arrival bits at phase 0, every mark in every clock, ``recall_clear_o`` in
each phase 7 clock and every arrival outcome against the allocation, and that
the flags move only after phase 1 clocks. The rows are ``qm_bank_share_*``
(G of 1 and ``XP_DEPTH / 4``, k of 0 and 3, ``UC_LIMIT`` 12 and below G, at
the chip-test and the full size) and ``qm_bank_stretch_share_chiptest``.

``tb_qm`` runs the whole queue manager at the chip-test size through its ports.
Its throughput test sends a multicast to every output from every row in every
slot while the multicast areas last, which is four enqueues in each of the 16
banks, and decides on every output in every slot. Both of its tests look up a
random crosspoint's area counts in most slots and check them against the
reference, and the random test also reinitializes a crosspoint, a row or a
column in about 3 % of the slots.

With ``+stretch`` both testbenches follow about 40 % of the slots with one to
seven waiting clocks, now and then more, as strobes during the wait make. The
bank testbench then checks that nothing is taken or left in a waiting clock,
and in every test it checks that the scrubber writes back each word it reads,
in turn, at the next phase 6 or 0. ``tb_qm`` checks that the store commands
hold to the end of phase 0 and that the events last one clock. The rows are
``qm_bank_stretch_*`` and ``qm_stretch_chiptest``. The proof harness inserts
waiting clocks after any phase 7 in its cover task, and up to three after the
first and the third slot in its bounded task, which asserts the scrubber's
write-back at phase 0.

Measured on the fixed seeds of the test list:

=============================== ==============================================================
run                             result
=============================== ==============================================================
bank throughput, full size      118 of 118 slots with 4 enqueues and 1 dequeue
queue manager throughput        16 slots of 64 enqueues (4 per bank), a dequeue on every
(chip test)                     output in 59 of 59 slots, no violation
bank random (chip test)         3,000 slots: 3,219 enqueues, 2,601 dequeues (1,318
                                discarded), 824 violations, 42 slots with an enqueue and a
                                dequeue of one queue, 37 reinits dropping 494 cells (8 in
                                the slot of a departure, 10 of an arrival), 6 area changes
bank errors (chip test)         173 injections (2 double, 63 into free-list pushes), 177
                                single reports, 2 double reports, 8 reinits losing 109 cells
bank reset (chip test)          9 resets in mid-traffic
one queue                       500 cells, one dequeue in every slot after the first
queue manager random (chip      1,500 slots: 9,487 enqueues, 5,058 dequeues, 314
test)                           reinitialized crosspoints, 1,343 lookups (1,204 of
                                crosspoints holding cells)
bank sharing (chip test, G 1,    4,000 slots: 1,486 loans, 300 take-backs, 542 grants, 143
k 3)                            applies (77 with loans out, 17 direct writes), 1,408 violations
                                at the allocation, 115 marks set and cleared, 67 recalls
bank sharing (full size, G 32,  3,000 slots: 1,018 loans, 296 take-backs, 356 grants, 92
k 0)                            applies (58 with loans out), 31 marks
unit synthesis, full size       12,875 cells, 1,505 registers, 3 macros; met at 1.875 ns with
                                9.4 ps of slack, about 721 ps to spare in a build for speed.
                                Sharing holds 230 of the registers (112 allocation, 32 flag,
                                48 recall bits and 38 others)
=============================== ==============================================================
