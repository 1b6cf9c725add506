Protocol and tag-pipe models
============================

Three Murphi models check the slice before its RTL is relied on. The message model
(``dv/murphi/ehn_protocol.m``) runs the coherence protocol between three caching requesters and
the home. The pipe model (``dv/murphi/ehn_pipe.m``) runs the tag pipe cycle by cycle against a
tiny snoop filter. The DVM model (``dv/murphi/ehn_dvm.m``) runs DVM broadcast through the slots
(see `DVM model`_). All are checked by rumur. ``make model`` builds and runs them from
``dv/murphi/test.mk``, outside CI. The message model runs four times, each time with a different set
of flows switched on by the constants ``DCT_ON``, ``DMT_ON``, ``EXCL_ON``, ``STASH_WRITE_ON`` and
``STASH_ONCE_ON`` at its top.

Running the models
------------------

You need the ``rumur`` package (``apt-get install rumur``). The target generates each checker
with one thread, compiles it with ``-O2 -mcx16`` and runs it under a limit of 300 seconds. It
fails when rumur reports any error (a violated invariant or assertion, an unexpected message, a
deadlock, or a cover that is never reached) or when a checker is still running at the limit.
Logs and traces are written to ``build/murphi/``. Run one check with
``make model-ehn_protocol-RUN`` (RUN from the table below) or ``make model-ehn_pipe``.

=============== ========================================================================
Run             Flows added to the common set
=============== ========================================================================
flows           DCT forwarding, DMT with ReadReceipt
exclusive       exclusive loads and stores, and the monitor
stash-write     WriteUniqueFullStash and WriteUniquePtlStash
stash-once      StashOnceShared and StashOnceUnique
=============== ========================================================================

The common set is ReadShared, ReadUnique, CleanUnique, MakeUnique, Evict, WriteBackFull,
WriteCleanFull, ReadOnce and WriteUniqueFull, with RetryAck, P-credits and snoop-filter victims.
The flows run takes all of it. The other runs leave part of it out, by the constants
``ONCE_CLEAN_ON``, ``MAKE_UNIQUE_ON``, ``WRITE_UNIQUE_ON`` and ``SHARED_VICTIM_ON``:

=============== ========================================================================
Run             Left out of the common set
=============== ========================================================================
exclusive       ReadOnce, WriteCleanFull and MakeUnique, and a second holder of line 1
stash-write     ReadOnce, WriteCleanFull and WriteUniqueFull, and a second holder of line 1
stash-once      ReadOnce, WriteCleanFull and WriteUniqueFull, and a second holder of line 1
=============== ========================================================================

An earlier version of the model, with only ReadOnce and WriteCleanFull left out, reached
1,899,722, 2,016,634 and 1,537,281 states in the exclusive, stash-write and stash-once runs, in
361, 428 and 308 seconds of processor time, past the limit. Most of the cut comes from line 1. A ReadShared of line 1 is then issued only while
no cache holds it, so line 1 is held by one cache at most (UC, or UD after a silent write). It
still forces victims of line 0 and is itself a victim, clean or dirty. MakeUnique is left out of
the exclusive run because the monitor sees it as a CleanUnique that is not exclusive, while
WriteUniqueFull stays as the store that empties the slots without a grant. The stash runs leave
out WriteUniqueFull, whose flow WriteUniqueFullStash follows up to the stash snoop. Every cover of
each run is still reached.

The runs below were made with one ``make model``, on the specification with partial dirty lines, before
this release's rules for watchdog containment and partial back-invalidation data, which the models leave out,
on a shared machine of 8 cores that was also running the CI checks and a layout. Their times are wall-clock times,
which is what the limit measures. Partial dirty lines are not modelled (see below), so the specification's
UDP rules were not checked by the models.
The constants at the top of each model set its size.

