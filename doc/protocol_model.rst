Protocol models
===============

The coherence protocol and the main pipe are model-checked with rumur before
their RTL is written. There are two models in ``dv/murphi``:

* ``dz_msg.m`` is a message model. Three caches run the full five-state
  protocol with their transient states against an abstract snoop
  interconnect and a memory, for one line and two data values.
* ``dz_pipe.m`` is a cycle model of one L1 cache. It has the main pipe
  (stages 0 to 3), the load pipe with its own tag copy, the MSHR file, the
  replay queue, the store-merge buffer, the eviction buffer, the snoop queue
  and the LR reservation, against an abstract environment that returns R
  beats, B responses and snoops.
* ``dz_l2.m`` is a message model of the L2 and its inner port. One L2 with
  two L1s and its directory serves the L1s' acquires and releases, probes
  them, evicts the line and answers snoops from a master outside the model.

``make model`` (which calls ``make -C dv/murphi``) runs each model in two
configurations, builds it with ``rumur --threads 2``, compiles the
generated C with ``-O2 -mcx16`` and runs it with a 300 s limit. It then
builds one copy per fix switch with that switch set to false and requires
rumur to report the named counterexample. A model that fails, times out or
leaves a ``cover`` unhit fails the target, and so does a variant that
passes. Outputs and traces are in ``build/murphi``.

==============  ==========================================================
Configuration   Contents
==============  ==========================================================
dz_msg          ``dz_msg.m`` as written, three caches
dz_msg_extra    two caches, with double-bit errors, the outside ReadClean
                master and one reset in mid-traffic (``ENABLE_EXTRA``)
dz_pipe         ``dz_pipe.m`` as written, two lines in one set of one way,
                three core requests, one snoop, LR and SC
dz_pipe_wake    three lines in one set of two ways, four core requests,
                no snoop and no LR (the free-MSHR wake-up cases)
dz_l2           ``dz_l2.m`` as written, one L2, two L1s, one outside master
==============  ==========================================================

A few ``cover`` statements belong to one configuration only. They are
written as ``feature off | condition`` and are trivially hit in the other
configuration.

Message model
-------------

Each cache holds the line in one of the states I, SC, SD, UC, UD, or PD
(a dirty line with an uncorrectable error). Its transient state is kept in
a one-line MSHR (ReadShared, ReadUnique, CleanUnique, MakeUnique,
CleanShared, CleanInvalid, with the upgrade, lost and held-Shared flags and
the RACK owed), a one-entry store-merge buffer, a one-entry eviction buffer
(WriteBack, WriteClean, Evict, before or after AWVALID), a snoop slot (queued,
in the pipe with its stage 1 decision, or held) and the LR reservation.

The core of each cache can load, store (partial or whole line), LR on a
Unique line, SC, replace the line (WriteBack, Evict, or a silent drop of a
clean line), clean it (Zicbom clean) and flush it. A double-bit error can hit a dirty line once
per run.

The interconnect serves one read or CMO transaction on the line at a time.
It sends the snoop that the AMBA ACE specification assigns to the request to
every other cache at once, collects CRRESP and CD, answers with R and its
RRESP (IsShared, PassDirty, error) and waits for RACK before it takes the
next request. Writes are served on their own, without snoops. In the
second configuration a master outside the model issues ReadClean.

=================  ==============  =================================
Request            Snoop           Requester ends in
=================  ==============  =================================
ReadShared         ReadShared      UC, UD, SC or SD from RRESP
ReadUnique         ReadUnique      UC or UD
CleanUnique        CleanInvalid    UC or UD from SC or SD
MakeUnique         MakeInvalid     UD, written in the same step
CleanShared        CleanShared     unchanged
CleanInvalid       CleanInvalid    unchanged (I)
ReadClean (other)  ReadClean       not cached
=================  ==============  =================================

