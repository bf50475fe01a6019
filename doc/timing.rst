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

Buffered estimate
-----------------

From 9111e25 ``syn/timing.tcl`` times the netlist twice. The first set of reports is the netlist as synthesis leaves it. Then the resizer (``repair_design``) buffers and resizes nets that break the library's slew, capacitance and fanout limits, still with no wire load, and the reports ending in ``_buffered`` and the lines marked ``buffered`` in ``synth_summary.txt`` time that copy. The buffered netlist is not written out. We added this because the L2's reset sweep drives the write ports of every tag macro through a few cells, and that one net hid every logic path of the L2 report. The whole-L1 figures below predate it.

Results
=======

The L1 default build was last synthesized on 4722bee. The earlier column is the run on fa94b6f. Both runs used ``NUM_CORES`` of 2 or 3 and report the netlist as synthesis leaves it, without the buffered estimate.

.. list-table::
   :header-rows: 1

   * - Figure
     - fa94b6f
     - 4722bee
   * - cells
     - 259,394 (259,282 standard cells and 112 macros)
     - 245,737 (245,625 standard cells and 112 macros)
   * - flip-flops
     - 29,308
     - 30,231
   * - area
     - 70,080 µm² (standard cells 32,654 µm², macros 37,426 µm²)
     - 69,823 µm² (standard cells 32,397 µm², macros 37,426 µm²)
   * - macros
     - 96 ``fakeram7_256x32`` (data banks), 16 ``fakeregfile_128x64`` (tag arrays)
     - the same
   * - worst setup slack (WC)
     - +160.8 ps
     - -320.6 ps
   * - failing setup endpoints (WC)
     - none
     - 812 in 8 groups
   * - total negative slack (WC)
     - 0
     - -115,767.5 ps
   * - worst hold slack (BC, ideal clock)
     - +30.8 ps
     - +30.8 ps

Between the two runs the bank queues exported their entries (3e4de97), the store-merge buffer moved to AND-OR reads (4087157), the main pipe's stage-1 reads, tag compare and victim choice moved into ``u_lookup`` (6cf0995), the stride prefetcher was connected (cecb4a2), and the replay queue gained the ordering of loads against younger atomics and CBO_ZERO (2356670, bb0a67d). The total fell by about 13,700 cells, and the replay queue grew by about 7,600. The design is well past 40,000 cells, so it cannot be laid out whole in one run (see Layout below).

Cells by unit
-------------

Counts include every submodule of the instance and its macros. The main pipe's own top-level logic is flattened into ``dz_l1_cache`` by synthesis, so the top-level row includes it.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - fa94b6f
     - 4722bee
     - Flip-flops (4722bee)
   * - ``u_data``
     - ``dz_data_array`` (8 bank write queues, 96 macros)
     - 78,166
     - 61,813
     - 5,277
   * - ``u_smb``
     - ``dz_smb_buffer``
     - 41,310
     - 34,192
     - 5,074
   * - ``u_replay``
     - ``dz_pipe_replay``
     - 25,451
     - 33,078
     - 4,168
   * - ``u_snoop``
     - ``dz_snoop_unit``
     - 23,920
     - 23,920
     - 4,993
   * - ``u_evict``
     - ``dz_evict_buffer``
     - 19,692
     - 19,228
     - 2,371
   * - ``u_main.u_arb``, ``u_main.u_decide``, ``u_main.u_commit``
     - ``dz_pipe_main`` without its flattened top logic
     - 18,666 (with it)
     - 18,282
     - 1,410
   * - ``u_mshr``
     - ``dz_mshr_file``
     - 11,957
     - 11,864
     - 1,319
   * - ``u_bypass``
     - ``dz_ace_bypass``
     - 10,717
     - 10,737
     - 1,630
   * - ``u_ace``
     - ``dz_ace_master``
     - 5,777
     - 6,620
     - 985
   * - ``u_cache``
     - ``dz_l1_cache`` (top-level logic and the flattened main-pipe logic)
     - 4,826
     - 4,975
     - 774
   * - ``u_amo``
     - ``dz_amo_unit``
     - 4,348
     - 4,400
     - 440
   * - ``u_core_if``
     - ``dz_pipe_core_if``
     - 3,877
     - 3,877
     - 553
   * - ``u_load``
     - ``dz_pipe_load``
     - 3,018
     - 3,075
     - 405
   * - ``u_tag_load``, ``u_tag_main``
     - ``dz_tag_array`` (8 macros each)
     - 2,100 each
     - 2,100 each
     - 1 each
   * - ``u_pf``
     - ``dz_pf_stride``
     - not listed
     - 2,049
     - 421
   * - ``u_regs``
     - ``dz_apb_regs``
     - 1,634
     - 1,584
     - 159
   * - ``u_scrub``
     - ``dz_data_scrub``
     - 925
     - 932
     - 100
   * - ``u_maint``
     - ``dz_maint_engine``
     - 910
     - 911
     - 150

