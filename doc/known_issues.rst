Known issues
============

Every item below is a feature not yet built, a check that fails, a target not
yet met or a weakness found by a model, a test, a review or by reading the
design. Tests that fail and stay in the suite are also listed, with their
reason, in ``dv/known_failures.txt``, which the test runner reads.

Features not yet built
----------------------

One feature of the requirements' later work is not built: splitting one
instance across two chips.

Checks not run or limited
-------------------------

Every feature of release 1.0 and the four later features built so far run
at the top level. These checks were run in part or not at all:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - what was left out and why
   * - Layout of the whole instance
     - ``make pnr`` on the whole layout-size instance was not run, because
       the router would need some 17 to 20 GB (measured 1.6 GB per 100,000
       cells on the units) beside the rest of the work on a 23 GB machine.
       Every unit was laid out alone from the same settings and constraints
       (``make pnr_units``) and met every target, and so the queue manager's
       output register stage and the wiring between the units were not laid
       out. No KLayout DRC or LVS was run.
   * - Synthesis of the instance
     - ``make synth`` ran on the RTL with sharing, before plane switch-over
       and before the changes of the queue bank and the ingress credit
       manager, with the machine to itself, and misses 533 MHz by 130 ps
       (Targets not met). It was not run again on the current RTL, whose
       changed units were each synthesized alone (``make synth_unit``) and
       all meet the clock. ``make synth_layout`` ran on both, and meets the
       clock by 20.2 ps on the first and by 76.7 ps on the current RTL.
   * - Layout with sharing and plane switch-over
     - The units that sharing and plane switch-over changed, and that are
       laid out alone, were laid out again (``make pnr_unit``) and met every
       timing and routing target, and the equivalence checks of their
       routed netlists passed. The ingress credit manager was laid out again
       on the RTL with the loan in the grant operand (``make pnr_unit
       UNIT=icrd``, 443,951 cells), and every net is routed with no router
       violation and positive setup and hold slack at both corners. The
       equivalence check of that routed netlist, now on four threads with a
       two-hour budget, proved it equal to its RTL in 15 minutes, so this
       run meets every target (``pnr/README.rst``). The routed netlist of
       the sharing RTL before that change was never proven. The recall
       picker sits between the banks and the instance and is laid out with
       no unit. It was synthesized alone (``make synth_unit UNIT=qm_recall``)
       and meets the clock.
   * - Gate-level runs
     - ``make gate`` ran on the RTL with plane switch-over, before the
       changes of the queue bank and the ingress credit manager, and passed
       the reset check and ``chip_uc_perm_rtt2`` (``pnr/README.rst``). It
       was not run again after those two changes. ``make gate`` runs one
       chip test on the netlists, from unknown state rather than the random
       state of the test list, whose trial mode took 50 minutes to reach the
       first slot.
   * - Full-size performance points
     - Of the points of ``make perf`` and ``make perf-share``, only
       ``perf_throughput_50``, ``perf_work_rtt64``, ``perf_work_rtt32``,
       ``perf_mc_perm``, ``perf_latency`` and ``perf_share_lone`` (run again
       on the current RTL with the machine otherwise idle, figures
       unchanged) and the plane point have a result on the RTL with sharing
       or later. ``perf_share_four`` was ended by the out-of-memory killer
       as the third full-size run at once. The points at 80, 90, 95 and 98%
       load, ``perf_shares``, ``perf_work_rtt2`` and five sharing points
       have no result on it. Those were first queued beside other work, at
       a load average of about 50 with 0 to 8 GB of memory free, and a
       full-size run holds 6 to 7 GB at its peak. The out-of-memory killer
       ended ``perf_throughput_98`` after 4 minutes and
       ``perf_throughput_95`` after 35, and a second ``perf_throughput_98``
       was stopped after 54 minutes, because a slot then took up to about
       1.2 s (30 to 50 ms on a quieter machine) and its 125,600 slots would
       have run for many hours. On the idle machine at the end of the work
       there was time only for the shorter points. ``make perf`` runs two
       points at a time.

       The README's figures of the points not run again stand from earlier
       RTL. Every point of ``make perf`` ran on the RTL with output rate
       shaping, every bucket disabled, and ``perf_throughput_50`` and
       ``perf_work_rtt64`` again on the RTL with sharing, every enable
       clear, with the same figures. The sharing points ran before the
       picker's rule for ``RECALL_IDLE`` 0 (README). With strobes in phase,
       as in every perf point, the slot stretch adds no waiting clock and
       changes no decision, and with every ``MARK`` at 0 the marking logic
       changes no decision, credit or order: every arbiter unit test at
       full size printed the same log as before. No full-size point runs
       with a bucket enabled or with marking on, so the shaping and marking
       figures come from the chip-test size.
   * - Latency point in the simulator
     - ``perf_latency`` met an internal fault of the simulator early in two
       runs on the loaded machine (load average about 50, one other
       full-size run beside it, 3 to 7 GB of memory free), after which the
       simulator started the run anew at a slower level and made no
       progress for 34 minutes (``tools/README.rst``). Run again on the
       current RTL with one other full-size run beside it on an otherwise
       idle machine, it showed no fault and passed in 213 s with 2 slots
       over 1,792 cells. The fault therefore comes with the loaded machine,
       but its cause inside the simulator was not found.
   * - Plane switch-over at full size
     - ``perf_plane_switch`` ran at full size on main's RTL with the plane
       switch-over RTL merged and passed, with one seed and one load, every
       input enabled, and no marker with a CRC error, disabled input or
       fence. Those cases run only at the chip-test size (``plane_*``).
   * - Bounded proofs
     - The queue bank, the credit invariant, the release records of the
       multicast pool and the drain time bound are proven only to the depths
       in ``formal/README.rst`` (the queue bank to 5 slots, in which its
       first free-list pops come). The bounded tasks also limit the waiting
       clocks of a stretched slot: the drain's keeps the phases in order, the
       queue bank's and the multicast address manager's wait at most three
       clocks after two of their slots, and the credit manager's and the
       arbiter's follow a fixed pattern of waits, with no task of either
       taking free waits. The prove, count and cover tasks of the queue bank,
       the multicast address manager and the drain take free waits. The
       sharing allocations of the queue bank (``qm_share``) are proven for
       every depth only at the formal size, where the four domains of a
       4-location crosspoint all sit at G = 1 and no loan can happen. With
       loans and take-backs they are proven only on the whole bank to 32
       clocks (4 slots) at the chip-test size (``qm_share/chiptest_bmc``).
       On the sharing state alone, at unicast areas of 8 or 16 locations
       with G = 1, ``qm_share/unit_bmc`` passes to 40 clocks (5 slots) in 31
       minutes on the loaded machine, two runs of ``qm_share/unit_prove`` with abc pdr were
       stopped after 23 and 14 minutes, and ``qm_share/unit_cover`` has not
       reached a take-back (``formal/README.rst``). None of them is in
       ``FORMAL_TASKS``. The formal-size ``qm_share/prove`` was not run
       again to a result after its harness took the shared phase generator.
   * - Coverage of the unit testbenches
     - ``make coverage`` measures the chip tests only. The unit testbenches
       are not built for coverage, because each would be a Verilator build
       of its own; the chip tests alone reach the 90% targets.
   * - Time of a CI run
     - The requirements aim ``make ci`` at half an hour. Idle runs of
       ``.ci/run`` from a clean clone took about 27 minutes for 317 checks
       before congestion marking, 35.7 minutes for 375 with it and 42.0
       minutes for 514 with sharing. The runner now starts every job by the
       longest chain it heads, builds coverage first at full width and runs
       each coverage test as an ordinary job, so coverage no longer sets the
       time. With plane switch-over (640 jobs, 27 chip tests more) a run on
       the idle machine took 40.4 minutes and 291 minutes of processor time,
       which alone needs 36 minutes of eight cores. The aim is missed with
       40.4 minutes as its best figure with every check kept. No check was
       shortened or dropped. ``.ci/times.tsv`` now holds the times of that
       run.
   * - Proofs of the shaping buckets
     - The count bound, the update arithmetic and the conformance of the
       shaper are proven for every depth by induction at the formal size,
       but the rule that a decision leaves only through conforming buckets
       is proven on the whole arbiter only to 40 clocks (5 slots) at the
       chip-test size (``formal/README.rst``). Beyond that it is an
       assertion in the arbiter and a check of the chip scoreboard.
   * - Proof of the output arbiter
     - The wait bound of a row in its crosspoint context is proven only to
       64 clocks from reset, which hold 7 decisions of the tracked context,
       with cells on four rows of one destination and class. A bound above 6
       decisions, such as the 17 to 49 of four eligible rows, cannot be
       exceeded within that depth, so it is checked only in simulation
       (unit testbench and chip scoreboard). abc pdr found no inductive
       proof within 7 minutes, and at 80 clocks abc bmc3 had not finished
       after 10 minutes.

   * - Two-plane tests
     - Every ``plane2_*`` test ran once, with the seed of its row, in the
       run of ``make ci`` on the merged RTL: eleven pass, and
       ``plane2_marker_crc``, ``plane2_disable_abort`` and
       ``plane2_shaper_credit`` fail (Tests that fail). The two-plane tests
       are not in ``scripts/coverage.mk``. The coverage build can take their
       top, but their Verilator build was not run (only a Verilator lint of
       the bench, which passes).
   * - Two-plane scoreboard
     - The scoreboard does not require the multicast copies of an output
       that a test disabled, nor those of a fenced crosspoint's row, because
       the copies that the arrival checks filter are not seen outside. Such
       copies are still checked for duplicates and order when they are read.

