Implementation
==============

The slice is synthesized at full size as one block, ``ehn_top``, with its default parameters (2,048 SLC sets
and 4,096 snoop-filter sets). The SRAMs lie outside ``ehn_top`` behind its macro ports, so synthesis needs
standard cells only and no macro models. Every unit that the top level instantiates stays a module of its own
in the netlist, so cells are counted per unit, while paths are timed across the whole block. The reference
flow is ASAP7 at one clock of 575 MHz.

Running synthesis
-----------------

Run it from the top of the repository::

   make synth

The target reads the cell libraries from OpenROAD-flow-scripts. Set ``FLOW_HOME`` to its ``flow`` folder if it
is not ``/opt/orfs/flow``. Synthesis runs with two threads and takes about two minutes and 1 GB of memory. The
tool that runs it, and its version, are listed in ``tools/README.rst``.

The target fails when synthesis fails, and when a report that it summarizes is missing or holds no figure. It
removes ``build/synth`` first and writes these files there:

=================== ==================================================================================
File                Contents
=================== ==================================================================================
``summary.txt``     cells and area per unit, register count, worst and total negative setup slack, the
                    number of failing endpoints, the five worst failing paths and the layout estimate
``ehn_top.v``       the gate netlist, with one module per unit
``cells.rpt``       cells of each library type, per unit and for the whole design
``area.rpt``        total cell area
``results.rpt``     cells, registers, area and slack in one list
``paths.rpt``       the five worst failing paths in full, one per group of registers
``endpoints.rpt``   every failing endpoint with its slack and start point, worst first
``reset_paths.rpt`` the five worst paths from ``i_rst_n``
``estimate.rpt``    the latest paths of each kind under the layout estimate
``synth.log``       the log of the run
=================== ==================================================================================

Cell libraries
--------------

The netlist is mapped to the ASAP7 RVT cells at the slow corner (SS, 0.63 V, 100 °C), with the NLDM
libraries that the ASAP7 platform of OpenROAD-flow-scripts lists as ``WC_NLDM_LIB_FILES``:

- ``asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz``
- ``asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz``
- ``asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz``
- ``asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib``
- ``asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz``

The cells that the platform keeps out of layouts (``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*`` and ``ICG*``)
are not used. Every register keeps the polarity that the RTL gives it, so that the equivalence checker can
pair each flip-flop of the netlist with its RTL register.

Constraints
-----------

``syn/ehn_top.sdc`` serves synthesis and layout alike. It defines the clock ``i_clk``, with a period of
1,739 ps. Times are in picoseconds and loads in femtofarads, the units of the ASAP7 libraries. Every input but the
clock is driven by a ``BUFx2_ASAP7_75t_R``, and every output carries 4 fF.

Every port delay counts from the clock at the partners' flops. Their trees are built like the slice's own, so
they are as slow or as fast as it at each corner. In the layout the delays therefore count from the clock's
arrival at the link's outbound REQ valid register (``u_top/u_link.tx_flitv_r[0]``), which the router times at
each corner once the tree is built. Synthesis reads the constraints before that register has its name, so there
the delays count from the virtual clock ``io_clk``, with a source latency of 485 ps. ``i_clk`` has the same
latency while it is ideal, so the two cancel before the tree is built. Synthesis estimates no clock tree of its
own.

Every port except the clock has its own maximum and minimum delay:

===================================== ========= ========= ========= ========= ==========================================
Ports                                 In max    In min    Out max   Out min   Basis
===================================== ========= ========= ========= ========= ==========================================
mesh flits, valids and credits        696       20        696       −10       a partner flop, 40% of the period each side
``o_err_irq``                                              696       −10       as the mesh
``i_rst_n``                           522       20                            30% for the reset synchronizer and route
``i_node_id``, ``i_slice_idx``        696       20                            as the mesh (not timed, see below)
APB                                   522       20        522       −10       30% each side, the rest for the read decode
SRAM read data                        300       100                           218 ps macro clock-to-output and route
SRAM address, enables and write data                      150       −50       50 ps macro setup and 50 ps hold
===================================== ========= ========= ========= ========= ==========================================

