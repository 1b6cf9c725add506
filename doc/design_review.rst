Design review
=============

The architecture was reviewed before any RTL was written. The reviewers worked concrete cases through the plan
(operations that meet on the same state, full queues, errors and resets in mid-operation) and recomputed its
budgets. A second reading of the plan added five more cases. Each row below gives the failing case, its
severity, the fix, and the test or run that covers it. Where that test does not exist yet, the row says so.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 22 8 35 35

   * - Case
     - Severity
     - Fix
     - Covered by
   * - R1. A DMT read under a memory-interface TxnID lets memory free the ID, so the requester's CompAck is
       routed to the wrong owner and the tracker entry never retires.
     - high
     - A memory request made for a tracker entry carries the entry's own ID. Ordering per line is kept by
       address, whatever the ID.
     - ``test-top-dmt-compack``: DMT reads under load with the requester's CompAck delayed up to 80 cycles,
       while tracker entries and memory-interface IDs are reused. The memory model of every top-level test
       refuses a read whose TxnID is not a tracker entry.
   * - R2. Replays that outrank victim passes starve a full victim buffer, and a victim pass that matches its
       own entry waits for itself.
     - high
     - Victim and maintenance passes rank above replays. A victim pass skips its own entry in the compare. A
       replay waits for the resource it lacked, and the oldest replay has the first claim on it.
     - ``test-tagpipe`` (arbitration order, victim pass against its own entry, reservation rule) and
       ``test-tracker`` (oldest-first wake-up). At the top level, ``test-top-sf-thrash`` and
       ``test-top-vb-full``, in which twelve SF evictions meet a full victim buffer with dirty
       back-invalidations answered late, and the last four replay until an entry frees.
   * - R3. While a back-invalidation is in flight, the victim's holders are listed in no SF row, so an
       exactness check of the rows alone fails on a correct design.
     - medium
     - Exactness is defined over the SF rows together with the live victim-buffer entries, which the
       testbench reads through an observer bound into the victim buffer (the product has no observation
       port).
     - The exactness invariant of the top-level harness, checked every cycle through the SF evictions of
       ``test-top-sf-thrash``, ``test-top-vb-full`` and ``test-top-bi-wb``, and through the copy-back window
       of ``test-top-copyback-listed-until-data``.
   * - R4. A double-bit error in the tag of a line that is dirty only in the SLC loses the line, and a later
       read returns stale memory data with OK.
     - high
     - The set is fenced. A read that misses in a fenced set returns poisoned data with DERR, and a partial
       write keeps its unwritten granules poisoned, until software clears the fence.
     - ``test-top-slc-tag-ue``: a double-bit error in the tag of a dirty way, the lost-line record, the fence
       status, a read of another line of the set that misses and returns every granule poisoned with DERR,
       and the fence clear. ``test-tagpipe`` covers the fence table and its overflow, and
       ``test-top-error-records-arrays`` fences nine sets, so the table of eight overflows into the whole-SLC
       fence.
   * - R5. A double-bit error found by a bank access after S6 (a partial-write merge, a read hit, the
       scrubber) cannot set the line's poison bits.
     - high
     - A maintenance pass sets the poison bits after the fact. An entry that touches SLC data retires only
       after its bank access has reported back. The scrubber steps are maintenance passes.
     - ``test-top-slc-data-ue`` (a double-bit error found by a read hit: logged once, the line delivered
       poisoned afterwards), ``test-top-slc-rmw`` (poison through a partial-write merge) and
       ``test-top-slc-scrub`` (an error found by the scrubber). ``test-slc`` covers the maintenance-request
       handshake and the scrub write-back cancel.
   * - R6. An expired watchdog entry keeps its line, so every later request to that line chains behind it
       until the tracker fills and drain never completes.
     - high
     - The expired entry completes its requester with an error where it safely can, then stays as an
       absorbing entry. Other requests to the line complete through the error flow. Drain counts absorbing
       entries as idle.
     - ``test-top-watchdog``: a read held at memory, a write whose snoop is lost, a write whose data comes
       after expiry and a MakeInvalid whose snoop is lost, each with its record and interrupt, chained and new
       requests to the four lines completing with NDERR, the drain with the absorbing entries present,
       ``ABSORB_CLEAR.TRACKER`` and the lines served afterwards. ``test-top-watchdog-lost-snoop``: the same for
       a SnpResp dropped for a header parity error.
   * - R7. Grants by class priority let a lone requester in a class at its floor wait about 100 grants.
     - high
     - Grants are not ordered by class priority. They follow the queue of owed credits of case 4 below.
     - ``test-top-retry-one-class`` and ``test-top-retry-classes`` (the fairness bound),
       ``test-top-floor-change`` (the acceptance rule after floors change through the drain) and
       ``test-top-pcrdgrant-before-retryack``.
   * - R8. In error mode, beat 0 leaves with OK before a double-bit error in beat 1 is found.
     - medium
     - Both beats are read together and checked before beat 0 is sent.
     - ``test-top-error-mode``: a double-bit error in beat 1 only, in poison mode and in error mode.
   * - R9. Writing full rows on every pass takes the bank port so often that the pipe saturates below the
       throughput target.
     - high
     - S6 writes a row only when the pass changed it or corrected a bit in it.
     - ``test-tagpipe`` checks that unchanged rows are not written, and ``test-top-throughput`` measures the
       target and prints the pipe's bank-port stall cycles (0.4 % of cycles).
   * - R10. The layout build is well past 40,000 cells.
     - high
     - ``make pnr`` lays out the whole ``ehn_slice`` from ``syn/layout/config.mk`` and ``syn/ehn_top.sdc`` in
       about 36 minutes on four threads, so no unit-by-unit layout is needed. It checks the routed layout's
       reports and proves the routed netlist equal to the RTL. ``make gate-level`` runs the synthesized netlist
       from X through reset and in one top-level test.
     - ``make pnr``: not passed. Its last run routes with no violation but misses setup at WC by 36.3 ps
       and hold at BC by 55.5 ps. The second layout, rerouted by hand with the register files on the M5
       tracks, passed ``make pnr-check`` at both corners and ``make pnr-equiv``. ``make gate-level`` passes.
   * - 1. After a DMT read or forwarding snoop, a watchdog error completion lets late data reach the requester
       under a reused TxnID as good data.
     - high
     - On expiry the slice completes the requester only when no data can still reach it from elsewhere.
       Otherwise it only logs, interrupts and absorbs. Written into the specification.
     - ``test-top-watchdog-direct``: a DMT read whose ReadReceipt is lost and a forwarding snoop whose
       SnpRespFwded is lost, each expiring with its record and interrupt and no completion, the next request to
       the line completing with NDERR, the drain and the absorb clear.
   * - 2. A DMT read or partial DWT write in a fenced set bypasses the data buffer, so stale memory data is
       returned or left unpoisoned.
     - high
     - DMT reads and partial DWT writes are not used in a fenced set, or anywhere while the whole SLC is
       fenced. Written into the specification.
     - ``test-top-direct-fenced``: after a tag double-bit error fences a set, a read of another line of the set
       is served through the slice poisoned with DERR and without a forwarding snoop, full and partial writes
       there use no DWT, and DMT is used again after the fence clear.
   * - 3. An exclusive load that hits in the requester's own cache never sets the monitor slot, so every
       exclusive store fails.
     - high
     - A failed exclusive store sets its slot to the line. Written into the specification.
     - ``test-top-excl-retry``: an exclusive store whose load hit in the requester's own cache fails, sets its
       slot, and its retry passes, also after the slot has moved and after another requester's ReadUnique.
       ``test-top-excl-two-stores`` covers two exclusive stores to one line in one cycle.
   * - 4. A single round-robin over requesters, skipped by class floors, starves 46 requesters when class-0
       and class-1 entries retire alternately.
     - high
     - Owed credits are queued one per RetryAck, in the order sent, and a grant goes to the oldest credit whose
       class may take the entry. Each queued credit may be passed only a limited number of times (see Retry
       and protocol credits in the interface specification), which holds the bound for credits in the queue
       with floors set.
     - Built in ingress. ``test-top-fairness-floors-even`` (floors of 16 in each class, 48 requesters) and
       ``test-top-fairness-floors-split`` (floors 32, 32, 0 and 0) pass, with longest waits of 48 grants (33
       credits owed ahead) and 87 grants (86 owed ahead, bound 87). ``test-top-credit-fairness-floors`` still
       fails its bound, with a longest wait of 142 grants, because more than 96 credits are owed and credits
       past the queue are not kept in RetryAck order. It is listed as a known issue.
   * - 5. A victim-buffer entry whose snoop response is lost waits forever, so drain never completes and the
       buffer can fill for good.
     - high
     - Victim entries have a watchdog. On expiry an entry that waits for snoop responses is logged, moves its
       line address and TxnID to an absorbing record and is freed. The drain ignores the records, and
       ``ABSORB_CLEAR.VICTIM`` releases them.
     - ``test-top-vb-watchdog``: a back-invalidation that is never answered, the record, ``VB_ABSORBED`` and
       ``VB_ABSORB_ADDR``, three more evictions in the set and a read of the absorbed line, the drain, a late
       SnpResp logged as a protocol error, and the clear.

