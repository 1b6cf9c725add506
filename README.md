# Elektrenai-HNF

Elektrenai-HNF is one coherent home-node slice of a 32-core server mesh, written in SystemVerilog. The slice is
the point of coherence and serialization for the addresses that hash to it. It tracks every line that the 32
caching requesters may hold in an exact snoop filter, serves 64 transactions at a time over a 256-bit data
path, and protects every array with SECDED.

This is release 1.4 of the slice. It has the features of release 1.1 (release 1.0 with DVM broadcast) and
repairs defects found in releases 1.1 to 1.3. The repository holds the RTL of every
unit below, its top-level and unit testbenches with the reference model, the proofs, the Murphi models of the
protocol, the tag pipe and the DVM flows, the synthesis and layout scripts, the register header and the
documents. The known issues at the end of this page are what the release does not meet.

```
 mesh in                                                          mesh out
 REQ --> link RX --> ingress --> tracker <------> tag pipe <--> snoop filter (victim buffer)
                        +--> DVM slots <-- RSP and DAT in the DVM ID range
 RSP --> link RX --> tracker, snoop engine, memif    |  ^    <--> SLC (tags, 4 data banks, scrubber)
                                 exclusive monitor <-+  |
 DAT --> link RX --> data buffer <-------------------+  |         |
                        |   ^                           |         v
                        |   +---- SLC data banks     snoop engine --> DVM slots --> link TX --> SNP
                        |                            memif ------------------> link TX --> REQ
                        |                            tracker (RetryAck, Comp) > link TX --> RSP
                        +-------------------------------------------------> link TX --> DAT
 APB --> registers --> configuration of every unit; error records --> o_err_irq
 The data buffer runs the atomic ALU on its lines; memif and the snoop engine carry DMT, DWT and DCT.
 Inbound RSP and DAT flits with a DVM slot's TxnID go to the DVM slots, which share SNP TX with the snoop engine.
 The tag pipe's stash unit decides the stash flows; the snoop engine sends the stash snoops.
```

## Features

- Credited link on seven channels with 16 credits each, even parity per 64 bits, and link error capture.
- Request decode, address map with eight regions, slice-hash check, and an error completion (NDERR) for
  unmapped, misrouted and illegal requests.
- Four QoS classes with tracker floors, RetryAck and P-credit grants in the order of the RetryAcks (a queue of
  96 owed credits). A queued credit may be passed by a limited number of grants to credits of other classes,
  so that with floors set it still gets its grant within 48 grants, or one more than the credits owed ahead
  of it where that is more. DVM credits are granted in the order of their RetryAcks from a queue of their own.
- 64-entry tracker with same-line chains, DBIDs, way locks, oldest-first replay, two-level round-robin
  arbiters, and a per-entry watchdog. An expired entry completes its requester with NDERR where no data can
  still reach it, and stays as an absorbing entry until software clears it, and other requests to its line
  complete through the error flow. An entry that expires with a snoop unanswered, holding dirty data that it has not
  yet written, as a copy-back, or as a write already sent CompDBIDResp, first sends a containment pass, which
  degrades the line's snoop-filter set, fences its SLC set and drops its SLC copy, so no later read is served
  stale data as good. A copy-back to an absorbed line sends the same pass. An entry whose flow has completed
  but that cannot retire (a stalled chain release or operand free) expires on a second watchdog count and is
  logged.
- Six-stage tag pipe that looks up the snoop filter and the system-level cache in one pass, with the
  same-set hold, the bank-port stall (rows written only when they change), way locks, the victim-buffer
  compare, replay, maintenance passes and pseudo-LRU victim choice under way masks.
- System-level cache of 2,048 sets by 16 ways (2 MB): tag rows with SECDED per way, four data banks of
  2-cycle RAM with SECDED (72,64), read-modify-write for partial writes, poison bits per granule, allocation
  by four partition groups (all, victim only, none) with way masks, dirty-victim write-back through memif in
  the per-line order, a background scrubber, and fenced sets after a tag double-bit error.
- Snoop filter of 4,096 sets by 16 ways with an exact 32-bit presence vector and owner, SECDED per way,
  an 8-entry victim buffer for back-invalidation with its own watchdog and absorbing records, and degraded
  sets (after a double-bit error) in which every request snoops all caching requesters.
