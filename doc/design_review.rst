Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and who worked concrete cases through it. Each row
below is a fault they could show, the fix now in the design, and the test or
run that covers it. The names are tests in the test list unless a model run
is named. Where part of a row is "not yet covered", no test shows that part
yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - A one-cell queue is picked in two slots in a row, because head equal to
       tail is only in the pointer memory, read after the decision. The second
       pick retrieves a stale address and returns an extra credit.
     - serious
     - Last-cell flag in flops beside the non-empty flag; the decision clears
       non-empty when last-cell is set, and the bank refreshes last-cell
       before the next decision.
     - oarb_single_queue_full, qm_bank_one_queue, review_one_cell_queue;
       queue bank model (make model)
   * - 2
     - Sub-port mode with only SP0 and SP1 loaded: the SP2 and SP3 turns pass
       to an empty multicast destination and the output is at most 75% busy.
     - serious
     - The SP, MC pattern is a priority order; a turn with nothing eligible
       goes to the next destination that has something.
     - oarb_rotation_full, review_rotation, review_rotation_one
   * - 3
     - Bits of draining outputs are filtered, so cells sent under valid
       credits during a mode change are lost.
     - serious
     - Only disabled outputs are filtered; a draining output stays enabled
       until its drain applies.
     - hdr_rx_full (an enabled output is never filtered), drain_mode_load
       (sub-port mode change while the other ports run at full load, no
       cell lost)
   * - 4
     - A multicast whose only bit is a disabled output allocates nothing and
       returns no credit, so the row's multicast credits leak away.
     - serious
     - A good multicast with an empty filtered fan-out counts as one immediate
       release of its row.
     - hdr_rx_full, mcam_full, chip_mc_disabled, review_mc_disabled_only
   * - 5
     - Rows with different multicast areas share one output limit, so a row
       with a large multicast area is granted more credits than its
       sub-port area holds.
     - serious
     - A domain's limit is the smaller of the output's limit and its area.
     - review_mixed_areas, chip_uc_mc_areas
   * - 6
     - A mode change reloads the multicast egress credit while copies sit in
       the egress buffer, and the buffer overflows; the same after a reset
       with full egress buffers.
     - serious
     - A mode change reloads only the unicast areas; at enable the tracker
       waits for every area to report empty.
     - ecrd_enable_full (no credit until every area reports empty),
       drain_mode_mc_egress (mode change with multicast copies in the egress
       buffer)
   * - 7
     - A port with a dead line card (no egress credit) never drains, and every
       later drain waits behind it; a lost egress field at limit 1 stops a
       sub-port.
     - serious
     - A disable flushes its queues; egress reports carry running totals; a
       drain has a time-out.
     - ecrd_lost_full (lost report healed at limit 1), drain_disable_mc
       (flush of a disabled port), drain_timeout and drain_credit_2 (stalled
       egress past the time-out)
   * - 8
     - A double error fences a crosspoint, but allocation still pops its
       corrupted free list and can hand out a live location.
     - serious
     - The fence stops allocation too; a drain reinitializes the crosspoint
       and counts the lost cells.
     - qm_bank_errors (a double error fences allocation), drain_fence (the
       recovery drain reinitializes the fenced crosspoints and counts the
       lost cells)
   * - 9
     - A header with a bad CRC, or an exchange record dropped on a parity
       error, loses credits for good; at limit 1 the domain stops.
     - serious
     - SEC-DED on exchange records; a CRC error starts a resync; updates carry
       running totals and are refreshed.
     - fcx_full (every single error corrected), review_lost_update,
       chip_err_crc and drain_credit_5 (CRC resync)
   * - 10
     - With the credit limit equal to a round trip that excludes the core, the
       core holds each credit two more slots, so an output is at most 97%
       busy (50% at a round trip of 2).
     - serious
     - The round trip is the whole loop including the core's two slots, as in
       the reference paper.
     - chip_uc_perm_rtt2, chip_uc_perm_rtt32, review_perm_rtt2,
       review_perm_rtt32 (core share 2 slots, busy at least 99.5%); a round
       trip of 64 needs the full size and is not yet run
   * - 11
     - The phase counter restarts at reset, so the first strobe after every
       reset is out of phase and raises an error.
     - minor
     - The first strobe after reset aligns silently; headers are ignored until
       it has.
     - hdr_rx_full_timer, chip_err_slot_phase, review_first_strobe
   * - 12
     - At the layout size the bank arrays become about 235,000 flops.
     - minor
     - The RAM wrapper maps the link and pointer arrays to register-file
       macros at every size.
     - common_ram_32x40, common_ram_40x60 (the layout-size memories map to
       macros); the layout cell count is not yet measured

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 13
     - Under full load some domain of an input always changes, so with
       changed domains first no refresh is ever sent. A lost update of a
       domain at limit 1 is never healed, and a lost revoke followed by a
       grant doubles an interface's credits.
     - serious
     - One refresh turn every ``REFRESH_PERIOD`` slots; revokes and their
       repeats go ahead of credit updates; the drain time covers the bound.
     - icrd_full_group1 (refresh turns ahead of revokes, revokes ahead of
       changed domains), review_lost_update; credit protocol model cases 3
       and 4 (make model)
   * - 14
     - Records for a foreign input were serialized over a slot, so the credit
       left a slot late and a flow from input 0 to output 16 at limit 2 and
       round trip 2 ran at 67%.
     - serious
     - Every record of a slot goes in parallel on one wide exchange bus at
       phase 5, and the clock-by-clock budget (architecture, "Slot and
       phases") meets the egress header of the next slot.
     - review_perm_rtt2 (every flow through the exchange, core share 2 slots,
       busy 100%)
   * - 15
     - A drain that times out leaves its domains revoked, and the port stays
       without credit after the stalled egress recovers.
     - serious
     - An aborted drain grants each affected domain its old limit minus its
       occupancy, as a resync does.
     - credit protocol model case 2 (make model), drain_timeout,
       drain_credit_2
   * - 16
     - A port cannot be disabled while other inputs keep sending multicast to
       it, because new copies arrive as fast as the flush removes them.
     - serious
     - From the start of the flush the output's bit is cleared from arriving
       multicast headers, with the immediate-release rule.
     - drain_disable_mc, drain_same_slot
   * - 17
     - An egress interface that reports its five areas in turn lengthens the
       egress credit loop, so a permutation at egress limit 64 reaches only
       94% busy.
     - serious
     - The egress interface reports changed areas first and refreshes in one
       slot of every 1,024.
     - review_egress_loop2, review_egress_loop64 (busy 99.9% with the egress
       limit equal to the egress loop)

Third review
------------

The drain sequencer and the multi-layer class scheduler were reviewed the
same way once their rules were in the specification, by reviewers who had
only the requirements and the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 18
     - Enable grants still waiting when a later drain revokes the same
       domains go out in the middle of that drain, and the drain's own grant
       then doubles the credits (enable then mode change, enable then CRC
       resync, enable then disable).
     - serious
     - A revoke holds its domains away from the enable grants until the
       drain hands over its grant set, or until they stop being live.
     - icrd_chiptest_group0 (revoke in the middle of a grant set),
       drain_requests (back-to-back requests)
   * - 19
     - A grant of the limit minus the occupancy is negative when the
       occupancy is above the limit: a limit lowered while cells are queued,
       or a multicast resize below the addresses that a reinit releases only
       later.
     - serious
     - Credit limits of enabled ports take no direct write. The resize case
       is not fixed (known issues).
     - csr_full (limit writes of enabled ports ignored); the resize case is
       fixed by row 32 and covered by mc_resize_fence
   * - 20
     - Two inputs with frequent header CRC errors take turns in hardware
       resyncs forever, so no queued request ever starts and the resync of
       a third input never runs.
     - serious
     - After a hardware resync the oldest queued request goes first, and
       pending hardware resyncs are served in round-robin order.
     - drain_unit_crc_storm_chiptest, drain_unit_crc_storm_full
   * - 21
     - A hardware resync after a CRC error on input p also revokes column p,
       stalling output p for every input for a drain time.
     - minor
     - A hardware resync covers row p only.
     - drain_unit_crc_chiptest, drain_unit_crc_full
   * - 22
     - Cells discarded by a flush, lost at a reinit or read with a double
       error get no retrieve command, yet their locations are stored again.
     - minor
     - The specification states that a store command overwrites the
       location.
     - drain_disable_mc, drain_fence (the data-slice model frees such
       locations)
   * - 23
     - The waits could count slots before the first slot strobe, so grants
       land before any revoke has gone out.
     - minor
     - The waits count aligned slots only (as the RTL does), now stated.
     - icrd_chiptest_group0 (a reset aligned from its first clock),
       drain_unit_reset_chiptest
   * - 24
     - The stated revoke delivery bound (``REVOKE_REPEATS`` slots) is false
       when many domains are frozen at once, and the drain-time formula
       divides by zero at ``REFRESH_PERIOD`` 1.
     - minor
     - The bound is the drain-time bound W, valid for a refresh period of 2
       or more.
     - credit protocol model (make model)
   * - 25
     - A commit of new crosspoint weights keeps the old values, so a light
       row can wait thousands of decisions and the shares after the commit
       miss the 2% target; the same when the eligible set shrinks.
     - serious
     - Every eligible value is limited by the sum of the eligible weights
       of its decision.
     - oarb_weight_commit_full, oarb_weight_commit_chiptest,
       oarb_shrink_full
   * - 26
     - "The weights hold for a crosspoint's service summed over its classes"
       is false when rows carry different classes.
     - minor
     - The statement is limited to rows eligible in the same decisions.
     - class_mixed_saturated (rows with the same class mix)
   * - 27
     - A strict multicast flood cuts a unicast class's minimum, because
       minimums hold per destination and the turn rule sets the
       destination's share first.
     - minor
     - The specification states the per-destination minimum and the worst
       destination share.
     - class_strict_flood (same-destination flood), class_mc_strict_flood
       (multicast flood)
   * - 28
     - A commit that sets a minimum to 0 leaves its class behind, so it
       still goes first.
     - minor
     - At a commit, M of a class whose minimum or mode changed is clamped to
       at most 0.
     - oarb_class_minimum_zero_full
   * - 29
     - A slot strobe out of phase in the middle of the spread update leaves
       a decision half applied.
     - minor
     - A decision counts only when phases 0 to 4 come in five consecutive
       clocks; otherwise nothing of it is written. (Replaced by the slot
       stretch of row 49, under which a strobe never breaks a decision.)
     - oarb_class_commit_realign_full, oarb_class_commit_realign_chiptest

Fourth review
-------------

The change to one crosspoint round robin per destination and class, the
grant after a reinit's release records and the two-slot multicast credit
share was reviewed the same way, on the changed plan. The rule of the
contexts was then worked through with concrete cases from the specification
alone before its RTL was written (equal weights over 40 contexts, extreme
weights, a strict rotation, commits, clears, parity and the wait bound), and
the specification was sharpened where a case was unclear.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 30
     - All 64 rows saturated in every class at equal weights. If every
       context starts at zero and steps through rows 0 to 63 in the same
       order, the partial rounds of the 32 unicast contexts favour the same
       rows in a 10,000-slot window (rows 56 to 63 get 128 decisions against
       156, about 18% short).
     - serious
     - Each context has a start row of its own, which sets its tie order,
       so the contexts' partial rounds fall on different rows.
     - oarb_subport_saturated_full, oarb_subport_saturated_chiptest,
       class_subport_equal
   * - 31
     - A stuck bit in one context word fails parity at every read. If the
       word then read as zero and ties went to the first row, that row would
       win every decision of the context.
     - serious
     - A word that fails parity is counted and raises an interrupt, its
       values count as zero, the decision goes to the context's round-robin
       pointer in flops, and the word is written back with zeros.
     - oarb_context_stuck_full, oarb_context_stuck_chiptest,
       oarb_context_inject_full, class_context_parity
   * - 32
     - A multicast resize over a fenced crosspoint. The reinit's release
       records can go out after the row's grant, so the interface holds more
       credits than the smaller new area and compliant cells are dropped as
       violations.
     - serious
     - The row's grant set waits until no release record of the reinit is
       pending, and the records also use the row's own immediate record, so
       the wait is bounded.
     - mc_resize_fence, drain_unit_* (records pending), mcam unit tests
   * - 33
     - A remote multicast row. Reading the context adds clocks before the
       winner is known, the head address comes one read later, and the
       last-copy release must cross the exchange in time for the egress
       header of the next slot. For 48 of 64 rows it misses by a slot.
     - serious
     - The banks keep copies of the multicast heads in flops and hand over
       the heads of the picked class in phase 1, so the last copy is known
       when the decision is, and the release goes on the exchange in the
       slot of the departure. The few releases that cannot be found early
       (a crosspoint reinitialized or fenced in the clock before, a row
       whose occupancy is looked up for a grant) are deferred and counted.
     - mc_perm_rtt2, mc_perm_rtt16, perf_mc_perm (make perf)
   * - 34
     - Four unicast arrivals and a departure in one bank need five one-field
       writes to a link word, and the macros have no write mask.
     - rejected
     - The register-file macros have a write mask, which the RAM wrapper
       drives per field; the bank's schedule stands.
     - none
   * - 35
     - A drain covering a fenced crosspoint waits for queues that the fence
       keeps from being served.
     - rejected
     - Already in the design: the empty check counts a fenced crosspoint as
       empty, and the reinit discards and counts its cells.
     - drain_fence

Review of output rate shaping
-----------------------------

Output rate shaping was reviewed in the same way before its specification
and RTL were written. One reviewer had the requirements and the plan with its
section on shaping, and worked bucket arithmetic, turn order and drains
through concrete cases. The rule in the specification (Rate shaping) was
written from the fixed plan.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 36
     - Sub-port mode, all four sub-ports and multicast backlogged, port
       bucket at half a cell per slot. If the turn pointer moved every slot,
       the bucket would open only on turns of one parity, so multicast (or
       two of the sub-ports) would never be served and the rows' shared
       pools would fill for the whole group.
     - serious (already avoided in the design)
     - The turn pointer moves only when a cell is picked, as it did before
       shaping. The specification states it.
     - oarb_shape_turns_chiptest, shape_subport_turns
   * - 37
     - Depth 1, rate 65,535/65,536, backlogged. If the refill were clamped to
       one cell after a pick left 0.99998, the fraction would be lost and the
       destination would get one cell in two slots (R = 49,152 would give
       68 Gb/s instead of 102).
     - serious
     - The clamp to the depth comes before the refill, T = min(T' - c,
       D) + R, so the fraction carries over at every depth. The count has 9
       integer bits.
     - oarb_shape_depth1_chiptest, shape_depth1
   * - 38
     - Output 5's port bucket at rate 0, and port 9 disabled while cells of
       row 9 wait at crosspoint (9, 5). They would never leave, the drain
       would time out, every later drain and resync would wait behind it,
       and multicast of every row that reaches output 5 would stop.
     - serious
     - A rate of 0 counts as 1, so no enabled bucket stops for good. Drains
       other than a flush keep the buckets in force, the specification gives
       the drain time that a shaped output adds, and the time-out aborts as
       before.
     - shape_drain_disable, shape_drain_timeout, oarb_shape_rates_chiptest
       (rate 0)
   * - 39
     - A bucket enabled at the top rate 65,535 with a permanent backlog
       loses 1/65,536 token a slot and idles one slot in 65,536, so no
       enabled setting would be transparent.
     - minor
     - The rate holds 1 to 65,536 (17 bits), so the top rate is exactly one
       cell per slot.
     - oarb_shape_top_rate_chiptest

Review of congestion marking
----------------------------

Congestion marking was reviewed in the same way before its specification
and RTL were written. One reviewer had the requirements and the plan with its
section on marking, and worked hotspots, classes, mode changes and flushes
through concrete cases. The reviewer also checked the CRC arithmetic (0xFC
over a leading zero bit gives 0xFF), the counter widths, the clock budget of
the compares and of the 64-to-1 select, and the same-slot cases of counts,
applies, reinits and commits, and found no fault there. The rule in the
specification (Congestion marking) was written from the fixed plan.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 40
     - Two inputs send at full rate to sub-port 0 of one output with limit
       32, one at round trip 2 and one at 64. A backlogged flow holds about
       L - r (R - 1) cells in its crosspoint, so the near crosspoint holds 32
       and the far one 1 at every decision. A crosspoint backlog threshold of
       2 to 32 marks every near cell and no far cell, and with
       L <= r (R - 1) + 1 no threshold tells a hotspot from a permutation.
       A far input alone behind a slow egress is never marked.
     - serious
     - A second condition, contention: the number of the output's
       crosspoints whose queue of the cell's destination and class holds a
       cell, against a threshold of its own, which does not depend on round
       trips or limits. The specification gives the formula, says when the
       backlog condition can mark (L >= r (R - 1) + K) and advises small
       thresholds.
     - mark_hotspot_near_far, mark_hotspot_3to1, mark_hotspot_4to1,
       mark_far_slow_egress, mark_far_shaped
   * - 41
     - Port mode, L = R = 64. Inputs A and B send class 5 at full rate to
       output o (a 2:1 hotspot, 33 to 64 cells per crosspoint), and B and C
       each send class 0 at 1%. The area count is shared by the classes, so
       every class 0 cell of B would be marked and none of C, although the
       two flows are alike.
     - serious
     - The backlog condition needs the cell not to be the last of its queue,
       and the contention condition is counted per class.
     - mark_class_light
   * - 42
     - A threshold of 48 set in port mode marks nothing after a change to
       sub-port mode, and one threshold per output cannot follow rows whose
       multicast areas differ.
     - minor
     - Thresholds are absolute. The specification advises small thresholds
       near the baseline of 1, where area sizes do not matter, and says that
       software rewrites them when areas shrink.
     - mark_mode_change, mark_resize
   * - 43
     - Limit 2, round trip 2. If a measure counted the decision slot's own
       arrival, a permutation would measure 2, as would a 2:1 hotspot held at
       its limit, so no threshold would separate them.
     - minor
     - Every measure is sampled before any arrival of the decision slot and
       after every departure decided before it, so the baseline is exactly 1.
       The specification states the sample point.
     - mark_perm_rtt2, mark_perm_rtt32
   * - 44
     - Port p is flushed with five of row i's copies queued to it. A flush
       discard clears fan-out bits but is not a departure, so a count lowered
       only by departures would stay at 5 and overstate every later copy of
       row i at output p.
     - minor
     - The multicast count is the number of set fan-out bits of its row and
       output, changed in exactly the clocks in which those bits change, and
       an assertion checks it against the bits in every test.
     - mark_disable_flush_mc, mcam_mark_counts, proof mcam count

Review of dynamic sharing and the slot stretch
----------------------------------------------

The plan's section on slot timing was changed so that a slot strobe out of
phase stretches the running slot instead of cutting it, and the change was
reviewed with the plan's section on dynamic sharing of crosspoint locations.
Rows 45 to 48 are the findings on sharing. Their fixes were first checked by
the sharing model of the credit protocol (``model/README.rst``), whose runs
with one fix removed find each fault, and then by the unit and chip tests in
the last column on the RTL of sharing. Row 49 is the finding on the strobe
itself.

Release 1.0 restarted the phase counter at the strobe, so a strobe in phase 7
skipped phase 0 and lost the store commands of the cut slot's arrivals and
the credit records of its departures, and every unit had grown cases for
slots that began at phase 1. The stretch makes every slot whole. It also
replaces the fix of row 29: a decision can no longer be broken by a strobe,
so the arbiter no longer checks that its phases came in a row.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 45
     - U = 128, G = 8, k = 3, one domain of a crosspoint at A = 93 and three
       at 8. The row is resized to U = 64 and its grants go one per slot, so
       the first domain granted gets A = 8 beside the old 93. The sum is 117,
       F is negative and T below zero, each departure of that domain takes a
       credit back until A = 0, and it never sends again. A mode change that
       raises G does the same.
     - serious
     - The apply sets every allocation of the covered crosspoints to G under
       the new settings, and so does a direct write to a disabled port. F is
       never negative, and a take-back needs A > G.
     - model share_resize_* and share_unfixed_apply, share_unfixed_write
       (cases share_1, share_2); ``chip_share_resize_mode_loans``,
       ``chip_share_case1``, ``chip_share_case2``, ``qm_bank_share_case_1``
       and the bank assertions of ΣA <= U and A >= G, proven by the
       ``qm_share`` tasks of ``make formal``
   * - 46
     - G = 1, k = 3, a lone flow at A = 112. A header CRC error resyncs its
       row, and the last departure before the grant is a loan, so the
       take-back flag is set. The grant sets A = 1, nothing evaluates the
       crosspoint again, the next departure takes back its credit and the
       domain is left with none.
     - serious
     - The flags are evaluated again after every change of an allocation:
       each bank evaluates the departing and the granted crosspoint in every
       slot, and an apply sets the flags of the covered crosspoints.
     - model share_errors_* and share_unfixed_flags (cases share_3,
       share_4); ``chip_share_resync_loans``, ``chip_share_case3``,
       ``chip_share_case4``, ``qm_bank_share_case_3``, ``qm_bank_share_case_4``
       and the bank's assertion that the flags equal a fresh evaluation
   * - 47
     - RECALL_IDLE 256, DRAIN_TIME 1,024. A domain at A = 40 sits on an output
       being disabled. The look during the drain marks it, the disable grants
       nothing, and after the drain the recall grants 8 credits on a disabled
       output, so 8 cells are filtered out and lost. Skipping such a domain
       instead makes the look mark it again every period, and the sequencer
       loops.
     - serious
     - The look skips domains that are not live, covered by a running drain
       or waiting for their enable grant. A revoke, grant or apply clears the
       mark, a recall checks its conditions again when it starts, and the
       apply of a disable resets A.
     - model share_recall_* and share_unfixed_recall (case share_5);
       ``chip_share_recall_drains``, ``chip_share_case5``, the recall rows of
       the drain unit test (``drain_unit_recall_*``) and the picker's
       (``qm_recall_*``)
   * - 48
     - Port mode, M = 0, UC_LIMIT 128: a limit of 128 stored in a 7-bit
       allocation reads 0 and every arrival is refused. The flop budget also
       left out the flags, arrival bits and recall marks.
     - minor
     - Allocations are 8 bits, or derived from the limit with sharing off,
       and the budget is about 49,000 flops at full size.
     - ``chip_share_limit_max`` (port mode at the largest limit of the
       chip-test area, 32), the bank test rows at full size
       (``qm_bank_share_full_*``, U = 128) and the bank's synthesis figure
       (README)
   * - 49
     - Strobes every clock, a strobe stuck high, or pulses closer than eight
       clocks keep moving phase 0, so no slot runs. If every unit holds
       through the wait, APB and the interrupt stop too.
     - minor
     - The counter takes the rising edge of the strobe, so a stuck strobe
       counts once and the slots run on. Pulses closer than eight clocks stop
       the slots, which the specification states, while APB, the counters
       and the interrupt run in every clock.
     - strobe_stuck_high, strobe_train, slot_timer, proof slot_timer,
       csr_commit_strobe_chiptest

Review of plane switch-over
---------------------------

Plane switch-over was reviewed before its specification and RTL were
written. One reviewer had the requirements and the plan with its section on
plane switch-over, and worked switch-overs of idle inputs, fenced
crosspoints, silent inputs and the marking and sharing rules of the earlier
features through it. Rows 50 to 54 are the review's rows 32 to 36. The rule
in the specification (Plane switch-over) was written from the fixed plan.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 50
     - Input 3 has no traffic through a switch from X to Y and sends idle
       slots on Y, while its left bit in Y is still set from the standby
       markers. At the switch back, Y's column 9 empties once the other
       inputs have moved, Y shows drained for output 9 and egress 9 reads
       X. Input 3 then sends cell A on Y and cell B on X: B is read first,
       and A waits in the Y buffer, reordered or lost.
     - serious
     - The left bit says that the input's latest slot brought a marker. A
       marker sets it, an idle slot or a good cell header clears it, and a
       CRC error leaves it.
     - ``plane2_idle_input``; the left bits of every chip test equal the
       plane model's in every slot, and ``hdr_rx_*`` check them against the
       unit model
   * - 51
     - A double error fences crosspoint (3, 9) with two cells queued. Every
       input leaves X and the rest of column 9 empties, but an OR of the
       flags taken before the fence mask sees the two cells forever, so X
       never shows drained for output 9 and output 9 stalls in Y.
     - serious
     - Each row's unicast and multicast flags are masked by its fence bit
       before the OR, so a fenced crosspoint counts as empty. The OR is
       still taken before the credit and shaping masks.
     - ``plane2_fence``, ``plane_fence``, ``oarb_drained_full`` and
       ``oarb_drained_chiptest`` (fenced rows), and the proof ``plane``
   * - 52
     - A silent input is disabled in the middle of a switch back while 20 of
       its cells wait in X behind an output whose egress interface still
       reads Y. Read as applying the disable to the row while those cells
       are queued, it would reset live free pools.
     - rejected
     - The empty check of a disable covers the row as well as the column,
       so the disable applies only when the row's queues are empty, or
       aborts at its time-out with the port still enabled. The
       specification says that a silent input is disabled on the old plane,
       where its row drains.
     - ``plane2_disable_silent``, ``plane2_disable_abort`` (the row's cells
       held behind outputs without egress credit, the disable aborting at its
       time-out in every instance)
   * - 53
     - "After the last marker" names no slot, because markers repeat every
       slot, and the slot in which a column empties carries the last cell's
       header, so the drained bit cannot ride it.
     - minor
     - The target names t, the first slot in which every enabled input's
       latest header is a marker and column o holds no cell at the
       arbiter's sample, and asks for the drained bit in the idle header of
       slot t + 1.
     - ``make perf`` (``perf_plane_switch``, full size)
   * - 54
     - The marking section says that every idle header is bit for bit the
       header of release 1.0, and the sharing section that the reset state
       behaves as before, but a drained idle header sets bit 31 and a
       unicast header with no bitmap bit is now a marker, not malformed.
     - minor
     - Both sentences are qualified, and the switch-over section states the
       two changes. Earlier tests that relied on them follow the new rule,
       with their names kept.
     - ``hdr_rx_*`` (a unicast with no bitmap bit is a marker), ``ehb_*``
       and every chip test (bit 31 of every idle header against the plane
       model), ``chip_err_malformed``

Review of the split across two chips
------------------------------------

The split across two chips was reviewed before its specification and RTL
were written. One reviewer had the requirements and the plan with its
section on the split, and worked follower arrivals, release lanes, joint
disables, reinits of follower crosspoints and lost link records through it.
Rows 55 to 59 are the review's rows 37 to 41. The rules in the
specification (Split across two chips) were written from the fixed plan. No
test of the split build exists yet, so every test named below is planned.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 55
     - Half 1 follows rows 0 to 3, which share the bank of output 8. Each
       row multicasts to output 8 in slot t and sends a unicast to output 8
       in slot t + 1, so in slot t + 1 the bank links four follower copies
       and four unicast cells while output 8 departs: nine pointer reads and
       nine link writes in eight phases, every other slot.
     - serious
     - The split build uses banks of two rows (``BANK_ROWS`` = 2), so a bank
       again sees at most four arrivals and one departure.
     - planned: ``qm_bank_rows2`` (bank at ``BANK_ROWS`` = 2 with two
       arrivals per row every slot and a departure) and
       ``split2_mc_uc_alternate`` (every follower row alternating multicast
       and unicast at full load, no stall, no loss)
   * - 56
     - Half 0 of group 2 has eight local last-copy departures and eight copy
       records clearing last bits in one slot, and row 5 sends a multicast
       whose filtered fan-out is empty, so 17 releases meet 16 lanes.
     - rejected
     - An immediate release has its row's own bit, not a lane, and releases
       beyond the free lanes of a slot wait as deferred releases do. The 16
       lanes cover the at most 8 local and 8 remote last copies of a slot.
     - planned: ``split2_release_lanes`` (every output of a group releasing
       in one slot beside an immediate release, every credit returned in
       the reference model's slot)
   * - 57
     - Port 8 (output 8, in half 1) is being disabled. Both halves are
       ready in slot X and apply in X + 1. In X, row 3 (owned by half 0, not
       covered) multicasts to {2, 8}, half 0 sets bit 8, and half 1 queues
       the copy in (3, 8) after the apply, where the disabled output never
       sends it. The address stays live, and at a limit of 1 row 3's
       multicast stops.
     - serious
     - Both halves run the same steps of a joint request from the slots
       that half 0 decides, so the owner clears the follower's output from
       its fan-outs from the same header slot S1 as the follower's own
       filter. A follower drops a copy for a disabled or flushing output or
       a fenced crosspoint and answers it at once with a drop record.
     - planned: ``split2_joint_disable_mc`` (joint disable of a follower
       output under multicast from rows of the other half, the address
       released, no credit lost) and ``split2_fence_copy`` (a copy to a
       fenced follower crosspoint answered and released)
   * - 58
     - Half 1 reinitializes fenced crosspoint (i, 8) in slot a and sends its
       reinit record. In slot a half 0 allocates x for a row-i multicast to
       {3, 8}. Half 1 queues x in the clean crosspoint in a + 1, half 0
       handles the reinit record by clearing bit 8 of every live row-i
       address, x included, output 3 sends x, and x is released and reused
       in a + 2 while its old copy is still queued in (i, 8).
     - serious
     - The owner leaves alone the addresses of the row that it allocated in
       the two slots between the reinit and its handling of the record, at
       most one per slot. Their copies come back through their own copy or
       drop records.
     - planned: the split link model with a reinit beside an allocation in
       flight (``make model``), and ``split2_reinit_window`` (fence and
       reinit of a follower crosspoint under multicast, the data-slice
       model sees no live overwrite)
   * - 59
     - A joint resize of row p grows its area from 16 to 32. Half 1 is
       ready, half 0 becomes ready in T - 1, and a double error drops half
       0's ready bit, so half 0 applies and half 1 aborts at its time-out.
       Half 0 then stores multicasts at 16 to 31 in crosspoints where half 1
       still allocates unicast cells, and no resync changes an area. A lost
       multicast or copy record also leaves a follower bit that nothing
       clears, and a resync counts that address as occupied for good.
     - serious
     - Half 0 decides start, apply and abort of every joint request and
       sends each decision in the two slots before it takes effect. A double
       error in any record but an exchange record takes the link down, and
       both halves recover as after a partner reset (follower copies
       discarded, partner bits cleared, partner outputs filtered). The link
       comes up again in a slot that half 0 decides, and only when both
       alive words carry the same check of ``PORT_EN`` and ``MC_AREA``.
     - planned: the split link model with lost records (``make model``),
       ``split2_double_drain_word`` (double error on a drain word during a
       joint resize) and ``split2_double_mc_record`` (double error on a
       multicast record), each with the recovery and the resyncs, no live
       overwrite and no address leak

The reviewer also recomputed the multicast records per slot (at most 32 per
half), the follower's retrieve slot (t + 3) and the multicast round trip
(at least 4), and found them to hold. The review's link budget of about
3,300 bits a slot each way matches the records of one pair of halves with
the four exchange buses. The link of a chip carries the records of four
pairs, which makes 10,116 bits a slot each way at full size, as the
specification gives it.