Targets not met
---------------

Two targets of the requirements are missed where they were measured.

* The full-size instance misses 533 MHz by 130 ps in synthesis (``make
  synth``, best of three runs on the RTL with sharing). Flat, as every
  earlier run, the instance with sharing held 24.4 GB after 4 minutes and
  was stopped by the out-of-memory killer of the 23 GB machine. Built with
  the queue bank kept as one module for its 256 places, it fits in 9.4 GB
  and misses the clock on the slot timer's phase register
  (``u_slot_timer.phase_q``) into the phase input of the kept banks, whose
  border takes no buffering or copies. A third run that copied the phase
  register for the bank ports and built each bank where it stands was
  stopped by the out-of-memory killer beside other work. The layout size
  (``make synth_layout``) meets the clock by 76.7 ps on the current RTL,
  and every unit alone meets it. A phase register per group of banks in the RTL, or a layout of
  the banks as hard blocks with their own phase input timing, would be the
  next step.
* ``make ci`` takes longer than its aim of 30 minutes (Time of a CI run,
  above).

The throughput points at 95 and 98% load, which missed over 20,000-slot
windows because even an ideal output-queued switch was still filling its
queues, meet the target over 100,000-slot windows after a 20,000-slot
warm-up (``make perf``, README), on RTL before sharing. Most full-size
points were not run again on the current RTL (Checks not run or limited).

