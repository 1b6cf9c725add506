Test plan
=========

The slice is verified at its top level by a C++ harness around ``ehn_top`` (``dv/tb``), with requester, memory
and SRAM models, one transaction-level reference model and per-cycle invariant checks. The tag pipe, tracker,
snoop engine and memory interface also have unit testbenches (``dv/unit``), and the shared modules one of their
own. The snoop engine's testbench answers forwarding snoops with every legal SnpRespFwded and with SnpResp I, and
the memory interface's runs DMT reads and DWT writes among posted traffic, so both work before the requester and
memory models of the harness serve direct transfers. ``test-snoop-udp`` runs the snoop testbench with the gather
built to accept partial data from UDP owners, as the slice is built, and ``test-snoop`` the other way, checking
that every SnpRespDataPtl is then dropped as a protocol error. ``test-tracker-absorb`` holds a pass in the tag
pipe while one, two or three entries chained behind it expire, and issues the absorb clear in each cycle around
the expiry, the release and the held outcome, checking one active entry per line in every cycle, one completion
per request and one retirement report per allocation. It also sweeps a CompAck, a memory response and two
completions in one cycle across the expiry, with a neighbour's record due in the same cycle, and issues the
clear 0 to 8 cycles after nine entries expire together, checking that a completed flow never expires and that
every expiry is logged. ``test-tracker`` expires entries that hold PD snoop data,
SnpRespDataPtl data or copy-back data, with the expiry moved across the data's arrival and across the tag pipe
taking the result pass, and checks that the containment pass comes when, and only when, the data was taken and
not yet written. It expires every copy-back and every WriteUnique and WriteNoSnp given CompDBIDResp with the
data's arrival and the result pass moved across the expiry, and moves the decision of the DBID across it by
holding back the last free data-buffer line. A copy-back is then contained whether or not its data or its DBID
has come, and a write only once its CompDBIDResp has been decided. Copy-backs chained behind an expiring entry
and sent to its absorbed line must each send a containment pass, and a WriteEvictFull, a WriteUniqueFull and a
write given DBIDResp without Comp must send none. The data buffer's testbench covers corrected rows waiting
together in one bank, rows read several times before their write-back, rewrites and frees racing the write-back,
and second flips in a waiting row. The ingress testbench (``test-ingress``) resets the ingress for one to three
cycles in mid-traffic with a request held valid, checks that the request port is never ready in reset and takes
the request in the first cycle after it, and matches every tracker entry and RetryAck to one request taken. Its
drains meet live DVM slots, owed class and DVM credits and DVMOps in the decode stage, and it checks the drain
rule against the slots that it allocates and frees. The
error merge of the shared modules' testbench serves waiting sources in turn and checks that no source waits more
than one cycle per other source, also while one source reports every cycle. This page lists the tests.

Top-level tests
---------------

Each test is a make target ``test-top-<name>`` with a fixed seed, and runs in ``make test``. One more,
``test-top-slice``, runs the random test through the layout wrapper ``ehn_slice`` at the layout size, with the
models of the PDK's RAM macros inside the design. The harness's SRAM models then only follow the SF writes, and
no bit flips are injected.

You can run a test on another seed by calling the harness yourself, after ``make TOP_HARNESS=sim tb-top``:
``build/tb-top/Vehn_top --test hot --seed 1005``. The random tests (random, hot, retry-one-class, retry-classes,
retry-one-class-single, retry-classes-single, sf-crowded and its two settings, sf-thrash, bi-wb, snp-cu, reset,
rand-init, errors, partial-random, udp-random, random-direct, random-direct-hot, slc-random-8, slc-random-32,
recovery, sram-flips, fairness-floors-even, fairness-floors-split and grant-probe) also take ``--cycles`` for the
length of their traffic phase. Any other test stops with an error when it is given ``--cycles``. Unless a test
fixes them, the seed also draws the credits (1 to 16) that the partner grants on each outbound channel, so one seed
can run the slice with a single DAT credit and take about half the completions of another.

======================== =====================================================================================
Test                     What it covers
======================== =====================================================================================
random                   8 RN-F and 2 RN-I over lines that collide in SF sets, every flow of this build,
                         backpressure on every channel
hot                      16 RN-F and 4 RN-I on 6 lines with long delays on CompAck, snoop answers and write data
retry-one-class          the tracker held full by 48 requesters in one class, each keeping two ReadOnce to lines
                         of its own outstanding, retried ones included, with memory latency of about 300
                         cycles. A PCrdGrant answers the requester's oldest unanswered RetryAck of its class.
                         Each retried request is measured from its own RetryAck to the grant that answers it,
                         that grant included, and may wait at most 48 grants, or, where more credits were owed
                         ahead of it at its RetryAck, those plus one. The longest wait is printed
retry-classes            the same over four classes with floors of 15
credit-fairness-floors   floors 32, 32, 0 and 0 with alternating retirements (a known failure, see README)
retry-one-class-single   the bound of retry-one-class with the tracker held full by 48 requesters that issue
                         nothing new while a request waits for its credit. Requests already sent can still be
                         retried, so one requester can be owed several credits
retry-classes-single     the same over four classes with floors of 2
sf-crowded               32 RN-F and 16 RN-I sending random requests of every opcode but exclusives to 60 to 80
                         lines in two SF sets, with memory latency of 40 to 200 cycles. Every snoop answer
                         sent in the first 500 cycles of each 1,500 is held to the end of those 500, so that
                         back-invalidations fill the victim buffer and their entries then free together.
                         Nothing may hang, and every request must complete in the final drain. Two settings
                         run as tests of their own: sf-crowded-exclusive adds exclusive pairs with 4
                         requests outstanding per requester at issue probability 0.2 and no held answers,
                         and sf-crowded-deep keeps the held answers with 4 outstanding at probability 0.1.
                         Neither weights the requests that free SF ways more heavily
sf-victim-wake           a read that waits for a victim-buffer entry is woken by a free, and new reads that need
                         a victim in the same SF set and in another full set are sent -6 to 33 cycles from the
                         free, with a way freed by an Evict or a second free at once. Every read must be served
                         while the other back-invalidations are held
sf-thrash                SF evictions and dirty back-invalidations through a full victim buffer
bi-wb                    a back-invalidation crossing a write-back from the same requester
snp-cu                   a snoop crossing that requester's own CleanUnique
reset                    reset in mid-traffic, and a request in the first cycle REQ credits return
rand-init                random values in every flop at start
errors                   unmapped, illegal and misrouted requests through the error flow
mem-errors               memory error responses and poison passed through, poisoned write data to memory
link-parity              header and data parity errors on inbound flits
sram-flips               single and double bit flips in the data buffer and SF arrays over 200,000 cycles, with
                         the SLC and pLRU arrays free of flips
error-mode               a double-bit error in beat 1 only, in poison mode and in error mode
watchdog                 watchdog expiry of a read held at memory, of writes whose snoop or data is late and of
                         a MakeInvalid, chained and new requests to the absorbed lines, the drain with four
                         absorbing entries and the absorb clear. The two lines whose snoop was lost, and the
                         line of the write sent CompDBIDResp before its data, are contained, so a read of each
                         after the clear snoops all 32 RN-Fs, and the two that find no cached copy get DERR
                         with every granule poisoned
watchdog-lost-snoop      a SnpResp dropped for a header parity error, the expiry that follows and the
                         containment of the line, requests to the line and to others, the drain, the absorb
                         clear, and a ReadUnique that snoops all 32 RN-Fs and gets the fenced DERR
vb-watchdog              a back-invalidation that is never answered, the victim watchdog record and absorbing
                         record, further evictions, the drain, a late SnpResp and the victim absorb clear
stray-compack            CompAcks to no entry, to a free entry, to a request without CompAck, a second CompAck
                         and one from another node, each dropped and logged in the protocol record
db-merge-syndrome        double-bit errors in two granules of a data-buffer row under an inbound merge, with the
                         record's address, line, bad granules, owner and syndrome