The snoop responses are those in the snoop table below. Every message is
checked against the state that receives it, and one that the state does not
expect (R with no MSHR, B with no write, a CleanUnique response in a Unique
state, a snoop while one is pending) stops the run with an error.

The model checks:

* at most one Unique holder, and none beside a Shared holder (an eviction
  entry counts as a holder until its B)
* at most one owner of dirty data (a dirty line, a WriteBack entry before
  AWVALID, an accepted write, or PassDirty on its way), so a PassDirty is
  taken exactly once
* every valid copy and every dirty datum in flight holds the value of the
  last performed store, and memory holds it whenever nothing owns the line
  (MakeInvalid may drop dirty data while its MakeUnique is open)
* poisoned data never becomes good: while the latest value is poisoned, a
  PD line, memory marked bad by the interconnect, or an error response in
  flight holds it
* deadlock freedom: from any state the core may stop issuing requests, and
  from then on some rule must stay enabled until every request, write and
  snoop has finished (rumur ``--deadlock-detection stuck``)

Snoop responses
---------------

An ACE snoop can be answered in more than one legal way. The message model
uses the snoop table of the interface specification (Snoops), so the choices
checked here are the ones the RTL makes. "Data" means CRRESP.DataTransfer
with the line on CD, "pass" means PassDirty as well.

===============  =================================================================
Snoop            Response and next state
===============  =================================================================
ReadShared       UD to SD and UC to SC, SD and SC stay. Every valid state
                 sends data, none passes. IsShared is set.
ReadClean        As ReadShared. A dirty line stays dirty here.
ReadUnique       Every state goes to I and sends data. Dirty states pass.
CleanInvalid     Every state goes to I. Dirty states pass.
MakeInvalid      Every state goes to I without data. Dirty data is dropped.
CleanShared      UD to UC and SD to SC, both pass. Clean states stay.
any, on PD       ReadShared and ReadUnique take the line with pass and Error,
                 MakeInvalid drops it. ReadClean and CleanShared send the data
                 with Error and leave it PD, CleanInvalid answers Error without
                 data and leaves it PD.
===============  =================================================================

Only a read that takes data from a PD line is answered with an R error. A
CleanShared or CleanInvalid that met a PD line is answered OKAY, because the
poisoned owner keeps the line and reports the error itself.

An eviction entry before AWVALID answers as the line it holds would, and an
entry left clean becomes an Evict, while an entry left invalid is cancelled.
A pending ReadShared, ReadUnique or MakeUnique from I sees the line as not
held. A pending CleanUnique, or a MakeUnique issued from a Shared line,
answers from the Shared copy and marks the line lost if the snoop
invalidates it.

Pipeline model
--------------

The model steps one clock per rule firing. The firing chooses the inputs of
the cycle: a core load, store, LR or SC, an R beat, and an AC snoop. B
arrives two cycles after the AW handshake. Within a cycle, stage 3 writes
first and stage 1 reads after it (the stage 3 to stage 1 bypass). The load
pipe reads the tag array and MSHR file as they stood at the start of the
cycle, which is what it sees in its own tag copy.

Stage 0 takes fill installs, snoops, replays, store drains and atomics in
that priority, and holds back an operation whose set is in stage 1 or 2.
Stage 1 looks up the MSHR file, stage 3 writes tags, allocates MSHRs and
eviction entries, registers waiters and frees MSHRs. A load that misses in
the load pipe goes to the replay queue, either on the MSHR it matched or to
the main pipe for allocation. Replayed loads use the load pipe ahead of new
ones.

The model checks:

* every MSHR is freed within 4 cycles of its last R beat
* every snoop is answered within 18 cycles of AC (a bound for this model's
  6-cycle LR window and 2-cycle B latency)
* no two MSHRs for one line, a pending line has no valid tag unless it is
  being upgraded, a line in the eviction buffer is not in the array, and a
  set never holds more lines than ways
* deadlock freedom: from any cycle the core may stop issuing requests, and
  rumur (``--deadlock-detection stuttering``) reports any state in which
  the clock then changes nothing while a request is still open

