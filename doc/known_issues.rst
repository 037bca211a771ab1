Known issues
============

Every item below is a feature not yet built, a check that fails, a target not
yet met or a weakness found by a model, a test, a review or by reading the
design. Tests that fail and stay in the suite are also listed, with their
reason, in ``dv/known_failures.txt``, which the test runner reads.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - effect
   * - Coverage, formal, make pnr
     - Line and branch coverage, the formal proofs and the layout flow
       (``make pnr``, the equivalence check of a routed netlist, the
       gate-level test and hold at the fast corner) have no make target yet.
       The chip-level testbench builds and runs in Verilator, which will
       measure coverage.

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
   * - Per-class crosspoint service
     - The crosspoint values of the weighted round robin are shared by the
       classes of a destination. When a strict class takes most decisions in
       a fixed rotation, the picks of a lower class can keep falling on the
       same phase of it and pass one row over for as long as the pattern
       lasts: in ``class_strict_flood`` (class 0 strict, classes 1 to 3
       weighted, four rows of equal weight per port) one row's class-3 queue
       was not served in 10,000 slots on 11 of the 16 ports, while class 3 as
       a whole got its share. Keeping the values per class would cost about
       eight times the round-robin state (some 700,000 flops at full size),
       so it waits for an architecture decision. No test checks the service
       of one class of one crosspoint.
   * - Grant above the limit after a resize
     - A multicast resize that covers a fenced crosspoint reinitializes it,
       and the release records of its addresses can go out after the row's
       grant, which counts them as occupied. If the new area is smaller than
       those addresses, the grant is clamped at 0 and the late records give
       the interface more credits than the new area holds, so compliant
       cells can be dropped as violations. Lowering a credit limit under
       queued cells, the other way to reach this, is prevented: limits of
       enabled ports take no write.
   * - Multicast credit share
     - A multicast location's credit leaves in slot u + 2 for a last copy
       departing in slot u, one slot later than unicast, because the release
       is found only after the pointer memory read. Multicast domains
       therefore need a limit one above their round trip to run at full
       rate.
   * - Refresh bound
     - At ``REFRESH_PERIOD`` 1,024 and 260 domains, a lost update is healed
       within 266,240 slots (about 4 ms) in the worst case.
   * - Reinit release records
     - The records of multicast addresses emptied by a reinit use only the
       exchange lanes of outputs that departed no multicast cell in the
       previous slot. While every output departs a multicast cell in every
       slot they wait, and the occupancy lookup counts their addresses as
       occupied until they go, so the row's next grant is smaller by that
       many credits, which come back later as records.
   * - Core share under load
     - With several changed domains on one input, one update per slot means
       a credit can wait up to about ten slots in the coalescer under load
       (seen in ``chip_uc_bursty`` and ``make perf``). The two-slot share
       holds for a single changed domain, as the specification states.
   * - Chip-level gaps
     - Exchange SEC-DED errors cannot be reached from the chip's pins and
       are tested in the exchange's own testbench. A strict multicast flood
       against a unicast class's minimum is not tested at chip level. The
       chip-level model learns the slot of a fence from the store commands
       or from ``FENCE``, so the scheduling of a fenced crosspoint's output
       is not checked from the injection to the end of the test. A
       multicast release deferred by a grant of an output's set or of an
       enable is followed loosely, because those grants go out in a free
       order.

Tests that fail
---------------

No test of the list fails at present.

Mutants that survive
--------------------

Thirty-five mutants (deliberate one-line test bugs in copies of the RTL,
listed in ``dv/mutants.tsv``) run in CI; two earlier rows left the table
because their lines were rewritten. Three survive and are listed in
``dv/known_failures.txt``. Two (m007, m023) are proven equivalent by
``make mutant-proofs``. One is waived without a proof:

* m030: the register it changes is loaded in phase 5 together with the valid
  flag that gates its only use in phase 7.

m024, the reset value of the grant walker's domain valid flag, used to be
waived. Its reset value shows when no phase 7 comes between a reset and the
end of the init sweep, which slot strobes out of phase (every six clocks,
say) bring about. The mutant then grants a live domain in the slot in which
the init sweep ends, although the enable wait counts from the first slot
after it. Part 4 of the ingress credit manager's testbench drives that
pattern and kills it.
