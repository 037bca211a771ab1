Roding-CICQ architecture
========================

Roding-CICQ is the control section of a buffered crossbar. The payload is
striped over separate data-slice chips, so all we keep here is where each
cell sits and in which order it leaves. One instance owns one multicast group
of 16 outputs and sees the headers of all 64 inputs, which makes 1,024
crosspoints of 128 cell locations. Four instances make the chip.

For every accepted header we allocate a location in the right crosspoint,
link it into a queue and tell the data slices where to store the payload.
Once per slot every output picks one queued cell, and we tell the data slices
where to retrieve it and send a rebuilt header to the egress fabric
interface. The credit for the freed location goes back to the ingress fabric
interface in the header that leaves on the port with the same number.

The scheme follows section 4.3 of the reference paper on the 4-Tb/s
single-stage CICQ switch. Its sizes and rates do not apply. What is seen at
the ports and registers is in the interface specification
(doc/interface.rst), and this document explains how we get there.

Block diagram
-------------

::

   header channels (64 x valid, 32-bit header, 16-bit egress field)
        |
   rdg_hdr_rx ---- egress reports ----> rdg_ecrd ---- area credit ---+
        | arrivals                                                    |
        v                                                             v
   rdg_qm: 256 x (rdg_ucam + rdg_qm_bank) -- non-empty, fence --> rdg_oarb x 16
        |  store                 ^   | dequeue           decisions |
        v                        +---+-----------------------------+
   rdg_dsc --> store / retrieve commands                           |
                                                                   v
   rdg_ehb <-- credit updates -- rdg_icrd <--> rdg_fcx <--> other instances
        |
   egress headers (16 x 32 bits)

   rdg_csr (APB4, registers, counters, interrupt)   rdg_slot_timer (phase)

Slot and phases
---------------

Everything runs on one clock of 533 MHz. A slot is eight clocks, and a phase
counter that follows ``slot_sync_i`` tells every unit where it is in the
slot. Each port group has one fixed phase, and each unit hands its records
to the next in a fixed phase, so the units need no handshakes. The whole
path of one cell looks like this, counting clocks from the header sampling
edge at the end of phase 5 of slot t:

======= ================= ===========================================================
slot    phase             work
======= ================= ===========================================================
t       5                 header channels sampled
t       6                 CRC-8, plane marker, group filter, enables, malformed
                          check; left bits and ``all_left`` registered
t       7                 area check, allocation, non-empty and last-cell flags set
t+1     0                 arbiter samples flags, egress credit and the shaping
                          buckets; mask; unfenced flags ORed by groups of rows
t+1     1                 store command out; arbiter destination and class; read of
                          the round-robin context of that destination and class;
                          each bank selects its multicast heads of the picked class
t+1     2                 multicast heads decoded; per row and address, whether
                          every copy sits at the head of a picked queue; equal
                          heads of pairs of outputs
t+1     2 to 3            arbiter crosspoint pick (smooth weighted round robin);
                          popcount of the chosen eligible rows and its compare
                          with the contention threshold
t+1     3                 per output and row, whether its head copy can be the
                          last one
t+1     4                 decision; non-empty cleared from last-cell, egress credit
                          used; shaping buckets charged and refilled; the decided
                          row's last-copy answer selected;
                          unicast and multicast records encoded for the exchange;
                          pointer memory read of the head; the decided row's
                          multicast count selected for the backlog compare
t+1     5                 exchange bus out; head address decoded; multicast
                          fan-out bits of the departures cleared; round-robin
                          context written back
t+1     6                 exchange bus in (one chip-top register); records decoded;
                          link read of the next head
t+1     7                 records land in the coalescer counters; last-cell flag
                          refreshed; free-list push; dequeue result, with the area
                          backlog compare and the last-cell flag, to the command
                          units; the header builder forms the mark; drained
                          bit from ``all_left`` and the column's flags of phase 0
t+2     0                 coalescer picks one domain per input
t+2     1                 picked total read
t+2     2                 egress header built with its CRC-8 over bits 32 to 8,
                          an idle one with the drained bit in bit 31
t+2     3                 retrieve command and egress header out
t+2     5                 the ingress interface spends the credit on a new header
======= ================= ===========================================================

