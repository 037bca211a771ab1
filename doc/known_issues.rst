Known issues
============

Every item below is a feature not yet built, a check that fails, a target not
yet met or a weakness found by a model, a test, a review or by reading the
design. Tests that fail and stay in the suite are also listed, with their
reason, in ``dv/known_failures.txt``, which the test runner reads.

Features not yet built
----------------------

One feature of the requirements' later work is not built: splitting one
instance across two chips. Its specification is written (interface
specification, Split across two chips, and the architecture's section), the
protocol of its link is model-checked (``make model``, ``model/README.rst``),
and two parts of its RTL exist: the split build's sizes and link record types
in ``rdg_pkg`` under ``RDG_SPLIT``, and the split link unit
(``rtl/split``) with its unit testbench (``make test TESTS='split_link_*'``,
seven tests that pass). The other units' split changes, the split exchange
bus, the split chip top, the two-chip testbench and a lint and elaboration
build of the split build are not built, so no test runs the split at the
top. The link unit's testbench models the link as the two link registers,
the only latency the specification allows, and its model shares the unit's
reading of the points where the specification was silent (Design limits
found).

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
     - ``make synth`` and ``make synth_layout`` ran on the current RTL with
       nothing else on the machine. The full size misses 533 MHz by
       80.1 ps (Targets not met). The layout size meets it by 44.3 ps, with
       its worst path from the slot timer's phase register to an egress
       credit counter (README). The whole queue manager alone (``make
       synth_unit UNIT=qm`` and ``UNIT=qm_kept``) was not run on the
       current RTL.
   * - Layout of the units
     - ``make pnr_units`` ran on the current RTL with nothing else on the
       machine, and every unit it lays out met every target: every net
       routed, no router violation, positive setup and hold slack at both
       corners, and the routed netlist proved equal to its RTL
       (``pnr/README.rst``). The recall picker sits between the banks and
       the instance and is laid out with no unit. It was synthesized alone
       (``make synth_unit UNIT=qm_recall``) and meets the clock.
   * - Gate-level runs
     - ``make gate`` ran on the current RTL and passed the reset check and
       ``chip_uc_perm_rtt2`` (348,702 cells per instance). It runs one chip
       test on the netlists, from unknown state rather than the random state
       of the test list, whose trial mode took 50 minutes to reach the first
       slot, so no other chip test ran at gate level on this RTL.
   * - Full-size performance points
     - Every point of ``make perf`` and ``make perf-share`` ran to a result on
       the RTL of this release before its last four RTL changes. Three of
       them (each queue bank's own phase copies, each arbiter's copies of its
       decision for the banks, and the removal of a credit-manager wire that
       nothing read) change no decision, credit or order. The fourth, the
       grant walker's choice from phase 5, moves only an enable grant whose
       enable arrives in phase 6 or 7 of a slot in which the walk chooses.
       No point was run again after those changes. The points ran with no other
       simulation on the machine and at most two full-size runs at once
       (README). Two runs at 95 and 98% load side by side grow by about
       100 MB a minute each and would not have fit in the 23 GB machine, so
       the first run at 95% was stopped after 17 minutes and run again
       alone. With strobes in phase, as in every point, the slot stretch
       adds no waiting clock, and with every ``MARK`` at 0 and every bucket
       disabled marking and shaping change no decision. No full-size point
       runs with a bucket enabled or with marking on, so the shaping and
       marking figures come from the chip-test size.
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
     - ``perf_plane_switch`` ran at full size on the RTL of this release
       (above) and passed in 149 s, with one seed and one load, every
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
       the multicast address manager and the drain take free waits. The sharing allocations of the queue bank are proven for every depth on
       the sharing state alone, at unicast areas of 4 to 16 locations and
       every G, where loans and take-backs happen (``qm_share/unit_prove``,
       a k-induction of length 2 over invariants that the harness asserts,
       63 s). ``qm_share/unit_cover`` reaches a loan, a recall mark and a
       take-back, and both tasks are in ``FORMAL_TASKS``. On the whole bank
       the allocations are proven for every depth only at the formal size,
       where no loan can happen (``qm_share/prove``, 623 s), and with loans
       only to 32 clocks (4 slots) at the chip-test size
       (``qm_share/chiptest_bmc``).
   * - Coverage of the unit testbenches
     - ``make coverage`` measures the chip tests and the two-plane tests. The unit testbenches
       are not built for coverage, because each would be a Verilator build
       of its own; the chip tests alone reach the 90% targets.
   * - Time of a CI run
     - The requirements aim ``make ci`` at half an hour. The runner starts
       every job by the longest chain it heads, builds coverage first at full
       width and runs each coverage test as an ordinary job, ordered by the
       times of ``.ci/times.tsv``. The current 688 jobs took 30.1 minutes
       (1,804 s) of wall clock from a clean clone with nothing else on the
       8-core machine, ordered by the times of the 683 jobs before them, then
       27.9 minutes (1,672 s) and 30.5 minutes (1,832 s) in two runs ordered by
       the times of the first. All three ended with 680 passed and 8 known. The
       two later runs took 206 and 197 minutes of processor time, which alone
       fill 25 to 26 minutes of eight cores, so the run ends within a minute or
       two of the aim either way: the two runs in the same order differed by
       2.6 minutes. No check was shortened or dropped. ``.ci/times.tsv`` holds
       the times of the first of the three runs. The two-plane coverage runs
       hold two job slots, as in ``make test``, although under Verilator each
       holds some 230 MB.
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
     - Every ``plane2_*`` test runs with the seed of its row (``make test``),
       and ``plane2_switch20`` with three seeds (``plane2_switch20``,
       ``_s2``, ``_s3``). The two-plane tests run under coverage, but for
       ``plane2_marker_crc``, ``plane2_disable_abort`` and
       ``plane2_shaper_credit``, which have not been run under their
       Verilator seeds since their stimulus was mended.
   * - RTL cover properties
     - The coverage report tells the RTL cover properties apart by module
       and source line (227 at the chip-test size) and lists each one that
       no run hit. ``c_report_waits`` of the 16 queue banks (a pointer and
       a link memory double error found in one clock, so the second report
       waits a clock) is reached by no test, chip or unit, so that wait is
       checked by nothing. The write-through, held write and bypass of the
       arbiter's context memory and the bypass of the pointer memory cannot
       be reached in the design, and the register-file wrapper's unit test
       reaches that logic (``doc/test_plan.rst``, RTL cover properties).
   * - Two-plane scoreboard
     - The scoreboard does not require the multicast copies of an output
       that a test disabled, nor those of a fenced crosspoint's row, because
       the copies that the arrival checks filter are not seen outside. Such
       copies are still checked for duplicates and order when they are read.
       A flush by a disable is recorded per cell, not per copy as a reset
       or a reinit is, so once one output's copy of a multicast cell is
       flushed the scoreboard excuses every unread copy of that cell, and a
       copy missing at another output would pass. A cell sent to a plane
       while that plane is in reset is dropped by the model without being
       counted lost, so the scoreboard would report it as never read.
       ``plane2_reset_old`` has every input leave the plane before its
       reset, so no test sends one.

Targets not met
---------------

One target of the requirements is missed where it was measured, and one aim is
missed in two of the last three runs.

* The full-size instance misses 533 MHz in synthesis (``make synth``, with
  nothing else on the machine) by 80.1 ps. Flat, the instance with sharing
  held 24.4 GB after 4 minutes and was stopped by the out-of-memory killer
  of the 23 GB machine, so the queue bank is built once as a kept module for
  its 256 places, and nothing buffers a net at its ports. Every bank loads
  its own copy of the slot timer's phase, and every arbiter keeps one copy of
  its decision register per bank of its column, so no path from the phase or
  the decision misses. The run misses on the next border of the kept bank:
  the multicast area register of an input in the register block into the
  area inputs of the banks of its row (``u_csr.u_config.mc_area_q[30]`` to
  ``u_qm.g_group[0].g_column[0].u_bank/mc_area_i[30]``), which the bank reads
  directly for the base of its fresh pointer and for the compare that empties
  a row's pools when the area moves. Taking both from a registered copy of
  the area in the bank, as its area sizes already are, or a layout of the
  banks as hard blocks with their own input timing, is the next step
  (``syn/README.rst``, Timing at full size). The layout size (``make
  synth_layout``) meets the clock by 44.3 ps, and every unit alone meets it.
* ``make ci`` took 30.1, 27.9 and 30.5 minutes in its last three runs of the
  same 688 jobs, so it misses its aim of 30 minutes in two of three; the best
  figure is 27.9 minutes (Time of a CI run, above).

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
     - Sharing grew the unit: at full size it synthesizes to 452,586 cells
       (``make synth_units``), 15% above the 392,332 of its RTL before
       sharing, for about 11 cells per unicast domain in the coalescers (the
       select of the grant operand, through which a loan's second credit
       enters a domain total) and the grant walker's sharing grant. Only a grant that
       lands on an unfrozen domain in the slot of its loan takes the amount
       plus one. The specification sends grants only to frozen domains, so
       at chip level the case needs an exchange double error that drops a
       revoke, which the pins cannot make, and no chip test or cover point
       reaches it. The random parts of the unit testbench never reach it
       either, so a directed part of that testbench reaches it 48 times in
       every ``icrd_*`` test, compares every coalescer total with the model
       in every slot, and fails the test below that count. Mutant m124,
       which drops the plus one, is killed by ``icrd_chiptest_group0``.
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
       test runs with one seed, but for ``plane2_switch20``, which runs with
       three.
   * - Drain time of the two-plane tests
     - A header CRC error resyncs its row in all four instances, which
       freezes all 68 domains of the input at once, and the credit
       protocol's rule then asks for a ``DRAIN_TIME`` of at least 137 + R - 3
       slots at the chip-test size (interface specification, drain time).
       ``plane2_marker_crc`` and ``drain_meets_enable`` set their drain time
       by that rule. The other two-plane tests keep 64 slots, which is also
       below the rule for the resize of a row in all four instances in
       ``plane2_mode_resize``. That test passed with its own seed and three
       others, but its margin was not analysed.
   * - Split link unit
     - Where the specification was silent, the link unit and its
       testbench decide alike, so these points are not checked against a
       second reading: a decision of the drain sequencer valid in phase 7 of
       slot d - 1 is the decision of slot d and takes effect at phase 0 of
       d + 2; half 1's request word is decoded in phase 6 straight from the
       input register; the copy records leave through the encoder with no
       register of the unit; a double error of a copy record counts as a
       cause of the next slot; the alive word's check is computed over
       phases 1 and 2; at most one decision is handed over in two slots
       (an assertion); the lowest cause number is recorded when several
       hold. The split exchange bus still has the unsplit build's lanes
       (``xch_records_t``), and the exchange records are not in the link
       unit.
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
       model sends every grant in the slot that the order of the grants
       gives it, enable grants included. The register layer passes each
       ``PORT_EN`` write on with the slot and phase of its access phase, the
       model follows the enable wait and the walk clock by clock, and it
       completes a drain or recall only at the end of a slot in which no
       grant of the instance waits. ``drain_meets_enable`` makes two
       resyncs meet the enable grants of another port. The chip testbench
       sees a grant only through the coalesced updates of the egress
       headers, so a grant of the wrong domain is caught but a right grant
       one slot late is not always caught. The enable walk tests
       (``drain_enable_*``) therefore also compare every enable grant of the
       model with a walk of their own, written from the specification's rule
       alone. The model applies a direct ``PORT_EN`` write to the arrival
       checks for the whole slot of its access phase, where the
       specification (Arrival path) takes ``PORT_EN`` as it stands in phase 6,
       so a header of an input enabled with an access phase of 6 or 7 in the
       header's slot would be predicted one slot early. No test sends such a
       header: ``drain_enable_timing`` keeps a re-enabled input silent until
       every instance has been written, and sends no multicast, so the
       model's fan-out filter and its egress credit wait at a direct enable
       that follows a disable are not checked either. The test layer's own
       record of the enables is updated only once all four instances have
       been written, about three slots, so the enable tests at a
       ``DRAIN_TIME`` of 0 or 1 bring the chip up at 8 first. For an enable
       written during the init sweep, the model finds the slot of the
       sweep's end by counting clocks, which is one slot off when a waiting
       clock falls in between. It takes the specification's bound of
       ``XP_DEPTH + 8`` clocks as the end of the sweep, which matches the
       RTL at the chip-test size (40 clocks) but not at full size, where the
       RTL's sweep takes 128 clocks against 136. The
       model does not defer a release whose crosspoint is fenced
       between the arbiter's sample and the head pick (only a scrub or
       prefetch error in the phase-0 clock can do it), and no chip test
       makes one. No chip test sends a multicast whose whole fan-out is
       fenced, or one that meets two fenced crosspoints.