.. list-table:: Results of the model checks (one core)
   :header-rows: 1

   * - Model
     - Size
     - States
     - Time
     - Result
   * - ehn_protocol, flows
     - 3 RN-F, 2 lines, SF of 1 way, 1 victim entry, 1 tracker entry, one request outstanding
     - 762,826
     - 174 s
     - no error, every cover reached
   * - ehn_protocol, exclusive
     - the same, with the common set cut as above
     - 498,533
     - 109 s
     - no error, every cover reached
   * - ehn_protocol, stash-write
     - the same, with the common set cut as above
     - 300,992
     - 67 s
     - no error, every cover reached
   * - ehn_protocol, stash-once
     - the same, with the common set cut as above
     - 203,526
     - 45 s
     - no error, every cover reached
   * - ehn_pipe
     - S1 to S6, 2 sets of 2 ways, 1 bank, 3 tracker entries, 1 victim entry, 2 buffer lines
     - 3,355,742
     - 216 s
     - no error, every cover reached

Message model
-------------

The home holds a snoop filter with exact presence and an owner mark, memory, a tracker with
RetryAck and P-credit grants, and a victim buffer. A new request to a line with a live entry or a
live victim entry sleeps until that entry retires, and an entry retires only after the last
message of its flow (CompAck included), so a snoop never leaves before the previous CompAck of
its line. The request pass, the result pass and the stash result pass are atomic steps.

Requesters issue ReadShared, ReadUnique, CleanUnique, MakeUnique, Evict, WriteBackFull,
WriteCleanFull, ReadOnce and WriteUniqueFull, and in the runs that switch them on the exclusive
forms of ReadShared and CleanUnique and the four stash requests (WriteUniqueFullStash,
WriteUniquePtlStash, StashOnceShared and StashOnceUnique). Caches hold
I, SC, SD, UC and UD. UCE and UDP are folded, so a cache never holds part of a line, and
SnpRespDataPtl and the completion of partial snoop data are left out. A CleanUnique whose copy was lost meanwhile leaves
the line in UCE, which the cache writes whole (UD), and a MakeUnique requester always writes the
whole line. Dropping a UCE line instead would match a silent drop of a clean line. A UC line may
become UD or I without a request. A stash target may accept or refuse, within the rules below.

DMT is a choice at every request pass that would read memory with no snoop outstanding, like the
DCT enable. The memory node then sends CompData straight to the requester, with the tracker entry
as DBID, and ReadReceipt to the home. The requester's CompAck names the entry, and the entry
retires after both. Memory sends the data that it holds when it serves the read.

The exclusive monitor has one slot per requester. An exclusive ReadShared sets the slot at its
request pass. An exclusive CleanUnique passes when its slot holds the line and fails otherwise
(no snoop, Comp SC, and the slot is set). A ghost bit per slot records that no other requester
has written the line since the exclusive load, or since the failed store, that set the slot. An
exclusive store that passes without that bit is an error. WriteUniquePtlStash merges its partial
data into the owner's dirty data when the owner returns it (SnpCleanInvalid with RetToSrc), and
otherwise into memory. StashOnceUnique invalidates every holder but the target (SnpUnique, with
RetToSrc for the owner, dirty data written to memory) before the target gets SnpStashUnique.
StashOnceShared keeps dirty data that the owner passes on SnpShared for the target. A stash
requester always holds I, and a refused stash leaves its data where an SLC group whose policy is
none would (dirty data in memory, clean data dropped).

Each message class has one place per node, or per node and line, which is all that the protocol
ever needs in flight. The places are delivered in any order, so no channel is ordered. Posting
into a busy place is an error, which checks that bound. Every message that its receiver does not
expect in its current state ends the run with an error.

Data are tracked by freshness. A write marks every other copy of the line stale (caches, memory,
messages and tracker data), and write data on its way to the home is the newer value. This is
stronger than a small set of data values because it cannot alias.

Invariants:

- single writer or multiple readers, and at most one SD copy
- every valid cache copy is fresh, and every CompData is fresh when it leaves the home or a
  forwarding owner (a ReadOnce served from a snoop answer is checked at that answer)
- memory is fresh unless a dirty copy exists (in a cache, a message or a tracker entry) or a
  full-line write owns the line
- every valid copy is listed by the snoop filter or by a live victim entry (exactness)
- outside a live entry of the line, every UC, UD or SD copy is the snoop filter owner
- memory is never written with stale data by a copy-back or a back-invalidation