L2 model
--------

Each L1 holds the line I, S, E or M (M is dirty against the L2) and has an
acquire in flight (GetShared, GetUnique or Upgrade), a grant in flight, a
grant acknowledge owed, a probe in flight and an ordered release channel of
two entries (PutClean, PutDirty, probe answer with or without data). The L2
holds the line in one of the five ACE states with a presence bit and a
Unique bit per L1, one MSHR that serves one acquire at a time, one eviction
entry that keeps the directory bits of its victim, one snoop with its early
probes, and one probe slot per L1 that the MSHR, the snoop or the entry can
own. The master outside the model holds the line I, S or U, clean or dirty,
issues ReadShared, ReadUnique, CleanInvalid and MakeInvalid, stores and
evicts. The L2's own ReadShared, ReadUnique or CleanUnique, with the snoop
of the outside master, is one step.

The model checks:

* at most one Unique holder among the L1s and the outside master, and none
  beside another holder
* inclusion: every L1 copy has its presence bit in the L2 line or in the
  eviction entry, and an L1 copy in E or M has its Unique bit
* at most one owner of dirty data on ACE, and dirty data from an L1 is
  never dropped
* every valid copy holds the latest value, and memory holds it whenever
  nothing owns it dirty
* deadlock freedom, as in the message model

Results
-------

Measured with ``make -C dv/murphi -j2`` (the ``model`` target) on a shared
8-core machine that was running other jobs at a load of about 20. Each run
used two threads. The state counts are exact and repeat from run to run.
The wall times are from two runs of the whole target. No run had two idle
cores to itself, and the slowest configuration took 184 s.

==============  ===========  ============  ==============  ======
Configuration   States       Rules fired   Wall time       Result
==============  ===========  ============  ==============  ======
dz_msg          1,968,102    6,591,726     145 s to 168 s  pass
dz_msg_extra    769,632      2,518,143     33 s to 46 s    pass
dz_pipe         746,507      4,856,285     84 s to 184 s   pass
dz_pipe_wake    396,732      5,044,131     77 s to 170 s   pass
dz_l2           597,260      2,025,266     23 s to 41 s    pass
==============  ===========  ============  ==============  ======

The two message configurations were run again on their own, twice each,
after the model took the specification's snoop table and the reset rule,
with the machine at a load of about 30. The five message variants still
found their counterexamples. The pipeline rows are from the earlier runs,
because ``dz_pipe.m`` did not change. ``dz_l2`` and its six variants were
run on their own, with every cover hit.

Every ``cover`` was hit in every configuration. Each of the eleven variants
found its counterexample, within 260,000 states and 2 minutes (the state
count at which a multi-threaded search stops varies between runs). The
whole target took 7 min and 12 min 46 s of wall time in the two runs.

Fix switches
------------

Each switch below removes one fix. The Makefile runs each such copy and
expects the counterexample named here.

========================  ==============  ======================================
Switch                    Configuration   Finding and expected error
========================  ==============  ======================================
FIX_INSTALL_FREES_MSHR    dz_pipe         R1, deadlock
FIX_INSTALL_NO_INTERLOCK  dz_pipe         retire bound, MSHR not retired in 4
FIX_LR_WINDOW             dz_pipe         second review case 1, snoop bound
FIX_LOAD_REGISTER         dz_pipe         load pipe on a freed MSHR, deadlock
FIX_WAKE_PASS             dz_pipe_wake    second review case 4, deadlock
FIX_LATE_FREE_WAKE        dz_pipe_wake    free-MSHR wake-up lost, deadlock
FIX_MAKEUNIQUE_INSTALL    dz_msg_extra    R2, valid copy not the latest value
FIX_AWVALID_COMMIT        dz_msg_extra    R3, WriteClean committed under a snoop
FIX_WRITECLEAN_DIRTY      dz_msg_extra    R4, two owners of dirty data
FIX_MAKEUNIQUE_SHARED     dz_msg_extra    R6, Unique beside Shared
FIX_POISON_KEEP           dz_msg_extra    second review case 3, poison lost
FIX_VICTIM_DIR            dz_l2           R5, AW before the probe, L1 copy untracked
FIX_VICTIM_SNOOP          dz_l2           R5, snoop answered from the victim early
FIX_PUT_FIRST             dz_l2           second review case 5, Put after its answer
FIX_REPROBE               dz_l2           second review case 2, grant after early probe
FIX_RELEASE_FIRST         dz_l2           acquire served before its own Put
FIX_GRANT_AFTER_ANSWER    dz_l2           grant made under an unanswered probe
========================  ==============  ======================================

