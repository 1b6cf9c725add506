Registers
=========

The slice has one APB4 completer port with a 12-bit byte address and 32-bit
registers. Every register is word aligned. The C header ``sw/ehn_regs.h``
gives the same offsets and fields.

Access
------

A write completes in its first access cycle, so it takes two cycles. A read
has one wait state, in which PREADY is low while the read data is registered,
so it takes three cycles and PRDATA is valid in its second access cycle. The
value read is the one the register held in the first access cycle.
PREADY is also low while the slice is in reset and in the first cycle after
reset, so a transfer may start its setup phase in that cycle and keeps the
timing above. Writes honour PSTRB byte by byte. PPROT is ignored. An address
that no register uses reads as zero and ignores writes without an error.

The registers that set the slice's behaviour are mode registers. You can
write them only in the drained state. A mode write outside that state
completes with PSLVERR and changes nothing. A write to CTRL is refused the
same way when it would change BCAST_ALL, POISON_MODE or SCRUB_EN, and a
refused CTRL write leaves DRAIN_REQ unchanged too. A CTRL write that changes
none of those three bits can change DRAIN_REQ in any state. The error,
counter and interrupt registers and the clear commands (DEGRADE_CLEAR,
FENCE_CLEAR and ABSORB_CLEAR) can be written at any time.

Drain handshake
---------------

Modes are changed as follows:

1. Set CTRL.DRAIN_REQ. Ingress then stops taking requests from the mesh
   once every DVM slot is free, and requests on the link wait in its FIFO.
   While a slot is live, ingress keeps serving requests, so that a
   participant can answer a Sync that waits for its own requests.
2. Poll STATUS until DRAINED is 1. DRAINED is 1 while DRAIN_REQ is set and
   every unit reports idle in STATUS.IDLE. The tracker counts entries that
   hold an expired watchdog as idle, and the victim buffer ignores its
   absorbing records. The DVM slots are idle when every slot is free.
3. Write the mode registers.
4. Clear CTRL.DRAIN_REQ.

P-credits that are owed, or granted and not yet used, do not hold the drain,
and this holds for DVM credits too. While DRAIN_REQ is set, no DVM credit is
granted, and no class credit is granted while every DVM slot is free. The
queues of owed credits are kept, and grants resume after DRAIN_REQ clears
under the floors then set. A DVM credit granted before you clear DVM_CTRL.EN
or an RN-D bit stays with its requester. The DVMOp that uses it is then
illegal, takes the error flow and returns the reserved slot, so no slot stays
reserved.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 56

   * - Offset
     - Name
     - Mode
     - Purpose
   * - 0x000
     - ID
     - no
     - Identification, read only
   * - 0x004
     - CTRL
     - bits 3:1
     - Drain request, broadcast, poison policy, scrubber
   * - 0x008
     - STATUS
     - no
     - Drained, initialization done, unit idle flags, read only
   * - 0x00C
     - DEGRADE_CLEAR
     - no
     - Clears every degraded snoop-filter set
   * - 0x010
     - RNF_BASE
     - yes
     - Node ID of caching requester 0
   * - 0x014
     - RNI_BASE
     - yes
     - Node ID of I/O requester 0
   * - 0x018
     - HASH_CTRL
     - yes
     - Slice-hash check
   * - 0x01C
     - DIRECT_CTRL
     - yes
     - DCT, DMT and DWT enables
   * - 0x020
     - STASH_EN
     - yes
     - Stash acceptance per caching requester
   * - 0x024
     - WDOG_LIMIT
     - yes
     - Transaction watchdog limit
   * - 0x028
     - SCRUB_INTERVAL
     - yes
     - Cycles between scrubber steps
   * - 0x02C
     - FENCE_CLEAR
     - no
     - Clears every SLC fence
   * - 0x030
     - CLASS_FLOOR
     - yes
     - Tracker floors of the four QoS classes
   * - 0x034
     - GROUP_POLICY
     - yes
     - SLC allocation policy of the four partition groups
   * - 0x038
     - ABSORB_CLEAR
     - no
     - Releases absorbing tracker entries and victim-buffer records
   * - 0x03C
     - VB_ABSORBED
     - no
     - TxnIDs held by victim-buffer absorbing records, read only
   * - 0x040 + 4g
     - WAY_MASKg (g = 0 to 3)
     - yes
     - SLC and SF ways that group g may allocate
   * - 0x050 + 4w
     - GROUP_MAPw (w = 0 to 2)
     - yes
     - Partition group of each requester
   * - 0x060
     - DVM_CTRL
     - yes
     - DVM broadcast enable
   * - 0x064
     - DVM_RNF_MASK
     - yes
     - Caching requesters that receive DVM operations
   * - 0x068
     - DVM_RND_MASK
     - yes
     - I/O requesters with the RN-D role
   * - 0x080 + 8i
     - VB_ABSORB_ADDR_LOi (i = 0 to 15)
     - no
     - Line address of the record of TxnID 0x40 + i, bits 31:0, read only
   * - 0x084 + 8i
     - VB_ABSORB_ADDR_HIi
     - no
     - Line address of the same record, bits 47:32, read only
   * - 0x100 + 16n
     - REGIONn_BASE_LO (n = 0 to 7)
     - yes
     - Region base, bits 31:12
   * - 0x104 + 16n
     - REGIONn_BASE_HI
     - yes
     - Region base, bits 47:32
   * - 0x108 + 16n
     - REGIONn_CTRL
     - yes
     - Region size, memory node and valid
   * - 0x200 + 16s
     - ERRs_STATUS (s = 0 to 11)
     - no
     - Error record status
   * - 0x204 + 16s
     - ERRs_ADDR_LO
     - no
     - Error address, bits 31:0, read only
   * - 0x208 + 16s
     - ERRs_ADDR_HI
     - no
     - Error address, bits 47:32, read only
   * - 0x20C + 16s
     - ERRs_INFO
     - no
     - Source-specific detail, read only
   * - 0x300 + 4c
     - CE_COUNTc (c = 0 to 4)
     - no
     - Corrected-error counter
   * - 0x380
     - IRQ_ENABLE
     - no
     - Interrupt enable per error source
   * - 0x384
     - IRQ_STATUS
     - no
     - Pending interrupt per error source, read only