A strobe out of phase never cuts this schedule. The slot timer takes the
rising edge of ``slot_sync_i`` and lets the running slot finish its phase 7.
It then shows no phase at all (a phase vector of zeros) until the clock eight
clocks after the edge, which becomes phase 0. We call those the waiting
clocks. Every register that carries slot work from one phase to a later one
loads only in a clock with a phase, so it holds through the wait, and the
row above reads the same with or without waiting clocks between phase 7 of
slot t and phase 0 of slot t + 1. The ingress and egress interfaces and the
data slices see the same strobe and wait the same clocks. Only APB, the
counters and the interrupt run in waiting clocks, so a chain of strobes
closer than eight clocks stops the slots but leaves the registers
reachable. Release 1.0 restarted the counter at the strobe instead, so a
strobe in phase 7 skipped phase 0 and lost that phase's store hand-off and
credit records. Every unit had grown cases for slots that began at phase 1,
and all of them went with the stretch.

The phase vector and the aligned flag reach nearly every register of the
instance, and most of those loads sit in the 256 queue banks. Every bank
therefore keeps its own copy of both, loaded from the timer's next phase and
next aligned flag, and its logic reads only the copy. A copy moves in the
same clock as the timer's register and equals it in every clock, reset
included, which assertions in the bank check. The wide net from the timer
then ends at one register input per bit in each bank, with nearly the whole
clock to get there, and the logic of a bank starts at a register of its
own. The copies carry a keep attribute, because synthesis would otherwise
merge equal registers back into one. The other units take the phase from
the timer directly. The decision of an output reaches the 16 banks of its
column in the same way: its arbiter keeps one register copy of the decision
per bank, loaded in the same clock as its own decision register, so each
copy drives the decision input of one bank.

This is the budget behind the two-slot core share of the round trip, for
unicast and multicast alike. A
foreign credit crosses the exchange in the same phases as a local one,
because every record of a slot travels in parallel on one wide bus (551 bits
at full size) instead of being serialized over the slot, and local records
are delayed by the same clock to keep one timing. Each clock above holds at
most a SEC-DED decode, a counter increment or one level of a 260-way round
robin, which fits in 1.875 ns at the slow corner.

Multicast credits need the last copy found by phase 4, and the pointer
memory gives the copy's address only at phase 5. So every bank keeps a copy
of its multicast head addresses in flops (four rows by eight classes), written
at phase 7 with the new head of a departure or the address of an arrival to
an empty queue. At phase 1 the arbiter's pick gives each output's destination
and class, and the banks of that column hand the heads of that class to the
multicast address manager. Over phases 2 and 3 it works out, for every
output and row, whether the head copy would be the last one if that row were
decided. An address's copies all leave in one slot only when each of them
sits at the head of a queue whose class was picked, so we check that per row
and address, and we compare the heads of each pair of outputs. In phase 4
the decided row selects the answer, and the check that every other output
with the same head also decided that row closes it. Only the valid bit of
the record comes late, so the exchange encoder codes the row ahead and
applies the valid bit last.

Two cases are left to a slower path. The grant walker needs the row's
occupancy before the slot's departures, so a release of the row it looks up
in that slot is deferred. An address whose other copies a reinit cleared in
the slot before is only found empty after the clears. In both cases the drop
of the row's live count across the departures' clear, less the records
already sent, is added to the row's pending records, which go out like those
of a reinit.

Arrival path
------------

``rdg_hdr_rx`` checks the CRC and drops a bad header. It drops a header from
a disabled input and a malformed header, ignores a header for another group,
and clears bitmap bits of disabled outputs. A draining output is still
enabled, because cells on their way to it were sent under valid credits. A
good multicast whose filtered fan-out is empty allocates nothing and counts
as one immediate release of its row, because the interface spent a credit on
it.

Unicast allocation is local to the crosspoint (``rdg_ucam``, one per bank).
A crosspoint has a fresh pointer that hands out never-used addresses of the
unicast range [M_i, XP_DEPTH), and a free list of returned addresses
threaded through its link memory. The split into one or four areas is kept
by occupancy counters, not by address ranges, so a sub-port mode change
rewrites no memory. An arrival whose area is already full is a credit
violation. Since a compliant interface never has more credits than free
locations, a violation always means a misbehaving interface, a lost revoke
or a wrong limit.

Multicast allocation is per row. Row i owns addresses [0, M_i) of each of its
16 crosspoints, and a multicast cell takes the same address in all of them.
The multicast address manager keeps one fan-out bit per (row, address,
output) and releases an address when its last bit clears.

Queue manager
-------------