The instances are named as in 4722bee. From 0503a70 the MSHR file, eviction buffer, snoop unit, bypass and ACE master sit one level down, under ``u_outer`` (``dz_cache_outer``), with the same logic.

Critical paths
--------------

Paths are grouped by start and end register with bit indices removed. At 4722bee eight groups fail, all of them in the main pipe between a stage-1 read and a data-array input of the same cycle.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Endpoints
   * - main tag RAM read data (``u_tag_main``, ``fakeregfile_128x64/rdata_out``)
     - data macro address (``fakeram7_256x32/addr_in``)
     - -320.6
     - 768
   * - ``u_data/mp_way_q``
     - bank queue main-pipe space flag (``main_space_o``)
     - -197.9
     - 8
   * - ``u_data/mp_way_q``
     - bank queue count, shadow, valid, read-select and age registers
     - -141.0 to -128.6
     - 132
   * - ``u_data/mp_way_q``
     - data macro chip enable (``ce_in``)
     - -140.9
     - 12
   * - main tag RAM read data
     - data macro chip enable, bank queue load-pipe slot and hit outputs
     - +16.8 to +63.8
     - 212
   * - ``u_data/lp_bank_q``
     - replay queue payload and wait registers
     - +160.1 to +193.8
     - about 2,000

The worst path leaves a main tag RAM (218 ps clock to output), checks the tag ECC and compares the tag in ``u_tag_main`` (about 770 ps), runs through the stage-2 lookup and decision in ``u_main.u_decide`` (about 1,930 ps), and then through the bank arbitration and write-queue address select of ``u_data`` to the data macros' address pins. Its last net drives twelve macro pins with no buffer (408 ps, 850 ps of slew), so buffering will recover part of it, but about 1,900 ps of logic stays between the tag RAM and the bank select. The ``mp_way_q`` groups are the stage-3 ECC cancel described at fa94b6f: the main-pipe read word is decoded (about 860 ps), cancels the operation in ``u_main.u_commit``, and goes through ``u_decide`` into the bank queues and the macro enables. Both are fixed in the RTL of the main pipe, not here, and the fixes are tracked in the known issues.

With the stage-3 cancel change
------------------------------

``make synth`` was run again on 952d2b7, the main-pipe change that keeps the stage-3 data check off the stage-2 decision and the RAM enables, merged with the RTL of 0503a70. It maps to 245,917 cells and 30,235 flip-flops, and it is the first whole-L1 run with the buffered estimate (31 drivers resized, no buffer added).

.. list-table::
   :header-rows: 1

   * - Figure
     - As synthesized
     - Buffered estimate
   * - worst setup slack (WC)
     - -363.9 ps
     - -185.5 ps
   * - failing setup endpoints (WC)
     - 980 in 4 groups
     - 980 in 4 groups
   * - worst hold slack (BC, ideal clock)
     - +30.8 ps
     - +30.8 ps

