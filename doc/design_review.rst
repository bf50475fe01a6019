=============
Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. Each finding below is a case that broke the plan, worked through step by step. The fix is now part of the design and of the specification. The last column names the test or run that covers the finding, or says that it is not covered yet.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A store merges into an MSHR whose Shared fill install has already decided not to upgrade. The MSHR is freed without a CleanUnique, and the store and the next fence hang.
     - high, deadlock
     - The install frees the MSHR in its own stage 3 and RACK is queued in the ACE master. With the same-set interlock no request can see an MSHR after its install has decided.
     - ``top_r1_decided_merge``
   * - R2
     - A MakeUnique install makes the way visible before the store data is written, and a snoop returns the victim's stale bytes.
     - high, data corruption
     - The MakeUnique install writes the entry's line (or zeros) in the same stage-3 operation and installs UniqueDirty.
     - ``top_r2_makeunique``
   * - R3
     - A snoop cancels an eviction entry while its AWVALID is high, leaving an accepted AW without W data or two copies of dirty data.
     - high, protocol violation
     - Raising AWVALID is the commit point. No AWVALID while a snoop to the line is in stages 1 to 3, and snoops after it wait for B.
     - ``top_r3_snoop_aw`` (fails, see known issues)
   * - R4
     - A WriteClean marks the array copy clean, a later store dirties it, and a snoop or a victim WriteBack races the WriteClean and loses the store.
     - high, lost dirty data
     - The line stays dirty until the WriteClean's B. Stores, atomics, upgrades and victim choice of the line wait for the B.
     - ``top_r4_writeclean``
   * - R5
     - An L2 victim that an L1 holds dirty is answered to a snoop from the L2's stale copy.
     - high, lost dirty data
     - The entry keeps its directory bits. Its AW and any snoop that hits it wait for the L1 probe answer and use the merged data.
     - ``l2tb_r5_victim_dirty_b1``
   * - R6
     - A MakeUnique issued while the line is held Shared answers a ReadShared or CleanShared snoop as not held, so the requester reads stale memory.
     - high, coherence
     - Such a MakeUnique is treated like a pending CleanUnique for snoops. A lost line needs no refetch.
     - ``top_r6_makeunique_shared``
   * - R7
     - An L1's Put waits behind Gets on one inner channel while an ACE snoop waits for that Put, and the interconnect holds the Gets' data behind the snoop.
     - high, deadlock
     - Puts and probe answers use a separate release channel whose ready depends only on a release buffer.
     - ``l2tb_r7_put_behind_get_b1``
   * - R8
     - A dirty line with an uncorrectable error is invalidated or written back as good data, so later readers get corrupt data with OKAY.
     - high, silent corruption
     - The line stays resident and poisoned, is never a victim, and answers every access with an error. Uncorrectable L1 tags are repaired from the other copy or poison the way.
     - ``l2tb_ecc_double_b1`` in the L2 (fails, the L2 repair is not built). Not yet covered in the L1
   * - R9
     - A posted store whose fill returns DECERR either vanishes unreported or retries forever, and B errors on writebacks are unreported.
     - high, lost store or hang
     - The store is dropped and logged, the interrupt is raised, and the next fence or release atomic returns an error. B errors are logged.
     - ``top_r_error``, ``top_b_error``
   * - R10
     - An L2 invalidating snoop to a line held by an L1 misses the 8-cycle CR target because the probe starts after the lookup.
     - high, target
     - Invalidating snoops send their probes in the cycle after AC, in parallel with the lookup. The specification assumes a 3-cycle L1 probe answer.
     - ``l2tb_r10_snoop_probe_b1`` and ``l2_smoke_b1``
   * - R11
     - A copy loop of one load and one store per cycle loses load slots to stage-3 writes and replays.
     - high, requirement
     - Loads own the data banks. Writes go through per-bank write queues that use idle bank cycles, and tag RAMs are 1R1W.
     - ``top_ldst_rate``
   * - R12
     - The streaming-miss loop had no slack against the 85% R-channel target.
     - medium, target at risk
     - The install wakes one free-MSHR waiter when it enters stage 0, frees the MSHR in stage 3, RACK is queued, and the replay queue is at least MSHRs + 2 deep.
     - ``top_stream`` (88% measured)
   * - R13
     - Stage-1 reads and stage-3 writes collide on one-port RAMs, and narrow R beats cannot be written without a mask.
     - medium, unbuildable
     - Tag RAMs are 1R1W, data writes use the bank write queues, and R beats are assembled into whole bank words first.
     - unit tests ``tag_array_*``, ``data_array_*``, ``mshr_*`` and the top-level runs at builds 2 and 4
   * - R14
     - A snoop held until the B of a WriteBack misses the 32-cycle target and delays every later CR.
     - medium, target at risk
     - Later snoops pass a held one in the pipe and only their CR order waits. The specification assumes B within 20 cycles of the last W beat.
     - ``top_r14_snoop_hold``

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A core spinning on LR restarts the snoop-hold window with every LR, so the snoop that would release the lock is never answered and both cores hang.
     - high, deadlock
     - A running window is never restarted, and no new window opens while a snoop to that line waits. A held snoop waits at most one window.
     - ``top_s1_lr_spin``
   * - S2
     - An L2 early probe misses a grant already in the pipe, and the L1 keeps a stale copy after the CR.
     - high, coherence
     - When the snoop reaches stage 3 it checks for grants of the line made or unacknowledged since the early probe, probes again and holds the CR until the answer.
     - ``l2tb_s2_grant_after_probe_b1``, unit tests ``inner_probe_*``, and the random snoops of ``l2_snoop_*``
   * - S3
     - Flushing or snooping a poisoned dirty line writes it to memory as good data, or drops the only owner of the error.
     - high, silent corruption
     - Clean and flush return an error and leave the line poisoned. A line received with PassDirty and an R error is installed poisoned. Only a whole-line overwrite clears it.
     - ``top_s3_error_fill_dirty`` for the fill half. The poisoned-line half has no top-level test, because the testbench cannot inject array errors yet
   * - S4
     - A wake-up for a free MSHR goes to a request that then merges or hits, and a later waiter sleeps with every MSHR free.
     - high, hang
     - A woken request that does not allocate passes its wake-up on to the next waiter for a free MSHR.
     - ``top_s4_lost_wakeup`` and unit test ``pipe_replay``
   * - S5
     - The L2 waits for a Put after a probe answer without data for a line an L1 held Unique but clean, and no Put ever comes.
     - high, deadlock
     - An L1 sends any pending Put ahead of its probe answer on the ordered release channel, and an answer without data is final.
     - ``l2tb_s5_put_before_answer_b1`` and unit tests ``inner_release_*`` and ``inner_probe_*``
   * - S6
     - The L2 sends CR before it has checked the ECC of the data it will transfer, so corrupt data is installed as good.
     - high, silent corruption
     - CR waits until all data to be transferred has passed ECC, and probe answers carry a poison flag. Probes for such snoops leave in the cycle after AC to keep the 8-cycle figure.
     - ``l2tb_s6_poison_b1`` for poisoned L1 answers and an uncorrectable word in the L2's copy (fails on the ACE monitor, see known issues), and ``l2_smoke_b1`` for poisoned L1 answers

Protocol model findings
=======================

The rumur models found further cases while they were written (protocol models, Counterexamples). Each changed the specification. This table lists those with a directed test at the top level.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - An early probe of a snoop reaches an L1 just after it put the line. The L1 answers without data and asks for the line again, the L2 grants it, and the late answer then clears the L1's presence bit, so a later probe or victim misses that copy.
     - high, inclusion lost
     - The L2 grants a line to an L1 only when no probe of that line to that L1 waits for its answer.
     - ``l2tb_grant_after_answer_b1``, and in every L2 top-level test the check that no line grant begins while a probe of the line to that L1 is unanswered