The queue manager is 256 banks. A bank serves four rows of one column, so it
sees at most four arrivals and one departure per slot. It keeps 32 unicast
queues (sub-port, class) and 8 multicast queues (class) per crosspoint as
linked lists. The link memory has one word per location and one field per
row, and the pointer memory one word per queue and one field per row, each
field with its own SEC-DED code. Both are 1R1W register-file macros behind
``rdg_ram_1r1w``. A fixed eight-phase schedule gives every operation its own
read and write slot, so nothing ever stalls, and the three spare phases run
the scrubber. The schedule, and the forwarding between an enqueue and a
dequeue of one queue in one slot, are in the queue bank document
(doc/qm_bank.rst) and were model-checked cycle by cycle before the RTL.

The arbiter cannot wait for a RAM read, so each queue has a non-empty flag
and a last-cell flag in flops. A decision clears the non-empty flag when the
last-cell flag is set, and the bank refreshes the last-cell flag from the new
head and the tail before the next decision. Without the last-cell flag a
one-cell queue would be picked twice in a row, because its only record
(head equal to tail) sits in the pointer memory.

After reset an init sweep writes every word of both memories with valid
check bits, so nothing ever reads an unwritten word. A double error fences
its crosspoint from arbitration and allocation until a drain reinitializes
it.

Output arbiter
--------------

Each output has its own arbiter, which decides once per slot in four steps
spread over phases 0 to 3: mask, destination, class and crosspoint. The mask
keeps queues that are non-empty, not fenced, and whose egress area has
credit. The destination follows SP0, MC, SP1, MC, SP2, MC, SP3, MC, but as a
priority order and not as a schedule: a turn with nothing eligible passes to
the next destination that has something, so an output idles only when
nothing at all is eligible. The class is picked by the multi-layer
scheduler of the reference paper (crosspoint arbitration, step 3): a class
behind its minimum bandwidth goes first, then strict classes by priority,
then weighted classes by a smooth weighted round robin. Its state is updated
across phases 1 to 4 of the slot and limited to the weight sums of the
decision in the clock after, so phase 0 only reads registered flags and
comparisons.

Rate shaping enters at the mask. Each arbiter keeps the five token buckets of
its output in flops (``rdg_oarb_shaper``): the port bucket and one per
sub-port, each with a count of 9 integer and 16 fraction bits and a flag that
tells whether it was enabled at its last update. The conform bit of a bucket
comes from its count, its flag and the live enable through two gates, so
phase 0 reads it as it reads the egress credit. A unicast destination needs
its port bucket and, in sub-port mode, its sub-port bucket, and multicast
needs the port bucket. A flush ignores both.

The buckets are updated with the rest of the arbiter's state at the end of
phase 4, from the decision of the slot. Because the count and the settings
hold from phase 0 to that edge, we clamp the count to the depth for both
outcomes (charged and not charged) in the clock before and register both with
the rate. The update edge adds the rate to each and then selects one by the
charge, so the 25-bit add does not wait for the decision. The new count is in
place three phases before the next sample. For example, a bucket of depth 1
at R = 49,152 that holds 1.25 cells is clamped to 1.0 if it is not charged
and to 0.25 if it is, and then becomes 1.75 or 1.0. At its phase 0 sample the
arbiter also flags a slot in which it decides nothing although a destination
that exists in its mode has a queued cell of an unfenced crosspoint with
egress credit, which the registers count in ``CNT_SHAPED``.

The crosspoint is picked by a smooth weighted round robin, which interleaves
service in proportion to the weights instead of serving one crosspoint its
whole weight in a row. Following the reference paper (crosspoint
arbitration, step 4), each destination and class has its own round-robin
state, a context of one current value per row, so the service of a strict
class cannot push a lower class onto the same rows over and over. An output
has 40 contexts of 64 values each, about 41,000 bits, which we keep in a
register file rather than in flops:

* The context word holds 16 fields of four 15-bit values and a parity bit
  (976 bits). All 64 values of a context must come out in one read, so the
  width sets the macro count: 16 fakeregfile_64x64 per output (40 of their
  64 words used), 256 per instance. At the layout and chip-test sizes the
  word has 212 bits and maps onto 4 fakeregfile_64x64 per output.
* The context is read in phase 1, from the destination and class that phase
  0 registered (the same registers drive the pick record for the lookups
  that start beside this read). Phase 2 adds the weights to the values and
  runs the first level of four-way nodes, with a tie-break bit below each
  key that ranks the rows from the context's start row on. Phase 3 runs the
  two remaining levels and the decision is registered as before, so the
  decision interface keeps its phase 4.