The message variants run on the two-cache configuration because every one
of these findings needs only two caches, and the counterexamples are found
in seconds there.

What the models leave out
-------------------------

* The message model has one line, so there are no victims from other lines
  and no set conflicts. Replacement is a nondeterministic event.
* LR on a line that is not Unique is not in the message model (it would
  issue ReadUnique or CleanUnique exactly as a store does). The pipeline
  model has it.
* With three caches the message model has no double-bit errors and no
  outside ReadClean master. Both are checked in the two-cache configuration,
  because they multiply the state space by about four.
* The lost-line refetch of a CleanUnique is in the model and its cover is
  hit, but it has no fix switch. An invalid line has no data in the model,
  so a CleanUnique that installed a lost line without the refetch would
  read up-to-date memory and nothing would fail.
* The message model serializes transactions on the line in the
  interconnect, so the cache never sees a snoop between R and RACK. The
  cache rule for that case (hold the snoop until RACK) is in the model but
  is not reached.
* AWVALID and the AW and W handshakes are one step in the message model.
* The pipeline model has one set, one MSHR, a three-entry replay queue,
  one store-merge entry, one eviction entry and a one-entry snoop queue.
  Its main configuration has two lines in one way, three loads, stores or
  LR misses and one snoop per run. The wake-up configuration has three
  lines in two ways, four requests and no snoop or LR. LR hits and SC are
  not limited. A line is one R beat, and no operation of another set
  passes the interlock.
* The pipeline model has no data values and no PLRU, bank write queues,
  ECC, scrubber, prefetcher, maintenance engine or uncached path. A
  store-merge entry that waits for a free MSHR polls instead of queueing.
* Reset is in the two-cache message configuration only: once per run, with
  a request, write or store in flight, every cache and the interconnect
  reset together (one ARESETn) and memory keeps its contents. It doubles
  the state space, so the three-cache configuration leaves it out. The
  pipeline model has no reset, because a reset of the cache returns every
  table to its start state at once, and it has no init sweep.
* The L2 model has one line, so R7 (Puts stuck behind Gets of other lines)
  cannot occur in it. It has the fix in its structure only: releases travel
  on their own channel, which the L2 always drains. The L2's own reads are
  one step, so a CleanUnique never loses its copy. It has no errors, no
  poison, no reset and no CBOs or uncached accesses from the L1s.
* The snoop bound (18 cycles) and the retire bound (4 cycles) are checked at
  the model's sizes (6-cycle LR window, B two cycles after AW). They are
  not the 8 and 32 cycle snoop targets of the requirements.

Decisions
---------

The plan left the following open. The models follow these rules, and the
RTL must follow them too.

Message level:

* A store waits in the store-merge buffer until its line is Unique. If the
  line is lost to a snoop or a replacement between the fill and the drain,
  the entry requests the line again (ReadUnique, CleanUnique or MakeUnique
  by the state it finds).
* A waiting store whose fill installs the line poisoned (PassDirty with an
  R error) is dropped with a bus error when it is partial, and clears the
  poison when it covers the whole line.
* A ReadShared or ReadUnique answered with PassDirty and an R error is
  installed poisoned. An R error without PassDirty installs nothing.