Deadlock freedom is checked by rumur's deadlock check. A liveness property (a quiescent state is
reachable from every state) was part of the model at first, but rumur's proof of it did not
finish within the limit even for the configuration below, so the model leaves it out. Progress
rests on the argument of the architecture. Inbound responses and data are always consumed, every
entry waits only for messages that its own earlier messages caused, and a granted P-credit
reserves an entry.

Covers show that the run reaches a retried request, a PCrdGrant that arrives before its RetryAck,
a back-invalidation of a dirty holder, a copy-back crossed by a snoop that took the line, a snoop
crossing its holder's CleanUnique, DCT forwarding, a stash data pull, a refused StashOnceShared
while a third cache holds the line dirty, a StashOnceShared target that pulls the owner's dirty
data, a StashOnceUnique data pull, a WriteUniquePtlStash merged into dirty snoop data, the
CompAck of a direct read arriving before its ReadReceipt, and an exclusive store that passes and
one that fails. A cover of a flow that a run switches off is met at once in that run.

What the message model leaves out
---------------------------------

The configuration that ``make model`` runs is cut down to finish within the limit. With two
requests outstanding at once the state space passed 15 million states without finishing, so the
run lets one requester have a request outstanding at a time. With every flow switched on at once
the run did not finish within the limit either, so each run leaves out the flows of the other
three (see the first table above), and the runs other than flows also leave out part of the
common set (see the second table). The constants ``ACTIVE_LIMIT`` and
``TRACKER_COUNT`` at the top of the model set these sizes if you want a longer run. Tracker entries
still outlive their requester (CompAck, copy-back data and snoop answers are still to come), so
RetryAck, P-credit grants and requests that sleep behind a victim entry do occur. The run also
leaves out:

- two transactions at the home at once (the tracker has one entry), so chains of sleeping
  entries are not formed
- requests other than ReadShared on the second line, whose role is to force snoop filter
  victims (clean, and dirty after a silent UC to UD write)
- stash requests to the second line
- ReadUnique and MakeUnique from SC (an SC holder upgrades with CleanUnique)
- silent drops of SC lines (UC lines are still dropped silently, so the filter does
  over-approximate)
- a clean UC owner that gives up its copy on SnpClean, SnpShared or SnpSharedFwd (it keeps SC,
  while a dirty owner keeps SD or, where the snoop allows it, passes its data and invalidates)
- the liveness property (see above)
- exclusive requests other than ReadShared and CleanUnique (ReadClean, ReadNotSharedDirty,
  ReadNoSnp, WriteNoSnpFull and WriteNoSnpPtl), exclusives to the second line, and a second
  logical processor per requester
- DMT for a memory read that follows a snoop which returned no data (DMT is chosen only at the
  request pass)