Tests that fail
---------------

No test and no coverage run fails, so ``dv/known_failures.txt`` holds only
mutants (Mutants that survive).

Four chip tests that failed before now pass. ``mc_fence_resync_early``
failed while the specification did not say which row takes the release
lanes of a slot. The specification now gives the lanes of a slot to the
lowest row with records at its start, and sends the other rows' records on
their immediate records of the next slot, as the RTL does. This order
cannot starve a row, because a row's count grows only by its own deferrals
and reinits and each row also sends one record a slot on its own immediate
record. The model follows that order.

``plane2_marker_crc`` failed because the test programmed a ``DRAIN_TIME`` of
64 slots, below the rule of the credit protocol. A marker with a CRC error
resyncs its row in all four instances and so freezes all 68 domains of the
input, and the rule then asks for 137 + R - 3 slots. In the failing run the
coalescer of input 2 sent the first revoke of domain 67, the last in its
round robin, on the egress header of slot 897, instance 3 granted the domain
in slot 901, and the interface received the revoke only in slot 903, holding
until then the 8 credits it had before the resync. The RTL and the model
were right. The test now sets its drain time by the rule, the
specification's drain-time paragraph names the cases that freeze an input in
all four instances, and ``mc_crc_resync_inflight`` checks the same resync on
one plane with multicast copies of the input queued through the row's
grants.

