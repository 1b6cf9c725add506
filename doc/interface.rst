Elektrenai-HNF slice interface
==============================

The slice is the home node for the physical addresses that hash to it. It is the point of coherence and the
point of serialization for those lines: at most one transaction per line is active at a time, and every
decision about a line's state is taken in the tag pipe. Lines are 64 bytes and travel as two 32-byte beats.
This page specifies what you see at the ports and registers, fully enough to verify the slice from.

All types, field layouts and encodings named here are defined once in the package ``ehn_pkg``
(``rtl/ehn_pkg.sv``). The reference documents are cited by title and section. The protocol is the house's own
coherent hub protocol. It borrows node roles, channels, identifiers and acknowledgement rules from the AMBA 5
CHI Architecture Specification, but its flit layouts and encodings differ, and the product claims no AMBA CHI
compliance.

The slice runs on one clock, ``i_clk`` (575 MHz target), with one synchronous active-low reset, ``i_rst_n``.
The APB port uses the same clock. The mesh partner is reset together with the slice.

Parameters
----------

============ ============ ============ ===============================================
Parameter    Full build   Layout build Meaning
============ ============ ============ ===============================================
SLC_SETS     2048         256          system-cache sets (16 ways, 64-byte lines)
SF_SETS      4096         512          snoop-filter sets (16 ways)
============ ============ ============ ===============================================

Everything else is fixed: 32 caching requesters (RN-F), 16 I/O requesters (RN-I or RN-D), 64 tracker
entries, 8 victim-buffer entries, 64 data-buffer lines, 32 memory reads and 16 memory writes in flight, and
16 link credits per channel.

Ports
-----

================== ====== ============================================================================
Port               Dir    Description
================== ====== ============================================================================
i_clk              in     clock
i_rst_n            in     synchronous reset, active low
i_node_id          in     the slice's own node ID (7 bits), strap
i_slice_idx        in     the slice's index (4 bits) for the slice-hash check, strap
i_rxreq_flitv      in     inbound REQ flit valid
i_rxreq_flit       in     inbound REQ flit (``req_wire_t``)
o_rxreq_lcrdv      out    REQ credit return, one credit per cycle high
i_rxrsp_flitv      in     inbound RSP flit valid
i_rxrsp_flit       in     inbound RSP flit (``rsp_wire_t``)
o_rxrsp_lcrdv      out    RSP credit return
i_rxdat_flitv      in     inbound DAT flit valid
i_rxdat_flit       in     inbound DAT flit (``dat_wire_t``)
o_rxdat_lcrdv      out    DAT credit return
o_txreq_flitv      out    outbound REQ flit valid (to memory nodes)
o_txreq_flit       out    outbound REQ flit
i_txreq_lcrdv      in     REQ credit from the partner
o_txrsp_flitv      out    outbound RSP flit valid
o_txrsp_flit       out    outbound RSP flit
i_txrsp_lcrdv      in     RSP credit from the partner
o_txsnp_flitv      out    outbound SNP flit valid
o_txsnp_flit       out    outbound SNP flit
i_txsnp_lcrdv      in     SNP credit from the partner
o_txdat_flitv      out    outbound DAT flit valid
o_txdat_flit       out    outbound DAT flit
i_txdat_lcrdv      in     DAT credit from the partner
i_psel ... i_pprot in     APB4 requester side (12-bit byte address, 32-bit data)
o_prdata           out    APB4 read data
o_pready           out    APB4 ready
o_pslverr          out    APB4 error
o_err_irq          out    error interrupt, level
o_sf_*             out    SF RAM, 4 banks, single port, read data (i_sf_rdata) 1 cycle after the address
o_sfp_*            out    SF pLRU RAM, one read and one write port, read data (i_sfp_rdata) after 1 cycle
o_slct_*           out    SLC tag RAM, 4 banks, single port, read data (i_slct_rdata) after 1 cycle
o_slcp_*           out    SLC pLRU RAM, one read and one write port, read data (i_slcp_rdata) after 1 cycle
o_slcd_*           out    SLC data RAM, 4 banks, single port, read data (i_slcd_rdata) after 2 cycles
o_db_*             out    data-buffer RAM, 2 beat banks, one read and one write port, read data (i_db_rdata)
                          after 1 cycle
================== ====== ============================================================================

The RAM ports are plain synchronous RAM ports: ``ce`` (or ``re``/``we`` on the two-port arrays) and the
address are sampled at a rising edge, a write takes effect at that edge, and read data appears on the input
one cycle later (two for the SLC data banks) and is held until the next read. On the two-port arrays a read of
the row being written in the same cycle returns the old contents. The slice never reads and writes one bank of
a single-port array in the same cycle. The array formats are given under `Arrays`_.

Link layer
----------

Each of the seven channels is a credited link. A transmitter may send one flit per cycle while it holds a
credit, and every flit uses up one credit. The receiver returns one credit per cycle at most, by holding its
``lcrdv`` high for one cycle.

- The slice grants 16 credits on each inbound channel, one per cycle after reset ends. REQ credits are granted
  only after the array initialization walk has finished (see `Reset`_). The slice returns a credit each time
  it takes a flit out of its receive buffer, or drops one.
- Outbound, the slice sends only while it holds a credit from the partner. It starts with none after reset.
  The partner may return up to 16 credits per channel.
- Link RX and TX each add exactly one register. An inbound flit sampled in cycle 0 is decoded in cycle 1, and
  an outbound flit leaves in the cycle after the unit presents it.

Every flit carries one even parity bit per 64 bits of its payload. Chunk 0 covers payload bits 63:0, and so
on, and the last chunk covers the remaining bits. Parity bit ``i`` makes the XOR of chunk ``i`` and itself
zero. In a DAT flit the 256 data bits are the low four chunks, so each of them covers exactly one 64-bit
granule.

A parity error in a header chunk of any inbound flit drops the flit, returns its credit and logs a fatal link
error. A parity error only in a data chunk of a DAT flit delivers the flit with that granule poisoned and logs
an uncorrected link error. The slice generates parity on every outbound flit.

Flits
-----

The field layouts are the packed structures ``req_flit_t``, ``rsp_flit_t``, ``snp_flit_t`` and ``dat_flit_t``
of ``ehn_pkg``. The first field listed is the most significant. The wire types add the parity bits above the
payload. The wire widths are 122 bits (REQ), 51 (RSP), 95 (SNP) and 349 (DAT).

=========================== ==================================================================================
Field                       Meaning
=========================== ==================================================================================
qos                         QoS value. The slice's QoS class is qos[3:2].
tgt_id, src_id              target and source node IDs
txn_id                      transaction ID chosen by the sender of the request or snoop
return_nid, return_txn_id   REQ to memory: where memory returns data for a direct transfer
stash_nid, stash_nid_valid  REQ: stash target
opcode                      see the opcode tables
size                        log2 of the access size in bytes; 6 for whole-line requests
addr                        REQ: 48-bit physical address; SNP: address bits 47:3. DVMOp and SnpDVMOp:
                            the payload (see `DVM operations`_)
allow_retry                 REQ: 1 for a first attempt, 0 for a request sent with a P-credit
pcrd_type                   REQ, RSP: P-credit type, the QoS class (0 to 3) or DVM (4)
excl, lpid                  REQ: exclusive access and logical processor ID
exp_comp_ack                REQ: the requester will send CompAck
atomic_op                   REQ: operation of AtomicStore and AtomicLoad
resp_err                    OK 0, EXOK 1, DERR 2, NDERR 3
resp                        bit 2 is PassDirty, bits 1:0 the state: I 0, SC 1, UC or UD 2, SD 3
fwd_state                   RSP: state forwarded by a DCT snoop
data_pull                   RSP: the stash target asks for the line
dbid                        RSP, DAT: the data-buffer ID of the completer
fwd_nid, fwd_txn_id         SNP: where a forwarding snoop sends data
ret_to_src                  SNP: the snooped cache must return data to the slice if it holds the line
do_not_go_to_sd             SNP: not used by the slice, always 0
home_nid                    DAT: the slice's node ID in CompData
data_id                     DAT: beat number, 0 for bytes 31:0 of the line, 1 for bytes 63:32
poison                      DAT: one bit per 64-bit granule of the beat
be                          DAT: byte enables of the beat
data                        DAT: 256 data bits
=========================== ==================================================================================

Request opcodes (6 bits):

====== ======================== ====== ========================
Code   Opcode                   Code   Opcode
====== ======================== ====== ========================
0x01   ReadNoSnp                0x0f   WriteUniquePtl
0x02   ReadOnce                 0x10   WriteNoSnpFull
0x03   ReadClean                0x11   WriteNoSnpPtl
0x04   ReadShared               0x12   CleanShared
0x05   ReadNotSharedDirty       0x13   CleanInvalid
0x06   ReadUnique               0x14   MakeInvalid
0x07   CleanUnique              0x15   WriteUniquePtlStash
0x08   MakeUnique               0x16   WriteUniqueFullStash
0x09   Evict                    0x17   StashOnceUnique
0x0a   WriteBackFull            0x18   StashOnceShared
0x0b   WriteBackPtl             0x19   AtomicStore
0x0c   WriteCleanFull           0x1a   AtomicLoad
0x0d   WriteEvictFull           0x1b   AtomicSwap
0x0e   WriteUniqueFull          0x1c   AtomicCompare
                                0x1d   DVMOp
====== ======================== ====== ========================

Response opcodes (4 bits): CompAck 0x1, Comp 0x2, CompDBIDResp 0x3, DBIDResp 0x4, RetryAck 0x5, PCrdGrant 0x6,
ReadReceipt 0x7, SnpResp 0x8, SnpRespFwded 0x9, StashDone 0xa.

Snoop opcodes (5 bits): SnpOnce 0x01, SnpClean 0x02, SnpShared 0x03, SnpNotSharedDirty 0x04, SnpUnique 0x05,
SnpCleanShared 0x06, SnpCleanInvalid 0x07, SnpMakeInvalid 0x08, the forwarding and stash snoops 0x09 to
0x11 of ``snp_op_e``, and SnpDVMOp 0x12.

Data opcodes (4 bits): CompData 0x1, SnpRespData 0x2, SnpRespDataPtl 0x3, SnpRespDataFwded 0x4,
CopyBackWrData 0x5, NonCopyBackWrData 0x6.

Identifiers
-----------

Requesters are found by their node IDs. RN-F ``k`` (0 to 31) has node ID ``RNF_BASE + k``, and I/O requester
``j`` (0 to 15) has ``RNI_BASE + j``. Both bases are registers. A request from any other node ID is illegal.

The slice's own TxnIDs and DBIDs are 8 bits and name their owner:

=============== ===================================================================
Range           Owner
=============== ===================================================================
0x00 to 0x3f    tracker entry. Its DBIDs, the TxnIDs of its snoops and memory reads
0x40 to 0x4f    victim-buffer entry. Entry e (0 to 7) sends its back-invalidation snoops under
                0x40 + e or 0x48 + e
0x50 to 0x57    DVM slot. Its DBIDResp and its SnpDVMOp flits (see `Slots and IDs`_)
0x80 to 0x8f    memory-interface write slot. The TxnIDs of posted memory writes
=============== ===================================================================

Each victim-buffer entry has two TxnIDs. It uses one of them until an absorbing record takes it (see
`Victim-buffer watchdog`_), and then the other. An entry whose two TxnIDs are both held by records is not used
until you clear the records. A request that needs a victim-buffer entry while none can be used replays, and is
served once an entry frees or the records are cleared.