- Snoop engine with multicast issue at one flit per cycle, forwarding snoops for DCT, response gather, and a
  check of every response against the legal responses of its snoop.
- Caches may hold lines in the partial dirty state UDP. The slice takes their SnpRespDataPtl, completes the
  line from the SLC or memory under the owner's bytes before it uses it, and serves WriteBackPtl of a UDP line.
  Partial data answered to a back-invalidation is merged into the SLC line or written to memory under its
  byte enables.
- Direct transfers, each with its enable: DCT (the owner forwards the line to the requester), DMT (memory sends
  the data to the requester and ReadReceipt to the slice) and DWT (the requester writes memory directly). None
  is used in a fenced SLC set, a degraded set or under whole-filter broadcast.
- 64-line data buffer with byte-enable merge, poison per 64-bit granule, SECDED storage with every corrected
  row counted and written back (a second single-bit error that only the re-read before the write-back finds
  is counted too), a line port for the SLC, both beats checked before the first is sent,
  and inbound data written only into a line that its transaction still holds.
- Memory interface with 32 reads and 16 writes in flight, ordered per line, DMT reads and DWT writes under the
  tracker entry's ID, and memory errors and poison passed through.
- APB4 registers with the drain handshake, error records, corrected-error counters, fence and absorbing
  clears, and the error interrupt. The register map for software is in `sw/ehn_regs.h`.
- `ehn_slice`, the layout wrapper: `ehn_top` with every RAM placed through a wrapper per RAM kind, which maps
  arrays over 4,096 bits to the ASAP7 fakeram and fakeregfile macros.
- Exclusive monitor at the point of coherence for 64 logical processors, and atomics (AtomicStore, AtomicLoad,
  AtomicSwap, AtomicCompare) computed by a pipelined near-data ALU on a data-buffer line once the slice holds
  the line uniquely.
- DVM broadcast: DVMOp from caching requesters and from I/O requesters with the RN-D role (TLB,
  branch-predictor and instruction-cache invalidations and DVM Sync), held in 4 DVM slots of their own that
  never take a tracker entry, with RetryAck and grants of a DVM credit type, DBIDResp and the 8-byte payload,
  SnpDVMOp in two parts to every other participant, answer gather, a Sync broadcast only after every older
  operation has finished, a watchdog and an error record for the slots, and participant masks as mode
  registers. A participant may hold its Sync answer until its own requests complete, because a drain keeps
  serving requests while a DVM operation is live.
- Stash requests (WriteUniqueFullStash, WriteUniquePtlStash, StashOnceShared, StashOnceUnique) from caching
  and I/O requesters: a target check against the stash-acceptance enables, the stash snoop, the data pull with
  the target's CompAck, and the SLC fallback under the requester's partition group on a refusal or an invalid
  target.

The flows served are ReadNoSnp, ReadOnce, ReadClean, ReadShared, ReadNotSharedDirty, ReadUnique,
CleanUnique, MakeUnique, Evict, WriteBackFull, WriteBackPtl, WriteCleanFull, WriteEvictFull,
WriteUniqueFull, WriteUniquePtl, WriteNoSnpFull, WriteNoSnpPtl, CleanShared, CleanInvalid, MakeInvalid, the
exclusive loads and stores, the four atomics, the four stash requests and DVMOp.

## Documents