``plane2_disable_abort`` and ``plane2_shaper_credit`` failed because their
stimulus did not make the case they name, while each plane's model agreed
with the RTL in every slot. In ``plane2_disable_abort`` the row's 12 cells
had passed into the 32-cell egress buffer of the stopped output, so the row
was empty when the disable was checked. The row's cells are now held behind
one output of each instance with an egress limit of 4, and the input goes
silent before the switch-over back to X, in which it is disabled on Y with
``DRAIN_TIMEOUT`` 150. Every instance aborts in slot S1 + 150 (slots 877 to
880 for input 8), and the switch-over completes without loss. In
``plane2_shaper_credit`` the bench gave the egress credit back and the port
bucket released at its rate, but the shaped output of Y had filled with the
traffic of the whole first switch-over (771 slots), which a rate of 4,096
cannot clear in the 3,000 slots of the time-out. The test now bounds that
backlog and shapes at 16,384. It checks that both held outputs still hold
cells when the credit comes back, and that each shows drained in the slot
after the one the bench predicts.

The two tests of a strobe out of phase in a phase 7 clock
(``commit_strobe_phase7``, ``commit_strobe_phase7_traffic``), which failed
under release 1.0's rule, pass with the slot stretch and left
``dv/known_failures.txt``.

Mutants that survive
--------------------

