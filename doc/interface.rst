Roding-CICQ interface specification
===================================

This document says what is seen at the ports and registers of one instance
(``rdg_cicq``) and of the chip top (``rdg_chip``, four instances). A
testbench and a reference model are written from it alone. Where the RTL and
this document disagree, this document decides which one is fixed. The
split build, which puts half of every instance on each of two chips, is
described under Split across two chips. A paragraph marked "Split build"
applies to that build alone, and every other rule holds for both.

An instance owns one multicast group of ``NUM_OUTPUTS`` outputs and sees the
header channels of all ``NUM_INPUTS`` inputs. Crosspoint (i, o) is input row
i and local output o. The global port number of local output o in group g is
``g * NUM_OUTPUTS + o``. Input port i and output port i belong to the same
line card, so the egress credit field that arrives on header channel i
reports on output port i, and the egress header that leaves on output port
i carries an ingress credit update for input i.

Parameters
----------

All sizes come from ``rdg_pkg``. A build selects its size with a define.

============== ========= =========== ========== ========================================
name           full size chip test   layout     meaning
============== ========= =========== ========== ========================================
NUM_INPUTS     64        16          16         input rows seen by an instance
NUM_OUTPUTS    16        4           16         outputs owned by an instance
XP_DEPTH       128       32          32         cell locations per crosspoint
MC_AREA_MAX    64        16          16         largest multicast area (XP_DEPTH / 2)
NUM_GROUPS     4         4           4          instances in a chip
NUM_PORTS      64        16          64         NUM_GROUPS * NUM_OUTPUTS
NUM_CLASSES    8         8           8          classes of service
NUM_SUBPORTS   4         4           4          sub-ports per port
SLOT_CYCLES    8         8           8          clocks per cell slot
BANK_ROWS      4         4           4          input rows per queue bank
NUM_DOMAINS    260       68          260        flow-control domains per input
============== ========= =========== ========== ========================================

The chip-test size is selected by the define ``RDG_SIZE_CHIPTEST``, the
layout size by ``RDG_SIZE_LAYOUT``, and the full size needs none. The layout
size has rows for ports 0 to 15 only. It is used with group 0, and ports at
or above ``NUM_INPUTS`` are neither enabled (``PORT_EN``) nor named in a
``DRAIN_REQ`` request.

Split build: ``RDG_SPLIT`` selects the split build, which has its own
sizes, ``GROUP_OUTPUTS`` and ``OWNED_ROWS`` (Split across two chips, Sizes
and numbering). ``NUM_PORTS`` is ``NUM_GROUPS * GROUP_OUTPUTS`` there.

Input port numbers run from 0 to ``NUM_INPUTS - 1``. The inputs whose port
numbers instance g owns are ``g * NUM_OUTPUTS`` to ``g * NUM_OUTPUTS +
NUM_OUTPUTS - 1``; we call them its local inputs.

Clock, reset and slot
---------------------

An instance has one clock (``clk_i``, 533 MHz) and one active-low reset
(``rst_ni``). The reset is asserted asynchronously and must be deasserted
synchronously to ``clk_i``; the integrator provides the synchronizer. APB
runs on the same clock and reset. The chip top drives the same clock, reset
and slot strobe to all four instances.

Split build: the two chips of a pair share the clock and the slot strobe,
and each chip has its own reset (Split across two chips, Reset of one chip).

A slot is eight clocks, numbered phase 0 to 7. The phase counter takes the
rising edge of ``slot_sync_i``: the first clock in which the strobe is high
after a clock in which it was low, or the first clock after reset in which
it is high. The clock of a rising edge is phase 0 of the running slot when
the counter is there, and the strobe may come every slot or every few slots.
Phase 0 always comes exactly eight clocks after the last rising edge.

A rising edge that finds the counter away from phase 0 never cuts a slot.
The running slot goes on to its phase 7, and then the counter waits, with no
phase active, until the clock eight clocks after the edge, which is phase 0.
The slot is stretched by one to seven clocks. An edge in a waiting clock
moves phase 0 to eight clocks after itself, so it stretches the wait. Every
unit holds its state through the waiting clocks, so every unit sees whole
slots of eight phases in order, and every port transfer keeps its phase. The
ingress and egress interfaces and the data slices see the same strobe and
must follow the same rule, so no header, command or credit is lost. For
example, with an edge in the phase 5 clock of slot t, phases 6 and 7 of slot
t follow, then five waiting clocks, and phase 0 of slot t + 1 is the eighth
clock after the edge.

An edge in another phase or in a waiting clock counts in
``CNT_SLOT_PHASE`` and sets ``IRQ_STATUS.SLOT_PHASE``, because the slot
clock upstream has moved. For an edge in clock c the status bit is set from
clock c + 3 and the count is one higher from clock c + 4, so a write of 1 to
the bit that takes effect at the end of clock c + 2 or earlier leaves it
set. A strobe held high counts once. Rising edges closer
together than eight clocks keep moving phase 0, so no slot runs at all until
they stop. APB, the counters and the interrupt keep working meanwhile,
because they run in every clock, and the first slot after the last edge is
a whole one.

From reset until the first rising edge the counter runs on its own from
phase 0, and the instance is unaligned: it ignores the header channels and
the exchange, and every valid output stays low. The first edge after reset
aligns the counter by the same rule without counting, and the instance is
aligned from the phase 0 clock eight clocks after it. That phase 0 begins
the first aligned slot, which is a whole one.

Slot phases of the ports
~~~~~~~~~~~~~~~~~~~~~~~~

Every port group is sampled or driven in one fixed phase. "Valid during
phase k" means the output is driven from a register during the clock of
phase k and its valid bit is low in every other clock, waiting clocks
included. "Sampled in
phase k" means the instance captures the input at the clock edge that ends
phase k.

====================== ========= ================ =========================================
port group             direction phase            slot
====================== ========= ================ =========================================
header channels        in        sampled in 5     t (the header slot)
egress credit fields   in        sampled in 5     every slot
store commands         out       valid during 1   t + 1 for a header of slot t
retrieve commands      out       valid during 3   t + 2 for a header departing in t + 1
egress headers         out       valid during 3   every slot; a cell header when a cell
                                                  departs, else an idle header
exchange out           out       valid during 5   every slot
exchange in            in        sampled in 6     every slot
APB                    in/out    any clock        zero wait states
====================== ========= ================ =========================================

Split build: the split link and the other chip's exchange buses have the
phases given under Split across two chips (The split link).

The egress header phase (3) comes before the header sampling phase (5), so a
credit can be spent in the slot in which it leaves. The ingress interface has
phases 3 to 5 to turn a credit into a header, which is what a delay line of
zero slots means.

Fixed slot offsets
~~~~~~~~~~~~~~~~~~

For a header sampled in slot t that finds its queue empty and its output
free to serve it:

=================================== ===================================
event                               when
=================================== ===================================
allocation, queueing, flags set     slot t (phase 7)
store command                       slot t + 1, phase 1
departure decision                  slot t + 1 (phases 0 to 3)
retrieve command, egress header     slot t + 2, phase 3
credit in an egress header          slot t + 2, phase 3 (unicast, or the
                                    last copy of a multicast; local input
                                    or through the exchange)
=================================== ===================================

A departure decided in slot u always gives its retrieve command and egress
header in slot u + 1, and the credit of the location it frees leaves in the
egress header of slot u + 1, whether the input's coalescer is local or in
another instance. A multicast location is freed when its last copy departs.
Its credit leaves in the same slot as a unicast one, except for the deferred
releases described under Departures and records, which take a later slot.

The round trip
~~~~~~~~~~~~~~

The round trip of a domain counts from the slot in which the ingress
interface sends a cell to the slot in which it can spend that cell's credit
again, when the cell departs at once (as in section 4.3 of the reference
paper on the 4-Tb/s CICQ switch). The core's share is two slots on every
path, unicast or multicast: the header of slot t departs in slot t + 1 and
its credit leaves in slot t + 2. The header and credit delay lines outside the core add
the rest, so a round trip of R slots is two delay lines of total length
R - 2. A round trip of 2 is two delay lines of zero. With a credit limit
equal to the round trip a single flow keeps its output busy in every slot
except that a refresh turn (one slot in ``REFRESH_PERIOD``) can hold its
credit back by one slot.

Split build: every unicast path keeps the two-slot share, and a multicast
domain whose copies reach the follower half has a share of four slots, so
its round trip is at least 4 (Split across two chips, The exchange among
eight halves).

Formats
-------

All multi-bit fields are sent most significant bit first, and bit 31 is the
first bit of a 32-bit word.

Cell header (header channels)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===== ======== ==============================================================
bits  field    meaning
===== ======== ==============================================================
31    type     0 unicast, 1 multicast
30:29 group    the multicast group (instance) the bitmap refers to
28:13 bitmap   one bit per output of the group, bit 13 is output 0
12:10 class    class of service, 0 is the highest strict priority
9:8   subport  destination sub-port (unicast in sub-port mode)
7:0   crc      CRC-8 over bits 31:8
===== ======== ==============================================================

The CRC-8 uses the polynomial x^8 + x^2 + x + 1 (0x07), initial value 0xFF,
no reflection and no final XOR, over the 24 bits 31:8 from bit 31 down. The
definition and an example are in the CRC document (doc/crc.rst). A unicast
header of a cell has exactly one bitmap bit set. A unicast header with no
bitmap bit set is a plane marker (Plane switch-over). Bitmap bits at or above
``NUM_OUTPUTS`` must be zero. For an output in port mode the sub-port field
is ignored and taken as 0. A multicast header carries sub-port 0.

Egress credit field (header channels)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===== ======== ==============================================================
bits  field    meaning
===== ======== ==============================================================
15:13 area     0 to 3 sub-port areas, 4 the multicast area; 5 to 7 are
               invalid
12:5  total    running total of freed egress locations of the area, modulo 256
4     empty    the area of the egress buffer is empty
3:0   check    CRC-4 over bits 15:4
===== ======== ==============================================================

The CRC-4 uses x^4 + x + 1 (0x3), initial value 0xF, no reflection and no
final XOR, so an all-zero field fails the check. The field is sampled every
slot, whether or not the header is valid. Only the instance that owns output
i reads the field of channel i. It ignores the field while port i is
disabled (``PORT_EN``, as in the Arrival path) and while a disable flushes
output i (Drain and resync, Steps, step 3), in the same header slots in which
the bit of output i is cleared from arriving headers. An ignored field is
neither checked nor counted. In port mode unicast cells use area 0.

The egress interface must report every slot. Areas whose total changed since
they were last reported go first, in round-robin order over the five areas.
Otherwise it reports the next area in round-robin order. One slot in every
1,024 is a refresh turn that reports the next area of the round robin even
when another area has changed. A lost field is therefore healed by a later
one, and a changed area is reported within one slot unless another area also
changed.

Egress header (egress header ports)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An egress header port has a 33-bit header and a cell valid bit, both valid
during phase 3 of every slot from the first slot after the one in which the
instance aligned. The header always
carries an ingress credit update. With cell valid low it is an idle header.
Its mark, class and sub-port are zero, and its bit 31 carries the drained
bit of the output (Plane switch-over).

===== ======== ==============================================================
bits  field    meaning
===== ======== ==============================================================
32    mark     the departing cell met a congestion condition (Congestion
               marking, below)
31    type     type of the departing cell; in an idle header the drained
               bit of the output
30    revoke   1: the interface sets the domain's credit count to zero
29:21 domain   the ingress domain of the update
20:13 total    the domain's running total of returned credits, modulo 256
12:10 class    class of the departing cell
9:8   subport  sub-port of the departing cell (0 for multicast and port mode)
7:0   crc      CRC-8 over bits 32:8 with initial value 0xFC
===== ======== ==============================================================

The CRC-8 has the polynomial of the cell header's, but it runs over the 25
bits 32:8 from bit 32 down and starts at 0xFC. A zero first bit steps 0xFC to
0xFF, so a header whose mark is clear, and every idle header, has the CRC
that the cell header's definition gives over bits 31:8, and its bits 31:0 are
those of a 32-bit header without marking. For example, a unicast header with
the update (revoke 0, domain 0x015, total 0x2A), class 5 and sub-port 2 is
0x0_02A5_5601 unmarked and 0x1_02A5_5617 marked. An idle header with the
same update is 0x0_02A5_4063, and 0x0_82A5_4068 when it carries the drained
bit. The egress interface drops
a header whose CRC over bits 32:8 is wrong, as it drops a header with any
other CRC error.

An ingress interface has one domain per (output port, sub-port) and one
multicast domain per group. Domain number ``p * 4 + s`` is output port p,
sub-port s. In port mode only sub-port 0 is used. Domain number
``NUM_PORTS * 4 + g`` is the multicast domain of group g.

The interface keeps, per domain, a credit count C and the last total it saw,
L. On a good update (domain d, total T, revoke r) with a correct CRC:

* if r is 1: C[d] = 0 and L[d] = T;
* otherwise: C[d] = C[d] + ((T - L[d]) mod 256) and L[d] = T.

An egress header with a bad CRC is dropped by the interface. Sending a cell
to domain d needs C[d] > 0 and decrements C[d]. At power-up an interface has
C = 0 and L = 0 for every domain.

Store command
~~~~~~~~~~~~~

One per input row, valid during phase 1 of slot t + 1 for a header accepted
in slot t. No store command is issued for a dropped header.

========= ============== =====================================================
field     width          meaning
========= ============== =====================================================
valid     1
type      1              0 unicast, 1 multicast
fanout    NUM_OUTPUTS    one bit per local output; one bit for unicast
addr      log2 XP_DEPTH  location in each crosspoint of the fan-out
========= ============== =====================================================

Split build: ``fanout`` has ``GROUP_OUTPUTS`` bits, one per output of the
group, and a store command comes from the half that holds the allocation
(Split across two chips, Split chip top).

Retrieve command
~~~~~~~~~~~~~~~~

One per local output, valid during phase 3 of slot u + 1 for a departure
decided in slot u.

========= =============== =====================================================
field     width           meaning
========= =============== =====================================================
valid     1
type      1               0 unicast, 1 multicast
row       log2 NUM_INPUTS input row of the crosspoint
addr      log2 XP_DEPTH   location
========= =============== =====================================================

The data slices may reuse a location for a new store only after its retrieve
command. The core never allocates a location freed by the decision of slot u
to a header of slot u or earlier, so the new store command (slot u + 2 at
the earliest) follows the retrieve command (slot u + 1). Three kinds of cell
leave with no retrieve command: a cell discarded by a flush, a cell lost when
its crosspoint is reinitialized, and a cell dequeued from a memory word with a
double error. The data slices therefore take a store command as overwriting
whatever the location held, and the next store to such a location replaces
its stale payload.

Exchange
~~~~~~~~

Each instance drives one exchange bus (``xch_o``), valid during phase 5 of
every slot, and receives the buses of the three others (``xch_i[0..2]``),
sampled in phase 6. Input j of instance k comes from instance (k + 1 + j) mod
4. The chip top registers each bus once (one clock, phase 5 to phase 6).
Every record has its own SEC-DED code (extended Hamming, doc/secded.rst), so
a single error is corrected and a double error is detected per record.
The receiver always accepts: every record lands in a counter of its own, so
the exchange has no backpressure and never drops a record.

================ ================================ ================================
record           content                          meaning
================ ================================ ================================
uc[o] (one per   valid, loan, row, sub-port       output o of the sender departed a
local output)                                     unicast cell of this input row in
                                                  this slot; one credit of domain
                                                  (sender's port of o, sub-port),
                                                  or two when loan is set
mc[o] (one per   valid, row                       a multicast address of this row
local output)                                     was released through output o's
                                                  departure in this slot, or one
                                                  deferred or reinit release of
                                                  the row
immediate        one bit per input row, in        a good multicast header of this
                 chunks of 16 bits                row with an empty filtered fan-out
                                                  arrived in the previous slot, or
                                                  else one release of the row by a
                                                  reinit
ctrl (one)       kind (none, revoke, grant),      revoke or grant of the sender's
                 scope (domain, output, input),   domains of one input row
                 mc, row, output, sub-port,
                 amount
================ ================================ ================================

Inside each code word the data fields are packed in the order of the table,
the first at the most significant end of the data bits, and the code word
has the layout of the SEC-DED code document (Code word), with the data bits
low, then the check bits and the overall parity. Valid, loan and mc are one
bit each, row has log2 ``NUM_INPUTS`` bits, output log2 ``NUM_OUTPUTS``
bits, sub-port 2 and amount 8. Kind is 0 none, 1 revoke and 2 grant, and
scope is 0 domain, 1 output and 2 input, 2 bits each. Immediate chunk c
holds rows 16 c to 16 c + 15, with row 16 c in its lowest data bit. The bus
(``rdg_pkg::xch_bus_t``) holds uc[NUM_OUTPUTS-1] down to uc[0] from its most
significant bit, then mc in the same order, the immediate chunks from the
highest, and ctrl last. At full size the code words are 15 bits per uc, 12
per mc, 22 per immediate chunk and 31 for ctrl, 551 bits in all, and the
bus has 141 bits at the chip-test size.

Each instance also keeps its own bus and uses its records for its local
inputs with the same timing as a peer's. A single error in a record is
corrected and counted in ``CNT_XCH_SINGLE``. A double error drops the
record, counts in ``CNT_XCH_DOUBLE`` and sets the fatal
``IRQ_STATUS.XCH_DOUBLE``; software recovers with a resync of the affected
ports.

Split build: a half receives seven buses, three from its own chip and four
from the other chip, and its bus has ``GROUP_OUTPUTS`` multicast lanes
(Split across two chips, The exchange among eight halves).

Credit flow
-----------

Departures and records
~~~~~~~~~~~~~~~~~~~~~~

Every freed location is one credit of its domain. A unicast departure frees
its location at once, and its record names (row, sub-port) on the lane of
its output. A multicast location is freed when its last copy departs, and
its record names its row on the lane of the output whose departure cleared
the last fan-out bit (the lowest numbered one when several clear in one
slot). Both records go on the exchange in the slot of the departure. A
multicast header whose filtered fan-out is empty frees nothing, but it
counts as one immediate release of its row, because the interface spent a
credit on it.

Three cases defer a multicast release to a later slot:

* the grant walker looks up the row's occupancy in the slot of the
  departure, which it does in the slot of every grant of a domain of the
  row (Order of the grants, below);
* some of the address's fan-out bits at the start of the slot belonged to
  crosspoints reinitialized at phase 7 of the slot before;
* the departing crosspoint was fenced at phase 1, after the arbiter's sample
  at phase 0 had found it eligible.

For example, when outputs 2 and 5 take the last two copies of address 7 of
row 9 in slot u, lane 2 carries the record of row 9 in slot u, unless the
grant walker looked up row 9 in slot u.

Deferred and reinit records. Each row counts the deferred releases and the
releases of a reinit (Drain and resync, Steps) that it still has to send. A
release deferred from a departure in slot u joins the count at the end of
slot u. The releases of a reinit at the end of slot A join it during slot
A + 1, after the lanes of that slot have been given. The records go out in
two ways:

1. Lanes. The lanes of the outputs that decide no multicast cell in slot v
   go to one row, the lowest row whose count is not zero at the start of
   slot v. That row puts one record on each of them, lowest output first,
   until its count is used up, and no other row uses a lane in slot v.
2. Immediate records. At the end of slot v every row whose count is not
   zero puts one record on its immediate record of slot v + 1, unless an
   immediate release of the row's header of slot v needs it. Releases
   deferred in slot v itself do not count here.

So a release deferred in slot u goes out in slot u + 1 when its row is the
lowest row with a count and a lane is free, and otherwise on the lanes of a
later slot or on its immediate record from slot u + 2 on. The records of a
reinit in slot A go out from slot A + 2. For example, when rows 3 and 11 each
hold one record at the start of slot v and only outputs 0 and 2 decide no
multicast cell, row 3 takes lane 0, lane 2 stays empty, and the record of
row 11 goes out on its immediate record of slot v + 1. When the header of
input 11 in slot v needs that record, row 11 waits for the lanes of slot
v + 1 or its immediate record of slot v + 2. Giving the lanes to
the lowest row holds a higher row back only while the rows below it have
records, and those run out: a row's count grows only by its own deferred
and reinit releases, and every row with a count also sends one record per
slot on its immediate record, which only its own input's immediate releases
can take.

Split build: the owner of a row also clears fan-out bits and releases
addresses through the follower's copy, drop and reinit records (Split
across two chips, Multicast across the halves).