- `doc/interface.rst`: the specification of everything seen at the ports and registers.
- `doc/registers.rst`: the register map.
- `doc/design_review.rst`: the findings of the architecture review and what covers each.
- `doc/implementation.rst`: synthesis, constraints and results.
- `doc/mutants.rst`: the planted-fault runs.
- `doc/test_plan.rst`: the top-level tests, the cover points and the recovery test.
- `doc/formal.rst`: what the proofs cover.
- `doc/models.rst`: the Murphi models, what they leave out and what they found.
- `tools/README.rst`: which tool runs each step, and its version.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab formal coverage
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and layout builds of `ehn_top` and `ehn_slice`, and on `ehn_atomic` and `ehn_dvm` alone |
| `make test` | unit testbenches, the top-level tests and the mutant runs |
| `make elab` | synthesis lint of both builds of `ehn_top` and `ehn_slice` and of `ehn_atomic`: no latch, loop, undriven or multiply driven net, and no array read that can pass the end of its array |
| `make formal` | proofs of the FIFO, arbiter, data-buffer pool, memif order, ingress credits, the exclusive monitor, the tracker's same-line order, the victim buffer's one entry per line and the DVM slots' ring order and Sync rule, and the equivalence proofs of mutants M15, M29, M33 and M45 |
| `make coverage` | line, branch and cover-point coverage of the top-level tests. It fails when a unit has less than 90 % of its lines or branches, or a cover point of the test plan was never hit |
| `make model` | the Murphi models of the protocol, the tag pipe and the DVM flows (outside CI, needs rumur) |
| `make synth` | full-size synthesis of `ehn_top` at the ASAP7 slow corner (outside CI) |
| `make synth-slice` | synthesis of `ehn_slice` in the layout build, with the RAM macros (outside CI) |
| `make pnr` | synthesis of `ehn_slice` in the layout build, place and route on ASAP7 at both corners, the check of the layout's reports and the equivalence proof of the routed netlist (outside CI) |
| `make gate-level` | the synthesized `ehn_slice` from unknown values through reset with the kit's cell models, and the top-level test `random` on the netlist (outside CI) |

The top-level harness is built once, by Verilator with coverage, and each top-level test runs once in it. The
run gives the test's verdict to `make test` and its coverage data to `make coverage`, and prints the test's
time. `make TOP_HARNESS=sim test-top-NAME` runs a test in the simulator's harness instead, which builds faster
and counts no coverage. The mutant runs use that harness, and a compiler cache (`ccache`, which `.ci/run`
installs) keeps the harness's own C++ objects from one mutant copy to the next, so only the changed design is
built again. They start once the tests that their rows name have passed in the tree, instead of running those
tests again on a copy.

### CI time

The aim is half an hour for `.ci/run` on two cores. Its last run, on a clean clone of commit 3a66ef5 with an
empty `HOME` and `make -j2`, took 34 min 24 s of wall-clock time on a machine of 8 cores with no other load,
so it missed the aim. Its `make test` passed 214 targets and ran the 5 listed failures as known failures. It
took in 186 top-level runs, 31 mutant rows, 12 proof files and 8 proof simulations. Commit 3a66ef5 differs from
commit ae7c57f, on which the figures below were measured, only in documents. After it, commit c5a52dc moves
the testbench's deferred-failure report into one function, and the 80 top-level tests of the files it touches
pass in the simulator's harness. `.ci/run` was not run again on it, and the other later commits change only
this page. A run on a clean clone of ae7c57f gave the same counts and figures in 56 min 2 s, on the same
machine while it ran the layout flow, its equivalence proof and random simulations. Earlier runs of release
1.3's suite took 18 min 35 s to 20 min 34 s. Both job slots are busy for nearly the whole run, so the time is set by the total work rather than
by the order of the jobs. A run of release 1.0's suite measured this way, pinned to two cores, took 36 min 44 s.
The largest shares of its work were the 145 top-level tests (1,403 s of one slot), the proofs (about 800 s),
the coverage harness build (482 s), the unit testbenches' Verilator builds (about 420 s) and the mutant runs
(351 s).

`.ci/run` names the coverage harness and the two longest proofs first, so that make starts them at once, and
the tasks of a proof file take free job slots from make. The unit testbenches that start from a random state
run in the simulator with its random start option, which takes about a second, where a Verilator build took 25
to 70 s. The other unit testbenches' Verilator builds compile without optimization, with one precompiled
header for both halves of the code. Every simulator build goes through a compiler cache in `build/ccache`
whose paths are relative to the build folder, so the harness of `ehn_slice` reuses the objects of the mutant
copies' unchanged harness. The coverage harness keeps `-O1` for the model, because with `-O2` the tests ran no
faster and the build took longer. The longest top-level tests are `recovery` and `sram-flips`, at about two
minutes each. Their lengths were left as they are, because `recovery` measures the stated target, and no run
has shown that the checks and the coverage of `sram-flips` still hold with fewer cycles.