All four failing groups start at the main tag RAM read data and end in the data array: the macro address (-363.9 ps, 768 endpoints), the bank queues' load-pipe slot and hit outputs (-54.1 and -29.3 ps) and the macro chip enable (-29.0 ps). The stage-3 cancel no longer fails. Its worst paths run from ``u_data/mp_way_q`` through the decode and ``u_main.u_commit`` to the MSHR free count (+226.7 ps) and to the write data of both tag copies through the tag encoder (+243.8 ps), both under the 250 ps margin.

Ports
-----

No port path is critical. The worst one is combinational from ``apb_req_i`` to ``apb_rsp_o`` in the APB registers, with +494.8 ps of slack at 4722bee (+494.7 ps at fa94b6f).

Line-sized state
================

Line-sized state is kept in flip-flops only where it is read in parallel. Every array over 4,096 bits already sits on a macro behind the SRAM wrappers, and the buffers below stay under that size at the L1 default, so the work here is on how much they hold and how they are read. The figures in this section come from ``make synth SYNTH_TOP=<unit>`` (the unit alone at the L1 default, through ``syn/wrap/dz_snoop_build.sv`` for the snoop unit), before and after each change on otherwise identical RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before
     - After
     - RTL (before, after)
   * - ``dz_snoop_unit`` (three line buffers, first attempt)
     - 27,177 cells, 4,910 flops
     - 12,859 cells, 2,377 flops
     - 566a9bb, a0c1265
   * - ``dz_snoop_unit`` (three line buffers, ``Lines = min(Slots, 3)``)
     - 24,374 cells, 4,993 flops
     - 13,012 cells, 2,420 flops
     - 3bda398, 4043ea7 (snoop RTL of 2106ea8)
   * - ``dz_data_bank_queue`` (one of eight, shifting entries to one-hot pointers)
     - 8,541 cells, 628 flops
     - 5,540 cells, 671 flops
     - a0c1265, a58ef89
   * - ``dz_data_bank_queue`` (lookup without an age search, bypass read moved out)
     - 5,540 cells, 671 flops
     - 4,206 cells, 659 flops
     - f143f0e, 3e4de97
   * - ``dz_data_array`` (with its eight queues and 96 macros)
     - 64,713 cells, 5,373 flops
     - 61,651 cells, 5,277 flops
     - f143f0e, 3e4de97
   * - ``dz_smb_buffer`` (AND-OR reads)
     - 43,529 cells, 5,074 flops
     - 37,460 cells, 5,074 flops
     - e85d3bc (the same buffer as at f143f0e), 4087157
   * - ``dz_pipe_replay``
     - 23,093 cells, 3,452 flops
     - not changed
     - e85d3bc

From 2106ea8 the snoop unit keeps three lines of CD data (``Lines = min(Slots, 3)``), taken at dispatch, instead of one per AC slot (eight at the L1 default). An earlier version with three buffers (a0c1265) had been returned to one line per slot. The three-buffer unit met 2.5 ns alone with +1,240.4 ps of setup slack at WC and +35.4 ps of hold at BC (``make synth SYNTH_TOP=dz_snoop_build``, 4043ea7).

Each bank write queue holds eight entries of set, way, one 64-bit word and its poison bit, and it is looked up by the load pipe for every way of one set and by the main pipe for one way. Entries stay where they were pushed under one-hot read and write pointers, so a drain only rotates the read pointer and the head is an AND-OR of the entries. A push marks every older entry of its set and way as shadowed, so each set and way has at most one live entry and a lookup is a set compare per entry, a way decode and an OR, with no youngest-entry search. The lookup registers hold a 3-bit slot per way. The queue exports its entries and these slots, and the data array picks the load-pipe bank first and then reads one word per way, so the per-way multiplexers exist once and not once per bank. The main pipe's word is still read inside each queue. At build 6 (16 ways, 128-bit banks) the queues were also the largest part of the simulation model, and with these changes the C++ that Verilator generates for the top-level testbench at build 6 went from 75 MB to 45 MB.