Design limits found
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - detail
   * - Crosspoint wait bound
     - The bound on the decisions that an eligible row can lose (interface
       specification, Departure path) holds while its context keeps the same
       eligible set and weights, and its count starts again at every change
       of them, at a clear of the context and at a parity error. Rows whose
       queues run empty between cells change the set often, and then the
       bound says nothing. The chip scoreboard checks it on every decision
       and also reports the wait counted across such changes: in
       ``class_mixed_saturated`` the longest wait was 14 decisions against a
       bound of 105 there. The bound is loose (28 decisions for four rows of
       weight 1, which the round robin serves in turn).
   * - Arbiter below 16 inputs
     - The crosspoint tree of the output arbiter has four-way nodes and
       needs at least 16 rows. At the formal size (4 inputs) its last level
       is out of range and the arbiter does not elaborate, so its proof runs
       at the chip-test size.
   * - Refresh bound
     - At ``REFRESH_PERIOD`` 1,024 and 260 domains, a lost update is healed
       within 266,240 slots (about 4 ms) in the worst case.
   * - Reinit release records
     - The release records of multicast addresses emptied by a reinit go out
       one a slot on the row's own immediate record, and more on the
       exchange lanes of outputs that decide no multicast cell in the slot.
       The row's grant set waits until none is pending, so with N records a
       resize or disable over a fenced crosspoint grants up to N + 2 slots
       after its apply slot (17 slots for 15 records in
       ``mc_resize_fence``).
   * - Core share under load
     - With several changed domains on one input, one update per slot means
       a credit can wait up to about ten slots in the coalescer under load
       (seen in ``chip_uc_bursty`` and ``make perf``). The two-slot share
       holds for a single changed domain, as the specification states.
   * - Test seeds in Verilator
     - The chip tests take their stimulus seed from ``$urandom``, so the
       coverage runs in Verilator see other stimulus than ``make test``.
   * - Shaping at chip level
     - The chip-level model charges the buckets by the cells that leave, so
       a decision whose dequeue is refused by a pointer memory double error
       (which the specification charges) would put the model one cell
       behind. No chip test enables shaping beside such an error.
       ``CNT_SHAPED`` is compared with the model at the end of each shaping
       and strobe test rather than while traffic runs.
   * - Marking at chip level
     - The chip-test crosspoint holds 32 locations, so the permutation with
       limit and round trip 64 runs at 32 (``mark_perm_rtt32``) and the near
       and far hot spot in sub-port mode at the sub-port area of 8, where the
       far flow is held by its credit to about 1/8 of the output rather than
       1/2. No full-size run enables marking. While the chip-level model
       follows an output loosely after a double error (see Chip-level gaps),
       the scoreboard does not check that output's marks, so
       ``mark_fence_reinit`` checks them itself from the model's measures
       (every cell of that output is multicast class 1 in that test). The
       model learns ``MARK`` only from the test layer's own writes, so a test
       must write it after bring-up.
   * - Sharing at chip level
     - The chip-test crosspoint holds 32 locations, so port mode at
       ``UC_LIMIT`` 128 (design review row 48) runs with a limit of 32, and
       the bank's full-size rows (U = 128) are unit tests.
   * - Sharing registers in the queue bank
     - The bank stores each allocation less one in 7 bits (1 to 128), so a
       domain holds 12 bits of sharing state, 49,152 at full size, and each
       bank 38 more (settings copies and evaluator stages), about 58,900 in
       all against the plan's estimate of about 49,000.
   * - Size of the ingress credit manager
     - Sharing grew its unit synthesis at full size from 392,332 to 515,258
       cells (``make synth_unit UNIT=icrd``). Runs by module
       (``SYNTH_BY_MODULE=1``, ``syn/README.rst``) put 116,080 of the growth
       in the 16 coalescers, where the second increment bit of each unicast
       domain turned the total's add into a sum of three operands, and
       17,601 in the grant walker. The loan's second credit now enters the
       add through the grant operand, and the flat run gives 448,531 cells
       and meets 533 MHz by 15 ps. That is still 14% above the RTL before
       sharing: about 11 cells per unicast domain for the select of the
       grant operand and the walker's sharing grant. Only a grant that
       lands on an unfrozen domain in the slot of its loan takes the amount
       plus one, and no test was checked for reaching that case.
   * - Plane switch-over at chip level
     - The plane model leaves a left or drained bit unchecked where it cannot
       tell it: for headers of the first ``XP_DEPTH + 8`` clocks after
       reset (``INIT_DONE`` may still be low), in slots where a ``PORT_EN``
       write is under way and the old and new enables disagree, and in a
       column where a double error may have fenced a crosspoint that holds
       cells. Enable changes by a drain request are taken in the slot that
       the drain model gives, with no such window. The model shows
       ``IRQ_STATUS.PLANE_DRAINED`` from the clock after phase 7, the clock
       in which ``PLANE_DRAINED`` changes, so a read in that clock decides
       the reading of the specification. Each plane test and each two-plane
       test runs with one seed.
   * - Chip-level gaps
     - Exchange SEC-DED errors cannot be reached from the chip's pins and
       are tested in the exchange's own testbench. An injected context parity
       error reaches bits 0 to 255 of a context word, so at full size only
       rows 0 to 19 can be hit (the 212-bit word of the chip-test size is
       covered whole), and a clear of a context between an injection and
       its read is not tested at chip level. The
       chip-level model learns the slot of a fence from the store commands
       or from ``FENCE``, so the scheduling of a fenced crosspoint's output
       is not checked from the injection to the end of the test. The
       model sends the grants of every drain, resync and recall in the
       slots that the order of the grants gives them, but it does not
       predict the slots of the enable grants. The walk that sends them
       starts two clocks after a ``PORT_EN`` write, which the register
       layer makes ahead of the slot that the model is in, so the model
       learns each enable grant from its update. Such a grant meets an
       empty domain, so its amount does not depend on its slot, but a
       multicast release of a row whose enable grants are still waiting is
       followed loosely. The model also completes a drain or recall at the
       last grant of its sets, while the specification keeps it running
       until no enable grant of the instance waits. No chip test was
       written to make a drain meet the enable grants of another port. The
       model does not defer a release whose crosspoint is fenced
       between the arbiter's sample and the head pick (only a scrub or
       prefetch error in the phase-0 clock can do it), and no chip test
       makes one. No chip test sends a multicast whose whole fan-out is
       fenced, or one that meets two fenced crosspoints.

