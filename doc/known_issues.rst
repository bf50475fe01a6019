============
Known issues
============

Every failing test below is in its ``tests.list`` and marked ``known`` there. It fails on the RTL as it stands, for the reason given, and stays in the suite until it passes. Features not built yet and figures not yet measured are listed after the tests.

Failing tests
=============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_reset``, ``top_rand_c4``, ``top_rand_atomics_c4``, ``top_b4_rand_stores_c2``, ``top_b7_rand_c2``
     - an SC succeeds without a live reservation. One known cause is an NC or device SC between an LR and a cacheable SC, which does not clear the reservation. ``top_b7_rand_c2`` also ends in a hang reported by the watchdog
   * - ``top_r3_snoop_aw``, ``top_b2_rand_c2``, ``top_b4_rand_c2``
     - a snoop to a line that the port monitor tracks as Invalid is answered as if the line were held (for example CR 11000 to a CleanShared). ``top_b2_rand_c2`` also has loads that return a value no legal write holds. Not yet diagnosed
   * - ``top_rand_busy_c4``
     - an LR returns a value older than its core's own earlier write, and the run later hangs
   * - ``top_b6_rand_c2``, ``top_b6_snoop_matrix``
     - the testbench at build 6 (16 ways, 128-byte lines, 32 MSHRs) does not compile within the 12-minute build budget, because Verilator turns the L1 at this build into about 330 MB of C++

Not built or not measured
=========================

- L2: CBOs and NC accesses on the inner port are answered with ``DZ_ERR_BUS`` and have no effect. The whole-cache flush, scrubbing, the write-back of corrected words, the invalidation of a clean line with an uncorrectable error and logging of data errors are not built in the L2. The L2 has no top-level testbench beyond its smoke tests (``dv/unit/l2``). The snoop CR latency of 8 cycles is measured only at the default build, with L1 answers whose last transfer comes 2 cycles after the probe (``l2_smoke_b1``). At build 5 a four-beat answer with data takes longer than the assumed 3 cycles, and CR comes 9 cycles after AC.
- L2 snoops: no test injects a poisoned probe answer or an uncorrectable error in an L2 line that a snoop transfers, so Error on CR from either source is checked only by reading. No test fills the probe table so that a snoop waits for room. A snoop that meets an acquire's or a victim's probe job of its line waits for it, which the random snoop tests reach, but no test counts how often.
- L2 acquires: no test makes every way of a set poisoned, so the ``DZ_ERR_ECC`` answer for that set is checked only by reading. The acquire queue's single free-MSHR wake-up is exercised by the random tests but not checked by a directed one.
- L1: the scrubber, the prefetcher and the repair of an uncorrectable tag from the other copy are built as units but not connected as main-pipe sources. Corrected words are not written back. A clean line with an uncorrectable error is not invalidated. A release atomic does not return the bus-error report (only a fence does). A CBO_ZERO to a line held Shared uses CleanUnique instead of MakeUnique.
- The core-port front end has two hazards found by reading, not yet tested: its separate NC load and store queues can reorder an NC load and a younger NC store, and a fence does not see an NC store still waiting in the front end.
- The replay queue issues lowest entry first, so a ready request can be passed over without bound while lower entries keep reissuing (found by the formal replay proof's cover). The specification gives no bound.
- Second review S2 in the L2 top: the probe table's reprobe of a grant made after an early probe is unit-tested, but the L2 tests do not force such a grant between the AC handshake and the snoop's decision. The probe table's unit test runs the early-probe mode without the stage-4 answer, which only the L2 tests reach.
- Second review S3: a fill answered with PassDirty and an error installs the line poisoned (``top_s3_error_fill_dirty``, unit test ``mshr_*``), but a flush or clean of a poisoned line is not tested, because no test can make a line poisoned through the ports.
- ECC at the top level: no test injects array errors through the ports, so correction, poisoned lines (design review R8 and S3) and the scrubber are tested only in the array unit tests.
- Timing: after synthesis the L1 default build meets 2.5 ns by only 38 ps at the slow corner, without wires, on the path from the main tag RAM through the stage-2 decision into the bank write-queue drain (``make synth``, ``doc/timing.rst``). That path is expected to fail after placement and should be pipelined in the RTL.
- Layout: ``make pnr`` has not been run to completion for any block. The L1 default is about 263,000 cells, past the 40,000 at which units are laid out one by one. The MSHR file was routed with no router DRC violations, but its post-route timing was not reported. Units that take type parameters need build wrappers before the flow can take them, and the data array (about 91,000 cells) and store-merge buffer (about 43,000) must be split first.
- ``dz_pipe_main.sv`` and ``dz_pipe_l2_main.sv`` are over 1,000 lines each and must be split to meet the house limit of about 600 lines of logic.
- Coverage has not been measured, and mutant row 10 (replay queue) survives its unit test, so it is held out of CI (``doc/mutants.rst``).
- The rumur models use a snoop table that differs from the specification's in three legal choices (``doc/protocol_model.rst``), and they leave out the L2 cases R5, R7 and S5, and reset.