The constraints hold two exceptions:

======================================================= ===================================================
Exception                                               Reason
======================================================= ===================================================
false path from ``i_node_id`` and ``i_slice_idx``       the straps are tied at integration and never change
                                                        while the clock runs
two-cycle setup (one-cycle hold) from ``i_slcd_rdata``  the SLC data banks return read data two cycles after
                                                        the address and hold it until the next read
======================================================= ===================================================

Synthesis leaves the reset tree unbuffered until placement, so before placement the paths from ``i_rst_n``
show the delay of one unbuffered net that reaches every reset register. ``make synth`` therefore reports them apart, in
``reset_paths.rpt``, and keeps them out of the worst slack and the path list. The router times them with
the rest.

Results
-------

These figures were measured by ``make synth``, each on the commit that it names. The top level's own cells
are buffers between output ports that carry the same net (the four snoop-filter banks share their write data).
The cells and area per unit are those of the run on commit ae7c57f, which holds the current RTL.

============= ========= ===========
Unit          Cells     Area (µm²)
============= ========= ===========
ehn_link      9,495     1,447.5
ehn_ingress   37,867    4,854.8
ehn_dvm       10,878    1,504.7
ehn_tracker   146,851   19,226.4
ehn_tagpipe   43,274    6,055.2
ehn_sf        43,135    5,897.8
ehn_slc       43,384    6,413.1
ehn_snoop     61,987    8,884.1
ehn_databuf   84,034    11,824.1
ehn_atomic    26,293    3,645.6
ehn_memif     32,823    4,549.5
ehn_ras_csr   10,103    1,360.6
ehn_err_merge 4,631     684.8
top level     8,347     632.5
**Total**     565,484   77,334.3
============= ========= ===========

The first row below is the RTL of release 1.0 (commit db51d27), which this RTL replaces. The slack from
``i_rst_n`` is kept out of the worst and total slack, as described above.

=========== ========== ============ ============ ========== ========== ============ ==========
Commit      Registers  Worst setup  Total neg.   Failing    Cells      Worst from   Layout
                       slack (ps)   slack (ps)   endpoints             ``i_rst_n``  estimate
=========== ========== ============ ============ ========== ========== ============ ==========
db51d27     97,676     −344.8       −48,236.1    475        527,246    +138.1 ps    +0 ps
4e7d23e     99,412     −28.4        −1,025.1     50         530,099    +132.8 ps    +25 ps
4e7d23e     99,412     −28.4        −1,025.1     50         530,099    +132.8 ps    +25 ps
784e562     103,310    −149.4       −2,335.5     123        556,392    +93.7 ps     +7 ps
784e562     103,310    −149.4       −2,335.5     123        556,392    +93.7 ps     +7 ps
c448714     103,135    −361.5       −143,106.1   1,259      559,703    +200.8 ps    +26 ps
e7d1a49     103,135    −361.5       −143,106.1   1,259      559,703    +200.8 ps    +26 ps
d35d37b     104,832    −79.3        −3,505.1     122        567,775    +162.5 ps    +14 ps
643be32     104,832    −79.3        −3,505.1     122        567,775    +162.5 ps    +14 ps
ae7c57f     104,843    −108.0       −11,125.9    184        565,484    +167.1 ps    +14 ps
=========== ========== ============ ============ ========== ========== ============ ==========

Commit ae7c57f holds the current RTL. It misses the clock by 108.0 ps on 184 endpoints. Thirty-five run from
the data buffer's inbound stage C (``u_wr.c_r``) into the snoop gather's ``pending_r``, ``count_r``,
``complete_r``, ``sd_owner_r`` and ``kept_r`` (worst −108.0 ps, 33 levels), and 115 in the data buffer's
write-back engine from the re-read line (``u_fix`` ``c_line_r``) into ``recounted_r`` and ``recount_r``
(−106.7 ps). In the tag pipe, 32 endpoints of ``s4_look_r`` are reached from ``s3_r`` (−77.0 ps), and two of
the snoop engine's queue counts miss by 26.8 ps. None lies in ingress or the DVM slots. The layout estimate
meets the clock by 14 ps. The miss is listed among the README's known issues.