Fields
------

Access types are RO (read only), RW (read and write), W1C (write 1 to clear)
and W1P (write 1 to pulse, reads as zero). Bits that are not listed read as
zero.

.. list-table::
   :header-rows: 1
   :widths: 18 12 22 8 12 28

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - ID
     - 31:8
     - PART
     - RO
     - 0x45484E
     - Part code
   * - ID
     - 7:0
     - REVISION
     - RO
     - 0x01
     - Register map revision
   * - CTRL
     - 0
     - DRAIN_REQ
     - RW
     - 0
     - Requests the drained state
   * - CTRL
     - 1
     - BCAST_ALL
     - RW
     - 0
     - 1: every request snoops all caching requesters as in a degraded set,
       and entries are rebuilt from the answers. 0: only degraded sets
       broadcast
   * - CTRL
     - 2
     - POISON_MODE
     - RW
     - 0
     - Uncorrectable data is returned as 0 poisoned granules, or 1 a
       whole poisoned and zeroed line; both carry RespErr DERR
   * - CTRL
     - 3
     - SCRUB_EN
     - RW
     - 0
     - Enables the SLC scrubber
   * - STATUS
     - 0
     - DRAINED
     - RO
     - 0
     - DRAIN_REQ is set and every unit is idle
   * - STATUS
     - 1
     - INIT_DONE
     - RO
     - 0
     - The array initialization after reset has ended
   * - STATUS
     - 2
     - FENCE_ACTIVE
     - RO
     - 0
     - At least one SLC set is fenced
   * - STATUS
     - 3
     - FENCE_ALL
     - RO
     - 0
     - The fence table overflowed and the whole SLC is fenced
   * - STATUS
     - 24:16
     - IDLE
     - RO
     - \-
     - Idle flags: bit 24 DVM slots, 23 ingress, 22 tracker, 21 tag pipe, 20 snoop
       filter, 19 snoop engine, 18 data buffer, 17 memory interface, 16 SLC
   * - DEGRADE_CLEAR
     - 0
     - CLEAR
     - W1P
     - 0
     - Clears every degraded set; write it only after the caches are flushed
   * - FENCE_CLEAR
     - 0
     - CLEAR
     - W1P
     - 0
     - Clears every fenced SLC set and the whole-SLC fence; write it only
       after the lost-line reports have been handled
   * - RNF_BASE
     - 6:0
     - BASE
     - RW
     - 0
     - Caching requester k has node ID BASE + k (k = 0 to 31)
   * - RNI_BASE
     - 6:0
     - BASE
     - RW
     - 32
     - I/O requester j has node ID BASE + j (j = 0 to 15)
   * - HASH_CTRL
     - 0
     - CHECK_EN
     - RW
     - 0
     - Requests whose address hashes to another slice take the error flow
   * - DIRECT_CTRL
     - 0
     - DCT_EN
     - RW
     - 0
     - Enables direct cache transfer
   * - DIRECT_CTRL
     - 1
     - DMT_EN
     - RW
     - 0
     - Enables direct memory transfer
   * - DIRECT_CTRL
     - 2
     - DWT_EN
     - RW
     - 0
     - Enables direct write transfer
   * - STASH_EN
     - 31:0
     - ACCEPT
     - RW
     - 0
     - Bit k lets caching requester k be a stash target
   * - WDOG_LIMIT
     - 11:0
     - LIMIT
     - RW
     - 0xFFF
     - Watchdog limit in units of 256 cycles
   * - SCRUB_INTERVAL
     - 15:0
     - INTERVAL
     - RW
     - 0
     - Cycles between scrubber steps
   * - DVM_CTRL
     - 0
     - EN
     - RW
     - 0
     - The slice serves DVM operations; while 0 every DVMOp is illegal
   * - DVM_RNF_MASK
     - 31:0
     - MASK
     - RW
     - 0
     - Bit k makes caching requester k a DVM participant
   * - DVM_RND_MASK
     - 15:0
     - MASK
     - RW
     - 0
     - Bit j gives I/O requester j the RN-D role: it may send DVMOps and
       is a DVM participant
   * - CLASS_FLOOR
     - 8c+6:8c
     - FLOORc
     - RW
     - 0
     - Tracker entries kept for QoS class c (c = 0 to 3). Every value is
       taken. Where the floors add up to 64 or more, a class of floor 0
       gets one entry at a time (see Retry and protocol credits in the
       interface specification)
   * - GROUP_POLICY
     - 2g+1:2g
     - POLICYg
     - RW
     - 0
     - SLC allocation of group g: 0 all, 1 victim only, 2 none; 3 must not
       be written
   * - ABSORB_CLEAR
     - 0
     - TRACKER
     - W1P
     - 0
     - Releases every absorbing tracker entry and the line it blocks
   * - ABSORB_CLEAR
     - 1
     - VICTIM
     - W1P
     - 0
     - Releases every victim-buffer absorbing record and its TxnID
   * - VB_ABSORBED
     - 15:0
     - HELD
     - RO
     - 0
     - Bit i is set while a record holds TxnID 0x40 + i
   * - WAY_MASKg
     - 15:0
     - WAYS
     - RW
     - 0xFFFF
     - Bit i lets group g allocate way i
   * - GROUP_MAPw
     - 2k+1:2k
     - GROUPk
     - RW
     - 0
     - Group of requester index 16w + k
   * - VB_ABSORB_ADDR_LOi
     - 31:6
     - ADDR
     - RO
     - \-
     - Address bits 31:6 of the line whose back-invalidation under TxnID
       0x40 + i expired; valid while VB_ABSORBED bit i is set
   * - VB_ABSORB_ADDR_HIi
     - 15:0
     - ADDR
     - RO
     - \-
     - Address bits 47:32 of the same line
   * - REGIONn_BASE_LO
     - 31:12
     - BASE
     - RW
     - 0
     - Base address bits 31:12
   * - REGIONn_BASE_HI
     - 15:0
     - BASE
     - RW
     - 0
     - Base address bits 47:32
   * - REGIONn_CTRL
     - 5:0
     - SIZE
     - RW
     - 12
     - Region size as log2 of bytes; values outside 12 to 47 are stored as
       the nearest limit
   * - REGIONn_CTRL
     - 14:8
     - MEM_NID
     - RW
     - 0
     - Node ID of the memory node behind the region
   * - REGIONn_CTRL
     - 31
     - VALID
     - RW
     - 0
     - Region is in use
   * - ERRs_STATUS
     - 0
     - VALID
     - W1C
     - 0
     - The record holds an error; writing 1 clears the whole status
   * - ERRs_STATUS
     - 2:1
     - SEV
     - RO
     - 0
     - Severity of the recorded error: 0 corrected, 1 uncorrected, 2 fatal
   * - ERRs_STATUS
     - 15:8
     - OVERFLOW
     - RO
     - 0
     - Errors from this source since the record was filled, saturating
       at 255
   * - ERRs_ADDR_LO
     - 31:0
     - ADDR
     - RO
     - 0
     - Address of the recorded error, bits 31:0
   * - ERRs_ADDR_HI
     - 15:0
     - ADDR
     - RO
     - 0
     - Address of the recorded error, bits 47:32
   * - ERRs_INFO
     - 31:0
     - INFO
     - RO
     - 0
     - Detail of the recorded error
   * - CE_COUNTc
     - 15:0
     - COUNT
     - RW
     - 0
     - Corrected errors, saturating at 0xFFFF; any write clears it
   * - IRQ_ENABLE
     - 11:0
     - ENABLE
     - RW
     - 0
     - Bit s enables the interrupt of error source s
   * - IRQ_STATUS
     - 11:0
     - PENDING
     - RO
     - 0
     - Bit s is set while record s is valid with severity uncorrected or
       fatal