- the SLC fallback of a refused stash, which the model treats as a group whose policy is none
- stash targets that are not valid, stash requests from I/O requesters or from a requester that
  holds the line, and the requester's CompAck of WriteUniqueFullStash and WriteUniquePtlStash
  (the target's CompAck is in the model)
- monitor slots and stash grants in one run, because no run switches on both the exclusive and
  the stash flows
- errors, watchdog expiry, the absorb clear and the containment pass, which the model has no lost
  or late messages to reach
- a fourth cache. A StashOnceShared in the model sends SnpShared to the owner even when the
  line is owned-shared. The specification sends the snoop that ReadShared would send (SnpClean
  for an owned-shared line), so an SD owner never passes its dirty data while a sharer keeps SC.
  With three caches the difference cannot be reached, because the requester and the target must
  both hold I.
- the SLC, error paths, degraded sets, QoS classes and their floors, atomics, DWT, ReadClean,
  ReadNotSharedDirty, CleanShared, CleanInvalid, MakeInvalid, partial writes other than
  WriteUniquePtlStash, WriteEvictFull and RN-I requesters.

Memory is an array that a write updates at once. This stands for the memory interface's per-line
order, in which a later read of a line waits for every earlier write of it. The DCT enable is a
choice at each request pass, which covers both register settings.

Pipe model
----------

Each step of the model is one clock edge. S1 arbitrates by the fixed order (initialization,
result, victim, maintenance, replay, request), compares the line with the victim buffer, and
holds its pass while an older pass of the same set is in S2 to S6 or while S6 writes the same
bank. S2 takes the way-lock mask of its set. S4 decides from the state at the start of the cycle:
a hit, a free way, or a victim chosen among the ways that were unlocked at S2, and it claims every
resource at once or replays the pass. S6 writes a row only when the pass changed it, moves the
victim into the victim buffer, and takes the way lock for the entry, which drops it when it
retires. A victim pass frees its victim entry and data-buffer line at S6, and a victim pass does
not compare against its own entry.

All four lines map to set 0, so that three tracker entries can lock both ways and a fourth line
can need a victim while the victim buffer is full. Set 1 takes the initialization pass and the
scrub passes. The four banks collapse to one, so that a row write in one set stalls an S1 pass of
the other set (with one bank per set the same-set hold covers every bank conflict and the stall
would never be seen). Arrays are not reset, so any read before the initialization walk fails the
run. At most one outside event happens each cycle: a request arrives, a snoop gather completes, an
entry retires, a back-invalidation completes, or the scrubber asks for a step.

Checks:

- no lost update: a row is written only from a read made after its last write
- no way allocated twice, and a line sits in at most one way
- no victim is taken from a locked way or from a line whose entry has passed its request pass
- a line is never in the filter and the victim buffer at once
- every way lock covers its entry's line
- data-buffer lines are conserved
- no pass reaches S4 on a line in the victim buffer, and no result pass meets the victim buffer
- every pass leaves and every entry retires (a quiescent state is reachable from every state).

Covers show a replay for each missing resource (data-buffer line, victim entry, unlocked way), a
first claim on a freed data-buffer line, a request waiting for a victim entry, a victim pass
beside a request pass, a same-set hold behind a row write, a bank-port stall of the other set and
a scrub pass beside a request pass.

What the pipe model leaves out
------------------------------

The SLC tag and data arrays, pLRU (the victim is the first unlocked way), SECDED, degraded sets,
the memory queue as a resource, the tracker's chains (a request arrives only for a line without
a live entry), request passes that hit and change the row (the result pass writes the final
state), and a second victim entry. Snoop gathers, retirement and back-invalidations take any
number of cycles.

Decisions
---------

These rules are not in the protocol notes and were needed for the models to pass. The
specification must carry them.

#. A copy-back requester stays listed in the snoop filter until its data has arrived. The result
   pass of the data updates the row, and "still listed" is judged there. The line is locked in
   between, so this gives the same outcome as judging at the request pass.
#. After WriteCleanFull the requester keeps the owner mark unless other holders are listed. Only
   an SD owner becomes a plain sharer.
#. CompData for ReadUnique leaves only after every snoop answer has been gathered. The memory
   read may still be issued in parallel with the snoops. Comp for CleanUnique and MakeUnique
   likewise waits for every answer.
#. A ReadShared snoops an owner that has other listed holders with SnpClean, on which an SD
   owner keeps SD, and an owner that is the only listed holder with SnpShared, on which a UD or
   SD owner may pass its dirty data and invalidate. On SnpSharedFwd only a UD owner may pass
   dirty data. The home reports dirty data passed while other holders are listed as a protocol
   error.
#. ReadUnique uses DCT only when the owner is the only other listed holder. Otherwise the owner
   is snooped with RetToSrc and the home sends the data.
#. DCT forwarding states: SnpSharedFwd leaves a UD owner in SD (forwarding SC) or in I
   (forwarding UD_PD), a UC owner in SC (forwarding SC) or in I (forwarding UC), and an SD owner
   in SD (forwarding SC). SnpUniqueFwd forwards UC or UD_PD and leaves I. SnpOnceFwd forwards
   CompData_I and leaves the owner's state unchanged. The home updates the filter from
   SnpRespFwded and retires after SnpRespFwded and CompAck.
#. A requester keeps a PCrdGrant that arrives before its RetryAck and uses it once the RetryAck
   has arrived. The mesh does not order the two.
#. A stash target that holds the line, or has its own request to the line outstanding, declines
   the data pull.