The RTL of commit 643be32 (release 1.3) gives the same figures as commit d35d37b. The drain rule of this RTL
changed a few gates of ingress, and the first run on it (commit f45c104) missed by 113.9 ps on 168 endpoints.
Its worst paths ran on ingress's grant path from ``may_take_r`` into ``margin_r`` and ``need_r`` (−113.9 ps)
and from the DVM credit counts into ``may_take_r`` (−68.5 ps). With the live
DVM slots counted in a register of their own (commit 76b00a0) ingress kept only 3 endpoints (−4.5 ps), but
synthesis shaped the block anew and the run missed by 136.4 ps on 268 endpoints: 106 in the DVM slots from
``rsp_r`` into ``waiting_r`` (−131.3 ps) and 84 from the data buffer's ``u_wr.c_r`` into the snoop gather
(−136.4 ps). The DVM slots now register the answer's slot ID one-hot and check it in each slot and ID at
once, which took their paths off the list (the slots' worst slack is +101.7 ps on commit ae7c57f). A
registered decode of the data-buffer event for the snoop gather (owner, opcode and sender one-hot), tried on
top of that, left no failing endpoint in the snoop gather but gave −136.9 ps on 379 endpoints for the block,
221 of them from the tag pipe's ``s2_r`` into the SRAM addresses and the tracker, so it was not kept.

The previous RTL, of commit d35d37b, missed the clock by 79.3 ps on 122 endpoints, and no failing path
crossed from one unit into another. In the tag pipe, 2 endpoints of the dispatch stage's
``s5_act_r`` are reached from ``s4_prep_r`` (−79.3 ps, 23 levels) and 33 of ``s4_look_r`` from ``s3_r`` (−59.7
ps). In the DVM slots, 2 endpoints of the flit register ``u_cast.flit_r`` are reached from ``head_r`` (−57.0 ps)
and 70 of ``waiting_r`` from ``rsp_r`` (−37.9 ps). Eleven run from the data buffer's ``u_wr.a_r`` to the output
``o_db_raddr`` (−33.7 ps). Three run from ingress's ``may_take_r`` on the grant path into ``need_r`` and
``rsp_r`` (−33.2 ps), and one runs between two tracker entries (−8.3 ps). None lies in the queue of owed credits.
The layout estimate meets the clock by 14 ps.

Commit c448714 is the RTL of release 1.2, and commit e7d1a49 has the same RTL and gives the same netlist. It
misses the clock by 361.5 ps on 1,259 endpoints. Of these, 1,067 lie in ingress's queue of owed credits
(``u_owed``), where the refill of a spilled credit was decided in one cycle. Those paths start at the refill
register ``refill_valid_r``, pass the count of used rows, the refill pick and two 192-way round-robin choices,
and end in the spill counts (``spill_r``), their flags and total, and the arbiters' turns (worst −361.5 ps,
35 levels). A further 148 run in the DVM slots from ``rsp_r`` into ``waiting_r`` (−26.8 ps), 43 in the data
buffer's write-back engine (−20.0 ps) and one in the tag pipe. The layout estimate meets the clock by 26 ps.

Commit 784e562 is the RTL of release 1.1, which adds the DVM slots to commit 4e7d23e and changes the tracker's
error flow, and its two runs give the same netlist. It misses the clock by 149.4 ps on 123 endpoints, and
every failing path stays within one unit. In the tag pipe, 35 start at the S4 register ``s4_stash_once_r``
and end in the dispatch stage's ``s5_act_r`` and ``s5_upd_r`` (worst −149.4 ps), and 33 start at ``s3_r``
and end in ``s4_look_r`` (−61.7 ps). In the data buffer, 38 start at the re-read stage of the write-back
engine (``u_fix``, −46.6 ps at worst) and 3 at ``u_wr.a_look_line_r``. Seven start in tracker entries and
end in the issue stage's ``preq_off_r`` (−44.8 ps), and single paths start in the snoop engine, the snoop
filter and the link. None starts or ends in the DVM slots or in ingress. The layout estimate meets the clock
by 7 ps. The best figure of this work, −28.4 ps on 50 endpoints, was reached on commit 4e7d23e, before the
DVM slots and the error flow's beat count.

