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
   * - every ``top_*long_*`` test at builds 0, 2, 4 and 7
     - they failed on an SC that succeeded after an older NC or device SC, a CBO_ZERO that hung behind a store to its line, an LR that returned data from before its core's CBO_ZERO, a CBO_ZERO answered without making its line Unique, a load taken with an AMO that missed the AMO's write, and a CBO_CLEAN of a SharedDirty line that overlapped its WriteClean and CleanShared. Those causes are fixed and the short tests that showed them pass, but the long tests have not been run on the fixed RTL yet
   * - ``top_b2_long_atomics``, ``top_b2_long_errors``
     - the eviction buffer allocates a second entry for a line whose WriteClean is still open (the unit's own assertion, "allocation of a line that already has an entry")
   * - ``top_*long_*``
     - some runs also have loads that return a value older than their core's own earlier store. The three we traced are the lost CBO_ZERO above. The others are not yet traced
   * - ``top_b6_rand_c2``, ``top_b6_snoop_matrix``, ``top_b6_long_*``
     - the testbench at build 6 (16 ways, 128-byte lines, 32 MSHRs) does not compile within the 12-minute build budget, because Verilator turns the L1 at this build into about 330 MB of C++
   * - ``l2tb_snoop_idle_b1``
     - a snoop to a line that is dirty in the L2 and in no L1 (after a PutDirty) is answered 9 cycles after AC against 8, for every snoop type. Lines held clean by the L2 alone, or by an L1, are answered within 8
   * - ``l2tb_snoop_busy_b1``
     - under saturating inner-port traffic the worst CR comes 59 cycles after AC against 32, with the L1s answering probes within 3 cycles when no Put is queued ahead of the answer
   * - ``l2tb_s6_poison_b1``
     - snoops to a line that an L1 answered with poison do not follow the snoop table's poisoned row: a ReadShared is answered W S E D and the line kept, where the table gives I with W P E D, and a CleanInvalid is answered W P E D and the line given up, where the table keeps it poisoned with W E. After that CleanInvalid, memory still holds the old data and a later GetShared from the other L1 is granted it without an error
   * - ``l2tb_rand_b5_s501``, ``l2tb_rand_b5_s502``, ``l2tb_rand_b5_s503``, ``l2tb_rand_reset_b5_s504``, ``l2tb_rand_b3_s301``, ``l2tb_rand_b3_s302``, ``l2tb_rand_reset_b3_s303``
     - not yet run on the current RTL, whose early probes landed just before; the builds at 5 and 3 are being measured
   * - ``l2tb_cbo_b1``, ``l2tb_uncached_b1``, ``l2tb_rand_full_b1_s105``, ``l2tb_rand_full_b5_s505``
     - CBO and uncached requests on the inner port are answered with ``DZ_ERR_BUS`` (not built)
   * - ``feat_ecc_ce``, ``feat_ecc_tag``
     - a corrected data word or tag entry is not written back, so CE_COUNT grows with every read of it. Correctable tag errors are not logged or counted, and a double-bit error in one tag copy is not repaired from the other. ERR_SYNDROME reads zero for data errors
   * - ``feat_ecc_ue_clean``
     - a clean line with a double-bit error is not invalidated, so every later load of it answers ``DZ_ERR_ECC``
   * - ``feat_ecc_poison``, ``feat_ecc_victim``, ``feat_flush_poison``, ``feat_ecc_rand_double``
     - a dirty line with a double-bit error is not kept poisoned: the second load answers ``DZ_ERR_NONE``, and a later victim choice trips the assertion that no poisoned victim reaches the eviction buffer. ``feat_ecc_rand_double`` also sees snoops answered against the line state and trips the load-pipe assertion that a line hits in two ways after injected tag errors
   * - ``feat_ecc_scrub``
     - the scrubber is not connected as a main-pipe source
   * - ``feat_ecc_rand_single``
     - single-bit errors are read and corrected, but CE_COUNT counts none of them
   * - ``feat_pf_stream``
     - the prefetcher is not connected, so PF_EN has no effect and nothing is prefetched
   * - ``feat_regs``
     - CACHE_EN=0 does not make cacheable requests non-cacheable. A CBO_FLUSH of a clean line held Unique issues no Evict with EVICT_EN set. A load whose fill fails logs SOURCE 1 (store or atomic) in ERR_TYPE
   * - ``feat_ord_nc_busy``
     - with the bypass busy with earlier loads of one ordering ID, an NC or device store to another line of that ID raises AW before the older load's AR and R. The front end now sends NC and device requests into the bypass's one in-order queue, but this test has not been run on that RTL yet
   * - ``feat_ord_release_err``
     - a release atomic returns the bus-error report of an earlier failed store, but it is still performed, and the testbench takes an atomic answered with an error as not performed, so the final memory image differs. The specification does not say whether such an atomic is performed

Cover points not hit
====================

The cover points of the top-level testbench (``verification.rst``) that no run of a build hit, summed over that build's tests in ``make test``:

- ``snoop_<type>_on_poisoned`` (every snoop type), at every build: no run gets a line into the poisoned state (the ECC feature tests that try fail first, see above).
- ``snoop_vs_read_before_rack``, at every build: our interconnect never snoops a line between the first R beat and the RACK of a read of it, as the specification requires of it. The cache's behaviour in that case is not tested.
- ``snoop_ReadOnce_on_UC``, ``snoop_ReadClean_on_UC``, ``snoop_ReadNotSharedDirty_on_UC``, ``snoop_ReadShared_on_UC``, ``snoop_MakeInvalid_on_UC``, ``snoop_MakeInvalid_on_SC`` and ``snoop_CleanInvalid_on_SC``, at every build: these snoops get the same CR from UC as from UD, or from SC as from I, and the monitor never knows that a line is UC rather than UD (a store may have dirtied it) or SC rather than I (clean lines are dropped silently), so a CR never singles out these states. ``top_snoop_matrix`` sets up each state and checks each answer directly.
- ``eviction_writes_all_busy`` at build 0: the four eviction entries were never all open on ACE at once.
- At builds 2, 4 and 7, ``r_error_on_coherent_read``, ``b_error_on_write``, ``reset_under_traffic`` and ``access_in_first_ready_cycle_after_reset``, and at build 2 also ``snoop_vs_clean_unique_pending``, ``snoop_vs_eviction_before_awvalid`` and the read snoops on SD and UD: the long tests that would reach them stop at one of the failures above first.
- Build 6 does not build, so none of its points is hit.

Not built or not measured
=========================

- L2: CBOs and NC accesses on the inner port are answered with ``DZ_ERR_BUS`` and have no effect. The whole-cache flush, the repair operation, scrubbing, the write-back of corrected words, the invalidation of a clean line with an uncorrectable error and logging of data and tag errors (only bus errors are logged) are not built in the L2, and its SCRUB_EN, SCRUB_INTERVAL and ECC_CORR_EN have no effect. The stride prefetcher and its APB controls are not connected in the L2. Snoops that wait for the B of an eviction entry, and acquires that wait for a Put still in flight, are retried rather than woken. The snoop CR latency of 8 cycles is measured only at the default build, with L1 answers whose last transfer comes 2 cycles after the probe (``l2_smoke_b1``). At build 5 a four-beat answer with data takes longer than the assumed 3 cycles, and CR comes 9 cycles after AC.
- L2 snoops: a poisoned probe answer is tested only for ReadUnique (``l2_smoke_*``, Error and PassDirty on CR, memory not written). No test makes an L2 line uncorrectable under a snoop, and no test sends a poisoned answer to a snoop that keeps the line, so those outcomes are checked only by reading. No test fills the probe table so that a snoop waits for room. A snoop that meets an acquire's or a victim's probe job of its line waits for it, which the random snoop tests reach, but no test counts how often.
- L2 acquires: no test makes every way of a set poisoned, so the ``DZ_ERR_ECC`` answer for that set is checked only by reading. The acquire queue's wake-ups are checked by the unit tests ``l2_replay_*`` only, because the L2 tests keep one acquire per L1 in flight and never run out of MSHRs or ways.
- L1: the prefetcher is built as a unit but not connected as a main-pipe source. A store-merge entry that covers the whole line is drained by ReadUnique or CleanUnique and a read-modify-write, not by MakeUnique as the specification's table of issued transactions states (only CBO_ZERO uses MakeUnique).
- L1 core port: an LR waits for every CBO and fence taken before it, not only for a CBO_ZERO of its line, and a load taken in the same cycle as an AMO or SC waits for the whole atomic. Both cost cycles only; neither is measured.
- L1 eviction: an eviction entry does not raise AWVALID while any snoop to its line is in the snoop queue, dispatched or not, or waits for its CR handshake. Under a stream of snoops to one line this delays the write without a stated bound. No test measures it.
- L1 wake-ups: the atomics unit, the maintenance engine and the replay queue take an MSHR or eviction completion of the last three cycles as the completion they were told to wait for. When the index was freed and reused within those cycles, the waiter retries once too early and then waits again. The maintenance engine excludes an eviction entry that its own CBO allocated, because there a wrong wake-up answered the CBO before its write.
- The replay queue issues lowest entry first, so a ready request can be passed over without bound while lower entries keep reissuing (found by the formal replay proof's cover). The specification gives no bound.
- Second review S2 in the L2 top: the probe table's reprobe of a grant made after an early probe is unit-tested, and ``l2tb_s2_grant_after_probe_b1`` sends invalidating snoops 0 to 15 cycles after an L1's request of a line the L2 holds, but no test checks from the ports that a grant fell between the early probe and the snoop's decision. The probe table's unit test runs the early-probe mode without the stage-4 answer, which only the L2 tests reach.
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
- The L2 testbench judges inclusion from the ports only. A clean line can leave an L2 without an ACE transaction, so an L1 that keeps a line its L2 dropped silently is seen only at the next snoop, writeback or grant of that line. It drives no APB traffic, DVM messages or uncached LR and SC, and its poison comes only from the L1 agents.