drain                    the drain handshake under traffic and refused mode writes
sf-degrade               every request type to a line whose SF entry was lost, in a degraded set
registers                reset values, access rules and error records of the register block
vb-full                  twelve SF evictions against a full victim buffer with dirty back-invalidations answered
                         late, replays that wait for a freed entry, and reads of lines held in the buffer
write-merge              partial writes over a dirty owner, with the snoop data before and after the write data
mem-write-errors         memory write completions with DERR, logged with the line address and an overflow count
floor-change             tracker floors changed through the drain, with requests queued during it and the
                         acceptance rule checked at once, including a lowered floor after a floor of 64
rsp-backpressure         48 requesters with one to three credits on every outbound channel
register-records         status and idle flags, CTRL changes refused outside the drain, the request record's
                         overflow count saturating at 255, byte strobes on the W1C bit, the link, protocol and
                         pLRU records, corrected-error counts and the interrupt enable width
======================== =====================================================================================

Protocol-model cases
--------------------

The counterexamples of the protocol model are directed tests, one per case of ``dv/tests/cases/murphi_cases.txt``,
with the same names. The expected outcome comes from the specification. Where the case and the specification
differ, the specification decides: a copy-back's requester leaves the snoop filter at the request pass, so
``copyback-listed-until-data`` checks that the later read waits for the data and that the exactness checker
accepts the window, not that the filter still lists the requester.

=============================== ================================================================================
Test                            Result in this build
=============================== ================================================================================
copyback-listed-until-data      passes
pcrdgrant-before-retryack       passes
writeclean-keeps-owner          passes
readonce-snapshot               passes
stash-declined-with-own-request passes
readunique-waits-for-sharers    passes
sd-owner-keeps-sd               passes
dct-readunique-sole-holder      passes
=============================== ================================================================================

Direct transfers, exclusives and atomics
----------------------------------------

These tests are written from the specification's sections on direct transfers, the exclusive monitor and atomic
operations, the atomic flow and watchdog expiry. The memory model serves a read whose ``return_nid`` names a
requester as DMT and a write that names one as DWT, and messages between models (forwarded CompData, DMT data,
DWT DBIDResp and data) travel outside the slice with up to 2 cycles of delay. The caching requesters answer
forwarding snoops by the specification's table, and a clean owner drops its line before 15 % of them.
The reference model keeps the 64 monitor slots in the order that the completions reach the requesters, which is
the slice's order for requests to one line, because each logical processor has at most one exclusive request
outstanding. It computes every atomic result with its own code. A cache filled by DCT or DMT may stay unlisted
in the snoop filter for up to 2,000 cycles, until the result pass.

======================== =====================================================================================
Test                     What it covers
======================== =====================================================================================
latency-dct              ReadShared, ReadClean, ReadUnique and ReadNotSharedDirty of a line held UD by one
                         cache, on an idle slice: the snoop must be a forwarding snoop, at most 10 cycles after
                         the REQ flit is sampled. Prints the figure
dct-forward              every forwarding snoop with every legal SnpRespFwded, and SnpResp I from an owner that
                         dropped its clean line: the snoop's TxnID, fwd_nid and fwd_txn_id, the source, state
                         and DBID of the CompData, and the snoop filter after the result pass
dmt-compack              8 RN-F and 2 RN-I reading 160 lines with CompAck delayed up to 80 cycles and memory
                         answering in 40 to 60, so that tracker entries and memory TxnIDs are reused. At least
                         200 DMT reads, and 16 tracker entries used more than once
dwt                      WriteUniqueFull, WriteNoSnpFull, WriteUniquePtl and WriteNoSnpPtl with and without
                         CompAck, with and without a dirty owner: DWT exactly where the specification allows
                         it, the slice's Comp after memory's DBIDResp, poisoned data reaching memory
dmt-poison-write-waits   a DMT read answered with poison and DERR while a WriteUniqueFull waits: the write gets
                         its DBID only after the read completed, the poison reaches the reader unchanged, and a
                         later read returns the written data clean
watchdog-direct          a DMT read whose ReadReceipt is lost and a forwarding snoop whose SnpRespFwded is lost:
                         the record and interrupt, no completion from the slice, NDERR for a later request to
                         the line, the drain and the absorb clear. The lost SnpRespFwded contains the line, so a
                         read after the flush snoops all 32 RN-Fs and gets the fenced DERR, and the fence and
                         degraded-set clears then restore the set
direct-fenced            after a tag double-bit error fences a set: a read there comes through the slice with
                         every granule poisoned and DERR, an owner there gets no forwarding snoop, full and
                         partial writes there use no DWT, and a read after the fence clear is a DMT read
direct-broadcast         under whole-filter broadcast with DCT, DMT and DWT on, no forwarding snoop and no
                         direct memory request
excl-two-stores          two CleanUnique and two WriteNoSnpFull exclusive stores to one line in one cycle: the
                         first passes, the second fails and its data is dropped. A store after another
                         requester's ReadUnique fails