Address map
-----------

Each region is a naturally aligned window of 2^SIZE bytes. Base bits below
SIZE are ignored, and the mask is derived in hardware from SIZE. When regions
overlap, the lowest-numbered valid region that matches gives the memory
node. A request that matches no valid region takes the error flow. All
regions are invalid after reset, so software must set up the map before
traffic starts.

Error records
-------------

Each error source has one record. The first error fills VALID, SEV, the
address and INFO. Later errors from the same source only count in OVERFLOW
until software clears VALID. An error that arrives in the cycle of the clear
fills the record again. Units that share one record (the tracker and the
snoop engine share the protocol record, for example) are taken in turn, one
report a cycle, so a waiting report is taken within as many cycles as the
record has units. Which of two reports of the same cycle fills the record is
not defined. The interrupt output is asserted while any record
with severity uncorrected or fatal is valid and its IRQ_ENABLE bit is set.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - s
     - Source
     - Reported errors
   * - 0
     - LINK
     - Flit parity errors on inbound REQ, RSP and DAT
   * - 1
     - REQ
     - Unmapped, misrouted and illegal requests
   * - 2
     - WDOG
     - Expired tracker watchdogs
   * - 3
     - SF
     - Snoop-filter entry errors
   * - 4
     - SLC_TAG
     - SLC tag errors
   * - 5
     - SLC_DATA
     - SLC data errors
   * - 6
     - DB
     - Data-buffer errors
   * - 7
     - PLRU
     - pLRU state errors
   * - 8
     - MEM
     - Memory error responses
   * - 9
     - PROTO
     - Protocol errors seen by the snoop engine
   * - 10
     - VB_WDOG
     - Expired victim-buffer watchdogs
   * - 11
     - DVM
     - Expired DVM slots, stray and illegal DVM answers, stray DVM data
       beats, poisoned DVM payloads and reserved DVM types