A hundred and twenty-one mutants (deliberate one-line test bugs in copies of
the RTL, listed in ``dv/mutants.tsv``) run in CI. Seven were drawn from the lines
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
finds a moved line as the mutant runner does. On the RTL with sharing the
whole bank makes some 28,000 partitions, so m030 is now proven on
``rdg_qm_bank`` alone, with its four parts as black boxes and the phases as
free inputs. ``make mutant-proofs IDS=m030`` proved its 535 partitions in
274 s on the RTL before the banks' phase copies. On the current RTL, where
the bank's logic reads its own phase copy loaded from the free next-phase
input, one of 537 partitions (``single_found.1``) is not proven, so m030 has
no proof on the current RTL. It still survives every test and stays listed.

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

Five rows come from the last changes. m120 to m123 are from the phase copies
of the queue banks: m120 of the slot timer's next aligned flag, against
``slot_timer``, m121 and m122 drawn from the bank's new lines, against
``qm_bank_random``, and m123, the reset of a bank's aligned copy, written
by hand. m124 drops the plus one of a grant that lands beside a loan, against
``icrd_chiptest_group0``. Each was killed by ``make mutants`` (m121 only
since the bank testbench checks the dequeue record in phase 0).

Five rows (m125 to m129) were written by hand against the grant walker's
copies of phase 5: the walk's candidates built from the input, output,
sub-port mode or multicast register of phase 6 in place of its copy, and
from the whole fresh matrix of phase 6, as before the copies. Each runs
``icrd_chiptest_group0``, whose walk part makes a setting arrive in phase 5,
6 or 7 of a walked slot, and ``make mutants`` killed all five. Only an enable
can arrive in phase 6 at chip level, because a disable, a mode change and a
resize of a live port apply under the drain's hold and a direct write of
the mode or area takes effect only on a disabled port. So m125, m127 and
m128 change nothing that the pins can see, and only the unit testbench,
which drives the settings itself, kills them.

m130 to m133 are drawn from the arbiter's decision copies for the queue
banks, and m134, which loads the copies one decision behind, was written by
hand because the draw took no line of the copies but their reset. Each runs
``oarb_random_subport_full``, and ``make mutants`` killed all five. A bank
reads its copy only in phase 4, so a copy whose valid bit is wrong in
another phase changes nothing that a chip test sees. The arbiter's
assertion that every copy equals its decision, and the unit testbench's
check of every copy against the model in phase 4, catch such faults.
