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
   * - ``top_b7_long_mix``
     - a load (or an LR) returned the zeros of a CBO_ZERO of the same core that was younger than the load. The cause (a CBO_ZERO performed while an older load of its line still waited in the replay queue) is fixed, but this test has not been rerun on the fix
   * - ``top_b4_long_mix``
     - the load-order errors are gone, but the run hangs at cycle 151,220: a CBO_ZERO of core 0 is never answered although its MakeUnique completed and the line was installed. Not yet traced
   * - ``top_long_phantom``, ``top_long_errors``, ``l2tb_rand_b1_s103``, ``l2tb_rand_reset_b1_s104``
     - the ACE checker stops on a second transaction to a line that already has one outstanding from the same cache. In ``top_long_phantom`` (cycle 4114) and the two L2 tests it is the ReadUnique that fetches a line again after a CleanUnique whose Shared copy was invalidated, issued on AR before the CleanUnique's RACK
   * - ``top_b6_rand_c2``, ``top_b6_snoop_matrix``, ``top_b6_long_*``
     - the testbench at build 6 (16 ways, 128-byte lines, 32 MSHRs) still does not compile within the 12-minute build budget. The random fill of the SRAM models is no longer unrolled, which took the generated C++ from 198 MB to 43 MB, but the C++ compile still runs past the budget
   * - ``feat_ecc_poison``, ``feat_ecc_victim``, ``feat_flush_poison``, ``feat_ecc_scrub``
     - the ACE checker does not know that a line is poisoned, so it rejects the answers that the snoop table gives for a poisoned dirty line (for example CleanInvalid answered W E and the line kept)
   * - ``feat_ecc_rand_double``
     - as above, and a SharedDirty line with a double-bit error is answered with WasUnique set, as if it had been held Unique. The specification gives the poisoned row for a dirty line without saying what a line poisoned from SharedDirty answers
   * - ``feat_pf_stream``
     - the L1 prefetcher is not connected, so PF_EN has no effect and nothing is prefetched
   * - ``feat_regs``
     - the test still expects CTRL.CACHE_EN, which has been removed from the register map (reset value 0x0000_7A18). A CBO_FLUSH of a clean line held Unique issues no Evict with EVICT_EN set
   * - ``feat_ord_nc_busy``
     - the test expects an NC or device store to raise AW after the R of a load that it calls older, but it presents the store on the port before that load, or in the same cycle, so by the core port's rules the store is the older request. The bypass orders the two as the specification requires (seed 320: store taken in cycle 265, load in 266). The test has to be changed, not the RTL
   * - ``l2tb_snoop_idle_b1``
     - a snoop to a line that is dirty in the L2 and in no L1 (after a PutDirty) is answered 9 cycles after AC against 8, for every snoop type. Lines held clean by the L2 alone, or by an L1, are answered within 8
   * - ``l2tb_snoop_busy_b1``
     - under saturating inner-port traffic the worst CR comes 42 cycles after AC against 32 (59 in an earlier run), with the L1s answering probes within 3 cycles when no Put is queued ahead of the answer
   * - ``l2tb_s6_poison_b1``
     - the test expects the snoop table's poisoned row for a ReadShared whose L1 answer was poisoned, where the specification (Inner port, Snoops and the L1 copies) now answers it as a ReadClean (W S E D) and keeps the line, because the L1 keeps its Shared copy. The test has not been brought in line, and its CleanInvalid case has not been rerun on that RTL
   * - ``l2tb_rand_b3_s301``, ``l2tb_rand_b3_s302``, ``l2tb_rand_reset_b3_s303``
     - at build 3 a GetUnique or GetShared is granted data that the L1 agent's reference does not expect, a few thousand cycles in. Not yet traced
   * - ``l2tb_cbo_b1``, ``l2tb_uncached_b1``, ``l2tb_rand_full_b1_s105``, ``l2tb_rand_full_b5_s505``
     - CBO and uncached requests on the inner port are answered with ``DZ_ERR_BUS`` (not built)

Cover points not hit
====================

In the last full ``make test``, builds 0, 2, 4 and 7 each hit 49 of the 66 cover points of the top-level testbench (``verification.rst``), summed over each build's tests. The same 17 were missed at every build:

- ``snoop_<type>_on_poisoned`` for the eight snoop types: the ECC feature tests that poison a line stop on the ACE checker before they snoop it (see above), and the random tests inject no errors.
- ``snoop_vs_read_before_rack``: our interconnect never snoops a line between the first R beat and the RACK of a read of it, as the specification requires of it. The cache's behaviour in that case is not tested.
- ``snoop_ReadOnce_on_UC``, ``snoop_ReadClean_on_UC``, ``snoop_ReadNotSharedDirty_on_UC``, ``snoop_ReadShared_on_UC``, ``snoop_MakeInvalid_on_UC``, ``snoop_MakeInvalid_on_SC`` and ``snoop_CleanInvalid_on_SC``: these snoops get the same CR from UC as from UD, or from SC as from I, and the monitor never knows that a line is UC rather than UD (a store may have dirtied it) or SC rather than I (clean lines are dropped silently), so a CR never singles out these states. ``top_snoop_matrix`` sets up each state and checks each answer directly.
- ``snoop_vs_eviction_before_awvalid``: hit at builds 0, 4 and 7 earlier in the session, missed since an eviction entry holds AWVALID until every snoop of its line has had its CR taken. That change is the likely cause, because the monitor then sees the snoop's CR before any AW of the line, but this has not been analysed. The eviction buffer's unit tests snoop entries before AWVALID directly.

Build 6 does not build, so none of its points is hit.

Not built or not measured
=========================