In the store-merge buffer the line-wide entry read for the main pipe (8 to 1 over 576 bits) and the bank slice of every entry for load forwarding are AND-OR reads under decoded selects from 4087157. The replay queue still reads about 3,000 payload bits through two issue ports with the binary index of its pick, although the pick is one-hot already. Both stay below 4,096 bits per array and have several read ports, so flops remain the right storage.

L2 default build
================

``make synth SYNTH_TOP=dz_l2_build SYNTH_BUILD=1`` on the RTL of a58ef89 stopped in Yosys before any cell was mapped, because the request array of the L2 replay queue (``acq_q`` in ``dz_pipe_l2_replay``, 36 rows of 322 bits) was left to inference. From 17acfbe the queue keeps only the tag, opcode and address of each acquire (36 by 58 bits), which the main pipe reads, and every inferred array of the L2 is under 4,096 bits.

``make synth SYNTH_TOP=dz_l2_build SYNTH_BUILD=1`` on the RTL of 9a83027 maps the L2 default to 345,939 cells, of which 39,344 are flip-flops and 272 are macros (128 ``fakeram7_2048x39`` for the data banks and 144 ``fakeregfile_128x64`` for the tags and PLRU). Cell area is 513,349 µm², of which the macros take 468,921 µm². Before placement it fails 2.5 ns at WC with a worst setup slack of -2,810.9 ps and 5,767 failing endpoints in 4 groups, and hold is +30.8 ps at BC.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Cells
     - Flip-flops
   * - ``u_data``
     - ``dz_data_array`` (2 bank write queues, 128 macros)
     - 92,380
     - 4,540
   * - ``u_evict``
     - ``dz_evict_buffer``
     - 39,529
     - 4,689
   * - ``u_probe``
     - ``dz_inner_probe``
     - 29,373
     - 2,424
   * - ``u_main``
     - ``dz_pipe_l2_main``
     - 26,066
     - 3,131
   * - ``u_mshr``
     - ``dz_mshr_file``
     - 24,510
     - 2,591
   * - ``u_snoop``
     - ``dz_snoop_unit``
     - 24,400
     - 5,120
   * - ``gen_port[0]``, ``gen_port[1]``
     - ``dz_inner_port`` with its release buffer (``dz_inner_release``)
     - 21,005 and 20,986
     - 4,242 each
   * - ``u_replay``
     - ``dz_pipe_l2_replay``
     - 19,306
     - 2,847
   * - ``u_bypass``
     - ``dz_ace_bypass``
     - 16,047
     - 2,591
   * - ``u_tag``
     - ``dz_tag_array`` (144 macros)
     - 13,441
     - 32
   * - ``u_ace``
     - ``dz_ace_master``
     - 10,280
     - 1,594
   * - ``u_uncached``
     - ``dz_inner_uncached``
     - 6,685
     - 1,121
   * - ``u_regs``, ``u_plru`` and the top
     - ``dz_apb_regs``, ``dz_tag_plru``, ``dz_l2_cache``
     - 1,931
     - 180

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Endpoints
   * - ``u_cache.init_done``
     - tag and PLRU macro write data (``fakeregfile_128x64/wdata_in``)
     - -2,810.9
     - 896
   * - ``u_cache.init_done``
     - tag and PLRU macro write address (``waddr_in``)
     - -1,908.9
     - 768
   * - ``u_mshr/ent_valid_o``
     - snoop CD line buffers (``u_snoop/line_data_q``)
     - -72.8
     - 4,096
   * - ``u_mshr/ent_valid_o``
     - snoop line-buffer free flags (``line_free_q``)
     - -59.7
     - 7

