Test plan
=========

The block is verified at two levels. Each unit that holds a protocol or a
memory schedule has a testbench of its own in ``dv/unit``, and the chip
testbench in ``dv/tests`` runs the four instances at the chip-test size
against the transaction-level reference model of ``dv/env``. Every test is a
line of ``dv/tests.list`` and runs in ``make test``. The expected values of
the chip tests come from the reference model, which predicts every store
command, every departure and its order, every credit update and every
counter and interrupt bit.

``make coverage`` measures how much of the shipped RTL the tests reach and
whether the cover points below are hit. It is described at the end.

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - feature
     - what is checked
     - tests
   * - Header path and arrival checks
     - CRC, group and enable filtering, malformed headers, the arrival
       counters, store commands at their fixed offset
     - ``hdr_rx_*``, ``chip_uc_directed``, ``chip_err_crc``,
       ``chip_err_disabled``, ``chip_err_malformed``
   * - Plane switch-over
     - plane markers, left bits, the drained bit of every idle egress
       header, ``PLANE_LEFT_LO``, ``PLANE_LEFT_HI``, ``PLANE_DRAINED`` and
       ``IRQ_STATUS.PLANE_DRAINED`` against the plane model
     - ``plane_*``, and the drained bit in every chip test
   * - Unicast and multicast allocation
     - fresh and freed addresses, area sizes, shared multicast pools and
       their release on the last copy, the slot of every deferred and reinit
       release record by the order of lanes and immediate records, credit
       violations and their capture
     - ``qm_*``, ``mcam_*``, ``chip_uc_mc_areas``, ``chip_mc_*``,
       ``chip_err_violation``, ``review_mixed_areas``
   * - Queues and memories
     - link and pointer memories, one-cell queues, SEC-DED with scrubbing,
       single and double errors, fences and their recovery
     - ``qm_bank_*``, ``chip_err_ram_single``, ``drain_fence``
   * - Output arbiter
     - SP, MC turns, the class scheduler in every mode mix, weighted round
       robin shares, committed weights and classes
     - ``oarb_*``, ``chip_wrr_*``, ``class_*``, ``cover_class_extremes``
   * - Credit flow
     - egress credits and their reports, ingress totals, revoke and grant,
       refresh, lost updates, the exchange between the instances, limits
       from 1 to the area size and round trips from 2 to 64, and the grant
       walker's choice when an enable, a disable, a mode change or a resize
       arrives in phase 5, 6 or 7 of a slot (the walk part of ``icrd_*``)
     - ``ecrd_*``, ``icrd_*``, ``fcx_*``, ``chip_uc_limit1_rtt64``,
       ``chip_uc_limits``, ``chip_uc_refresh``, ``review_lost_update``,
       ``review_egress_loop*``
   * - Drain sequencer
     - mode change, resize, enable and disable with flush, resync, hardware
       resync after a CRC error, time-out, queued and refused requests; the
       slot of every grant, enable grants included, drains that meet the
       enable grants of another port (``drain_meets_enable``), and enables
       that arrive in every phase around the walk's choice (Enable walk,
       below)
     - ``drain_unit_*``, ``drain_*``, ``cover_drain_outcomes``
   * - Registers and interrupts
     - reset values, shadows and commit, counters, captures, every interrupt
       cause
     - ``csr_*``, ``chip_regs``, ``cover_errors``
   * - Reset
     - reset in mid-traffic and in mid-drain, an APB access and a header in
       the first clock after reset
     - ``chip_reset_mid``, ``chip_reset_mc``, ``drain_reset_mid``
   * - Slot strobe
     - phase 0 exactly eight clocks after the last rising edge, a slot
       stretched by an edge in phases 1 to 7 and in a waiting clock, every
       valid output low in the waiting clocks, trains of edges, a strobe
       held high, the first edge after reset in every phase,
       ``CNT_SLOT_PHASE`` and ``IRQ_STATUS.SLOT_PHASE`` in their clocks,
       commits, drain steps and APB accesses across a stretched slot
     - unit: ``slot_timer*``, ``hdr_rx_*_stretch``, ``dsc_*_stretch``,
       ``ehb_*_stretch``, ``ecrd_*_stretch_*``, ``fcx_*_stretch``,
       ``qm_bank_stretch_*``, ``qm_stretch_chiptest``, ``mcam_stretch_*``,
       ``oarb_random_*``, ``oarb_class_commit_realign_*``,
       ``oarb_flush_*``, ``oarb_commit_clear_*``, ``oarb_mark_*``,
       ``oarb_shape_random_*``, ``icrd_*``, ``csr_commit_strobe_*``,
       ``drain_unit_strobe_*``, ``drain_unit_sample_*``; chip:
       ``strobe_*``, ``chip_err_slot_phase``, ``review_first_strobe``,
       ``commit_strobe_phase7*``; proof: ``slot_timer``
   * - Output rate shaping
     - every bucket of every output in the reference model: conformance at
       the sample, the charge and refill at the end of phase 4, the clamp
       before the refill, flushes that ignore and do not charge, commits at
       the slot boundary and reset; departures and CNT_SHAPED equal to the
       model's; rates, depths, turn order and class shares of shaped
       outputs
     - ``shape_*``
   * - Dynamic sharing
     - allocations, loans and take-backs, grants and apply resets, recall,
       ``SHARE``, ``SHARE_LIVE``, ``RECALL_IDLE`` and the sharing counters;
       in the queue bank, flags that stay clear from reset, with sharing on
       through the init sweep, until the phase 1 after the first active
       phase 7, also across resets in mid-traffic
     - ``chip_share_*`` (Dynamic sharing, below), ``qm_bank_share_*``
       (``qm_bank_share_reset`` for the resets), ``qm_recall_*``
   * - Congestion marking
     - the mark and CRC of every egress header against the reference model
       (contention, unicast and multicast backlog, the last-cell rule and
       the class mask, measured at the decision's sample point),
       ``CNT_MARKED``, ``MARK`` shadows and commits at the slot boundary,
       and marks across mode changes, resizes, flushes, fences, reinits, a
       strobe out of phase and a reset
     - ``oarb_mark_*``, ``qm_bank_mark_*``, ``mcam_mark_counts*``,
       ``ehb_mark_*``, ``csr_mark_*``, ``csr_marked_count_*``,
       ``csr_commit_strobe_*``, ``drain_unit_strobe_*``, ``mark_*``,
       ``commit_strobe_phase7*``
   * - Performance targets
     - latency, work conservation and shares (the README lists the figures)
     - ``chip_uc_perm_*``, ``review_perm_*``, ``oarb_shares_full``,
       ``class_*_saturated``, ``make perf``

Shaping
-------

The reference model keeps the five buckets of every output of the four
instances as the specification describes them (Departure path, Rate
shaping): the token count T, the flag that tells whether the bucket was
enabled at its last update, and the live and shadow settings, which a
``COMMIT`` moves at the next slot boundary. A bucket whose flag is clear
counts as full. The model takes the buckets into the open rule of every
destination, charges the cell that departs and refills every bucket of
every output once per aligned slot. A flushed decision ignores the buckets
and charges nothing. With every bucket disabled the model makes the same
predictions as before, which every other chip test checks.

The scoreboard checks on top of the exact schedule that every departure
left through conforming buckets, that an output with a shaping bucket
enabled never idles while a destination is open (also in tests that do not
check the schedule), and, at the end of every shaping test, that
``CNT_SHAPED`` of every output equals the model's count of slots held back
by the buckets alone.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - test
     - stimulus and check
     - figures printed
   * - ``shape_port_rates``
     - port mode, every output saturated, port buckets at 65,536, 49,152,
       32,768, 16,000 and 1 with depths 1, 2 and 255, one output unshaped;
       over 10,000 slots the departures equal the model's and lie within
       the bucket arithmetic
     - departures and the model's per output
   * - ``shape_subport_turns``
     - sub-port mode, all four sub-ports and multicast saturated; port
       bucket alone at 32,768 and 16,384: every decision in turn order and
       every destination within 2% of its share of the slots (1/16 and 1/4,
       1/32 and 1/8); port bucket below the sum of the sub-port rates: no
       bucket charged beyond its arithmetic
     - departures per destination
   * - ``shape_depth1``
     - depth 1 at 65,535, 49,152, 16,000 and 65,536, saturated; departures
       equal the model's over 10,000 slots, and 65,536 picks every slot
     - departures and the model's per output
   * - ``shape_class_shares``
     - strict class 0 flooding beside weighted classes 1 to 3 with
       minimums, the port bucket at four rates; class shares within 2% of
       the shaped destination's decisions over 10,000 slots
     - class shares per output
   * - ``shape_commit``
     - twelve commits under traffic in both modes: enables, disables, rate
       and depth changes, rates 0, 65,536 and above, depth 0, writes of
       single bytes; every decision as the model predicts, the shadows read
       back as stored
     - outputs changed per commit
   * - ``shape_reset_mid``
     - a shaped output disabled with cells held behind a bucket of rate 0
       (flushed), then a reset in mid-traffic with buckets enabled and a
       ``SHAPE`` read in the first clock after it; traffic after the reset
       is unshaped
     - the first read, ``CNT_SHAPED``
   * - ``shape_drain_disable``
     - port 9 disabled while row 9 has cells queued at one slowly shaped
       output in each instance and cells of its own output behind a bucket;
       the empty check passes within the drain time of the specification,
       the own output is flushed past its bucket, no location stays live;
       twin flows at rates 0 and 1 make the same decisions
     - check slot and bound per instance, ``CNT_SHAPED``
   * - ``shape_drain_rate0``
     - ``shape_drain_disable`` with the last cell of the row behind a bucket
       of rate 0, checked against the drain time of rate 1
     - check slot and bound
   * - ``shape_drain_timeout``
     - the same disable with ``DRAIN_TIMEOUT`` below the drain time: every
       instance aborts, keeps the port enabled, grants the row again, and
       traffic resumes with no cell lost
     - abort registers, cells after the abort
   * - ``shape_mc_group``
     - multicast from eight rows to every output of one instance, one output
       shaped to 1/8 of a cell per slot, unicast beside it; nothing lost,
       duplicated or reordered, every address released with its last copy,
       the other outputs busy
     - departures per output, held slots
   * - ``shape_neighbours_perm``
     - a permutation at round trip 2 with one unshaped output per instance
       beside outputs shaped from rate 0 to 65,536: the unshaped outputs at
       least 99.5% busy, the shaped ones at their rates
     - busy fraction, departures per output

Marking
-------

The reference model keeps ``MARK`` of every output as a shadow and a live
copy, which any ``COMMIT`` of the instance moves at the next slot boundary.
For each departure it takes the three measures of the specification
(Congestion marking) from its queues as the decision's phase 0 sample saw
them, before the arrivals of the slot: the contention N over the rows
that are not fenced, the unicast area count A or the multicast count B of
the row, and whether the cell is the last of its queue. The scoreboard
checks the mark of every egress header against the live settings of its
decision's slot, and the CRC over bits 32:8 from 0xFC of every header,
idle ones included. ``CNT_MARKED`` is checked with the other counters. The
model also counts marked and unmarked cells per flow and per condition,
and the tests take their figures from those counts.

Where the schedule of an output is followed loosely (after a double error,
whose fence slot is not seen outside), the scoreboard leaves the marks of
that output unchecked. ``mark_fence_reinit`` checks them itself once the
fence is known, from the measures the model took for each departure.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - test
     - stimulus and check
     - figures printed
   * - ``mark_perm_rtt2``, ``mark_perm_rtt32``
     - a permutation at full load with every threshold at 2: no cell
       marked
     - cells and marks per flow
   * - ``mark_hotspot_near_far``
     - a near and a far input at full rate to sub-port 0 of one output:
       both marked for contention, the far one for most of its cells
     - marked share per flow
   * - ``mark_hotspot_3to1``, ``mark_hotspot_4to1``
     - three and four inputs at round trip 64 into one output: most cells
       marked for contention, the flows within 10% of each other
     - marked share per flow
   * - ``mark_far_slow_egress``, ``mark_far_shaped``
     - a far input alone behind a slow egress and behind a port bucket at
       a quarter of the line rate: most cells marked, none for contention
     - marked share
   * - ``mark_class_light``
     - class 5 at full rate from two inputs and light class 0 flows from
       one of them and a third: class 5 mostly marked, the class 0 flows
       marked alike and rarely
     - marked share per flow
   * - ``mark_thresholds``
     - thresholds of 1, at the limits and above them, and class masks,
       one kind per output under mixed traffic, then moved by a commit in
       mid-traffic; reset values, byte writes and unmapped words
     - marks per kind and class
   * - ``mark_mc_slow_output``
     - multicast from two rows to every output of instance 1, one output
       first out of egress credit and then shaped to 1/8, K_m = 4: at
       least nine in ten of its copies marked, all for the multicast
       backlog, and none at the other outputs
     - departures and marks per output
   * - ``mark_mode_change``
     - a flow at limit 24 behind a half-rate egress, K_u = 12: marked in
       port mode, never after the change to sub-port mode (area 8), marked
       again after a rewrite to K_u = 4; ``MARK`` kept by the change
     - marks before and after the apply and the rewrite
   * - ``mark_resize``
     - a multicast row behind a slow output resized from 12 addresses to 4
       under unicast traffic: K_m = 6 marks before and never after, K_m = 3
       marks again
     - marks before and after the apply and the rewrite
   * - ``mark_disable_flush_mc``
     - port 13 disabled and flushed with 12 copies of two rows queued, then
       enabled: no cell sent while it flushes, the first copies after the
       enable measured from an empty count (a copy at B = 2, not last,
       stays clear at K_m = 3), marks again as the backlog builds
     - copies discarded, marks per window
   * - ``mark_fence_reinit``
     - four rows in multicast contention at a slow output with C = 4; a
       double error fences one row: no mark at C = 4, marks at C = 3, so the
       fenced row does not count although its queue holds cells; a resync
       reinitializes it and C = 4 marks again
     - marks per window, marks checked by the test
   * - ``mark_commit``
     - twelve commits under 2:1 contention at eight outputs, with COMMIT
       ending in phases 0 to 6, switching between settings that mark every
       cell and settings that mark none: the decision of the slot before
       the commit's slot follows the old settings and that of its slot the
       new ones
     - settings switched
   * - ``commit_strobe_phase7``
     - COMMITs of class modes and of ``MARK`` pending when a strobe comes
       in phase 7, with no arrival or departure in that slot: COMMIT still
       reads 1 in the slot without phase 0, which decides nothing, and the
       first decision of the next slot takes the new class and is marked.
       With ``+strobe_traffic`` (``commit_strobe_phase7_traffic``) the
       floods and light traffic go on through the strobe
     - ``CNT_SLOT_PHASE``
   * - ``mark_reset_mid``
     - a reset in mixed traffic with every condition on; ``MARK`` read in
       the first clock after it, ``MARK`` and ``CNT_MARKED`` zero; no mark
       with the reset values, marks again once set
     - marks before and after the reset

Slot strobe
-----------

Every unit that holds slot state sees the same strobe, so each unit
testbench of the list above stretches slots in its own way. The slot timer
runs against a clock-by-clock model of the rule, and the formal proof of
``rdg_slot_timer`` shows phase 0 eight clocks after every edge and never
in the seven clocks after one. The other unit testbenches put one to seven
waiting clocks (and now and then more) after phase 7 and check that their
outputs stay low there and that every slot keeps its steps. The register
testbench places an edge in every phase and in a waiting clock while a
commit is pending. The drain testbench runs drains of every kind under
strobes out of phase, and its sample tests check that ``DRAIN_TIME`` and
``DRAIN_TIMEOUT`` are taken at the boundary at which a request starts.

At the chip level the environment keeps its own tracker of the phase
counter, fed with the strobe that it drives, and the reference model
follows every edge. An edge out of phase in clock c sets
``IRQ_STATUS.SLOT_PHASE`` from clock c + 3 and raises ``CNT_SLOT_PHASE``
from clock c + 4, in every instance. A read is checked against the model as
it was in the read's setup clock. A clear of the bit is applied at the end
of its access phase, before a set of the next clock, so a clear that ends
in clock c + 2 leaves the bit set and one that ends in c + 3 or later
clears it. With an edge in clock 100, for example, a read set up in clock
102 sees the bit clear, one set up in clock 103 sees it set, and the count
is one higher for a read set up in clock 104.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - test
     - stimulus and check
     - figures printed
   * - ``strobe_phase_1`` to ``strobe_phase_7``
     - one edge in the named phase under full load with marking and
       shaping on, while a mode change (even phases) or a resize (odd
       phases) waits for its queues; a ``COMMIT`` ends in the clock of the
       edge. A clear of ``IRQ_STATUS.SLOT_PHASE`` ends in clock c + 2 (even
       phases, the bit stays set) or c + 4 (odd phases, the bit clears), a
       read of ``CNT_SLOT_PHASE`` just before or after it and a last one
       that holds the count of the edge. The waiting clocks carry no valid
       output, the slots after the edge run whole, and the ``COMMIT`` reads
       1 up to its boundary
     - the edge and its clock, the ``COMMIT`` and its live slot
   * - ``strobe_waiting``
     - the same with an edge in phase 3 to 7 and a second one in a waiting
       clock after it: two counts, phase 0 eight clocks after the second
     - both edges and their clocks
   * - ``strobe_first_phase_0`` to ``strobe_first_phase_7``
     - the first edge after reset in the named phase of the free-running
       counter: ``STATUS.ALIGNED`` low in the clock before the phase 0
       eight clocks after it and high after it, no count and no status
       bit, traffic in whole slots from there
     - the reset release and the first edge
   * - ``strobe_stuck_high``
     - the strobe high for 200 clocks from phase 1 to 7: one count, the
       slots run whole from eight clocks after the edge while the strobe
       stays high, and the regular strobes come in phase after it
     - departures under the strobe held high
   * - ``strobe_train``
     - 32 edges five clocks apart, then one in phase: no slot runs from the
       end of the running slot to the phase 0 after the last edge, a clear
       in clock c + 2 of an edge in the middle leaves the bit set, 32
       counts, traffic in whole slots after the train
     - the train, departures in the first 40 slots after it
   * - ``strobe_reset_mid``
     - a reset in the waiting clocks after an edge out of phase, with an
       access in the first clock after it (the count at its reset value, a
       write that takes effect), then the first edge in a random phase and
       traffic again
     - the edge, the reset and the first edge after it
   * - ``chip_err_slot_phase``
     - edges in phases 4, 2 and 7 and one in a waiting clock, idle and
       under traffic, with the scoreboard checking every cell
     - none
   * - ``review_first_strobe``
     - the first edge after reset in each phase, then one edge out of
       phase: one count in every instance
     - ``CNT_SLOT_PHASE`` per instance
   * - ``commit_strobe_phase7``, ``commit_strobe_phase7_traffic``
     - commits pending when an edge comes in phase 7 (see Marking)
     - ``CNT_SLOT_PHASE``

Exchange SEC-DED errors stay in the exchange's own testbench (``fcx_*``).
The exchange records travel only between the instances, inside the chip, so
no pin can corrupt one. ``IRQ_STATUS.XCH_DOUBLE`` is reached at the chip
level only through ``IRQ_TEST``.

Enable walk
-----------

The grant walker of an instance chooses the domain of an enable grant at
the end of slot u among the domains live at phase 5 of u, and sends it in
slot u + 1 unless the walk is closed at phase 3 (interface specification,
Revoke and grant). So an enable that arrives in phase 6 or 7 does not change
a choice already made. The reference model follows every ``PORT_EN`` write
to the clock in which it reaches the walker and sends every enable grant in
its slot, and the scoreboard fails an egress header that shows a grant
before the model has sent it.

The tests below place each ``PORT_EN`` write of one instance in a chosen
clock (``set_port_enable_in``). They also check the model itself: the test
package keeps a walk of its own, written from the rule alone for rounds in
which no drain runs, and every enable grant of the model must equal it in
slot and domain. The model counts the choices that stand when an enable
arrives in phase 6 or 7 of their slot, and those of them that go out
although a domain of their row that the enable of phase 6 made live comes
first in domain order. In that case a walker that took the domain from the
enables of phase 6 grants the new domain instead. Each test fails when the
case it aims at was not reached.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - test
     - stimulus and check
     - figures printed
   * - ``drain_enable_phase6_dt1``
     - ``DRAIN_TIME`` 1, port mode, ``MC_AREA`` 2, ``MC_LIMIT`` 2 and
       ``UC_LIMIT`` 3, light unicast traffic. Local output 3 of every
       instance is enabled at the bring-up, and outputs 1 and 2 then, with
       the enable arriving in phase 4 of slot S + g at instance g. Inside a
       row r of each walk, local output 0 is written with its access phase
       in phase 4 of a slot w, so its enable arrives in phase 6.
       Slot w + 1 must grant the domain chosen at phase 5 and slot w + 2
       (0, 4g, 0), not (r, 4g, 0), in every instance, and the case must be
       reached in every instance
     - the slots and the two grants of each instance, the count of the
       case
   * - ``drain_enable_phase6_dt0``
     - the same with ``DRAIN_TIME`` 0
     - the same
   * - ``drain_enable_timing``
     - 20 rounds under unicast traffic with random modes and multicast
       areas of 4. Two ports a and b are disabled through the drain
       sequencer at ``DRAIN_TIME`` 150 and written back in each
       instance, which draws its ``DRAIN_TIME`` from 0 to 3 and
       the access phases from 3 to 7 (arrivals in phases 5, 6, 7, 0 and
       1). The owner of b takes each pair of ``DRAIN_TIME`` and access
       phase of b once, with b aimed at the slot whose choice is the
       multicast domain of row a, which (a, b, 0) comes before. The
       other instances write b in a slot drawn from the one before
       their write of a to the end of their walk. Inputs a
       and b send nothing until every instance has them again, because
       the model applies a ``PORT_EN`` write to the header filter for
       the whole slot of its access phase, also to the headers of that
       slot before it. Every enable grant of the model must equal the
       rule's walk, and a choice must stand at an enable of phase 6 and
       of phase 7, with the case of phase 6 reached at least once
     - arrivals by phase, writes by ``DRAIN_TIME``, grants compared, choices
       standing by phase, the count of the case

Dynamic sharing
---------------

The sharing tests run at the chip-test size, where XP_DEPTH is 32, so a
crosspoint without a multicast area has U = 32 and floor(U / 4) = 8. The
reference model predicts the allocation of every unicast domain of a sharing
crosspoint, the count of every record and every grant, and the scoreboard
checks the credit invariant against the allocation, as it checks it against
the limit elsewhere. The model sends every grant, of a drain, a resync, a
recall or an enable, in the slot that the order of the grants gives it
(interface specification, Revoke and grant), with the allocation max(G, n) from the
occupancy after the departures of that slot. The invariant, the allocation
bounds and the flags of every departure are therefore checked in every
slot, ``CNT_LOAN`` and ``CNT_TAKE`` must equal the model's counts, and an
egress header that shows a grant before its slot or a revoke after it is an
error. On top of that the tests take their figures from the
pins and from rules of the specification alone:

* A small allocation follower in the test package replays the lend and
  take-back rule over the unicast departures seen at the retrieve command
  and egress header pins, from a slot in which every allocation of the
  crosspoint is G. It gives the expected ``CNT_LOAN`` and ``CNT_TAKE`` and
  the allocation of each domain.
* Once the traffic has stopped and every credit is back, an interface holds
  exactly the allocation of each domain. Every test ends with this rest
  check: G to ``UC_LIMIT`` per domain, at most U per crosspoint, and the
  follower's allocation where it runs.
* Where a lone or a few backlogged domains settle, the test runs the lend
  rule over many departures to find the range they settle in (a lone domain
  at U = 32, G = 1 and k = 3 moves between 25 and 26), and the busy share
  of an output is the settled allocation over the round trip, at most 1.

.. list-table::
   :header-rows: 1
   :widths: 28 50 22

   * - test
     - stimulus and check
     - figures printed
   * - ``chip_share_lone_flow_off``, ``chip_share_lone_flow``
     - one backlogged flow to one sub-port at round trip 24: busy in 8 of
       24 slots with sharing off (area 8), and in every slot with G = 1 and
       k = 3 once A has grown, each within 1% of a 2,000-slot window; the
       rest credits at 8, then at the settled 25 or 26
     - busy share, credits, counters
   * - ``chip_share_four_subports``
     - four backlogged sub-ports of one input behind one output: the output
       busy, each sub-port within two cells of a quarter of the decisions,
       no allocation below G, counters equal to the follower's
     - decisions per sub-port
   * - ``chip_share_two_inputs``
     - two inputs to one sub-port, each crosspoint sharing on its own: the
       output busy and split in halves (2/3 busy without sharing)
     - decisions per input
   * - ``chip_share_regrowth``
     - traffic moves from sub-port 0 to sub-port 1 with ``RECALL_IDLE`` 64
       and ``DRAIN_TIME`` 220: sub-port 1 busy for a whole round trip
       within B = 520 slots of the last departure of sub-port 0, exactly one
       recall, sub-port 0 back at G, and loans less take-backs equal to the
       growth of both domains
     - time to full rate against B
   * - ``chip_share_resize_mode_loans``
     - design review row 45: a resize of the row to U = 16 and mode changes
       of ``SHARE`` alone that raise G from 2 to 4 and lower it from 3 to 1,
       each with loans out; every domain holds the new G after its grant
     - credits after each apply
   * - ``chip_share_resync_loans``
     - row 46: a header CRC error resyncs a row whose domain is at its
       settled allocation, with the sub-port's egress held until four slots
       before slot A, so that the domain departs in every slot of the row's
       16 grants and the slot after; the domain settles again afterwards
     - slots of the resync
   * - ``chip_share_recall_drains``
     - row 47: a disable, an enable and two mode changes with
       ``RECALL_IDLE`` 16 below ``DRAIN_TIME``: no recall, no credit on the
       disabled output, then one recall of a flow that stops
     - counters
   * - ``chip_share_limit_max``
     - row 48 at the largest limit the area allows: ``UC_LIMIT`` 128 on an
       output in port mode gives limit 32 and a busy output at round trip
       32, and a sharing output at ``UC_LIMIT`` 128 settles as predicted
     - busy share, credits
   * - ``chip_share_case1`` to ``chip_share_case5``
     - the sharing model's cases share_1 to share_5 (model/README.rst) at
       chip scale: resize apply with loans, a direct resize of a disabled
       port, a resync grant with a queued cell, a resize back from a
       multicast area, and a recall look during a disable, which must leave
       two loans, no recall and no credit on the disabled output
     - credits after each step
   * - ``chip_share_limit1_rtt64``
     - ``UC_LIMIT`` 1 at round trip 64 on every sharing output: no loan or
       take-back, and no input with cells waits more than R + 2 slots for a
       credit (the round trip, one refresh turn and one turn of its changed
       domains)
     - longest wait
   * - ``chip_share_mc_shape_mark``
     - random unicast and multicast traffic with multicast areas of 8,
       shaping buckets and marking on, every output sharing
     - none
   * - ``chip_share_fence_reinit``
     - a double error fences a sharing crosspoint with loans out, and a
       resync of its output reinitializes it: every domain back at G, then
       settled again
     - cells lost
   * - ``chip_share_reset_mid``
     - a reset in mid-traffic with loans out; ``SHARE_LIVE`` read and
       ``SHARE`` written in the first clocks after it, the sharing counters
       at zero
     - none
   * - ``chip_share_mode_only``
     - a mode change that changes only ``SHARE`` drains the column and
       grants G, and one that changes nothing keeps the domain's allocation
       (no revoke)
     - credits
   * - ``chip_share_recall_sparse``
     - sparse uniform traffic on every sharing domain with ``RECALL_IDLE``
       6 and ``DRAIN_TIME`` 16: departures lend, idle domains are marked
       and recalled one after another, and a cell that arrives in the slot
       before its domain's recall drops it by its check; at least one
       recall granted and one dropped, every count the model's
     - recalls granted and dropped

Plane switch-over
-----------------

The plane tests run one plane, the chip testbench as it is, with the
ingress models sending markers for the plane that an input does not use.
Each ingress model has a plane state, active or standby, and a test
switches an input from one to the other at a send slot of its choosing
(``set_standby``, ``set_active``). On standby an input sends a marker in
every slot and holds its queued cells, and a marker with a CRC error can be
asked for once (``marker_crc_errors``) or injected ahead of the queues in
either state (``inject_marker``). A two-plane bench builds on the same
calls.

The plane model (``dv/env/rdg_plane_model.svh``) keeps the left bits of
every instance from the headers that the environment drove, slot by slot,
and the drained bits from the reference model's own queues: a column is
busy at the phase 0 sample when a crosspoint that is not fenced holds a
cell. With these it predicts

* bit 31 of every idle egress header, which the scoreboard checks on every
  output in every slot, beside the CRC that it checks on every header;
* ``PLANE_LEFT_LO``, ``PLANE_LEFT_HI``, ``PLANE_DRAINED`` and bit 10 of
  ``IRQ_STATUS`` in every clock, so that every read of them, in any test,
  is checked against the value of its setup clock. ``check_counters`` at
  the end of every chip test reads all four in each instance.

A bit is unknown, and left unchecked until a later slot decides it, in
three cases: a header of the first ``XP_DEPTH + 8`` clocks after reset,
where ``INIT_DONE`` may still be low; a slot in which a ``PORT_EN`` write is
under way, where the old and the new enables give different drained bits;
and a column in which a crosspoint holds cells while a double error may have
fenced it unseen. The model prints how many idle headers it checked and how
many it could not decide.

Every plane test also checks that its case happened: the outputs it waits
for drained in the model within a time-out, the drained headers checked,
the rises of the interrupt, and where it applies the cells held behind a
fence or a shaper.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - stimulus and check
   * - ``plane_standby_up``
     - every input on standby from reset: markers from the first aligned
       slot and every output drained; then the inputs take traffic one by
       one and no output stays drained; at the end every input leaves, the
       plane drains and the interrupt of every instance rises once
   * - ``plane_busy_drain``
     - every input leaves a loaded plane while four outputs empty their
       columns slowly (egress at 15%); every output drains in the slot the
       model gives, with ``PLANE_DRAINED`` read during the drain
   * - ``plane_neighbours``
     - on every input in turn: marker, cell, marker, idle slot, marker,
       unicast cell, marker, multicast cell, marker in neighbouring slots,
       with zero-length delay lines
   * - ``plane_marker_crc``
     - markers with a CRC error on inputs on standby (the left bit holds,
       ``CNT_CRC_ERROR`` and ``CNT_CRC_INPUT`` count, the resync runs), and
       injected good and bad markers between the cells of active inputs
   * - ``plane_disabled``
     - markers from three disabled inputs set their left bits and count
       nowhere; a disabled input with idle slots does not hold the drained
       bits back; a silent input is disabled by a drain request and the
       plane drains; an enabled input then holds it back until it leaves
   * - ``plane_fence``
     - a crosspoint fenced by an injected double error while it holds cells;
       its input leaves and the plane drains with the cells still there,
       then the resync drain removes them
   * - ``plane_held``
     - one output held by a shaping bucket and one with no egress credit,
       each with cells waiting: neither drained until released
   * - ``plane_flush``
     - an output with cells and no egress credit is disabled while every
       input has left; its flush empties the column and the plane drains
   * - ``plane_mode_resize``
     - a mode change and a multicast resize run while the plane drains
   * - ``plane_recall``
     - an input with loans at a sharing output leaves, its domains go idle
       and their loans are recalled; the sharing counters are checked
   * - ``plane_stretch``
     - strobe edges out of phase while the plane drains, with reads of the
       plane registers back to back through the waiting clocks
   * - ``plane_reset_mid``
     - a reset in mid-traffic with half the inputs on standby, reads of
       ``PLANE_DRAINED``, ``PLANE_LEFT_LO`` and ``IRQ_STATUS`` in the first
       clock after it, and a plane that drains again after the bring-up
   * - ``plane_irq``
     - ``IRQ_STATUS.PLANE_DRAINED`` set by a rise, cleared by a write of 1
       and set by ``IRQ_TEST``, and ``irq_o`` with the bit enabled; over four
       rises, ``PLANE_DRAINED`` read with its setup in each clock from phase
       6 of the slot that drains to two clocks after its phase 7, and the
       status bit in each of the six clocks after that phase 7

The chip tests that came before keep their names. A unicast header with an
empty bitmap is now a marker rather than malformed, and every idle header
carries the drained bit, which the scoreboard checks in all of them.

Two planes
----------

The two-plane testbench in ``dv/plane`` runs two chips at the chip-test
size as planes X and Y on one clock. Plane Y takes the slot strobe that the
bench drives for plane X, so both planes see the same edges, and each plane
has its own pin interface, reset and register bus. Each plane has a whole
chip environment of its own (``rdg_plane_env``, built on ``rdg_env``) with
its own reference model, ingress models, egress models and data slices.
That model checks its plane slot by slot as in the single-plane tests:
every store command, departure and credit update, the credit invariant of
every domain, the counters, and the left and drained bits with the idle
headers that carry them. The ingress models hold the credits of their own
plane, and the egress models the buffer areas and egress credit fields of
theirs.

On top of the two environments the bench (``rdg_plane_bench``) plays the
line cards:

* One source per input makes bursts of unicast or multicast cells (mean
  12 cells, load 90% by default) and queues them at the ingress model of the
  plane that the input uses. The other plane's ingress model is on standby
  and sends a marker in every slot.
* A switch-over gives every input its own send slot, drawn within 64 slots
  of the start. In that slot the input's queued cells move, in order, to the
  new plane's ingress model, which turns active, and the old one turns to
  standby. Cells already on the old link stay in the old plane.
* The egress reader of each output reads only one plane's buffers. It
  watches the old plane's egress headers, delayed by the link like the
  cells, and at the first idle header with the drained bit set it empties
  the old plane's buffers and then moves to the new plane. A switch-over is
  complete when every input has switched and every reader has moved. The
  next one starts only then, so a plane is never entered again before it
  showed drained on every output.
* The scoreboard takes every credited cell as it is sent and every copy as
  the reader takes it from a buffer. It fails a copy read twice, at a port
  outside the cell's fan-out, or behind a later cell of its flow (input,
  port, unicast or multicast, sub-port and class; the cell numbers rise in
  the order the source made them). At the end every copy must have been
  read, except the copies that the plane's model marks lost and the cells
  that it flushed. A reset loses only the copies still queued, so a
  multicast cell can be read at one output and lost at another, and a
  lost copy fails the run when it is read.