Corrected-error counters are numbered 0 snoop filter, 1 SLC tag, 2 SLC
data, 3 data buffer and 4 pLRU.

A link record is fatal when a header chunk of any flit failed its parity
check, because the flit was dropped. It is uncorrected when only data chunks
of a DAT flit failed, because the flit was delivered with those granules
poisoned. The address of a link record is the address field of a dropped
REQ flit and zero otherwise. Errors on several channels in one cycle share
one record.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - LINK INFO bits
     - Content
   * - 7:0
     - Failing chunks of the REQ flit (bit i is chunk i, bits 63+64i:64i of
       the flit)
   * - 15:8
     - Failing chunks of the RSP flit
   * - 23:16
     - Failing chunks of the DAT flit; chunks 0 to 3 are the data granules
   * - 31:24
     - TxnID of the DAT flit if it failed, else of the RSP flit if it failed,
       else of the REQ flit

A request record is uncorrected and holds the request address. It is
written when the request takes its tracker entry, so a retried request is
logged once.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - REQ INFO bits
     - Content
   * - 7:0
     - TxnID
   * - 14:8
     - Source node ID
   * - 21:16
     - Opcode
   * - 25:24
     - Cause: 1 unmapped, 2 misrouted, 3 illegal

A protocol record holds the first response that the snoop engine could not
match to an open gather, which includes every response to a TxnID held by a
victim-buffer absorbing record, or that the table of legal responses does
not allow for its snoop and target. The record address is zero.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - PROTO INFO bits
     - SnpResp
     - Snoop data (one record per beat)
   * - 31:28
     - 1
     - 2
   * - 27:24
     - RSP opcode
     - DAT opcode
   * - 22:16
     - Source node ID
     - zero
   * - 15:8
     - TxnID
     - TxnID in bits 14:8
   * - 7:5
     - zero
     - Bit 7 zero, bit 6 beat number, bit 5 RespErr bit 1
   * - 4:3
     - RespErr
     - Bit 4 RespErr bit 0, bit 3 zero
   * - 2:0
     - Resp
     - Resp