Tests that fail
---------------

``mc_fence_resync_early`` fails since the model sends the grants of a
drain in their slots. A double error fences crosspoint (row 3, output 1) of
instance 2, and a resync of port 9 (``DRAIN_TIME`` 45) starts in slot 641,
applies in slot 686 and hands over the set of row 9 in slot 686 and that of
output 9 in slot 687. The model grants the domains of row 11 in the slots
up to 708, so the last copy of address 7 of row 11, which departs in slot
708, is deferred. With a lane free in slot 709 the model sends its record
there and expects the total 57 of the multicast domain of input 11 in the
update of slot 710. That update carries 56 and the one of slot 711 carries
57, so the record went out in slot 710. The specification lets a deferred
record go out from the slot after the departure on and does not say which
row takes the lanes of a slot when several rows have records, while the
model lets every row with records take free lanes, lowest row first. The
release sender of the RTL gives the lanes of a slot to one row, the lowest
with a count at phase 0. Whether another row held the lanes of slot 709, or
every lane was busy, was not found. Before this change the model followed
that domain loosely after a drain of a row and a column, so the test passed.

``plane2_marker_crc`` fails in the run of ``make ci`` on the merged
RTL, after it had passed on an earlier state of the bench and RTL. A
marker with a CRC error on input 2 starts a resync of that input in every
instance in slot 830, and in slots 902 and 903 the two-plane bench's credit
check of the multicast domain of group 3 (domain 67) finds 8 credits at the
interface and 8 more returning against a limit of 8. The single-plane tests
of a marker with a CRC error (``plane_marker_crc``) pass, and the failure
has not been analysed, so it may lie in the bench's credit accounting across
a resync or in the RTL.