Both runs on commit 4e7d23e give the same netlist and miss the clock by 28.4 ps on 50 endpoints. Forty-two
of them lie in the exclusive monitor, from ``update_same_r`` into ``slot_addr_r`` (worst −21.0 ps). Seven run
in the tag pipe from S3 (``s3_r``, the requester index) through the lookup into ``s4_look_r`` (worst
−28.4 ps). One runs from the link's ``rxdat_r`` through the data buffer's owner lookup into its stage A
register ``a_r`` (−28.2 ps). Each of these stays within a unit or crosses one boundary. The layout estimate
meets the clock by 25 ps.

Other runs of ``make synth`` during this work, each on the RTL of the commit it names (commits on side
branches are named with the branch's merge into the main line):

=========== ============ ========== ========== ============================================================
Commit      Worst setup  Failing    Cells      RTL
            slack (ps)   endpoints
=========== ============ ========== ========== ============================================================
838ce68     −89.7        70         527,523    way-lock sets from copies of the S2 set
a669129     −64.8        53         526,343    SLC write grant a cycle ahead, split high-fanout registers
e772de1     −70.2        6          530,745    the re-read count, before it was registered
8c95926     −297.6       82         543,342    DVM slots added, before the timing changes above; the worst
                                               paths ran from the snoop engine through the SNP share into
                                               the DVM flit register
85f797c     −69.1        28         550,146    SNP share decided from registers, before the timing changes
92b6993     −36.9        9          549,728    DVM notes and the ingress split, before the timing changes
d0cc388     −170.1       142        556,480    the timing changes and the DVM slots together, before the
                                               error flow's beat count
5225cb9     −260.1       673        569,285    the bound on passes of a queued credit, and the refill pick a
                                               cycle ahead of its commit, before the changes below
d5bdbbc     −55.3        120        563,727    the changes of ingress, the snoop gather and the exclusive
                                               monitor, before the queue's spill total counted a cycle late
=========== ============ ========== ========== ============================================================

The figures move by tens to hundreds of picoseconds whenever the RTL changes, also where the change does not
touch the failing paths, because synthesis then shapes the whole block anew. On the RTL of release 1.0 and
the RTL before it, other runs gave −18.1 ps on 5 endpoints, −20.3 ps on 4 and −101.5 ps on 20.

The setup slack is timed on the netlist as written, under an ideal clock, with wire loads estimated from
fan-out and with high-fanout nets not yet buffered. The layout estimate adds the buffers, wires and clock
tree that placement is expected to build. Neither is a sign-off figure, which only the routed layout gives.

The S4 decision is short because S3 decodes the pass classes, the snoop-filter trust, the direct-transfer
enables and the SLC policy into registers, S4 picks each resource shortage from threshold flags on the
registered counts, and the SLC allocation, the replay's lack mask and the snoop-filter way touch are applied
in S5 from registers that S4 fills. S3 also works out whether the flow snoops the owner or the holders and
whether the owner may forward, S4 finds the snoop-filter allocation from whether the decided entry lists a
holder, and S5 makes the stash unit's last change to the snoop-filter entry. The victim buffer picks its
victim pass a cycle before it offers it, and the tag pipe's issue stage checks each victim entry's set from the
victim buffer's registers. The atomic ALU gives each operand chunk its own copy of the offset register.

These changes took the failing paths of release 1.0 off the clock:

- The tracker's way-lock compare reads copies of the S2 sets (``lock_sf_set_r`` and ``lock_slc_set_r`` in the
  tag pipe), so the address bits of ``s2_r`` no longer drive the compare in all 64 entries. In release 1.0 one
  such bit drove 141 gates with no buffer and took 429 ps, on paths that ran on through the tag pipe's issue
  stage into the tracker's request arbiter. The mask still returns in the same cycle and is registered at S3,
  so every outcome and the pipe's latency are unchanged.