The tools are reached through `tools/tools.mk`, and `tools/README.rst` names them. The full build has 2,048 SLC
sets and 4,096 snoop-filter sets. The layout build, used for place and route, has 256 and 512 from the same
RTL (`-GSLC_SETS=256 -GSF_SETS=512`). `ehn_slice` is the unit meant for layout. Its RAM wrappers place
arrays over 4,096 bits in the ASAP7 fakeram and fakeregfile macros, whose simulation models are in
`dv/macros/`. `test-top-slice` runs the random test through it.

## Measured results

Every figure below was measured on commit ae7c57f, which holds the RTL of the release. The tests ran in the coverage harness of the CI run named under CI time.

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| SLC read hit, REQ accepted to first DAT flit, idle | 16 cycles | ≤ 18 | `make test-top-latency-slc-hit` |
| outbound DAT beats per cycle, 32 RN-F, 70/30, SLC-resident (seed 82) | 0.932 | ≥ 0.85 | `make test-top-throughput` |
| read with one DCT snoop, REQ accepted to SNP flit, idle | 9 cycles | ≤ 10 | `make test-top-latency-dct` |
| read with one DCT snoop during a 47-target DVM broadcast | 10 cycles | ≤ 10 | `make test-top-dvm-dct-latency` |
| DVMOp data beat accepted to first SnpDVMOp flit, idle | 4 cycles | ≤ 6 | `make test-top-dvm-latency` |
| DVM broadcast to 47 targets on an idle channel | 94 flits in 94 cycles, the last 98 cycles after the data beat | 94 cycles plus the latency | `make test-top-dvm-broadcast-47` |
| longest grant wait of a retried request, tracker full, 48 requesters with two requests each, one class | 37 grants (36 credits owed ahead) over 9,331 retried requests | ≤ 48 | `make test-top-retry-one-class` |
| the same over four classes with floors of 15 | 48 grants (29 credits owed ahead) over 8,429 retried requests | ≤ 48 | `make test-top-retry-classes` |
| the same with floors of 16 in each class, two ReadOnce per requester, memory latency 300 | 48 grants (33 credits owed ahead) | ≤ 48 | `make test-top-fairness-floors-even` |
| the same with floors 32, 32, 0 and 0, four ReadOnce per requester of classes 0 and 1, two of classes 2 and 3 | 87 grants, with 86 credits owed ahead (bound 87) | ≤ 48, or one more than the credits owed ahead | `make test-top-fairness-floors-split` |
| recovery, 200,000 cycles of flips in every array (seed 97) | no wrong data marked clean and no hang; 670 flips injected, 632 corrections counted, 38 double-bit errors logged; 126 corrected data-buffer rows rewritten or written back, none left waiting | every single-bit error counted, every double-bit error logged | `make test-top-recovery` |
| line and branch coverage of the top-level tests, lowest unit | lines 92.1 % (snoop), branches 93.0 % (registers); 98.9 % and 98.3 % over all units | ≥ 90 % | `make coverage` |
| cover points of the test plan hit by the top-level tests | 91 of 91 | every point | `make coverage` |
| planted faults (mutants) killed | 31 of 31 runnable rows; M15, M29, M33 and M45 proved equivalent, M14 and M42 waived with their reasons in `doc/mutants.rst` | every row killed, proved equivalent or waived | `make test`, `make formal` |
| cells, full build | 565,484 | | `make synth` |
| worst setup slack at 1,739 ps, slow corner, full build | −108.0 ps (184 endpoints) | ≥ 0 | `make synth` |
| router DRC violations and unrouted nets, layout build of `ehn_slice` | 0 and 0 | 0 | `make pnr-check` |
| worst setup and hold slack of the routed slice, extracted | WC +117.4 / +19.4 ps, BC +408.3 / +19.2 ps | ≥ 0 | `make pnr-check` |
| layout flow run time | 44.1 min on four threads, on a machine that other runs were using | | `make pnr` |
| routed netlist equal to the RTL | proved, in two steps by way of the netlist that the layout started from | yes | `make pnr-equiv` |
| gate-level reset of the synthesized `ehn_slice` from unknown values | every control output known, 16 credits on each inbound channel | pass | `make gate-level` |
| gate-level test `random` on the synthesized `ehn_slice` | pass after 41,882 cycles | pass | `make gate-level` |