Every inbound RSP and DAT flit is routed by its TxnID alone. Write data carries the DBID given in the
CompDBIDResp or DBIDResp. A snoop response carries the snoop's TxnID. CompAck carries, in its TxnID field, the
DBID of the CompData or Comp that it answers. Memory data carries the TxnID of the memory read.

A requester may have up to 256 requests outstanding, each with its own TxnID.

Requests
--------

General rules
~~~~~~~~~~~~~

Every request is served coherently. ReadNoSnp is served as ReadOnce and WriteNoSnpFull and WriteNoSnpPtl as
WriteUniqueFull and WriteUniquePtl, so the slice snoops wherever the snoop filter says a cache may hold the
line. A requester that sends ReadNoSnp, ReadOnce, WriteUnique, WriteNoSnp, CleanInvalid or MakeInvalid must
not hold the line in its own cache. Snoops never go to the requester of the transaction.

A cache may drop a clean line (UC, UCE or SC to I) and may turn UC into UD on a store, both without telling
the slice. The snoop filter may therefore list a cache that no longer holds the line, which is allowed.
While a transaction's snoops are in flight, the snoop filter still lists the caches being snooped. Their
entries are updated by the transaction's result pass, once every snoop response has arrived.

CompAck follows the ``exp_comp_ack`` field. A requester sends CompAck exactly when its request had
``exp_comp_ack = 1``, after it has received the completion (CompData, both beats, or Comp).

======================================================== ===================================
Requests                                                 exp_comp_ack
======================================================== ===================================
ReadClean, ReadShared, ReadNotSharedDirty, ReadUnique,   must be 1
CleanUnique, MakeUnique
ReadNoSnp, ReadOnce, WriteUnique*, WriteNoSnp*,          0 or 1
the atomic requests, WriteUnique*Stash
WriteBack*, WriteClean*, WriteEvict*, Evict,             must be 0
CleanShared, CleanInvalid, MakeInvalid, StashOnce*
======================================================== ===================================

A request that breaks this table is illegal.

Whole-line requests have ``size = 6`` and an address aligned to 64 bytes. Partial writes (WriteUniquePtl,
WriteNoSnpPtl, WriteBackPtl) carry their bytes in the data flits' byte enables. The slice ignores ``size`` and
the low six address bits for line requests.

Legal requests by role:

- An RN-F may send every opcode of this page.
- An RN-I or RN-D may send ReadNoSnp, ReadOnce, WriteUniqueFull, WriteUniquePtl, WriteNoSnpFull,
  WriteNoSnpPtl, CleanShared, CleanInvalid, MakeInvalid, the atomic requests and the stash requests.

Exclusive requests are ReadClean, ReadShared, ReadNotSharedDirty and ReadNoSnp (exclusive loads), and
CleanUnique, WriteNoSnpFull and WriteNoSnpPtl (exclusive stores), with ``excl = 1`` from an RN-F. Any other
request with ``excl = 1``, and every exclusive request from an RN-I or RN-D, is illegal. A request
with an opcode that this page does not define is illegal and gets Comp with NDERR.

Caches use the states I, SC, SD, UC, UCE, UD and UDP. A cache enters UDP from UCE by writing some bytes of
the line, and it goes to UD once it has written all 64. A cache in UDP holds valid data only in the bytes that
it has written. It must not send Evict, WriteEvictFull, WriteCleanFull or WriteBackFull for the line, and it
writes the line back with WriteBackPtl, whose CopyBackWrData carries resp UD_PD and byte enables set for
exactly its valid bytes. In the resp field UDP is sent as UC, as UD is. The snoop filter lists a cache in UDP
as the unique owner.

Exclusive monitor and atomic operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The exclusive monitor is the point-of-coherence monitor of the slice. The atomic arithmetic runs in the slice's
near-data ALU.

The monitor has 64 slots, one per logical processor, numbered {RN-F index, ``lpid[0]``}. Each slot is empty or
holds one line. Reset empties every slot. Requests take effect in the slice's order, so two exclusive stores to
one line are decided one after the other.

- An exclusive read sets its slot to the line. The line the slot held before is forgotten, and no other slot
  changes.
- An exclusive store passes with EXOK when its slot holds the line. Every other slot holding the line is
  emptied, and the storer's own slot keeps it.
- An exclusive store whose slot does not hold the line fails, completes without EXOK, and sets its own slot to
  the line, so that a retry passes unless another store or a grant of unique ownership empties the slot first.
  No other slot and no cache is changed.
- Every other store that reaches the slice (WriteUnique, WriteNoSnp, the stash writes and the atomics) and every
  grant of unique ownership (ReadUnique, a non-exclusive CleanUnique, MakeUnique, the slice's own ownership for
  an atomic, StashOnceUnique with a valid target, whether or not it pulls) empties every slot holding the
  line. Copy-backs and evictions change no slot.
- A read that grants UC or UD (from memory or the SLC with no other holder, an owner's dirty data passed
  with UD_PD, or a forwarded UC or UD_PD) is a grant of unique ownership too, because its requester may then
  write the line without a further request. It empties every other slot holding the line. The protocol
  model found this rule. A stash data pull that grants UC or UD_PD empties every slot holding the line.

The monitor's outcome shows in the completion:

========================= ===========================================================================
Exclusive request         Completion
========================= ===========================================================================
exclusive load            the flow of the non-exclusive request, with RespErr EXOK on CompData
CleanUnique, passed       the CleanUnique flow, Comp UC with EXOK
CleanUnique, failed       no snoop and no change to the snoop filter. Comp SC with OK, and the
                          requester keeps the state it holds
WriteNoSnp, passed        the WriteNoSnp flow, with EXOK on CompDBIDResp
WriteNoSnp, failed        no snoop and no change to the snoop filter. CompDBIDResp with OK, the data
                          is accepted and dropped, and memory and the SLC are not written
========================= ===========================================================================

The slice decides an exclusive store when the request is at the head of its line's chain, so the outcome
already holds when its request pass decides the flow. A poisoned or DERR data response to an exclusive load
carries DERR instead of EXOK, and the slot is still set.

Atomic operations are little-endian and naturally aligned, so an operand never crosses a 32-byte beat.
AtomicStore, AtomicLoad and AtomicSwap take 1, 2, 4 or 8 bytes, and AtomicCompare takes 2, 4, 8 or 16 bytes of
outbound data, half of it the compare value and half the swap value. The operand sits in the data beat at the
bytes its address names, and the byte enables must be exactly those bytes. For AtomicCompare the address must
be aligned to half the size, the compare value sits at the address and the swap value in the other half of the
size-aligned window. Only the bytes at the address change, and they are written even when a compare does not
match. AtomicLoad, AtomicSwap and AtomicCompare return the old value of the bytes at the address (for AtomicCompare
the compare half) in place in their CompData, with every other byte zero. A poisoned old
granule, operand granule or (for a matching compare) swap granule poisons the result granule and the response
carries RespErr DERR. A full 8-byte AtomicSwap takes only the swap value's poison into the new granule. A
request with an illegal size, alignment or byte enables changes nothing and completes with NDERR. The CHI
protocol overview lists the four atomic types (section "Atomic access") but gives no data placement, so these
placement rules are the house's own.

Snoop filter states
~~~~~~~~~~~~~~~~~~~

The snoop filter keeps, for every line that a cache may hold, a presence vector over the 32 RN-Fs and, where
one exists, an owner.

=============== ====================================================================================
State           Meaning
=============== ====================================================================================
invalid         no cache holds the line
shared          the listed caches hold the line in SC, and memory is up to date
unique          one listed cache (the owner) may hold the line in any state, dirty or partly dirty included
owned-shared    the owner holds the line in SD, the other listed caches hold it in SC
=============== ====================================================================================

The slice takes data from memory only when no cache can hold the line dirty, or after the owner has been
snooped and has returned no data.

Degraded sets and broadcast
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A set whose snoop-filter entry was lost to a double-bit error is degraded (see `Errors`_). In a degraded set,
and everywhere while whole-filter broadcast is selected, the slice does not trust the snoop filter for the
line. Every flow that would snoop a listed holder, read memory or complete without a snoop instead snoops all
32 RN-Fs except the requester, with ``ret_to_src = 1`` to every target wherever the flow needs data. It reads
memory only after the gather has returned no data or partial data (which memory then completes), never in
parallel with the snoops. Because at most one cache
can hold the line dirty, every data response carries the same value, and the slice uses the first. The entry is
then rebuilt from the responses. The caches listed as keeping the line are exactly those whose response state
is not I. The owner is the cache whose response, with or without data, left it in UC, UD, UDP or SD, or the
requester granted PassDirty. A cache whose data response was SC is never named owner, and a cache that passed
its dirty data and ended in I is not listed. A lone cache that kept the line and answered without data is
named owner, because the slice does not tell SnpResp UC from SnpResp SC. Evict and the copy-backs in a degraded set follow the data flit's own state: a
copy-back whose data carries PassDirty is written to memory even when its requester is not listed. A failed
exclusive store and a stash request whose target is not valid snoop no cache there either, and change the entry
only as they do in any other set.

The snoop filter is not exact in a degraded set. Degraded sets stay degraded until reset, or until you clear
them through the register block after flushing the caches.

Snoops and legal responses
~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice asks for data (``ret_to_src = 1``) only from the owner. A snooped cache that holds the line and was
asked for data answers with SnpRespData and its final state. A cache that does not hold the line answers
SnpResp with resp I. The slice accepts only the responses below. Each data response is two beats, which may
arrive in either order and interleaved with the beats of other snooped caches.

================= ============================================================================================
Snoop             Legal responses
================= ============================================================================================
SnpOnce           The owner keeps its state and its dirtiness: SnpRespData with resp UC, UD (sent as UC),
                  SC or SD, never PassDirty. SnpResp I if it dropped a clean copy.
SnpClean          A dirty owner keeps the line as SD: SnpRespData SD. A clean owner: SnpRespData SC or I.
                  Never PassDirty.
SnpShared,        As SnpClean, and a dirty owner may instead pass the dirty data and invalidate:
SnpNotSharedDirty SnpRespData I_PD.
SnpUnique         Every holder ends I. The owner returns SnpRespData I (clean) or I_PD (dirty). Others
                  answer SnpResp I.
SnpCleanInvalid   Every holder ends I. A dirty holder returns SnpRespData I_PD, others SnpResp I.
SnpCleanShared    The owner keeps a clean copy: SnpRespData UC_PD or SC_PD when dirty (sent with resp
                  UC or SC and PassDirty), SnpResp UC, SC or I when clean.
SnpMakeInvalid    Every holder ends I and discards dirty data. SnpResp I only.
SnpUniqueStash,   Sent only to a stash target. SnpResp with the target's own state, unchanged, and
SnpStashUnique,   ``data_pull`` (see `Stash requests`_). A target in UDP answers SnpResp UC with
SnpStashShared    ``data_pull = 0``.
================= ============================================================================================

A cache in UCE holds no data. It answers every snoop as a cache that does not hold the line, with SnpResp I,
and ends in I.

An owner in UDP answers with SnpRespDataPtl, two beats whose byte enables mark its valid bytes (a beat may
have none), in place of SnpRespData:

================= ============================================================================================
Snoop             Legal response of an owner in UDP
================= ============================================================================================
SnpOnce           SnpRespDataPtl UC. The owner keeps the line in UDP.
SnpClean          SnpRespDataPtl I_PD. The owner passes its dirty bytes and invalidates.
SnpShared         as SnpClean
SnpNotSharedDirty as SnpClean
SnpUnique         as SnpClean
SnpCleanInvalid   as SnpClean
SnpCleanShared    as SnpClean
SnpMakeInvalid    SnpResp I. The owner discards its bytes.
================= ============================================================================================