- The tracker's request arbiter works out its next priorities from the requests alone, and the advance, which
  comes late from the tag pipe's ready, only loads them.
- The SLC's data-done comes from SLC registers only. The data buffer grants an SLC line write a cycle ahead,
  for the beat banks that its inbound stage B will not write, and the SLC registers the grant. The SLC now
  writes ahead of the atomic compute, which waits for a free bank. In the run of commit 838ce68 the data
  buffer's inbound stage C reached the tracker entries' states through the SLC in one cycle.
- The inbound merge read no longer waits for the snoop engine's check of snoop data. A beat that the check
  refuses reads its row for nothing, and a single-bit error in that row is still counted and written back.
- Registers that drove a wide decode have copies of their own, kept apart by the ``keep`` attribute: the line
  and beat of the data buffer's inbound stage A for the line-state lookups, the re-read line of the
  write-back engine for its row decode, and the first-pass flag and stash classes of S4 for the stash unit.
- The snoop engine keeps the node ID of every caching requester in a register, so the SNP flit's target is
  picked from the one-hot target with no add behind it. It and the data buffer keep copies of the mode
  registers that they read on such paths (the caching requesters' base and the poison policy).

The run on commit 5225cb9, with the queue's refill pick already a cycle ahead, missed by 260.1 ps on 673
endpoints. Of these, 300 ran from ingress's decode register ``dec_r`` into the tracker entries, 202 from the
data buffer's ``u_wr.c_r`` into the snoop gather, 119 from the exclusive monitor's ``update_same_r`` into
``slot_valid_r`` and ``slot_addr_r`` (−130.9 ps), and 17 ended in the queue's pass budgets. These changes took
the failing paths of release 1.2 and of that run off the clock:

- The queue of owed credits registers the lowest spilled pair of each group of 16 pairs, both among the pairs
  above the turn and among all pairs. The cycle after, it picks the group and its pair into a candidate
  register (``cand_r``), and the cycle after that it commits the candidate if its rows have room. A refill
  therefore takes at most every third cycle.
- The spill total (``spill_total_r``) counts a spilled push and a refill a cycle late, so a push in the cycle
  after a spilled push also spills. In the run of commit d5bdbbc two endpoints of the spill total missed by
  11.4 ps.
- The classes in reach of a grant (``ahead_r``) are registered from the queue's next rows. They are worked
  out for both outcomes of the grant, which picks between them last. Each queued credit's pass budget has a
  registered flag for zero (``spent_r``).
- Ingress's decode stage stores the credit class and the request class one-hot, and a ``retry_ok`` flag, in
  ``dec_r``. The flags for a nonzero reservation (``resv_any_r``) and a free entry (``free_any_r``) are
  registers, so ``o_alloc_valid`` is a few gates from flops. The need count (``need_r``) steps by a choice
  between its value plus one and minus one.
- The snoop gather finds the data sender's index, and compares it with the registered requester indexes,
  from the one-hot node match (``sender_bits`` and ``sender_index``) rather than from a subtract. Whether the
  data is legal for the gather that owns it is judged once (``dat_legal``) and fans out to the gathers.
- The exclusive monitor registers the own-slot hit, the same-slot flag and the operation decode a cycle ahead
  (``update_own_hit_r``, ``update_same_slot_r`` and ``update_addr_write_r``), so the line match only selects
  at the slot registers.

``make synth-slice`` synthesizes ``ehn_slice`` in the layout build with the RAM macros read after the cell
libraries. Its figures on commit ae7c57f are given with the layout's, below.

Synthesis does not time hold, and it times the slow corner only. The fast corner, hold and the minimum port
delays are checked after layout.

Paths across units
~~~~~~~~~~~~~~~~~~

A path that starts at a register of one unit and ends at a register of another crosses one unit boundary.
The paths below cross two in one cycle: they enter a unit from another unit's output and leave it at one of
its own outputs. They were found in the netlist of the first run on commit 4e7d23e, by timing every endpoint
through the outputs of all other units and then through the outputs of the unit in the middle. Each row
groups the endpoints by the unit that their paths start in, pass through and end in, and gives the worst
slack and the number of endpoints. An end named ``port`` is an output of ``ehn_top`` (an SRAM address or
enable, or the APB). Where the start, the middle and the end are three different units, the path breaks the
rule that a path crosses at most one unit besides its own, and the design must still be changed there. Most
of these run from the victim buffer's registers or the data buffer's line pool through the tag pipe's issue
stage, and from the SLC's fetch queue through the data buffer's read port.

=================== =================== =================== ============ ==========
Starts in           Passes through      Ends in             Worst slack  Endpoints
=================== =================== =================== ============ ==========
``ehn_databuf``     ``ehn_snoop``       ``ehn_databuf``     +53.0 ps     642
``ehn_tagpipe``     ``ehn_slc``         port                +98.9 ps     3,308
``ehn_tagpipe``     ``ehn_sf``          port                +124.0 ps    5,168
``ehn_sf``          ``ehn_tagpipe``     port                +180.9 ps    109
``ehn_sf``          ``ehn_tagpipe``     ``ehn_tracker``     +185.0 ps    7,084
``ehn_slc``         ``ehn_databuf``     port                +259.5 ps    688
``ehn_sf``          ``ehn_databuf``     port                +287.1 ps    2
``ehn_tracker``     ``ehn_tagpipe``     ``ehn_tracker``     +292.9 ps    275
``ehn_sf``          ``ehn_tagpipe``     ``ehn_slc``         +320.8 ps    93
``ehn_sf``          ``ehn_tagpipe``     ``ehn_sf``          +419.8 ps    38
``ehn_tracker``     ``ehn_ras_csr``     port                +448.3 ps    1
``ehn_tagpipe``     ``ehn_tracker``     ``ehn_tagpipe``     +487.3 ps    32
``ehn_sf``          ``ehn_tagpipe``     ``ehn_databuf``     +497.9 ps    1,504
``ehn_slc``         ``ehn_tagpipe``     ``ehn_slc``         +556.7 ps    682
``ehn_databuf``     ``ehn_tagpipe``     ``ehn_memif``       +626.4 ps    112
``ehn_slc``         ``ehn_databuf``     ``ehn_tracker``     +706.0 ps    419
``ehn_slc``         ``ehn_databuf``     ``ehn_memif``       +830.0 ps    58
``ehn_databuf``     ``ehn_tagpipe``     ``ehn_slc``         +830.4 ps    28
``ehn_ras_csr``     ``ehn_ingress``     ``ehn_link``        +831.5 ps    1,506
``ehn_databuf``     ``ehn_tagpipe``     ``ehn_databuf``     +851.2 ps    70
``ehn_link``        ``ehn_tracker``     ``ehn_ingress``     +916.0 ps    20
``ehn_slc``         ``ehn_databuf``     ``ehn_slc``         +994.9 ps    8
``ehn_databuf``     ``ehn_tagpipe``     ``ehn_sf``          +1,146.9 ps  48
=================== =================== =================== ============ ==========

Layout
------

``make pnr`` lays out ``ehn_slice`` in the layout build (256 SLC sets and 512 snoop-filter sets) as one
block. It runs ``make synth-slice`` first, and then the stock OpenROAD-flow-scripts flow on the ASAP7 platform
from that netlist, with the router that ``tools/README.rst`` names. The flow's own synthesis step is skipped.
The netlist and ``syn/ehn_top.sdc`` are copied in as its results, so the layout is timed against the same
constraints as synthesis, with no exception added. Every stage of the flow runs again on each call, with four
threads (``PNR_THREADS``). The flow's files are written under ``build/pnr/flow``, and its log is
``build/pnr/flow.log``.

The layout's settings are in ``syn/layout/``:

========================= =============================================================================
File                      Contents
========================= =============================================================================
``config.mk``             the flow's design configuration
``align_macros.tcl``      moves the register-file macros onto the M5 tracks after macro placement
``figures.tcl``           reads the routed layout and prints its figures, one ``figure`` line each
``check_layout.py``       prints the figures and fails the target on a violation
========================= =============================================================================

The RAM wrappers place 162 macros of five kinds in this build (fakeram7_128x64, fakeram7_256x256,
fakeram7_64x256, fakeregfile_128x64 and fakeregfile_64x64). Their LEF and Liberty files come in through
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. The kit gives one timing view per macro, which is used at both
corners. The macros have no layout in the kit, so ``GDS_ALLOW_EMPTY`` matches them. The macro halo is 5 um on
each side. The die is sized for 40 % utilization of the core by cells and macros together, with a placement
density of 0.58.

The register files have all their pins on one edge on M4, and in fakeregfile_128x64 each pin lies 24 nm from
the macro's own supply stripes. The router reached those pins cleanly only where the nearest M5 track passed
just outside the pin edge. Where that track crossed the pins, it left tens of violations at the macro,
whatever the gap to the next macro. ``align_macros.tcl`` runs after macro placement
(``POST_MACRO_PLACE_TCL``) and moves each register file by less than half a track pitch, so that an M5 track
passes 9 nm outside its pin edge. Its track offset and pitch are those of the platform's M5 tracks, so it
must change with them.

Both corners are timed: ``WC`` (SS, 0.63 V, 100 °C) and ``BC`` (FF), each with its cell libraries and the
macros' Liberty files. Hold is repaired with a margin of 20 ps. The ports are timed against the clock at the link
register named in the constraints, at each corner. Before the clock tree is built the router times the
inputs without that register's ideal latency, so input hold shows about −460 ps until hold is repaired after
the tree.

Checks
~~~~~~

``make pnr`` runs three checks after the flow, and fails at the first that fails:

- ``pnr-check`` runs ``figures.tcl`` in the flow on ``6_final.odb`` with the extracted parasitics of
  ``6_final.spef``, then ``check_layout.py``. Without that file the figures are timed on parasitics estimated
  from the placement, which are printed so that a broken run can still be read, but the check fails. The
  script also fails when the figures' log or the router's DRC report ``5_route_drc.rpt`` is missing, when a
  ``figure`` line or a line of the DRC report cannot be read, when a figure is missing, and on any unrouted
  signal net, DRC violation, negative setup or hold slack at either corner, or a layout with no macro. It writes the figures to ``build/pnr/figures.txt``.
- ``pnr-equiv`` proves the routed netlist ``6_final.v`` equal to the RTL of ``ehn_slice`` at the layout
  parameters, with the macros compared at their pins, in two steps. The first proves the netlist that the
  layout started from (``1_2_yosys.v``) equal to the RTL, guided by the synthesis run's inner stages. The
  second proves ``6_final.v`` equal to ``1_2_yosys.v``. Both must pass, and a result of no answer fails like
  a difference. The middle step is needed because the flow's floorplan step removes logic that drives nothing,
  registers included, after which the stages no longer lead to the routed netlist. The RTL holds an x from
  an out-of-range index and from an x constant, so the first step lets the netlist put any value where the
  RTL gives an x.

``pnr-flow``, ``pnr-check`` and ``pnr-equiv`` can be run one at a time on the files of an earlier run. They
work in the folder that ``PNR_DIR`` names (``build/pnr`` by default), so you can point the checks at a copy of
a layout, for example ``make pnr-check PNR_DIR=build/pnr-trial``.

Gate-level runs
~~~~~~~~~~~~~~~

``make gate-level`` runs the netlist of ``make synth-slice`` in the simulator twice:

- ``gate-reset`` starts ``dv/gate/ehn_gate_reset_tb.sv`` from unknown values, with the kit's cell models
  and with timing checks off. It holds reset for 4 cycles with every input idle, then checks for 612 cycles
  that every control output is known: the three credit returns, the four flit valids, ``o_pready``,
  ``o_pslverr``, ``o_err_irq``, and the enables of every RAM at the inputs of the RAM wrappers. It also
  checks that exactly 16 credits are returned on each inbound channel, the REQ credits only after the
  512-cycle initialization walk. Run with ``RESET_CYCLES`` at 0, the same bench fails on both checks.
- ``gate-test`` builds the top-level harness around the netlist, in the same way as ``tb-slice``, and runs
  one test (``GATE_TEST``, by default ``random`` with its seed of the top-level suite). The kit's flip-flop
  models are written as tables that this build cannot read, so it takes the flow's plain flip-flop models
  instead. The harness reads the snoop-filter writes at the inputs of the RAM wrappers and the victim-buffer
  entries from the netlist's flip-flops, through ``dv/gate/ehn_gate_observers.sv`` and a bind that
  ``dv/gate/gate_vb_bind.py`` writes from the netlist. The stall counters are not visible in the netlist, so
  a test that reads them stops with an error.

Figures
~~~~~~~

The figures below come from one ``make pnr`` run on commit ae7c57f, which holds the RTL of this release, with
four threads (``PNR_THREADS``), on a machine that the CI run, synthesis runs and simulations were also using.
The run synthesized the netlist with ``make synth-slice``, ran the flow to the end, GDS merge included, and
passed ``pnr-check`` and ``pnr-equiv``. It is the first layout of this RTL. Layouts of older RTL are not
given.

=================================================== ======================================= ======================
Figure                                              Value                                   Measured by
=================================================== ======================================= ======================
cells after synthesis                               538,621 (102,855 registers)             ``make synth-slice``
worst setup slack after synthesis, slow corner      −618.8 ps (5,913 failing endpoints)     ``make synth-slice``
synthesis's layout estimate, slow corner            +49 ps                                  ``make synth-slice``
die                                                 821.9 × 821.9 um (0.675 mm²)            ``make pnr-check``
core area                                           668,584 um²                             ``make pnr-check``
utilization of the core by cells and macros         41.1 %                                  ``make pnr-check``
standard cells and macros                           619,917 and 162                         ``make pnr-check``
routed nets and unrouted nets                       640,405 and 0                           ``make pnr-check``
router DRC violations                               0                                       ``make pnr-check``
worst setup and hold slack at WC, extracted         +117.4 ps and +19.4 ps                  ``make pnr-check``
worst setup and hold slack at BC, extracted         +408.3 ps and +19.2 ps                  ``make pnr-check``
worst setup slack at WC after the clock tree        −15.5 ps (total −19.5 ps), into an SLC  ``make pnr``
                                                    tag macro from the dispatch stage
hold buffers                                        839 after the clock tree, 3,231 more    ``make pnr``
                                                    after global routing
worst setup slack at WC after global routing        +88.1 ps, no failing endpoint           ``make pnr``
flow run time                                       44.1 min on four threads                ``make pnr``
routed netlist equal to the RTL                     proved (exit 0 in both steps)           ``make pnr-equiv``
=================================================== ======================================= ======================

After synthesis, the worst paths run from the tag pipe's S3 register into the address and enable pins of the
snoop filter's macros, and from the data buffer's inbound stage C into the snoop engine, through unbuffered
fan-out, so synthesis's own slack of this build is far below the layout's. After the clock tree the worst setup path ran from the tag pipe's dispatch
register ``s6_upd_r`` into an SLC tag macro, before global routing's repair closed it.

``make pnr-equiv`` proved the routed netlist equal to the RTL in its two steps. The first, from the RTL to the
netlist that the layout started from, guided by the synthesis stages, took about 13 minutes on four threads.
The second, from that netlist to ``6_final.v``, took under a minute. Both ended with exit 0.

``make gate-level`` ran on the netlist of the same ``make synth-slice`` run. ``gate-reset`` found every
control output known in the 612 cycles after reset, with 16 credits returned on each inbound channel, and
``gate-test`` passed the test ``random`` (seed 11) after 41,882 cycles.

The unit-by-unit layout has not been tried. The whole slice reaches the end of the flow in 15 to 45 minutes on
four threads, depending on the other load of the machine, so it is not needed.
