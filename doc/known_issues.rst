Known issues
============

Every item below is a feature not yet built, a check that fails, a target not
yet met or a weakness found by a model, a test, a review or by reading the
design. Tests that fail and stay in the suite are also listed, with their
reason, in ``dv/known_failures.txt``, which the test runner reads.

Features not yet built
----------------------

Two features of the requirements' later work are not built: hitless
switch-over between redundant fabric planes and splitting one instance
across two chips.

Checks not run or limited
-------------------------

Every feature of release 1.0 and the three later features built so far run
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
   * - Synthesis and layout with sharing
     - The units that sharing changed were synthesized alone at full size
       (``make synth_unit``) and all meet 533 MHz. ``make synth`` was not
       run on the RTL with sharing, and the one run of ``make synth_layout``
       on it was stopped by the out-of-memory killer after 14.5 minutes
       beside other simulations, so both instance figures of the README are
       from the RTL before sharing. The six units that sharing changed and
       that are laid out alone were laid out again (``make pnr_unit``, the
       ingress credit manager finished by ``make pnr_finish``) and met every
       timing and routing target. The equivalence checks of the five smaller
       routed netlists passed. The ingress credit manager was laid out again
       on the RTL with the loan in the grant operand (``make pnr_unit
       UNIT=icrd``, 443,951 cells), and every net is routed with no router
       violation and positive setup and hold slack at both corners. The
       equivalence check of that routed netlist, now on four threads with a
       two-hour budget, proved it equal to its RTL in 15 minutes, so this
       run meets every target (``pnr/README.rst``). The routed netlist of
       the sharing RTL before that change was never proven. The recall
       picker sits between the banks and the instance and is laid out with
       no unit.
   * - Gate-level runs
     - On the RTL with sharing ``make gate`` ran ``chip_uc_perm_rtt2`` and,
       by ``GATE_TEST``, ``chip_share_recall_drains`` on the netlists, and
       both passed (``pnr/README.rst``). ``make gate`` runs one chip test (``chip_uc_perm_rtt2``) on the
       netlists, from unknown state rather than the random state of the
       test list, whose trial mode took 50 minutes to reach the first slot.
   * - Full-size performance points
     - On the RTL with sharing (every enable clear) only ``perf_throughput_50``
       and ``perf_work_rtt64`` of ``make perf`` were run again, and both
       gave their earlier figures. ``perf_latency`` was started and stopped
       after the simulator reported internal faults and restarted itself, so
       it has no result on that RTL. The sharing points of ``make
       perf-share`` ran before the picker's rule for ``RECALL_IDLE`` 0
       (README). Every point of ``make perf`` ran on the RTL with output rate shaping,
       with every bucket disabled, and was not run again with congestion
       marking or with the slot stretch. With strobes in phase, as in every
       perf point, the stretch adds no waiting clock and changes no
       decision, and every chip test passes on it. With every ``MARK`` at 0 the marking logic changes no
       decision, credit or order: every arbiter unit test at full size
       printed the same log as before, and every earlier chip test passes.
       No full-size point runs with a bucket enabled or with marking on, so
       the shaping and marking figures come from the chip-test size.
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
       every depth at the formal size, where the four domains of a
       4-location crosspoint all sit at G = 1 and no loan can happen, so the
       bounds with loans and take-backs are proven only to 32 clocks (4
       slots) at the chip-test size (``qm_share/chiptest_bmc``), and a loan
       is reached in the cover task at step 22. The prove task took 21
       minutes on a loaded machine.
   * - Coverage of the unit testbenches
     - ``make coverage`` measures the chip tests only. The unit testbenches
       are not built for coverage, because each would be a Verilator build
       of its own; the chip tests alone reach the 90% targets.
   * - Time of a CI run
     - The requirements aim ``make ci`` at half an hour. Before congestion
       marking a run of ``.ci/run`` from a clean clone on the idle 8-core
       machine took about 27 minutes for 317 checks, and with marking 35.7
       minutes for 375, so the aim was missed by 5.7 minutes then. With the
       slot stretch and dynamic sharing (522 checks) no run was made on the
       idle machine. A run beside other builds and simulations took 65
       minutes for the 434 checks before sharing, and a second, with
       sharing, was stopped after 56 minutes with coverage still running
       (477 checks passed). Coverage sets the time, because it waits for the
       Verilator build of the instance library and the chip testbench while
       the other checks hold most cores, and sharing added 14 chip tests to
       it. No check was shortened or dropped to meet the aim.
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

Targets not met
---------------