Partial dirty lines and error recovery
--------------------------------------

The rules for partial dirty lines, the write-back of corrected data-buffer rows and the absorb clear were
reviewed after they were written, from the requirements, the reference documents and the specification
alone. Each finding was then checked against the RTL. Three were found not to apply to the RTL, which
already completed the line first: a WriteUniquePtlStash offering a partial line to its target, a DMT read
filling a partial line, and an expired entry freeing its data-buffer line while its own SLC access was
outstanding. Rows P9 to P12 were found later, by the top-level and unit tests of the watchdog and containment
rules and by reading the tracker and the error merge.

.. list-table::
   :header-rows: 1
   :widths: 22 8 35 35

   * - Case
     - Severity
     - Fix
     - Covered by
   * - P1. A back-invalidation answered with SnpRespDataPtl allocates the partial line dirty in the SLC, or
       writes memory as a full line with zeros in the bytes that the owner did not enable.
     - high
     - The victim pass carries the partial flag. On a miss the data is written to memory as a partial write
       and never allocated. On a hit it is merged into the SLC line, and the pass is taken only when the
       SLC's command queue has room for the merge.
     - ``test-top-udp-backinv-none``, ``test-top-udp-backinv-all`` and ``test-top-udp-backinv-hit``, and
       ``test-tagpipe`` (hit, miss, fenced set and a full command queue).
   * - P2. After an expiry with a snoop outstanding, the snoop filter keeps the old state of the line. After
       the absorb clear a forwarded reader is never snooped, and dirty data answered late is lost while a
       later read returns the older copy with OK.
     - high
     - The expiring entry sends a containment pass, which degrades the line's snoop-filter set, fences its
       SLC set and drops its SLC copy. The clear waits for that pass.
     - ``test-top-contain-fwd-lost``, ``test-top-contain-late-data``, ``test-top-contain-late-data-slc`` and
       ``test-top-contain-answered``, ``test-tracker`` and ``test-tagpipe`` (the request in every expiry
       phase, a dirty hit, a miss, errors in the same pass, fence-table overflow).
   * - P3. An expiry in the few cycles after a forwarding owner's SnpResp I was taken completes nobody, so the
       requester never completes.
     - high
     - The owner's answer without forwarding ends the window in which data can still arrive, and an answer
       that arrives after the expiry is dropped and logged.
     - ``test-top-contain-fwd-window`` (the answer swept across the expiry) and ``test-tracker``.
   * - P4. An entry chained behind another expires and absorbs while the entry ahead is in the tag pipe, and
       an early absorb clear lets a new request to the line start while the older pass is in flight. An
       expiry between the retire pick and the retirement reports the retirement twice.
     - high
     - A cleared entry that is still chained holds the line, a clear waits for the entry's release, and every
       release wakes the next entry into the error flow. The retire unit reads the entry's state in the
       retirement cycle.
     - ``test-tracker-absorb`` (one to three entries behind a held pass, the clear in each cycle around the
       expiry and the release), ``test-top-wdog-clear-older`` and ``test-top-wdog-clear-younger``.
   * - P5. A completed partial line reports DERR when the memory beat that carried the error supplied no byte.
     - medium
     - RespErr comes only from sources that supplied bytes of the line.
     - ``test-top-udp-completed-error``.
   * - P6. A MakeUnique requester that writes part of the line enters UDP, and bytes that other caches
       discarded are later filled from memory.
     - high
     - A MakeUnique requester must write the whole line and ends in UD. Written into the specification. The
       requester models already did so.
     - The requester models of every random top-level test.
   * - P7. The write-back of one corrected data-buffer row per bank left other corrected rows unwritten, and a
       row read twice before its write-back was counted twice.
     - medium
     - Every corrected row is counted once and written back, read again just before its write-back, and not
       written back when that read finds it uncorrectable.
     - ``test-top-db-fix-waiting``, ``test-top-db-fix-reread``, ``test-top-db-fix-race``,
       ``test-top-db-fix-second-flip`` and ``test-databuf``.
   * - P8. The specification was silent or ambiguous on the answers of a cache in UCE, the start of the
       tracker watchdog, queued snoops at expiry, poison of a fenced miss under partial data, PassDirty after
       an SLC-hit completion, the owner in a degraded set after partial data, error-flow entries after the
       clear, and requests in the cycles around the clear.
     - low
     - Each rule is written into the specification.
     - The tests above, and ``test-top-udp-passdirty-slc`` for PassDirty after a completed partial line.
   * - P9. An entry that expired holding data it owed the line dropped the only copy without a containment
       pass: dirty snoop data or copy-back data not yet written, a CompData passing the dirty state not yet
       sent, a copy-back whose data came after the expiry, and a write already sent CompDBIDResp. A later
       read returned the old data marked good.
     - high
     - Each of these entries, and a copy-back to an absorbed line, sends the containment pass. Written into
       the specification.
     - The seven ``test-top-contain-dirty-*`` sweeps, ``test-tracker``, ``test-top-watchdog`` and
       ``test-top-late-beat-write-data``.
   * - P10. An entry whose watchdog expired in its retirement cycle logged or not depending on another entry's
       record, an error-flow entry whose CompAck came in its expiry cycle was freed while absorbing, and a
       clear soon after several expiries lost their records.
     - medium
     - An entry whose flow has completed does not expire, and an absorbing entry retires on the clear only
       after its record has been reported.
     - ``test-tracker-absorb``.
   * - P11. The tracker watchdog record of an atomic held the request's byte address instead of the line
       address, and the completion of an expired atomic was not specified.
     - low
     - The record holds the line address. An atomic with a result completes with CompData on expiry.
     - ``test-top-contain-atomic`` and ``test-top-contain-atomic-load``.
   * - P12. The error merge served its lowest-numbered source first, so a source reporting every cycle could
       hold the others back, and the request port and PREADY were high in the first cycle of reset.
     - low
     - The merge serves waiting sources in turn, and both outputs are gated by the reset.
     - ``test-common`` and ``test-ingress``.