- L2: CBOs and NC accesses on the inner port are answered with ``DZ_ERR_BUS`` and have no effect. The whole-cache flush, the repair operation, scrubbing, the write-back of corrected words, the invalidation of a clean line with an uncorrectable error and logging of data and tag errors (only bus errors are logged) are not built in the L2, and its SCRUB_EN, SCRUB_INTERVAL and ECC_CORR_EN have no effect. ``dz_pipe_l2_main.sv`` is not split yet (over 1,000 lines against the house limit of about 600 lines of logic). The stride prefetcher and its APB controls are not connected in the L2. Snoops that wait for the B of an eviction entry, and acquires that wait for a Put still in flight, are retried rather than woken. The snoop CR latency of 8 cycles is measured only at the default build, with L1 answers whose last transfer comes 2 cycles after the probe (``l2_smoke_b1``). At build 5 a four-beat answer with data takes longer than the assumed 3 cycles, and CR comes 9 cycles after AC.
- L2 snoops: a poisoned probe answer is tested only for ReadUnique (``l2_smoke_*``, Error and PassDirty on CR, memory not written). No test makes an L2 line uncorrectable under a snoop, and no test sends a poisoned answer to a snoop that keeps the line, so those outcomes are checked only by reading. No test fills the probe table so that a snoop waits for room. A snoop that meets an acquire's or a victim's probe job of its line waits for it, which the random snoop tests reach, but no test counts how often.
- L2 acquires: no test makes every way of a set poisoned, so the ``DZ_ERR_ECC`` answer for that set is checked only by reading. The acquire queue's wake-ups are checked by the unit tests ``l2_replay_*`` only, because the L2 tests keep one acquire per L1 in flight and never run out of MSHRs or ways.
- L1: the prefetcher is built as a unit but not connected as a main-pipe source. With it connected and enabled, random runs failed, so it was left out. A store-merge entry that covers the whole line is drained by ReadUnique or CleanUnique and a read-modify-write, not by MakeUnique as the specification's table of issued transactions states (only CBO_ZERO uses MakeUnique).
- L1 core port: an LR waits for every CBO and fence taken before it, not only for a CBO_ZERO of its line, and a load taken in the same cycle as an AMO or SC waits for the whole atomic. Both cost cycles only; neither is measured.
- L1 load order: a CBO_ZERO whose line has an older load waiting in the replay queue is retried through the main pipe until that load is answered, which spends a maintenance slot of the main pipe every few cycles for as long as the load's miss takes. An LR, AMO or SC waits before it starts, and a new load of a core word that an older load waits for joins the replay queue behind it. These cost cycles only and are not measured, apart from ``top_ldst_rate`` and ``top_stream``, which still meet their targets at build 0.
- L1 eviction: an eviction entry does not raise AWVALID while any snoop to its line is in the snoop queue, dispatched or not, or waits for its CR handshake. Under a stream of snoops to one line this delays the write without a stated bound. No test measures it.
- L1 wake-ups: the atomics unit, the maintenance engine and the replay queue take an MSHR or eviction completion of the last three cycles as the completion they were told to wait for. When the index was freed and reused within those cycles, the waiter retries once too early and then waits again. The maintenance engine excludes an eviction entry that its own CBO allocated, because there a wrong wake-up answered the CBO before its write.
- Second review S2 in the L2 top: the probe table's reprobe of a grant made after an early probe is unit-tested, and ``l2tb_s2_grant_after_probe_b1`` sends invalidating snoops 0 to 15 cycles after an L1's request of a line the L2 holds, but no test checks from the ports that a grant fell between the early probe and the snoop's decision. The probe table's unit test runs the early-probe mode without the stage-4 answer, which only the L2 tests reach.
- Second review S3: a fill answered with PassDirty and an error installs the line poisoned (``top_s3_error_fill_dirty``, unit test ``mshr_*``), and ``feat_flush_poison`` flushes and cleans a poisoned line, but it stops on the ACE checker, which does not model poisoned lines (see above).
- ECC repairs in the L1 main pipe (the repair and scrub operation, tag repair from the other copy, poisoned ways, cancelled accesses and the error events) have no unit test of their own. They are checked at the top level by the ECC feature tests.
- A main-pipe access that reads an uncorrectable word is cancelled in stage 3 from the decoded data, and a repair's tag write and corrected-line write are chosen there too. This puts the data-RAM read and SECDED decode in front of the tag write enable, the MSHR command and the eviction allocation. ``make synth`` has not been run on it.
- A load whose word is uncorrectable in a line that is not poisoned replays until its repair has run. The repair goes ahead of every main-pipe source except fill installs, but the specification gives no bound for that wait.
- A posted store dropped on a poisoned way or set is logged as POISON but is not reported to the next fence.
- The top-level monitor accepts, for any snoop whose CR follows an AW of its line, an answer from the line as it was before that write, without checking that the snoop came before AWVALID. With R errors on, stores that a failed fill may have dropped are counted as possibly dropped, which weakens the load checks of those runs. The store-merge-buffer-full and replay-queue-full cover points are read from a held-off store or load channel, which stands in for them.
- The RTL has no assertion of one outstanding transaction per line. Only the testbench's ACE checker checks it.
- ECC at the top level: errors are injected by a testbench backdoor into the behavioral SRAM models (see the verification notes). The random ECC tests cannot tell which injected flips a hit consumed, so they check that no error is returned as good data and count the reports per set, not per flip.
- Timing: the RTL as finally merged has not been synthesized. The last whole-L1 ``make synth`` run, on RTL before the drain claim and the ECC repair operation, met 2.5 ns with +148 ps at the slow corner, without wires, and its tightest paths still start at the main tag RAM and end in the bank write queues and the data macro enables (``doc/timing.rst``). The data macro chip enable and address still follow the tag compare, and no path has been timed after placement.
- Area: the snoop unit keeps one line of CD data per AC slot. With three line buffers, taken at dispatch, it is about 14,000 cells smaller, but ``top_rand_c2`` (seed 102) then fails with an SC that succeeds without its reservation. The cause is not diagnosed.
- Synthesis: the L2 default build does not synthesize. Yosys stops because the request array of the L2 replay queue (36 by 322 bits) is left to inference instead of sitting behind an SRAM wrapper.
- Layout: ``make pnr`` has not been run to completion for any block. The L1 default is about 263,000 cells, past the 40,000 at which units are laid out one by one. The MSHR file was routed with no router DRC violations, but its post-route timing was not reported. Units that take type parameters need build wrappers before the flow can take them, and the data array (about 61,000 cells) and store-merge buffer (about 43,000) must be split first.
- CI time: one ``.ci/run`` took 51 minutes on the development machine with a second run beside it, against the aim of about half an hour. It has not been timed alone.
- Line and branch coverage has not been measured (``make coverage`` was not run). Mutant rows 6, 11, 15, 19, 20 and 27 are held out of CI for want of a test that catches them (``doc/mutants.rst``).
- The L1 and L2 tops repeat large wiring blocks (the instantiation of the shared units), and ``dz_pipe_l2_main.sv`` repeats the parameter header and parts of the lookup of the L1 main pipe. A shared unit-wiring layer would remove most of it.
- The L2 rumur model has one line, so the design-review case R7 (releases stuck behind acquires of other lines) is not model-checked, and it has no errors, reset, CBOs or uncached accesses (``doc/protocol_model.rst``).
- The L2 testbench judges inclusion from the ports only. A clean line can leave an L2 without an ACE transaction, so an L1 that keeps a line its L2 dropped silently is seen only at the next snoop, writeback or grant of that line. It drives no APB traffic, DVM messages or uncached LR and SC, and its poison comes only from the L1 agents.