* Phase 4 subtracts the weight sum from the winner and limits the eligible
  values, and the whole word is written back with its parity in the clock
  after the decision is taken, well before the next read in phase 1.
* Per context, a valid bit and a fallback pointer live in flops. A context
  that is not valid is not read and counts as zeros, so nothing depends on
  the memory after reset or after the drain sequencer clears the output on a
  mode or enable change. A word that fails parity is replaced by zeros and
  that decision goes to the pointer, which keeps a stuck bit from handing
  one row every decision of its context.

Egress credits
--------------

``rdg_ecrd`` keeps, per output and area, the running total of cells sent and
the last running total of freed locations reported by the egress interface.
An area has credit while their difference is below its limit. Because the
egress interface reports running totals, a lost report is healed by the next
one. The egress interface reports changed areas first and refreshes the
others only in the remaining slots and in one slot of every 1,024, so a
credit limit equal to the round trip keeps a single sub-port busy. When an
output is enabled, the tracker waits until every area has reported empty and
takes the reported totals as its base.

Congestion marking
------------------

Credits keep the fabric lossless, so a congested output shows up as backlog
in its crosspoints and in the ingress VOQs behind them, and nothing tells the
end points to slow down. We therefore set bit 32 of a departing cell's egress
header when its output and class are congested, and the egress line card
turns it into an ECN mark. The mark changes no decision, credit or order.

Two measures decide it, each against its own threshold in ``MARK[o]``. The
contention count is the number of crosspoints of the output whose queue of
the cell's destination and class holds a cell. The arbiter already registers
those eligible rows at its phase 0 sample, so it takes their popcount over
phases 1 and 2 and compares it in phase 3, and the result rides in the
decision. Contention sees a hotspot whatever the round trips and limits of
its flows. A flow from a distant input with a limit near its share of the
round trip holds only the departing cell in its crosspoint, so no
crosspoint-local measure can see it.

The backlog measure catches one fast input that overruns a slow or shaped
output. A unicast cell is measured by the occupancy of its area, which the
bank reads next to the departure before the occupancy changes at the end of
phase 7, and a multicast copy by the number of copies that its row holds for
the output. The multicast address manager keeps that number as one counter
per (row, output), changed in the clocks in which the fan-out bits change,
and selects the decided row's count in phase 4, before the departures clear
their bits. The area count is shared by the classes, so backlog needs the
cell not to be the last of its queue, which keeps a light flow of one class
from being marked for the backlog of another.

Every measure is taken before the arrivals of the decision slot and after the
departures of earlier slots, which is the state the phase 0 sample sees. An
uncongested output therefore measures exactly 1, and small thresholds such as
2 separate a permutation from a hotspot. The header builder joins the three
results with the class mask at the end of phase 7, with the settings of the
decision's slot, and covers bit 32 with the CRC-8 by starting at 0xFC, which
a leading zero bit steps to the old initial value 0xFF. An unmarked header is
therefore bit for bit the header of a block without marking.

Ingress credits and the exchange
--------------------------------

Every freed location is one credit of its domain. ``rdg_icrd`` turns the
decisions of the slot into records, one per output, and ``rdg_fcx`` sends
them with the multicast releases and one control record on the instance's
exchange bus. Each instance receives the buses of the three others, and the
coalescer of each instance counts the records of its 16 local inputs, one
running total per domain. Every counter has a single source, so the records
of a slot all land at once.

Each slot the egress header of port p carries one update for input p. A
refresh turn comes once every ``REFRESH_PERIOD`` slots, revokes and their
repeats come next, then domains whose total changed, and otherwise the next
domain of the refresh round robin. The refresh turns bound the time in which
a lost update or revoke is healed, even under full load where some domain
always changes.

The interface starts with no credits. When a port is enabled, the instance
that owns each crosspoint waits the drain time and grants every newly live
domain its limit, which is the smaller of its output's limit and its area.
A revoke freezes a domain and tells the interface to zero its count, and a
grant of the limit minus the occupancy unfreezes it. This resync needs no
empty queues, and it restores credits lost to a bad header or a reset.

Drain sequencer
---------------

``rdg_drain`` runs one request at a time: a sub-port mode change, a
multicast resize, a port enable or disable, or a resync. Software requests
wait in a queue of eight, and a header CRC error marks a resync of its input
as pending. After a hardware resync a queued request goes first, and pending
resyncs take turns, so a noisy link can hold back neither.