excl-retry               a CleanUnique exclusive with an empty slot (the load hit in the requester's cache) and
                         with the slot moved to another line, and a WriteNoSnpPtl exclusive after another
                         requester's ReadUnique: each fails, keeps the requester's state and passes on retry
atomics                  AtomicStore and AtomicLoad with every operation and size, AtomicSwap and AtomicCompare
                         (matching and not) at every size, at offsets in both beats, on lines held dirty, shared,
                         in the SLC or only in memory, plus five refused shapes (NDERR) and two poisoned
                         operands (DERR)
random-direct            32 RN-F and 16 RN-I with DCT, DMT and DWT on, groups with policy all, victim only and
                         none, exclusive loads and stores and atomics mixed into the random traffic. Every
                         exclusive outcome and atomic result is checked against the model
random-direct-hot        the same on 12 lines, with slow snoop answers and CompAcks
======================== =====================================================================================


System-level cache tests
------------------------

These tests are written from the specification's sections on the system-level cache, errors and the targets.
Expected values come from the reference model, from the memory model's read and write counts per line, and from
the SLC tag and data rows that the SRAM models hold behind the RAM ports. A test that flips bits uses the SRAM
models' stored upsets. Before memory is compared with the reference, every known line is cleaned with
CleanInvalid, which writes dirty SLC copies to memory. The same cleaning runs before the final memory check of
every other top-level test.

Whether a line is in the SLC is shown by a ReadOnce from a requester of a group with policy none: a hit makes no
memory read.

======================== =====================================================================================
Test                     What it covers
======================== =====================================================================================
latency-slc-hit          ReadOnce and ReadShared of lines filled by an earlier read, on an idle slice: no
                         memory read, no snoop, and the first DAT flit at most 18 cycles after the REQ flit is
                         sampled. Prints the hit and miss latencies
throughput               32 RN-Fs, each with 16 lines of its own warmed into the SLC, 70 % ReadOnce and 30 %
                         WriteUniqueFull for 20,000 cycles after 2,000 cycles of warm-up. The figure is CompData
                         beats per cycle (limit 0.85). Memory reads in the window must stay under 1 % of reads
read miss and hit        ``slc-hit``: a miss fills way 0 of an empty set and the data row, then ReadOnce and
                         ReadShared hit (grant UC)
policies and way masks   ``slc-policy``: read misses, full-line writes, dirty copy-backs and WriteEvictFull from
                         groups with policy all, victim only and none, an update of a hit from group none, and a
                         way mask of 0x0f00 (fills in ways 8 to 11 in order, data rows only in those ways)
victim race              ``slc-victim-race``: a one-way mask makes each second write replace a dirty line, and a
                         read of the victim's line follows after 0 to 23 cycles. Memory holds the victim, the read
                         returns it, and the memory model checks the per-line order
data taken in            ``slc-pull``: dirty copy-back, WriteEvictFull, the dirty snoop data of a CleanUnique and
                         of a back-invalidation, all under victim-only allocation, then read back from the SLC
read-modify-write        ``slc-rmw``: a partial write that hits a line with poisoned granules, with poisoned write
                         data, over a clean line, and into a granule with a double-bit error (logged, poisoned).
                         Memory receives the poison after CleanInvalid
corrected errors         ``slc-ce``: one bit flipped in a data row and in a tag row, corrected, written back and
                         counted once in CE_COUNT
data double-bit error    ``slc-data-ue``: poison with DERR on both beats, logged with the address, poison bits set
                         in the tag, a second read poisoned and not logged again. The poison of a dirty line
                         reaches memory
tag double-bit error     ``slc-tag-ue``: two check bits of a dirty way flipped. The record holds the lost line's
                         address, the set is fenced, misses there return a line poisoned whole with DERR, the
                         kept dirty line hits, a partial write leaves its unwritten granules poisoned in memory,
                         and a read after the fence clear is clean
scrubber                 ``slc-scrub``: SCRUB_INTERVAL 2 corrects a data bit and a tag bit and poisons a granule
                         with two flipped bits, each counted or logged once
modes                    ``slc-modes``: policy, way mask, group map, scrub interval and SCRUB_EN writes refused
                         outside the drained state, then policy none, a way mask of 0x0100 and a move to a
                         victim-only group taking effect after the drain handshake
maintenance              ``slc-cmo``: CleanShared, CleanInvalid and MakeInvalid of a dirty SLC line (memory
                         written or not, line kept clean or dropped) and Evict leaving the SLC copy
random, 8 RN-F           ``slc-random-8``: 8 RN-F and 2 RN-I, policy all, thirty lines in two SLC sets
random, 32 RN-F          ``slc-random-32``: 32 RN-F and 8 RN-I, groups with policy all, victim only in ways 0 to
                         7, none, and all in ways 12 to 15
recovery                 ``recovery``: the recovery target, see `Recovery test`_
======================== =====================================================================================

The make target of each test is ``test-top-<name>``. ``slc-tag-ue`` takes the fence status bit and the fence
clear command from the register header, and fails where the header lacks them.

Stash tests
-----------

These tests are written from the specification's section on stash requests. The requester models send the four
stash requests with valid targets and with targets that are not valid (an I/O node, the requester itself, an
RN-F whose ``STASH_EN`` bit is clear, ``stash_nid_valid = 0``). A target that holds the line, or has its own
request to the line outstanding, refuses. Any other target pulls at a probability set per test. The reference
model requires exactly one stash snoop of the right kind for each request with a valid target, after the write
data and after the other caches' answers, checks that pulled data is the latest and its grant legal, and checks
every field of the stash snoop and of the pulled CompData. Where the SLC fallback can be seen, a later read must
make no memory read and return its first data flit within 18 cycles.

=============================== ===============================================================================
Test                            What it covers
=============================== ===============================================================================
stash-write-full                WriteUniqueFullStash pulled, refused into the SLC, and refused under policy none
stash-write-ptl                 WriteUniquePtlStash pulled after a merge with a dirty owner's data, and refused
stash-once-unique               sharers invalidated then a pull, a dirty owner's data pulled, a refusal
stash-once-shared               the owner keeps SD, UC granted with no other holder, a refusal
stash-declined-dirty-third      a refused stash while a third cache holds the line dirty
stash-invalid-target            the four kinds of target that are not valid, with direct transfers on and no DWT
stash-target-holds              a target that already holds the line
stash-target-own-request        a target whose own request to the line is outstanding
stash-answer-errors             illegal stash answers logged in the protocol record, the legal answer deciding
stash-reset-busy                reset while a pull is in flight, stash requests and an APB read in the first
                                cycle after reset
stash-pull-derr                 snoop data that the owner returns with DERR and no poison reaching the stash
                                target with DERR on the pull
random-stash                    32 RN-F and 4 RN-I with stash requests mixed into random traffic
random-stash-hot                the same on 8 lines with slow answers, so flows collide
=============================== ===============================================================================

Monitor, credits, atomics and registers
---------------------------------------

=============================== ===============================================================================
Test                            What it covers
=============================== ===============================================================================
unique-grant-clears-monitor     the protocol model's counterexample, four times: a read granted UC from memory,
                                UD_PD from an owner, and a forwarded UC and UD_PD, each empties the other
                                requester's slot, so its exclusive CleanUnique fails
pcrdgrant-after-drain           64 reads held at memory and 16 retried, a drain, no PCrdGrant while DRAIN_REQ
                                is set, the first one no earlier than the specification's cycle after the
                                write that clears it, and every owed credit granted. Prints the cycle
drain-credits-owed              the drain completes with credits owed, and ingress reports idle
atomic-fenced-miss              the four atomics missing in a fenced set: DERR, a poisoned result and poisoned
                                granules in memory
register-map                    unused addresses, read-only and pulse registers, byte strobes on every mode
                                register, refusals under every strobe, interrupt enables and corrected-error
                                counts
error-records-arrays            two errors into each record of the snoop filter, SLC tag, SLC data, data
                                buffer and memory: the first is captured whole with its address, the second
                                counts in OVERFLOW
error-records-watchdogs         two expiries of the tracker watchdog and two of the victim-buffer watchdog,
                                each pair in its own record
mode-refusals                   every mode register refusing a write of new bits, by whole word and by one
                                byte, in each state other than drained, and keeping its value
poison-paths-poison             every path that returns data, in poison mode: bad granules poisoned and good
                                ones delivered, data that the slice marks DERR poisoned whole, and memory's
                                poison passed unchanged
poison-paths-error              the same paths in error mode, where a line with a bad granule is zeroed and
                                poisoned whole
=============================== ===============================================================================

Partial dirty lines
-------------------

These tests are written from the specification's rules for UDP, SnpRespDataPtl and partial snoop data. With the
``allow_udp`` knob on, a caching requester model takes UCE with CleanUnique from I, enters UDP with a partial
store and UD once all 64 bytes are written. It answers snoops by the UDP table, answers a forwarding snoop as the
snoop that it extends, refuses a stash snoop with SnpResp UC, and writes the line back with WriteBackPtl. Expected
data come from the reference model, which completes the line from the owner's bytes and the home copy. Memory
reads and writes are counted per line by the memory model, and a write is told apart as full or partial.

======================== =====================================================================================
Test                     What it covers
======================== =====================================================================================
udp-writeback-hit        WriteBackPtl of a UDP line whose home copy is in the SLC: no memory write, and a later
                         ReadShared takes the merged line from the SLC with UC
udp-writeback-miss       WriteBackPtl of a UDP line that misses: one partial memory write, memory equal to the
                         reference
udp-read-once            ReadOnce and ReadNoSnp of a UDP line: SnpOnce, CompData I from the slice, the owner
                         keeps its bytes in UDP and stays the unique owner, no memory write
udp-read-clean           ReadClean of a UDP line: SnpClean, CompData UC, the owner's bytes in one partial memory
                         write, memory equal to the reference, the requester listed as owner
udp-read-dirty           ReadShared and ReadUnique of a UDP line: CompData UD_PD with the completed line, no
                         memory write
udp-clean-shared         CleanShared over a UDP owner: SnpCleanShared, the owner ends in I, one full-line
                         memory write
udp-clean-invalid        CleanInvalid over a UDP owner: SnpCleanInvalid, one full-line memory write
udp-write-unique-ptl     WriteUniquePtl over a UDP owner with overlapping bytes: the requester's bytes win, one
                         partial memory write with the union
udp-atomic               AtomicLoad and AtomicCompare over UDP owners: SnpUnique, results from the completed line
udp-stash-owner          StashOnceShared with a UDP owner other than the target: SnpShared, one full-line memory
                         write, the target pulls the completed line with UC
udp-stash-target         StashOnceShared whose target holds the line in UDP: SnpResp UC without a pull, the
                         target stays the owner, no memory write
udp-dct                  SnpSharedFwd, SnpOnceFwd and SnpCleanFwd to a UDP owner: no forward, CompData UD_PD, I
                         and UC from the slice, the ReadClean's bytes written home as a partial write
udp-poison-fill          the home part of a completed line comes from poisoned memory: poison per granule from
                         any source of its bytes, RespErr DERR on both beats
udp-empty-beat           SnpRespDataPtl with a beat that enables no byte, for ReadUnique, ReadOnce and
                         CleanInvalid
udp-random               8 RN-F and 2 RN-I with UDP, DCT and stash on, against the reference model and every
                         invariant, then the final memory check
partial-random           random traffic with caches in UDP and with DCT, ReadOnce, ReadNoSnp and ReadClean off
udp-passdirty-slc        ReadShared and ReadUnique of a UDP line that hits the SLC: CompData UD_PD from the
                         completed SLC line with no memory access, then with allocation off the write-back
                         goes to memory and a third requester's read comes from memory with the written data
udp-backinv-none         RN-F 0 holds 16 lines of one SF set in UDP and a 17th line's ReadShared evicts one,
                         the SLC missing under policy none: SnpCleanInvalid, one partial memory write under
                         the owner's byte enables, and a later ReadOnce with the latest data and RespErr OK
udp-backinv-all          the same under policy all: the partial data is not allocated, and the ReadOnce reads
                         memory
udp-backinv-hit          the same with the 16 lines in the SLC: the owner's bytes are merged there, memory is
                         not written, and the ReadOnce is served from the SLC
udp-completed-error      ReadUnique of a UDP line on an SLC miss with memory beat 0 poisoned and DERR: UD_PD
                         with RespErr OK when the owner enables all of beat 0, otherwise DERR and poison on
                         the granules that take memory bytes
======================== =====================================================================================

Late beats and data-buffer rows
-------------------------------

======================== =====================================================================================
Test                     What it covers
======================== =====================================================================================
late-beat-memory         a memory CompData beat of an expired read swept from four cycles before to ten after the
                         expired read's last CompData beat, with next owners (misses, SLC hits and WriteUnique)
                         issued one a cycle around it and checked against the reference model. No data-buffer
                         write may carry a beat that arrived once the completion had left
late-beat-write-data     the same sweep for a requester write-data beat, around the error interrupt, clearing
                         the containment of the expired write's line after each round
late-beat-retire         the same sweep with the old read retiring normally. It prints the next owner's read
                         latency at each offset and fails if one is more than 2 cycles slower than far from the free
db-row-writeback         one bit flipped in a data-buffer row of an SLC fill line: the corrected row is written
                         back, the next read of the row finds nothing to correct, and the data-buffer
                         corrected-error counter rises once
db-fix-waiting           three bursts of 8 SLC fills, 3 ReadShared of lines dirty in another cache and 3
                         AtomicLoads, with one bit upset in the bank-0 row of each as it is written. Each
                         corrected row is counted once and written back with its whole row unless its bank
                         took a write in every cycle while the line was in use. It fails if no two corrected
                         rows of bank 0 waited at once
db-fix-reread            12 rounds of 4 bank-0 fills, with SLC hits 36 to 80 cycles later taking the bank's
                         write port, so that a corrected row is read again before its write-back. Each row is
                         counted once
db-fix-race              reads freed after their CompData with SLC allocation off, then with it on, plus
                         atomics and partial writes merged over a corrected row at four delays. No write of a
                         row's old corrected data may follow its rewrite
db-fix-second-flip       the db-fix-reread sweep with a second bit upset in the same granule a cycle after the
                         correcting read: the uncorrectable read is logged with the line address, no data is
                         delivered wrong without poison, and the row is counted once
db-fix-held              SLC fills, reads from memory with SLC allocation off, ReadShared of lines that a
                         dirty owner keeps in SD, and SLC hits, every requester holding its CompAck for 300
                         cycles after its data, with one bit upset in a row of each line as it is written and
                         12 reads of other lines during the hold. The entry keeps its data-buffer line until
                         it retires, so a corrected row must be written back before the CompAck arrives, is
                         never taken by another read meanwhile, and is counted once (a known failure)
db-fix-reread-count      4 rounds of 2 bank-0 fills, 100 cycles apart so that the bank is free for each
                         write-back, with a second bit upset in another granule of the row a cycle after the
                         correcting read. Only the re-read before the write-back finds the second flip, and the
                         data-buffer corrected-error counter must count both errors of the row, as the
                         requirements count every single-bit error. A second flip that a demand read finds
                         first may be counted or not. It fails if no second flip was found by the re-read
                         alone (a known failure, because the slice counts such a row once)
======================== =====================================================================================

Watchdog expiry and containment
-------------------------------

These tests are written from the specification's section on watchdog expiry. They set a short watchdog limit,
hold a response in the requester or memory model or the SNP credits in the link partner, and judge each outcome
by the cycles they measure between the expiry's interrupt and the absorb clear.

======================== =====================================================================================
Test                     What it covers
======================== =====================================================================================
wdog-compack-read        a ReadShared whose requester withholds CompAck past the watchdog limit: the record
                         with the entry, opcode and CompAck awaited, nothing more to the requester, none of
                         the entry's IDs reused before the clear, new requests through the error flow, other
                         lines served, the late CompAck dropped without a record, the drain, the absorb clear,
                         and the line served again
wdog-compack-dataless    the same for MakeUnique and for CleanUnique from SC
wdog-compack-snoop       the same with another requester's ReadUnique waiting to snoop, which completes
                         through the error flow at the expiry
wdog-clear-younger       the absorb clear swept around the expiry of an error-flow entry that waits for its
                         CompAck: a new request to the line is served, whatever the order
wdog-clear-older         the absorb clear swept around the older entry's expiry, two entries expiring in one
                         tick, and a chain of three: a new request waits or takes the error flow only behind
                         an absorbing entry that holds the line
wdog-clear-one-credit    the sweep of wdog-clear-younger with one credit on each outbound channel, so that the
                         younger entry's error-flow CompData can still be owed at its own expiry and its record
                         then shows CompData owed
contain-fwd-lost         DCT on, the forwarding owner's SnpRespFwded lost: the expiry fences the SLC set, and
                         after the absorb clear a ReadUnique snoops every RN-F, the unlisted reader included
contain-late-data        SnpRespData I_PD after the expiry: NDERR to the requester, a protocol-error record,
                         the fence, and a later ReadShared that snoops every RN-F and comes poisoned with DERR
contain-late-data-slc    the same with the line in the SLC before, whose copy is dropped
contain-answered         an expiry with every snoop answered: no fence, and a later read snoops only the
                         listed caches
contain-fwd-window       DCT on, a clean owner's SnpResp I to a forwarding snoop at 18 delays across the
                         expiry: one completion once the answer is taken (CompData from the slice or NDERR),
                         never two
contain-write-full       WriteUniqueFull from an RN-I over a line dirty in the SLC and held by B, whose answer
                         to SnpMakeInvalid comes after the expiry: the watchdog record and interrupt, the
                         completion on expiry, a chained ReadUnique and new requests through the error flow,
                         other lines served, the fence, B's late answer in the protocol record, the drain, and
                         after the absorb clear a ReadShared that snoops every RN-F with ret_to_src and comes
                         poisoned with DERR, with no memory write of the line since the request. The line is
                         served clean again after the fence and degraded-set clears. The slice sends
                         CompDBIDResp before the snoop is answered, so the expiry completes nobody
contain-write-ptl        the same for WriteUniquePtl, whose snoop is SnpCleanInvalid
contain-clean-unique     the same for CleanUnique from SC with B in SC: Comp I with NDERR at the expiry
contain-make-unique      the same for MakeUnique: Comp I with NDERR at the expiry
contain-atomic           the same for AtomicStore, whose owner gets SnpUnique: DBIDResp before the expiry and
                         Comp I with NDERR at it. The watchdog record holds the line address
contain-atomic-load      the same for AtomicLoad, which the table of completions on expiry names both as a read
                         and as a write given DBIDResp: DBIDResp before the expiry, then CompData with both
                         beats zero or Comp I, either with NDERR
contain-stash            the same for StashOnceUnique with a valid target: Comp at once, nothing at the
                         expiry, and no stash snoop to the target
contain-snoop-unsent     the link partner keeps back the SNP credits once 16 sharers of another line have used
                         them, so the SnpUnique of C's ReadUnique to B's dirty line, which the SLC also holds,
                         is decided but not sent at the expiry: the record, NDERR to C, the fence, an RN-I
                         ReadOnce through the error flow while the snoop waits, the snoop sent to B only once
                         the credits return, B's dirty answer in the protocol record, and after the absorb clear
                         a ReadShared that snoops every RN-F with ret_to_src and comes poisoned with DERR, with
                         no memory write of the line
contain-same-tick        two ReadUniques and two WriteUniqueFulls (given CompDBIDResp, so they owe nothing at
                         the expiry) to four dirty lines in different sets, issued in one cycle 64 cycles after
                         a watchdog tick, with every owner answering after the expiry. An earlier expiry with a
                         withheld CompAck gives the tick's phase and leaves no fence. The four expire in one
                         cycle: one record with OVERFLOW 3 and none at the later ticks, the fence, the late
                         answers in the protocol record, and after the absorb clear a read of each line that
                         snoops every RN-F and comes poisoned with DERR
contain-snoop-queued     32 ReadUniques to lines that 16 owners hold dirty, issued between two ticks while the
                         SNP credits are held back, so that the snoop engine fills and the tag pipe holds the
                         remaining requests back. The credits return long after the expiry in two rounds that
                         measure its timing, then 32, 12 and 6 cycles before the interrupt and at it, so that
                         held requests enter the tag pipe around the expiry. Every
                         owner answers after the expiry. A line whose owner was snooped must be contained, so a
                         later read snoops every RN-F and comes poisoned with DERR. A line whose owner was
                         never snooped is read clean from its owner. The record has OVERFLOW 31
======================== =====================================================================================

The dirty-data sweeps time dirty data against the expiry of the entry that takes it. Each round gives B one fresh
line in UD or UDP and sends the dirty data (B's snoop answer or its copy-back data) at one offset from the
predicted interrupt, from 256 cycles before it to 16 after, and at every cycle from 20 before to 2 after. Two
rounds with the data long after the expiry first measure the interrupt's phase and delay. After the absorb
clear, and with no cache holding the line, D's ReadShared must return the new data clean, or poisoned data with
DERR after a fence and a broadcast to every RN-F. The old data returned clean fails the round, also for
copy-back data that arrives after the expiry. Each round also checks the record's address and
opcode, its awaited bit against the time of the data (taken when sent 20 or more cycles before the interrupt,
awaited when sent at it or later), the interrupt, the requester's completion, a ReadOnce through the error flow,
the drain and the absorb clear.

=============================== ==============================================================================
Test                            What it covers
=============================== ==============================================================================
contain-dirty-snoop             ReadUnique answered with SnpRespData I_PD by B in UD, with policy none
contain-dirty-snoop-shared      ReadShared answered with SnpRespData I_PD by B in UD
contain-dirty-snoop-ptl         ReadUnique answered with SnpRespDataPtl I_PD by B in UDP
contain-dirty-writeback         WriteBackFull of a UD line, with policy none
contain-dirty-writeback-slc     WriteBackFull of a UD line, with policy all and the old line read into the SLC
                                before
contain-dirty-writeback-ptl     WriteBackPtl of a UDP line
contain-dirty-writeclean        WriteCleanFull of a UD line, after which B keeps the line in UC
=============================== ==============================================================================

Snoop data answers, reader listings and victim TxnIDs
-----------------------------------------------------

These directed tests script the snoop answers and their beat timing. The grant, the caches' states, the
snoops that follow and the data read back are checked against the reference model and the flows of the
specification.

======================== ========================================================================================
Test                     What it covers
======================== ========================================================================================
snoop-data-interleave    two SnpRespData answers whose beats arrive interleaved, one a cycle (A0, B0, A1, B1).
                         In a degraded set, an SD owner and a sharer that drops (CompData SC, the owner keeps SD)
                         and two clean sharers of which the second drops (CompData SC), then 32 rounds of the
                         latter over every order of the four beats in which the answers interleave, with the beats
                         one or two cycles apart. Under ``CTRL.BCAST_ALL``, two sharers answer SnpOnce and then
                         SnpClean with SC data, and one sharer is left alone by a ReadOnce. Once broadcast is off,
                         a ReadUnique must send SnpUnique with ``ret_to_src = 0`` to each of the three sharers,
                         and a ReadNotSharedDirty of the line with one sharer must send no snoop and be granted SC
snoop-data-refused-beat  WriteUniquePtl over a UD owner whose SnpCleanInvalid is first answered by a beat that
                         the slice refuses, then by the owner's SnpRespData I_PD. 96 timings: the refused beat is
                         an illegal one-beat SnpRespDataPtl SC from the owner or a SnpRespData beat from an I/O
                         node that was not snooped, with ``data_id`` 0 or 1, the legal beats follow 2 to 7
                         cycles later in either order, and the write data 2 or 4 cycles after CompDBIDResp. Each
                         timing checks the protocol record of the refused beat and reads the line back with
                         ReadOnce (RespErr OK, no poison, the owner's bytes under the writer's)
read-drops-listing       an RN-F listed as owner or as sharer drops the line silently and sends ReadOnce or
                         ReadNoSnp. Neither that read nor a later ReadUnique from another RN-F may snoop it, and
                         the ReadUnique must still snoop the other sharer. With DCT on, a later ReadShared after
                         the owner's read must send no forwarding snoop and be granted UC
vb-ids-held              ``WDOG_LIMIT`` 2 and caches that never answer a back-invalidation: 16 evictions from one
                         SF set expire and are absorbed until ``VB_ABSORBED`` reads 0xFFFF, with each record's
                         address checked. With the limit raised through a drain, a 17th read of the set must send
                         no back-invalidation and stay uncompleted for 3,000 cycles. A late SnpResp to the held
                         TxnID 0x40 and late SnpRespData I_PD to 0x49 must each give a protocol record and leave
                         ``VB_ABSORBED`` at 0xFFFF, and the dirty data must not reach memory. After
                         ``ABSORB_CLEAR.VICTIM`` the waiting read must complete within 4,000 cycles
======================== ========================================================================================

Recovery test
-------------

``test-top-recovery`` measures the recovery target. 32 RN-Fs and 4 RN-Is run mixed traffic (reads, writes,
copy-backs, evictions and maintenance) for 200,000 cycles over 108 lines, 16 and 20 of them in two SLC sets,
with policy all and the scrubber stepping every 16 cycles. Every array behind the RAM ports (SF, SF pLRU, SLC
tag, SLC pLRU, SLC data and data buffer) flips one bit in 1 of 1,000 reads and two bits of one protected word in
1 of 20,000. The models flip the data that a read returns and never the stored row, so every flip reaches the
slice.

The test passes when all of the following hold:

- Every completion agrees with the reference model wherever its data is not poisoned. Poisoned or DERR data is
  accepted. A dirty line in an SLC tag way that took a double flip counts as lost, and is left out of the final
  memory compare.
- Each corrected-error counter equals the single flips injected in its arrays (both pLRU arrays count in
  CE_COUNT4).
- For each of the SF, SLC tag, data-buffer and pLRU records, 1 + OVERFLOW equals the double flips injected in
  its arrays, or 256 once 256 or more were injected.
- The SLC data counter and record are given a range, because a write does not check the granules that it
  covers whole, and the RAM ports do not show which those are. The low end leaves out every flip in a granule
  that the next write of the row, within 10 cycles of the read, changed. The high end counts them. Double
  flips in a granule already poisoned in the tag are left out of both.
- No other error record is set, every request completes, and the drain and final flush complete.

While the traffic runs, the test samples the counters and records through APB, and at the end lists each flip
that its register did not count, with the reads and writes of the row around it. When no request completes for
10,000 cycles, it lists the outstanding requests and the STATUS register before the harness stops the run. It
prints the injections per array, the counts, the poisoned and clean deliveries, and the fenced and degraded
sets.


DVM broadcast
-------------

Every requester model can send DVMOps and, as a participant, receive SnpDVMOp. A caching model is a target
when its bit is set in ``DVM_RNF_MASK``, and an I/O model when its bit is set in ``DVM_RND_MASK``, which also
lets it send DVMOps. A target checks that it is a participant, that the operation is not its own, and that
part 1 of each operation comes before part 2. It answers each operation once with SnpResp I after a delay drawn
from its own range, and answers a Sync only once every operation that it received earlier has been answered. A
target set to hold Syncs also waits until the coherent requests that it had outstanding when the Sync arrived
have completed. A requester model sends random legal types with random payloads, answers RetryAck with
``pcrd_type = 4`` by waiting for the DVM PCrdGrant, sends part 2 in granule 0 of its one NonCopyBackWrData beat,
and sends a Sync only once every earlier DVMOp of its own has had DBIDResp.

The reference model follows the DVMOps in the order in which link RX samples them, which is the order in which
the slice accepts them, and checks the following:

- A legal DVMOp gets DBIDResp with an ID from 0x50 to 0x57, and the IDs of accepted operations follow the ring
  order of the slots with their generation bit. An illegal one gets a tracker DBID and Comp with NDERR.
- At most 4 operations are live, and no ID is given again while its operation is live.
- Every participant except the requester receives each operation exactly once, part 1 then part 2, with the
  payload and the requester as sent. Non-participants receive nothing.
- Operations are broadcast one at a time in order, each after its data beat, so every target receives them in
  the order in which they were accepted. A Sync is broadcast only once every older operation has every answer.
- Comp follows every answer to its operation. Its RespErr is OK, NDERR after an answer that is not SnpResp I
  with RespErr OK or for a reserved type, and DERR for a poisoned granule 0.
- Every requester kept the Sync rule (a check of the harness itself).
- An answer or beat that no live operation waits for fails the run, unless the test sends strays on purpose.

Operations whose watchdog may have expired are let off the answer and order checks. The coherence invariants
run throughout, and each test ends with the flush, the memory check and no error record.

=================== =============================================================================================
Test                What it covers
=================== =============================================================================================
dvm-random          8 RN-F and 2 RN-I with random coherent traffic and a DVM stream from every RN-F and from
                    RN-I 0 (RN-D). RN-F 7 sends DVMOps but is not a participant, and RN-I 1 has no RN-D role.
                    Targets answer after 1 to 80 cycles, and RN-F 1, RN-F 4 and RN-I 0 hold Syncs for their
                    own requests
dvm-sync-storm      RN-I 0 (RN-D) writes to the slice whenever a Sync reaches it and holds the Sync answer until
                    the write completes, while the 7 other RN-F and 3 other RN-D keep 8 DVMOps each outstanding,
                    so the slots and the DVM credits stay taken. Every Sync and every write must complete, with
                    4 slots live at once and at least 100 DVMOps retried
dvm-rnd             4 RN-F and 6 RN-I, of which 4 have the RN-D role and send DVMOps at twice the RN-F rate; two
                    of them hold Syncs. RN-I 4 and 5 run plain I/O traffic and must receive no SnpDVMOp
=================== =============================================================================================

Each test fails when fewer than its floor of DVMOps or Syncs complete (30 and 4, or 200 and 10 in
dvm-sync-storm). A
design in which a DVMOp takes a tracker entry fails dvm-sync-storm, because the storm then fills the tracker and
the write that the held Sync waits for is never given an entry. The three tests take ``--cycles``.

Directed DVM tests
~~~~~~~~~~~~~~~~~~

The directed tests run one or a few DVMOps at a time under the same reference model, with every participant
answering after 1 to 6 cycles unless the test holds it. A held target still receives and checks every
operation, and the test sends its answers itself, one at a time, late, twice or never. Each test also checks
at its targets that every operation reached exactly its requester's targets with the payload sent, reads back
the DVM record (cause, requester, slot ID, node, opcode and response) after each error it provokes, and clears
it. It ends with the DVM slots idle, no error record left and the usual flush.

The reference model keeps, for each slot ID, the nodes that still owe an answer or a beat to a use of the slot
that expired, and takes the first such message from that node as a stray, as the specification's Slots and IDs
require. An illegal DVMOp is one from an I/O requester without its RN-D bit, any DVMOp while DVM is disabled,
and one with ``exp_comp_ack = 1``.

======================== ========================================================================================
Test                     What it covers
======================== ========================================================================================
dvm-types                each of TLBI, BPI, PICI, VICI and Sync from RN-F 1 and from the RN-D, one at a time,
                         then four types in flight from one RN-F and its Sync
dvm-illegal              the three kinds of illegal DVMOp, each with DBIDResp from the tracker range, Comp with
                         NDERR, its one beat sent, no broadcast, the request record with cause 3, and the tracker
                         idle again within 500 cycles of the beat
dvm-sync-behind          a Sync whose two older operations are held: no broadcast until their last answer, and a
                         younger TLBI not broadcast before the Sync
dvm-slots-full           four slots held, five DVMOps from four requesters retried with ``pcrd_type = 4``, no
                         grant while the slots are held, and one grant per freed slot in the order of the
                         RetryAcks, each followed by the DBIDResp of that requester's DVMOp
dvm-out-of-order         the review case of slot order: TLBI P, Sync Q, TLBI R and TLBI S live, P and R answered
                         first, then Sync T from S's requester takes slot 0 again and must wait for S and Q,
                         answered in that order
dvm-retried-before-sync  the review case of a retried TLBI: the TLBI is retried behind four held slots, its
                         requester sends a Sync once the TLBI has DBIDResp, and the Sync is broadcast only after
                         the TLBI's last answer
dvm-silent-target        ``WDOG_LIMIT`` 2 and an RN-D that never answers: four operations, one retried operation
                         and a Sync expire with NDERR, the DVM record holds the first expiry (cause 1, the silent
                         target, the slot ID and requester) with 5 more counted, the interrupt rises and falls
                         with the record, and after a drain that clears the RN-D bit five operations complete with
                         OK within 200 cycles
dvm-late-answer          the review case of a reused ID: a TLBI expires waiting for one answer, three operations
                         take the other slots, a Sync takes the TLBI's slot with the other generation, and the late
                         answer is logged as a stray (cause 2) and does not complete the Sync
dvm-alias-beat           the model's counterexample for beats: a beat held past its slot's expiry arrives just
                         before the beat of its requester's next DVMOp, which has the same slot and generation
                         after seven other operations. The old beat must be a stray (cause 3), and the new
                         operation is broadcast with its own payload
dvm-alias-answer         the model's counterexample for answers, in slot 0 and then slot 1: the late answer of an
                         expired use arrives after the target has received both parts of the use with the same
                         ID. The operation completes only after the second of the two answers
dvm-errors               a poisoned granule 0 (DERR, cause 5) and poison in the other granules only (OK), the
                         three reserved types (NDERR, cause 6, also with poison), answers SnpResp SC, SnpResp I
                         with NDERR and with DERR, and SnpRespFwded I (NDERR, cause 4), an answer from the
                         requester itself, an answer and a beat to a free slot, and a second beat (cause 2 or 3)
dvm-mode-change          mode writes refused with PSLVERR outside the drain and while the drain waits for a live
                         slot, DRAINED and the DVM idle flag low until its answer, then new masks under which a
                         non-participant RN-F, a new participant and a new RN-D are served and the former RN-D's
                         DVMOp is illegal
dvm-sync-drain           RN-F 2, a participant, holds its Sync answer for its own ReadOnce, which was retried
                         while 64 RN-I reads filled the tracker. The drain is requested after RN-F 2 has
                         received both parts of the Sync. The ReadOnce's credit is granted during the drain,
                         the Sync completes with OK and no DVM record or interrupt, and DRAINED comes within
                         three memory latencies plus 400 cycles, well before the watchdog would expire
dvm-sync-drain-link      the same hold, with RN-F 2's ReadOnce still in the link behind another requester's
                         request when the drain starts. A TLBI sent during the drain is retried with
                         ``pcrd_type = 4`` although a slot is free, and is granted after the drain. Once the
                         Sync's slot is freed, new requests wait in the link and no PCrdGrant is sent until
                         ``DRAIN_REQ`` clears
dvm-reset                reset during the second of three broadcasts to 34 targets, with the models reset too.
                         The DVMOp issued at once after reset is sampled in the cycle after the first REQ credit,
                         waits in the link during the register drain, and is served with ID 0x50
dvm-latency              the idle latency from the beat sampled by link RX (cycle 0) to the first SnpDVMOp flit,
                         over every type from two RN-F and the RN-D, against the target of 6 cycles
dvm-broadcast-47         a broadcast to 47 targets from an RN-F and from an RN-D on an idle link: 94 flits in at
                         most 94 cycles, and the last flit within 94 cycles plus the latency target of the beat
dvm-dct-latency          the DCT snoop latency of four reads issued 20 flits into a broadcast to 47 targets,
                         against the target of 10 cycles, with the snoop checked to leave during the broadcast.
                         Then a ReadUnique of a line that other caches share, whose snoops may each wait for at
                         most one DVM flit
======================== ========================================================================================

Each figure test prints its figure and fails when the target is missed.


Floor limits, link records and atomics in the error flow
--------------------------------------------------------

=========================== ==================================================================================
Test                        What it covers
=========================== ==================================================================================
class-floor-extremes        CLASS_FLOOR written through the drain with 32, 32, 0, 0, then 21, 21, 21, 0, then
                            64, 0, 0, 0, 16 in each class, 63, 1, 0, 0, 0, 0, 0, 63 and 127 in each class.
                            A refused write must leave the register unchanged, and a taken one must read back.
                            For each value the register then holds, 40 ReadOnce from 40 requesters (10 per
                            class, classes 2, 3, 0 and 1 in that order) are held at memory with latency 200.
                            Each RetryAck must follow the acceptance rule where the floors add up to 63 or
                            less, and otherwise no request may be retried while its class is below its floor
                            and an entry is free. All 40 must be served within 15,000 cycles of memory's
                            release, and one more read from each class 2 and 3 requester within 30,000 cycles
                            while classes 0 and 1 keep the tracker busy (at least 20 of their reads outstanding
                            when these are sent)
link-parity-channels        header parity errors on a ReadShared REQ flit, a CompAck RSP flit and a DAT flit
                            sampled in one cycle, on REQ and RSP, REQ and DAT, all three, and RSP and DAT, with
                            different chunks and addresses above bit 31. Each case must leave one fatal LINK
                            record with no overflow, the failing chunks of every channel in INFO, the TxnID of
                            the DAT, RSP or REQ flit in that order, and the REQ flit's address where one was
                            dropped, zero otherwise. A request is served after each case. Last, a REQ header
                            error beside a data-chunk error in beat 0 of write data must give a fatal record
                            with the REQ address and the write's granule poisoned in memory
atomic-error-flow           AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare to an unmapped address, to
                            an address of another slice with the slice-hash check on, with ``excl = 1``
                            (illegal), and from a node ID outside both requester ranges, each with its one
                            operand beat and each with and without CompAck. AtomicStore must get CompDBIDResp
                            with NDERR, or DBIDResp and then Comp I with NDERR after the beat. The others must
                            get DBIDResp and then both CompData beats, zero, resp I and NDERR, after the beat.
                            Each completion must come within 3,000 cycles, the request record must name the
                            request and its cause, and STATUS must show the tracker idle 100 cycles later,
                            with no protocol or watchdog record. Then 64 ReadOnce held at memory must all be
                            accepted without a RetryAck
=========================== ==================================================================================


Grant waits under class floors
------------------------------

Both tests hold the tracker full with 48 requesters (32 RN-F and 16 RN-I, requester n in class n mod 4) that
keep ReadOnce to eight lines of their own outstanding, retried ones included. SLC allocation is turned off and
memory answers after 300 cycles, so every read goes to memory. From 2,000 cycles after the traffic starts, each
retried request is measured as in retry-one-class and held to the same bound. Every read is checked against the
reference model, and the test prints the longest wait per class, the credits owed ahead of the longest one and
the number of retried requests measured.

======================== =====================================================================================
Test                     What it covers
======================== =====================================================================================
fairness-floors-even     floors of 16 in every class, two reads outstanding per requester, 30,000 cycles
fairness-floors-split    floors 32, 32, 0 and 0, four reads outstanding per requester of classes 0 and 1 and two
                         per requester of classes 2 and 3, 30,000 cycles
======================== =====================================================================================

Both tests fail when fewer than 100 RetryAcks are sent, because the tracker was then not held full.

The random test grant-probe holds the same bound under settings drawn from its seed, which it prints before
24,000 cycles of traffic.

=================== ==========================================================================================
Setting             Drawn from
=================== ==========================================================================================
floors              all zero, 4 to 63 in all spread over up to four classes, exactly 64 spread over up to four
                    classes, above 64 with up to four classes of 1 to 127, or 64 in one class (weights 2, 3,
                    3, 3 and 2)
requesters          all 48 in half the seeds, otherwise 16 to 47 split between RN-F and RN-I, each with a limit
                    of 1 to 4 requests outstanding
classes             uniform, three in four requesters in one class, two classes, one class, or any class but
                    the one with the largest floor
requests            the harness's mixed request weights, each scaled by 0 to 2, with ReadOnce, ReadShared,
                    WriteUniqueFull and WriteUniquePtl always present (ReadOnce and both WriteUniques from
                    RN-I), and exclusives and atomics in half the seeds. A requester issues with probability
                    0.25, 0.6 or 1 per cycle, and in half the seeds issues nothing new while a request waits
                    for its credit
lines               12 lines of each requester's own and 32 lines shared by all
memory              latency 50 to 400 cycles, and SLC allocation turned off in three seeds of four
DVM                 in a third of the seeds, DVMOps from a few RN-F and RN-D beside the traffic
drains              0 to 4 events spread over the traffic. Two in three are drains, which must complete within
                    15,000 cycles and are held for up to 1,500 cycles, and three in four of these write new
                    floors, drawn as above. The others set ``DRAIN_REQ`` for 20 to 400 cycles
=================== ==========================================================================================

From 2,000 cycles after the traffic starts, a retried request whose credit entered the queue at its RetryAck is
held to the bound of retry-one-class. That is a request with at most 91 credits owed ahead of it, or with 92 to 95
when no credit of its class is owed. A request with more owed ahead may have waited outside the queue, so its wait
is counted and printed but not held to the bound. The requester models and the test count the misses separately,
and the two counts must agree. A request still open after 4,000 other requests have completed is starved and fails
the test. Every completion is checked against the reference model. After the traffic the slice must go quiet within
60,000 cycles, and the floors are cleared through a drain, so that a class of floor 0 is not held to one entry
during the flush. The test ends with no error record left and memory equal to the reference model. It prints the
RetryAcks and grants, the drains and floor writes, the longest wait per class, the credits owed ahead of the
longest one by class, and the first six misses.


Further seeds
-------------

Besides their fixed seeds, the random and watchdog tests below were run in the simulator's harness of this tree
on the seeds listed, and each run passed. The long runs set ``--cycles`` to three or four times the test's
length. Seed 1002 draws a single DAT credit and seed 3575 a single RSP and SNP credit, so both run the slice
under heavy backpressure. The first runs of wdog-clear-younger and wdog-clear-older on seed 1002 failed on the
CompData bit of the younger entry's watchdog record. The tests had assumed that its error-flow CompData leaves
before the entry's own expiry, which a single DAT credit does not allow. The check now follows the arrival of
that CompData, and wdog-clear-one-credit covers the case.

===================== =================================== ==============================
Test                  Seeds                               Long run
===================== =================================== ==============================
random                1001 to 1009, 3575, 3638            2001 for 160,000 cycles
hot                   1002 to 1009, 3575, 3638            2001 for 120,000 cycles
udp-random            1002 to 1009, 3575, 3638            2001 for 120,000 cycles
partial-random        1002 to 1009, 3575, 3638            2001 for 90,000 cycles
random-direct         1002 to 1009                        2001 for 90,000 cycles
slc-random-8          1002 to 1009
slc-random-32         1001 to 1009                        2001 for 120,000 cycles
sf-thrash             1002 to 1009, 3575, 3638            2001 for 120,000 cycles
errors                1002 to 1009, 3575, 3638            2001 for 40,000 cycles
recovery              1001 to 1003
sram-flips            1001 to 1003
watchdog              1001 to 1008, 3575, 3638
watchdog-lost-snoop   1001 to 1008, 3575, 3638
watchdog-direct       1001 to 1008, 3575, 3638
vb-watchdog           1001 to 1008, 3575, 3638
wdog-compack-read     1001 to 1008, 3575, 3638
wdog-compack-dataless 1001 to 1008, 3575, 3638
wdog-compack-snoop    1001 to 1008, 3575, 3638
wdog-clear-younger    1001 to 1008, 3575, 3638
wdog-clear-older      1001 to 1007, 3575, 3638
===================== =================================== ==============================


Coverage
--------

The top-level tests run in one harness, built by Verilator with line, branch and cover-point coverage, so each
test runs once and gives both its verdict and its coverage data. ``make coverage`` merges the data of every
top-level test, the known failures included, and fails when any of the following holds:

- A unit has less than 90 % of its lines or less than 90 % of its branches hit. Each unit is counted over its
  own files in ``rtl/ehn_top.f``, and the points of a module count once over all its instances.
- A cover point below was never hit.
- A figure cannot be read: a run wrote no data, the data holds no line or branch point of the design, or a cover
  point of the checker is missing from it.

Lines can be left out of the figures only through ``dv/tb/coverage_exclude.txt``, where each entry gives the
reason why no top-level test can reach them. No line is excluded at present. A cover point that no test
reaches yet is a known issue: it is listed as ``KNOWN_UNHIT`` in ``dv/known_fail.mk`` with its reason, like a
failing test, and the summary reports it without failing. The summary is written to
``build/coverage/summary.txt``.

Cover points
~~~~~~~~~~~~

The cover points are cover properties in ``dv/tb/ehn_tb_cover.sv``, a checker bound to ``ehn_top`` in the
coverage build only. It watches the ports of ``ehn_top`` and the connections between its units, and reads no
state inside a unit. A point counts the cycles in which its condition holds. The checker tells RN-Fs apart by
``RNF_BASE`` and tracker entries from victim-buffer entries by the snoop TxnID.

=============================== ===============================================================================
Cover point                     Condition
=============================== ===============================================================================
c_bi_crosses_wb                 a back-invalidation snoop (TxnID 0x40 to 0x4F) goes to an RN-F for the line of
                                its copy-back request whose CopyBackWrData has not yet arrived
c_snoop_crosses_upgrade         a snoop goes to an RN-F for the line of its CleanUnique or MakeUnique before
                                the slice sends that request's Comp or RetryAck
c_two_excl_stores               an exclusive store arrives for the line of another requester's exclusive
                                store that has not yet had its response
c_dmt_read_write_waits          a WriteUnique or WriteNoSnp arrives for a line whose DMT read has not yet had
                                its CompAck. The slice never sees the data of a DMT read, so the poison is
                                checked by ``dmt-poison-write-waits`` and not here
c_stash_refused_dirty_third     a stash target refuses (``data_pull = 0``) after another cache of the same
                                entry passed dirty data, within 1,000 cycles before the stash snoop
c_retry_class0 to 3             RetryAck with ``pcrd_type`` 0, 1, 2 and 3
c_grant_class0 to 3             PCrdGrant with ``pcrd_type`` 0, 1, 2 and 3
c_tracker_full                  64 tracker entries allocated and not retired
c_vb_full                       all 8 victim-buffer entries valid
c_policy_all, _victim, _none    a request accepted from a group with that SLC allocation policy
c_way_mask_one                  a request accepted from an allocating group whose way mask has one way
c_fence_set                     the first SLC set fenced after none was
c_fence_all                     the whole SLC fenced
c_sf_degrade                    an SF set marked degraded
c_broadcast_all                 a request accepted under whole-filter broadcast
c_stash_req_TYPE                each stash request with ``stash_nid_valid = 1`` (TYPE ``write_full``,
                                ``write_ptl``, ``once_unique``, ``once_shared``)
c_stash_KIND_pulled, _refused   the target's answer to SnpUniqueStash, SnpStashUnique and SnpStashShared (KIND
                                ``write``, ``unique``, ``shared``), with and without a data pull. Both write
                                stashes send SnpUniqueStash, so their answers are counted together
c_atomic_store_OP, _load_OP     AtomicStore and AtomicLoad with each of the eight operations (OP ``add``,
                                ``clr``, ``eor``, ``set``, ``smax``, ``smin``, ``umax``, ``umin``)
c_atomic_TYPE_sizeN             AtomicStore, AtomicLoad and AtomicSwap of 1 and 8 bytes, AtomicCompare of 2 and
                                16 bytes
c_excl_store_pass, _fail        the monitor's answer to an exclusive store, with and without EXOK
c_dct_used, c_dct_off           a forwarding snoop, and a read snoop of a tracker entry while DCT is off
c_dmt_used, c_dmt_off           a memory read with another ``return_nid`` than the slice, and a memory read while
                                DMT is off
c_dwt_used, c_dwt_off           the same for memory writes and DWT
c_wdog_WAIT                     a tracker watchdog record with snoop responses, memory data, write data or
                                CompAck awaited (WAIT ``snoop``, ``memory``, ``write_data``, ``comp_ack``, from
                                INFO bits 16 to 19)
c_wdog_victim                   a victim-buffer watchdog record
c_scrub_corrected               a scrub access of the SLC data that corrected a granule
c_mode_change_drained           a configuration change while the drain request has been held for a cycle
c_udp_write_back                CopyBackWrData with resp UD_PD and a partial byte enable from an RN-F
c_snp_resp_data_ptl             a snoop gather result with partial data (SnpRespDataPtl)
c_dvm_TYPE                      part 1 of a SnpDVMOp of each type (TYPE ``tlbi``, ``bpi``, ``pici``, ``vici``,
                                ``sync``)
c_dvm_CAUSE                     a DVM record report of each cause (CAUSE ``expired``, ``stray_answer``,
                                ``stray_beat``, ``bad_answer``, ``poisoned``, ``reserved_type``)
c_dvm_illegal                   a request record of an illegal DVMOp (cause 3)
c_dvm_retry, c_dvm_grant        RetryAck and PCrdGrant with ``pcrd_type = 4``
c_dvm_sync_held                 an older slot sends its Comp while a Sync has its beat and has not been broadcast.
                                The checker follows each slot from its DBIDResp to its Comp at the DVM unit's RSP
                                output and takes its type from the allocation
c_dvm_slots_live                all 4 slots have sent DBIDResp and not yet Comp
c_dvm_flit_over_snoop           the DVM unit sends a SnpDVMOp flit to link TX while a coherent snoop from the
                                snoop engine waits at its input
=============================== ===============================================================================
