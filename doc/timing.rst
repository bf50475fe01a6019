==================
Timing and layout
==================

The L1 default build is synthesized and timed on ASAP7 with the stock OpenROAD flow. The target is 400 MHz, a 2.5 ns clock at the slow corner, with no negative setup or hold slack. Every figure below was measured by ``make synth`` unless the section says otherwise, and each section names the commit whose RTL it measured.

Flow
====

``make synth`` runs the flow's synthesis step (Yosys with the slang frontend) on ``dz_l1_build`` with ``Build=0`` and the define ``DZ_ASAP7_MACROS``, so the SRAM wrappers place every array over 4,096 bits on fakeram and fakeregfile macros. It then times the netlist in OpenROAD with the flow's Liberty files, setup at the slow corner (WC) and hold at the fast corner (BC). The files are:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/Makefile``
     - the ``synth``, ``timing`` and ``pnr`` targets, which call the flow with ``syn/config.mk``
   * - ``syn/config.mk``
     - sources (taken from the variant's file list), defines, macros, corners and floorplan settings
   * - ``syn/constraint.sdc``
     - clock, port delays, port drive and load, the reset exception
   * - ``syn/timing.tcl``
     - the timing run on the synthesized netlist and its reports
   * - ``syn/place_timing.tcl``
     - the timing run after global placement (``PNR_STAGE=gp``)
   * - ``syn/wrap/*.sv``
     - wrappers that fix the type parameters of a unit, so it can be the top of its own run

Outputs go to ``build/synth`` (``reports/asap7/dz_l1_build_b0/base`` holds the timing reports). ``SYNTH_TOP`` and ``SYNTH_BUILD`` choose another block, for example ``make synth SYNTH_TOP=dz_l2_build SYNTH_BUILD=1`` for the L2 default or ``make synth SYNTH_TOP=dz_data_bank_queue`` for one unit at the L1 default. The flow runs at most four jobs (``NUM_CORES`` from ``nproc``) with ``TMPDIR=/tmp``. The runs below used ``NUM_CORES=2``. ``FLOW_HOME`` must point to the flow, and ``yosys`` and ``openroad`` must be on the path.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk_i``
     - 2,500 ps
   * - input delay, every input but ``clk_i`` and ``rst_ni``
     - 750 ps max, 125 ps min
   * - output delay, every output
     - 750 ps max, 125 ps min
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 4 fF
   * - ``rst_ni``
     - false path, because it is asserted asynchronously and released through the reset synchronizer

Before placement the clock is ideal and nets have no wire load. Resets are not buffered yet, so recovery and removal checks are switched off and only data pins are timed. High-fanout nets that synthesis leaves unbuffered look slower than they will after placement, and long wires look faster.

Results
=======

Two runs of the L1 default build are recorded. The earlier one was taken before the line-sized state was reduced, on RTL recorded at 5aa0197. Some of its units differ from the RTL of that commit (replay queue, main pipe, load pipe, ACE master), so that RTL was a little older, but the snoop unit and the data array were the same as at 566a9bb. The later run is on 24c61bd.

.. list-table::
   :header-rows: 1

   * - Figure
     - Earlier run
     - 24c61bd
   * - cells
     - 263,279 (263,167 standard cells and 112 macros)
     - 222,919 (222,807 standard cells and 112 macros)
   * - flip-flops
     - 28,346
     - 26,742
   * - area
     - 69,670 µm² (standard cells 32,244 µm², macros 37,426 µm²)
     - 66,182 µm² (standard cells 28,756 µm², macros 37,426 µm²)
   * - macros
     - 96 ``fakeram7_256x32`` (data banks), 16 ``fakeregfile_128x64`` (tag arrays)
     - the same
   * - worst setup slack (WC)
     - +38 ps
     - -183 ps
   * - failing setup endpoints (WC)
     - none
     - 290 in 3 groups
   * - worst hold slack (BC, ideal clock)
     - +31 ps
     - +31 ps

The design is well past 40,000 cells, so it cannot be laid out whole in one run (see Layout below).

Cells by unit
-------------

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Earlier run
     - 24c61bd
   * - ``u_data``
     - ``dz_data_array`` (8 bank write queues, 96 macros)
     - 91,068
     - 60,714
   * - ``u_smb``
     - ``dz_smb_buffer``
     - 42,714
     - 42,624
   * - ``u_replay``
     - ``dz_pipe_replay``
     - 19,128
     - 22,750
   * - ``u_evict``
     - ``dz_evict_buffer``
     - 16,949
     - 16,949
   * - ``u_main``
     - ``dz_pipe_main``
     - 14,252
     - 14,091
   * - ``u_snoop``
     - ``dz_snoop_unit``
     - 26,295
     - 12,822
   * - ``u_mshr``
     - ``dz_mshr_file``
     - 11,972
     - 11,972
   * - ``u_bypass``
     - ``dz_ace_bypass``
     - 10,769
     - 10,769
   * - ``u_ace``
     - ``dz_ace_master``
     - 5,901
     - 5,779
   * - ``u_core_if``
     - ``dz_pipe_core_if``
     - 5,093
     - 5,088
   * - ``u_cache``
     - ``dz_l1_cache`` (top-level logic only)
     - 4,807
     - 4,853
   * - ``u_amo``
     - ``dz_amo_unit``
     - 4,365
     - 4,365
   * - ``u_load``
     - ``dz_pipe_load``
     - 2,852
     - 3,028
   * - ``u_tag_load``, ``u_tag_main``
     - ``dz_tag_array`` (8 macros each)
     - 2,406 each
     - 2,406 each
   * - ``u_regs``
     - ``dz_apb_regs``
     - 1,437
     - 1,437
   * - ``u_maint``
     - ``dz_maint_engine``
     - 866
     - 866

The snoop unit and the eight bank write queues together went from about 97,000 to about 53,000 cells at 24c61bd. The snoop unit's part of that (about 13,500) has since been given back, see Line-sized state. The bank write queues went from about 8,900 cells each to 5,049 at 24c61bd.

Critical paths
--------------

Paths are grouped by start and end register with bit indices removed. Every path with less than 500 ps of slack at WC starts at the read data of the main tag copy (``u_tag_main``, ``fakeregfile_128x64``) and runs through the tag compare and the stage-2 decision of the main pipe to its data-read enable (``mp_rd_en``) and the bank arbitration in ``u_data``.

.. list-table::
   :header-rows: 1

   * - End (``u_data/gen_bank[*].u_queue`` unless named)
     - Earlier run, slack (ps)
     - 24c61bd, slack (ps)
     - 24c61bd, endpoints
   * - lookup select registers (``select_q``; earlier ``lp_index_q``, ``mp_index_q``)
     - +350 to +453
     - -183
     - 256
   * - main-pipe bypass hit (``mp_hit_q``)
     - +426
     - -101
     - 8
   * - load-pipe bypass hit (``lp_hit_q``)
     - +350
     - -24
     - 32
   * - queue entries and head word (``entries_q``)
     - +38
     - not on a late path
     - 0
   * - main-pipe space flag, count, read pointer, valid bits, head age
     - +64 to +170
     - +113 to +184
     - 192
   * - data macro chip enable and address
     - +197 to +252
     - +153 to +168
     - 864

At 24c61bd a drain only steps the read pointer, so the 4,712 entry flops that had 38 ps of margin are off the late path. The new failure is in the lookup: the late lookup enables chose between the load-pipe and main-pipe set matches before the youngest-entry search of each way, so the search waited for the tag compare. a58ef89 resolves both lookups from their early sets and leaves only a 2 to 1 choice and the register load on the late enables, the same depth as the index registers of the earlier run (+350 ps and up). We proved the queue of a58ef89 equivalent to that of 24c61bd with Yosys (``equiv_simple -seq 2`` and ``equiv_induct``, all 2,013 points, with the two pipes never looking up one bank in the same cycle, as the arbitration ensures). A later ``make synth`` run, on RTL with the queues of a58ef89 and three snoop line buffers but without the drain claim of the main pipe, met 2.5 ns: 227,401 cells, worst setup slack +148 ps at WC with no failing endpoint, and hold +30.8 ps at BC. Its paths with less than 250 ps of margin all start at the main tag RAM and end at the bank queue space flag (+148 ps), the data macro enable (+188 ps), the queue count (+202 ps) and the lookup registers (+215 ps). The RTL as finally merged, with the drain claim, the ECC repair operation and one snoop line per slot, has not been synthesized.

The drain decision still waits for the tag RAM, the ECC decode, the compare and the main-pipe decision in one cycle, and it reaches 96 macros. We expect it to fail after placement unless the drain is decided from registered information, for example a main-pipe claim of the banks that the operation in stage 2 may read.

Ports
-----

No port path is critical. The worst one is combinational from ``apb_req_i`` to ``apb_rsp_o`` in the APB registers, with +565 ps of slack.

Line-sized state
================

Line-sized state is kept in flip-flops only where it is read in parallel. Every array over 4,096 bits already sits on a macro behind the SRAM wrappers, and the buffers below stay under that size, so the work here is on how much they hold and how they are read. The figures in this section come from ``make synth SYNTH_TOP=<unit>`` (the unit alone at the L1 default, through ``syn/wrap/dz_snoop_build.sv`` for the snoop unit), before and after each change on otherwise identical RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before
     - After
     - RTL (before, after)
   * - ``dz_snoop_unit`` (three line buffers, since returned to one per slot)
     - 27,177 cells, 4,910 flops
     - 12,859 cells, 2,377 flops
     - 566a9bb, a0c1265
   * - ``dz_data_bank_queue`` (one of eight)
     - 8,541 cells, 628 flops
     - 5,540 cells, 671 flops
     - a0c1265, a58ef89
   * - ``dz_smb_buffer``
     - 43,529 cells, 5,074 flops
     - not changed
     - e85d3bc
   * - ``dz_pipe_replay``
     - 23,093 cells, 3,452 flops
     - not changed
     - e85d3bc

The snoop unit kept one line of CD data per AC slot, eight lines at the L1 default. It now has three line buffers (fewer when the queue has fewer slots), because the line on CD, one answered line behind it and one in the main pipe are enough to keep CD busy with back-to-back lines. A slot takes a buffer when it is loaded into the main-pipe request register and gives it back on a retry, on an answer without DataTransfer, or when it retires. A buffer is kept free for each of the two oldest slots that has none, because only those can owe the next CR, so the oldest snoop is never held back by buffers and the resend bound of the snoop checker still holds. Only younger snoops can wait for a buffer. With three buffers the snoop unit's own tests, its proof (``snoop.prove_s2``) and the snoop, stream and load-store rate top-level tests pass, but ``top_rand_c2`` (random, seed 102) fails with an SC that succeeds without its reservation, while it passes with one buffer per slot. The cause is not diagnosed, so the unit now keeps one buffer per slot (``Lines = Slots``), which dispatches exactly as before, and the saving above is not in the current RTL.

Each bank write queue holds eight entries of set, way, one 64-bit word and its poison bit. The entries used to shift toward the head on every drain, and every read port (the head, four load-pipe ways and the main-pipe way) was a binary index into them. Entries now stay where they were pushed under one-hot read and write pointers, so a drain only rotates the read pointer. Every read port is an AND-OR of the entries under a one-hot select, and the youngest match of each way is registered as one-hot. The main pipe and the load pipe never look up one bank in the same cycle, so both lookups are resolved in full and share the lookup registers, and the main-pipe word is taken from the load-pipe word of its way.

The store-merge buffer and the replay queue still read their payload with binary indices. In the store-merge buffer these are the line-wide entry read for the main pipe (8 to 1 over 576 bits) and the bank slice of every entry for load forwarding. The replay queue reads about 3,000 payload bits through two issue ports with the binary index of its pick, although the pick is one-hot already. Both stay below 4,096 bits per array and have several read ports, so flops remain the right storage, and the same AND-OR reads are the next step for both. The store-merge buffer is the largest unit of the L1 after these changes.

L2 default build
================

``make synth SYNTH_TOP=dz_l2_build SYNTH_BUILD=1`` on the RTL of a58ef89 stops in Yosys before any cell is mapped, with "Synthesized memory size 4096 exceeds SYNTH_MEMORY_MAX_BITS". The request array of the L2 replay queue (``acq_q`` in ``dz_pipe_l2_replay``, 36 rows of 322 bits, 11,592 bits) is left to inference instead of sitting behind an SRAM wrapper. Every other inferred array of the L2 is at most 2,104 bits. The L2 default therefore has no cell count and no timing yet. We did not raise the flow's limit to get figures anyway, because the result would not be the design that is taped out.

Layout
======

A block is laid out whole only up to 40,000 cells. The L1 default build has 263,279 cells, and even the smallest corner build (``Build=2``: 2 ways, 16 sets, 32-byte lines) synthesized to 132,129 on slightly older RTL, because its arrays become flip-flops and the queue depths do not shrink with it. The L1 is therefore laid out unit by unit at the default build, from the same ``syn/config.mk`` and ``syn/constraint.sdc``. A unit is the top of its own run, and its ``Cfg`` parameter keeps its default, the L1 default build.

``make pnr`` runs the units in ``PNR_UNITS`` through the flow up to ``PNR_STAGE`` (``finish`` unless given). For example, ``make pnr PNR_UNITS=dz_mshr_file PNR_STAGE=place`` stops one unit after detailed placement, and ``PNR_STAGE=gp`` stops after global placement and times the unit at WC with wires estimated from the placement (``syn/place_timing.tcl``, report ``place_gp_summary.txt``). The input and output delays of the SDC then apply at the unit's ports, which gives each side of a unit boundary 30% of the cycle.

Two limits remain:

- Units that take type parameters cannot be the top of a run, because the flow sets only integer parameters. The snoop unit has a wrapper (``dz_snoop_build`` in ``syn/wrap``) and can be named in ``PNR_UNITS``. ``dz_ace_master``, ``dz_ace_bypass``, ``dz_pipe_core_if``, ``dz_amo_unit``, ``dz_maint_engine`` and ``dz_apb_regs`` still need one.
- ``dz_data_array`` has 60,714 cells with its 96 macros at 24c61bd, of which its eight bank write queues hold about 40,000. It needs splitting (for example, the queues as their own runs) before it fits the 40,000-cell rule, and it is not in ``PNR_UNITS`` yet. ``dz_smb_buffer`` is at 42,624 cells, just over the line.

Runs
----

Two units were run through the flow with this config, on RTL a little older than the synthesis figures above, with ``NUM_CORES`` at 3 (MSHR file) and 1 (tag array). Slack is the worst over both corners from the flow's report at the end of each stage, with estimated wire parasitics after placement and global routing, and with propagated clocks from CTS on.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Stage reached
     - Setup slack (place, CTS, global route)
     - Hold slack (global route)
   * - ``dz_mshr_file``
     - 11,763
     - 1,524 µm²
     - detailed route, 0 router DRC violations (global route 953 s, detailed route 3,745 s, 5 GB); the final timing report was not run
     - +282, +150, +97 ps
     - +10.7 ps
   * - ``dz_tag_array``
     - 2,277 (8 ``fakeregfile_128x64``)
     - 2,467 µm²
     - global route; detailed route stopped at 40% to free the machine
     - +542, +378, +328 ps
     - +9.2 ps

Both floorplans are at 40% utilization, and the tag array's eight macros were placed by the flow's macro placer with a 2 µm halo. No setup or hold violation was reported at any finished stage.

The other units were not run. No block has a post-route timing report yet, so setup and hold slack after routing at both corners is still open for every unit, and only the MSHR file has finished detailed routing (with no router DRC violation; the count of unrouted nets was not checked). The L2 default did not get through synthesis (see L2 default build above). No unit was taken through floorplan and global placement on the RTL of these changes. The ``PNR_STAGE=gp`` stop exists but has not been run.