A protocol record for a CompAck that no tracker entry expects has 3 in INFO
bits 31:28, the RSP opcode in bits 27:24, the source node ID in bits 22:16
and the TxnID in bits 15:8. Its address is zero.

A data-buffer record is uncorrected. It holds the address of the line that
the data-buffer line was taken for, or zero for a data flit that names no
owner.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - DB INFO bits
     - Content
   * - 31:30
     - Where the error was found: 0 a line read by the SLC, 1 an outbound
       send, 2 an inbound merge, 3 a data flit whose TxnID names no owner
   * - 29:24
     - Data-buffer line (zero for a flit that names no owner)
   * - 23:16
     - Bad granules, beat 0 in bits 19:16 and beat 1 in bits 23:20
   * - 15:8
     - Owner of the line for a merge, the send's tag for a send, the TxnID
       for a flit that names no owner
   * - 7:0
     - SECDED syndrome of the lowest bad granule (beat 0 first), or of the
       byte-enable and poison word when no granule is bad

An SLC tag record is uncorrected. Its address is the line address rebuilt from
the set and the tag bits as read from the first bad way, which names the line
that may have been lost.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - SLC_TAG INFO bits
     - Content
   * - 31:16
     - Ways with a double-bit error, bit i for way i
   * - 15:4
     - Set
   * - 3:0
     - First bad way

An SLC data record is uncorrected and holds the address of the line.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - SLC_DATA INFO bits
     - Content
   * - 31:30
     - Data command: 0 read, 1 write, 2 scrub, 3 victim read
   * - 23:16
     - Granules newly found bad (granules already poisoned in the tag are
       left out), bit i for granule i
   * - 11:8
     - Way
   * - 7:0
     - SECDED syndrome of the lowest bad granule

A tracker watchdog record is uncorrected and holds the address of the
expired entry's line.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - WDOG INFO bits
     - Content
   * - 5:0
     - Tracker entry
   * - 11:6
     - Request opcode
   * - 14:12
     - The entry's internal flow state, for diagnosis only
   * - 15
     - The request was in the error flow
   * - 16
     - Snoop responses were awaited
   * - 17
     - Memory data was awaited
   * - 18
     - Write data was awaited
   * - 19
     - CompAck was awaited
   * - 20
     - CompData was owed or being sent
   * - 21
     - A response (DBIDResp, CompDBIDResp or Comp) was owed or being sent
   * - 22
     - An SLC data access was outstanding
   * - 23
     - The entry's flow had completed, and it expired waiting to retire
       (chain release, operand-line free, containment pass or retire turn)

A victim-buffer watchdog record is uncorrected and holds the address of the
line whose back-invalidation did not complete in time.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - VB_WDOG INFO bits
     - Content
   * - 7:0
     - TxnID of the entry's snoops (0x40 to 0x4F)
   * - 10:8
     - Phase of the entry: 0 snoop to send, 1 gathering responses, 2 victim
       pass to send, 3 victim pass in the tag pipe, 4 line to free
   * - 20:16
     - Owner index recorded in the snoop-filter entry
   * - 25:24
     - Snoop-filter state of the entry: 1 shared, 2 unique, 3 owned-shared

A DVM record is uncorrected. For an expired slot and for a DVMOp that was not
broadcast (poisoned payload or reserved type), its address holds the DVMOp's
address field (bits 3:0 zero), which carries part 1 of the payload. For a
stray or illegal answer or a stray data beat, the address is zero.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - DVM INFO bits
     - Content
   * - 31:28
     - Cause: 1 expired slot, 2 stray answer, 3 stray data beat, 4 answer
       that is not SnpResp I or carries an error, 5 poisoned payload, 6
       reserved type
   * - 27:24
     - RSP or DAT opcode of the flit (causes 2 to 4), zero otherwise
   * - 22:16
     - Source node ID of the flit (causes 2 to 4), the first target that
       had not answered (cause 1, or the requester when the slot expired
       before its broadcast)
   * - 15:8
     - TxnID of the flit (causes 2 to 4), the slot's ID (causes 1, 5 and 6)
   * - 6:0
     - The slot's requester (causes 1, 5 and 6); for causes 2 to 4, bits
       4:3 RespErr and bits 2:0 Resp of the flit (zero for a data beat)