Two more two-plane tests fail, and in both the reference model of each plane
agrees with the RTL in every slot, so the fault found is in the test's
stimulus, which does not make the case it names. ``plane2_disable_abort``
disables input 8 on the plane where its cells should be held, so that the
disable aborts at its time-out, but the row's queues are empty in slot 735
and the disable applies in slot 737, as the specification says it must.
``plane2_shaper_credit`` holds one output by its shaper and one without
egress credit during a switch-over, and the switch-over back to plane X is
not complete after 3,000 slots: the held output never shows drained, and
whether the bench ever gives its credit back was not analysed. Both were
written at the end of the work on the bench and run once, on the merged
RTL. The two cases they name are therefore left without a passing two-plane
test. On one plane, ``plane_held`` holds an output by its shaper and one
without egress credit while the inputs leave, and ``shape_drain_timeout``
aborts a disable at its time-out.

The two tests of a strobe out of phase in a phase 7 clock
(``commit_strobe_phase7``, ``commit_strobe_phase7_traffic``), which failed
under release 1.0's rule, pass with the slot stretch and left
``dv/known_failures.txt``.

Mutants that survive
--------------------

A hundred and eleven mutants (deliberate one-line test bugs in copies of the
RTL, listed in ``dv/mutants.tsv``) run in CI. Seven were drawn from the lines
that output rate shaping added to the arbiter and the register block, and
eleven (m063 to m073) from the lines of congestion marking, each against the
shaping or marking test of its unit. Seventeen (m074 to m090) were drawn from
the lines that the slot stretch changed in the slot timer, the queue
manager, the arbiter, the ingress credit manager, the register block and the
drain sequencer (``make mutant-draw`` with ``SINCE``), each against the unit
test of its unit that runs waiting clocks, and fifteen of them are killed.
Twenty (m091 to m110) were drawn from the lines that dynamic sharing added,
in proportion to their number: ten in the queue manager, four in the drain
sequencer, three in the register block, two in the ingress credit manager
and one in the arbiter. Each runs the sharing test of its unit, except that
the recall sequencer's rows run ``qm_recall_chiptest`` and the row of the
queue manager's bank wiring runs ``qm_random``. Eighteen of them are
killed. Eight rows left the table because their lines or files were
rewritten (m006, m011, m012, m034, m009 of the old slot timer's error line,
m073 of the drain's reinit mask, m031 of the drain's request decode, which
now reads the request that a recall hands back, and m109 of the grant
walker's domain hold matrix, whose multicast column nothing read and which
was removed).

