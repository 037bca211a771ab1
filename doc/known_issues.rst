Known issues
============

Every item below is a feature not yet built, a check that fails, a target not
yet met or a weakness found by a model, a test or by reading the design. Tests
that fail and stay in the suite are also listed, with their reason, in
``dv/known_failures.txt``, which the test runner reads.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - effect
   * - Drain sequencer
     - ``DRAIN_REQ`` is stored and read back, but no drain runs:
       ``DRAIN_STATUS`` and ``STATUS.DRAIN_BUSY`` read 0, no sub-port mode
       change, multicast resize or port disable goes through a drain, no
       flush, no time-out and no abort. A header CRC error starts no resync
       (test ``chip_err_crc`` fails for this reason). Crosspoints are never
       reinitialized, so a fenced crosspoint stays fenced until reset and
       ``CNT_CELLS_LOST`` stays 0. ``SUBPORT_MODE`` and ``MC_AREA`` can only
       be set before the ports concerned carry traffic.
   * - Revokes outside reset
     - Without the drain sequencer nothing revokes a domain after reset.
       Disabling and re-enabling a port regrants domains that were never
       revoked, against the rule that a grant only goes to a frozen domain,
       and cells still queued for a disabled port stay queued.
   * - Multi-layer class scheduler
     - The class step is strict priority. ``CLASS_MODE`` and
       ``CLASS_MIN_BW`` are stored, shadowed and committed, but nothing reads
       them, so weighted classes have no minimum bandwidth.
   * - Egress reload on a mode change
     - The egress credit tracker has no step that reloads the unicast areas
       after a mode change, since mode changes need the drain sequencer.
   * - Coverage, formal, make perf, make pnr
     - Line and branch coverage, the formal proofs, the full-size performance
       run and the layout flow have no make target yet. The chip-level
       testbench builds and runs in Verilator, which will measure coverage.

Design limits found
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - detail
   * - Multicast credit share
     - A multicast location's credit leaves in slot u + 2 for a last copy
       departing in slot u, one slot later than unicast, because the release
       is found only after the pointer memory read. Multicast domains
       therefore need a limit one above their round trip to run at full
       rate.
   * - Refresh bound
     - At ``REFRESH_PERIOD`` 1,024 and 260 domains, a lost update is healed
       within 266,240 slots (about 4 ms) in the worst case.

   * - Layout, equivalence, hold
     - ``make pnr`` and the equivalence check of a routed netlist are not
       built or run, so hold and the fast corner are not timed yet.
   * - Reads past an array's end
     - The elaboration check and synthesis warn of possible reads past the
       end of tables in ``rdg_icrd_input``, ``rdg_icrd_grant`` and
       ``rdg_csr``. The tables are padded to the index range, but no assertion
       shows that the index stays in range, and the warnings were not
       examined further.
   * - Chip-level gaps
     - Memory double-bit errors (fence, ``FENCE`` registers) and egress
       overflow are tested in the unit testbenches only. Exchange SEC-DED
       errors cannot be reached from the chip's pins and are tested in the
       exchange's own testbench. Line and branch coverage is not measured.
   * - Core share under load
     - With several changed domains on one input, one update per slot means
       a credit can wait up to a dozen slots in the coalescer (seen in
       ``chip_uc_bursty``). The two-slot share holds for a single changed
       domain, as the specification states.

Tests that fail
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - reason
   * - chip_err_crc
     - A header CRC error starts no resync, because the drain sequencer is
       not built (case dv/cases/fail_1.txt).

Mutants that survive
--------------------

Thirty mutants (deliberate one-line test bugs in copies of the RTL, listed in
``dv/mutants.tsv``) run in CI. Four survive and are listed in
``dv/known_failures.txt``. Three (m007, m023, m024) are proven equivalent by
``make mutant-proofs``. One (m030) is waived as equivalent without a proof:
the register it changes is loaded in phase 5 together with the valid flag
that gates its only use in phase 7.
