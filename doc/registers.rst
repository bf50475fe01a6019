The registers sit on a 32-bit APB4 slave with a 12-bit address space, clocked by ``clk`` and reset by ``rst_ni``. Every register is 32 bits wide and 4-byte aligned. Transfers complete without wait states, except that PREADY is held low in reset and for a few cycles after it (the specification's Reset section gives the cycle in which it rises). PSTRB selects the byte lanes written in read-write registers. PPROT is ignored. An access to an address that is not in the map, or that is not 4-byte aligned, completes with PSLVERR and has no effect. Writes to read-only registers are ignored and complete without an error. Reserved bits read as zero. The C header ``sw/dz_cc_regs.h`` gives the same offsets, masks and shifts.

Register map
------------

The L1 and the L2 share the map, except that the L2 has no LR/SC. In the L2, LR_WINDOW is not in the map (an access completes with PSLVERR).

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 15 45

   * - Offset
     - Name
     - Access
     - Reset
     - Purpose
   * - 0x000
     - CTRL
     - RW
     - 0x0000_7A18
     - enables and interrupt enables
   * - 0x004
     - STATUS
     - RO
     - see fields
     - init done, flush busy
   * - 0x008
     - FLUSH
     - RW
     - 0x0000_0000
     - whole-cache flush command
   * - 0x010
     - ERR_STATUS
     - W1C
     - 0x0000_0000
     - error classes seen since last cleared
   * - 0x014
     - ERR_ADDR_LO
     - RO
     - 0x0000_0000
     - physical address of the logged error, bits 31:0
   * - 0x018
     - ERR_ADDR_HI
     - RO
     - 0x0000_0000
     - physical address of the logged error, bits 55:32
   * - 0x01C
     - ERR_SYNDROME
     - RO
     - 0x0000_0000
     - ECC syndrome of the logged error
   * - 0x020
     - ERR_TYPE
     - RO
     - 0x0000_0000
     - class and source of the logged error
   * - 0x024
     - CE_COUNT
     - RW
     - 0x0000_0000
     - correctable error count, any write clears it
   * - 0x028
     - SCRUB_INTERVAL
     - RW
     - 0x0000_1000
     - cycles between scrub operations
   * - 0x02C
     - PF_CTRL
     - RW
     - see fields
     - prefetcher streams, degree and distance
   * - 0x030
     - LR_WINDOW
     - RW
     - 0x0000_0010
     - snoop hold window after an LR, in cycles
   * - 0x040
     - CONFIG0
     - RO
     - build
     - ways, sets, line size, MSHRs, variant
   * - 0x044
     - CONFIG1
     - RO
     - build
     - bus widths and physical address width

Control and status
------------------

.. list-table:: CTRL (0x000)
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Reset
     - Function
   * - 1
     - PF_EN
     - 0
     - the stride prefetcher issues requests
   * - 2
     - SCRUB_EN
     - 0
     - the background scrubber repairs one set and way every SCRUB_INTERVAL cycles
   * - 3
     - ECC_CORR_EN
     - 1
     - repairs write corrected lines back. When 0, returned data is still corrected, but a correctable error stays in the array and is logged again at each access
   * - 4
     - EVICT_EN
     - 1
     - clean victims are announced with Evict on ACE. When 0 they are dropped silently
   * - 15:8
     - IRQ_EN
     - 0x7A
     - one enable per ERR_STATUS bit. The reset value enables every uncorrectable class (bits 1, 3, 4, 5 and 6)

.. list-table:: STATUS (0x004)
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Function
   * - 0
     - INIT_DONE
     - the reset sweep has finished and the core or inner port accepts requests
   * - 1
     - FLUSH_BUSY
     - a whole-cache flush has been started and has not completed

.. list-table:: FLUSH (0x008)
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Function
   * - 0
     - START
     - writing 1 starts a whole-cache flush by set and way. It reads as 0. A start written while FLUSH_BUSY is set is ignored
   * - 1
     - INVALIDATE
     - mode of the flush started by the same write: 0 cleans dirty lines and keeps them, 1 cleans and invalidates every line. Reads back the mode of the last flush started

Software starts a flush by writing START, then polls FLUSH_BUSY until it is clear. FLUSH_BUSY reads 1 from the cycle after the write of START. A start written while a CBO or fence is being performed waits for it, and CBOs and fences from the core wait while the flush runs. The flush visits every set and way once, in set order and ways first. It writes back each dirty line with WriteClean (INVALIDATE 0) or WriteBack (INVALIDATE 1), and with INVALIDATE 1 it invalidates every valid line. The L1 drops clean lines without Evict, whatever EVICT_EN, and the L2 announces them with Evict when EVICT_EN is set. It completes when every set and way has been visited and every write it issued has its B response. A snoop can cancel a write of the walk before AWVALID and leave the line dirty in its way (SharedDirty after a ReadShared, UniqueDirty after a ReadOnce). The walk then goes back to the earliest way whose write was cancelled and visits every way from there again, so memory holds the data of every line that was dirty when the walk passed it once FLUSH_BUSY is clear. A way whose line has a write (WriteClean or WriteBack) without its B yet makes the walk retry that way until the B has arrived. A poisoned line stays and logs POISON with source 6. Core and snoop traffic goes on during the flush, and lines brought in behind the walk stay in the cache.

Error log
---------

Every error event from the cache carries a class, a source, a physical address and a syndrome. The specification's Errors and ECC section says which event each error produces. Its class bit is set in ERR_STATUS. When the log is empty, the event is also captured in ERR_ADDR_LO, ERR_ADDR_HI, ERR_SYNDROME and ERR_TYPE, and ERR_TYPE.VALID is set. When the log is already full, or when several events arrive in one cycle, the events not captured set OVERFLOW as well as their class bit. Of several events in one cycle, the one on the lowest-numbered error input is captured. The log is freed when software clears the last set bit of ERR_STATUS. An event in the same cycle as that clear is captured, and it sets its own status bit.

The log registers read as zero while the log is empty. Correctable events (CE_DATA and CE_TAG) also increment CE_COUNT, which stops at 0xFFFF.

.. list-table:: ERR_STATUS (0x010), write one to clear
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Event
   * - 0
     - CE_DATA
     - correctable data error
   * - 1
     - UE_DATA
     - uncorrectable data error
   * - 2
     - CE_TAG
     - correctable tag error
   * - 3
     - UE_TAG
     - uncorrectable tag error
   * - 4
     - BUS_READ
     - SLVERR or DECERR on a read, including a line fill for a posted store and the CleanShared or CleanInvalid of a CBO
   * - 5
     - BUS_WRITE
     - SLVERR or DECERR on a WriteBack, WriteClean or non-cacheable write
   * - 6
     - POISON
     - access to, snoop of, or flush of a poisoned dirty line
   * - 7
     - OVERFLOW
     - an error arrived that could not be captured in the log

.. list-table:: ERR_TYPE (0x020)
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Function
   * - 2:0
     - CLASS
     - ERR_STATUS bit number of the logged error (0 to 6)
   * - 6:4
     - SOURCE
     - 0 load (NC and device loads too), 1 store drain, atomic or NC store, 2 snoop, 3 scrubber, 4 line fill, whatever request the fill served (a posted store dropped after its fill failed too), 5 writeback or victim read (also the WriteBack or WriteClean of a CBO or of the whole-cache flush), 6 CBO or whole-cache flush, 7 inner port
   * - 31
     - VALID
     - the log holds an error

ERR_ADDR_HI holds address bits 55:32 in its bits 23:0. Bits above the configured physical address width read as zero.

.. list-table:: Address and syndrome of each class
   :header-rows: 1
   :widths: 25 40 35

   * - Class
     - ERR_ADDR
     - ERR_SYNDROME
   * - CE_DATA, UE_DATA
     - byte address of the logged 64-bit word (8-byte aligned)
     - bits 7:0 hold the SECDED syndrome of that word
   * - CE_TAG, UE_TAG
     - line address from the good tag copy. When both copies failed, the set index with the tag bits zero
     - the syndrome of the failing copy (the main-pipe copy first) in the low bits
   * - BUS_READ, BUS_WRITE
     - address of the failed line or NC transfer
     - zero
   * - POISON
     - line address of the access (for a load, its byte address)
     - zero

The interrupt output ``irq_o`` is a level. It is high while any ERR_STATUS bit is set together with its IRQ_EN bit, so it falls when software clears the status bits or their enables.

Scrubber, prefetcher and LR window
----------------------------------

.. list-table:: SCRUB_INTERVAL (0x028), PF_CTRL (0x02C) and LR_WINDOW (0x030)
   :header-rows: 1
   :widths: 20 10 20 15 35

   * - Register
     - Bits
     - Field
     - Reset
     - Function
   * - SCRUB_INTERVAL
     - 23:0
     - INTERVAL
     - 4096
     - cycles from one timed scrub to the next. A scrub waits while the main pipe has other work, and 0 and 1 both mean every cycle
   * - PF_CTRL
     - 4:0
     - STREAMS
     - build's stream count
     - streams in use. Values above the build's stream count act as the stream count
   * - PF_CTRL
     - 11:8
     - DEGREE
     - 2
     - lines requested per trigger
   * - PF_CTRL
     - 23:16
     - DISTANCE
     - 4
     - strides ahead of the triggering miss for the first request (lines for a unit stride)
   * - LR_WINDOW
     - 7:0
     - WINDOW
     - 16
     - cycles after an LR during which a snoop to the reserved line is held. 0 holds no snoop

Configuration
-------------

CONFIG0 and CONFIG1 describe the build, so one driver can serve every configuration.

.. list-table:: CONFIG0 (0x040) and CONFIG1 (0x044)
   :header-rows: 1
   :widths: 20 10 20 50

   * - Register
     - Bits
     - Field
     - Value
   * - CONFIG0
     - 4:0
     - WAYS
     - ways per set
   * - CONFIG0
     - 11:8
     - SETS_LOG2
     - log2 of the number of sets
   * - CONFIG0
     - 15:12
     - LINE_LOG2
     - log2 of the line size in bytes
   * - CONFIG0
     - 21:16
     - MSHRS
     - number of MSHRs
   * - CONFIG0
     - 24
     - VARIANT
     - 0 for the L1, 1 for the L2
   * - CONFIG1
     - 3:0
     - ACE_LOG2
     - log2 of the ACE data width in bits
   * - CONFIG1
     - 7:4
     - CORE_LOG2
     - log2 of the core (L1) or inner (L2) data width in bits
   * - CONFIG1
     - 13:8
     - PA_BITS
     - physical address width