Eight survive and are listed in ``dv/known_failures.txt``, m116 of plane
switch-over among them (below). Six of the others are proven
equivalent by ``make mutant-proofs``. m007, m023, m030, m077 and m087 were
proven on the RTL with the stretch, and m077 and m087 change only checker
logic under ``ifndef SYNTHESIS`` (the draw no longer takes such lines). m023
and m030 took some 18 and 17 minutes of their 20 on a loaded machine. One
sharing row, m096, is proven on the one module it changes. It turns the
compare of a grant's allocation, max(G, n), from ``>`` into ``>=``. Both
pick G when n equals G, because the compare's width holds G whole.

Sharing changed the queue bank and the register block. m087's proof passes
again on the sharing RTL, where its line has moved, and the proof script now
finds a moved line as the mutant runner does. m030's harness now connects
the bank's sharing ports. Its proof was started again on the RTL with
sharing (``make mutant-proofs IDS=m030`` with one eqy job on the loaded
machine) and stopped after 6 minutes, when 643 of its 28,452 partitions had
been proven and none had failed, so it still has no result on that RTL.

One is waived:

* m039 changes the occupancy query of the multicast address manager to all
  ones while the instance is unaligned. After a reset that lasts until the
  first slot strobe, when every pool is empty and no decision comes, so the
  lookup answers zero either way. It was not proven.

m100 makes the phase 1 clear of the bank's apply evaluator set every row, so
a phase 1 with no active phase 7 since the last one writes the closed-form
lend flags. That happens only before the bank is first active. The bank's
sharing tests have sharing on through the init sweep, and they now check
that every flag stays clear until the phase 1 after the first active phase
7, so ``qm_bank_share_g1_k3`` kills it in the sweep (``make mutants
UNITS=qm IDS=m100``).

Nine rows (m111 to m119) come from the lines of plane switch-over: three in
the header receiver, three in the arbiter's drained logic and two in the
register block were drawn with ``make mutant-draw`` and ``SINCE``, each
against the plane test of its unit (``hdr_rx_chiptest``,
``oarb_drained_chiptest``, ``csr_plane_chiptest``). The draw found no line of
its kinds among the egress header builder's new lines, so m119, which drops
the drained bit from the builder's select, was written by hand against
``ehb_chiptest``. ``make mutants`` killed eight of them. One survives and is
proven equivalent:

* m116 loads the arbiter's column-busy register in every aligned clock
  instead of in phase 1 alone. The register always holds the OR of the
  sampled groups outside the clock between the phase 0 sample and phase 1,
  and the groups move only at an aligned sample, so every extra load writes
  the value it holds. ``make mutant-proofs`` proves it on
  ``rdg_oarb_drained`` alone.

m024, the reset value of the grant walker's domain valid flag, used to be
waived. Its reset value shows only when the init sweep ends before any
phase 7 since the reset. Part 4 of the ingress credit manager's testbench
drives its own phases to make that happen: aligned from phase 0, the sweep
ending in phase 1, and strobes every six clocks that hold the counter in
waiting clocks. The mutant then grants a live domain in the slot in which
the sweep ends, and the part kills it.
