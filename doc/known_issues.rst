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

   * - ``feat_ecc_ce``, ``feat_ecc_tag``
     - a corrected data word or tag entry is not written back, so CE_COUNT grows with every read of it. Correctable tag errors are not logged or counted, and a double-bit error in one tag copy is not repaired from the other. ERR_SYNDROME reads zero for data errors
   * - ``feat_ecc_ue_clean``
     - a clean line with a double-bit error is not invalidated, so every later load of it answers ``DZ_ERR_ECC``
   * - ``feat_ecc_poison``, ``feat_ecc_victim``, ``feat_flush_poison``, ``feat_ecc_rand_double``
     - a dirty line with a double-bit error is not kept poisoned: the second load answers ``DZ_ERR_NONE``, and a later victim choice trips the assertion that no poisoned victim reaches the eviction buffer. ``feat_ecc_rand_double`` also sees a snoop answered without data from a dirty line
   * - ``feat_ecc_scrub``
     - the scrubber is not connected as a main-pipe source
   * - ``feat_ecc_rand_single``, ``feat_flush_rand``
     - an LR after its own core's CBO_ZERO of the line returns the data from before the zero. ``feat_flush_rand`` also has an SC that succeeds without a reservation (see the first row)
   * - ``feat_pf_random``
     - hangs with a CBO_ZERO and a load of its line waiting (the prefetcher is not connected, so this is the plain random mix)
   * - ``feat_pf_stream``
     - the prefetcher is not connected, so PF_EN has no effect and nothing is prefetched
   * - ``feat_regs``
     - CACHE_EN=0 does not make cacheable requests non-cacheable. A CBO_FLUSH of a clean line held Unique issues no Evict with EVICT_EN set. A load whose fill fails logs SOURCE 1 (store or atomic) in ERR_TYPE
   * - ``feat_ord_release_err``
     - a release atomic does not return the bus-error report of an earlier failed store (only a fence does)
   * - ``feat_ord_zero_shared``
     - CBO_ZERO of a line held Shared issues CleanUnique instead of MakeUnique

Not built or not measured
=========================

- L2: CBOs and NC accesses on the inner port are answered with ``DZ_ERR_BUS`` and have no effect. Early probes in the cycle after AC are not wired, so the 8-cycle CR figure is not met for lines an L1 holds. The whole-cache flush, the repair operation, scrubbing and logging of uncorrectable data errors are not built in the L2, and its SCRUB_EN, SCRUB_INTERVAL and ECC_CORR_EN have no effect. A set whose ways are all poisoned or reserved retries instead of answering with an error. A freed MSHR wakes every waiter. The L2 has no top-level testbench beyond its smoke tests (``dv/unit/l2``), and the snoop CR latency of the L2 is not measured.
- L1: the prefetcher is built as a unit but not connected as a main-pipe source. A release atomic does not return the bus-error report (only a fence does). A CBO_ZERO to a line held Shared uses CleanUnique instead of MakeUnique.
- The core-port front end has two hazards found by reading: its separate NC load and store queues can reorder an NC load and a younger NC store, and a fence does not see an NC store still waiting in the front end. ``feat_ord_nc`` and ``feat_ord_fence_nc`` build both cases (a store one cycle behind a load with the same ordering ID, and a fence behind that store) and pass, so the hazards are not seen at the port in those cases.
- The replay queue issues lowest entry first, so a ready request can be passed over without bound while lower entries keep reissuing (found by the formal replay proof's cover). The specification gives no bound.
- Second review S2 and S6 in the L2 top: the probe table that reprobes a grant made after an early probe is built and unit-tested, but the L2 top sends no early probes yet (a snoop that needs a probe retries until the probe is answered), and no test checks that an L2 CR waits for the ECC check of the data it transfers.
- Second review S3: a fill answered with PassDirty and an error installs the line poisoned (``top_s3_error_fill_dirty``, unit test ``mshr_*``), but a flush or clean of a poisoned line is not tested, because no test can make a line poisoned through the ports.
- ECC repairs in the L1 main pipe (the repair and scrub operation, tag repair from the other copy, poisoned ways, cancelled accesses and the error events) have no unit test of their own. They are checked at the top level by the ECC feature tests.
- ECC at the top level: errors are injected by a testbench backdoor into the behavioral SRAM models (see the verification notes). The random ECC tests cannot tell which injected flips a hit consumed, so they check that no error is returned as good data and count the reports per set, not per flip.
- Timing: a main-pipe access that reads an uncorrectable word is cancelled in stage 3 from the decoded data, and a repair's tag write and its corrected-line write are also chosen there. This puts the data-RAM read and SECDED decode in front of the tag write enable, the MSHR command and the eviction allocation. ``make synth`` has not been run on it.
- A load whose word is uncorrectable in a line that is not poisoned replays until its repair has run. The repair is queued ahead of every main-pipe source except fill installs, but the replay interval is not bounded in the specification.
- A posted store dropped on a poisoned way or poisoned set is logged as POISON but is not reported to the next fence.
- Timing: after synthesis the L1 default build meets 2.5 ns by only 38 ps at the slow corner, without wires, on the path from the main tag RAM through the stage-2 decision into the bank write-queue drain (``make synth``, ``doc/timing.rst``). That path is expected to fail after placement and should be pipelined in the RTL.
- Layout: ``make pnr`` has not been run to completion for any block. The L1 default is about 263,000 cells, past the 40,000 at which units are laid out one by one. The MSHR file was routed with no router DRC violations, but its post-route timing was not reported. Units that take type parameters need build wrappers before the flow can take them, and the data array (about 91,000 cells) and store-merge buffer (about 43,000) must be split first.
- ``dz_pipe_l2_main.sv`` is over 1,000 lines and must be split to meet the house limit of about 600 lines of logic.
- Coverage has not been measured, and mutant row 10 (replay queue) survives its unit test, so it is held out of CI (``doc/mutants.rst``).
- The L2 rumur model has one line, so the design-review case R7 (releases stuck behind acquires of other lines) is not model-checked, and it has no errors, reset, CBOs or uncached accesses (``doc/protocol_model.rst``).