* Zicbom clean of a UD or SD line issues WriteClean, of an SC line or a
  missing line issues CleanShared, and of a UC line does nothing. Flush
  moves a valid line to the eviction buffer (WriteBack or Evict) and then
  issues CleanInvalid. Zicbom invalidate is performed as a flush, so the
  cache never issues MakeInvalid for it.
* Clean and flush of a poisoned line return an error and leave the line
  resident.
* Interface requirement: the interconnect writes PassDirty data that it
  does not hand to the requester (ReadClean, CleanShared, CleanInvalid and
  CleanUnique snoops) to memory ahead of any later write of that line from
  the snooped master.
* A poisoned line passes its dirtiness only to a ReadShared or ReadUnique
  requester, which installs it poisoned. CleanShared, CleanInvalid and
  ReadClean snoops leave it poisoned in place, so poisoned data never
  reaches memory through a snoop.

Inner port:

* A victim keeps the directory bits of its line. Its L1s are probed, and
  its AW waits for their answers, whose dirty data it takes.
* A snoop that hits a victim before its AW waits for the victim's probe
  answers and answers with the merged data.
* An L1 sends a pending Put ahead of its probe answer, and an answer
  without data is final.
* A snoop probes again every L1 granted the line since its early probe,
  once that grant is acknowledged.
* An L1's acquire is served only after every release of that L1 that came
  before it. Otherwise a PutClean taken after the grant of the L1's new
  request clears the presence bit of a line the L1 holds.
* The L2 grants a line to an L1 only when no probe of that L1 is waiting
  for its answer. Otherwise an answer without data, sent for the copy the
  L1 had evicted, arrives after the new grant and clears its presence bit.

Pipeline:

* A fill install is exempt from the same-set interlock. It writes only its
  reserved way and its MSHR, and takes its decisions (upgrade, lost line)
  from the MSHR flags in stage 3, so a store that merged ahead of it in
  stage 3 is seen. Later operations on the set stay behind it.
* Stage 1 decides whether a request merges into an MSHR. Stage 3 picks the
  free MSHR for an allocation from the free list of that cycle.
* A load that misses in the load pipe and matched an MSHR in stage 1 checks
  in stage 2 that the MSHR still holds its line. If the MSHR was freed in
  between, the load replays at once instead of waiting on it.
* A fill install wakes one request waiting for a free MSHR when it enters
  stage 0. If none waited then, it wakes one in stage 3 when it frees the
  MSHR.
* A request woken for a free MSHR that hits, merges or waits for the
  eviction buffer passes the wake-up to the next request waiting for a free
  MSHR.
* A running LR window is never restarted, and no window is opened while a
  snoop to that line waits. A held snoop therefore waits for one window at
  most.
* An eviction entry raises AWVALID only when no snoop to its line is in
  main-pipe stages 0 to 2.
* Interface assumption: the interconnect returns no read data for a line
  while a snoop that it sent to this cache for the same line is
  unanswered. The snoop is then always ordered before the fill it meets,
  and a snoop never waits for R data.

Counterexamples
---------------

Five counterexamples came up while the models were written, before any
fix switch was turned off. Each led to one of the decisions above.

* Snoop data written back late. Cache A holds X UD. Cache B issues
  CleanShared, A passes its data (PassDirty) and keeps X UC. A then stores,
  evicts X and its WriteBack reaches memory before the interconnect writes
  the older CleanShared data, so memory ends with the old value and no
  cache holds X. This is the interface requirement on write-back order.
* Store stranded after its fill. A store to X misses and allocates
  ReadUnique. The fill installs X UC, and before the store drains, X is
  replaced (or taken by a snoop). The store-merge entry then waited for
  ever. The entry now requests the line again.
* Poisoned fill under a waiting store. A partial store waits on a
  ReadUnique whose data comes from a poisoned line (PassDirty with an
  error). The line is installed poisoned and the store could neither drain
  nor leave. It is now dropped with a bus error.