An owner in UDP never forwards. It answers a forwarding snoop as the snoop that the forwarding one extends
(SnpOnceFwd as SnpOnce, the others with SnpRespDataPtl I_PD), and the slice serves the request itself with
CompData. No SnpRespFwded follows. A CleanUnique that meets an owner in UDP (possible only when the
requester's listing is stale) completes the line first, as CleanInvalid does.

Partial snoop data
~~~~~~~~~~~~~~~~~~

The slice completes a line from SnpRespDataPtl before it uses it. The bytes that the snoop data does not enable
come from the SLC on a hit, otherwise from memory, and the snoop data's bytes win whatever the order of
arrival. On an SLC hit the snoop bytes are merged into the SLC line (which becomes dirty) and the line is then
read back. On a miss memory fills the line under the snoop bytes. A granule is poisoned when any source of its bytes marks it poisoned. RespErr is the worse of the
errors of the sources that supplied bytes of the line, so a memory beat whose bytes are all overwritten by
snoop data adds no error. The flow then goes on as if the owner had answered SnpRespData with the same resp and the
completed line, with these differences:

- ReadClean (SnpClean or SnpCleanFwd to an owner in UDP): the snoop bytes are written home first, merged into
  the SLC line on a hit, otherwise as a partial memory write under their byte enables, and the line is then
  read back (the read may allocate by the group's read policy). The requester gets CompData UC, or SC when
  another cache is listed.
- ReadNoSnp and ReadOnce (SnpRespDataPtl UC): CompData I from the completed line. The owner stays listed as the
  unique owner. Memory is not written.
- WriteUniquePtl, WriteNoSnpPtl and WriteUniquePtlStash may use the snoop data without completing it, as for
  dirty SnpRespData, with the union of the byte enables. The requester's bytes still win over the snoop
  data's. CleanShared and CleanInvalid complete the line first, so memory gets the whole line. An owner in
  UDP that answers SnpCleanShared ends in I and is removed from the presence vector.

The owner's WriteBackPtl of a UDP line is served as in `Flows`_: merged into the SLC line on a hit, otherwise
a partial write to memory under its byte enables.

A response that is not in this table, one from a node that was not snooped, or a further answer from a node
that has already answered, is a protocol error. It is logged and dropped, and the gather goes on waiting for a
legal answer from that target.

Flows
~~~~~

Each flow below lists the messages in order, except that the CompDBIDResp of a WriteUnique or WriteNoSnp
(full or partial) may leave before its snoops are sent or answered. That response orders the write against
later requests to the line, not against copies that other caches hold until they answer. *Snoop* means one
SNP flit to each target, in increasing RN-F index. The granted state is the resp field of CompData or Comp.
Where a flow reads memory, an SLC hit serves the data instead (see `System-level cache`_), and where a flow
writes memory, an SLC hit is updated instead.

``ReadNoSnp``, ``ReadOnce``
  With an owner listed, SnpOnce to the owner. If it returns data, CompData I from that data. Otherwise, or
  with no owner listed, a memory read and CompData I from memory. CompAck if requested. An owner that answered
  I is removed from the presence vector. An owner that answers SnpOnce or SnpOnceFwd with a valid state keeps
  its listing and its owner mark. A listing of the requester is removed, with its owner mark.

``ReadClean``, ``ReadShared``, ``ReadNotSharedDirty``
  Snoop-filter miss: a snoop-filter entry is allocated (see `Snoop-filter evictions`_), memory read,
  CompData UC. Shared: the requester is added, memory read, CompData SC. Owner listed: a snoop to the
  owner with ``ret_to_src = 1``. It is SnpClean for ReadClean and for any read of an owned-shared line, and
  SnpShared or SnpNotSharedDirty for ReadShared or ReadNotSharedDirty of a unique line, so an owner can pass
  dirty data only when it is the only holder. The result decides the grant:

  ========================= ===================================================================
  Owner's answer            Grant to the requester
  ========================= ===================================================================
  SnpRespData SC or SD      CompData SC from the snoop data
  SnpRespData I             CompData UC if no other cache is listed, else SC
  SnpRespData I_PD          CompData UD_PD (ReadShared and ReadNotSharedDirty only)
  SnpResp I (no data)       memory read, then CompData UC if no other cache is listed, else SC
  ========================= ===================================================================

  The requester then sends CompAck.

``ReadUnique``
  Miss: allocate, memory read, CompData UC. Shared: SnpUnique to every other listed cache, and a memory
  read at the same time, then CompData UC once both have finished. Owner listed: SnpUnique to every other
  listed cache with ``ret_to_src = 1`` for the owner. Data I gives CompData UC from it, data I_PD gives
  CompData UD_PD, and no data gives a memory read and CompData UC. The requester becomes the only holder.
  CompAck follows.

``CleanUnique``
  SnpCleanInvalid to every other listed cache. Dirty data returned is written to memory. Then Comp UC, and
  the requester becomes the only holder and owner, even if a crossing snoop has taken its copy in the
  meantime. Such a requester holds the line in UCE, or drops it to I, and the snoop filter lists it either
  way, which is allowed. CompAck follows.

``MakeUnique``
  SnpMakeInvalid to every other listed cache, then Comp UC. The requester becomes the only holder. CompAck
  follows. The requester must write all 64 bytes of the line and ends in UD. It never enters UDP from
  MakeUnique, because the bytes that it does not write were discarded by the other caches.

``Evict``
  The requester is removed from the presence vector (and as owner). Comp I. No snoop, no CompAck.

``WriteBackFull``, ``WriteBackPtl``, ``WriteCleanFull``, ``WriteEvictFull``
  CompDBIDResp with DBID = the tracker entry. The requester sends CopyBackWrData (two beats) whose resp is
  the state it still holds: UD_PD or SD_PD for dirty data, UC or SC for clean data, I when a crossing snoop
  has taken the line. If the requester was still listed when the request was served and the data carries
  PassDirty, the data is written to memory (WriteBackPtl as a partial write under its byte enables).
  Otherwise the data is dropped. WriteBack and WriteEvict remove the requester from the snoop filter.
  WriteClean keeps it as a clean holder (an owner in SD becomes a sharer in SC, and the entry becomes
  shared). In this build WriteEvictFull data is clean and always dropped.

``WriteUniqueFull``, ``WriteNoSnpFull``
  SnpMakeInvalid to every listed cache. CompDBIDResp. NonCopyBackWrData (two beats, byte enables all set),
  written to memory as a full line. The snoop filter entry becomes invalid. CompAck if requested.

``WriteUniquePtl``, ``WriteNoSnpPtl``
  SnpCleanInvalid to every listed cache (``ret_to_src = 0``, a dirty holder returns its data). CompDBIDResp.
  NonCopyBackWrData with byte enables. Dirty snoop data is merged under the requester's bytes (the
  requester's bytes win, whatever the arrival order), and the result is written to memory with the byte
  enables of every byte held (the union of the requester's bytes and the snoop data's). The entry becomes
  invalid. CompAck if requested.

``CleanShared``
  With an owner listed, SnpCleanShared to the owner. Dirty data returned is written to memory, and the
  owner stays listed as a clean holder and keeps the owner mark unless other caches are listed. Comp I. The
  requester's own state is unchanged.

``CleanInvalid``
  SnpCleanInvalid to every other listed cache. Dirty data is written to memory. The entry becomes invalid.
  Comp I.

``MakeInvalid``
  SnpMakeInvalid to every other listed cache. The entry becomes invalid. Comp I.

``AtomicStore``, ``AtomicLoad``, ``AtomicSwap``, ``AtomicCompare``
  The requester must not hold the line, and a listing of it is dropped. DBIDResp with DBID = the tracker
  entry. SnpUnique to every other listed cache, with ``ret_to_src = 1`` for the owner, and a memory read (or
  SLC hit) in parallel when no owner is listed, or after the owner has returned no data. The requester sends
  one NonCopyBackWrData beat (``data_id`` = address bit 5) with the operand bytes. Once the line and the
  operand are both in, the ALU computes the new line. AtomicLoad, AtomicSwap and AtomicCompare then get
  CompData I whose beat ``data_id`` holds the old value at the operand's bytes and zero elsewhere, and whose
  other beat is zero. AtomicStore gets Comp I. The new line is written to the SLC when the line hits there
  (it becomes dirty), otherwise to memory as a full-line write. The snoop-filter entry becomes invalid and
  every monitor slot holding the line is emptied. A request whose size, alignment or byte enables break the
  rules above changes no byte of the line and completes with NDERR. The line is still written back, so dirty
  data taken from the owner is kept.

Rules settled by the protocol model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Murphi model of the protocol (``doc/models.rst``) needed the rules below. They hold for the flows above.

- A copy-back's requester leaves the snoop filter when the request is served, while the line stays locked until
  its data arrives (see `Snoop-filter evictions`_ for the exactness exception). The model keeps the requester
  listed until the data arrives instead. Both give the same outcome, because no other request to the line is
  served in between.
- After WriteCleanFull the requester keeps the owner mark unless other caches are listed. Only an SD owner
  with sharers becomes a plain sharer.
- CompData for ReadUnique, and Comp for CleanUnique and MakeUnique, leave only after every snoop response has
  arrived. A memory read may run in parallel with the snoops where the flows above say so.
- Only a cache that is the only holder may pass dirty data on SnpShared or SnpNotSharedDirty. An SD owner with
  sharers is snooped with SnpClean and keeps SD.
- A requester that receives PCrdGrant before the RetryAck it answers keeps the credit and uses it once the
  RetryAck has arrived.
- A ReadOnce served from an owner that keeps its copy is ordered at the owner's snoop response. The owner may
  write the line again before the CompData reaches the requester.
- WriteCleanFull data is a snapshot. The requester may write the line again before memory is written, so
  memory can be older than a dirty owner's copy.
- A read from a cache that the snoop filter lists as a holder drops that listing first, because the
  requester reads from I and the listing is stale. The snoop is chosen from the entry before the listing is
  dropped, so an owned-shared line whose only sharer is the requester still gets SnpClean or SnpCleanFwd. An
  SD owner left without sharers stays listed as the owner.
- The owner mark means that the owner may hold the line dirty. An SD owner whose sharers have all gone keeps
  the mark, because the snoop filter cannot tell SD from UD.

The model's rules for DCT and stash are recorded in ``doc/models.rst``. The stash flows below follow them.

Stash requests
~~~~~~~~~~~~~~

A stash request names a target cache in ``stash_nid``. The target is valid when ``stash_nid_valid = 1``,
``stash_nid`` is the node ID of an RN-F other than the requester, and that RN-F's bit of ``STASH_EN`` is set.
With a valid target the slice offers the line to the target with a stash snoop after it has done what the
request asks of every other cache. The snoop's TxnID is the tracker entry, its ``ret_to_src`` is 0, and no
data is sent with it. The target answers SnpResp with its own state, unchanged, and sets ``data_pull`` to
ask for the line. A target that holds the line, or has a request of its own to the line outstanding, must
answer with ``data_pull = 0``. Any other target may choose. A target that answered ``data_pull = 1`` sends no
request to the line until the pull's CompData has arrived.

On a data pull the slice sends two CompData beats to the target with TxnID and DBID = the tracker entry,
``home_nid`` = the slice and the state below, and the target answers with CompAck (TxnID = the tracker entry).
The target tells this CompData from the CompData of a request of its own by TxnID = DBID = the TxnID of the
stash snoop that it answered with ``data_pull = 1``. CompData for its own request carries the DBID of another
tracker entry, which differs while the pull's entry is live. The entry retires after that CompAck and, where
the requester asked for one, the requester's CompAck. A refusal, and a request whose target is not valid, fall
back to the SLC: the line that the slice holds is allocated like copy-back data of the requester's group
(dirty data as dirty, clean data as clean), so it is skipped when that group's policy is none. A hit updates
the SLC line. Dirty data that is not allocated is written to memory, and clean data that is not allocated is
dropped.

The snoop filter lists the target from the request pass, so a data pull never leaves the target unlisted.
Until the stash snoop has been answered, the entry can therefore list the target beside a unique owner. A
refusal then lists the target by the state of its answer (removed when it answered I). A refusing target that
keeps SC is named owner when the request has invalidated every other holder, and stays a sharer otherwise.
A target granted UC or UD_PD is listed as the only holder and the owner. No request uses DCT, DMT or DWT.

============================ ======================================================================
Request                      Flow with a valid target
============================ ======================================================================
WriteUniqueFullStash         As WriteUniqueFull: SnpMakeInvalid to every listed cache, CompDBIDResp,
                             NonCopyBackWrData. Then SnpUniqueStash to the target. A data pull gets
                             CompData UD_PD, the target becomes the only holder and owner, memory is
                             not written and the SLC keeps no older copy.
WriteUniquePtlStash          As WriteUniquePtl: SnpCleanInvalid to every listed cache, the owner with
                             ``ret_to_src = 1``, CompDBIDResp, NonCopyBackWrData. Then SnpUniqueStash
                             to the target. When the owner returns no dirty data, the rest of the line
                             is read from the SLC or memory and merged under the requester's bytes.
                             The order of the read and the stash snoop is free. A data pull is served
                             as for WriteUniqueFullStash. After a refusal, the requester's bytes may
                             be written to memory as a partial write without the read. With partial
                             dirty snoop data (SnpRespDataPtl) the stash part is dropped, and the
                             bytes held are written to memory as a partial write.
StashOnceShared              Comp I to the requester at once. An owner other than the target gets the
                             snoop that ReadShared would send it (SnpShared, or SnpClean when other
                             caches are listed) with ``ret_to_src = 1``. Dirty data that it passes is
                             written to memory (or the SLC) before the offer, and the line may then be
                             read back from there for the offer. Without snoop data the line is read
                             from the SLC or memory, before or while SnpStashShared goes to the target
                             (the order of the read and the stash snoop is free). A data pull gets
                             CompData SC, or UC when no other cache is listed, and the target is added.
StashOnceUnique              Comp I to the requester at once. Every listed cache but the target gets
                             SnpUnique, the owner with ``ret_to_src = 1``. Dirty data is written to
                             memory (or the SLC). The line may then be read back from there for the
                             offer. After every answer, SnpStashUnique to the target.
                             Without snoop data the line is read from the SLC or memory, before or
                             while the stash snoop goes out. A data pull gets CompData UC and
                             the target becomes the only holder.
============================ ======================================================================

With a target that is not valid the stash part is dropped. WriteUniqueFullStash is served as
WriteUniqueFull and WriteUniquePtlStash as WriteUniquePtl, except that neither uses DWT and the full line of
WriteUniqueFullStash is allocated as above. StashOnceShared and StashOnceUnique get Comp I at once and snoop
no cache. When the SLC misses and no owner is listed, the slice reads the line from memory and allocates it
as clean data of the requester's group.

A stash request may come from an RN-F or an I/O requester. StashOnceShared and StashOnceUnique must have
``exp_comp_ack = 0``, and their requester must not hold the line. A listing of the requester is dropped at the
request pass, and the requester is never snooped. A data pull that grants UC or UD_PD empties every exclusive-
monitor slot that holds the line, because the target may then write it without a request. A stash snoop answer
other than SnpResp, or one with ``data_pull = 1`` and a state other than I, is a protocol error.

Direct transfers
~~~~~~~~~~~~~~~~

Direct transfers let data bypass the slice. Each is switched by its bit of ``DIRECT_CTRL`` (``DCT_EN``,
``DMT_EN``, ``DWT_EN``), which changes only in the drained state. None is used for a line in a fenced SLC set or
while the whole SLC is fenced, in a degraded set or while whole-filter broadcast is selected, for an exclusive
or atomic request, or in the error flow.

*DCT.* Where a read's flow snoops a listed owner other than the requester with ``ret_to_src = 1``, and no other
cache is snooped, the slice sends a forwarding snoop instead. So ReadUnique uses DCT only when the owner is the
only other listed holder.

============================== ================================================================
Request                        Forwarding snoop to the owner
============================== ================================================================
ReadNoSnp, ReadOnce            SnpOnceFwd
ReadClean                      SnpCleanFwd
ReadShared, ReadNotSharedDirty SnpSharedFwd or SnpNotSharedDirtyFwd when the line is unique,
                               SnpCleanFwd when it is owned-shared
ReadUnique                     SnpUniqueFwd
============================== ================================================================

The snoop's TxnID is the tracker entry, ``fwd_nid`` the requester's node ID and ``fwd_txn_id`` its TxnID. An
owner that holds the line forwards it: it sends two CompData beats to ``fwd_nid`` with TxnID = ``fwd_txn_id``,
DBID = the snoop's TxnID, ``home_nid`` = the slice and resp = the forwarded state, and answers the slice with
SnpRespFwded, resp = its own final state and ``fwd_state`` = the forwarded state. An owner that no longer holds
the line answers SnpResp I, and the slice then serves the request itself as for an owner that returned no data.

================= ==============================================================================
Snoop             Legal SnpRespFwded (owner's final state, forwarded state)
================= ==============================================================================
SnpOnceFwd        (UC, I), (SC, I), (SD, I). A UD owner keeps UD and answers SD
SnpCleanFwd       (SD, SC) from a dirty owner, (SC, SC) or (I, SC) from a clean one
SnpSharedFwd,     as SnpCleanFwd, and a UD owner that is the only holder may instead pass the
SnpNotSharedDirty dirty line and invalidate: (I, UD_PD). A UC owner may answer (I, UC)
Fwd
SnpUniqueFwd      (I, UC) from a clean owner, (I, UD_PD) from a dirty one
================= ==============================================================================

The slice sends no completion for a forwarded read. It updates the snoop filter from SnpRespFwded (the owner by
its final state, the requester by the forwarded state, which is not listed for a forwarded I) and retires
after SnpRespFwded and, where it was asked for, the requester's CompAck, whose TxnID is the tracker entry.

*DMT.* A read that takes its data from memory uses DMT when the SLC misses, the data is not allocated in the
SLC, no snoop of the request is outstanding, and the grant is UC (a read from an RN-F with no other cache
listed) or I (ReadNoSnp, ReadOnce). The memory read carries the tracker entry as TxnID, ``return_nid`` = the
requester's node ID and ``return_txn_id`` = its TxnID. Memory sends two CompData beats with resp UC to
``return_nid``, TxnID = ``return_txn_id``, DBID = the read's TxnID and ``home_nid`` = the slice, with its own
RespErr and poison, and sends ReadReceipt with the read's TxnID to the slice. The requester of ReadNoSnp or
ReadOnce takes resp UC as I. Memory returns the data as it was when it sent ReadReceipt. The slice retires
the entry after ReadReceipt and, where it was asked for, the requester's CompAck (TxnID = the tracker entry).
A read whose ``return_nid`` is the slice's own node ID is not direct.

*DWT.* WriteUniqueFull and WriteNoSnpFull, and WriteUniquePtl and WriteNoSnpPtl with no owner listed, use DWT
when the SLC misses and the data is not allocated in the SLC. The slice sends no DBIDResp. Its memory write
(WriteNoSnpFull or WriteNoSnpPtl) carries the tracker entry as TxnID, ``return_nid`` = the requester's node
ID and ``return_txn_id`` = its TxnID. Memory sends DBIDResp to the requester (TxnID = ``return_txn_id``,
DBID = memory's), the requester sends its NonCopyBackWrData to the memory node with TxnID = that DBID, and
memory sends Comp with the write's TxnID to the slice once the data is written. After that Comp and every snoop
answer, the slice sends Comp I to the requester with DBID = the tracker entry, and the CompAck follows if it
was asked for. Poisoned write data reaches memory unchanged.

Memory operations to a line keep the order of `Memory side`_ whether direct or not: a direct read has
completed at its ReadReceipt, a direct write at its Comp.

Error flow
~~~~~~~~~~

A request with an unmapped address, a slice-hash mismatch (when the check is enabled), an illegal opcode or
field, or an unknown source ID takes a tracker entry like any other request, but it does not touch the line
and waits for no other request to the line.

========================= ================================================================================
Request                   Completion
========================= ================================================================================
reads                     CompData, both beats zero, resp I, RespErr NDERR
writes                    CompDBIDResp with NDERR. The data flits are accepted and dropped
AtomicStore               CompDBIDResp with NDERR. The one data beat is accepted and dropped
AtomicLoad, AtomicSwap,   DBIDResp with NDERR, then, once the one data beat has arrived, CompData with both
AtomicCompare             beats zero, resp I, RespErr NDERR
dataless requests         Comp I with NDERR
illegal DVMOp             DBIDResp with DBID = the tracker entry (RespErr OK), then Comp I with NDERR as a
                          separate response, never CompDBIDResp. Its single NonCopyBackWrData beat is accepted
                          and dropped. Comp may leave before the beat. The entry is freed once the beat has
                          arrived and both responses have left
========================= ================================================================================

CompAck is awaited when the request asked for it, except for a DVMOp, which takes none. The error is logged in the request error record.

Retry and protocol credits
--------------------------

The tracker has 64 entries shared by four QoS classes. Each class ``c`` has a floor register ``FLOOR[c]``.
Let ``occ[c]`` be the entries held by class ``c``, ``resv[c]`` the P-credits granted to class ``c`` and not yet
used, ``free`` the entries neither held nor reserved, and ``need`` the sum over all classes of
``max(0, FLOOR[c] - occ[c] - resv[c])``.

- A request with ``allow_retry = 0`` uses a P-credit of its ``pcrd_type`` and is always accepted. Sending one
  without a credit is a protocol error.
- A request with ``allow_retry = 1`` of class ``k`` is accepted when ``free > 0`` and either
  ``occ[k] + resv[k] < FLOOR[k]`` or ``free > need``. When the floors add up to 64 or more, a class whose
  floor is 0 is also accepted while ``occ[k] + resv[k] = 0``, because ``free > need`` would otherwise never
  hold for it. Otherwise the slice sends RetryAck with ``pcrd_type = k`` and owes the requester one credit
  of class ``k``.
- The slice keeps its owed credits in a queue, one element per RetryAck, in the order the RetryAcks were
  sent. PCrdGrant gives a free entry to an owed credit of a class that may take it by the rule above, and
  the entry is then reserved for that class. Which credit gets it, and when, is described below.
- The requester then resends the request with ``allow_retry = 0`` and the granted ``pcrd_type``. It may use a
  credit for any request of that class.

Each credit in the queue may be passed by a limited number of grants. A credit whose RetryAck is sent while
``n`` credits are queued may be passed ``47 - n`` times, and never when ``n`` is 47 or more. A credit that
waited outside the queue (see below) counts the credits queued when it enters, before any grant in that cycle.
A grant to a credit passes every credit ahead of it in the queue and uses one pass of each. The grant goes to
the oldest credit whose class may take the free entry, among the credits up to and including the first one
that has no pass left (or among all of them while each has a pass left). When none of those may take the
entry, no PCrdGrant is sent until one of them can, even if a credit further back could take it.

Credits of one class are therefore granted in the order of their RetryAcks, and so are the credits of all
classes while every class may take the free entry, as with no floors set. A retried request whose credit is
queued when its RetryAck is sent gets it within 48 grants, or one grant more than the credits owed ahead of it
where that is more, whether floors are set or not.

Grants take free entries ahead of new requests. A new request with ``allow_retry = 1`` is held, neither
accepted nor retried, while a PCrdGrant can be sent. While none can be sent, because no credit is owed or
because the grant is held back as above, the request is accepted when its class may take the free entry by the
rule above and retried when it may not. New requests of classes that may take entries are still accepted while
a held credit waits. They take no PCrdGrant and use no pass of any credit.

The queue holds 96 credits, and the last four places are kept for a class that has no credit queued. A credit
owed while the other 92 places are full, or while credits wait outside the queue, is counted for its
(requester, class) pair outside the queue. Those credits enter the queue one at a time as places free, and the
pairs take turns. The first credit of a class with none queued goes ahead of the others. No credit waits for
good, but beyond the queue the order is not that of the RetryAcks.

While ``DRAIN_REQ`` is set and every DVM slot is free, ingress takes no request from the REQ link, so requests
wait in its receive buffer, and no class PCrdGrant is sent. A request already in decode when the drain begins,
or when the last live slot is freed, is decided by the drain rule: a new request with ``allow_retry = 1`` is
retried while the class of any credit in the queue may take the free entry, or while its own class may not,
and is accepted otherwise. While ``DRAIN_REQ`` is set and a DVM slot is live, ingress takes and decides
requests and grants class credits exactly as outside a drain, because a participant may hold its Sync answer
until its own requests have completed. A slot counts as live from the cycle after ingress gives a DVMOp the
slot until the cycle after the slot is freed, which follows its Comp. DVMOps follow the drain rule given under
`DVM credits`_.

The slice recounts ``need`` in the cycle after the drain request clears. After a drain in which no DVM slot was
live, the first class PCrdGrant leaves on RSP no earlier than the fifth cycle after the APB access phase of the
write that clears ``DRAIN_REQ``. The first DVM PCrdGrant after a drain leaves no earlier than the fourth cycle
after that access phase.

Requests, RetryAck and PCrdGrant have no ordering between different requesters. RetryAck for a request is sent
before any PCrdGrant that answers it.

Ordering and conflicts
----------------------

========================================= ========================================================================
Case                                      Outcome
========================================= ========================================================================
two requests to one line                  served one at a time, in the order the slice accepted them. The second
                                          waits until the first has retired (after its CompAck if it has one), so
                                          a snoop for the second is never sent before the first's CompAck
requests to different lines               order free
snoop crossing a copy-back from the       the copy-back waits behind the snooping transaction. The requester
snooped requester                         answers the snoop from its current state, then sends its
                                          CopyBackWrData with the state left (I if the snoop took the line), and
                                          the slice drops data that is not dirty or whose requester is no longer
                                          listed
snoop crossing the requester's own        the CleanUnique waits behind the snooping transaction, then completes
CleanUnique                               with Comp UC (see CleanUnique)
back-invalidation crossing a write-back   the write-back waits until the victim entry has finished. The requester
from the same requester                   answers SnpCleanInvalid with its dirty data (I_PD), which goes to
                                          memory, and its later CopyBackWrData (resp I) is dropped
full tracker                              RetryAck and P-credits, see `Retry and protocol credits`_
full victim buffer, data buffer or        the request pass that needs the resource takes none of them and is
memory queue                              replayed when the resource frees. The oldest waiting request gets the
                                          first freed resource. A request that lacks several resources waits
                                          for them one at a time (victim-buffer entry, data-buffer line,
                                          memory read slot, memory write slot) and keeps each one it is given
two exclusive stores to one line          served in order. The first passes if its monitor slot
                                          holds the line, and clears every other slot holding it, so the second
                                          fails
DMT read returning poison while a write   the write waits in the line's chain until the read has retired. The
to the line waits                         reader gets memory's poisoned beats with DERR directly from memory, and
                                          the write is then served and overwrites the poisoned data as usual
memory operations to one line             in order: a read or write to a line waits until every older memory
                                          operation to that line has completed, posted writes included
========================================= ========================================================================

DVM operations
--------------

The slice can serve as the die's DVM node. DVM operations (TLB invalidations, branch-predictor and
instruction-cache invalidations, and DVM Sync) come from caching requesters and from I/O requesters that
have the RN-D role, and the slice broadcasts each one to every other DVM participant and gathers their
answers. It checks an operation's type and keeps the order of the operations, and it leaves the payload
uninterpreted. One slice of the die is given the role by ``DVM_CTRL.EN``, and software sends every DVMOp to
that slice, so a DVMOp is not subject to the address map or the slice-hash check.

DVM operations are held in 4 slots of their own. A DVMOp never takes a tracker entry, so DVM traffic never
fills the tracker, and a participant's answer to a Sync may wait for the participant's own requests to the
slice other than DVMOps.

Participants and legality
~~~~~~~~~~~~~~~~~~~~~~~~~

The participants are the caching requesters ``k`` with ``DVM_RNF_MASK`` bit ``k`` set and the I/O requesters
``j`` with ``DVM_RND_MASK`` bit ``j`` set. The targets of an operation are every participant except its
requester, so an operation has at most 47 targets.

A DVMOp is legal when ``DVM_CTRL.EN`` is 1 and it comes from a caching requester, or from an I/O requester
whose ``DVM_RND_MASK`` bit is set. A caching requester may send DVMOps whether or not it is itself a
participant. Every other DVMOp (from an I/O requester without the RN-D bit, with ``exp_comp_ack = 1``,
or any DVMOp while ``DVM_CTRL.EN`` is 0) is illegal. It takes a tracker entry like any other illegal request and completes
through the error flow (see `Error flow`_) with DBIDResp (DBID = the entry), and Comp with RespErr NDERR. Its
single data beat is accepted and dropped, and it is logged in the request record with cause 3.

Payload and flits
~~~~~~~~~~~~~~~~~

A DVMOp carries its payload in two parts of 44 bits each. Part 1 is address bits 47:4 of the request, and
address bits 3:0 are ignored. The operation type is address bits 6:4 (part 1 bits 2:0). Part 2 is bits 43:0
of the request's single data beat: NonCopyBackWrData with ``data_id = 0``, whose granule 0 (data bits 63:0)
holds the payload. Bits 63:44 of granule 0, the other granules and the byte enables are not carried, and
only granule 0's poison bit is read.

================ ======== ==================================================
Type             Code     Broadcast
================ ======== ==================================================
TLBI             0        yes, TLB invalidation
BPI              1        yes, branch-predictor invalidation
PICI             2        yes, physical instruction-cache invalidation
VICI             3        yes, virtual instruction-cache invalidation
Sync             4        yes, after every older operation has finished
reserved         5 to 7   no, Comp with NDERR
================ ======== ==================================================

The request fields are ``opcode`` = DVMOp (0x1d), ``txn_id``, ``src_id``, ``qos``, ``allow_retry`` and
``pcrd_type``, and ``addr``. ``exp_comp_ack`` must be 0, because a DVMOp takes no CompAck. The other request
fields are ignored.

Each target gets two SnpDVMOp flits (opcode 0x12): part 1, then part 2.

================ =================================================================================
SNP field        SnpDVMOp
================ =================================================================================
txn_id           the slot's ID, 0x50 + {generation, slot} (see `Slots and IDs`_)
tgt_id, src_id   the target's node ID, the slice's node ID
addr             bit 0 is the part number (0 for part 1, 1 for part 2), bits 44:1 are the part
fwd_nid          the operation's requester
qos              the DVMOp's qos
other fields     zero
================ =================================================================================

A target answers once per operation, with SnpResp (resp I, RespErr OK, TxnID = the snoop's TxnID), after it
has received both parts. A target answers a Sync only after it has answered every earlier operation that it
received, and after it has finished the operations' effects. It may hold a Sync answer while its own requests
to the slice other than DVMOps are outstanding, and these are served during a drain (see `Retry and protocol
credits`_). A Sync answer that waits for a DVMOp of the participant's own can wait until the Sync's watchdog
expires, because that DVMOp may need a slot that the Sync holds, and no DVM credit is granted during a drain.

Flow
~~~~

1. The requester sends DVMOp. Ingress checks legality and gives the operation a free slot, or sends RetryAck
   with ``pcrd_type = 4`` (see `DVM credits`_).
2. The slot sends DBIDResp to the requester with DBID = the slot's ID and TxnID = the request's TxnID.
3. The requester sends its data beat with TxnID = that DBID.
4. Once the beat has arrived and every older slot has been broadcast, the slot is broadcast: two flits to each
   target, in the order caching requesters 0 to 31, then I/O requesters 0 to 15. A Sync is broadcast only once
   every older slot has finished.
5. Each target answers. Once every target has answered, the slot sends Comp to the requester (TxnID = the
   request's TxnID), and the operation has finished.

Any DAT flit from the requester with the slot's present ID, while the slot waits for its beat, is taken as the
beat. Its opcode, ``data_id`` and byte enables are not checked. The beat decides the outcome in this order:
a reserved type finishes the slot without a broadcast with Comp NDERR, even when the beat is poisoned, then a
poisoned granule 0, which includes a data parity error in that granule, finishes it without a broadcast with
Comp DERR, and then an operation with no target finishes with Comp OK. Comp carries NDERR when any answer carried an
error or was not SnpResp with resp I, and when the slot expired. The slot is freed once it is the oldest live
slot and its Comp has been sent.

The idle latency from the cycle in which link RX samples the data beat (cycle 0) to the cycle in which the
first SnpDVMOp flit is valid is at most 6 cycles. An idle SNP channel carries one flit per cycle, so a
broadcast to 47 targets takes 94 cycles.

Order
~~~~~

Slots are allocated and freed in ring order (0, 1, 2, 3, 0 and so on). A live slot holds the allocation
pointer, even when a later slot is already free, so the ring distance from the oldest live slot is the order
of the operations. Operations are broadcast one at a time, in that order, and their gathers overlap. The mesh
delivers the SNP flits that the slice sends to one target in the order they were sent, so every target
receives the two parts of an operation in order, and the operations in the order the slice accepted them. A Sync is broadcast only once
every older slot has finished (every answer in, or expired). An expired operation does not hold back a younger
Sync, and the Sync's Comp carries OK when its own answers do. Comp of an operation can leave before the Comp of
an older one.

A requester must send a Sync only after every earlier DVMOp of its own has received DBIDResp. A requester's
Sync is then always ordered after its own earlier operations, even when one of them was retried.

=============================================== ==========================================================
Case                                            Outcome
=============================================== ==========================================================
two DVMOps at one free slot                     ingress takes one request per cycle. The first accepted
                                                takes the slot, and the second takes the next free slot or
                                                gets RetryAck
a DVMOp without a credit while a freed slot     RetryAck. The slot is kept for the granted requester
is reserved for a queued requester
SnpDVMOp and a coherent snoop at SNP TX         a coherent snoop that finds a DVM flit on offer waits for
                                                that flit and is sent before the next one. A coherent
                                                snoop is never held while no DVM flit is on offer. Their
                                                order is otherwise free
two parts of one operation to one target        part 1 before part 2. Other flits may come between them
two operations to one target                    in the order the slice accepted them
a DVMOp and a coherent request                  order free. Neither waits for the other
=============================================== ==========================================================

DVM credits
~~~~~~~~~~~

DVM credits work like the tracker's, with their own type (``pcrd_type = 4``) and the slots in place of
entries. A DVMOp with ``allow_retry = 1`` is accepted when a slot is free and not reserved and no requester is owed
a DVM credit. Otherwise the slice sends RetryAck with ``pcrd_type = 4`` and owes the requester one DVM credit. Owed DVM
credits are queued one element per RetryAck, in the order sent. When a slot frees and is not reserved, the
oldest owed DVM credit gets PCrdGrant with ``pcrd_type = 4``, and the slot is reserved for its requester. The
queue holds 47 credits. Beyond that, credits are counted per requester and enter the queue as places free,
with the requesters taking turns. The requester then resends the DVMOp with ``allow_retry = 0`` and ``pcrd_type = 4``, which is always
accepted. A DVM credit never takes a tracker entry, and a class credit never takes a slot. A DVMOp sent with
``allow_retry = 0`` and a ``pcrd_type`` other than 4, or any other request sent with ``pcrd_type = 4``, is a
request without a credit.

A DVMOp sent with ``allow_retry = 0`` without a DVM credit is never retried. It takes the next slot that is free
and not reserved, ahead of DVM grants, and a class credit that it carries is not used. A DVM credit granted
before ``DVM_CTRL.EN`` or the requester's ``DVM_RND_MASK`` bit is cleared stays with its requester, and one
still owed when ``DVM_CTRL.EN`` is cleared is still granted. The DVMOp that uses such a credit is illegal,
completes through the error flow as a request that cannot be retried, and frees the slot reserved for it.

While ``DRAIN_REQ`` is set no DVM credit is granted, even while class credits are granted because a slot is
live. A DVMOp with ``allow_retry = 1`` that ingress takes during a drain is retried with ``pcrd_type = 4`` even
when a slot is free, and its credit is granted only after ``DRAIN_REQ`` clears. A DVMOp that carries a DVM
credit, or that cannot be retried, takes a slot as outside a drain. No retryable DVMOp starts a new operation
during a drain, so the slots that were live at its start can finish and free.

When both have a RetryAck or PCrdGrant to send, the class credits and the DVM credits take turns.

Slots and IDs
~~~~~~~~~~~~~

Slot ``s`` (0 to 3) uses the ID 0x50 + 4g + s as the DBID of its DBIDResp and the TxnID of its snoops, where
``g`` is the slot's generation bit. The bit flips each time the slot is allocated, so the slice owns the 8 IDs
0x50 to 0x57 for DVM. The generation bit is 0 at each slot's first allocation after a reset. DBIDResp and Comp
both carry the slot's ID as DBID. DBIDResp and Comp leave oldest slot first, and a slot's DBIDResp always
leaves before its Comp. Every inbound RSP and DAT flit with a TxnID in that range goes to the DVM slots and is
always consumed.

One generation bit tells apart only the slot's present use and the one before it, so a slot also keeps a note,
for each generation, of the messages still owed to a use that expired: the targets that had not answered, and
the requester's data beat if it had not arrived. An answer or data beat with the slot's number and a noted
generation, from a noted node, is a stray, whichever use of the slot it meets, and it clears that node's note.
The first message from a noted node is therefore dropped. For the data beat it is always the late one, because
the mesh delivers the flits of one node to the slice in order on each channel and a requester sends the data
beats of its DVMOps in the order in which it received their DBIDResps. For an answer it can be the answer to
the present use, but the present use then counts the late answer in its place, so it counts exactly one answer
from that node once both have arrived. A node that never sends its late message loses its first message to a
later use of the slot with the same generation, and that use then expires. A target is noted only if it was
sent part 1. An answer or data beat that fits the use in the cycle in which the slot expires is not noted.
Notes are kept through a drain and cleared by a reset of the slice.

Errors and watchdog
~~~~~~~~~~~~~~~~~~~

Each slot has a watchdog. It counts the watchdog tick from the slot's allocation and expires in the cycle
after the tick that brings its count to ``WDOG_LIMIT``, as a tracker entry's does. On expiry the slot logs the
first target that has not answered (or, before the broadcast, the requester), raises the interrupt, sends
Comp with NDERR if Comp has not been sent, finishes for the order, and is freed in its turn. Answers and a
data beat of that use of the slot that arrive later are strays. A slot that has finished does not expire,
even while its Comp waits for the RSP channel. An answer or data beat that arrives within 2 cycles before the
expiry may be counted or logged as a stray. A slot that expires during its broadcast completes the pair of
flits it has started and sends no flit to a further target. The first target that has not answered is taken
in broadcast order, and includes targets not yet sent to. A silent target therefore costs each
operation one watchdog period and never blocks the slice. After you clear its participant bit (in the drained
state), operations no longer wait for it.

The following are logged in the DVM record and change nothing else:

- a stray answer: an RSP flit whose TxnID names a free slot, a slot of the other generation, or whose source
  is not a target that has received both parts and not yet answered.
- a stray data beat: a DAT flit whose TxnID names a free slot or the other generation, or a slot that is not
  waiting for its beat, or that comes from a node other than the slot's requester.

An answer from a pending target that is not SnpResp with resp I and RespErr OK is counted as that target's
answer and logged, and the slot's Comp carries NDERR. An answer counts only if its target had received both
parts before the answer arrived. A poisoned payload and a reserved type are logged too. Reports that arise in
the same cycle are counted one by one.

Modes and reset
~~~~~~~~~~~~~~~

``DVM_CTRL``, ``DVM_RNF_MASK`` and ``DVM_RND_MASK`` are mode registers. The slice reports drained only when
every slot is free. Until then ingress keeps serving requests during a drain (see `Retry and protocol
credits`_), and the drain ends once the slots are free and the requests taken meanwhile have completed. A
reset of the slice clears every slot and every owed DVM credit. A reset of the slice is part of a reset of the
whole coherent system (every requester and memory node), because messages sent before the reset would
otherwise reach slots and IDs used again after it.

Snoop-filter evictions
----------------------

A read by an RN-F, or a stash request for its target, that needs a snoop-filter entry allocates one in its
set. When no way is invalid, the victim
is chosen by pseudo-LRU among ways whose line has no live transaction. The victim moves to one of the 8
victim-buffer entries, which sends SnpCleanInvalid (``ret_to_src = 0``) to every cache listed for it. Dirty
data returned updates the SLC line on a hit, is allocated in the SLC under the group of the cache that returned
it (see `Allocation`_), or is written to memory. Partial data (SnpRespDataPtl from an owner in UDP) is merged
into the SLC line on a hit. On a miss it is never allocated, and it is written to memory as a partial write
under its byte enables. When the victim buffer, a data-buffer line or a memory slot is not free,
the read is replayed later. A request to a line held in the victim buffer waits until that entry has
finished.

The snoop filter is exact outside degraded sets: every line that a cache holds is listed either in a
snoop-filter row or in a live victim-buffer entry (its line address and presence vector, which a testbench
reads inside the design). The one exception is a cache whose copy-back for the line has been served (it has
been sent CompDBIDResp, or will be) and whose CopyBackWrData has not yet arrived. Its copy is no longer
listed, and the copy-back's transaction holds every other request to the line until the data arrives. The
other is a requester that receives a line from a forwarding owner (DCT). It is listed by the result pass that
follows SnpRespFwded, and until then its transaction holds every other request to the line.

System-level cache
------------------

The system-level cache (SLC) holds lines for the slice in ``SLC_SETS`` sets of 16 ways. It is looked up in the
same tag-pipe pass as the snoop filter. It is neither inclusive nor exclusive of the caches, and allocating a
line in it is always optional. The SLC keeps a dirty bit per line, so its copy may be newer than memory.

Hits and data sources
~~~~~~~~~~~~~~~~~~~~~

A read that hits the SLC takes its data from the SLC instead of memory, whenever the flows under `Requests`_
would read memory: when no owner is listed, or after the owner has been snooped and returned no data. The
grant is the one the flow gives for memory data. The SLC line keeps its dirty bit, and no cache is given PassDirty
for SLC data. The one exception is a line completed from the owner's partial data on a hit (see `Partial
snoop data`_), whose grant follows the owner's answer. A hit updates the set's pseudo-LRU state.

Data that the slice takes in updates the SLC copy whenever the line hits:

- write data of WriteUnique and WriteNoSnp (full or partial). The line becomes dirty and memory is not written.
  A partial write is merged into the SLC line by its byte enables (read-modify-write in the data bank).
- dirty copy-back data and dirty snoop data, including the data of a back-invalidation. The line becomes dirty
  and memory is not written.
- clean copy-back data (WriteEvictFull, or a copy-back whose data is clean) is dropped on a hit, because the
  SLC copy is already current.

Dirty data that leaves the slice to a requester with PassDirty (UD_PD or SD_PD), and dirty SnpRespData taken
by CleanShared or CleanInvalid, invalidates the SLC copy instead, because the SLC copy is then older than the
line's dirty copy. Partial snoop data (SnpRespDataPtl) is merged into the SLC hit, which CleanShared then
writes to memory and keeps clean.

Allocation
~~~~~~~~~~

Each requester belongs to one of four partition groups (``GROUP_MAP`` registers). A group's policy
(``GROUP_POLICY``) and way mask (``WAY_MASK``) decide what is allocated on a miss, and where:

============== ====================================================================================
Policy         Allocated on a miss
============== ====================================================================================
all            memory data of a read, full-line write data, copy-back data (dirty, or clean from
               WriteEvictFull), dirty snoop data
victim only    copy-back data (dirty, or clean from WriteEvictFull) and dirty snoop data
none           nothing. Hits are still served and updated
============== ====================================================================================

The group is that of the transaction's requester, and for the data of a back-invalidation that of the cache
that returned it. Partial write data that misses is never allocated and goes to memory as a partial write.

The way allocated is the lowest invalid way that the group's mask allows, else the pseudo-LRU choice among the
allowed ways whose line has no live transaction. A line is live only while a tracker entry serves it, and
requests that wait behind that entry do not count. A dirty victim is written to memory as a posted full-line
write and takes its place in the per-line memory order at once, so a later read of the victim's line reads
the written data. A clean victim is dropped. When no allowed way is free of a live transaction, or the victim
write-back cannot get a data-buffer line or a memory write slot, the line is not allocated. Dirty data that is
not allocated is written to memory, and clean data is dropped.

Cache maintenance and the SLC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- CleanShared writes a dirty SLC copy to memory and marks it clean.
- CleanInvalid writes a dirty SLC copy to memory and invalidates it.
- MakeInvalid invalidates the SLC copy without writing it.
- Evict leaves the SLC unchanged.

SLC errors
~~~~~~~~~~

- A single-bit error in a tag way or a data granule is corrected in the path that read it. The corrected tag
  row is written back by the same pass, and the corrected data line by the data bank. Each is counted
  (``CE_SLC_TAG``, ``CE_SLC_DATA``).
- A double-bit error in a data granule poisons that granule wherever the data goes. It is logged with the
  address and syndrome, and a maintenance pass then sets the line's poison bits in its tag, so the line is
  delivered poisoned from then on and the error is not logged again. A transaction that reads or writes SLC
  data retires only after its data access has reported back, so the maintenance pass runs while the line is
  still locked.
- A double-bit error in a tag way drops the clean lines of the set and keeps the dirty lines whose tags are
  good. The bad way is dropped and reported as a possibly lost dirty line with its set, way and the tag bits
  read, and the set is fenced. A read in a fenced set that misses the SLC returns its data with every granule
  poisoned and RespErr DERR, and is not allocated. A partial write there is written to memory with all byte
  enables set and every granule that it does not cover whole poisoned. The fence table holds 8 sets.
  When it overflows the whole SLC is fenced, and the rule applies everywhere. Fences are cleared by reset or
  by the fence clear command of the register block.
- A poisoned line in the SLC keeps its poison bits until every byte of the poisoned granule is overwritten
  with unpoisoned data. Memory data that arrives poisoned and is allocated sets the line's poison bits.
- A write does not read, check or count the granules that it covers whole, so an error in a granule that is
  overwritten is not reported.

Scrubber
~~~~~~~~

With ``SCRUB_EN`` set, the scrubber takes one step every ``SCRUB_INTERVAL`` cycles. A step covers one way
position, set by set and way by way. It reads the data line of that way and, at way 0 of each set, the tag
row. A position whose way is invalid reads no data. It corrects single-bit errors and writes the line or row
back, and handles double-bit errors as above. A step is a maintenance pass of the tag pipe, so it never runs
on a line that a transaction holds. A demand write to the line between the scrub read and its write-back
cancels the write-back. A line with a double-bit error is never written back. It
stays uncorrectable in the array and is delivered poisoned through its tag. A step whose data command finds the
SLC's command queue full is skipped. The scrubber finishes its step and pauses while a drain is requested.

Victim-buffer watchdog
~~~~~~~~~~~~~~~~~~~~~~

Every victim-buffer entry has a watchdog that counts in units of 256 cycles from the entry's allocation, up to
``WDOG_LIMIT`` (0 turns it off). On expiry the entry is logged in the victim watchdog record and the interrupt
is raised if enabled. An entry that waits for snoop responses then moves its line address and TxnID to an
absorbing record. The entry and its data-buffer line are freed, and its gather is closed without a result, so
requests to the line no longer wait for it. An entry whose snoop has not been queued yet is absorbed once it is
queued. An entry that expires after its victim pass has been issued is kept until the pass completes.

Records are shown in ``VB_ABSORBED`` and ``VB_ABSORB_ADDR``, are ignored by the drain, and are released together
by ``ABSORB_CLEAR.VICTIM``. The caches that were snooped may still hold the line, and dirty data that they
return later is lost, so the record gives the line's address. Clear the records only once the snooped caches
can no longer answer, because a cleared TxnID may be used again.

Memory side
-----------

The slice sends ReadNoSnp and WriteNoSnpFull or WriteNoSnpPtl to the memory node that the address map gives
for the address. Memory never retries and is flow-controlled by link credits only.

- A read (size 6, ``allow_retry = 1``, ``exp_comp_ack = 0``) carries the TxnID of its tracker entry. Memory
  answers with two CompData beats. Their poison is passed to the requester unchanged. Both beats are checked
  before the first is sent, so both carry the worse RespErr of the two, and a beat with a poisoned granule is
  never sent with RespErr OK (it is raised to DERR). A DMT read bypasses the slice, so there memory's beats
  reach the requester exactly as sent.
- A write is posted. It carries a write-slot TxnID (0x80 to 0x8f). Memory answers with CompDBIDResp (or
  DBIDResp and then Comp). The slice then sends NonCopyBackWrData with TxnID = that DBID, byte enables all set
  for WriteNoSnpFull and the bytes held for WriteNoSnpPtl. Poison travels with the data.
- Memory operations to one line are issued in the slice's order, and a new one waits until the older ones to
  that line have completed (for a write, its Comp has arrived and its data has been sent). The write data of
  two writes to one line therefore never overlap at the memory node. Operations to different lines are
  unordered.
- A write-back of a dirty SLC victim is posted like any write. It takes its place in the line's order when the
  tag pipe issues it, and its WriteNoSnpFull is sent as usual. Its NonCopyBackWrData is sent only after the SLC
  has read the victim into its data-buffer line, which can happen before or after the memory's DBIDResp.

Errors
------

==================================== ================================================================================
Error                                Action
==================================== ================================================================================
single-bit error in any array        corrected in the path that read it, the row or line written back, counted
double-bit error in data             the granule is poisoned, the beat is never sent with OK, the error is logged
double-bit error in a snoop-filter   the entry is dropped, the set is marked degraded, and the error is logged.
entry                                See `Degraded sets and broadcast`_
double-bit error in pLRU             the entry is reset and the error is logged
link parity error                    see `Link layer`_
unmapped, misrouted or illegal       error flow
request
memory error response                passed through to the requester unchanged, and logged
poisoned memory data with RespErr OK passed through to the requester, and not logged
watchdog expiry                      logged with the entry's address and state, the interrupt is raised, and the
                                     entry becomes absorbing. See `Watchdog expiry`_
victim-buffer watchdog expiry        see `Victim-buffer watchdog`_
protocol error (unexpected response) logged and dropped. See `Unexpected responses`_
==================================== ================================================================================

A data-buffer row with a corrected single-bit error is written back in a cycle in which no other source writes
its bank, when its line stays allocated after the read (an SLC fill line, for example). A line that is freed
after its last read needs no write-back. A merge read needs no write-back, because the merge rewrites the row. The write-back is dropped when
the row is rewritten or the line is freed first. A corrected row is counted once, however many reads of the
data paths find it before its write-back, and there is no limit on how many rows may wait for write-back at one
time. The row is read again just before its write-back. That re-read counts one more error when it finds a
single-bit error in a word other than the first word in which the counting read found its error (granules 0
to 3, then the metadata word), or at another bit of that word, and finds no uncorrectable error in the row.
Such a count is made at most once per row until the row is rewritten or its line is freed, and a re-read of a
row that is rewritten or freed in the cycle of the re-read counts nothing. A row that this read finds uncorrectable (a second flip) is not
written back, and is logged as uncorrectable by the next read of its line.

The poison-policy register chooses what leaves the slice with uncorrectable data. In poison mode the good
granules are delivered and the bad ones poisoned, with RespErr DERR. In error mode the whole line is delivered
zeroed and poisoned, with RespErr DERR on both beats. Data that the slice itself marks DERR (a read that
misses in a fenced SLC set, or snoop data returned with DERR) is delivered with every granule that takes bytes
from it poisoned. Both beats of a line are checked before the first is
sent, so the first beat's RespErr already reflects an error in the second.

Memory or snoop data that arrives with RespErr DERR but without poison bits is kept as it came for a requester.
Where the slice uses such a line itself (an SLC fill or update, a memory write, an atomic), every granule of a
DERR beat is taken as poisoned, unless another DERR beat of the line carried poison bits, which then name the
bad granules.

Watchdog expiry
~~~~~~~~~~~~~~~

Each tracker entry has a watchdog. It counts the slice's watchdog tick, one every 256 cycles, from the entry's
allocation, and expires in the cycle after the tick that brings its count to ``WDOG_LIMIT``. Entries allocated
between the same two ticks therefore expire in the same cycle, and a younger entry never expires before an
older one. An entry whose flow has completed does not expire on this count. Its flow has completed once every
response and CompData beat that it sends has left and the CompAck it expects, if any, has been taken. A CompAck
or a last completion that crosses the ports within 8 cycles before the expiry may complete the flow before or
after it.

A completed entry still releases its line chain, frees an atomic's operand line, waits for the tag pipe to take
a containment pass it has asked for, and waits for its retire turn. Its watchdog counts the tick again from zero
from the cycle in which its flow completes, and the entry retires with nothing logged and no interrupt if it
retires before that count passes ``WDOG_LIMIT``. Retirement takes the oldest ready entry, one per cycle, so
waiting for the retire turn alone never takes that long. If the count reaches ``WDOG_LIMIT`` + 1 before the entry
has retired, the entry is no longer picked for retirement and expires in the next cycle. A retirement picked
before then still takes place, with nothing logged. The expiry is logged like any other, with bit 23 of the
record's info field set, and the interrupt is raised. The entry completes nobody, because its requester already
has its completion, and it becomes absorbing like any other expired entry. It releases its chain, so requests to
its line complete through the error flow until the absorb clear, it frees its data-buffer lines, and every other
line is served.

When an entry expires before its flow has completed, its address and state are logged and the interrupt is raised, and the
entry's flow stops. A pass that is in the tag pipe returns its outcome first, and a response that is already
due is still sent. If no completion has been sent or is due, and no data can still reach the requester from
elsewhere, the entry completes its requester with RespErr NDERR. Data can still arrive once a DMT read or a
forwarding snoop has been decided, until the owner's answer without forwarding (SnpResp, SnpRespData or
SnpRespDataPtl) has been taken. Such an entry completes nobody and only logs, interrupts and absorbs. An
answer that arrives after the expiry is dropped, and is logged as a protocol error once the entry's gather has
closed, so a requester whose forwarding owner
answers too late without forwarding gets no completion from the slice, and the record gives its address. A snoop
that has been decided but not yet sent is still sent, and its answer is dropped.

A snoop of the entry that has been decided and not yet answered at expiry leaves the line's state unknown to the
slice: the caches may have changed state, passed the line on (DCT), or answer with dirty data that is then
dropped. When such an entry absorbs, it also sends a containment pass through the tag pipe, which marks the
line's snoop-filter set degraded (see `Degraded sets and broadcast`_), fences its SLC set (see `Errors`_) and
drops the line's SLC copy without writing it back. Later requests to the line therefore snoop every cache, and
a read that finds no cached copy is delivered poisoned with DERR. The same holds for
data that the entry owes the line and has not yet written, because its writer no longer holds those bytes. An
entry sends the containment pass when it expires before the tag pipe has taken the result pass that writes
its data, if it has taken snoop data that passes the dirty state (a PD response, or SnpRespDataPtl), if it is
a copy-back (WriteBackFull, WriteBackPtl or WriteCleanFull, whatever the state of its data, because the
completion on expiry asks for the data too), or if it is a WriteUnique, WriteUnique stash request or WriteNoSnp,
full or partial, that has been sent CompDBIDResp, whether or not its data has arrived. The data is dropped. Data or a completion that crosses the ports within 8 cycles before the
expiry may be written with no containment pass, or dropped with one. Any other entry whose snoops have all been answered sends no containment pass. The absorb clear retires the entry, and the drain counts it as idle, only once the
tag pipe has taken that pass.

========================================== ===========================================================
Request                                    Completion on expiry
========================================== ===========================================================
read                                       CompData, both beats zero, resp I
write not yet given a DBID                 CompDBIDResp. The data is accepted and dropped
write given DBIDResp without Comp          Comp I
atomic given DBIDResp                      AtomicStore: Comp I. AtomicLoad, AtomicSwap and AtomicCompare:
                                           CompData, both beats zero, resp I
dataless request                           Comp I
illegal DVMOp waiting for its data beat    none more: its Comp I with NDERR, already sent or due, is its
                                           only completion
========================================== ===========================================================

The entry then stays allocated as an absorbing entry. It closes its snoop gather, and it frees its data-buffer
line once its completion has been sent. The memory interface releases a read of the entry, and a direct write,
at once, so a memory response that is lost does not hold the drain or the line's memory order. A memory
response that arrives later is dropped. It keeps its IDs and way locks until the clear, so no new transaction
uses its IDs and its line stays blocked. Messages that arrive later for its IDs are dropped: a CompAck reaches
the entry and is dropped without a record, data is written into no data-buffer line, and a snoop response finds no open gather and is logged as
a protocol error (see `Unexpected responses`_). A data-buffer line takes inbound data only for the transaction that
holds it. A memory beat that arrives after the expiry but before the entry has sent its completion may still
be written into the entry's own line, which is freed unread. A memory, write-data or snoop beat that arrives
once the line is freed, or once another entry holds it, is written into no line. Inbound data is written
three cycles after it arrives, and a beat whose line is freed in its arrival cycle or in either of the two
cycles after is dropped, so a freed line is offered again as early as a line freed with no beat in flight. A snoop command that is still waiting in the tag pipe at expiry
has its gather closed when it reaches the snoop engine. Every other request to the line, chained or new,
completes at once through the error flow without a further log, and every other line is served. A copy-back
among them drops its data and sends the containment pass for the line, as an expired copy-back does. These
completions do not wait for the absorbing entry, but each still takes its turn on its outbound channel, so
under backpressure one may leave after the waiting entry's own watchdog has expired, and that entry's record
then shows its completion owed. Entries that
expire in the same cycle each log, so the record holds one of them and counts the others in its overflow. An
absorbing entry retires on the clear only after its own expiry has been logged, so a clear that closely follows
several expiries loses none of their logs. The drain
counts an absorbing entry as idle once its completion has been sent, its line freed and its gather closed.
Absorbing entries leave only on reset or on the absorb clear command (``ABSORB_CLEAR.TRACKER``), which retires
each of them and releases its line address, way locks and IDs. Issue the clear only when no late message for
them can still arrive, because their IDs are used again. After the clear, a new request to a line that another
entry still holds waits behind that entry, or completes through the error flow while that entry is absorbing,
so two entries of one line are never active at once, in whatever order the entries of the line expired. An
entry that completes through the error flow holds no line while it waits for its CompAck, so a request to the
line may be served meanwhile. If its own watchdog then expires, it absorbs like any other entry, and requests
to the line complete through the error flow until the clear. A clear within 8 cycles of an expiry may take effect before or after it, and a request to an
absorbed line that reaches the slice within 8 cycles after the APB access phase of the clear may complete
through the error flow or be served. Every later one is served.

Unexpected responses
~~~~~~~~~~~~~~~~~~~~

The following are dropped and logged in the protocol error record:

- a CompAck whose TxnID names no tracker entry, or that reaches a free entry, an entry whose request had
  ``exp_comp_ack = 0`` or already has its CompAck, or that comes from a node other than the entry's requester.
  The CompAck of a stash target for the CompData of a data pull is expected, once. The record's address is
  zero, and its info field holds 3 in bits 31:28, the opcode in bits 27:24, the source node ID in bits 22:16
  and the TxnID in bits 15:8.
- a SnpResp or snoop data whose TxnID names no open gather, which includes every response to a TxnID that an
  absorbing victim record or an absorbing tracker entry holds.

Snoop data that the slice drops, for any of the reasons above or because it breaks the table in `Snoops and
legal responses`_, is written into no data-buffer line, so a later legal answer over the same bytes is kept.
A SnpResp with ``data_pull = 1`` to a snoop other than a stash snoop is a protocol error.

Reset
-----

``i_rst_n`` resets every control register, credit counter, tracker and victim entry, the degraded-set bits and
the error records. The arrays are not reset. After reset the slice walks every snoop-filter row, SLC tag row
and pLRU entry (the 4 banks of each tag array in parallel) and writes each as invalid. The walk takes
``SF_SETS`` cycles, bounded by the pLRU arrays' single write port.

- RSP and DAT credits are returned from the second cycle after reset ends, one per cycle (the credit
  outputs are registered).
- REQ credits are returned only after the walk has finished, so no request is accepted before it. The first
  request after the walk is served normally.
- A reset in mid-traffic ends every transaction without a response. The partner is reset with the slice, so
  no flit or credit from before the reset is valid afterwards. The flit-valid and credit outputs are
  registered, so one that was set in the cycle before reset is still high in the first reset cycle, and the
  partner must ignore it.
- No port accepts a transfer while the slice is in reset. The APB requester is reset with the slice
  (``i_rst_n`` is its PRESETn), so no transfer is in progress when reset is asserted. PREADY is low during
  reset and in the first cycle after it, so an APB access may start (its setup phase) in that first cycle. It
  then completes with the timing given under Access in the Registers section (a write in its first access
  cycle, a read after one wait state).

Registers
---------

.. include:: registers.rst

Drain handshake
~~~~~~~~~~~~~~~

Mode registers change only in the drained state. You set the drain request. Ingress then stops taking new
requests (they wait in the REQ receive buffer), except that it keeps serving them while a DVM slot is live,
so that a participant can answer a Sync that waits for its own requests. The slice reports drained
once the slots are free, the requests taken meanwhile have completed, and every unit is idle. You then write
the modes and clear the request. A mode register write outside the drained state is refused with PSLVERR and
changes nothing.

Arrays
------

Every array is protected by a Hsiao SECDED code over each word (``ehn_pkg::secded_check_w`` gives the check
width). A word is stored as ``{check bits, data}``.

================== ===================== ================================================ ==========================
Array              Rows                  Row                                              Word
================== ===================== ================================================ ==========================
SF                 SF_SETS/4 per bank    16 ways, way 0 in the low bits                   ``sf_entry_t`` 72 + 8
SF pLRU            SF_SETS               15-bit tree                                      15 + 6
SLC tag            SLC_SETS/4 per bank   16 ways                                          ``slc_tag_entry_t`` 44 + 7
SLC pLRU           SLC_SETS              15-bit tree                                      15 + 6
SLC data           SLC_SETS*4 per bank   one line as 8 granules, granule 0 lowest          64 + 8 each
data buffer        64 per bank           one beat as 4 granules, then ``db_meta_t``       64 + 8 each, 36 + 7
================== ===================== ================================================ ==========================

The set of a line is the low bits of its line address (address bits 47:6), the bank is set bits 1:0, and the
row within the bank is the set shifted right by two. In the SLC data banks the row is (set >> 2) * 16 + way.
Every row of ways (SF and SLC tag) holds way 0 in its low bits. The tag is the line address shifted right by the set
width. An SF entry lists every holder of the line in ``presence``, the owner included, and gives the owner's
index in ``owner`` for the unique and owned-shared states.

Measuring the targets
---------------------

================== ==================================================================================================
Target             How it is measured
================== ==================================================================================================
latency            cycles from the cycle in which link RX samples the REQ flit (cycle 0) to the cycle in which the
                   first outbound DAT flit (read hit) or SNP flit (one DCT snoop) is valid, on an idle slice
throughput         32 RN-F models, 70 % reads and 30 % writes over an SLC-resident footprint and no snoops, outbound
                   DAT beats per cycle over 20,000 cycles after warm-up
fairness           with the tracker held full by 48 requesters, for each retried request, the number of PCrdGrants
                   sent after its RetryAck, up to and including the PCrdGrant that answers it (the requester's
                   oldest unanswered RetryAck of that class)
recovery           200,000 cycles with 1 in 1,000 SRAM reads flipping one bit and 1 in 20,000 flipping two. No
                   wrong data marked clean, every single-bit error corrected, every double-bit error logged, no hang
================== ==================================================================================================

Unit interfaces
---------------

The units of the slice talk through the structures of ``ehn_pkg`` and the nets of ``ehn_top``. Every
valid and ready pair holds valid and payload until ready. Events without a ready are taken in the cycle they
are valid.

The tag pipe takes one pass per cycle in six stages. S1 arbitrates (initialization, result, victim,
maintenance, containment, replay, request) and drives the read enables of the SF, SLC tag and pLRU arrays. In S2 the rows
arrive and the tracker returns the way-lock masks of the set. In S3 the SF and SLC units return the decoded,
corrected rows and the tag pipe compares tags. S4 decides. S5 dispatches commands to the snoop engine, the
memory interface, the data buffer and the victim buffer. S6 writes the rows that changed or had a corrected
bit, and returns the outcome (``pass_out_t``) to the tracker entry. A victim pass with partial data is taken
only when the SLC's data-command queue keeps room for its write after two commands for each pass in S2 to S5,
and containment passes, replays and requests wait while it is offered, so its data always merges into an SLC
hit.

A pass is held in S1 while an older pass in S2 to S6 is for the same SF or SLC set, and for one cycle when the
S6 write takes the bank it needs. A pass that lacks a victim-buffer entry, data-buffer line or memory slot
takes none of them and is replayed when the resource frees. The tracker raises ``o_resv`` for a resource while
a replay waits for it, and the tag pipe then keeps that resource from new requests, so the oldest replay gets
it first.

The tracker executes the outcome: it sends DBIDResp or CompDBIDResp, waits for the events that the outcome
names (snoop gather done, memory data, write data), and then asks for a result pass, asks the data buffer to
send CompData, or sends Comp. It retires the entry once the completion has been sent and CompAck, if
expected, has arrived, frees the entry's way locks, and wakes the next entry of the line's chain. The
entry's data-buffer line is freed in the cycle after its last read (the CompData or the memory write that
takes the line), which can come well before the CompAck.

The tag pipe reads the SLC tag row in S1 and writes it in S6 like the snoop-filter row. It sends SLC data
commands (``slc_dcmd_t``) from S5. READ copies the line of a way into a data-buffer line, checking and
correcting it, with bad granules poisoned. WRITE merges a data-buffer line into the way by the line's byte
enables, with a read-modify-write where they are not all set. SCRUB reads, corrects and rewrites a line. VICTIM
reads a line into a data-buffer line for a write-back that memif has already queued with ``data_pending``.
Each command ends with one ``slc_ddone_t`` that goes to the tracker, the tag pipe and memif. It names the
tracker entry (when there is one), the data-buffer line and the granules found bad or corrected. An access with
bad granules also asks the tag pipe for a maintenance pass (``slc_maint_t``) that sets the line's poison bits,
and its done is sent only once the tag pipe has taken that request, so the entry's line lock still holds. The
tracker keeps an entry whose outcome has ``exp_slc`` until the done naming it arrives.

A data command carries the way's tag poison bits (``slc_dcmd_t.poison``), which a READ or VICTIM adds to the
data it copies. A WRITE reads only the granules that it does not cover whole, and no row at all when it covers
the line. When the merged line's poison differs from the bits that the pass wrote to the tag, the WRITE asks
for a maintenance pass (``MAINT_POISON_SET``) that sets the tag's poison bits to the merged line's, which can
clear bits. The data-buffer line of an SLC victim is taken with no owner (``OWNER_NONE``), so no inbound message
can reach it. An outcome with ``exp_slc`` counts one access, and an entry can have up to 3 outstanding. The
tracker sends CompData and retires only after every access has been reported, and for a read hit its send
request reaches the data buffer in the cycle after the last done.

The DVM slots sit in ``ehn_dvm``. Ingress decodes a DVMOp, checks its legality, and hands a legal one to
``ehn_dvm`` as a ``dvm_alloc_t`` in the cycle it accepts it, with no ready, because ingress allocates only
when it has counted a free slot that is not reserved. ``ehn_dvm`` raises ``o_slot_freed`` for one cycle for
each slot that it frees, at most one a cycle, and ingress keeps the count of free and reserved slots.
``ehn_dvm`` offers its DBIDResp and Comp to ingress as ``ingress_rsp_t`` under valid and ready, and ingress
takes them in turn with its own RetryAck and PCrdGrant into the ingress half of the tracker's outbound RSP
arbiter. The top level routes every inbound RSP and DAT flit with a TxnID from ``TXN_DVM_BASE`` to
``TXN_DVM_BASE + DVM_IDS - 1`` to ``ehn_dvm`` alone. ``ehn_dvm`` also sits between the snoop engine and
link TX on the SNP channel, and chooses between a waiting DVM flit and a waiting coherent snoop round
robin, flit by flit, with no register on the way, so the coherent snoop latency is unchanged.