Every target of the requirements that has been measured is met. The
throughput points at 95 and 98% load, which missed over 20,000-slot windows
because even an ideal output-queued switch was still filling its queues,
meet the target over 100,000-slot windows after a 20,000-slot warm-up
(``make perf``, README).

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
     - The scoreboard learns a sharing domain's allocation after a drain or
       resync grant with cells still queued only from the next credit update
       of its interface, which can come a few slots late. If the crosspoint
       departs in between, the model takes the allocation from the reported
       total, leaves that crosspoint's invariant unchecked for 144 slots and
       allows the loan and take-back counters the counted difference (the
       tests print it as departures in doubt: 142 and 144 in two tests, 0 in
       the others). The chip-test crosspoint holds 32 locations, so port
       mode at ``UC_LIMIT`` 128 (design review row 48) runs with a limit of
       32, and the bank's full-size rows (U = 128) are unit tests.
   * - Marks cleared by a grant or an apply
     - The specification clears a recall mark at a grant or an apply that
       covers its domain, and the bank does so, but every grant and apply
       follows a revoke of the same domains, which clears the mark first.
       No test, at chip or unit level, makes a grant or an apply meet a
       standing mark, so those two clearing paths are not exercised.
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
   * - Chip-level gaps
     - Exchange SEC-DED errors cannot be reached from the chip's pins and
       are tested in the exchange's own testbench. An injected context parity
       error reaches bits 0 to 255 of a context word, so at full size only
       rows 0 to 19 can be hit (the 212-bit word of the chip-test size is
       covered whole), and a clear of a context between an injection and
       its read is not tested at chip level. The
       chip-level model learns the slot of a fence from the store commands
       or from ``FENCE``, so the scheduling of a fenced crosspoint's output
       is not checked from the injection to the end of the test. A
       multicast release deferred by a grant of an output's set or of an
       enable is followed loosely, because those grants go out in a free
       order. The model does not defer a release whose crosspoint is fenced
       between the arbiter's sample and the head pick (only a scrub or
       prefetch error in the phase-0 clock can do it), and no chip test
       makes one. No chip test sends a multicast whose whole fan-out is
       fenced, or one that meets two fenced crosspoints.

Tests that fail
---------------

No test of the list fails. The two tests of a strobe out of phase in a
phase 7 clock (``commit_strobe_phase7``, ``commit_strobe_phase7_traffic``),
which failed under release 1.0's rule, pass with the slot stretch and left
``dv/known_failures.txt``.

Mutants that survive
--------------------

A hundred and two mutants (deliberate one-line test bugs in copies of the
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
queue manager's bank wiring runs ``qm_random``. Seventeen of them are
killed. Eight rows left the table because their lines or files were
rewritten (m006, m011, m012, m034, m009 of the old slot timer's error line,
m073 of the drain's reinit mask, m031 of the drain's request decode, which
now reads the request that a recall hands back, and m109 of the grant
walker's domain hold matrix, whose multicast column nothing read and which
was removed).

Eight survive and are listed in ``dv/known_failures.txt``. Six are proven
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
the bank's sharing ports, but its proof has not been run again on the
sharing RTL.

One is waived:

* m039 changes the occupancy query of the multicast address manager to all
  ones while the instance is unaligned. After a reset that lasts until the
  first slot strobe, when every pool is empty and no decision comes, so the
  lookup answers zero either way. It was not proven.

One is a gap of the queue bank's testbench:

* m100 makes the phase 1 clear of the bank's apply evaluator set every row.
  Since every active phase 7 reloads the evaluator, the fault shows only in
  a second phase 1 with no active phase 7 since the first, which happens
  only before the bank is first active (the init sweep, or slots before the
  first strobe). That phase 1 then writes the closed-form lend flags of
  every sharing crosspoint, where the design keeps them clear until the
  phase 1 after the first apply. No decision reads them in that window, so
  the chip is not affected, but the bank's flags break their rule. The bank
  test turns sharing on only after the init sweep, and it skips the flags of
  a crosspoint whose settings are pending. A test that enables sharing in
  sub-port mode during the init sweep, with a guarantee below a quarter of
  the unicast area and below the limit, and checks that every flag stays
  clear until the phase 1 after the first active phase 7, kills it.

m024, the reset value of the grant walker's domain valid flag, used to be
waived. Its reset value shows only when the init sweep ends before any
phase 7 since the reset. Part 4 of the ingress credit manager's testbench
drives its own phases to make that happen: aligned from phase 0, the sweep
ending in phase 1, and strobes every six clocks that hold the counter in
waiting clocks. The mutant then grants a live domain in the slot in which
the sweep ends, and the part kills it.
