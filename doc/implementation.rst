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

``syn/ehn_top.sdc`` serves synthesis and layout alike. It defines one clock, ``i_clk``, with a period of
1,739 ps. The port delays count from a virtual clock of the same period, ``io_clk``, which reaches the
partners' flops 600 ps after the clock port, the expected latency of the slice's own clock tree (the first
layout's tree reached its registers 498 to 772 ps after the port). ``i_clk`` has the same latency while it is
ideal, and its propagated tree replaces that figure after clock-tree synthesis, so an output does not lose the
tree's latency from its budget. Times are in picoseconds and loads in femtofarads, the units of the ASAP7 libraries. Every input but the
clock is driven by a ``BUFx2_ASAP7_75t_R``, and every output carries 4 fF.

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

These figures were measured by ``make synth`` on the present RTL, with the system-level cache, the direct
transfers, the exclusive monitor, the atomic ALU and the stash unit built. The top level's own cells are buffers between output
ports that carry the same net (the four snoop-filter banks share their write data).

============= ========= ===========
Unit          Cells     Area (µm²)
============= ========= ===========
ehn_link      9,886     1,497.6
ehn_ingress   36,192    4,701.9
ehn_tracker   141,517   18,557.5
ehn_tagpipe   42,919    5,969.1
ehn_sf        42,258    5,860.0
ehn_slc       43,963    6,472.4
ehn_snoop     52,348    7,151.0
ehn_databuf   74,934    10,234.1
ehn_atomic    26,164    3,606.3
ehn_memif     33,355    4,597.9
ehn_ras_csr   9,401     1,246.9
ehn_err_merge 1,699     248.8
top level     8,316     631.3
**Total**     522,952   70,774.7
============= ========= ===========

=============================================== =================
Measure at the slow corner                      Value
=============================================== =================
registers                                       95,289
worst setup slack                               −158.7 ps
total negative setup slack                      −3,940.2 ps
failing endpoints                               53
worst setup slack from ``i_rst_n``              +214.0 ps
worst setup slack, layout estimate              +44 ps
=============================================== =================

Every failing endpoint is in the tag pipe. The paths start at the S4 stage register ``s4_r`` and end in the
dispatch's S5 registers ``s5_upd_r`` (43 endpoints) and ``s5_act_r`` (10), the worst through 30 levels.

The same RTL met the clock under the constraints as they were before the port delays were moved to a virtual
clock with the clock tree's latency (see `Constraints`_). Two runs in a row then gave the same figures: 517,217
cells, a worst setup slack of +11.3 ps and no failing endpoint, the worst path running 36 levels from the tag
pipe's ``s4_look_r`` (S4) into ``s5_upd_r`` (S5), and a layout estimate that missed the clock by 82 ps on a
path from the register block's ``rnf_base_r`` to the ``o_db_re`` port. That change leaves every path between
registers as it was, so the difference comes from how synthesis spends its effort. A run on the RTL one
commit earlier (before the SLC copy drop on a PassDirty grant was added to the tag pipe's SLC decision), under
the earlier constraints, failed 41 endpoints by up to 99.7 ps: 39 of them from S4 into S5, and 2 from the data
buffer's inbound stage through the snoop check into the row write-back queue (−51.8 ps). The S4-to-S5 paths
therefore have no margin, and a change anywhere can move them by about 150 ps.

The setup slack is timed on the netlist as written, under an ideal clock, with wire loads estimated from
fan-out and with high-fanout nets not yet buffered. The layout estimate adds the buffers, wires and clock
tree that placement is expected to build. Neither is a sign-off figure, which only the routed layout gives.

The S4 decision is short because S3 decodes the pass classes, the snoop-filter trust, the direct-transfer
enables and the SLC policy into registers, S4 picks each resource shortage from threshold flags on the
registered counts, and the SLC allocation, the replay's lack mask and the snoop-filter way touch are applied
in S5 from registers that S4 fills. The atomic ALU gives each operand chunk its own copy of the offset
register. Paths that earlier runs showed failing and that this run meets are the snoop gather's SD-owner
register, the tag pipe's S6 outcome into the tracker entries, the exclusive monitor's slot update, the memory
interface's write-response registers and ``drop_pick_r``, the data buffer's send check from ``i_db_rdata``,
and ingress's ``owed_r`` and ``resv_r``.

``make synth-slice`` synthesizes ``ehn_slice`` in the layout build with the RAM macros read after the cell
libraries. On the RTL before this section's last changes (the tag pipe's S3 decode, the partial snoop data
and the data buffer's write-back) it gave 478,105 cells and 92,507 registers, with a worst setup slack of
−551.3 ps on 1,083 endpoints, the worst from the victim buffer's ``valid_r`` into a snoop-filter macro's
address pins. The layout estimate of that run met the clock by 48 ps.

Synthesis does not time hold, and it times the slow corner only. The fast corner, hold and the minimum port
delays are checked after layout.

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
``figures.tcl``           reads the routed layout and prints its figures, one ``figure`` line each
``check_layout.py``       prints the figures and fails the target on a violation
========================= =============================================================================

The RAM wrappers place 162 macros of five kinds in this build (fakeram7_128x64, fakeram7_256x256,
fakeram7_64x256, fakeregfile_128x64 and fakeregfile_64x64). Their LEF and Liberty files come in through
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. The kit gives one timing view per macro, which is used at both
corners. The macros have no layout in the kit, so ``GDS_ALLOW_EMPTY`` matches them. The macro halo is 2 um on
each side. The die is sized for 40 % utilization of the core by cells and macros together, with a placement
density of 0.60.

Both corners are timed: ``WC`` (SS, 0.63 V, 100 °C) and ``BC`` (FF), each with its cell libraries and the
macros' Liberty files. Hold is repaired with a margin of 20 ps.

Checks
~~~~~~

``make pnr`` runs three checks after the flow, and fails at the first that fails:

- ``pnr-check`` runs ``figures.tcl`` in the flow on ``6_final.odb`` with the extracted parasitics of
  ``6_final.spef``, then ``check_layout.py``. The script fails when the figures' log or the router's DRC
  report ``5_route_drc.rpt`` is missing, when a ``figure`` line or a line of the DRC report cannot be read,
  when a figure is missing, and on any unrouted signal net, DRC violation, negative setup or hold slack at
  either corner, or a layout with no macro. It writes the figures to ``build/pnr/figures.txt``.
- ``pnr-equiv`` proves the routed netlist ``6_final.v`` equal to the RTL of ``ehn_slice`` at the layout
  parameters, with the macros compared at their pins. Only the checker's exit 0 passes, and a result of no
  answer fails like a difference. The synthesis run's inner stages guide the proof. The RTL holds an x from an
  out-of-range index and from an x constant, so the proof lets the netlist put any value where the RTL gives
  an x.

``pnr-flow``, ``pnr-check`` and ``pnr-equiv`` can be run one at a time on the files of an earlier run.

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

The figures below come from one run of ``make synth-slice``, one of ``make gate-level`` and one of the flow
of ``make pnr`` on the same netlist, each on a machine shared with other jobs. The flow stopped at the end
of detailed routing with nets left unrouted, so the timing rows give the last stage that reported them.

=================================================== ======================================= ==================
Figure                                              Value                                   Measured by
=================================================== ======================================= ==================
cells after synthesis                               478,105 (92,507 registers)              ``make synth-slice``
cell area after synthesis                           255,327 um² with the macros             ``make synth-slice``
worst setup slack after synthesis, slow corner      −551.3 ps (1,083 failing endpoints)     ``make synth-slice``
synthesis's layout estimate, slow corner            +48 ps                                  ``make synth-slice``
die                                                 809.2 × 809.2 um (0.655 mm²)            ``make pnr``
core area                                           647,994 um²                             ``make pnr``
utilization of the core by cells and macros         40.1 %                                  ``make pnr``
standard cells after floorplan                      482,984                                 ``make pnr``
macros                                              162                                     ``make pnr``
worst setup slack at WC after detailed placement    −330.8 ps (ideal clock)                 ``make pnr``
total negative setup slack at WC, same stage        −20,697 ps                              ``make pnr``
clock tree                                          92,585 sinks, 3,746 buffers, latency    ``make pnr``
                                                    498 to 772 ps, skew 274 ps
worst setup slack at WC after the clock tree        −368.4 ps (339 endpoints), total         ``make pnr``
                                                    −26,686 ps
worst hold slack after the clock tree, both corners +2.9 ps, after 64,112 hold buffers          ``make pnr``
                                                    (−687.0 ps on 14,794 endpoints before)
worst setup slack at WC after global routing        −357.0 ps, total −22,391 ps             ``make pnr``
worst hold slack after global routing, both corners +4.0 ps                                 ``make pnr``
global routing overflow                             778 tracks on 768 gcell edges           ``make pnr``
worst setup and hold slack at WC and BC, routed     not reached                             ``make pnr``
router DRC violations after detailed routing        444, with nets left unrouted            ``make pnr``
flow run time to the end of detailed routing        about 81 min on four threads            ``make pnr``
synthesized netlist equal to the RTL                yes (exit 0), in 58 min on two threads  ``tools/equiv.sh`` by hand
gate-level test ``random`` (seed 11) on the netlist pass after 41,879 cycles                    ``make gate-level``
control outputs after reset from unknown values     all known in 612 cycles, 16 credits     ``make gate-level``
                                                    returned on each inbound channel
=================================================== ======================================= ==================

The worst setup path after detailed placement runs inside the snoop filter (``ehn_sf``), from the set index
of S2 (``u_sf.set_s2_r[1]``) to the syndrome register of S3 (``u_sf.syndrome_s3_r[116]``), through a
buffer tree of about 130 cells that carries the set index to its loads. At global placement, before the
design was repaired, the worst path ran from the data buffer's write stage (``u_databuf.u_wr.a_r[306]``) to
the read enable of a data-buffer macro, at −438.9 ps. Once the clock tree is built and repaired, the worst
path runs from a tracker entry's ``u_resp.cdata_busy_r`` (entry 58) to the port ``o_pslverr``, which the
register block (``ehn_ras_csr``) drives from logic (``write && mode_addr && !drained``) rather than from a
register. The clock tree's latency of up to 772 ps and the port's 30 % output budget leave too little for
that logic. All three are to be shortened in the RTL.

Before its hold repair, the worst hold path ended at the RX DAT link register (``u_link.rxdat_r[339]``),
which takes its data straight from ``i_rxdat_flit``. The port delays of ``syn/ehn_top.sdc`` count from the
clock at the port, with a minimum input delay of 20 ps, while the clock reaches the slice's registers 498
to 772 ps later through its own tree. Every input register therefore needs about as much delay on its data
as the tree's latency, and every output loses as much of its budget. The constraints do not yet say how the
partner's clock tree relates to this one. That is for the owner of the constraints to settle, without
widening the port budgets.

Stage times of the run, in minutes: floorplan with its first timing repair 4.3, macro placement 8.2, global
placement 22.2, resizing 3.9, detailed placement about 4, clock tree synthesis with its timing repair
19.6, global routing with its repair 7.3, and detailed routing 4.8. The machine was shared with other jobs throughout, so these
times are longer than on a quiet machine.

What was run and what was not:

- ``make synth-slice`` ran once on this RTL, with four threads.
- ``make gate-level`` ran both parts on the netlist of that run, and both passed.
- The flow of ``make pnr`` ran once on the whole slice from the same netlist. Detailed routing left 444
  violations after four rounds, because their count no longer fell, and the flow stopped there on unrouted
  nets. By kind they are 173 metal spacing, 122 shorts, 92 end-of-line keep-out, 29 end-of-line spacing,
  22 corner spacing, 5 cut spacing and 1 open. ``pnr-check`` and ``pnr-equiv`` have not run, because there
  is no final layout. A second attempt did not fit in the time.
- ``figures.tcl`` and ``check_layout.py`` ran on the floorplan of this run, where the check failed as it
  should on unrouted nets and negative slack. ``check_layout.py`` read the router's DRC reports of this
  run, from its first pass and from its end (444 violations), with no line left unread. It failed on a DRC
  report with a line that it cannot read.
- The equivalence script ran on the synthesized netlist (not the routed one) against the RTL with two
  threads, and the checker proved them equal (exit 0) in 58 minutes.
- The unit-by-unit layout has not been tried. ``ehn_top`` holds 466,072 of the 478,105 cells, so laying out
  the RAM wrappers apart from it would not shorten the run.