The first two groups are one register, the end of the reset sweep, driving the write data and address of 144 macros through a handful of cells with no buffering, because synthesis does not buffer high fanout. They are expected to close when the net is buffered, and the buffered estimate of ``syn/timing.tcl`` (from 9111e25) reports the netlist that way, but the L2 has not been synthesized again since. The other two groups are logic: an MSHR valid bit goes through the MSHR install arbiter, the main pipe's arbitration and stage-3 commit and its snoop answer into the snoop unit's line buffers, about 55 cells in one cycle. A stage-3 output should not depend on a stage-0 input in the same cycle, so the dependency has to be cut in the main pipe's RTL. Registering the snoop answer instead would add a cycle to the snoop response, which the L2 snoop target cannot spare. No L2 synthesis after 9a83027 has been run, so these groups are not measured on the present RTL.

Layout
======

A block is laid out whole only up to 40,000 cells. The L1 default build has 245,737 cells at 4722bee, and even the smallest corner build (``Build=2``: 2 ways, 16 sets, 32-byte lines) synthesized to 132,129 on older RTL, because its arrays become flip-flops and the queue depths do not shrink with it. The L1 is therefore laid out unit by unit at the default build, from the same ``syn/config.mk`` and ``syn/constraint.sdc``. A unit is the top of its own run, and its ``Cfg`` parameter keeps its default, the L1 default build.

``make pnr`` runs the units in ``PNR_UNITS`` through the flow up to ``PNR_STAGE`` (``finish`` unless given). For example, ``make pnr PNR_UNITS=dz_mshr_file PNR_STAGE=place`` stops one unit after detailed placement, and ``PNR_STAGE=gp`` stops after global placement and times the unit at WC with wires estimated from the placement (``syn/place_timing.tcl``, report ``place_gp_summary.txt``). The input and output delays of the SDC then apply at the unit's ports, which gives each side of a unit boundary 30% of the cycle.

Pins are placed on two layer pairs (M4 and M6 horizontal, M5 and M7 vertical) at one-track spacing (``IO_PLACER_H``, ``IO_PLACER_V`` and ``PLACE_PINS_ARGS`` in ``syn/config.mk``), because the pipes and buffers pass line-wide data through their ports.

Two limits remain:

- Units that take type parameters cannot be the top of a run, because the flow sets only integer parameters. The snoop unit (``dz_snoop_build``), the ACE master (``dz_ace_master_build``) and the L2 main pipe (``dz_pipe_l2_main_build``, which takes the L2 file list because its name holds ``_l2_``) have wrappers in ``syn/wrap`` and can be named in ``PNR_UNITS``. ``dz_ace_bypass``, ``dz_pipe_core_if``, ``dz_amo_unit``, ``dz_maint_engine`` and ``dz_apb_regs`` still need one.
- ``dz_data_array`` has 61,813 cells with its 96 macros at 4722bee, of which its eight bank write queues hold about 33,700. It needs splitting (for example, the queues as their own runs) before it fits the 40,000-cell rule, and it is not in ``PNR_UNITS`` yet. The replay queue (33,078) and the store-merge buffer (34,192) are under the line.

Global placement
----------------