#. WriteUniqueFullStash: other holders get SnpMakeInvalid, and after the data has arrived the
   target gets SnpUniqueStash. A data pull gets CompData_UD_PD (memory is not written) and makes
   the target the sole owner, and its CompAck retires the entry. A refusal writes the line to
   memory, as the SLC fallback does for a group whose policy is none.
#. StashOnceShared: Comp goes to the requester at the request pass. An owner other than the
   target is first snooped with SnpShared and RetToSrc, and the target then gets
   SnpStashShared. A data pull gets CompData_SC, or CompData_UC when no other holder is listed.
   Dirty data that the owner passed is kept for the target, as a ReadShared keeps it for its
   requester. A pull then gets CompData_UD_PD and makes the target the owner, and a refusal
   writes the data to memory. The slice instead writes such data home (SLC or memory) before the
   offer, and a pull then gets CompData_UC. Both keep the data, and the model's choice is the
   one with more states.
#. A ReadOnce served from an owner that keeps its copy is ordered at the owner's snoop answer.
   The owner may write the line again before the CompData reaches the requester, so the
   scoreboard must accept the value of that answer.
#. WriteCleanFull data is a snapshot. The requester may write the line again before the home
   writes memory, so memory can hold older data while a dirty owner exists.
#. A read request from a node that the filter lists as a holder drops that listing first,
   because the requester reads from I and the listing is stale.
#. The filter's owner mark means "may be dirty". An SD owner whose sharers have all gone keeps
   the mark, since the filter cannot tell SD from UD.
#. In the pipe, S4 decides from the resources and locks at the start of its cycle, so a unit
   freed at S6 is seen one cycle later. The victim-buffer compare is made in S1, and a cancelled
   pass leaves its entry waiting for the victim entry. A freed data-buffer line or victim entry
   is held for the oldest replaying entry that lacks it, and every entry that lacks it is woken.
   An entry that lacks an unlocked way replays when a lock of its set drops. A victim takes a
   data-buffer line of its own.
#. DMT: the memory read of a direct transfer carries the tracker entry as its TxnID, so memory's
   CompData carries the entry as DBID and the requester's CompAck reaches the entry. The entry
   retires after both ReadReceipt and CompAck, which may arrive in either order.
#. A read that grants UC or UD (a ReadShared served from memory with no other holder, an owner's
   dirty data passed with UD_PD, or a forwarded UC or UD_PD) is a grant of unique ownership for
   the exclusive monitor. It empties every other slot that holds the line, because its requester
   may then write the line without a further request.
#. A failed exclusive CleanUnique leaves the filter as it was. An entry that its request pass
   allocated for the line is released again.
#. WriteUniquePtlStash: every listed cache but the requester gets SnpCleanInvalid, the owner with
   RetToSrc. The partial data is merged into the owner's dirty data when it returns some, and
   otherwise into memory's. The merged line then follows WriteUniqueFullStash (SnpUniqueStash,
   CompData_UD_PD on a pull, memory on a refusal).
#. StashOnceUnique: Comp goes to the requester at the request pass. Every holder but the target
   gets SnpUnique, the owner with RetToSrc, and dirty data is written to memory. The target then
   gets SnpStashUnique. A data pull gets CompData_UC, and the target keeps an owner mark that it
   already held.
#. The filter lists a stash target from the request pass, with a victim if the set is full, so a
   data pull never leaves the target unlisted. A refusal lists the target by its answer and
   removes it when it answered I. A stash requester holds I, so the request pass drops a
   listing of it and it is never snooped.

Counterexamples
---------------

Each counterexample below was found by the models and is fixed by the rule named.

