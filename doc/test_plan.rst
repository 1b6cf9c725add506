Test plan
=========

The slice is verified at its top level by a C++ harness around ``ehn_top`` (``dv/tb``), with requester, memory
and SRAM models, one transaction-level reference model and per-cycle invariant checks. The tag pipe, tracker and
snoop engine also have unit testbenches (``dv/unit``), and the shared modules one of their own. This page lists
the tests that exist and the cases planned for parts that are not built yet.

Top-level tests
---------------

Each test is a make target ``test-top-<name>`` with a fixed seed, and runs in ``make test``.

======================== =====================================================================================
Test                     What it covers
======================== =====================================================================================
random                   8 RN-F and 2 RN-I over lines that collide in SF sets, every flow of this build,
                         backpressure on every channel
hot                      16 RN-F and 4 RN-I on 6 lines with long delays on CompAck, snoop answers and write data
retry-one-class          the tracker held full by 48 requesters in one class, with the 48-grant bound
retry-classes            the same over four classes with floors of 2
credit-fairness-floors   floors 32, 32, 0 and 0 with alternating retirements (a known failure, see README)
sf-thrash                SF evictions and dirty back-invalidations through a full victim buffer
bi-wb                    a back-invalidation crossing a write-back from the same requester
snp-cu                   a snoop crossing that requester's own CleanUnique
reset                    reset in mid-traffic, and a request in the first cycle REQ credits return
rand-init                random values in every flop at start
errors                   unmapped, illegal and misrouted requests through the error flow
mem-errors               memory error responses and poison passed through, poisoned write data to memory
link-parity              header and data parity errors on inbound flits
sram-flips               single and double bit flips in the data buffer and SF arrays over 200,000 cycles
error-mode               a double-bit error in beat 1 only, in poison mode and in error mode
watchdog                 a memory read held past the watchdog limit, with other lines served meanwhile
drain                    the drain handshake under traffic and refused mode writes
sf-degrade               every request type to a line whose SF entry was lost, in a degraded set
registers                reset values, access rules and error records of the register block
======================== =====================================================================================

Planned cases
-------------

These cases belong to parts that are not built yet. Each becomes a directed test when its part lands.

============================================================ =====================================================
Case                                                         Part
============================================================ =====================================================
DMT reads with CompAck under load, with memif IDs reused     DMT
A tag double-bit error on a dirty SLC way, then a read of    SLC tag errors and fences
that line and of another line of the set
A DMT read and a partial DWT write in a fenced set return    SLC fences, DMT, DWT
or leave the data poisoned
Double-bit errors on a partial-write merge, on a read hit    SLC data, maintenance passes, scrubber
and found by the scrubber
A dropped snoop response, the watchdog expiry, traffic to    watchdog error completion and absorbing entries
the same line and to others, and a drain afterwards
A watchdog expiry after a DMT read or a forwarding snoop     watchdog error completion, DMT, DCT
has been sent: no error completion, and late data is not
taken as good
An exclusive store after an exclusive load that hit in the   exclusives
requester's own cache: the first store fails and sets the
slot, the retry passes
A lost back-invalidation response: the victim entry expires, victim-buffer absorbing records
its slot is freed, and drain completes
The counterexamples of the protocol and tag-pipe models      Murphi models
============================================================ =====================================================