A request revokes its domains (one control record per slot through the
ingress credit manager), waits ``DRAIN_TIME`` slots so that no cell sent
under the old credits is still on its way, and then checks at every slot
start that the queues it covers are empty. It reduces the 40,960 non-empty
flags to one flag per row and per column in registered stages, so nothing
walks the flags. A disable flushes its output instead: the arbiter takes one
cell per slot regardless of egress credit and marks the decision discard, so
the location is freed with no retrieve command, and the header receiver
treats the output as disabled for new headers. Two slots after the check
passes, the new setting goes to its register, the covered crosspoints are
reinitialized at phase 7, and the ingress credit manager grants each live
domain its limit minus its occupancy, one domain per slot. A request whose
check has not passed after ``DRAIN_TIMEOUT`` slots is aborted and its domains
are granted under the old setting.

The grant of a domain must equal its limit minus the locations that its
records have not yet returned, so the ingress credit manager looks up the
occupancy of the crosspoint (or the row's live multicast addresses) in the
slot of the grant and adds one when the decision of that slot departs from
the same domain, because that departure's record is absorbed by the still
frozen domain.

A reinit can release many multicast addresses of a row at once, and their
records trickle out on spare exchange lanes. If one of them left after the
row's grant, the interface would get a credit that the grant had already
counted, which breaks the limit after a resize to a smaller area. So the
multicast address manager tells the sequencer which rows still have reinit
records to send, and the sequencer holds the row's grant set until they are
gone. Spare lanes can all be busy under a multicast load, so every row with
records to send also uses its own immediate-release bit whenever no header
needs it. A drained input sends nothing, so its records leave at one per
slot at least, and the hold is bounded by the number of addresses released.

Dynamic sharing of crosspoint locations
---------------------------------------

In sub-port mode a crosspoint's unicast range is cut into four fixed areas,
so one sub-port alone can use only a quarter of it. At a round trip of 64
slots and an area of 32 a lone flow then reaches half of its output. With
sharing on, every unicast domain of the crosspoint has an allocation A in
place of its fixed limit. A never falls below a guaranteed share G, which
keeps the protection against buffer hogging at the sub-port level that the
reference paper on the 4-Tb/s single-stage CICQ switch gets from fixed areas
(section 4.3, the logical crosspoint), and the four
allocations never add up to more than the unicast range U. The rest,
F = U - ΣA, is the crosspoint's free pool.

Loans and take-backs ride on the domain's own departures, so nothing new has
to find room on the exchange. Each departure compares A with the threshold
T = G + F * 2^k of shared-memory switches. Below it, with room in the pool,
the departure returns two credits and A grows by one. Above it, and above G,
the departure returns none and A shrinks by one. Otherwise it returns one
credit as before. The unicast record on the exchange carries the count, and
the coalescer adds it to the running total, so the ingress interface does
not change at all. For example, at U = 128, G = 8 and k = 3 a lone
backlogged domain moves between 93 and 94, two around 53 each and four
around 31 each, and
a domain that starts sending doubles its allocation every round trip until it
meets its threshold.

The allocations sit in flops in the queue bank next to the area counters,
8 bits per domain because a port-mode limit reaches 128, with two flags per
domain (lend, take back). The flags are computed for the next slot whenever
an allocation changes, which is at a departure, a grant or an apply, so the
bank evaluates the departing and the granted crosspoint in phases 0 and 1
of every slot, and the arbiter copies the decided domain's flags into the
decision. The ingress credit manager knows the count when it makes the
record in phase 4, and the bank applies the change at the end of phase 7
with the area counters. Allocations change at most once per slot per
crosspoint and depend only on allocations, never on arrivals.

Every grant sets A to the larger of G and the domain's occupancy and grants
the difference, so a grant also returns the domain's loans, and an apply
sets every allocation of the crosspoints it covers to G under the new
settings. Without that, a resize or a larger G would leave old loans beside
new guarantees, the sum could pass U, and a domain granted early would take
back its own credits until it had none. The credit protocol model found this
and the stale flags after a grant (model/README.rst).

A domain that stops sending keeps its loans as credits at its interface,
and only a revoke can take them back. Every ``RECALL_IDLE`` slots the banks
look for granted domains with A > G, an empty area and no arrival since the
previous look, and mark them. The drain sequencer serves marked domains as
it serves hardware resyncs, one at a time and in turn with the other
requests: it revokes the one domain, waits the drain time and grants it
back to G. A recall picker in the queue manager offers the next marked
domain in round-robin order and checks its mark once more in the slot
before the recall starts.

Plane switch-over
-----------------

A fabric with two planes runs two chips side by side, one carrying the
traffic and one on standby. To move the traffic, each ingress interface
sends its later cells to the new plane and plane markers to the old one,
and each egress interface reads the old plane's buffer until the old plane
tells it that nothing more is coming for its output. The instance's part is
that message: a drained bit in bit 31 of the idle egress header, which
follows the old plane's last cell header for the output.

The header receiver keeps a left bit per input, set by a marker (a good
unicast header with an empty bitmap) and cleared by an idle slot or any
other good header. It decodes the marker beside the CRC check in phase 6,
before the enable and group checks, so every instance sees the same bits and
a disabled input's bit stays current. At the end of phase 6 it also
registers ``all_left``, the AND over the inputs of a left bit or a clear
enable, for the arbiters.

Each arbiter already samples the non-empty flags and fences of its column in
phase 0. Beside the masks, ``rdg_oarb_drained`` ORs the flags of each group
of four rows, with a row's flags masked by its fence bit, and registers the
16 group results at the sample. Phase 1 joins them into one busy bit. At the
end of phase 7 the drained bit takes ``all_left`` and the inverted busy bit.
At full size that is an OR over 2,560 flags per output, cut into two clocks.
The OR is taken before the credit and shaping masks, so an output held by
its shaper or out of egress credit is not drained, and a fenced crosspoint
counts as empty, because its cells are never served. An empty column at the
sample means that the output decides nothing in the slot, so the header of
the next slot is an idle one, and the header builder puts the drained bit
into its type bit before the CRC. The register block shows the left and
drained bits and raises an interrupt when every output of the instance has
become drained.

There is no enable. A unicast header with an empty bitmap is therefore a
marker from reset on and no longer malformed, and an idle header carries the
drained bit, which is set after reset because no input is enabled and every
column is empty.

Split across two chips
----------------------

A full-size chip of four instances is too large for one die, so the split
build puts half of every instance on each of two identical chips, as the
split master chip of the reference paper does (section 5.4). It is a second
build of the same RTL, chosen by ``RDG_SPLIT``. Half h of group g holds the
eight outputs 8h to 8h + 7 of the group and all 64 rows, so 512 crosspoints,
and a split chip holds the four halves of one h. Both chips see every header
channel. The unsplit build is unchanged.

Most of a half works as an instance does, because each output's state is in
one place. What crosses the chip boundary is multicast, credits and the
drains that change state in both halves. We give each multicast row one
owner, which decides everything about its arrivals and tells the other half,
the follower, which copies to queue. The follower reports every copy that
leaves, and the owner releases an address when its last bit clears, as it
does for its own outputs. Credits use the exchange, which now joins eight
halves. Drains that cover both halves are joint requests, and half 0 decides
each of their steps so that the two halves never apply apart.

::

        header channels and egress credit fields (all 64, to both chips)
                 |                                        |
   chip h = 0    v                          chip h = 1    v
  +-----------------------------------+    +-----------------------------------+
  | rdg_cicq g0 h0    rdg_cicq g1 h0  |    | rdg_cicq g0 h1    rdg_cicq g1 h1  |
  | rdg_cicq g2 h0    rdg_cicq g3 h0  |    | rdg_cicq g2 h1    rdg_cicq g3 h1  |
  |   each with rdg_split_link        |    |   each with rdg_split_link        |
  |                                   |    |                                   |
  | same-chip exchange register       |    | same-chip exchange register       |
  | link output and input registers <======> link output and input registers  |
  +-----------------------------------+    +-----------------------------------+
     |               |                        |               |
     | store (4x64)  | retrieve, egress       | store (4x64)  | retrieve, egress
     v               v headers (32 ports)     v               v headers (32 ports)
   data slices take, per row and group, the one valid store command of a slot

The link carries, per group and direction, the multicast records of the
sender's 32 owned rows, the drop and reinit records of the 32 rows it
follows, the copy records of its 8 outputs, the drain and alive words, and
once per chip the four exchange buses. That is 10,116 bits a slot each way
at full size, in six beats of at most 2,204 bits. The beats are balanced so
that no clock carries much more than the exchange beat, which cannot move.

Units
~~~~~

=================== ==========================================================
unit                in the split build
=================== ==========================================================
``rdg_hdr_rx``      ignores, after the malformed check, a unicast for the other
                    half and a multicast of a row the other half owns; filters
                    fan-outs over 16 outputs with the partner's enables, the
                    joint flush and the link state
``rdg_mcam``        pools and fan-out bits of the 32 owned rows over 16
                    outputs (32,768 bits, half of the unsplit 65,536); applies
                    copy, drop and reinit records, with the reinit window kept
                    as the row's allocations of the last two slots; feeds the
                    slot's copy records into the last-copy lookup; clears the
                    partner's bits at a link down; keeps the copy counts of the
                    followed rows for marking
``rdg_qm``          two-row banks; queues the follower's copies from the
                    multicast records with their drops; forms the copy record
                    from the head copy of the decided row; discards the
                    followed rows' multicast queues at a link down
``rdg_oarb``        the drained bit also waits for a follower copy queued for
                    the output in the slot
``rdg_fcx``         seven input buses, three of the chip and four of the other
                    chip, and 16 multicast lanes out
``rdg_icrd``        coalescers of 8 local inputs; takes the other chip's
                    records one clock late (below)
``rdg_drain``       joint requests: proposal, ready bit and decisions through
                    the link; runs them alone while the link is down; holds
                    the owner's grant set for the follower's reinit records
``rdg_csr``         link status, check, counters and interrupts; ignores
                    direct writes of ``PORT_EN`` and ``MC_AREA`` while the link
                    is up
``rdg_dsc``         store commands with the 16-bit group fan-out
``rdg_split_link``  new: encodes and decodes the link records, keeps the link
                    state and the cause of a down, computes the CRC-16 check
                    of ``PORT_EN`` and ``MC_AREA``, repeats the decisions of
                    half 0 and hands half 1's decisions to the sequencer
``rdg_chip_split``  new chip top: four halves, the link output and input
                    registers, the same-chip exchange register and the
                    distribution of the other chip's buses
=================== ==========================================================

The follower's multicast queues are ordinary multicast queues of its
crosspoints, so its arbiters, shapers and header builders need nothing new.
Its copies sit at the owner's addresses below ``MC_AREA[i]``, which its own
unicast allocation never uses, so the two halves never share a location.

Slot steps of the link
~~~~~~~~~~~~~~~~~~~~~~

The link adds these steps to the slot table, for a multicast of slot t with
copies in both halves:

======= ======= ==================================================================
slot    phase   work
======= ======= ==================================================================
t       7       owner allocates; multicast record registered
t+1     0       records handed to the chip top
t+1     1, 2    multicast beats on the pins, captured by the partner at the end
                of the phase
t+1     3       follower decodes the records of its followed rows
t+1     5       drain and alive beat; follower checks the alive word of the slot
t+1     6       follower's enable, flush, fence and reinit checks of the copies
t+1     7       follower queues the copies beside its own arrivals; drop records
                registered
t+2     4       follower decision; copy record registered from the head copy of
                the decided row
t+2     5       copy record and exchange bus handed to the chip top
t+2     6       exchange and copy beat on the pins
t+2     7       owner decodes the copy records; other chip's exchange records
                decoded
t+3     0       other chip's records enter the coalescers; copy records mask the
                fan-out bits of the last-copy lookup
t+3     2 to 4  last-copy lookup with the copy records; release record encoded
t+3     5       fan-out bits of departures and copy records clear; release on the
                exchange
t+4     3       egress header with the credit
======= ======= ==================================================================

The other chip's exchange buses reach a half one clock after those of its
own chip, during phase 7, so their decode and the coalescer's add do not fit
in one clock. We decode them in phase 7 and add them at the end of phase 0
of the next slot. The pick of that phase 0 treats their domains as changed,
and the total is read in phase 1, so the update includes them exactly as if
they had landed at the end of phase 7, and the two-slot share holds on
every unicast path.

Drops, reinit and the window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A follower cannot queue a copy for an output that is disabled or flushing,
or in a crosspoint that is fenced or being reinitialized. It drops the copy
and answers with a drop record that names the address, so the owner clears
exactly that bit. A reinit empties crosspoints whose copies the follower
cannot list, so the reinit record names only the row and the outputs, and
the owner clears those outputs from every live address of the row. The
follower queued the copies of the owner's allocations of the two slots
before the owner handles the record after its reinit, so the owner leaves the addresses allocated in those two slots
alone. It keeps each row's allocations of the last two slots, an address and
a valid bit each, in flops for that.

In a joint disable both halves start their flush filters in S1, so the
owner stops sending copies for the disabled output from the same header
slot in which the follower's own filter starts. The one record already on
its way meets the flushing output and comes back as a drop record.

Link down
~~~~~~~~~

A link down is the recovery for anything that could make the halves
disagree: a double error in any record but an exchange record, a lost or
zero alive word, a check mismatch or a partner that went down. The follower
clears the non-empty flags of its followed rows' multicast queues and sums
their copy counts into ``CNT_COPIES_LOST``. The owner clears the partner's
bits in the same slot and filters the partner's outputs as disabled ones
from the next, so no partner bit is set again. The partner can go down one
slot later and still hold old copies of a released address for that slot,
but a new cell at the address is stored only in the owner's crosspoints, so
no crosspoint ever holds two cells at one address. The
check is a CRC-16 over ``PORT_EN`` and every ``MC_AREA``, computed over
phases 0 to 3 from the settings of phase 0 and carried in every alive word.
A setting that changes on one half alone therefore shows in the partner in
the same slot, before any cell can use it.

The link output registers take the reset at a clock edge through a reset
synchronizer, so the pins switch from a beat to zero between clocks and the
partner never captures a mixture of the two, which SEC-DED could miscorrect.

Joint requests
~~~~~~~~~~~~~~

Half 1 proposes the joint request at its head and sends its ready bit in
every slot whose empty check passes. Half 0 decides start, apply and abort
from its own state at phase 0 and half 1's word of the slot before, and
sends each decision in the slot in which it is made and the next. A
decision takes effect two slots after it is made, so a joint apply comes two
slots after the joint check, as an unsplit apply does. A lost copy is a
double error and takes the link down, so half 1 never waits for a decision
that half 0 has made, and a half 1 that still has none two slots after the
time-out takes the link down as well. The start decision carries half 0's
``DRAIN_TIME`` and ``DRAIN_TIMEOUT``, so both halves flush and check from
the same slot S1 whatever the other chip's registers hold.

Configuration
-------------

``rdg_csr`` is an APB4 slave with zero wait states. Weights and class
settings have live and shadow copies, and ``COMMIT`` moves the shadows at the
next slot boundary, so a decision never sees a half-written set. The
boundary is the end of a phase 7 clock. Waiting clocks may follow it, but no
unit reads a setting in them, so the first clock that uses the new values is
the phase 0 that follows. The drain sequencer steps at the same boundaries.
Settings
that change the partition of a crosspoint go through the drain sequencer.

Sizes and memories
------------------

============================ ================= =============================================
memory                       full instance     organization
============================ ================= =============================================
link memory                  256 x 128 x 48    one fakeregfile_128x64 per bank
pointer memory               256 x 40 x 80     two fakeregfile_64x64 per bank
arbiter contexts             16 x 40 x 976     16 fakeregfile_64x64 per output
non-empty and last-cell      81,920 flops      read by the column's arbiter every slot
shaping buckets              7,440 flops       80 buckets of a 25-bit count and a flag,
                                               with the two clamped counts and the rate
                                               registered for the update
multicast head copies        49,152 flops      256 x 4 rows x 8 classes x 6 bits, read for
                                               the picked class at phase 1
last-copy lookup             12,800 flops      4,096 address flags, 7,680 equal-head pairs
                                               and 1,024 candidates in the multicast address
                                               manager
free lists, fresh pointers,  about 50,000      in the unicast address managers
area counters                flops
coalescer                    16 x 260 domains  total, frozen, revoke repeats, changed,
                                               held increment (one bit for a unicast
                                               domain), and a loan bit per exchange lane
============================ ================= =============================================

At the layout size (16 inputs, 32 locations) the link memory maps onto
fakeregfile_32x46 and the pointer memory onto fakeregfile_64x64, so the bank
memories never turn into flops. The arbiter contexts take four
fakeregfile_64x64 per output there (212-bit words).

How the targets are read
------------------------

In sub-port mode an ingress domain holds at most a quarter of the unicast
area, 32 locations at full size. The throughput target's "round trip and
credits at 64" is therefore read as a round trip of 64 slots with every
egress credit limit at 64 and every ingress domain limit at its full
sub-port area. A single flow is then limited to half a cell per slot, but
uniform traffic spreads each input over 256 unicast domains, so no domain
comes near its limit at the target loads.

The round trip includes the core's share of two slots, so a round trip of 2
is two delay lines of zero and a credit limit equal to the round trip keeps
a single flow busy. The throughput, work-conservation and share targets are
measured at full size by ``make perf``, and the share criterion applies over
10,000 slots after a warm-up.