The units below were taken through floorplan and global placement with ``make pnr PNR_STAGE=gp PNR_UNITS=<unit>`` on the RTL of 0503a70 (the flow files of 9111e25), one run at a time with ``NUM_CORES=3``, and timed at WC with wire parasitics estimated from the placement and an ideal clock. Port delays are those of the SDC (30% of the cycle on each side of the unit). Cells are after synthesis, instances after placement (the floorplan adds port buffers and tap cells). We keep 250 ps (10% of the period) of margin at this stage, because timing repair, clock skew and routing are still to come.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Instances
     - Utilization
     - Worst setup slack (WC)
     - Worst path
   * - ``dz_data_bank_queue``
     - 4,206
     - 5,047
     - 40%
     - +1,003.3 ps
     - main-pipe way register to the main-pipe bypass data port (``mp_way_q`` to ``mp_data_o``)
   * - ``dz_tag_array``
     - 2,182 (8 macros)
     - 3,831
     - 40%
     - +503.2 ps
     - RAM read-select register through the tag SECDED check to ``rd_ue_o``
   * - ``dz_pipe_load``
     - 3,322
     - 4,865
     - 40%
     - +237.4 ps, under the margin
     - ``tag_rd_tag_i`` through the stage-2 tag compare to the replay update ``rq_upd_done_o``, combinational
   * - ``dz_ace_master`` (``dz_ace_master_build``)
     - 6,573
     - 7,667
     - 40%
     - +217.2 ps, under the margin
     - ``rack_line_i`` and ``mshr_ar_line_i`` through the RACK-queue line compare to every channel ready (``byp_aw_ready_o``, ``evict_aw_ready_o``, ``mshr_ar_ready_o``), combinational

No endpoint fails in these four runs. The two paths under the margin run from an input port to an output port without a register, so in the whole L1 each one adds to the logic of the units on both sides:

- Load pipe. The stage-2 tag word from the load tag copy is compared and the hit drives the replay-queue update in the same cycle, through nets of 26 to 39 loads. The proposed fix is to drive the replay update from a register (stage 3, or the replay queue's input), which moves the replay registration window by a cycle.
- ACE master. A request's line and the line of the RACK being pushed in main-pipe stage 3 are compared with the RACK queue, and the result gates every channel's ready. The proposed fix is to compare requests against the queue's registered entries only and register a pushed line before it joins the compare, since a new read of a line cannot be presented in the cycle its install pushes the RACK, or to compute the hazard a cycle ahead from the requester's registered line.

The main pipe was synthesized alone (``make synth SYNTH_TOP=dz_pipe_main``) on 4b67080, a branch commit that takes the stage-3 ECC cancel off the data read request. It has 17,692 cells and fails by 273.1 ps at WC without wires, with 11 endpoints in 3 groups. All three run from ``tag_rd_tag_i`` through the stage-2 tag compare, the PLRU victim choice and the decision to the data read request (``data_rd_bank_mask_o``, ``data_rd_en_o``, ``data_rd_way_o``), about 1,270 ps of logic between the ports. This is the unit share of the whole-L1 group from the main tag RAM to the data macro address above. The proposed fix is to make the stage-2 data read independent of the compare. Each data macro holds one way of one bank, so stage 2 can read the set in every way of the banks the operation type may need, with the enable and bank mask from registered stage-1 information, and select the way in stage 3 from the registered hit or victim way. The load pipe already claims a bank in all ways, so no bank conflict is added, at up to four times the main-pipe read energy.

The remaining units of the list (``dz_mshr_file``, ``dz_evict_buffer``, ``dz_snoop_unit``, ``dz_pipe_replay``, ``dz_smb_buffer``, ``dz_pipe_main`` and the L2 main pipe) were not placed on this RTL. The run of the MSHR file was stopped during its synthesis to free the machine for a whole-L1 synthesis. On 4087157 ``dz_pipe_main`` (5,484 ports) did not fit its pins on M4 and M5 at 40% utilization, and at 12% its global placement had not converged (overflow still about 0.6 after 1,850 iterations). It has not been run with pins on two layer pairs.

No unit has been routed on this RTL. Global placement does not buffer the clock or the resets and does not repair long wires, so these figures are an estimate before timing repair.

Earlier runs
------------

Two units were run further through the flow with this config, on RTL older than any synthesis figure above, with ``NUM_CORES`` at 3 (MSHR file) and 1 (tag array). Slack is the worst over both corners from the flow's report at the end of each stage, with estimated wire parasitics after placement and global routing, and with propagated clocks from CTS on.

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

No block has a post-route timing report yet, so setup and hold slack after routing at both corners is still open for every unit, and only the MSHR file has finished detailed routing (with no router DRC violation; the count of unrouted nets was not checked).