DVM broadcast
-------------

The plan for DVM broadcast was reviewed in the same way before its RTL was written. Its first version gave
each DVMOp a tracker entry that waited for one of 4 DVM slots, absorbed an expired operation like a line
entry, and used a slot's ID again unchanged.

.. list-table::
   :header-rows: 1
   :widths: 22 8 35 35

   * - Case
     - Severity
     - Fix
     - Covered by
   * - D1. A Sync has been broadcast, and an RN-D holds its answer until its own write to the slice
       completes. A storm of DVMOps from the other requesters takes tracker entries that wait for slots and
       never retire, the tracker fills, the write is retried with no grant to come, and the Sync never
       completes.
     - high
     - A DVMOp never takes a tracker entry. It takes a free DVM slot, or gets RetryAck with a credit type of
       its own (4), granted when a slot frees.
     - ``test-top-dvm-sync-storm``, and the DVM run of the protocol model.
   * - D2. A TLBI is retried, and its requester's Sync, accepted at once, is broadcast and completes before
       the TLBI is broadcast, so the barrier completes while other cores hold the old translation.
     - high
     - A requester sends a Sync only after every earlier DVMOp of its own has received DBIDResp. The
       specification states the rule, the requester models keep it and the scoreboard checks it.
     - ``test-top-dvm-retried-before-sync``, and the DVM run of the protocol model.
   * - D3. Slots that free out of order leave the age of the operations undefined, so a new Sync in slot 0
       is broadcast and completes before an older TLBI in slot 3 has been answered. Waiting for every other
       live slot instead deadlocks.
     - high
     - Slots are allocated and freed in ring order, and a live slot holds the allocation pointer. The ring
       distance from the oldest live slot is the order.
     - ``test-top-dvm-out-of-order``, ``test-dvm`` and the DVM proof.
   * - D4. A participant that never answers holds four operations for good, and later ones absorb tracker
       entries until only absorbing entries remain.
     - high
     - Each slot has its own watchdog. On expiry it logs, raises the interrupt, sends Comp with NDERR and is
       freed in its turn. Its late answers are strays.
     - ``test-top-dvm-silent-target``.
   * - D5. A slow participant answers an expired operation after its slot has been used again under the
       same ID, and the answer is counted for the new operation, which completes before that participant
       has received it.
     - medium
     - A slot's ID carries a generation bit that flips at every reuse, so the slots own 8 IDs and an answer
       of an earlier use is a stray. The specification states that a reset of the slice is part of a reset
       of the whole coherent system.
     - ``test-top-dvm-late-answer``.
   * - D6. Found by the DVM model after D5's fix. A requester's data beat, or a target's answer, held past
       the expiry of its use and past the next use of the slot, arrives when the slot is used a third time
       with the same generation bit, and is taken as that use's beat or answer.
     - medium
     - Each slot keeps, for each generation, a note of the nodes that still owe an expired use a message. The
       first such message from a noted node is a stray and clears the note.
     - ``test-top-dvm-alias-beat``, ``test-top-dvm-alias-answer`` and ``test-dvm``.
   * - D7. Found by a run at the ports after the DVM RTL. A participant holds its Sync answer for its own
       ReadOnce, which was retried while the tracker was full, and the drain is then requested. The drain
       takes no request and grants no credit, yet the slice reports drained only with every slot free, so
       the drain ends only when the slot's watchdog expires and the Sync completes with NDERR.
     - high
     - While a slot is live, ingress takes requests and grants class credits during a drain as outside
       one. No DVM credit is granted and every DVMOp that may be retried is retried during a drain, so no
       new operation keeps the slots live. A Sync answer may wait for the participant's own requests other
       than DVMOps.
     - ``test-top-dvm-sync-drain`` and ``test-top-dvm-sync-drain-link``.

The reviewer found these sound: 94 cycles for a broadcast to 47 targets, the 6-cycle idle latency to the first
SnpDVMOp flit, the DCT latency under DVM traffic (one flit of delay at most), the room for the new IDs in the
8-bit TxnID space, and that inbound RSP and DAT flits in the DVM range are always consumed.

Checked and found sound
-----------------------

The following cases were also worked through the plan and showed no fault: a back-invalidation
crossing a write-back from the same requester, a snoop crossing that requester's CleanUnique, two exclusive
stores to one line, a refused stash while the line is dirty in a third cache, the idle latency tables, and
the logic depth of the tracker compare, the S3 check and compare, the pLRU choice under masks and the snoop
pick.