Coalescer
~~~~~~~~~

Instance g keeps the coalescer of its local inputs (split build: a half
keeps those of its ``NUM_OUTPUTS`` local inputs). Per local input and
domain it holds a running total T (mod 256), a frozen flag and a count of
revoke repeats still to send. Each record of a non-frozen domain adds its
count to T: one, or two for a unicast record with loan set (Dynamic sharing),
and a multicast domain adds its count of records of the slot. A record of a
frozen domain is absorbed and does not change T. All records of a slot land
at the end of phase 7 of the slot in which they are on the exchange.

Each slot, the egress header of local output o carries exactly one update
for local input o, picked at phase 0 of the slot from the state at the end of
the previous slot, in this order:

1. A refresh turn, once every ``REFRESH_PERIOD`` slots: the next domain of
   the refresh round robin. Refresh turns are the same slots for every
   coalescer of an instance: the first aligned slot after reset and every
   ``REFRESH_PERIOD``-th slot after it. A write of ``REFRESH_PERIOD`` is
   first used at the phase 0 that follows its access phase, in slot F, and F
   stays a turn when the old period made it one. The next turn after F
   comes ``REFRESH_PERIOD`` slots after the last turn up to F, or in slot
   F + 1 if that is later.
2. A frozen domain with revoke repeats left, in round-robin order. The update
   carries revoke = 1 and one repeat is used.
3. A changed, non-frozen domain, in round-robin order.
4. Otherwise a refresh of the next domain of the refresh round robin.

An update names the domain and its total T, with revoke equal to its frozen
flag. A refresh of a frozen domain is therefore a repeated revoke. When n
domains of one input have revoke repeats to send and no update is lost,
every one of their revokes and repeats has left within the W slots given
below, and a lost update or revoke is healed within one refresh cycle of
``NUM_DOMAINS * REFRESH_PERIOD`` slots. At a ``REFRESH_PERIOD`` of 1 every
slot is a refresh turn, so changed domains wait for their turn in the
refresh round robin; the bound W holds for a period of 2 or more.

Revoke and grant
~~~~~~~~~~~~~~~~

Revokes and grants travel as control records on the same path, and with the
same latency, as the credit records. A revoke of a set of domains (one
domain, the unicast domains of one output, or every domain of one input in
the sender's group) sets frozen and ``REVOKE_REPEATS`` (2) repeats on each. A
grant of amount A to one domain adds A to T, clears frozen and its repeats,
and marks the domain changed. The coalescer applies the credit records of a
slot first and its control record after them, so a departure in the slot of
a grant is absorbed by the still-frozen domain. Every grant is the domain's
limit minus its occupancy after the departures of the slot in which the
grant is sent, and for a domain of a sharing crosspoint its new allocation
minus that occupancy (Dynamic sharing). A grant never goes to a domain that is not frozen.

After reset every domain is frozen with its repeats set and T = 0. When a
port becomes enabled, the instance that owns each affected crosspoint waits
``DRAIN_TIME`` slots and then grants each newly live domain, one grant per
slot on its control record. A domain (i, p, s) is live when input i and port
p are both enabled and s is 0 or port p is in sub-port mode. A multicast
domain (i, g) is live when input i is enabled and its multicast area is not
zero. The wait counts from the first slot after the enable (or after the init
sweep), and the grants follow the order given below. This wait,
``DRAIN_TIME`` and ``DRAIN_TIMEOUT`` count aligned slots only, so slots
that pass before the first slot strobe do not count. A revoke of the drain sequencer holds the
domains it covers away from the enable grants until the drain hands over its
grant set for them, also when they were not live at the revoke, so a drain
that starts while enable grants are still waiting, or that meets an enable of
its port, never leaves a domain granted twice. A port enable takes effect for
the arrival path at its grants: headers from the input are dropped until its
domain has been granted.

Order of the grants. An instance sends at most one grant per slot, on the
control record of the slot, and a slot whose control record carries a revoke
sends no grant. The grants of a drain, a resync and a recall come to the
ingress credit manager as grant sets, one per revoked scope (the domains of
one row, of one output or one domain), handed over at phase 0 of a slot
(Drain and resync, Steps). A set handed over in slot H holds the domains of
its scope that are live at phase 3 of slot H, after the settings applied at
phase 0 of slot H. The domain to be granted in slot u + 1 is chosen at the
end of slot u:

1. the first domain, in domain order, of the sets handed over in slot u or
   earlier that still waits for its grant;
2. when no set domain waits and the enable walk is open, the first domain in
   domain order that is live, has had no grant since it became live, is in
   no set and is not held by a revoke of the drain sequencer;
3. otherwise none.

Domain order takes the rows in ascending order, and inside a row first the
unicast domains by index o * ``NUM_SUBPORTS`` + s (local output o, sub-port
s) and then the multicast domain. The chosen domain is granted in slot u + 1
unless the control record of slot u + 1 carries a revoke, or it was chosen
in step 2 and the enable walk is closed at phase 3 of slot u + 1. The domain
then keeps waiting, and the choice is made again at the end of slot u + 1. A
domain leaves its set when it is granted, when a revoke that covers it is
sent and when it stops being live.

The enable walk. An enable reaches the grant walker two clocks after
``PORT_EN`` changes, waiting clocks not counted, when it sets a bit that was
clear. An enable request that applies at phase 0 of slot S0 arrives in phase
2 of S0. A direct write whose access phase is phase k of slot w arrives as
the table gives, where a waiting clock counts as the phase 7 before it:

========================== ==========================
access phase of the write  arrival
========================== ==========================
phase 0 to 5 of slot w     phase k + 2 of slot w
phase 6 of slot w          phase 0 of slot w + 1
phase 7, or a waiting      phase 1 of slot w + 1
clock after it
========================== ==========================

An enable written during the init sweep arrives in the clock after the
first one in which ``STATUS.INIT_DONE`` is 1, waiting clocks not counted,
whatever the clock of its write. The clock
in which it arrives sets the enable wait to ``DRAIN_TIME``, and the wait
counts down at phase 0 of every later slot, so after an enable in slot w it
runs out at phase 0 of slot w + ``DRAIN_TIME``. The walk is open in a clock
when the wait has run out and no enable arrives in that clock. Step 2
chooses only when the walk is open at phase 5 of slot u, and only among the
domains live at phase 5. So the first enable grant after an enable in slot w
goes out in slot w + ``DRAIN_TIME`` + 1, or in slot w + 2 when
``DRAIN_TIME`` is 0 and the enable arrives in phase 5, 6 or 7. An enable
grant chosen at the end of slot w before an enable that arrives in its
phase 6 or 7 still goes out in slot w + 1 when ``DRAIN_TIME`` is 0 or 1.
A revoke holds its scope from the clock after phase 3 of its slot until the
set of the same scope is handed over, and the walker keeps one held row, one
held output and one held domain.

Nothing holds back the grants of a set in practice, because the sequencer
sends the next revoke only after the request has completed. A set's grants
therefore go out in consecutive slots from H + 1, in domain order and ahead
of every enable grant that waits. Refresh turns, the credit records on the
exchange lanes and the order of the coalescer's updates do not delay a
grant either: the control record has its own place on the exchange, and
they decide only when an update carries the grant on to the interface. The
occupancy lookup of a grant is made in the slot of the grant, from the
choice at the end of the slot before: the grant walker looks up the
multicast occupancy of row i in slot u + 1 whenever the domain chosen at the
end of slot u is a domain of row i, unicast or multicast, also when its
grant is then withheld.

When a request hands over the set of row p in slot H and that of output o
in slot H + 1, slot H + 1 grants the first live domain of row p, and from
slot H + 2 on the two sets are granted together in domain order, so the
domains of output o in rows below p come before the rest of row p. For
example, at the chip-test size with every port enabled and in port mode, a
resync of port 6 in instance 1 (local output 2) grants (6, 4, 0) in slot H +
1, (0, 6, 0) to (5, 6, 0) in slots H + 2 to H + 7, (6, 5, 0), (6, 6, 0),
(6, 7, 0) and the multicast domain of row 6 in slots H + 8 to H + 11, and
(7, 6, 0) to (15, 6, 0) in slots H + 12 to H + 20.

A request that sent a revoke completes in the first slot from its last
grant at whose end no grant of the instance waits, the enable wait and
enable grants included, so a drain that meets the enable of another port
completes after that port's grants. The walker judges this from phase 6 of
the slot: a grant waits when the enable wait has not run out in phase 6,
when a domain waits for its enable grant (it is live, has had no grant since
it became live, is in no set and is not held by a revoke) with the enables
that arrived up to phase 6, or when a set domain waits. An enable that
arrives in phase 7 therefore does not hold back a request that completes in
that slot. For example, with ``DRAIN_TIME`` 40, a resync that grants its last
domain in slot 500 while an enable written in phase 2 of slot 480 still
waits (its wait runs out at phase 0 of slot 520) completes only in the slot of the last
enable grant of that port, from slot 521 on, or later when set grants or
revokes hold those grants back.

The limit of unicast domain (i, p, s) is ``min(UC_LIMIT[p], area)``, where
the area is ``XP_DEPTH - MC_AREA[i]`` in port mode and ``floor((XP_DEPTH -
MC_AREA[i]) / 4)`` in sub-port mode. The limit of multicast domain (i, g) is
``min(MC_LIMIT[i], MC_AREA[i])``.

``REVOKE_REPEATS`` must be at least one more than the number of lost egress
headers that a drain is to survive. ``DRAIN_TIME`` must be at least
``W + max(R - 3, 0)`` slots, where R is the round trip and W is the number of
slots the coalescer needs to send every repeat of n domains of one input,
counting refresh turns:
``W = n * REVOKE_REPEATS + ceil(n * REVOKE_REPEATS / (REFRESH_PERIOD - 1))``.
n counts every domain of the input whose repeats are still to be sent when
the drain's revokes go out, those left from a reset or an earlier drain as
well as the drain's own, because they share one round robin. So n is
``NUM_DOMAINS`` until the repeats of a reset have gone out. A drain's own
domains are 65 when one instance freezes every domain of an input, and 260
when all four instances do so at once: after a header CRC error, which
starts a resync of its row in every instance, and for a resize, resync or
disable of the port written to all four. At a round trip of 64 the drain
time must therefore be at least 582 slots.
Its reset value is 1,024 slots. This rule was found with the credit protocol
model (model/README.rst). Split build: the rule has one more slot (Split
across two chips, Joint requests).

Credit invariant
~~~~~~~~~~~~~~~~

For every live domain outside the window between a revoke and its grant:
the interface's credits, plus cells in flight to the core, plus occupied
locations of the domain, plus credits in flight back ((T - L) mod 256 when
no update was lost) equal the domain's limit, or its allocation A when its
crosspoint shares (Dynamic sharing).

Dynamic sharing
~~~~~~~~~~~~~~~

In sub-port mode the unicast range of a crosspoint is split into four fixed
areas, so a lone flow to one sub-port can use only a quarter of it. Sharing
keeps a guaranteed part of every area and lends the rest to the sub-ports
that are sending, inside the same crosspoint. Crosspoint (i, o) shares when
local output o is in sub-port mode and the enable of its live sharing
settings (``SHARE_LIVE[o]``) is set. A crosspoint that does not share works
exactly as described above: each unicast domain has its fixed limit and
every record counts one. Every enable is clear after reset, so sharing is
off until software turns it on.

For a sharing crosspoint (i, o) we use these terms:

========= ================================================================
term      meaning
========= ================================================================
U         unicast range, ``XP_DEPTH - MC_AREA[i]``
L         ``UC_LIMIT[o]``
G         guarantee, the smallest of the G field of ``SHARE_LIVE[o]``,
          floor(U / 4) and L, at least 1 because U is at least
          ``XP_DEPTH - MC_AREA_MAX``
k         shift of ``SHARE_LIVE[o]``, 0 to 3
A_s       allocation of unicast domain (i, o, s), 8 bits
F         free pool, U - (A_0 + A_1 + A_2 + A_3)
T         threshold, G + F * 2^k
========= ================================================================

The allocation takes the place of the limit for the domain: in the credit
invariant, in the violation check and in every grant. At every slot boundary
G <= A_s <= L, the four allocations add up to at most U (so F >= 0), and the
occupancy of area s is at most A_s.

Flags. Each domain of a sharing crosspoint has two flags, computed from the
allocations at the end of a slot:

* lend, when A_s < T, A_s < L and F >= 1;
* take, when A_s > T and A_s > G.

At most one of them is set. The flags are computed again after every change
of an allocation, so a departure in slot u always uses the flags of the
allocations at the end of slot u - 1.

Departures. A unicast departure of domain (i, o, s) of a sharing crosspoint
in slot u has one of three outcomes, by its flags:

============ ============================== ===========================
flag         record on the exchange         allocation at the end of u
============ ============================== ===========================
lend         counts 2 (the credit and a     A_s + 1 (a loan)
             loan)
take         none                           A_s - 1 (a take-back)
neither      counts 1                       unchanged
============ ============================== ===========================

A flush discard is a departure and has the same outcomes. Loans count in
``CNT_LOAN[o]`` and take-backs in ``CNT_TAKE[o]``, also for a frozen
domain. A crosspoint departs at most one cell per slot, so its allocations
change at most once per slot, and an arrival never changes them.

Grants. Every grant to a unicast domain of a sharing crosspoint (after an
enable, at the apply or abort of a drain, in a resync and in a recall) sets
A_s = max(G, n), where n is the domain's occupancy after the departures of
the grant's slot, and carries A_s - n. The slot of every grant, and so n,
follows from the order of the grants (Revoke and grant). A grant therefore
also returns the domain's loans, and never raises its allocation. A
departure of the same domain in the slot of its grant is absorbed by the
coalescer as any record of a frozen domain, and its loan or take-back is
replaced by the grant's allocation. The grant's allocation is in place at the end of its slot.

Apply reset. At the end of a slot in which crosspoint (i, o) is
reinitialized, or in which its settings changed (``MC_AREA[i]``, the mode of
output o, ``SHARE_LIVE[o]`` or ``UC_LIMIT[o]``), every allocation of the
crosspoint is set to G under the new settings. These settings change only
at the apply of a drain, where the queues of the crosspoint are empty or
reinitialized, and by a direct write while the port is disabled. A direct
write takes effect on the allocations by the end of the slot after its
access phase. A resize or a G raised while loans are out would otherwise
leave old loans beside new guarantees, and the sum could pass U
(model/README.rst, case share_1).

Recall. A domain that stops sending keeps its loans as credits at its
interface, and only a revoke takes them back. ``RECALL_IDLE`` sets the
period of the look, in aligned slots, and 0 turns recall off: no look is
taken and no recall starts in a slot whose boundary before saw
``RECALL_IDLE`` at 0, while marks already set keep standing. A look counter
counts aligned slots, and at the end of every slot in which it reaches
``RECALL_IDLE`` the instance looks and the counter restarts at 0. A write of
``RECALL_IDLE`` restarts the counter at 0 at the end of its access phase, so
the slot of the write is the first one counted, and a look comes at the end
of slot w + ``RECALL_IDLE`` - 1 for a write in slot w. A write in a phase 7
clock leaves that boundary to the old value and count, and the next slot is
the first one counted. Each unicast domain of a sharing
crosspoint has three more bits:

* granted, set by a grant to the domain and cleared by a revoke that covers
  it (clear after reset);
* arrival, set by every accepted arrival to the domain and cleared by every
  look;
* mark, set by a look and cleared by a revoke that covers the domain and by
  an accepted arrival to the domain.

A grant or an apply reset never meets a standing mark, so neither clears
one. A domain is granted only after a revoke that covers it or when it has
not been granted since reset, and an apply reset comes only at the apply of
a drain, whose revoke covers the crosspoint's domains, or while the port is
disabled, when none of them is granted.

The look at the end of slot t uses the state at the end of slot t, after its
arrivals, departures, grants, revokes and applies. It marks every domain
that is granted, has A_s > G and an empty area and no arrival since the
previous look, and then clears every arrival bit. A domain that is not live,
that a running drain has revoked or whose grant after an enable has not gone
out is not granted, so it is never marked. A mark therefore stands only
while its conditions hold.

The drain sequencer serves recalls one at a time, taking turns with the
queued requests and the hardware resyncs (Requests). A recall that starts in
slot S0 takes the first marked domain in round-robin order of the index
(o * NUM_INPUTS + i) * NUM_SUBPORTS + s, starting after the domain recalled
last (the first search after reset starts at index 0), by the marks at the
end of slot S0 - 2. At its start it checks the mark again by the marks at
the end of slot S0 - 1, and a recall whose domain has lost its mark is
dropped: nothing is sent, the
recall pointer and the turn stay where they were, and the sequencer starts
the next kind in turn in the same slot. A recall that
passes its check counts in ``CNT_RECALL[o]``, revokes the one domain with
the control record of slot S0, waits ``DRAIN_TIME`` slots and grants the
domain in slot S0 + ``DRAIN_TIME`` + 1, as a resync of one domain with no
apply. Its grant set, handed over in slot S0 + ``DRAIN_TIME``, is the one
domain, and no other set can wait beside it, so the grant goes out in the
next slot, ahead of any enable grant.
It completes in the slot of its grant, or later while enable grants of the
instance wait (Order of the grants), keeps ``DRAIN_STATUS.BUSY``
set while it runs and does not set ``IRQ_STATUS.DRAIN_DONE``. A domain that
starts sending again while it is recalled loses at most ``DRAIN_TIME`` slots
and a round trip of service, and no cell.

Sharing settings. ``SHARE[o]`` holds the enable, G and k that software
wants for output o, and ``SHARE_LIVE[o]`` those in use. ``SHARE_LIVE[o]``
takes the value of ``SHARE[o]`` at the apply of every mode change of output
o (phase 0 of slot A, with ``SUBPORT_MODE``), and follows ``SHARE[o]`` while
local output o is disabled. A mode change request whose mode equals the
current one and whose ``SHARE[o]`` equals ``SHARE_LIVE[o]`` changes nothing
and completes in the slot in which it starts. A request that changes only
the sharing settings runs a full drain of the column.

Settled allocations. A backlogged domain grows until its allocation meets
the threshold and then moves by one around it, lending below T and taking
back above it. With U = 128, G = 8 and k = 3 one backlogged domain beside
three idle ones at G alternates between 93 and 94, two backlogged domains
hover around 53 each and four around 31 each. A domain that starts sending
grows from G by one loan per departure, so its allocation doubles every
round trip until it meets its threshold.

Regrowth. When traffic moves from sub-port s to sub-port s' of one
crosspoint, the look marks s at the latest 2 * ``RECALL_IDLE`` slots after
the last cell of s departs, a recall that starts at once returns the loans
of s after ``DRAIN_TIME`` + 1 more slots, and s' then doubles its allocation
every round trip R. With the sequencer otherwise idle, a backlogged flow on
s' whose output is limited only by its credits is at full rate within
B = 2 * ``RECALL_IDLE`` + ``DRAIN_TIME`` + 4 + R * (ceil(log2(R / G)) + 2)
slots of the last departure of s. At ``RECALL_IDLE`` 256, ``DRAIN_TIME``
1,024, R = 64 and G = 8 the bound is 1,860 slots.

Arrival path
------------

The checks of a header sampled in slot t, and the egress credit fields
sampled in slot t, use ``PORT_EN`` as it stands in phase 6 of slot t, so a
direct write counts there when its access phase is phase 5 of slot t or
earlier. A header is checked in this order, and the first failing check
decides:

1. Instance unaligned, or ``STATUS.INIT_DONE`` still low: ignored, not
   counted, and the input's left bit holds. Every instance checks every
   header, so a header with a CRC error or from a disabled input counts in
   all four instances.
2. Plane marker (a good CRC, unicast, no bitmap bit set): sets the input's
   left bit and nothing else (Plane switch-over). It is taken from a
   disabled input and whatever group it names, uses no credit and is not
   counted.
3. Input disabled: dropped, ``CNT_DISABLED_INPUT``.
4. CRC error: dropped, ``CNT_CRC_ERROR`` and the per-input counter,
   ``IRQ_STATUS.CRC_ERROR``; it also starts a resync of that input's domains
   in this group.
5. Group field not this instance's group: ignored, not counted (the header is
   for another instance).