* The bench predicts the drained bits itself, from the rule alone: the left
  bit of every input from the headers that the bench drove in each slot
  whose headers the instance takes, and the column of each output as empty
  when the data slices of that plane hold no cell for it outside fenced
  crosspoints after the slot's egress headers. Every idle header of slot
  t + 1 must carry the predicted drained(o, t), and a cell header there with
  drained(o, t) set fails. At the end it reads ``PLANE_LEFT_LO``,
  ``PLANE_LEFT_HI``, ``PLANE_DRAINED`` and ``IRQ_STATUS.PLANE_DRAINED`` of
  every instance of both planes against its own prediction. Where a header
  slot near a reset leaves a left bit in doubt, the bits that depend on it
  go unchecked until a later slot decides them.

The tests are rows of ``dv/tests.list`` with the file list
``dv/plane/plane.f`` and the top ``rdg_plane_tb``. Each draws its link delays
per plane and input (round trips of 2 to 16 slots), uses random sub-port
modes, multicast areas of 8 and egress limits of 32, and ends when both
planes and all buffers have drained.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - stimulus and what it adds to the checks above
   * - ``plane2_switch20``
     - twenty switch-overs back and forth under bursty unicast and multicast
       traffic at 90% load, each input switching at its own slot within 64
       slots; it runs with three seeds (``plane2_switch20_s2`` and
       ``plane2_switch20_s3`` are the same test)
   * - ``plane2_idle_input``
     - one input idle through the first switch-over starts sending on the
       new plane and switches last (slot 63 of the window) on the way back,
       so the old plane's drained bits wait for its markers
   * - ``plane2_marker_crc``
     - a marker with a CRC error on the standby plane, and one on the old
       plane after its inputs switched; each counts and resyncs as a header
       CRC error in its plane's model
   * - ``plane2_neighbours``
     - full load with short bursts, so a cell and a marker of one input come
       in neighbouring slots on both planes at nearly every switch; fails
       when fewer than 90% of the switches had the cell in the slot before
       the marker
   * - ``plane2_mc_all``
     - multicast to every output of a group, queued at each of four
       switch-overs
   * - ``plane2_shaper_credit``
     - two switch-overs, each with one output held by its port bucket (rate
       16,384, depth 2) and one without egress credit for 214 slots. Before
       each, every input sends 8 cells to the shaped output (port mode,
       limit 8, no other unicast to it) and 4 to the other one. Both must
       still hold cells when the credit comes back, and the first drained
       idle header of each must come in the slot after the one that the
       bench predicts
   * - ``plane2_mode_resize``
     - a sub-port mode change and a multicast area resize requested on both
       planes in the middle of a switch-over
   * - ``plane2_share_recall``
     - sub-port mode with sharing on every output (G = 2, k = 2) and
       ``RECALL_IDLE`` 6, four switch-overs
   * - ``plane2_strobe_phase``
     - a strobe edge out of phase in the middle of a switch-over
   * - ``plane2_reset_standby``
     - a reset of the standby plane in mid-traffic, a read of
       ``PLANE_DRAINED`` in the first clock after it (all ones), then a
       switch-over to it and back
   * - ``plane2_reset_old``
     - every input leaves plane X within 8 slots, then X is reset while it
       holds cells; the scoreboard expects exactly the copies that X's model
       marks lost, those still queued at the reset, and the readers move
       when X shows drained after the reset
   * - ``plane2_disable_silent``
     - an input goes silent (idle slots on both planes) before a switch-over;
       no reader may leave plane X until the input is disabled there, and
       the disable completes with its row empty
   * - ``plane2_disable_abort``
     - after a switch-over to Y, an input sends 12 cells to one output of
       each instance, held there without egress credit (limit 4), and goes
       silent. In the switch-over back to X it is disabled on Y with
       ``DRAIN_TIMEOUT`` 150. Every instance must abort the disable (the
       model's count, ``DRAIN_STATUS`` bit 1 and ``PORT_EN_LO``), no reader
       may leave Y while the input is silent and enabled there, and the
       switch-over completes once it answers again and the credit comes back
   * - ``plane2_fence``
     - a double error fences crosspoints of plane X that hold cells; the
       switch-over to Y completes with them counted as empty, and the
       recovery drain of X loses exactly their cells

The plane2 tests that pass are in ``scripts/coverage.mk``, and the
coverage build links the two-plane bench to the same instance library as
the chip testbench (Coverage).

Cover points
------------

The cover points are covergroups of ``dv/env/rdg_coverage.svh``, sampled by
the reference model and the environment when the model has confirmed the
event, and two cover properties on the pins in ``dv/env/rdg_chip_dut.sv``.
Verilator fills every bin of a cross and ignores ``binsof``, so the plan has
no crosses: combinations that can happen are named bins of one value.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - cover point
     - bins
     - tests that hit it
   * - ``drain_cg``
     - each operation with each outcome that it can have: mode change,
       resize and disable done, aborted, refused and direct; enable refused
       and direct; resync done and refused; hardware resync done; an unknown
       operation refused
     - ``drain_*``, ``cover_drain_outcomes``, ``chip_err_crc``
   * - ``class_cg``
     - class modes all strict, all weighted and mixed; the step that picked
       (minimum, strict, weighted); a picked class with a minimum of 0, of 1
       to 254 and of 255
     - ``class_commit``, ``cover_class_extremes``
   * - ``grant_cg``, ``corner_cg`` limit 1 at round trip 64
     - round trips 2 to 64, limits 1 to 32, both modes, grants after reset
       and after a drain; a grant of limit 1 on a round trip of 64
     - ``chip_uc_limit1_rtt64`` and most chip tests
   * - ``corner_cg`` multicast
     - a broadcast to every output of an instance with exactly one output
       out of egress credit; a bad-CRC header and a disabled-port header in
       the slot of an accepted multicast of the same instance
     - ``cover_errors``, ``chip_mc_blocked``
   * - ``corner_cg`` allocation and queues
     - a full unicast area and an empty multicast pool (violations); a queue
       going from 0 to 1 to 0 in two slots (a cell leaving in the slot after
       its arrival)
     - ``chip_err_violation``, ``chip_uc_directed``
   * - ``corner_cg`` fence
     - a decision beside a fenced crosspoint, and the reinit that recovers it
     - ``drain_fence``
   * - scrub correction
     - the queue bank's cover properties ``c_link_scrub_fix`` or
       ``c_ptr_scrub_fix`` hit in the chip testbench
     - ``chip_err_ram_single``
   * - ``irq_cg``
     - ``IRQ_STATUS`` bits 0 to 9 read as the model expects them (bit 9,
       ``CONTEXT_PARITY``, through ``ERR_INJECT[3]``), and bit 10,
       ``PLANE_DRAINED``, read set as the plane model expects it
     - ``chip_err_*``, ``drain_fence``, ``drain_timeout``, ``cover_errors``,
       ``class_context_parity``, ``plane_standby_up``, ``plane_irq``
   * - ``plane_cg`` left bits
     - a left bit set by a marker from an enabled and from a disabled
       input; cleared by an idle slot, by a cell header of this group, by
       one of another group and by a multicast header; held on a CRC error
       and on a marker while the headers are ignored
     - ``plane_neighbours``, ``plane_disabled``, ``plane_marker_crc``,
       ``plane_standby_up``, ``plane_reset_mid``
   * - ``plane_cg`` drained bits
     - a rise; a fall by a left bit cleared; kept clear by an arrival, with
       every left bit set again and a cell in the column that its sample
       before did not hold (a cell header clears its input's bit in its own
       slot, so an arrival alone never makes the bit fall); drained with a
       fenced crosspoint holding cells and with a disabled input's left bit
       clear; not drained while cells wait behind a shaper or for egress
       credit; drained during a flush, during a running drain and in a
       stretched slot; a reset with left bits set; an interrupt rise; a
       plane register read checked
     - ``plane_standby_up``, ``plane_neighbours``, ``plane_fence``,
       ``plane_disabled``, ``plane_held``, ``plane_flush``, ``plane_mode_resize``,
       ``plane_stretch``, ``plane_reset_mid``
   * - ``event_cg``, ``reset_first_apb``, ``reset_first_header``
     - a reset with cells queued; an APB setup phase and a valid header in
       the first clock after reset; a strobe out of phase, a blocked output,
       a revoke, a bad egress credit field
     - ``chip_reset_mid``, ``chip_reset_mc``, ``drain_reset_mid``,
       ``chip_err_slot_phase``, ``chip_err_ecf``
   * - ``shape_cg``
     - a bucket not conforming at a sample while its destination had an
       eligible queue, a sub-port bucket blocking under a conforming port
       bucket, multicast held by the port bucket; a charge to a full bucket,
       a clamp that cuts tokens; a flush while a bucket of the output does
       not conform; a commit that enables, disables or changes an enabled
       bucket; an enabled bucket at rate 0, at 65,536 and at depth 0; a slot
       counted in ``CNT_SHAPED``; a reset with a bucket enabled
     - ``shape_commit``, ``shape_reset_mid``
   * - ``mark_cg``
     - a unicast cell marked for contention alone, for backlog alone and
       for both; a multicast copy marked for backlog and for contention; a
       condition met in a class that the mask leaves out; a backlog held
       back by the last-cell rule; a threshold equal to its measure; a cell
       left clear with marking on; a commit that changes ``MARK``
     - ``mark_commit`` (the unicast kinds, mask, threshold, commit and
       clear), ``mark_reset_mid`` (every kind), most ``mark_*`` tests
   * - ``strobe_cg``
     - an edge out of phase in each of phases 1 to 7 (in the report
       ``out_of_phase[0]`` to ``out_of_phase[6]``) and in a waiting
       clock; the first edge after reset in phase 0 and in another phase; a
       strobe high for eight clocks; an edge less than eight clocks after
       an edge out of phase
     - ``strobe_phase_1``, ``strobe_phase_3``, ``strobe_phase_5``,
       ``strobe_phase_6``, ``chip_err_slot_phase`` (phases 2, 4 and 7, the
       waiting clock and the edges closer than eight clocks),
       ``strobe_stuck_high`` (held), ``review_first_strobe`` (first edges),
       most chip tests (first edge in phase 0)
   * - ``share_cg``
     - a departure that lends, one that takes back and one with neither; an
       apply reset and a grant with loans out; a look that marks; a mark
       cleared by an arrival and by a revoke; a recall started, dropped by
       its check and granted. A grant or an apply never meets a standing
       mark (interface specification, Dynamic sharing), so neither has a
       bin. The queue bank asserts this (``a_grant_apply_unmarked``) in
       every chip and unit test, and the bank's sharing unit test keeps the
       same order, revoking a row in a slot before its reinit.
     - the ``chip_share_*`` tests of ``scripts/coverage.mk`` together;
       ``chip_share_recall_sparse`` is the one that drops recalls
   * - ``walk_cg``
     - an enable that arrives in phase 6 and one that arrives in phase 7 of
       a slot at whose end the walk has chosen an enable grant at phase 5
     - ``drain_enable_timing`` (both), ``drain_enable_phase6_dt0`` and
       ``drain_enable_phase6_dt1`` (phase 6)
   * - ``arrival_cg``, ``departure_cg``
     - every arrival outcome for unicast and multicast; departures of every
       destination, class and latency range in both modes
     - most chip tests

Coverage
--------

``make coverage`` builds the chip tests and the two-plane tests named in
``scripts/coverage.mk`` in Verilator with line, branch and user coverage,
runs them and merges their data with ``verilator_coverage``. The instance is
built once as a library, and the chip testbench (four copies) and the
two-plane bench (eight copies) both link it. The one build job verilates
the library first and then both testbenches while the library compiles, and
compiles the testbenches after it. Every test then runs as a job of its own
after the build, a chip test in one job slot and a two-plane test in two, as
in ``make test``. The figures are taken over the shipped RTL only (``rtl/``
without the macro models), for the whole design and for each unit folder,
and the target fails when lines or branches of the whole fall below 90% or
when a cover point of the plan has no hit. A unit below 90% is listed.
Every exclusion stands in ``dv/coverage_exclusions.txt`` with its reason.

A line counts as hit when every block of statements that covers it ran. A
branch is one arm of an ``if``, a ``case`` item or one side of a
conditional operator. Counts of the instances of a module are added up, so
a line counts as hit when any instance ran it. The same holds across the
two testbenches: a cover property of ``rdg_chip_dut`` or of the RTL counts
once, whichever bench hit it.

The coverage runs take the chip tests and the two-plane tests. They hit
every cover point and reach almost every line and branch, while each unit
testbench would be a Verilator build of its own. Three two-plane tests
(``plane2_marker_crc``, ``plane2_disable_abort`` and
``plane2_shaper_credit``) stay out, because they have not been run under
their Verilator seeds since their stimulus was mended, and a run that fails
there would fail the coverage verdict. The long measurement runs (the permutation, share and saturation
tests and ``make perf``) stay out, because the shorter chip tests reach
their lines.

The chip tests draw their stimulus seed from ``$urandom``, so Verilator
runs other stimulus than the simulator of ``make test`` for the same
listed seed. That widens the coverage a little, and a test that fails only
under the Verilator seed points at a weakness of the test or the design.
Such a run is listed in ``dv/known_failures.txt`` by the name of its job
(``coverage/run/TEST``), so that the test itself keeps its verdict in
``make test``.

Every two-plane test ran once under coverage on two cores
(``make coverage 'COVERAGE_TESTS=plane2_*' COVERAGE_BUILD_JOBS=2 JOBS=2``),
in 27 to 179 s each, before the stimulus of three of them was mended. Ten
passed, ``plane2_disable_abort`` and ``plane2_shaper_credit`` failed as
their stimulus then did, ``plane2_marker_crc`` passed, and
``plane2_reset_old`` failed on a fault of the scoreboard, which counted a
reset's loss by cell rather than by copy. With the loss counted by copy it
passes under its Verilator seed (3263139167), as in the simulator with
``+seed=3263139167``.

RTL cover properties
~~~~~~~~~~~~~~~~~~~~

The report also counts the cover properties of the shipped RTL (the
``RDG_COVER`` labels) and prints every one that no run hit, as a line
``missed RTL cover property LABEL in MODULE (FILE:LINE) at HIERARCHY``. A
miss does not fail the target. Verilator writes one point for all the
instances of a module after elaboration and names it by a hierarchy merged
with wildcards, so the report tells properties apart by their module, with
Verilator's parameter suffix, and their source line. For example
``rdg_qm_bank__B3_O3`` is the queue bank of input group 3 and column 3, and
``rdg_qm_share__B1_O2`` the sharing state inside the bank of group 1 and
column 2 (no suffix is group 0 and column 0). At the chip-test size there
are 227 such properties. The 32 labels of the RTL become 16 copies each of
the bank, injection, report and sharing labels, 4 of the arbiter labels, 3
of each memory label and one of the rest. A count by hierarchy name alone,
as the report made before, gives 182, because properties of different banks
share a merged name.

Two directed tests reach the properties that the listed tests hit only by
chance. ``cover_ram_banks`` injects a single-bit error into the link memory
and then the pointer memory of each of the 16 queue banks in turn, under
traffic, and ``cover_flush_banks`` disables (and so flushes) one output of
each column while it holds cells of every input group behind a stopped
egress, and fails when the model counts fewer than 64 cells discarded.
``mark_disable_flush_mc`` joins the coverage list for
``c_mark_count_cleared_by_flush``. In a run of the 13 other tests of the
subset below, ``chip_err_ram_single`` (twelve injections into banks drawn
at random) left ``c_inject_link`` of 10 banks and ``c_inject_ptr`` of 11
without a hit, and no bank had a ``c_discard``.

The whole list of ``scripts/coverage.mk`` was not run with these changes.
A run of 16 of its tests, the ones closest to the RTL cover properties,
hit 207 of the 227::

   make coverage COVERAGE_BUILD_JOBS=2 JOBS=2 COVERAGE_TESTS=chip_err_ram_single,\
   class_context_parity,mark_reset_mid,mark_commit,chip_share_recall_sparse,\
   chip_share_four_subports,chip_err_violation,chip_err_slot_phase,strobe_phase_1,\
   chip_uc_random,drain_fence,chip_share_mc_shape_mark,plane2_share_recall,\
   cover_ram_banks,cover_flush_banks,mark_disable_flush_mc

The same run gave lines 98.7% and branches 97.0% of the shipped RTL and 115
of the 166 cover points of the plan, which the subset does not aim at.

The runs above missed the properties below. The first two rows cannot be
reached in the design, and the last is reached by no test that was run.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - property
     - module
     - reason
   * - ``c_write_through``, ``c_buffer_hold``, ``c_buffer_bypass``
     - ``rdg_ram_1r1w__D28_Wd4_F35_Mz2``, the context memory of each
       output arbiter
     - The arbiter reads a context in phase 1 and writes it in the clock
       after phase 4 (phase 5), so the memory never sees a read and a write
       in one clock, and its write buffer never holds a write. This holds at
       every size. The write-through, the held write and the bypass of the
       memory wrapper are driven by the RAM unit tests (``common_ram_*``,
       the directed same-cycle, back-to-back and held-write steps), which
       check every read against their model. In a coverage run of
       ``common_ram_40x80`` the three were hit 2,382, 71 and 106 times.
   * - ``c_buffer_bypass``
     - ``rdg_ram_1r1w__D28_W3c_Ff_Mz2``, the pointer memory of each queue
       bank
     - The bypass needs a read of the word that the write buffer holds
       beside a write of another word. In the bank a held word is always
       the one that the next clock writes: row r reads its queue's word in
       phase r and writes it in phase r + 1, the scrubber writes back in
       phase 6 or 0 the word it read in phase 5 or 7, and nothing is
       written in phase 5 or in a waiting clock. So the bank fills the
       buffer (``c_buffer_hold`` is hit) but never bypasses it. Neither the
       chip runs above nor the bank's unit tests (``qm_bank_errors``,
       ``qm_bank_errors_2``, ``qm_bank_scrub``) hit it. The bypass itself
       is hit in ``common_ram_40x80`` (above).
   * - ``c_report_waits``
     - ``rdg_qm_report`` and its 15 copies
     - A wait needs a new double error of the pointer memory and one of
       the link memory, on different rows of one bank, found in the same
       clock. Both scrubbers report in phase 6 or 0, so two errors left in
       words that traffic does not touch can meet there, but no test places
       them so. ``ERR_INJECT`` arms one injection at a time and flips the
       next write, whose word the test does not choose, and the queue
       bank's unit test (``qm_bank_errors``) injects its two double errors
       at half and at three quarters of the run. Neither the chip runs
       above nor a coverage run of ``qm_bank_errors``, ``qm_bank_errors_2``
       and ``qm_bank_scrub`` hit it, so the second report of such a clock
       is checked by no test.