.. list-table::
   :header-rows: 1

   * - Case
     - Trace
     - Rule
   * - Copy-back exactness window
     - A takes X by MakeUnique (UD) and sends WriteBackFull. The request pass removes A from the
       filter while CompDBIDResp is in flight and A still holds X in UD.
     - Decision 1
   * - Credit before RetryAck
     - With two tracker entries, a ReadShared is retried behind a ReadOnce and another read. The
       ReadOnce retires at its request pass, and the PCrdGrant that its entry frees overtakes the
       RetryAck.
     - Decision 7
   * - WriteCleanFull drops the owner
     - A takes X by MakeUnique, sends WriteCleanFull and ends UC. The filter marks A a plain
       holder, although UC may turn UD without a request, so a later ReadShared would be served
       from stale memory.
     - Decision 2
   * - Stash pulled over a pending read
     - C's ReadUnique X is on its way when C pulls WriteUniqueFullStash data for X and becomes
       UD. The home then takes C's listing as stale and answers the ReadUnique from stale memory.
     - Decision 8
   * - ReadUnique data before the sharers are gone
     - A and B hold X in SC. C's ReadUnique gets CompData_UC at once and C writes X while B still
       holds SC.
     - Decision 3
   * - SD owner passes dirty
     - A is SD with B in SC. C's ReadShared snoops A, which answers SnpRespData_I_PD (or forwards
       UD_PD with DCT), and C becomes UD while B holds SC.
     - Decision 4
   * - DCT ReadUnique with sharers
     - A is SD with B in SC. C's ReadUnique sends SnpUniqueFwd to A, which forwards UD_PD to C
       before B has answered its SnpUnique.
     - Decision 5
   * - Unique grant by a read leaves a monitor slot set
     - A's exclusive ReadShared X gets UC and sets A's slot. A writes X (UD). B's ReadShared X
       snoops A, which passes its dirty data, and B gets UD_PD and writes X. A reads X again with a
       plain ReadShared (SC) and sends an exclusive CleanUnique X, which passes, although B wrote
       X after A's exclusive load.
     - Decision 17

The first exclusive run also stopped on its own check, because a write by the slot's own
requester cleared its ghost bit. A requester's own write does not break its exclusive sequence,
so the ghost bit now ignores it. The first stash run stopped on a fault of the model: dirty snoop
data held for the WriteUniquePtlStash merge was not counted as a dirty copy of the line.

Two traces showed checks that were too strict rather than faults in the protocol. A ReadOnce
served by SnpOnce returned data that the owner had since written again, and a WriteCleanFull wrote
memory after its requester had written the line again. Decisions 11 and 12 record the order that
the scoreboard must accept.

Cases for the top-level harness
-------------------------------

Each counterexample is a directed test of the top-level harness. The same cases are listed, one a
line, in ``dv/tests/cases/murphi_cases.txt``.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - copyback_listed_until_data
     - A takes X by ReadUnique and writes it, then sends WriteBackFull X. The harness holds A's
       CopyBackWrData 50 cycles after CompDBIDResp while B's ReadShared X waits in the chain.
     - The filter row lists A as owner until the data arrives, the exactness checker never
       fires, memory receives A's data, and B then gets CompData_UC with A's data.
   * - pcrdgrant_before_retryack
     - The tracker is held full and B's request is retried. The mesh model delivers the
       PCrdGrant for B ahead of the RetryAck.
     - B resends with AllowRetry 0 after the RetryAck, the request is accepted and completes,
       and no protocol error is logged.
   * - writeclean_keeps_owner
     - A takes X by ReadUnique and writes it, sends WriteCleanFull X (A ends UC), then writes X
       again without a request. B sends ReadShared X.
     - The slice snoops A for B, B's CompData carries A's second value, and memory is not used
       for B.
   * - readonce_snapshot
     - A holds X in UD with DCT disabled. An I/O requester sends ReadOnce X. A answers SnpOnce
       with data, keeps UD and writes X before the CompData arrives.
     - The requester receives the value of A's answer, the scoreboard orders the ReadOnce at
       that answer, and A keeps the newer value.
   * - stash_declined_with_own_request
     - C sends ReadUnique X and the mesh model holds it. A sends WriteUniqueFullStash X with
       target C.
     - C answers SnpUniqueStash without a data pull, the slice writes A's data to memory, and
       C's ReadUnique, once delivered, returns A's data.
   * - readunique_waits_for_sharers
     - A and B hold X in SC. C sends ReadUnique X, and the harness delays B's SnpResp_I by 100
       cycles.
     - No CompData flit for C leaves before B's SnpResp_I has been received. C then gets
       CompData_UC.
   * - sd_owner_keeps_sd
     - A takes X in UD, B reads X (A keeps SD), then C sends ReadShared X, once with DCT
       disabled and once enabled.
     - A answers SnpRespData_SD, or forwards CompData_SC and keeps SD. C ends SC and the filter
       lists A as owner with B and C. An SnpRespData_I_PD answer from an SD owner is logged as a
       protocol error.
   * - unique_grant_clears_monitor
     - A sends an exclusive ReadShared X (UC, EXOK) and writes X. B sends ReadShared X, and A's
       answer to SnpShared passes its dirty data (I_PD). B writes X. A sends ReadShared X and then
       an exclusive CleanUnique X.
     - The CleanUnique fails: no snoop is sent, A gets Comp SC with RespErr OK and keeps SC, and the
       filter is unchanged. The harness cannot run this case yet, because its requester models
       send no exclusive requests.
   * - dct_readunique_sole_holder
     - DCT is enabled. A holds X alone in UD and C sends ReadUnique X. The test is repeated with A
       in SD and B in SC.
     - In the first case the slice sends SnpUniqueFwd to A and retires after SnpRespFwded and
       CompAck. In the second it sends SnpUnique with RetToSrc to A and SnpUnique to B, no
       forwarding snoop, and CompData_UD_PD only after both answers.