6. Malformed (a bitmap bit at or above ``NUM_OUTPUTS``, or a unicast with
   two or more bitmap bits set): dropped, ``CNT_MALFORMED``.
7. Bitmap bits of disabled outputs are cleared, and a header that loses a
   bit counts once in ``CNT_DISABLED_OUTPUT``. A draining output is still enabled until its flush starts. A unicast
   left with no bit is dropped. A multicast left with no bit counts as an
   immediate release of its row and ``CNT_MC_EMPTY``.
8. A cell whose domain has not been granted since its port was enabled
   (unicast domain (i, p, s), or the multicast domain of this group) is
   dropped and counted in ``CNT_DISABLED_INPUT``. It can only come from
   credits that were revoked.
9. Unicast: crosspoint fenced: dropped, ``CNT_FENCE_DROP``. Area full
   (occupancy of its area equal to the area size, or at a sharing crosspoint
   to the domain's allocation at the start of the slot): credit violation.
   Multicast: no free address in the row's pool: credit violation. A fenced
   crosspoint is removed from a multicast fan-out and counted in
   ``CNT_FENCE_DROP``. A multicast left with no copy counts once in
   ``CNT_FENCE_DROP`` and as an immediate release of its row.
10. Otherwise the cell is accepted: a location is allocated, the cell is
    queued, and the store command follows.

Split build: checks 6, 7 and 9 differ, and after check 6 a half ignores a
unicast for the other half and a multicast of a row that the other half
owns (Split across two chips, Header checks of a half).

A credit violation drops the cell, counts in ``CNT_VIOLATION``, captures the
first violation's input, output and area in ``VIOLATION_CAPTURE`` and sets
``IRQ_STATUS.VIOLATION``.

A unicast cell takes the crosspoint's fresh pointer while it is below
``XP_DEPTH``, starting at ``MC_AREA[i]``, and otherwise the head of the free
list. The order in which returned locations are reused is free. In port
mode a unicast cell joins queue (0, class) and counts in area 0, whatever
sub-port its header carries. It joins queue (sub-port, class) of its crosspoint. A multicast cell
takes one address below ``MC_AREA[i]`` in every crosspoint of its fan-out and
joins the multicast queue of its class in each of them.

Departure path
--------------

Each output decides once per slot among its queues. A queue is eligible when
it is non-empty, its crosspoint is not fenced, the egress area of its
destination has credit, and the buckets of its destination conform (Rate
shaping, below). The destinations are the four sub-ports (sub-port 0
alone in port mode) and multicast. Turns rotate over SP0, MC, SP1, MC, SP2,
MC, SP3, MC (SP0, MC in port mode), and a turn whose destination has nothing
eligible passes to the next destination in that order that has, so an output
idles only when nothing is eligible. The turn pointer advances past the
destination served. After reset the turn pointer is at SP0. One eight-turn
pointer serves both modes, and in port mode its parity selects SP0 or MC, so
a mode change keeps the pointer.

The class of the chosen destination comes from the multi-layer scheduler.
Class c of output o has a minimum m, byte c of ``CLASS_MIN_BW[o]`` (0 to
255, in 1/256 of the decisions of the destination), and it is strict when
bit c of ``CLASS_MODE[o]`` is set and weighted otherwise. A weighted class
also has the weight w = m + 1 (1 to 256), so one byte sets both its minimum
and its share of the rest. A class of a destination is eligible when at
least one of its crosspoints is eligible. Per output, destination and class
the arbiter keeps two values, in saturating signed arithmetic:

===== ================= ===== ================================================
value range             reset meaning
===== ================= ===== ================================================
M     -1,024 to 1,023   0     service owed to the minimum, in 1/256 of a cell
V     -2,048 to 2,304   0     value of the weighted round robin
===== ================= ===== ================================================

A class is behind its minimum when its M is above zero. Among the eligible
classes of the destination the arbiter picks:

1. the lowest numbered class that is behind;
2. otherwise the lowest numbered strict class;
3. otherwise the class with the largest V, the lowest numbered on a tie
   (every eligible class is weighted here).

Each decision changes the values of its destination only. Every eligible
class adds its m to its M, the decided class subtracts 256, and the result
saturates at -1,024 and 1,023. When the pick came from step 3, every eligible
class also adds its w to its V and the decided class subtracts Wc, the sum
of the w of the eligible classes. The V of every eligible class is then
limited to the range -Wc to Wc + w, with w its own weight, which keeps V
within -2,048 to 2,304. After steps 1 and 2 every V stays as it was. Both
updates take the eligible classes and the settings of the phase 0 sample.
M is saturated once, after its additions and subtraction, and V is limited
once, after them. The values of the classes of every other destination are
unchanged.

The limit on V matters when the eligible set or the weights change. For
example, weighted class 0 of w = 1 beside six classes of w = 256 drops to
a V of -1,536 when it is picked. When all of them but class 1 stop being
eligible, the next step-3 pick brings the V of class 0 to -257, and class 0
is picked again at the 258th step-3 pick instead of the 897th. The upper
bound is Wc + w and not Wc because the pick compares V before the class adds
its w, so V sits w above the value that the crosspoint round robin would
hold. A bound of Wc would cut the V of classes that are owed service and
bias the shares (weights 9, 233 and 23 would give the first class about
2.4% more than its part). With a constant eligible set and constant weights
the limit leaves the shares as they were.

While the minimums of an output sum to 256 or less, a class that stays
eligible gets at least m of every 256 decisions of its destination over a
long window (less a few cells after it becomes eligible), whatever the
strict classes offer. With strict class 0 and weighted class 5 of minimum
64 both saturated, for example, the decisions go 0, 5, 0, 0, 0, 5, 0, 0, ...
and class 5 gets one in four. Weighted classes share what steps 1 and 2
leave in proportion to w: two saturated weighted classes of minimums 0 and 2
get one and three of every four such decisions. A minimum of 0 never makes
its class behind. Minimums that sum to more than 256 cannot all be met, and
because behind classes go lowest first, the lower classes keep their
minimums and the higher ones get what is left, with M held at 1,023. The
floor of -1,024 lets a class run at most four cells ahead of its minimum.
With it, the uneven gaps of the weighted round robin do not make a class
behind while its weighted share is well above its minimum, and service
beyond the minimum from steps 2 and 3 delays a later minimum pick of the
class by at most 1,024 / m decisions.

Minimums hold per destination. A class's minimum is m / 256 of the decisions
that go to its destination, and the turn rule sets the destination's share
first. Under a multicast flood, for example, a unicast sub-port gets at
least 1/2 of the output's decisions in port mode and 1/8 in sub-port mode
with all four sub-ports loaded (1/5 with only SP0 and multicast loaded), and
the minimums of its classes apply to that share.

A commit of new class settings applies from the next phase 0 sample, also to
a class that changes between strict and weighted. It changes no V. The M of
every class whose minimum or mode changes is set to 0 if it is above 0, in
every destination of the output, before that sample, so the class is not
behind at the first pick under the new settings. A class set to minimum 0
or made strict therefore never goes first through step 1 on service owed
under its old settings. The M of a class whose settings stay the same is
kept, and so is an M at or below 0. A sub-port mode change keeps every M and
V, as it keeps the turn pointer (in port mode sub-ports 1 to 3 are never
decided, so their values wait unchanged). A reset sets every M and V to
zero.

Every aligned slot has a decision of every enabled output with an eligible
queue, sampled in phase 0 and taken in phase 4. A slot strobe out of phase
stretches a slot after its phase 7 and never takes a decision away.

While ``flush`` of an output is high, its arbiter treats every egress area
of the output as having credit and sets ``discard`` in its decisions (the
output is still enabled during a flush). A discarded decision updates the
turn pointer, M, V and the crosspoint context as any other decision does.

The crosspoint is picked among the eligible crosspoints of the chosen
destination and class by a smooth weighted round robin over ``WRR_WEIGHT``
(1 to 255), with the weights of the phase 0 sample. Each output keeps the
round-robin state in 40 contexts, one per destination and class. Context
k = 8 d + c belongs to destination d (sub-ports 0 to 3 as d = 0 to 3,
multicast as d = 4) and class c. It holds a signed current value for every
row, a valid bit and a fallback pointer, which is a row number. Each context
also has a fixed start row

    r = floor(NUM_INPUTS * (4 c + d) / 32) mod NUM_INPUTS,

which is 8 c + 2 d (mod 64) at full size and 2 c + floor(d / 2) (mod 16)
at the chip-test and layout sizes.

A decision of a context, with E its eligible rows, w the weight of a row
and W the sum of the weights of E, runs as follows:

1. The current value v of each row is the stored one when the context is
   valid and 0 for every row when it is not.
2. Every row of E gets the key v + w.
3. The row with the largest key wins. Among tied rows the first in the order
   r, r + 1, ..., NUM_INPUTS - 1, 0, ..., r - 1 wins.
4. The winner subtracts W from its key. The value of every row of E becomes
   its key limited to the range -W to W, and every other row keeps its current
   value v (so a context that was not valid is written with 0 there).
5. The context is written back with these values and is valid from then on.

The other 39 contexts of the output do not change, so the service of one
class does not move the order in which another class serves its rows. A
stored value never leaves plus or minus ``NUM_INPUTS * 255``.

The start rows matter when many contexts are busy at once. With equal
weights a context serves its rows one per decision in the tie order, so
context SP1, class 2 (r = 18 at full size) serves rows 18 to 63, then 0 to
17, and again from 18. If every context started at row 0, the partial round
that each context has under way at the end of a window would favour the low
rows in all of them. With all 64 rows saturated in the 32 unicast classes of
a sub-port output at equal weights, rows 56 to 63 would get 128 of the first
10,000 decisions and the other rows 160. With the start rows spread as
above, every row gets 156 or 157.

The limit stops a crosspoint from waiting on a value left by old weights or
by a larger eligible set. For example, with row 0 at weight 1 among 63
saturated rows at 255 in one class, row 0 holds about -15,800 after a pick.
When the other rows but row 1 become ineligible, the next decision of that
context brings row 0 to -256 and row 1 to at most 256, and row 0 is picked
again within 386 decisions. After a warm-up, the shares of the saturated
crosspoints of one destination and class over a window follow their
weights. Between classes the class layer sets the shares: with row X
holding only weighted class 5 (m = 64) and row Y only strict class 0, both
saturated and of equal weight, X gets one decision in four and Y three.

An eligible row is never passed over for long while its context keeps the
same eligible set and weights. Take row x of weight w_x in a context with n
eligible rows of weight sum W. Counting from the first decision of the
context under that set and those weights, x can lose at most

    B = ceil(W / w_x) + floor(2 (n - 1) W / w_x)

decisions of the context in a row. A change of the eligible set or of a
weight starts the count again. So do a mode or enable change that makes the
context not valid, because it takes back what x had gained, and a decision
with a context parity error (see below), which counts as the first decision
of the new count. The reason is as follows. The first decision limits every
eligible value to -W to W. While x loses, its value grows by w_x per
decision, so after at most ceil(W / w_x) - 1 more decisions its key is at
least 0. From then on every winner has a key of at least 0, so no limit
raises a value, and a row y that wins its j-th time within the next m
decisions needs (j - 1) W <= W + m w_y. Summed over the n - 1 other rows
this gives m <= 2 (n - 1) + m (W - w_x) / W, that is
m <= 2 (n - 1) W / w_x. For four saturated rows of weight 1 in one class,
B = 4 + 24 = 28 decisions of that class. For a row of weight 1 beside 63
rows of weight 255, B = 16,066 + 2,024,316. The bound is loose, but it
rules out a row being passed over for as long as a traffic pattern lasts,
which one set of values shared by the classes of a destination allowed.

Context parity
~~~~~~~~~~~~~~

Each context is stored as one context word of ``NUM_INPUTS / 4`` fields.
Field g holds the values of rows 4 g to 4 g + 3 in two's complement, b bits
each (b = 15 at full size and 13 at the smaller sizes), followed by one
parity bit that makes the number of ones in the field even. With f = 4 b + 1, row
4 g + j sits at bits g f + j b to g f + j b + b - 1 and the parity bit at
g f + 4 b, so a word has 976 bits at full size and 212 at the smaller
sizes. When a decision reads the word of a valid context and a field fails
its parity, the decision differs from steps 1 to 5 in two points:

* Every current value v is taken as 0, as for a context that is not valid.
* The winner of step 3 is the first eligible row in the order P, P + 1, ...,
  NUM_INPUTS - 1, 0, ..., P - 1, where P is the fallback pointer of the
  context, and P moves to the row after the winner (modulo ``NUM_INPUTS``).

Steps 4 and 5 then run as usual, so the winner pays W and the next decision
goes to another row. ``CNT_CONTEXT_PARITY`` counts one and
``IRQ_STATUS.CONTEXT_PARITY`` is set. The pointer moves on these decisions
only. A stuck bit that fails every read turns the context into a plain round
robin over its eligible rows, so no row can win every decision. A context
that is not valid has no parity to check.

A decision writes its context in phase 5 of its slot. When
``ERR_INJECT[3]`` is armed, the first context write of output
``ERR_INJECT[11:8]`` in a phase 5 after the clock of the ``ERR_INJECT``
write has bit ``ERR_INJECT[23:16]`` of its word flipped, and the injection
is done. A bit number beyond the word flips nothing, and the injection is
done all the same. Bit numbers reach 255, so at full size only fields 0 to 4
(rows 0 to 19) can be hit. An injection that names an output the instance
does not have is never done and stays armed until software clears it.

Contexts and settings
~~~~~~~~~~~~~~~~~~~~~

=========================================== ===========================================
event                                       contexts of the output
=========================================== ===========================================
reset                                       not valid, every pointer at its start row
commit of ``WRR_WEIGHT``                    kept; each context limits its values at its
                                            next decision
commit of class settings                    kept, also for a class that changes between
                                            strict and weighted
sub-port mode change or enable change of    not valid, every pointer at its start row,
the output through ``DRAIN_REQ``            from phase 0 of the slot in which it
                                            applies
the same change aborted                     kept
direct write of ``SUBPORT_MODE`` or         kept (see below)
``PORT_EN``
multicast resize, resync                    kept
flush                                       a discarded decision updates its context
                                            as any other decision
=========================================== ===========================================

A mode or enable change applies in slot A of its drain, or in the slot in
which it starts when it needs no drain, so the decision of that slot already
finds every context of the output not valid. A direct write changes only a
disabled output. Its contexts are already not valid then, because the drain
that disabled it cleared them (or a reset did) and a disabled output makes
no decisions.

Egress credit
~~~~~~~~~~~~~

Each decision sends one cell to the egress area of its destination and so
uses one egress credit. A decision whose dequeue is refused, because the
pointer memory word of its queue has a double error, sends no cell, and the
tracker takes its count back at the end of phase 7 of the slot, ahead of
that clock's egress report. An area has credit while the cells sent minus the
freed total last reported stays below its limit. When an output becomes
enabled, or after reset, its areas have no credit until the egress interface
has reported every area of that output empty; the totals of those reports
become the base. With S the cells sent, R the last reported total and N the
new report's total, a report with ``(N - R) mod 256 > (S - R) mod 256`` frees
more than was sent and is an egress overflow: sent and reported totals
restart at N, so the area is back at its full limit, ``CNT_EGRESS_OVERFLOW`` counts and ``IRQ_STATUS.EGRESS_OVERFLOW``
is set. A field that is not ignored (Egress credit field) but has a bad
check or an invalid area is dropped and counted in ``CNT_ECF_ERROR`` with
``IRQ_STATUS.ECF_ERROR``.

Rate shaping
~~~~~~~~~~~~

Shaping holds an output, or one sub-port of it, to the line rate of the
egress line card, so that a backlog forms in the crosspoints, where the
class scheduler orders it, and not in the egress buffer behind it. Each
output has five token buckets: bucket 0, the port bucket, which every cell
of the output is charged to (unicast and multicast), and buckets 1 to 4, the
sub-port buckets, which the unicast cells of sub-ports 0 to 3 are charged to
in sub-port mode. In port mode only the port bucket applies.

Bucket b of output o has the settings of ``SHAPE[o][b]``: an enable, a rate R
and a depth D. The rate counts in 1/65,536 cell per slot and holds 1 to
65,536, so the top rate is exactly one cell per slot. A rate of 0 counts as
1, so an enabled bucket never stops for good. The depth counts in cells and
holds 1 to 255, and a depth of 0 counts as 1. Below, R and D are these
effective values. The token count T is unsigned with 9 integer and 16
fraction bits (T = 65,536 is one cell), because it reaches D plus one slot's
refill, 256 cells at most. Each bucket also has a flag that tells whether it
was enabled at its last update. A bucket whose flag is clear counts as
holding exactly D cells, so an enable fills the bucket to its depth, and a
disabled bucket is held full. We write T' for the count that a bucket holds
in this sense (T when the flag is set, D times 65,536 otherwise).

A bucket conforms when it is disabled or T' is at least 65,536 (one whole
token). Conformance joins the mask of the decision at its phase 0 sample. A
unicast destination is open when its egress area has credit, the port bucket
conforms and, in sub-port mode, its sub-port bucket conforms. Multicast is
open when its area has credit and the port bucket conforms. During a flush
the buckets are ignored, as egress credit is. The turn rule then passes a
destination that is not open over exactly as it passes one without credit,
so the output idles only when nothing it holds may leave. The turn pointer
moves only when a cell is picked, so a bucket that opens every other slot
does not lock onto one parity of the SP, MC turns.

Every bucket of every output is updated once per aligned slot, at the end of
phase 4, when the arbiter takes the decision into its state:

* an enabled bucket becomes T = min(T' - 65,536 c, 65,536 D) + R, and its
  flag is set;
* a disabled bucket has its flag cleared (it stays full).

Here c is 1 when the decision of the slot is a cell charged to the bucket and
0 otherwise: for the port bucket, any decision without ``discard``; for
sub-port bucket s, a unicast decision of sub-port s without ``discard`` while
the output is in sub-port mode. A flushed (discarded) decision is charged to
no bucket, and a slot with no decision charges nothing but still refills. The clamp to the
depth comes before the refill, so a bucket of depth 1 keeps the fraction
that carries it to its next cell, and a backlogged destination gets its rate
at every depth. A cell is picked only from conforming buckets, so T never
goes below 0, and T never exceeds 65,536 (D + 1). The update uses the
settings of the slot in which it is made, and its result is in place
before the next phase 0 sample.

For example, a backlogged destination at depth 1 and R = 49,152 (three
quarters of a cell per slot) is picked in three slots of every four, and at
R = 65,535 it is picked in 65,535 slots of every 65,536. With R = 32,768 on
the port bucket of an output in sub-port mode, and all four sub-ports and
multicast backlogged, the output makes a decision every other slot once the
first D cells have left, and the
turns still run SP0, MC, SP1, MC, SP2, MC, SP3, MC over those decisions, so
each sub-port gets 1/16 and multicast 1/4 of the slots.

A destination that is backlogged and limited by its buckets alone gets
exactly the departures that this arithmetic allows. Over any T consecutive
slots in which a bucket stays enabled with rate R, the cells charged to it
are at most (T'_0 + T R) / 65,536, where T'_0 is its count at the first
sample of the window. The class scheduler's minimums are shares of the
decisions of their destination, so shaping scales them with the rest.

Settings. ``SHAPE`` is a shadowed register, so a commit applies the enable,
rate and depth of every bucket from the next phase 0 sample, together with
the other shadowed settings. A rate or depth change keeps T, which the
clamp of the next update brings within the new depth. A bucket enabled by a
commit counts as full (its flag is still clear), and one disabled by a
commit conforms from that sample on. A sub-port mode change, an enable
change of the port, a resize and a resync keep every bucket. Reset
disables every bucket and clears its flag, so a block whose buckets are all
disabled makes exactly the decisions that it made without shaping.

Counter. ``CNT_SHAPED[o]`` counts the slots in which output o, enabled and
not flushing, decided nothing at its phase 0 sample while at least one of
its destinations held an eligible queue by every rule but the buckets (a
non-empty queue of a crosspoint that is not fenced, of a destination that
exists in the output's mode, with egress credit). These are the slots held
back by the buckets alone.

Drain time of a shaped output. Every drain but a flush keeps the buckets in
force, as it keeps egress credit, so cells of a covered queue leave at the
rate of their buckets, and the empty check of a mode change, a resize or a
disable waits for them. A disable's flush ignores the buckets of its own
output only. Cells of its row in other columns leave under the buckets of
those outputs. When N more decisions charged to a bucket of rate R must be
made before the covered queues are empty, and that bucket is their only
limit, the check passes by slot S1 + ceil(65,536 N / R) + 1 at the latest,
whatever the bucket held at S1. N counts the covered cells behind that bucket
and every other cell that the turn order, the class scheduler and the
crosspoint round robin serve ahead of them. For example, ten cells of row 9
queued at output 5, with no other traffic at that output and its port
bucket at R = 4,096 (one cell in 16 slots), empty within 161 slots of S1,
and at rate 0 (counted as 1) within 655,361 slots. Software sets
``DRAIN_TIMEOUT`` above this time, and a drain that passes its time-out
aborts as before and keeps the old setting.

Congestion marking
~~~~~~~~~~~~~~~~~~

Credits keep the fabric lossless, so a congested output shows as backlog in
its crosspoints and in the ingress VOQs behind them. We set the mark of a
departing cell's egress header when its output and class are congested, and
the egress line card turns it into an ECN mark or a notification to the
source. The mark changes no decision, credit or order.

Each output o has one shadowed register ``MARK[o]`` with a class mask and
three thresholds, each 8 bits wide and off at 0:

========== ============================ ====================================
field      name                         useful range
========== ============================ ====================================
class mask classes that can be marked   bit c for class c
C          contention threshold         1 to ``NUM_INPUTS``
K_u        unicast backlog threshold    1 to ``XP_DEPTH``
K_m        multicast backlog threshold  1 to ``MC_AREA_MAX``
========== ============================ ====================================

A threshold is stored as written. One above its useful range is allowed and
never marks, because its measure cannot reach it.

Measures. Take the decision of output o in slot u, which sends a cell of
class c and destination d (a sub-port, or multicast) from row i. Its three
measures are taken at the sample point of the decision, which is the state
after every arrival of slots before u and after every departure, flush
discard and reinit of slots before u, and before any arrival of slot u. This
is the state that the phase 0 sample of the queue flags sees.

* The contention N is the number of rows j whose crosspoint (j, o) is not
  fenced and whose queue of destination d and class c holds a cell. Row i
  counts, so N is at least 1. For multicast the queue is the multicast queue
  of class c of row j as output o reads it.
* The unicast backlog A of a unicast cell is the occupancy of its area in
  crosspoint (i, o): the unicast cells of every class queued there for its
  sub-port in sub-port mode, or for the output in port mode. The cell
  itself counts.
* The multicast backlog B of a multicast copy is the number of addresses of
  row i whose fan-out bit for output o is set, which is the number of copies
  that row i holds for output o. The copy itself counts.
* The cell is last when it is the only cell of its queue (for multicast, of
  output o's chain of the class).

Split build: the multicast backlog of a copy queued by the follower of its
row is the follower's own count of that row's copies for output o (Split
across two chips, Multicast across the halves).

With the settings of ``MARK[o]`` that are live at the phase 0 sample of slot
u, the cell is marked when bit c of the class mask is set and at least one of
these holds:

* contention: C is not 0 and N is at least C;
* unicast backlog: the cell is unicast, it is not last, K_u is not 0 and A is
  at least K_u;
* multicast backlog: the cell is multicast, it is not last, K_m is not 0 and
  B is at least K_m.

The mark leaves in bit 32 of the cell's egress header in slot u + 1, and
``CNT_MARKED[o]`` counts every header sent with cell valid and the mark set.
A decision with ``discard`` (a flush), a dequeue refused by a double error,
cells lost in a reinit and idle headers are never marked. With every
``MARK`` register at its reset value of 0 nothing is marked, and every
egress header is bit for bit the header of a block without marking, with
the drained bit of plane switch-over in the idle headers.

Because every measure is taken before the arrivals of the decision slot and
counts the departing cell, an output that serves one backlog-free flow at
full rate measures exactly 1 on every condition. A permutation at full load,
with any limit and round trip, therefore measures N = 1, and its cells are
last, so thresholds of 2 or more never mark it. A threshold of 1 marks every
cell of the masked classes for contention, and every cell that is not last
for backlog.

Which condition to use. A flow that is backlogged at its ingress VOQ, with
credit limit L, round trip R and a share r of its output, keeps about
r (R - 1) of its credits in flight and holds about L - r (R - 1) cells in
its crosspoint. So the backlog condition can mark a domain only when
L >= r (R - 1) + K, with K its threshold, and a flow from a distant input
whose limit is near r R holds only the departing cell while its VOQ grows.
For example, two inputs that each send at full rate to sub-port 0 of one
output in sub-port mode, with limit 32, one at round trip 2 and one at 64,
each get r = 1/2. The near crosspoint holds about 32 - 0.5, so 31 or 32
cells, and the far one about 32 - 31.5, so 0 or 1. A backlog threshold of 2
to 31 marks every near cell and no far one, while the contention count sees
both crosspoints whenever both hold a cell and marks the two flows alike
with C = 2. Contention does not depend on round trips or limits, and it is
counted per class, so light flows of one class are not marked for the load
of another. The backlog condition catches a single input that overruns a
slow or shaped output, which contention cannot see, and it is the only
condition that can mark a lone flow. The last-cell rule keeps a light flow of
one class from being marked for the backlog that another class of the same
area builds.

We advise small thresholds a little above the baseline of 1, for example
C = 2 and K_u = K_m = 4. A backlog measure never exceeds its domain's credit
limit while the interface obeys its credits, so a backlog threshold above
the limit never marks. Thresholds are absolute. After a sub-port mode change
or a multicast resize that shrinks an area, software rewrites the thresholds
if they no longer fit, because the block does not scale them.

Settings. ``MARK`` is committed with the other shadowed settings, so a
commit applies the class mask and the three thresholds from the next phase 0
sample. The header of a decision of slot u carries the mark that the settings
of slot u gave, although it leaves in slot u + 1. A sub-port mode change, a
resize, an enable change and a resync keep ``MARK``. Reset clears every
``MARK`` register and every ``CNT_MARKED`` counter.

Plane switch-over
-----------------

The fabric can have two planes, X and Y. Each plane is a chip of four
instances with its own data slices, and every fabric interface connects to
both. One plane carries the traffic and the other stands by with the same
configuration. A planned switch-over moves the traffic from one plane to the
other without losing, duplicating or reordering a cell. Each ingress
interface stops sending cells to the old plane and sends its later cells to
the new one, so the cells of one input never sit in both planes out of
order. Each egress interface keeps its buffer areas per plane and reads the
old plane's buffer until the old plane has nothing more for its output. The
instance tells it when that is, in band and behind the last cell, with the
drained bit of an idle egress header. The feature has no enable, so the
rules below hold from reset.

Plane marker
~~~~~~~~~~~~

An ingress interface sends a plane marker on the header channel of a plane
that it does not use, in every slot. A marker is a header with valid high, a
good CRC, type unicast and no bitmap bit set. Its group, class and sub-port
fields are ignored, and with all of them zero it is 0x0000002B. A marker
uses no credit, allocates nothing and is counted nowhere. It is checked
before the input's enable and the group (Arrival path, check 2), so the four
instances agree on it and an input's left bit is current when the input is
enabled. A marker with a CRC error is not a marker. It is checked as any
other header, so it counts and starts a resync as a CRC error, or counts in
``CNT_DISABLED_INPUT`` when its input is disabled.

Left bits
~~~~~~~~~

Every instance keeps a left bit per input, which says that the input's
latest header slot brought a marker. In a slot whose headers the instance
takes (aligned, with ``STATUS.INIT_DONE`` set), the bit of input i

* is set by a marker;
* is cleared by an idle slot (valid low) and by a header with a good CRC
  that is not a marker, unicast or multicast, whatever group it names and
  whatever its later checks decide;
* holds on a header with a CRC error.

Every bit holds in slots whose headers the instance ignores. The bits of the
headers sampled in slot t change at the end of phase 6 of slot t, so
``PLANE_LEFT_LO`` and ``PLANE_LEFT_HI`` show them from the phase 7 clock.
After reset every bit is clear.

Because a marker comes in every slot, a marker lost to a CRC error is
followed by another one slot later, and a plane on standby sees every input
as left from its first aligned slots. An interface with nothing to send on
the plane it uses sends idle slots there, so its bit is clear. An input that
stayed idle through one switch-over therefore holds back the drained bit of
the next one until its markers come.

Drained bits
~~~~~~~~~~~~

Local output o is drained in an aligned slot t when both of these hold:

* every input whose enable is set, as the arrival checks of slot t apply it,
  has its left bit set after the headers of slot t;
* column o holds no cell at the arbiter's sample in phase 0 of slot t. For
  every row i, crosspoint (i, o) is fenced or none of its unicast and
  multicast queues is non-empty.

A fenced crosspoint counts as empty, as in the drain's empty check, because
its cells are never served and only a drain that reinitializes it removes
them. Egress credit, the shaping buckets, the output's enable and a flush do
not enter, so an output held by its shaper or out of egress credit is not
drained while its cells wait. A cell accepted from a header of slot s joins
its queue at the end of slot s, so the column holds it from the sample of
slot s + 1 until the decision that takes it. With the column empty at the
sample, the output decides nothing in slot t, neither a cell nor a flush
discard.

Split build: a follower queues a copy one slot after its header, so the
column would look empty at the sample of the slot in which the last copy
is still on the link. An output of the split build is therefore drained in
slot t only if, in addition, the follower queues no copy for it at phase 7
of slot t. For example, a multicast of slot t from the last input to leave
reaches the follower's output o at phase 7 of slot t + 1, and that input's
marker of slot t + 1 would otherwise let o show drained in the idle header
of slot t + 2, ahead of the copy.

The drained bit of each local output is evaluated at the end of phase 7 of
every aligned slot. It holds through waiting clocks and while the instance
is unaligned, and it is set after reset, because no input is enabled and
every column is empty. ``PLANE_DRAINED`` shows it from the clock after the
end of phase 7. The egress header of output o in slot t + 1 is an idle
header whenever o is drained in slot t, and its bit 31 then carries the
drained bit. The CRC covers the bit as sent (Egress header). For example,
the idle header with the update (revoke 0, domain 0x015, total 0x2A) is
0x0_82A5_4068 with the drained bit and 0x0_02A5_4063 without it. The drained
idle header of an output follows the old plane's last cell header for that
output, and it still carries its credit update.

``IRQ_STATUS.PLANE_DRAINED`` is set in the clock after every drained bit of
the instance becomes set, that is when their AND rises from 0 to 1 at the
end of a phase 7. Reset sets nothing, because the bits start set. The chip's
interrupt is the OR of its four instances, so software that waits for a
whole plane reads ``PLANE_DRAINED`` of all four.

When traffic starts on a plane that showed drained, the first cell header of
an input clears its left bit, and every output of every instance stops
showing drained in that slot, so the idle headers of the next slot carry the
bit clear.

What the interfaces must do
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules above keep the cells in order only when the fabric interfaces
keep these:

1. An ingress interface sends a marker in every slot on the plane it does
   not use, and idle slots on the plane it uses when it has no cell.
2. It switches at a slot of its own choosing: its next cell goes to the new
   plane and from that slot on it sends markers to the old one. Cells
   already sent stay in the old plane and leave from there. Credits are per
   plane, each plane's from its own egress headers.
3. An egress interface keeps its buffer areas and egress credit fields per
   plane. It reads the old plane's buffer for its output until the first
   idle header from the old plane with the drained bit set, and then the
   new plane's.
4. An interface returns to a plane only after the previous switch-over from
   it has completed, that is after every output of that plane showed
   drained. Otherwise its new cells in that plane could be read before its
   cells in the other one.
5. An input whose ingress interface has stopped answering on the old plane
   sends idle slots there and holds back the drained bit. Software disables
   it on the old plane with a ``DRAIN_REQ`` enable change, because a
   disabled input does not hold the bit back. That disable completes as any
   disable does, once the row's queues in that plane are empty, which they
   become as the plane drains, or it aborts at ``DRAIN_TIMEOUT`` with the
   input still enabled.

A plane that fails without warning loses the cells inside it, and recovering
from that is the interfaces' part. A reset of one plane is such a loss for
the cells it held. After the reset the plane shows drained on every output,
because none of its inputs is enabled.

Split across two chips
----------------------

The split build puts half of every instance on each of two identical chips,
as the split master chip of the reference paper on the 4-Tb/s CICQ switch
does (section 5.4). Half h of group g owns group outputs ``h *
NUM_OUTPUTS`` to ``h * NUM_OUTPUTS + NUM_OUTPUTS - 1`` and sees all
``NUM_INPUTS`` rows. A split chip holds the four halves with the same h,
one per group, and learns h from a strap. Both chips receive every header
channel and egress credit field. Each chip drives the store commands of its
own allocations and the retrieve commands and egress headers of its own
outputs. The two chips share the clock and the slot strobe, and each has its
own reset. The rest of this document holds for each half as for an
instance, except where a paragraph is marked as applying to the split build.
Nothing in this section applies to the unsplit build.

Most state lives with one output and never crosses: arbitration, shaping,
sharing with its recall, plane switch-over, egress credit and the egress
header. Three things cross between the halves of a group, over the split
link between the chips: multicast, credits and the drains that cover both
halves.

Sizes and numbering
~~~~~~~~~~~~~~~~~~~

The define ``RDG_SPLIT`` selects the split build. It combines with
``RDG_SIZE_CHIPTEST`` and ``RDG_SIZE_LAYOUT`` as in the unsplit build.

============== ========= =========== ========== ========================================
name           full size chip test   layout     meaning
============== ========= =========== ========== ========================================
NUM_INPUTS     64        16          16         input rows seen by a half
NUM_OUTPUTS    8         2           8          outputs owned by a half
GROUP_OUTPUTS  16        4           16         outputs of a group, bitmap bits in use
OWNED_ROWS     32        8           8          rows whose multicast pool a half owns
XP_DEPTH       128       32          32         cell locations per crosspoint
MC_AREA_MAX    64        16          16         largest multicast area
NUM_PORTS      64        16          64         NUM_GROUPS * GROUP_OUTPUTS
BANK_ROWS      2         2           2          input rows per queue bank
NUM_DOMAINS    260       68          260        flow-control domains per input
============== ========= =========== ========== ========================================

``NUM_GROUPS``, ``NUM_CLASSES``, ``NUM_SUBPORTS`` and ``SLOT_CYCLES`` keep
their values. In the unsplit build ``GROUP_OUTPUTS`` equals ``NUM_OUTPUTS``
and ``OWNED_ROWS`` equals ``NUM_INPUTS``, so the formulas below hold there
too. A bank serves two rows of one column, so a half has as many banks as
an unsplit instance, each with half the words. The reason is the follower's
arrivals (Multicast across the halves, below).

Local output o of half h in group g is group output ``k = h * NUM_OUTPUTS
+ o``, which is bit 13 + k of a cell header's bitmap, and global port ``g *
GROUP_OUTPUTS + k``. The local inputs of a half are the inputs with the
port numbers of its local outputs, so its coalescer serves ``NUM_OUTPUTS``
inputs. Row i is owned by half ``floor(i / OWNED_ROWS)``: half 0 owns rows
0 to 31 and half 1 rows 32 to 63 (0 to 7 and 8 to 15 at the chip-test
size). We call the half that owns a row its owner and the other half its
follower.

For example, at full size port 27 is group 1, group output 11, which is
local output 3 of half 1. Input 27 is a local input of that half, and row
27 is owned by half 0 of every group.

Header checks of a half
~~~~~~~~~~~~~~~~~~~~~~~

Each half checks every header itself, with the order of the Arrival path
and these differences:

* Check 6 counts a header as malformed when a bitmap bit at or above
  ``GROUP_OUTPUTS`` is set, or a unicast has two or more bitmap bits set.
* After check 6, a unicast whose output belongs to the other half, and a
  multicast of a row that the other half owns, are ignored and not counted,
  as a header for another group is. The follower of a row therefore never
  uses its own copy of that row's multicast headers, and a CRC error or a
  different enable on its side cannot make the halves disagree.
* Check 7 filters a multicast fan-out against all ``GROUP_OUTPUTS``
  outputs. For an output of the other half it takes this half's own
  ``PORT_EN``, its own flush state of a joint disable (Joint requests) and
  the link: while the link is down every output of the other half counts
  as disabled.
* The fence check of check 9 removes only the half's own fenced
  crosspoints. The follower handles its own when the multicast record comes.

CRC errors, disabled inputs and malformed headers count in every half of
both chips, and plane markers set the left bits of every half.

Multicast across the halves
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A multicast cell is written at one address in every crosspoint of its
fan-out in both halves, and that address is released only when its last
copy leaves. Each row's pool therefore has one owner, which keeps the pool
and the fan-out bits of its ``OWNED_ROWS`` rows over all ``GROUP_OUTPUTS``
outputs.

The owner alone decides a multicast arrival of its row: the checks, the
filter over all 16 outputs, the allocation, the credit violation, the
immediate release and the store command, whose fan-out covers all 16
outputs. When the filtered fan-out holds outputs of the follower, the owner
sends a multicast record with the address, the class and the follower's
fan-out bits.

The follower queues exactly the copies that the record names, one slot
after the owner. For a header of slot t the owner allocates and queues its
own copies at phase 7 of slot t, and the follower queues its copies at
phase 7 of slot t + 1, in the multicast queue of the record's class in each
named crosspoint. The records of a row come in the order of the owner's
arrivals, so the follower's copies keep the order of their row and class. A copy of the follower departs in slot t + 2 at the
earliest, and its retrieve command comes in slot t + 3, which is the
latency target exactly. A follower row can take the unicast arrival of its
own header of slot t + 1 and the copies of the record of slot t in one
slot, so a bank of two rows sees at most four arrivals and one departure.
The owner counts the cell in ``CNT_ARRIVALS``, and the follower's copies are
not arrivals. Each half counts its own departures.

The follower drops a copy, instead of queueing it, when its output is
disabled or flushing, when its crosspoint is fenced, and when its
crosspoint is reinitialized in the slot of the queueing. Each copy dropped
at a fenced or reinitialized crosspoint counts in ``CNT_FENCE_DROP``, and a
record that loses copies of disabled or flushing outputs counts once in
``CNT_DISABLED_OUTPUT``. The follower answers each record with drops at once
with a drop record, the copy record of copies that never queued, which
names the address and the dropped outputs, in the slot after the queueing.

Every copy of a followed row that leaves a queue of the follower is
reported to the owner with a copy record (row, address), on the lane of its
output: a departure, a flush discard and a dequeue refused by a double error
alike. A reinit of the follower that removes copies of a followed row is
reported with one reinit record for that row, which names the outputs whose
crosspoints of the row lost copies in the slot. A reinit that removes no
copy of the row sends none. A copy record, a drop record and a
reinit record are all sent in the slot after the event at the latest (the
split link, below).

The owner takes the records that it receives in slot s at the end of phase
5 of slot s + 1, with its own departures of that slot:

* a copy record clears the one fan-out bit of its output at its address;
* a drop record clears the named bits at its address;
* a reinit record clears the named outputs' bits from every live address of
  its row, except the addresses of the row that the owner allocated in
  slots s - 1 and s.

The exception is the window between the follower's reinit and the owner's
handling of its record. The follower reinitialized in slot s - 1, so the
copies of an address allocated in slot s - 1 or s were queued after the
reinit, in the clean crosspoint, or dropped and answered with a drop record.
Those copies come back through their own records. An address allocated in
slot s - 2 had its copy queued in slot s - 1 itself, which the reinit
refused, so its drop record and the reinit record clear the same bit in the
same slot. A bit that several records clear in one slot is cleared once.
The window holds at most two addresses of a row, because a row allocates at
most one address per slot.

An address whose last bits are cleared in slot s + 1 by departures and copy
records alone is released as by departures, with a copy record counting as
a departure of its group output: the same lane rule and the same cases of
deferral apply (Departures and records), its record goes on the exchange in
slot s + 1 unless it is deferred, and the address is free for allocation
from slot s + 2. An address one of whose last bits is cleared by a drop or
reinit record is released as by a reinit. It is free for allocation from
slot s + 2, the occupancy lookup counts it until its record goes out, and
that record goes out from slot s + 3 on like the release records of a
reinit (Drain and resync, Steps). For the lane rule of deferred and reinit
releases, the lane of a follower output is free in every slot in which the
owner applies no copy record of that output.

A copy that the follower queues holds back the drained bit of its output
from the slot of its queueing (Plane switch-over, Drained bits).

Multicast backlog. The multicast backlog B of a follower's copy
(Congestion marking) is the number of copies of its row that the follower
holds for its output, counted from the queueing to the departure, flush
discard, reinit or link-down discard. The follower keeps these counts for
its followed rows, and the owner keeps the fan-out counts of its own rows
and outputs as the unsplit build does. Both are sampled at the decision's
sample point, so a copy that the follower queues in slot t + 1 counts for
the decisions from slot t + 2 on.

The exchange among eight halves
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The exchange grows from four instances to eight halves. Every half sends one
bus and receives the seven others: three from its own chip and four from the
other chip, its own partner among them. Every domain still has a single
source. A unicast domain (i, p, s) is fed by the half of output p, and the
multicast domain (i, g) by the owner of row i in group g, so all records of
a slot are still absorbed at once.

The bus of a half has this layout (``rdg_pkg::xch_bus_t``, the data bits of
each record followed by its check bits, in this order):

============ ======== ================================= ===============================
record       lanes    content                           meaning
============ ======== ================================= ===============================
uc[o]        8        valid, loan, row, sub-port        a unicast departure of local
                                                        output o of the sender
mc[k]        16       valid, row                        a release of a row that the
                                                        sender owns, on the lane of
                                                        group output k
immediate    2 × 16   one bit per owned row r of the    an immediate, deferred or
                      sender (row ``h * OWNED_ROWS +    reinit release of the row, as
                      r``)                              in the unsplit build
ctrl         1        kind, scope, mc, row, local       revoke or grant of the
                      output of the sender, sub-port,   sender's domains of one input
                      amount                            row
============ ======== ================================= ===============================

The lane counts are those of the full size: ``NUM_OUTPUTS`` unicast lanes,
``GROUP_OUTPUTS`` multicast lanes and ``OWNED_ROWS`` immediate bits in
chunks of up to 16. At full size the bus has 386 bits (code words of 15
bits per uc, 12 per mc, 22 per immediate chunk and 30 for ctrl), and at the
chip-test size 105. The control record's scope input means every
domain of the row that the sender feeds: the unicast domains of its local
outputs and, when it owns the row, the multicast domain of its group. The
16 multicast lanes cover the at most 8 last copies of the owner's own
outputs and 8 applied copy records of a slot. An immediate release has its
row's own bit, and releases beyond the free lanes of a slot wait as deferred
releases do.

The buses of the same chip arrive as before: a half drives ``xch_o`` during
phase 5, the chip top registers it once, and the other halves of the chip
sample it in phase 6 (``xch_i[0..2]``, input j of group k from group (k + 1
+ j) mod 4). The buses of the other chip are registered at the sending
chip's link output and at the receiving chip's link input. They are on the
pins during phase 6 and reach the halves during phase 7
(``xch_far_i[0..3]``, input j from group j), one clock after the buses of
the same chip. Their records count as records of the slot in which they
were sent, so the update picked at phase 0 of the next slot includes them.

Core share. The proof is the phase table of a unicast cell whose header
comes in slot t on a crosspoint of output o, with the coalescer of its input
in the same half, in another half of the same chip, or in a half of the
other chip:

===================================== ============= ============= =============
step                                  same half     same chip     other chip
===================================== ============= ============= =============
allocation, queueing                  t, 7          t, 7          t, 7
decision, record encoded              t + 1, 4      t + 1, 4      t + 1, 4
bus driven by the sender              t + 1, 5      t + 1, 5      t + 1, 5
bus at the receiving half             t + 1, 6      t + 1, 6      t + 1, 7
record taken by the coalescer         t + 1         t + 1         t + 1
update picked                         t + 2, 0      t + 2, 0      t + 2, 0
egress header with the credit         t + 2, 3      t + 2, 3      t + 2, 3
===================================== ============= ============= =============

The header of input i's port leaves from the half that owns port i, which
is the half of input i's coalescer. Every unicast path therefore keeps the
two-slot share, local or across the link. A multicast whose copies all sit
in the owner keeps it too.

A multicast domain whose copies reach the follower has a core share of four
slots: header in slot t, follower departure in slot t + 2, the copy record
taken by the owner and the release on the exchange in slot t + 3, and the
credit in the egress header of slot t + 4. In the split build the round trip
of a multicast domain is therefore at least 4, and a credit limit equal to
the round trip keeps a multicast flow to follower outputs at full rate only
from a round trip of 4.

Joint requests
~~~~~~~~~~~~~~

A resize of row p, and an enable change or a resync of port p, change state
in both halves of a group. Both halves must apply such a request in the same
slot, or a grown multicast area could meet unicast cells still queued at the
same addresses in the other half. These requests are joint. Software writes
each of them to both chips. A mode change of output port p stays local to
the half that owns p, and the other half completes it at once with no
revoke. A hardware resync after a CRC error stays local to each half that
saw the error, and only the owner of the row resyncs its multicast domain.
A recall is local.

Half 0 decides every joint request, so the halves never decide apart. When a
joint request comes to the head of half 1 and its sequencer would start it,
half 1 proposes it: it sends the request word (operation, port, value) with
proposed set in every slot until a decision on it takes effect. When a joint
request comes to the head of half 0, half 0 waits for half 1's proposal.
Both sequencers show ``DRAIN_STATUS`` busy while they wait. Half 0 decides in slot d from
its own state at phase 0 of slot d and half 1's request word of slot d - 1.
Every decision takes effect at phase 0 of slot d + 2. It is sent in slot d
with countdown 2 and in slot d + 1 with countdown 1, so it is repeated in
every slot from its making to its effect, 2L ahead (L = 1, the link latency
of the design in slots). Half 1 acts on the first good copy, and every copy
names the same slot.

========== =================================================================
decision   made in slot d when, and its effect
========== =================================================================
start      Half 0 has a joint request at its head, and half 1's proposal
           names the same operation, port and value. Both start it in slot
           S0 = d + 2. The decision carries half 0's ``DRAIN_TIME`` and
           ``DRAIN_TIMEOUT``.
mismatch   Half 0 has a joint request at its head, and the proposal differs.
           Both drop their head request in slot d + 2.
withdraw   Half 1's proposal has been in the request words of
           ``DRAIN_TIMEOUT`` slots (half 0's value) with no start or
           mismatch. Half 1 drops it in slot d + 2.
apply      The joint check below passes in slot d = E, the first such slot
           from S1 to S1 + ``DRAIN_TIMEOUT``. Both apply in slot A = E + 2.
abort      The joint check has not passed in slots S1 to S1 +
           ``DRAIN_TIMEOUT``. The decision is made in slot d = S1 +
           ``DRAIN_TIMEOUT``, and both abort in slot X = S1 +
           ``DRAIN_TIMEOUT`` + 2.
link up    The link-up conditions hold (Link down and link up). The link
           comes up in slot U = d + 2.
========== =================================================================

When half 0's own joint request has waited ``DRAIN_TIMEOUT`` slots with no
proposal from half 1, half 0 drops it alone, because half 1 holds nothing
to drop. While the link is up half 1 never drops a proposal on its own, only
on a withdraw or mismatch decision, so a start decision never meets a
request that half 1 has dropped, and each half's wait for its partner ends
by half 0's ``DRAIN_TIMEOUT``. A mismatch, a withdraw and a dropped wait count in
``CNT_JOINT_ABORT`` on each half that drops a request and set
``IRQ_STATUS.JOINT_ABORT`` there. The request is not run, and the next one
is taken as usual.

A started joint request runs the steps of Drain and resync on both halves,
with these slots. Both start in S0 and send their revokes as the steps say.
Both use S1 = S0 + D, with D the ``DRAIN_TIME`` that the start decision
carries (0 acts as 1), and half 1 uses neither its own ``DRAIN_TIME`` nor
its own ``DRAIN_TIMEOUT`` for the request. Each half runs its own empty
check of the crosspoints it holds at phase 0 of every slot from S1. Until
the apply or abort, half 1 sends a request word with proposed clear and the
ready bit set in every slot whose check passes. The joint check of slot E
passes when half 0's own check passes in slot E and half 1's request word of
slot E - 1 carries the ready bit. The apply wins when the joint check
passes in the slot of the time-out. A half 1 that holds no apply or abort
decision at phase 0 of slot S1 + ``DRAIN_TIMEOUT`` + 2 takes the link down.

A disable flushes its output from S1 in the half that owns it, and both
halves clear that output from the multicast fan-outs of their own rows from
header slot S1. An enable applies in S0 and a resync in S1 on both halves,
so they need no further decision. Both halves apply in slot A as step 4
says, or abort in slot X as a time-out does, and each half grants its own
domains from the next slot as the steps say.

For example, take a joint disable of port 2 at the chip-test size, whose
output is local output 0 of half 1, with ``DRAIN_TIME`` 2. Half 1 proposes it
in slot 10, half 0 has it at its head in slot 11 and decides the start there,
so both start in S0 = 13 and flush and check from S1 = 15. Row 2 and column
2 of half 1 are empty at S1, so half 1 sends the ready bit in slot 15. On half 0 row 2
still holds a cell at the check of slot 15 and is empty at that of slot 16,
so half 0 decides the apply in slot 16 and both apply in A = 18.

The owner's grant set of row p waits for the follower's reinit records. In
a joint request that reinitializes crosspoints of row p in the follower,
the set is held as after a fenced crosspoint: it is handed over at phase 0
of the first slot from A + 3 that follows a slot at whose end no record of
row p is pending.

Drain time. A cell sent under old credits can still be on its way to the
follower one slot after it reached the owner, so in the split build
``DRAIN_TIME`` must be at least ``W + max(R - 3, 0) + L`` with L = 1, one
slot more than the unsplit rule (Revoke and grant). W is unchanged, because
both halves' revokes of input p go to the one coalescer of input p (n = 65).
At a round trip of 64 the drain time must be at least 583 slots.

While the link is down each half runs its joint requests alone, as an
unsplit instance does, with its own registers. A request that is running
when the link goes down goes on alone from its current step. A decision
that a half already holds (half 0 made it, half 1 received a good copy) is
carried out in its slot. Otherwise a half whose empty check passes applies
two slots after the first slot from the link loss in which it passes, and
aborts at S1 plus its own ``DRAIN_TIMEOUT``. The two halves can then end
with different settings, and the link check keeps the link down until
software makes them agree.

The split link
~~~~~~~~~~~~~~

The split link joins the two chips of a pair in both directions. Each chip
drives ``link_o`` and samples ``link_i``, ``LINK_BEAT_W`` bits wide. A beat
is driven from a register in the chip top during one phase and captured by
the partner chip's input register at the end of the same phase, so it
crosses in one clock. The integrator's serializer sits outside the block,
between the link ports of the two chips. It must hold that timing and hold
through waiting clocks as the data slices do. The design assumes it, so a
record of the link always takes effect in the partner half in the slot it
was sent or the next (L = 1). A slower link is not supported, because the
follower's retrieve slot, the multicast share and the unicast share above
depend on it.

==== ============================================================== ========== =========
beat content (each of the four halves of the chip, in group order)  full size  chip test
==== ============================================================== ========== =========
1    multicast records of owned rows 0 to OWNED_ROWS / 2 - 1        1,536      240
2    multicast records of owned rows OWNED_ROWS / 2 to              1,536      240
     OWNED_ROWS - 1
3    drop records of followed rows 0 to OWNED_ROWS / 2 - 1          1,344      192
4    drop records of followed rows OWNED_ROWS / 2 to OWNED_ROWS - 1 1,344      192
5    reinit records, drain word, alive word                         2,204      628
6    exchange bus and copy records                                  2,152      532
==== ============================================================== ========== =========

Beats 0 and 7 carry nothing and are driven low. ``LINK_BEAT_W`` is the
widest beat, 2,204 bits at full size and 628 at the chip-test size, and
every beat is zero-padded to it. A slot carries 10,116 bits each way at
full size (about 674 Gb/s), and 2,024 at the chip-test size. Followed row r
of a half is the partner's owned row r. A half hands its records to the chip
top one phase before their beat and takes the partner's one phase after it,
so a multicast record of beat 2 reaches the follower during phase 3.

Every record has its own code of the project's extended Hamming SEC-DED.
The data fields are packed in the order of the table below, the first at
the most significant end of the data bits, and each code word has the
layout of the SEC-DED code document (Code word): data bits low, then the
check bits and the overall parity.

============== ======== ========================================= ===== ====== ==========
record         lanes    data fields                               data  code   chip test
                                                                  bits  word   code word
============== ======== ========================================= ===== ====== ==========
multicast      one per  valid, address (log2 MC_AREA_MAX), class, 18    24     15
               owned    follower fan-out (NUM_OUTPUTS, bit o for
               row      its local output o)
copy           one per  valid, row (log2 NUM_INPUTS), address     13    19     14
               local    (log2 MC_AREA_MAX)
               output
drop           one per  valid, address, dropped outputs           15    21     12
               followed (NUM_OUTPUTS)
               row
reinit         one per  valid, reinitialized outputs              9     14     7
               followed (NUM_OUTPUTS)
               row
decision       one      kind (3), countdown (2), drain time (20), 66    74     72
(half 0)                drain time-out (24), operation (3), port
                        (log2 NUM_PORTS), value (8)
request        one      proposed, operation (3), port, value (8), 19    25     23
(half 1)                ready
alive          one      aligned, init done, up, busy, half, group 23    29     29
                        (2), check (16)
============== ======== ========================================= ===== ====== ==========

A half sends each record in the slot given here, with s the slot of the
event:

* multicast record: beat 1 or 2 of slot t + 1, for an allocation at phase 7
  of slot t;
* drop record and reinit record: beat 3 or 4 and beat 5 of slot s + 1, for
  a queueing or a reinit at phase 7 of slot s;
* copy record: beat 6 of slot s, for a decision of slot s;
* decision word, request word and alive word: beat 5 of every slot. The
  request word and the ready bit give the state at phase 0 of the slot,
  and the alive word that of phase 0 after the slot's applies.

The drain word of beat 5 is 74 bits at full size. Half 0 puts its decision
word there and half 1 its request word, in the low 25 bits with the rest
zero. The decision kinds are 0 none, 1 start, 2 apply, 3 abort, 4
mismatch, 5 withdraw and 6 link up. A decision names the request that it
decides, and the drain time and time-out fields are used by a start only. Unused fields
are zero.

The alive word carries the state of its sender: aligned, its init sweep
ended, the link up (or a link-up decision held), its sequencer busy (a
request started and not completed, or grants waiting), its half strap and
group, and the check.
The check is the CRC-16 with the polynomial x^16 + x^12 + x^5 + 1 (0x1021),
initial value 0xFFFF, no reflection and no final XOR, over the live
``PORT_EN`` bits from port ``NUM_PORTS - 1`` down to port 0 and then the
seven bits of ``MC_AREA[i]`` for i from 0 up, each most significant bit
first. After reset it is 0xD6DA at full size and 0x6A0A at the chip-test
size. With every port enabled and every area at 8 it is 0xA0B8 at the
chip-test size.

A half takes a link record of slot s only while the link is up and only
when the alive word of slot s from the partner is good (Link down and link
up). A multicast record is queued in the slot in which it arrives, and the
copy, drop and reinit records and the decisions take effect in the slot
after it. A single error in any record is corrected. In an exchange record
it counts in ``CNT_XCH_SINGLE``, and in any other link record in
``CNT_LINK_SINGLE``. A double error in an exchange record drops the record
and counts and interrupts as on the chip's own exchange, because a lost
credit record only loses credits. A double error in any other record takes
the link down, because a lost multicast, copy, drop, reinit or drain record
would leave the halves disagreeing about state that no resync repairs. A
half 1 that has lost a copy of a decision therefore always goes down.

Link down and link up
~~~~~~~~~~~~~~~~~~~~~

A half takes the link down in slot D when, in the beats of slot D, it finds
any of these causes:

======= ===============================================================
cause   condition
======= ===============================================================
1       the partner's alive word has a double error, or says that the
        partner is not aligned or its init sweep has not ended (a partner
        in reset drives zeros)
2       the partner's alive word says that the link is down while it is
        up here
3       the partner's check differs from this half's check of the slot
4       a double error in a multicast, copy, drop or reinit record or in a
        drain word
5       the partner's group differs or its half strap equals this one
6       half 1 holds no decision of its joint request at phase 0 of slot
        S1 + ``DRAIN_TIMEOUT`` + 2
======= ===============================================================

It takes no link record of slot D, raises the fatal
``IRQ_STATUS.LINK_DOWN``, counts in ``CNT_LINK_DOWN`` and records the cause
in ``LINK_STATUS``. From slot D + 1 it sends no link record but its alive
word, which says down, so the partner goes down in slot D + 1 at the latest.
At the end of slot D, after the departures and allocations of the slot:

* it discards every queued copy of the rows it follows, and counts them in
  ``CNT_COPIES_LOST`` by the end of slot D + 1. Those copies would alias
  new cells once the owner allocates their addresses again;
* it clears every partner output's bit from the live addresses of its own
  rows, those set by the allocations of slot D included, and releases the
  addresses that lose their last bit as a reinit does. Their multicast
  records are not sent.

From slot D + 1 the half treats every output of the partner as disabled in
the fan-out filter of its own rows. For one slot the partner may still hold
old copies of a released address, but a new cell at that address is stored
only in the owner's own crosspoints, so no crosspoint ever holds two cells
at one address. The partner discards those copies when it goes down.

The exchange is not part of the link state. A half takes the exchange
records of the other chip's buses whatever its link state, because the
credits of unicast departures must keep flowing. A partner in reset drives
zeros, so its records are not valid.

While the link is down the halves share nothing but the exchange. Each
half runs joint requests alone, so software can bring the two chips'
settings into agreement with requests or with direct writes, which take
effect only while the link is down.

Half 0 decides the link up in slot d when all of these hold:

* both halves are down: its own link, and the partner's alive word of slot
  d - 1, which is good;
* both halves are aligned with their init sweeps ended, the groups are
  equal and the half straps differ;
* the partner's check of slot d - 1 equals this half's check;
* neither sequencer has a request running, nor grants waiting.

Half 0 announces U = d + 2 in slots d and d + 1. A half's alive word says up
from the slot in which it holds the decision, and from then until U it
starts no request and takes no direct write of ``PORT_EN`` or ``MC_AREA``.
At phase 0 of slot U each half comes up when it started no request since
the decision and the partner's alive word of slot U - 1 is good, says up
and carries the same check. A half that stays down takes the other one down
again in slot U (cause 2), and half 0 decides again later.

From U the owner stops filtering the partner's outputs, so its records from
the allocations of slot U on reach the follower, which queues them from slot
U + 1. Two halves whose ``MC_AREA`` differ therefore never share a row, and
a setting that changes on one half alone takes the link down before any
cell can use it: a change applies at phase 0 of slot A, the partner sees
the new check in slot A, and the first cell under the new setting arrives in
slot A + 2 at the earliest.

After a link down software resyncs every port on both chips, with a resync
request written to both chips once the link is up again, as after an
exchange double error. The owner has released the partner's copies as
credits, and the resyncs restore the credits of the lost unicast cells and
those of the partner's coalescers.

Reset of one chip
~~~~~~~~~~~~~~~~~

A reset of one chip resets its four halves as the Reset section says, and
the other chip is not reset. The link output registers take the assertion
of ``rst_ni`` at a clock edge, so the partner never captures a beat that is
half old and half zero. While ``rst_ni`` is low the chip drives every beat
low and takes nothing from ``link_i`` or the far buses. After reset its
alive word says not aligned until it aligns, and not initialized until its
init sweep ends, so the link stays down.

The other chip sees cause 1 in the first slot whose alive word is zero. A
reset in mid-traffic in slot D therefore costs the other chip the follower
copies of the reset chip's rows (counted in ``CNT_COPIES_LOST``), its
fan-out bits of the reset chip's outputs, and every link record from slot D
on. Its own unicast traffic, its own multicast copies and the exchange go
on. The reset chip comes out with every port disabled, so its alive check
differs from the other chip's until software has written the same
``PORT_EN`` and ``MC_AREA`` there. The link then comes up, and software
resyncs every port on both chips.

An APB access in the first clock after the reset ends completes as on an
unsplit chip: a read returns the reset value (``LINK_STATUS`` reads 0, the
link down) and a write takes effect. A direct write of ``PORT_EN`` or
``MC_AREA`` in that clock takes effect, because the link is down.

Registers of the split build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These registers use free addresses of the map. In the unsplit build they
are not mapped, the split fields of ``CONFIG`` and ``STATUS`` read 0 and
the split interrupt bits stay clear.

====== =================== ====== ===== =================================================
offset name                access reset fields
====== =================== ====== ===== =================================================
0x004  CONFIG              RO     size  adds [26] half strap, [27] split build; [15:8]
                                        reads NUM_OUTPUTS of a half (8)
0x008  STATUS              RO     0     adds [4] LINK_UP, [5] JOINT_WAIT (a joint
                                        request proposed or waiting for the partner)
0x06C  LINK_STATUS         RO     0     [0] up, [1] partner alive (the last alive word
                                        good, aligned and initialized), [2] checks
                                        equal, [3] link up decided, [6:4] cause of the
                                        last link down (1 to 6 as listed under Link down
                                        and link up, 0 none since reset), [31:16] this
                                        half's check
0x070  LINK_CHECK          RO     0     [15:0] the partner's check from the last good
                                        alive word
0x14C  CNT_LINK_SINGLE     RW     0     link records other than exchange records with a
                                        corrected error
0x150  CNT_LINK_DOWN       RW     0     link downs
0x154  CNT_COPIES_LOST     RW     0     follower copies discarded at a link down
0x158  CNT_JOINT_ABORT     RW     0     joint requests dropped by a mismatch, a
                                        withdraw or a wait time-out
====== =================== ====== ===== =================================================

The new interrupt bits are [11] LINK_DOWN (fatal), [12] LINK_UP, set in the
clock after the link comes up, and [13] JOINT_ABORT. ``PORT_EN`` covers all
``NUM_PORTS`` ports as before. ``SUBPORT_MODE``, ``PLANE_DRAINED`` and every
per-output table have ``NUM_OUTPUTS`` (8) local outputs, and their words of
local outputs 8 to 15 are not mapped. A direct write of ``PORT_EN`` or
``MC_AREA`` is ignored while the link is up, and enable changes and resizes
go through ``DRAIN_REQ`` as joint requests.

Software names the new fields as follows, in the style of the register
header:

.. code-block:: c

   #define RDG_CONFIG_HALF               0x04000000u
   #define RDG_CONFIG_SPLIT              0x08000000u
   #define RDG_STATUS_LINK_UP            0x00000010u
   #define RDG_STATUS_JOINT_WAIT         0x00000020u
   #define RDG_LINK_STATUS               0x06Cu
   #define RDG_LINK_CHECK                0x070u
   #define RDG_LINK_STATUS_UP            0x00000001u
   #define RDG_LINK_STATUS_PARTNER_ALIVE 0x00000002u
   #define RDG_LINK_STATUS_CHECK_EQUAL   0x00000004u
   #define RDG_LINK_STATUS_UP_DECIDED    0x00000008u
   #define RDG_LINK_STATUS_CAUSE_SHIFT   4
   #define RDG_LINK_STATUS_CAUSE_MASK    0x00000070u
   #define RDG_LINK_STATUS_CHECK_SHIFT   16
   #define RDG_LINK_STATUS_CHECK_MASK    0xFFFF0000u
   #define RDG_LINK_CHECK_MASK           0x0000FFFFu
   #define RDG_CNT_LINK_SINGLE           0x14Cu
   #define RDG_CNT_LINK_DOWN             0x150u
   #define RDG_CNT_COPIES_LOST           0x154u
   #define RDG_CNT_JOINT_ABORT           0x158u
   #define RDG_IRQ_LINK_DOWN             0x00000800u
   #define RDG_IRQ_LINK_UP               0x00001000u
   #define RDG_IRQ_JOINT_ABORT           0x00002000u

Requests that meet in the split build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========================================= =====================================================
case                                      outcome
========================================= =====================================================
multicast record and unicast arrival of   Both are queued at phase 7 of the slot, the copy in
one follower row in one slot              the multicast queue of its class and the unicast
                                          cell in its own queue, with no order between them.
                                          The unicast cell takes a location of the unicast
                                          range and the copy the owner's address below
                                          ``MC_AREA[i]``. The owner's store command of the
                                          multicast came in the slot before, and the
                                          follower's of the unicast comes in the next.
copy record and local departure clearing  Both bits clear at the end of phase 5 of slot s + 1.
the last two bits of an address           The address is released by them with one record in
                                          slot s + 1, on the lane of the lower numbered group
                                          output, and is free from slot s + 2.
reinit record beside an allocation in     A record received in slot s leaves alone the
flight                                    addresses of its row allocated in slots s - 1 and
                                          s. For example, half 1 reinitializes (5, 9) at
                                          phase 7 of slot a while half 0 allocates x for row 5
                                          to outputs 3 and 9 in slot a. Half 1 queues x in the
                                          clean crosspoint in slot a + 1, half 0 applies the
                                          reinit record in slot a + 2 and keeps bit 9 of x,
                                          and the copy record of x's departure clears it
                                          later.
copy record and a reinit of the same      The departure leaves first and its copy record is
crosspoint in one slot                    sent. A reinit record of that slot, sent when the
                                          reinit removes other copies of the row, clears the
                                          same bit one slot later, which does nothing, because
                                          no address is reused in between.
joint decision and link loss              A decision that half 1 has a good copy of is carried
                                          out in its slot on both halves. Otherwise half 0
                                          carries it out and half 1 goes on alone. A double
                                          error on a decision copy takes the link down.
partner reset during a joint resize       The other half takes the link down in the first
                                          slot whose alive word is zero, runs the resize on
                                          alone and applies or aborts by its own check. The
                                          reset half has every port disabled and
                                          ``MC_AREA`` at 0. The link comes up only after
                                          software gives both halves the same ``PORT_EN`` and
                                          ``MC_AREA``.
enable written while the link is down     A ``PORT_EN`` write takes effect at once on its own
                                          chip, and an enable request runs alone. The checks
                                          then differ, and no link up is decided until the
                                          other chip has the same setting.
enable written while the link is up       A direct write is ignored. A ``DRAIN_REQ`` enable
                                          runs as a joint request.
link down in the slot of an allocation    The allocation of slot D is kept, its partner bits
with partner bits                         are cleared at the end of slot D, and an address
                                          left with no bit is released as by a reinit. Its
                                          multicast record is not sent.
drop record and copy record of one        Each clears its own bit. Both cannot name one bit,
address                                   because a dropped copy is never queued.
request at the head during the link-up    It waits until slot U and then starts as a joint
window                                    request.
plane switch-over with a follower copy    The copy queued at phase 7 of the slot keeps its
on the link                               output from showing drained in that slot, and the
                                          sample of the next slot sees it queued, so the
                                          drained idle header follows its cell header.
========================================= =====================================================

Split chip top
~~~~~~~~~~~~~~

``rdg_chip_split`` holds the four halves with group straps 0 to 3 and the
chip's half strap, and the link port registers. It has the ports of
``rdg_chip``, with these differences: ``NUM_GROUPS * NUM_INPUTS`` store
command ports whose fan-out has ``GROUP_OUTPUTS`` bits, ``NUM_PORTS / 2``
retrieve commands and egress headers (port ``g * GROUP_OUTPUTS + h *
NUM_OUTPUTS + o`` at index ``g * NUM_OUTPUTS + o``), a ``half_i`` strap,
and ``link_o`` and ``link_i`` of ``LINK_BEAT_W`` bits. It registers the
same-chip exchange buses once, as ``rdg_chip`` does, and sends its four buses
to the other chip in beat 6.

Store commands. A store command of row i and group g comes from the half
that holds the allocation: the half of the output for a unicast cell, with
the bit of its group output set, and the owner of row i for a multicast,
with all of its fan-out bits. At most one header of row i comes in a slot,
so in every slot at most one of the two chips' store commands (i, g) is
valid, and the data slices take that one. A follower issues no store
command for the copies it queues. Its retrieve commands name the owner's
address.

The instance top ``rdg_cicq`` of the split build has these ports in
addition:

============== ====== ================================ ================================
port           dir    type                             meaning
============== ====== ================================ ================================
half_i         in     logic                            half strap
xch_far_i      in     xch_bus_t [NUM_GROUPS-1:0]       the other chip's buses, valid
                                                       during phase 7
link_o         out    split_link_t                     this half's link records, valid
                                                       one phase before their beat
link_i         in     split_link_t                     the partner's link records,
                                                       valid one phase after their beat
============== ====== ================================ ================================

Split build between units
~~~~~~~~~~~~~~~~~~~~~~~~~

These records pass between the units of a half in the split build, with the
conventions of Unit interfaces.

=================== ==================== ======================= ============= ==========================
from                to                   record                  valid during  content
=================== ==================== ======================= ============= ==========================
rdg_mcam            rdg_split_link       mc_link_t [OWNED_ROWS]  7             address, class and
                                                                               follower fan-out of the
                                                                               slot's allocations
rdg_split_link      rdg_qm               follower_t [OWNED_ROWS] 6             the partner's multicast
                                                                               records of the slot, to
                                                                               queue at phase 7
rdg_qm              rdg_split_link       drop_t [OWNED_ROWS]     0             copies dropped at phase 7
                                                                               of the slot before
rdg_qm              rdg_split_link       reinit_t [OWNED_ROWS]   0             followed crosspoints
                                                                               reinitialized at phase 7
                                                                               of the slot before
rdg_qm              rdg_split_link       copy_t [NUM_OUTPUTS]    5             row and address of each
                                                                               output's departing copy
                                                                               of a followed row
rdg_split_link      rdg_mcam             copy, drop and reinit   0             the partner's records of
                                         records                               the slot before, applied
                                                                               at the end of phase 5
rdg_drain           rdg_split_link       request word            1             proposal or ready bit
                                                                               from the phase 0 state
rdg_split_link      rdg_drain            decision_t              0             a decision that takes
                                                                               effect in this slot
rdg_split_link      rdg_drain            request word            6             half 0 only: half 1's
                                                                               request word of the slot
rdg_drain           rdg_split_link       decision_t              7             half 0's decision of the
                                                                               slot
rdg_split_link      all units            link_up                 every clock   changes at a slot boundary
rdg_split_link      rdg_qm, rdg_mcam     link_down               7             the slot D of a link down
rdg_csr             rdg_split_link       ``PORT_EN``,            every clock   live values for the check
                                         ``MC_AREA``
rdg_drain           rdg_hdr_rx           flush                   every clock   flush of a joint disable,
                                         [GROUP_OUTPUTS]                       for the fan-out filter
rdg_qm              rdg_oarb             follower_queued         7             a follower copy is queued
                                         [NUM_OUTPUTS]                         for the output at the end
                                                                               of the phase
rdg_fcx             rdg_icrd             far records             0             the other chip's records
                                                                               of the slot before,
                                                                               decoded in phase 7
=================== ==================== ======================= ============= ==========================

Drain and resync
----------------

Settings that change the partition of a crosspoint or the live domains go
through the drain sequencer: a sub-port mode change of an output, a
multicast area resize of a row, a port enable change and a credit resync.
Software asks for one by writing ``DRAIN_REQ``, and a header CRC error asks
for a resync of its input. The sequencer runs one request at a time, and the
ports and crosspoints that a request does not concern keep running at full
rate.

Requests
~~~~~~~~

A write of ``DRAIN_REQ`` queues the request (operation, global port p,
value) in a queue of ``DRAIN_QUEUE_DEPTH`` (8) entries. A write with an
operation outside 1 to 4, a port at or above ``NUM_PORTS``, a resize value
above ``MC_AREA_MAX`` or a full queue completes with ``pslverr_o`` high and
queues nothing. A header CRC error on input i marks a hardware resync of
input i as pending, unless one is already pending or running for that input.
When the sequencer is free it starts, at phase 0 of the next slot, the
oldest queued request, a pending hardware resync or a recall (Dynamic
sharing). The three kinds take turns in the order queued request, hardware
resync, recall, starting after the kind served last, and a kind with nothing
waiting passes its turn on. After reset the order is as after a queued
request, so with no recall a hardware resync is followed by the oldest
queued request, when there is one, and a queued request by a pending
hardware resync. Pending hardware resyncs are
served in round-robin order of their inputs, starting after the input served
last (input 0 first after reset), so that repeated CRC errors on some inputs
can neither hold back the queue nor the resyncs of other inputs. A
``DRAIN_REQ`` write whose access phase falls in phase 0 to 5 of slot t can
start in slot t + 1, and one in phase 6 or 7 in slot t + 2. A second
request for a port that is draining waits its turn and is then judged
against the settings as they are when it starts.

The port p of a request names row p of this instance and, when this
instance owns output port p, its local output o = p - g * NUM_OUTPUTS
(column o). A request that changes nothing (a mode or area equal to the
current one, with ``SHARE[o]`` equal to ``SHARE_LIVE[o]`` for a mode change,
an enable of an enabled port, a mode change of a port this instance does not
own) completes in the slot in which it starts, with no
revoke. A mode change of a disabled output and a resize of a disabled input
apply in the slot in which they start, with no revoke and no grant, and an
enable applies in the slot in which it starts, after which the grants follow
the enable rule of the credit protocol (a wait of ``DRAIN_TIME`` slots, then
one grant per slot).

=========== ====================================== ==================================
operation   affected domains (revoked in step 1)   crosspoints covered
=========== ====================================== ==================================
1 mode      unicast domains of output o            column o, unicast queues only
2 resize    every domain of row p                  row p
3 disable   every domain of row p, and the         row p and column o
            unicast domains of output o
4 resync    as for a disable                       row p and column o
hardware    every domain of row p                  row p
resync
recall      one unicast domain (i, o, s)           none (no apply)
=========== ====================================== ==================================

A mode change takes ``value[0]`` as the new mode, a resize takes ``value``
as the new ``MC_AREA[p]``, and an enable change takes ``value[0]`` as the new
enable of port p (0 disables it). A resync ignores ``value``. A hardware
resync covers row p only, because a header with a bad CRC can only have
cost credits of its own input's domains.

Split build: a resize, an enable change and a resync are joint requests,
which the two halves of a group start, apply and abort in the same slots as
half 0 decides. A mode change, a hardware resync and a recall stay local
(Split across two chips, Joint requests).

Steps
~~~~~

A request that starts in slot S0 runs these steps. The slots are fixed so
that a reference model can follow them. The sequencer samples
``DRAIN_TIME`` and ``DRAIN_TIMEOUT`` once per request, at the slot boundary
at which it starts (the end of phase 7 of slot S0 - 1), and uses these
values until the request completes. A write of either register whose access
phase is that phase 7 clock, or any later clock, applies to the next request
only.

1. Revoke. The revoke of row p (scope input) is the control record of slot
   S0, and the revoke of output o (scope output) is that of slot S0 + 1, or of
   S0 when the row is not affected. Grants wait while the sequencer sends a
   revoke.
2. Wait ``DRAIN_TIME`` slots. Step 3 starts in slot S1 = S0 + ``DRAIN_TIME``
   (a ``DRAIN_TIME`` of 0 acts as 1).
3. Empty (mode change, resize, disable). At phase 0 of every slot from S1 on
   the sequencer checks that every covered queue is empty or its crosspoint
   is fenced, and for a mode change that every unicast egress area of output
   o has credit equal to its limit (every sent cell reported freed). For a
   disable, output o flushes from slot S1: each slot it takes one cell from
   its eligible queues, ignoring egress credit, and discards it (no retrieve
   command, an idle egress header, no egress credit used), and from the
   header slot S1 on the bit of output o is cleared from arriving headers as
   for a disabled output, with the immediate-release rule when a multicast
   fan-out becomes empty. Cells of row p in other columns depart normally.
   A resync skips this step.
4. Apply, in slot A: A = E + 2, where E is the first slot from S1 whose check
   passed (A = S1 for a resync). At phase 0 of slot A the new setting goes
   to its register (``SUBPORT_MODE`` together with ``SHARE_LIVE``,
   ``MC_AREA`` or ``PORT_EN``), a mode
   change makes the unicast egress areas of output o wait again for an empty
   report as after an enable, a mode or enable change of output o makes its
   crosspoint contexts not valid (Departure path), and the flush ends. At
   phase 7 of slot A the
   covered crosspoints are reinitialized: for a resize and a disable every
   covered crosspoint, and for a mode change and a resync the fenced ones
   only. A reinitialized crosspoint has empty queues, its fence cleared, its
   free list empty, its fresh pointer at ``MC_AREA[i]`` and its area counts
   at zero, and its bit is cleared from every multicast address of the row
   (an address that loses its last bit is released as by a departure, and
   when one slot releases several addresses of a row, their records may go
   out over the following slots). Its queued cells count in
   ``CNT_CELLS_LOST`` when it was fenced. At the end of slot A every
   allocation of a covered crosspoint that shares under the new settings is
   G (the apply reset of Dynamic sharing), after a mode change, a resize and
   a disable alike.
5. Grant. From slot A + 1 every affected domain that is live under the new
   settings gets a grant of its limit minus its occupancy, one per slot, in
   the order of Revoke and grant (after a disable none is live). When a
   request covers row p and output o, the output's set is handed to the ingress credit manager
   one slot after the row's, so such a request completes in slot A + 1 at
   the earliest, except a disable, which leaves nothing live. The request
   completes in the slot of its last grant, or in slot A when there is none,
   or later while enable grants of the instance wait (Order of the grants):
   ``IRQ_STATUS.DRAIN_DONE`` is set, and the next request can start in the
   following slot.

Reinit release records hold the grants of the row. Those of row p that go on
the exchange after the row's grant would give the interface credits for
addresses that the grant already counted as free, more than a smaller new
area holds. The grant set of row p is therefore held when, at the end of the
slot before it is due (A - 1, or the slot before an abort), a release record
of a reinit of row p is still to go on the exchange, or the request applies
and a crosspoint of row p is fenced. A held set is handed over at phase 0 of
the first slot G from A + 2 (after a fenced crosspoint) or from the due slot
plus 1 (otherwise) that follows a slot at whose end no record of row p is
pending. The grants of the row follow from slot G + 1 and the output's set,
for a request that covers both, in slot G + 1. A disable that applies is
never held, because nothing is live after it.

A row's reinit records go out on free lanes and on the row's immediate
record in the order of Departures and records. An input that sends nothing, as one being drained, therefore loses at least one record per
slot from slot A + 2 on. With N records of row p pending at the end of slot
A + 1 (N is at most the old ``MC_AREA[p]`` plus the records left from earlier
reinits), the held set is handed over in slot A + N + 2 at the latest, and
after an abort in slot X the same holds with X in place of A. For
example, a resize of a row whose fenced crosspoint holds 10 multicast cells
grants the row from slot A + 13 at the latest, and from slot A + 3 when no
cell was there. A record counts as pending from the reinit until the end of
the slot before the one in which it goes on the exchange.

A drain whose check has not passed in slots S1 to S1 + ``DRAIN_TIMEOUT`` - 1
is aborted in slot S1 + ``DRAIN_TIMEOUT`` (in S1 when ``DRAIN_TIMEOUT`` is 0): the flush ends, the old setting stays, no crosspoint
is reinitialized, and from the next slot every affected live domain is
granted its limit minus its occupancy as in step 5. ``CNT_DRAIN_ABORT``
counts, ``IRQ_STATUS.DRAIN_ABORT`` and ``DRAIN_STATUS.ABORTED`` are set, and
traffic resumes under the old setting without software help.

A reset in the middle of a drain ends it with the rest of the instance: the
queue and pending resyncs are cleared, every register takes its reset value
and every domain is frozen as after any reset.

Across the four instances
~~~~~~~~~~~~~~~~~~~~~~~~~

Each instance drains only its own crosspoints and domains, so software
writes a request to every instance that holds state of the port:

* a mode change of output port p: the instance that owns p;
* a resize of row p: every instance whose ``MC_AREA[p]`` changes;
* a disable, an enable and a resync of port p: all four instances (each
  covers row p, and the owner also column p).

The instances run their drains independently. A port counts as disabled
once all four have applied the disable.

Split build: software writes every resize, enable change and resync to both
chips, which run it as one joint request in each group. A mode change of
output port p goes to the half that owns p, and the other half completes it
at once.

Direct writes
~~~~~~~~~~~~~

A write to ``SUBPORT_MODE`` changes the bit of a disabled local output at
once and leaves the bits of enabled outputs unchanged. A write to
``MC_AREA[i]`` takes effect at once while input i is disabled and is ignored
while it is enabled. A write to ``PORT_EN`` enables the ports whose bits it
sets, at once, and leaves enabled ports enabled: a port is disabled only
through ``DRAIN_REQ``. These registers read their current live values.
``MC_LIMIT[i]`` and ``UC_LIMIT[o]`` take a write only while input i or local
output o is disabled, and ignore it otherwise, because a limit lowered below
the cells already queued could not be granted back without a credit
violation.

Split build: a direct write of ``PORT_EN`` or ``MC_AREA`` is also ignored
while the split link is up, because the two chips could not apply it in the
same slot.

Drain time
~~~~~~~~~~

The revokes of a drain have all left within the W slots of the credit
protocol above, and the drain time must also cover the cells already sent,
so ``DRAIN_TIME`` must follow the rule given there. Within the window between a revoke and its grant the interface holds
no credit of the domain, and the credit invariant is restored by the grant.
The empty check waits for cells behind shaped outputs at their rates, and
``DRAIN_TIMEOUT`` must cover the time given under Rate shaping.

Requests that meet
------------------

Split build: the cases of the split link are listed under Split across two
chips (Requests that meet in the split build), and every case below holds
in each half.

========================================= =====================================================
case                                      outcome
========================================= =====================================================
enqueue and dequeue of one queue in a     Both happen. The decision of slot u sees cells whose
slot                                      headers came in slot u - 1 or earlier. An arrival
                                          of slot u to a queue that the decision of slot u
                                          emptied becomes its new head and only cell.
push and pop of one free list in a slot   Both happen. The allocations of slot u see the
                                          free list before the pushes of the departures of
                                          slot u, which join it at the end of the slot.
area occupancy in a slot                  Allocations of slot u see the occupancy before the
                                          departures of slot u.
multicast allocation and release in one   Both happen. An address released in slot u is free
row and slot                              for allocation from slot u + 1.
reinit and arrival of one crosspoint in   The arrival is refused as at a fenced crosspoint
a slot                                    (``CNT_FENCE_DROP``). A multicast keeps its other
                                          copies, and one left with none counts as an
                                          immediate release.
reinit and departure of one crosspoint    The departure leaves as usual and its cell is not
in a slot                                 lost. The crosspoint is emptied after it.
reinit and release of one multicast       An address left with no bit by the departures of
address in slot A                         slot A alone is released by them (record in slot
                                          A). One whose remaining bits all belong to
                                          crosspoints reinitialized in slot A is released
                                          by the reinit: it is free for allocation from
                                          slot A + 1, its record goes out in slot A + 2 or
                                          later, and the occupancy lookup counts it until
                                          then. One whose last bits depart in slot A + 1
                                          after the reinit cleared its other bits is a
                                          deferred release.
credit record and update of one domain    The update picked at phase 0 of slot u + 1 includes
                                          every record that landed in slot u.
revoke and credit record in one slot      The record first, then the revoke.
grant and credit record in one slot       The record first (absorbed by the frozen
                                          domain), then the grant.
two drain requests                        One drain at a time, in the order of the requests.
write of a shadowed register and the      The commit moves the shadow as it was before the
commit of the shadows in one clock        write, and the write stays in the shadow for the
                                          next commit.
two grants in one slot                    Cannot happen: one control record per instance per
                                          slot, and each names a domain of its own group.
deferred or reinit records of several     The lowest row with records at the start of the
rows in one slot                          slot takes the free lanes. Every other row waits for
                                          its immediate record of the next slot or for the
                                          lanes of a later slot.
drain and the enable grants of another    The drain's revokes hold back the enable grant of
port                                      their slots, its sets go first, and the walk grants
                                          no domain that its revokes hold. The drain
                                          completes after the last enable grant that waits.
write of ``COMMIT`` in a phase 7 clock    A write takes effect at the end of its access phase,
                                          which is the slot boundary itself, so the commit
                                          waits for the next boundary and the shadows move
                                          one slot later.
commit of ``MARK`` and a decision in one  The decision of slot u is marked by the settings
slot                                      live at its phase 0 sample. A commit that applies at
                                          the start of slot u + 1 does not change the mark of
                                          the header of slot u's decision, which leaves in
                                          slot u + 1.
unicast arrival and departure of one area The departure of slot u is measured without the
in a slot                                 arrival of slot u and with itself. The decision of
                                          slot u + 1 sees the area after both.
multicast arrival and departure of one    The same: the copy that departs in slot u is
row and output in a slot                  measured without the arrival of slot u, and the
                                          decision of slot u + 1 sees the bit that the arrival
                                          set and not the one that the departure cleared.
reinit of a crosspoint and a departure    The departure is measured and marked as usual. Its
from it in slot A                         crosspoint measures zero from slot A + 1.
slot strobe out of phase and a commit, a  Nothing moves in a waiting clock. The boundary of
drain step or an APB access               a stretched slot is the end of its phase 7, so a
                                          pending commit and a drain step take place there,
                                          and the units first use the new values in the
                                          phase 0 after the wait. A write of ``COMMIT``,
                                          ``DRAIN_REQ`` or another register in a waiting
                                          clock takes effect at the end of its access phase
                                          and counts as written in the phase 7 clock before
                                          it, so a ``DRAIN_REQ`` written there can start in
                                          the slot after the next, and a commit waits for
                                          the next boundary. Counters count and the
                                          interrupt follows its status in waiting clocks.
departure of a domain in the slot of its  The record is absorbed by the frozen domain and its
grant                                     loan or take-back is replaced: the grant sets A =
                                          max(G, n) from the occupancy n after the departure
                                          and carries A - n.
departure of one domain and grant of      Both take effect at the end of the slot. The
another domain of one sharing crosspoint  departure uses the flags of the slot before, and the
in a slot                                 grant never raises an allocation, so the sum stays at
                                          most U. Both crosspoints are evaluated again for the
                                          next slot.
apply with loans out                      The apply reset sets every allocation of the covered
                                          crosspoints to G at the end of slot A, and the grants
                                          that follow carry G minus the occupancy. An abort
                                          applies nothing, and its grants return the loans (A =
                                          max(G, n)).
recall and a drain of the same row or     One runs at a time. A drain that starts first revokes
column                                    the domain and clears its mark, so the recall is
                                          dropped or never chosen. A recall that starts first
                                          finishes with its grant before the drain starts.
recall and a hardware resync of the row   They take turns. The resync's revoke of the row
                                          clears the marks of the row, and a recall already
                                          running grants its domain before the resync starts.
look and an arrival, grant, revoke or     The look sees the state at the end of the slot, after
apply in one slot                         them: an arrival in the slot of a look keeps its
                                          domain from being marked.
marker and cell header of one input in    Each slot decides alone. A marker in slot t and a
neighbouring slots                        cell in slot t + 1: the bit is set for slot t and
                                          cleared for slot t + 1. A cell in slot t and a
                                          marker in slot t + 1: the bit is set for slot t + 1,
                                          but the cell is in its column at the sample of slot
                                          t + 1 until it departs, so its output is not
                                          drained before.
marker with a CRC error                   Counted and resynced as any CRC error. The left bit
                                          holds, and the marker of the next slot sets it.
input enabled or disabled during a        The enable applies in slot A of its drain, and from
switch-over                               the arrival checks of that slot the input holds the
                                          drained bit back unless its left bit is set. A
                                          disabled input stops holding it back from the slot
                                          its disable applies. Its left bit is kept current
                                          while it is disabled.
mode change, resize or resync drain       The drain runs as usual. Its flush discards are
during a switch-over                      decisions, so an output is drained only after its
                                          last cell is discarded. A reinit empties its
                                          crosspoints at the end of slot A, and the sample of
                                          slot A + 1 sees them empty.
fenced crosspoint with cells queued       It counts as empty from the first sample that sees
                                          its fence, so its cells do not hold back the drained
                                          bit.
flush of an output                        Cells wait for their discard like any other cell,
                                          and the output is drained only after the last one.
recall of a left input's idle loans       The recall's revoke and grant change credits and
                                          allocations only, so the left and drained bits are
                                          unaffected.
slot strobe out of phase during a         The left bits change at the end of phase 6 and the
switch-over                               drained bits at the end of phase 7 of the stretched
                                          slot, and both hold through its waiting clocks.
reset of one plane                        The reset plane loses its cells, its left bits clear
                                          and its drained bits are set. The other plane is not
                                          touched.
========================================= =====================================================

Errors
------

================================== ===========================================================
event                              action
================================== ===========================================================
header CRC error                   drop; ``CNT_CRC_ERROR``, per-input counter; IRQ CRC_ERROR;
                                   resync of the input's domains in this group
egress credit field check error    drop the field; ``CNT_ECF_ERROR``; IRQ ECF_ERROR
disabled input, disabled output,   drop or clear the bit; ``CNT_DISABLED_INPUT``,
malformed                          ``CNT_DISABLED_OUTPUT``, ``CNT_MALFORMED``
unicast area full, multicast pool  credit violation: drop; ``CNT_VIOLATION``; capture; IRQ
empty                              VIOLATION
egress report beyond the limit     clamp; ``CNT_EGRESS_OVERFLOW``; IRQ EGRESS_OVERFLOW
memory single-bit error            correct, write back; ``CNT_RAM_SINGLE``
memory double-bit error            capture bank and word in ``RAM_ERROR_CAPTURE``; IRQ
                                   RAM_DOUBLE (fatal); fence each failing crosspoint (below)
                                   from arbitration and allocation, arrivals to it dropped
                                   and counted in
                                   ``CNT_FENCE_DROP``; a dequeue that reads a double error
                                   gives no retrieve command and uses no egress credit; a
                                   drain covering the
                                   crosspoint reinitializes it and counts its lost
                                   cells in ``CNT_CELLS_LOST``
exchange single-bit error          correct; ``CNT_XCH_SINGLE``
exchange double-bit error          drop the record; ``CNT_XCH_DOUBLE``; IRQ XCH_DOUBLE (fatal)
slot strobe out of phase           ``CNT_SLOT_PHASE``; IRQ SLOT_PHASE; the slot is stretched
drain time-out                     abort; ``CNT_DRAIN_ABORT``; IRQ DRAIN_ABORT
arbiter context parity error       take the context's values as zeros and the winner from its
                                   fallback pointer, update as usual; ``CNT_CONTEXT_PARITY``;
                                   IRQ CONTEXT_PARITY
split link single-bit error        correct; ``CNT_XCH_SINGLE`` for an exchange record of the
(split build)                      other chip, ``CNT_LINK_SINGLE`` for any other link record
split link double-bit error        an exchange record: as an exchange double-bit error; any
(split build)                      other record: take the link down
link down (split build)            partner lost, not aligned or in reset, partner down, check
                                   mismatch, double error or wrong partner; ``CNT_LINK_DOWN``;
                                   IRQ LINK_DOWN (fatal); follower copies discarded and counted
                                   in ``CNT_COPIES_LOST``, partner bits cleared, partner
                                   outputs filtered as disabled until the link is up
joint request mismatch or wait     drop the request; ``CNT_JOINT_ABORT``; IRQ JOINT_ABORT
time-out (split build)
================================== ===========================================================

A memory word of a queue bank holds the fields of its ``BANK_ROWS`` rows at
one output, each with its own check bits. An injection flips every field
that the next write of the bank enables, and a scrubber write-back enables
them all, so one injection can fence every row of the bank at that output.
An enqueue or dequeue checks only the field of its own row and a scrubber
read checks every field, so the rows of one word can fail in separate reads;
a read that finds failing rows not fenced before fences them and gives one
report, counted once in ``CNT_RAM_DOUBLE``. ``RAM_ERROR_CAPTURE`` keeps the
first double error until it is written, naming the lowest row that failed in
that read, and of the lowest bank number (as in ``ERR_INJECT``) when several
banks report in one clock; a double error in the clock of the write is
captured. ``FENCE`` shows each fenced crosspoint, so software reads
``FENCE`` to find the rows to resync.

Reset
-----

A reset of ``rst_ni`` resets every register of the instance:

* configuration registers to their reset values, so every port is disabled;
* counters to zero, captures invalid, interrupt status clear;
* queue flags empty, fences clear, free lists empty, fresh pointers at the
  multicast area, area counters zero; the link and pointer memories are not
  reset, and an init sweep writes every word with valid check bits in the
  first ``XP_DEPTH + 8`` clocks after reset (``STATUS.INIT_DONE``);
* coalescer totals zero, every domain frozen with its revoke repeats set,
  and every round robin of the coalescer at domain 0; the refresh turn of
  the first aligned slot takes domain 0, and its egress header is not valid
  (Egress header);
* egress credit trackers waiting for every area to report empty;
* every shaping bucket disabled and counted as full;
* every ``MARK`` register 0, so no cell is marked;
* every ``SHARE`` and ``SHARE_LIVE`` register 0x100, so no crosspoint shares;
  every allocation at 1, the lend, take-back, granted, arrival and mark bits
  clear, the look counter at 0 and the recall pointer at index 0;
* every left bit clear and every drained bit set (Plane switch-over);
* the slot phase counter unaligned.

Cells queued before a reset are lost, and the ingress interface learns of it
through the revokes. While ``rst_ni`` is low no port accepts a transfer:
header channels, the exchange and APB are ignored (in the split build the
split link too), and every valid output is low. An APB access whose setup phase is in the first clock after reset
completes in the second clock with no wait state: a read returns the
register's reset value and a write takes effect.
A port enable written during the init sweep takes effect when the sweep
ends (Revoke and grant, The enable walk).

Split build: each chip has its own reset, and the other chip takes the link
down and goes on (Split across two chips, Reset of one chip). After reset
the link is down, ``LINK_STATUS`` and the split counters are zero and the
follower holds no copies.

Registers
---------

The APB4 slave has a 16-bit byte address (``paddr_i[15:0]``), 32-bit data,
``pstrb_i`` honoured per byte, and ``pready_o`` always high. An access to an
unmapped address completes with ``pslverr_o`` high and reads zero. A read
returns the value that the register holds in the clock of its setup phase.
Counters are 32-bit and saturate, and a write of any value clears one at the
end of its access phase, keeping the events counted in that clock. Limit and
weight fields hold 1 to 255, and a write of 0 stores 1. Shadowed registers
are written and read at their shadow; ``COMMIT`` moves every shadow to its
live copy at the next slot boundary. A slot boundary is the end of a phase 7
clock while the instance is aligned, and the new values are live from the
phase 0 that follows, after any waiting clocks.

Global registers
~~~~~~~~~~~~~~~~

====== =================== ====== ============ =================================================
offset name                access reset        fields
====== =================== ====== ============ =================================================
0x000  ID                  RO     0x52444701   block identifier and version
0x004  CONFIG              RO     size         [7:0] NUM_INPUTS, [15:8] NUM_OUTPUTS,
                                               [23:16] XP_DEPTH - 1, [25:24] group
0x008  STATUS              RO     0            [0] INIT_DONE, [1] ALIGNED, [2] DRAIN_BUSY,
                                               [3] GRANT_BUSY
0x00C  COMMIT              RW     0            [0] commit shadows at the next slot boundary;
                                               reads 1 until done
0x010  PORT_EN_LO          RW     0            ports 31 to 0 enabled (input, and output if
                                               owned)
0x014  PORT_EN_HI          RW     0            ports 63 to 32
0x018  SUBPORT_MODE        RW     0            [o] local output o in sub-port mode
0x01C  REFRESH_PERIOD      RW     1024         [15:0] slots between refresh turns (0 reads
                                               as 1; 2 or more for the revoke bound)
0x020  DRAIN_TIME          RW     1024         [19:0] slots
0x024  DRAIN_TIMEOUT       RW     0x10000      [23:0] slots
0x028  DRAIN_REQ           RW     0            [2:0] operation (1 mode change, 2 multicast
                                               resize, 3 enable change, 4 resync), [13:8]
                                               port, [23:16] value; a write queues it and
                                               reads back the last request queued
0x02C  DRAIN_STATUS        RO     0            [0] busy (a request running), [1] the last
                                               finished request was aborted, [15:8] requests
                                               queued, [16] a hardware resync pending
0x030  SCRUB_CTRL          RW     1            [0] scrubber enabled
0x034  ERR_INJECT          RW     0            [0] arm, [1] pointer memory, [2] double,
                                               [3] arbiter context memory, [15:8] bank (the
                                               output for [3]), [23:16] bit; flips bits of
                                               the next write (Errors), clears when done
0x040  IRQ_STATUS          W1C    0            see below
0x044  IRQ_ENABLE          RW     0            same bits; ``irq_o`` is registered, the OR of
                                               status and enable of the clock before
0x048  IRQ_TEST            WO     0            a write sets the written status bits
0x050  VIOLATION_CAPTURE   RO     0            [31] valid, [21:16] row, [11:8] output,
                                               [2:0] area; a write clears
0x054  RAM_ERROR_CAPTURE   RO     0            [31] valid, [30] pointer memory, [21:16]
                                               row, [11:8] output, [7:0] word; keeps the
                                               first double error (Errors), a write clears
0x058  RECALL_IDLE         RW     0            [15:0] slots between recall looks, 0 turns
                                               recall off (Dynamic sharing)
0x060  PLANE_LEFT_LO       RO     0            left bits of inputs 31 to 0 (Plane switch-over)
0x064  PLANE_LEFT_HI       RO     0            left bits of inputs 63 to 32
0x068  PLANE_DRAINED       RO     all ones     [o] local output o drained, bits at and above
                                               ``NUM_OUTPUTS`` read 0
====== =================== ====== ============ =================================================

Interrupt bits: [0] CRC_ERROR, [1] ECF_ERROR, [2] VIOLATION, [3]
EGRESS_OVERFLOW, [4] RAM_DOUBLE (fatal), [5] XCH_DOUBLE (fatal), [6]
SLOT_PHASE, [7] DRAIN_DONE, [8] DRAIN_ABORT, [9] CONTEXT_PARITY, [10]
PLANE_DRAINED.

Bits of ``PLANE_LEFT_LO`` and ``PLANE_LEFT_HI`` for inputs at or above
``NUM_INPUTS`` read 0. ``PLANE_DRAINED`` resets to the ``NUM_OUTPUTS`` low
bits set (0xFFFF at full size).

With ``ERR_INJECT[3]`` set, bit [23:16] of the next context word that the
arbiter of output [11:8] writes is flipped (bits [1] and [2] are ignored), so
that word fails its parity check at its next read.

Limit fields reset to 1 (``EG_LIMIT`` reads 0x01010101 and 0x00000001).
``VIOLATION_CAPTURE`` of a multicast violation holds output 0 and area 4.

Counters
~~~~~~~~

====== =================== =====================================================
offset name                counts
====== =================== =====================================================
0x100  CNT_CRC_ERROR       headers with a CRC error
0x104  CNT_DISABLED_INPUT  headers from disabled inputs
0x108  CNT_DISABLED_OUTPUT headers with a bit of a disabled output cleared
0x10C  CNT_MALFORMED       malformed headers
0x110  CNT_VIOLATION       credit violations
0x114  CNT_FENCE_DROP      arrivals to fenced crosspoints
0x118  CNT_ECF_ERROR       egress credit fields with a bad check
0x11C  CNT_EGRESS_OVERFLOW egress reports beyond the limit
0x120  CNT_RAM_SINGLE      corrected memory errors
0x124  CNT_RAM_DOUBLE      detected double memory errors
0x128  CNT_XCH_SINGLE      corrected exchange records
0x12C  CNT_XCH_DOUBLE      exchange records with a double error
0x130  CNT_SLOT_PHASE      slot strobes out of phase
0x134  CNT_MC_EMPTY        multicast headers with an empty filtered fan-out
0x138  CNT_CELLS_LOST      cells lost when a fenced crosspoint is reinitialized
0x13C  CNT_DRAIN_ABORT     drains aborted by the time-out
0x140  CNT_ARRIVALS        accepted cells
0x144  CNT_DEPARTURES      departures (retrieve commands)
0x148  CNT_CONTEXT_PARITY  arbiter context words read with a parity error
0x180  CNT_SHAPED[o]       per local output o, at 0x180 + 4 o, slots held back by
                           the shaping buckets alone (Rate shaping)
0x1C0  CNT_MARKED[o]       per local output o, at 0x1C0 + 4 o, egress headers sent
                           with cell valid and the mark set (Congestion marking)
0x200  CNT_CRC_INPUT[i]    per input i, at 0x200 + 4 i, CRC errors
0xB00  CNT_LOAN[o]         per local output o, at 0xB00 + 4 o, unicast departures
                           that returned a loan (Dynamic sharing)
0xB40  CNT_TAKE[o]         per local output o, at 0xB40 + 4 o, unicast departures
                           that took a credit back
0xB80  CNT_RECALL[o]       per local output o, at 0xB80 + 4 o, recalls that passed
                           their check
====== =================== =====================================================

Tables
~~~~~~

====== =================== ====== ===== =============================================
offset name                access reset fields
====== =================== ====== ===== =============================================
0x300  MC_AREA[i]          RW     0     at 0x300 + 4 i: [6:0] multicast area of row i,
                                        0 to MC_AREA_MAX
0x400  MC_LIMIT[i]         RW     1     at 0x400 + 4 i: [7:0] multicast credit limit
0x500  UC_LIMIT[o]         RW     1     at 0x500 + 4 o: [7:0] unicast credit limit of
                                        local output o
0x580  EG_LIMIT[o]         RW     1     at 0x580 + 8 o: [7:0] area 0, [15:8] area 1,
                                        [23:16] area 2, [31:24] area 3; at
                                        0x584 + 8 o: [7:0] multicast area
0x600  CLASS_MODE[o]       RW sh  0xFF  at 0x600 + 16 o: [c] class c strict
0x604  CLASS_MIN_BW[o]     RW sh  0     at 0x604 + 16 o and 0x608 + 16 o: one byte per
                                        class, in 1/256 of the destination's service
0x700  MARK[o]             RW sh  0     at 0x700 + 4 o: [7:0] class mask, [15:8]
                                        contention threshold C, [23:16] unicast
                                        backlog threshold K_u, [31:24] multicast
                                        backlog threshold K_m; 0 turns a threshold
                                        off
0x740  SHARE[o]            RW     0x100 at 0x740 + 4 o: [0] enable, [13:8] guarantee G,
                                        1 to XP_DEPTH / 4 (0 stores 1, a larger
                                        value stores XP_DEPTH / 4), [17:16] shift k
0x780  SHARE_LIVE[o]       RO     0x100 at 0x780 + 4 o: the sharing settings in use,
                                        fields as ``SHARE[o]``
0x800  FENCE[o]            RO     0     at 0x800 + 8 o (rows 31 to 0) and 0x804 + 8 o
                                        (rows 63 to 32): fenced crosspoints of output o
0x900  SHAPE[o][b]         RW sh  below at 0x900 + 32 o + 4 b, bucket b of local output
                                        o (0 port, 1 + s sub-port s): [16:0] rate, 0
                                        to 65,536 (a larger value written stores
                                        65,536), [20] enable, [31:24] depth
0x1000 WRR_WEIGHT          RW sh  1     weight of crosspoint (i, o) in byte
                                        (o * NUM_INPUTS + i) of the table
====== =================== ====== ===== =============================================

``sh`` marks a shadowed register. ``SUBPORT_MODE``, ``MC_AREA`` and
``PORT_EN`` change through the drain sequencer, and directly only as
described under Direct writes above. A direct change of ``MC_AREA[i]``
moves the fresh pointers of row i to the new area.

``SHAPE`` resets to 0x01010000 (disabled, rate 65,536, depth 1). A write
merges its byte strobes first and then stores a rate above 65,536 as
65,536. The register reads back the value stored, so a rate or depth of 0
reads 0 and counts as 1. Bits [19:17] and [23:21] are reserved and read 0.
Bits of ``SHARE`` outside its fields are reserved and read 0, and a write
merges its byte strobes before it clamps G. ``SHARE_LIVE`` changes as
described under Dynamic sharing.

The words of every table and per-input or per-output counter for inputs at
or above ``NUM_INPUTS`` or outputs at or above ``NUM_OUTPUTS``, the fourth
word of each ``CLASS_MODE`` block (0x60C + 16 o), offsets 0x14 to 0x1C of
each 32-byte ``SHAPE`` block and ``WRR_WEIGHT`` words past byte
``NUM_INPUTS * NUM_OUTPUTS - 1`` are not mapped. Both ``FENCE`` words of an
output below ``NUM_OUTPUTS`` are mapped, and their bits of rows at or above
``NUM_INPUTS`` read 0.

The C register header for software is ``sw/rdg_regs.h``.

Split build: the link registers, counters and interrupt bits and the split
fields of ``CONFIG`` and ``STATUS`` are listed under Split across two chips
(Registers of the split build).

Chip top
--------

``rdg_chip`` holds four instances with group straps 0 to 3. It broadcasts
the header channels and the slot strobe to all four, collects the store
commands of each instance (``NUM_GROUPS * NUM_INPUTS`` store command ports;
row i of instance g is at index ``g * NUM_INPUTS + i``), the retrieve commands and egress headers of each
output port (port p from instance p / NUM_OUTPUTS), and registers the
exchange buses once. Its APB slave has an 18-bit address, and bits 17:16
select the instance. ``irq_o`` is the OR of the four interrupts.

Split build: the chip top is ``rdg_chip_split``, which holds four halves and
the link registers (Split across two chips, Split chip top).

Ports of rdg_cicq
-----------------

================== ====== ======================================= ===================================
port               dir    type                                    meaning
================== ====== ======================================= ===================================
clk_i              in     logic
rst_ni             in     logic
group_id_i         in     logic [1:0]                             group strap
slot_sync_i        in     logic                                   phase 0 strobe
hdr_valid_i        in     logic [NUM_INPUTS-1:0]                  header channels
hdr_i              in     cell_header_t [NUM_INPUTS-1:0]
egress_field_i     in     egress_field_t [NUM_INPUTS-1:0]
store_cmd_o        out    store_cmd_t [NUM_INPUTS-1:0]
retrieve_cmd_o     out    retrieve_cmd_t [NUM_OUTPUTS-1:0]
egress_valid_o     out    logic [NUM_OUTPUTS-1:0]                 cell valid of the egress header
egress_hdr_o       out    egress_header_t [NUM_OUTPUTS-1:0]        33 bits each
xch_o              out    xch_bus_t
xch_i              in     xch_bus_t [2:0]
paddr_i            in     logic [15:0]                            APB4
psel_i, penable_i, in     logic
pwrite_i
pwdata_i           in     logic [31:0]
pstrb_i            in     logic [3:0]
pprot_i            in     logic [2:0]                             ignored
prdata_o           out    logic [31:0]
pready_o           out    logic
pslverr_o          out    logic
irq_o              out    logic                                   level interrupt
================== ====== ======================================= ===================================

``rdg_chip`` has the same ports, with ``NUM_GROUPS * NUM_INPUTS`` store
commands, ``NUM_PORTS`` retrieve commands and egress headers, no exchange
ports, no group strap and an 18-bit ``paddr_i``.

Split build: ``rdg_cicq`` has the ports ``half_i``, ``xch_far_i``,
``link_o`` and ``link_i`` in addition (Split across two chips, Split chip
top).

Unit interfaces
---------------

This part is internal to the instance. It fixes the records that pass
between units and the phase in which each is valid, so that the units can be
built and tested apart. The types are in ``rdg_pkg``. Every unit gets
``clk_i``, ``rst_ni``, the one-hot phase ``phase_i[7:0]`` and ``aligned_i``
from ``rdg_slot_timer``. A record "valid during phase k" comes from a
register and is read at the clock edge that ends phase k. While the instance
is unaligned the valid bit of every record between units is low. In a
waiting clock every bit of ``phase_i`` is low, no record is valid and every
register that carries slot work holds its value. A record that changes "at a
slot boundary" changes at the end of a phase 7 clock, so the waiting clocks
after it already show the new value, and no unit samples it before the next
phase 0.

=================== ==================== ======================= ============= ==========================
from                to                   record                  valid during  content
=================== ==================== ======================= ============= ==========================
rdg_slot_timer      all units            phase, aligned          every clock   one-hot phase, or zero in
                                                                               a waiting clock
rdg_hdr_rx          rdg_qm               arrival_t [NUM_INPUTS]  7             checked, filtered cells
rdg_hdr_rx          rdg_ecrd             egress_report_t         7             good egress fields of
                                         [NUM_OUTPUTS]                         the local outputs
rdg_hdr_rx          rdg_icrd, rdg_mcam   immediate [NUM_INPUTS]  7             empty multicast fan-out
rdg_mcam            rdg_icrd             immediate [NUM_INPUTS]  7             fenced fan-outs and reinit
                                                                               records, ORed with the
                                                                               header receiver's
rdg_mcam            rdg_qm               mc_alloc_t              7             multicast address of the
                                         [NUM_INPUTS]                          row's arrival
rdg_qm              rdg_dsc              store_cmd_t             0 (slot t+1)  accepted cells
                                         [NUM_INPUTS]
rdg_qm              rdg_oarb             nonempty [o][i][q],     every clock   flags, read at phase 0
                                         fence [o][i]
rdg_ecrd            rdg_oarb             area_credit [o][a]      every clock   area has credit, read at
                                                                               phase 0
rdg_oarb            rdg_qm, rdg_mcam     pick_t [NUM_OUTPUTS]    1             destination and class of
                                                                               the slot's decision, for
                                                                               lookups beside the
                                                                               context read
rdg_oarb            rdg_ecrd, rdg_icrd,  decision_t              4             one decision per output
                    rdg_mcam             [NUM_OUTPUTS]
rdg_oarb            rdg_qm               decision_t              4             the same decision, one
                                         [o][NUM_BANK_GROUPS]                  register copy per queue
                                                                               bank of column o
rdg_qm              rdg_mcam             mc_head_t [o][i]        2 (until the  head address of the
                                                                 next 1)       multicast queue of the
                                                                               picked class, valid when
                                                                               it is non-empty and not
                                                                               fenced
rdg_mcam            rdg_icrd             mc_record_t             4 (not from   release records of the
                                         [NUM_OUTPUTS]           a register)   slot's departures and
                                                                               deferred and reinit ones
rdg_oarb            rdg_csr              context_parity          one clock     a context word read with
                                         [NUM_OUTPUTS]                         a parity error
rdg_csr             rdg_oarb             inject_t                every clock   ``ERR_INJECT`` with [3]
rdg_csr             rdg_oarb             shape_cfg_t             every clock   live ``SHAPE`` settings of
                                         [o][NUM_BUCKETS]                      the output, change at a
                                                                               slot boundary
rdg_oarb            rdg_csr              shaped [NUM_OUTPUTS]    one clock     a slot held back by the
                                                                               buckets alone
rdg_csr             rdg_oarb, rdg_qm,    mark_cfg_t              every clock   live ``MARK`` settings,
                    rdg_mcam, rdg_ehb    [NUM_OUTPUTS]                         change at a slot
                                                                               boundary
rdg_mcam            rdg_ehb              mc_backlog              7             multicast backlog compare
                                         [NUM_OUTPUTS]                         of the slot's decided row
rdg_ehb             rdg_csr              marked [NUM_OUTPUTS]    one clock     a header sent with the
                                                                               mark
rdg_drain           rdg_oarb             clear [NUM_OUTPUTS]     0 (slot A)    contexts of the output
                                                                               become not valid
rdg_qm              rdg_dsc, rdg_ehb,    dequeue_t               7             the departing cell and its
                    rdg_ecrd             [NUM_OUTPUTS]                         address
rdg_icrd            rdg_fcx              xch_records_t           4             this slot's own records
rdg_fcx             rdg_icrd             xch_records_t [4]       7             own (index 0) and peers'
                                                                               records, decoded
rdg_icrd            rdg_ehb              credit_update_t         2             update for the local input
                                         [NUM_OUTPUTS]                         of each local output
rdg_dsc             ports                store, retrieve         1, 3
rdg_ehb             ports                egress headers          3
rdg_csr             all units            configuration           every clock   live copies
all units           rdg_csr              event vectors           one clock     one bit per event and
                                                                               unit index, counted
rdg_csr             rdg_drain            drain_req_t             one clock     a DRAIN_REQ write that
                                                                               was accepted
rdg_drain           rdg_csr              drain_req_t (apply)     0             new setting of one port
                                                                               for its live register
rdg_drain           rdg_csr              done, abort             one clock     request finished
rdg_drain           rdg_csr              status                  every clock   DRAIN_STATUS fields,
                                                                               queue full
rdg_hdr_rx          rdg_drain            crc_error [NUM_INPUTS]  one clock     as to rdg_csr
rdg_drain           rdg_icrd             drain_scope_t (revoke)  0             control record of the
                                                                               slot
rdg_drain           rdg_icrd             drain_scope_t (grant)   0 (slot A,    live domains of the set
                                                                 and A + 1)    to grant from the next
                                                                               slot on
rdg_icrd            rdg_drain            grant_busy              every clock   grants outstanding
rdg_drain           rdg_oarb, rdg_hdr_rx flush [NUM_OUTPUTS]     every clock   changes at a slot
                                                                               boundary
rdg_drain           rdg_qm, rdg_mcam     reinit [o][i]           7 (slot A)    crosspoints to
                                                                               reinitialize
rdg_drain           rdg_ecrd             reload [NUM_OUTPUTS]    0 (slot A)    unicast areas wait for
                                                                               an empty report
rdg_ecrd            rdg_drain            uc_idle [NUM_OUTPUTS]   every clock   every unicast area at its
                                                                               limit
rdg_qm              rdg_drain            nonempty, fence         every clock   as to rdg_oarb
rdg_mcam            rdg_drain            records_pending         7             reinit and deferred
                                         [NUM_INPUTS]                          release records of the
                                                                               row not yet on the
                                                                               exchange
rdg_icrd            rdg_qm, rdg_mcam     occ_query_t             0             crosspoint to look up
rdg_qm              rdg_icrd             occupancy [4]           3             unicast area counts of the
                                                                               crosspoint
rdg_mcam            rdg_icrd             occupancy               3             live addresses of the row
rdg_qm              rdg_csr              cells_lost [NUM_BANKS]  one clock     cells of fenced
                                                                               crosspoints reinitialized
rdg_csr             rdg_qm, rdg_icrd     share_cfg_t             every clock   SHARE_LIVE, changes at an
                                         [NUM_OUTPUTS]                         apply or while the output
                                                                               is disabled
rdg_csr             rdg_drain            share_pending           every clock   SHARE differs from
                                         [NUM_OUTPUTS]                         SHARE_LIVE
rdg_csr             rdg_qm               recall_idle,            every clock,  RECALL_IDLE, and a write
                                         recall_idle_write       one clock     of it
rdg_qm              rdg_oarb             share_flags_t [o][i][s] phases 2 to 1 lend and take-back flags,
                                                                               change only at the end of
                                                                               phase 1
rdg_icrd            rdg_qm               ctrl_record_t           4             own control record of the
                                                                               slot
rdg_qm              rdg_drain            recall_t                0             domain of the next recall,
                                                                               valid when it passed its
                                                                               check
rdg_drain           rdg_qm               recall_taken            0 (one clock) a recall starts with the
                                                                               offered domain
rdg_icrd            rdg_csr              loan, take              one clock     departures with two
                                         [NUM_OUTPUTS]                         credits or none
rdg_drain           rdg_csr              recall [NUM_OUTPUTS]    one clock     a recall passed its check
rdg_hdr_rx          rdg_oarb             all_left                7             every enabled input left
                                                                               after the slot's headers
rdg_hdr_rx          rdg_csr              left [NUM_INPUTS]       every clock   left bits, change at the
                                                                               end of phase 6
rdg_oarb            rdg_ehb, rdg_csr     drained [NUM_OUTPUTS]   every clock   change at the end of phase
                                                                               7 of an aligned slot
=================== ==================== ======================= ============= ==========================

Sharing between units. Allocations change at the end of phase 7, in the
clock in which the area counters take the slot's departures, so the
allocations of phase 7 are checked against the allocation at the start of
the slot. The queue bank evaluates the departing and the granted crosspoint
and every crosspoint of an apply reset in phases 0 and 1 of the next slot,
and the flags change at the end of phase 1. The arbiter copies the flags of
the decided row and sub-port into ``decision_t.lend`` and ``take``, which
are low for a multicast decision and at a crosspoint that does not share.
The ingress credit manager sets ``loan`` on the record of a decision with
lend, makes no record for one with take, and counts both. The bank takes the
outcome of its departure from the decision's flags and the grants and
revokes from the instance's own control record of phase 4. The bank and the
ingress credit manager both take G from ``rdg_pkg::share_guarantee`` of the
live settings, so the allocation that a grant sets in the bank and the
amount it carries agree. The drain sequencer sends a recall's revoke and
grant as a ``drain_scope_t`` of scope domain, and ``recall_taken`` moves
the recall pointer past the offered domain.

The queue manager clears the non-empty flag of the decided queue at the end
of phase 4 when its last-cell flag is set, and it refreshes the last-cell
flags of that queue before phase 0 of the next slot. The egress credit
tracker counts the decided cell at the end of phase 4. The arbiter therefore
sees both at its next sampling. Arrivals set their flags at the end of phase
7. The occupancy decrement and the free-list push of a departure in slot u
take effect at the end of phase 7 of slot u, after the allocations of that
phase.

Multicast records of a departure in slot u go on the exchange in slot u,
and immediate releases found at phase 7 of slot t in slot t + 1. ``rdg_mcam``
reads the head addresses of the picked class of every row at phase 2, finds
by phase 3 for every row whether its head copy would be the last one, and
selects the decided row's answer during phase 4. The records it hands to
``rdg_icrd`` in that phase are therefore the one record between units that
is not taken from a register. Their row field is valid whether or not the
valid bit is set, and the exchange encoder codes the row early and applies
the valid bit last. The fan-out bits of the slot's departures clear at the
end of phase 5.

A decision with ``discard`` set comes from a flush. The queue manager
dequeues the cell and frees its location, the multicast address manager
clears its fan-out bit and the ingress credit manager makes its record as
for any departure, but the egress credit tracker does not count it, the
data-slice command unit gives no retrieve command and the egress header
builder sends an idle header. The top gives the header receiver
``output_enable & ~flush`` as the output enables.

Marking between units. The arbiter sets ``decision_t.contended`` when C is
not 0 and the popcount of the registered eligible rows of the chosen
destination and class is at least C. Those rows come from the phase 0
sample, in which the chosen destination is open, so the popcount is N. The
queue bank copies ``contended`` into ``dequeue_t``, sets ``dequeue_t.last``
to the queue's last-cell flag as the decision found it, and sets
``dequeue_t.uc_backlog`` for a unicast cell that is not last when K_u is not
0 and its area count, read before the allocations and the occupancy
decrement at the end of phase 7, is at least K_u. The multicast address
manager keeps one count per (row, output) of the set fan-out bits. It
changes in exactly the clocks in which those bits change (arrival, departure,
flush discard, reinit), and an assertion compares every count with the
popcount of its bits. For each output it selects the decided row's count
before the departures clear their bits at the end of phase 5, and
``mc_backlog[o]`` is set, valid during phase 7, when K_m is not 0 and that
count is at least K_m. The header builder takes the departure at the end of
phase 7, with the class mask live in that slot, and marks it when its class
is in the mask and ``contended`` is set, or the cell is not last and
``uc_backlog`` (unicast) or ``mc_backlog`` (multicast) is set.

Plane switch-over between units. The header receiver updates the left bits
and registers ``all_left`` at the end of phase 6 of every aligned slot, as
the AND over the inputs of a left bit or a clear input enable, with the bits
and enables of that slot's headers. Each arbiter keeps the column-empty
result of its phase 0 sample through the slot and sets its drained bit at
the end of phase 7 from it and ``all_left``. The header builder reads the
drained bit when it builds the next slot's header at the end of phase 2, and
puts it into bit 31 when that header is idle.

The occupancy lookup answers with the counts before the departures of the
slot. The unicast areas are the crosspoint's area counters (area 0 alone in
port mode). The multicast count is the row's live addresses before the
departures of the slot plus its deferred and reinit release records not yet
on the exchange, where a record that goes on the exchange in this slot counts
as free. A grant sent in slot u is the domain's limit minus that occupancy,
plus one when the decision of slot u of the same output departs from the
same unicast domain, so that it equals the limit minus the occupancy after
the departures of slot u. A multicast release of the looked-up row in slot u
is deferred, so it reaches the interface after the grant.