* Put overtaken by a new acquire (L2 model). L1-A evicts X with PutClean
  and asks for X again with GetShared. The L2 grants X before it takes the
  PutClean from its release buffer, and the PutClean then clears A's
  presence bit while A holds X. A later eviction of X by the L2 does not
  probe A. Releases of an L1 now go before its later acquires.
* Late probe answer after a new grant (L2 model). A snoop's early probe
  reaches L1-A just after A evicted X. A answers without data and asks for
  X again, the L2 grants X to A, and then takes the answer, which clears
  A's presence bit. The L2 now grants only with no probe of that L1 open.
  The L2 top-level test ``l2tb_grant_after_answer_b1`` drives this
  sequence at the ports, with A holding its answer back for 40 cycles.

With a fix switch turned off, rumur finds these counterexamples (the
traces are in ``build/murphi/<config>.<switch>.log``):

* R1, ``FIX_INSTALL_FREES_MSHR``. A load miss allocates ReadShared for X and
  a store to X merges into it. The fill returns X UC and the install wakes
  the store, but frees the MSHR two cycles after its stage 3. The store
  re-enters the pipe, finds the MSHR still valid in stage 1 and registers
  on it in stage 3, after it was freed. The store never drains (deadlock).
* Retire bound, ``FIX_INSTALL_NO_INTERLOCK``. A store to the same set
  enters stage 0 in the cycle before the last R beat. The install then
  waits two cycles behind the interlock, and its MSHR is still held 4
  cycles after the beat.
* R2, ``FIX_MAKEUNIQUE_INSTALL``. The MakeUnique install writes the tag
  before the store data, and the line is valid with data that no store
  wrote.
* R3, ``FIX_AWVALID_COMMIT``. A snoop looks up X and finds a WriteClean
  entry before AWVALID. The entry raises AWVALID and its AW is accepted
  while the snoop is in the pipe, and the snoop then cancels an entry that
  is already on the bus.
* R4, ``FIX_WRITECLEAN_DIRTY``. Zicbom clean marks X clean and makes a
  WriteClean entry. A store writes X again, and the entry and the line
  both own dirty data.
* R6, ``FIX_MAKEUNIQUE_SHARED``. A holds X SC and issues MakeUnique. A
  ReadUnique snoop from B is answered as a miss, so B gets X Unique while
  A still holds it Shared.
* Second review, case 3, ``FIX_POISON_KEEP``. Flush of a poisoned dirty
  line writes it back, and memory then holds it as good data. (A snoop
  answered with PassDirty and an error whose requester installs nothing
  fails the same check.)
* Second review, case 1, ``FIX_LR_WINDOW``. An LR hits X and opens the
  window, a snoop to X arrives and is held, and the core repeats the LR
  every 5 cycles. Each LR restarts the window and the snoop exceeds its
  bound.
* Second review, case 4, ``FIX_WAKE_PASS``. With the one MSHR fetching A
  for a store, loads C0 and C1 and a load B wait for a free MSHR. A's install wakes C0, which
  allocates C. C's install wakes C1, which hits. B is never woken although
  the MSHR is free (deadlock).
* Late free-MSHR wake-up, ``FIX_LATE_FREE_WAKE``. With one MSHR fetching
  line 0, a load to line 1 enters the main pipe just before the install
  enters stage 0, so the install finds no request to wake. The load reaches
  stage 3 a cycle before the install frees the MSHR, finds none free and
  waits for one that no install will announce (deadlock).
* Load pipe registration, ``FIX_LOAD_REGISTER``. A load to X is in
  load-pipe stage 1 in the cycle when the install of X is in main-pipe
  stage 3. It reads its tag copy and the MSHR file as they stood at the
  start of that cycle (X invalid, MSHR valid), and in stage 2 registers on
  the MSHR that has just been freed. It is never woken (deadlock).