DVM model
---------

The DVM model holds the slots of the specification's DVM operations with their ring, generation
bits and watchdogs, the DVM credits, two caching requesters and one RN-D. The caching requesters
send DVMOps (a TLBI, which stands for every broadcast type, or a Sync). Requester 0 may have two
outstanding and requester 1 one. Every node is a participant, so each operation has two targets.
The RN-D also sends a coherent write that needs the single tracker entry, and it holds its answer
to a Sync while that write is outstanding. Run it with ``make model-ehn_dvm-retry`` or
``make model-ehn_dvm-order``, which set ``SLOT_COUNT`` and ``OP_LIMIT`` in a copy.

The messages are DVMOp, RetryAck and PCrdGrant of the DVM credit type, DBIDResp, the data beat,
SnpDVMOp part 1 and part 2, SnpResp and Comp, and for the write its request, RetryAck, PCrdGrant,
CompDBIDResp and data. REQ, RSP and DAT places are delivered in any order. SnpDVMOp flits to one
target are delivered in the order the slice sent them. Every message that its receiver does not
expect ends the run with an error, and so does an answer or beat that the slot counts for another
operation than the one that sent it (a ghost index of acceptance order travels with each message).

A watchdog expiry is a nondeterministic event, enabled only while the slot waits for a late
message of its own. A target chooses, when part 2 arrives, to answer late, and a requester chooses,
when DBIDResp arrives, to hold its beat. Either is sent only after the slot has expired. A slot that
waited behind an older slot that expired may expire too. The other choices run without expiry, so
a state from which no rule can fire is a deadlock and not hidden by the watchdog.

A round ends when at most ``OP_LIMIT`` DVMOps have been sent and every message, slot, credit and
write is idle. It checks that each broadcast operation was answered by every target, and then the
next round starts with the ring pointers and generation bits as they were.

Checks:

- a Sync's Comp with RespErr OK leaves only when every operation accepted before it has been
  answered by every target (the Sync's requester included) or has expired
- a Sync's Comp with OK leaves only when every DVMOp that its requester sent earlier was accepted
  before it and has been answered by every target or expired
- each target receives part 1 and then part 2 of every operation exactly once, in the order the
  slice accepted the operations, and never receives its own operation
- a requester sends a Sync only after every earlier DVMOp of its own has received DBIDResp (the
  scoreboard's check)
- an answer or data beat is counted only for the operation that sent it
- deadlock freedom, with the write of the RN-D competing for the tracker entry.

.. list-table:: Results of the DVM model (one core, commit 952fa76)
   :header-rows: 1

   * - Target
     - Size
     - States
     - Time
     - Result
   * - model-ehn_dvm-retry
     - 2 RN-F and 1 RN-D, 1 slot, 2 DVMOps a round, 1 tracker entry
     - 718,470
     - 23 s
     - no error, every cover reached
   * - model-ehn_dvm-order
     - the same with 2 slots
     - 2,412,210
     - 80 s
     - no error, every cover reached

The retry run reaches retried DVMOps, a DVM credit that overtakes its RetryAck, expiry before the
beat and after the broadcast, a late answer while its slot is used again, and an RN-D that holds its
Sync answer for its own write. The order run reaches a Sync that waits behind an older slot and a
Comp that overtakes its DBIDResp after an expiry. A cover that a run cannot reach is met at once in
that run.

What the DVM model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With two slots and three DVMOps a round the run passed 10 million states without finishing, and a
second coherent writer (requester 0) took the one-slot run past 2 million states, so each run
carries two DVMOps a round and only the RN-D writes. The constants ``OP_LIMIT``, ``SLOT_COUNT`` and
``RNF_WRITE_ON`` at the top set these sizes. The model also leaves out:

- DVMOps from the RN-D, illegal DVMOps, reserved types and poisoned beats
- the payload (a message names its slot, generation and ghost operation only)
- coherent snoops sharing SNP TX, the drain handshake, mode changes and reset
- the order in which one broadcast reaches the targets (it is posted to every target at once)
- the timing of the watchdog (a slot younger than an expired one may expire at any time after it).

Decisions
~~~~~~~~~

#. The mesh keeps the order of SNP flits from the slice to one target. Without it part 2 can
   overtake part 1 and one operation can overtake an older one at a target.
#. A requester sends its data beat after DBIDResp even when Comp (after an expiry) arrived first,
   and its DVMOp ends when it has both. Comp may overtake DBIDResp.
#. An operation that expired before its broadcast is never broadcast. One that expired after its
   broadcast still reaches every target, and the late answers are strays. The design differs here:
   a slot that expires during its broadcast sends no flit to a further target (see the
   specification). The model's expiry happens only while a slot waits for a late message, so it does
   not reach this case.
#. An expired operation does not hold back a Sync, which completes with OK although one of its
   older operations completed with NDERR.
#. A DVM credit may be used by any retried DVMOp of the requester that holds it. A credit that
   overtakes its RetryAck is kept.
#. A message is assumed to reach the slice before its slot has been allocated twice more (see the
   counterexample below). The model holds back a DVMOp that would take such a slot.

Counterexample
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Trace
     - Rule
   * - Generation alias after two reuses
     - Requester 0's TLBI takes slot 0 (generation 1) and holds its beat. The slot expires and the
       beat leaves late. Requester 1's TLBI takes the slot (generation 0) and expires. Requester 0's
       next DVMOp takes the slot with generation 1 again, and the late beat of the first use is
       taken as its beat. A late SnpResp aliases the same way.
     - Decision 6 in the model. The design was then changed: each slot keeps a note of the messages
       owed to an expired use, and the first such message from a noted node is a stray (the
       specification's Slots and IDs). ``test-top-dvm-alias-beat`` and ``test-top-dvm-alias-answer``
       run the trace. The model itself still holds back the DVMOp, so it does not check the notes.

Planted faults
~~~~~~~~~~~~~~

Each fault was applied to a copy of the model and run under the same limit.

.. list-table::
   :header-rows: 1

   * - Fault
     - Size
     - Found by
   * - a Sync broadcast while an older slot is unfinished
     - 2 slots
     - Sync completed before an older operation finished at every target (16 s)
   * - slots freed out of ring order, age by slot index, lowest free slot taken
     - 2 slots, 3 DVMOps
     - unexpected SnpDVMOp, an operation that overtook an older one at a target (37 s)
   * - no generation bit on answers
     - 1 slot
     - answer counted for another operation (1 s)
   * - no generation bit on answers and beats
     - 1 slot
     - data beat taken for another operation (under 1 s)
   * - DVMOps hold the tracker entry of the coherent write
     - 1 slot
     - deadlock: the RN-D's write is retried with no grant to come while it holds its Sync answer (4 s)
   * - a Sync sent before an earlier retried DVMOp got DBIDResp
     - 1 slot
     - the scoreboard's Sync rule check (under 1 s), and without that check, Sync completed before
       an earlier DVMOp of its requester was accepted (under 1 s)
