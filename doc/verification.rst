============
Verification
============

Verification has three layers. The hardest units have their own self-checking testbenches. The L1 top runs in a multi-cache testbench with a behavioral ACE interconnect, a transaction-level reference model and a scoreboard. Formal proofs and two rumur models cover what random simulation reaches least easily. Everything that verification needs is taken from the specification (``interface.rst``), and expected values come from the model or from a reference written in the testbench, never from the design.

Running
=======

``make test`` runs every test listed in ``dv/**/tests.list`` through ``scripts/run_tests.py`` and closes with ``N passed, N failed``, after a line that counts the known issues that failed as expected. A line is a name, a command and an optional ``known``. A ``known`` test is a listed known issue (see ``known_issues.rst``): its failure is reported and counted but does not fail the run. A test passes only when it exits 0, prints a line starting with ``PASS`` and prints no line starting with ``FAIL``. Logs go to ``build/tests/``.

The top-level tests of one configuration (build and cache count) share one testbench build. The runner starts the builds of all configurations first, side by side, and starts each test as soon as its build is ready, longest first. A failed build fails its tests at once. Durations of the last run are kept in ``build/tests/durations.json`` and order the next run. On a clean tree a top-level test is ordered by its operation count. The runner also sums the ``COVER`` lines that each top-level run prints, per configuration, and prints every cover point with its count, marking the points that no run of that configuration hit.

Unit testbenches
================

.. list-table::
   :header-rows: 1

   * - Folder
     - Units
     - What the tests do
   * - ``dv/unit/prim``
     - SECDED, FIFO, arbiter, SRAM wrappers, small helpers
     - every single-bit and double-bit error at several widths, FIFO against a queue model with reset in mid-traffic, arbiter fairness, SRAMs with and without macro tiling
   * - ``dv/unit/tag``, ``dv/unit/data``
     - tag arrays, PLRU, data array, write queues, scrub scheduler
     - random traffic against reference tables, injected single and double errors, bypass, aging and bank stealing, at the L1 and L2 builds
   * - ``dv/unit/mshr``, ``dv/unit/evict``, ``dv/unit/pf``
     - MSHR file and fill assembly, eviction buffer, prefetcher
     - random R timing with interleaving and errors at 1 to 16 beats per line, AW/W/B backpressure with snoop updates before and after commit, stride detection
   * - ``dv/unit/ace``, ``dv/unit/snoop``
     - ACE master, bypass, snoop unit
     - ID steering, RACK and WACK order, AR hold on a pending RACK, ordering per ordering ID and exclusives, CR and CD order with retries and DVM
   * - ``dv/unit/pipe``, ``dv/unit/smb``, ``dv/unit/amo``
     - replay queue, store-merge buffer, AMO ALU
     - wake-up rules (a wake-up registered in the cycle of its event, one waiter per free MSHR, a wake-up passed on), byte-exact store merging and forwarding, AMO results against a reference
   * - ``dv/unit/inner``
     - L2 inner port units
     - directory rules exhaustively, acquire and grant order, release ordering, probe table with reprobes after early probes
   * - ``dv/unit/ace_ic``
     - the behavioral interconnect itself
     - scripted masters against its own rules

Top-level testbench
===================

``dv/tb/dz_tb_top.sv`` builds one to four L1 caches of one configuration with the interconnect (``dv/ace``), a core agent per cache and an ACE monitor per port. Reset starts from random state (``+verilator+rand+reset+2``, ``--x-initial unique``), and assertions are on. A watchdog fails any run that makes no progress for 20,000 cycles.

- The interconnect snoops every other master for each coherent request, serializes requests per line, and checks the cache's side of ACE: handshake stability, W and CD beat counts, CR and CD order, one transaction per line, RACK and WACK counts, the snoop table, at most one Unique holder and exactly one dirty owner per line.
- The ACE monitor of each port keeps what the cache may hold per line and checks every CR against the snoop table. A snoop takes effect in the main pipe, and its CR may follow the AW handshake of a write of its line that the snoop met before AWVALID (CR order and CR backpressure allow that). For such a snoop the monitor also accepts the answer from the line as it was before the write, and applies the write after it. An Evict of a line that the monitor holds dirty is not an error while a snoop of that line is unanswered, because the snoop may have taken the dirty data. The interconnect's checker judges that case from the state at the AC handshake.
- The scoreboard checks every load against the per-address order of stores. Store data is unique per byte, and a load fails when the value it returns cannot be placed in the coherence order, is older than a value its core has already seen, or is older than its core's own latest store. AMO and SC results are checked too. At the end of every test every line is flushed and the memory image is compared byte by byte.
- Tests are selected by plusarg. The list covers the main path, every snoop type against every line state, atomics, CBOs, fences, NC ordering and exclusives, R and B errors, reset in mid-traffic, the design-review cases, and random mixes of one to four caches over a small address pool at the default build and four L1 corners.

Measurements
============

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Test
   * - L1 load-hit latency
     - 3 cycles
     - ``top_ld_miss_hit``
   * - one load and one store per cycle to different banks
     - 1 each
     - ``top_ldst_rate``
   * - R-channel cycles carrying data, streaming misses, 16 MSHRs, 128-bit ACE, 60-cycle read latency
     - at least 85%
     - ``top_stream``
   * - CR after the AC handshake, core idle
     - at most 8 cycles
     - ``top_snoop_idle``
   * - CR after the AC handshake, saturating core traffic
     - at most 32 cycles
     - ``top_snoop_busy``

The results as measured are in the README. Each test prints its figure against the target and fails when the target is missed.

What is not verified yet
========================

- The L2 top is not assembled, so the L2 has unit tests only.
- Array errors cannot be injected at the top level yet, so ECC correction, poisoned lines and the scrubber are tested only in the array unit tests.
- Coverage, formal and mutation results are in ``formal.rst`` and ``mutants.rst`` where they exist. Line and branch coverage has not been measured.