The coverage and mutant figures come from the 186 top-level test runs and the mutant runs of the CI run
named under CI time. The throughput test also prints the pipe's stall counters. The layout is the whole
`ehn_slice` in the layout build, 619,917 cells and 162 macros on a die of 821.9 × 821.9 um, and
`doc/implementation.rst` gives its figures. Its netlist comes from `make synth-slice` in the same run.

## Known issues

Each line gives the issue and its reason.

- The grant order holds only within the queue of 96 owed credits. Three tests fail because more credits are
  owed than the queue holds, and credits counted past the queue are not granted in the order of their
  RetryAcks. `test-top-credit-fairness-floors` (floors 32, 32, 0 and 0, one class-1 requester with 48 requests
  and 47 class-0 requesters with four) has a longest wait of 142 grants, by a request with 105 credits owed
  ahead of it, against 48. In `test-top-retry-one-class-single` and `test-top-retry-classes-single` up to 6
  retried requests of one requester wait at once, and the longest waits are 257 grants (90 credits owed ahead)
  and 263 grants (119 owed ahead).
- `test-top-db-fix-waiting` and `test-top-db-fix-held` fail. They expect the corrected data-buffer rows of
  lines that are sent and kept, of atomic operands and of reads whose CompAck is held to be written back, but
  the slice frees those lines in the cycle after their last read, so the write-back is dropped as the
  specification says. The ports do not show which lines stay allocated.
- Setup timing of the full build misses 1,739 ps at the slow corner by 108.0 ps on 184 endpoints in the run of
  `make synth` on commit ae7c57f, which holds this release's RTL. The failing paths lie in the data buffer's
  inbound stage C into the snoop gather (35, worst −108.0 ps), the data buffer's write-back engine (115,
  −106.7 ps), the tag pipe from S3 into `s4_look_r` (32, −77.0 ps) and two of the snoop engine's queue counts
  (−26.8 ps). Release 1.3 gave −79.3 ps on 122 endpoints. The drain rule of this release changed a few gates of
  ingress, after which synthesis shaped the whole block anew and missed by 136.4 ps. Of two changes made to
  the paths that this exposed, the DVM slots' answer decode took the DVM slots off the list and was kept, and
  a registered decode of the data-buffer event for the snoop gather cleared that family but gave −136.9 ps for
  the block and was not kept. Synthesis times unbuffered nets under an ideal clock, and its layout estimate
  meets the clock by 14 ps. The routed layout build meets setup and hold at both corners.
  `doc/implementation.rst` gives every run.
- While a participant holds its Sync answer for its own requests, a drain takes and grants requests as outside
  one until the slot is free, so its length is set by how soon the participant's requests are served. With
  class floors that add up to the whole tracker, where a class of floor 0 holds one entry at a time, random
  runs with held Sync answers (a probe variant of `grant-probe`, not in the suite) saw drains of up to 55,375
  cycles. Each ended without a slot expiry or an error.
- The last run of `.ci/run` took 34 min 24 s on two cores, past the aim of half an hour.
- Two malformed snoop data answers are not refused. A DAT flit with a reserved opcode is written into the
  data-buffer line that its TxnID names without a check, and the second beat of a snoop data answer is
  counted without checking its data_id, so a node that sends the same beat twice ends its answer early. Both
  are protocol errors of the sender that the slice does not log.
- The DVM slots keep one note per node, generation and slot of a message owed to an expired use. A node that
  owes two late messages to the same slot and generation has only the first taken as a stray, and the second
  is counted for a later use of that slot and generation.
- The DVM proof is bounded at depth 12 with the watchdog off. Expiry and the notes are checked by the DVM
  unit testbench and the top-level tests only.
- The fault of finding D1 (DVMOps that hold tracker entries) was shown only in the DVM model, not on a copy of
  the RTL run against `test-top-dvm-sync-storm`, because it needs more than a one-line change of ingress.
