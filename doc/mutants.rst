Mutants
=======

A mutant is a deliberate one-line fault in the unit RTL. It is applied to a copy of the repository and never
to ``rtl/``, and the product has no switch that turns it on. The test named for the mutant must fail on that
copy. Each mutant that passes shows a gap in the tests, or a change that does not alter the design.

The slice carries 47 mutants, drawn as 30, then 4 more, then 3 each for the atomic unit, the SLC and the stash
unit, and then 4 for the DVM slots (``--units dvm``). They are kept in one table, ``dv/mutants/table.tsv``, which is committed before any run. The table is
the only list of mutants. This page does not repeat it.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads the unit files, ``rtl/ehn_*.sv`` without ``ehn_top.sv`` and the packages. A
file belongs to the unit whose name starts its own (``ehn_sf_vb.sv`` is part of ``sf``), and the shared
FIFO, arbiter and SECDED modules make up ``common``.

A line can be drawn when it is logic and one operator of the list below applies to it. Logic means a line
of an ``always`` block, a continuous assignment or a function body. These are left out:

* declarations, instances, loop headers and generate constructs
* assertions, and everything after the ``// Assertions`` label of a module
* the reset condition and the reset branch of a register block, because a wrong reset value of control
  state fails every test and a data register is written before it is read
* lint sinks (``unused_*``) and lines with strings or system tasks
* a line whose text appears more than once in its file, because the table finds the line by its text

A line is control when it holds the condition of an ``if`` or ``case``, or when it drives state, a valid,
ready, select, enable, grant, pointer or count. Every other logic line is data.

The 30 mutants are shared among the units in proportion to their count of logic lines, largest remainder
first. Half of each unit's share is control and half data, and odd shares alternate so that the whole draw
is 15 and 15. All candidate lines are shuffled once by ``shuf``, reading the committed random source
``dv/mutants/random.bin``, so the draw can be repeated on the same RTL. Lines are then taken in shuffled
order until each unit and kind is full. A unit short of one kind takes the other.

Each drawn line gets the operator that has been used least so far, in the order of the list, and the first
place on the line where it applies.

Operators
---------

The list is kept in ``dv/mutants/operators.txt``. The draw refuses an operator it does not know.

==================== ================ ================ ====================================================
Operator             Matches          Becomes          Notes
==================== ================ ================ ====================================================
eq-to-ne             ``==``           ``!=``
ne-to-eq             ``!=``           ``==``
land-to-lor          ``&&``           ``||``
lor-to-land          ``||``           ``&&``
or-to-and            ``|``            ``&``            binary or reduction
and-to-or            ``&``            ``|``            binary or reduction
plus-to-minus        ``+ 1``          ``- 1``          any literal of value 1
minus-to-plus        ``- 1``          ``+ 1``          any literal of value 1
lt-to-le             ``<``            ``<=``
le-to-lt             ``<=``           ``<``            comparisons only, never a nonblocking assignment
gt-to-ge             ``>``            ``>=``
ge-to-gt             ``>=``           ``>``
one-to-zero          ``1'b1``         ``1'b0``
zero-to-one          ``1'b0``         ``1'b1``
fill-one-to-zero     ``'1``           ``'0``
fill-zero-to-one     ``'0``           ``'1``
negate-if            ``if (C)``       ``if (!(C))``    whole condition on one line
drop-or-term         ``A || B``       ``A``            right operand on the same line
drop-bit-or-term     ``A | B``        ``A``            right operand on the same line
swap-ternary         ``C ? A : B``    ``C ? B : A``    one ternary on the line, both arms on it
const-off-by-one     ``N``            ``N + 1``        sized literals wrap to ``N - 1``
==================== ================ ================ ====================================================

No operator changes a bit select, a part select or the width of a cast, because those change widths rather
than values.

The table
---------

``table.tsv`` is tab-separated, with a comment header that marks its rows as deliberate test bugs.

=========== ==============================================================================================
Column      Contents
=========== ==============================================================================================
id          ``M01`` onwards, never reused
unit        unit the line belongs to
file        file under ``rtl/``
old         the exact line, without its indentation
new         the line with the fault
kind        ``control`` or ``data``
test        make target that must fail: the unit's own test (``test-tracker``, ``test-tagpipe``,
            ``test-snoop``, ``test-common``), or ``test-top-random`` for a unit without one
status      the verdict of the last full run (``killed`` or ``survived``), or ``waived``, ``equivalent``,
            ``gone`` or ``no-build``. ``open`` marks a row that no full run has reached yet
operator    name from the operator list
note        reason for a waiver, or the proof of an equivalent mutant
=========== ==============================================================================================

A row leaves the table only as ``gone``, when its line no longer exists, or as ``no-build``, when the
changed file does not compile. It keeps its place and id, and it is never redrawn. A later draw only adds
rows.

To draw the table for the first time, or to add rows later, run from the repository root::

    python3 dv/mutants/draw.py --count 30
    python3 dv/mutants/draw.py --count 2 --units slc

``--table`` writes elsewhere, for a dry run under ``build/mutants/``. The draw does not mark rows whose
line is gone; ``run.py`` reports them.

The present ``draw.py`` reproduces the committed table. Run on the RTL of the first draw with an empty table
and ``--count 30``, it gives rows M01 to M30 exactly as they were committed, test column included. Run on the
RTL of the second draw with the rows before it and ``--count 4``, it gives M31 to M34 with the same unit, file,
old and new text, kind and operator (their test and status columns were set after that draw). Both were
compared with ``diff``. On the present RTL it also gives the same 30 further rows as the longer script it
replaced.

Running
-------

``dv/mutants/run.py`` runs the rows of the table whose status is ``open``, ``killed`` or ``survived``, or
those of the units or ids you give::

    python3 dv/mutants/run.py --units "snoop common"
    python3 dv/mutants/run.py --ids M03,M17 --record

It first copies ``Makefile``, ``tools/``, ``rtl/``, ``dv/`` and ``sw/`` to ``build/mutants/baseline/`` and
runs each named test there unchanged. If one fails, no mutant is judged and the script exits with 2. With
``--no-baseline`` it skips this step, for a caller that has already passed those tests in the tree. Then,
for each row, it copies the same folders to ``build/mutants/<id>/tree/``, replaces the line (found exactly
once by its text, keeping its indentation), and runs the row's make target there. For a top-level test it
first builds the top-level harness, which elaborates the changed design. For a unit test it first elaborates
the changed top level with slang, because the unit's testbench may not read every file. Two mutants run at
once unless you give ``--jobs 1``.

A copy runs top-level tests in the simulator's harness (``TOP_HARNESS=sim``), which counts no coverage and
builds faster than the coverage harness. When ``ccache`` is on the path, the harness's C++ files are compiled
through it, with ``build/ccache/`` as the cache and paths taken relative to each copy. Those files are the
same in every copy, so after the first build only the changed design is built again. With ``--no-baseline``
an unchanged copy, ``build/mutants/unchanged/``, builds the harness first, so that no two mutants build it
from an empty cache at once. The rows with unit tests run meanwhile. On the shared machine of 8 cores, under a
load average of about 25, the first harness build of a run took 2 min 51 s and each later one about 26 s.

The top-level harness stops a run at 2,000,000 cycles (``EHN_TB_CYCLE_LIMIT``), and its no-progress
watchdog stops a hang after 20,000 cycles without a completion. The unit testbenches have watchdogs of
their own. Either is a failure of the test, so it kills the mutant.

========== =================================================================================================
Verdict    Meaning
========== =================================================================================================
killed     the test failed and the log holds the testbench's own failure report or a failed assertion of
           the RTL, which every test runs with assertions on
survived   the test passed
timeout    the run passed the wall-clock limit of 1,800 s. A timeout is never a kill.
no-build   the changed design does not elaborate or the harness does not build, or the line is found more
           than once. A build error is never a kill.
error      the test failed without a report of the testbench or an assertion. It is never a kill.
gone       the line is not in the file
========== =================================================================================================

Each mutant's folder keeps ``elab.log``, ``build.log`` and ``test.log``. The copy of a killed mutant is
deleted. ``build/mutants/results.tsv`` holds one line per row. ``--record`` writes each verdict into the
status column for you to commit (``timeout`` and ``error`` as ``survived``). The script exits with 1 when a
run mutant is not killed.

The status column holds the verdicts of the last full run, in which every one of the 31 runnable rows was
killed. That run was made with ``--no-baseline --jobs 1``, in two parts, and every test that the rows name
passes in the same tree. The three runnable DVM rows (M44, M46 and M47) were run by ``make test-mutants
MUTANT_UNITS=dvm`` and killed by ``test-dvm``, and M45 was first a survivor. Row M34 is gone, because the
tracker's error flow for an illegal DVMOp split its line in ``ehn_tracker_event.sv`` in two. Rows M36 and M37
are gone, because the exclusive monitor now forms the own-slot hit and the slot decode a cycle ahead and
neither line exists any more. Row M07 is gone, because the formatter now aligns its line with the need count's
new steps (``assign need_dec  =``), so the exact text is no longer in ``ehn_ingress.sv``. The eight ``gone``
rows and the ``no-build`` row were not run, and the waived and
equivalent rows are not run.

In CI
-----

``dv/mutants/test.mk`` adds ``test-mutants`` to ``make test``. It runs the rows of the units listed in
``MUTANT_UNITS``. It depends on the make targets that those rows name, so it starts once they have passed in
the tree, and it then runs ``run.py`` with ``--no-baseline``. A unit is added to that list once every row of it is killed, waived, equivalent or gone,
and from then on its mutants must all be killed::

    make test-mutants MUTANT_UNITS="snoop common tracker"

Survivors
---------

A surviving mutant is closed in one of three ways:

1. A new or stronger test kills it. The row's test column names that test, and its status becomes ``killed``.
2. It is proved equivalent to the RTL. The row becomes ``equivalent``, and note names the proof and where it
   is kept. Where the two copies agree only from reset, which eqy cannot assume, the proof is a SymbiYosys
   miter under ``dv/formal``, run by ``make formal``.
3. It is waived, with its reason in note. At most two rows in the table may be waived.

Waived and equivalent rows are not run.

A miter proof reads the unchanged file and a copy with the row applied, whose module
``dv/mutants/mutant_copy.py`` renames with the row's id (``ehn_sf_vb_m15``). The copy is made inside the
proof's own folder from the committed table, so the proof always checks the row as it stands. Both copies
start in reset from the same state and get the same inputs. The proof is by k-induction, and it fails when
the induction is not decided. The M29 and M33 proofs instead compute the mutant's changed signal beside the
real one from the same signals, which keeps the model to one copy of a large unit. Each proof also has a
cover task, which shows that the proof is not vacuous. For M15 and M29 it reaches a cycle in which the two
copies differ inside, and for M33 a read of a set whose top bit is set. The M15 miter, run as a bounded
check with row M16 (which the victim-buffer unit test kills) in place of M15, fails at step 3.

M15, victim buffer
~~~~~~~~~~~~~~~~~~

The row changes the index that ``first_index`` returns for an empty mask from 0 to 7. Every index drawn
from an empty mask is either unused or read while its valid is low: ``o_alloc_idx`` and ``o_alloc_owner``
without ``o_avail``, ``o_snp`` without ``o_snp_valid``, ``o_vpass`` without ``o_vpass_valid`` and
``o_abort_owner`` without ``o_abort_valid``. The consumers read these payloads only under their valid. The
tag pipe uses the allocation owner only on ``o_vb_alloc_valid`` and asserts that ``i_vb_avail`` is then
set, and it leaves the allocation index unread. The snoop engine pushes a victim snoop only on its valid,
the tag pipe starts a victim pass only on its valid, and the snoop gather matches the abort owner only on
its valid.

``mutant_m15.sby`` proves that every output of the two copies of ``ehn_sf_vb`` matches, each payload while
its valid is asserted and each record address (``o_absorb_addr``) while its ``o_absorbed`` bit is set. It
also proves that every register matches (the held snoop and pass indices while held, the abort owner while
valid, the record slot and entry while ``absorb_wr_r`` is set, and the record addresses while absorbed and
not being written). The only input rule is the one the tag pipe asserts: allocation only while ``o_avail``
is set. The SLC-pull inputs (``i_done_slc``, ``i_slc_done_valid`` and ``i_slc_done``) are free.

The record write (``absorb_wr_r``, ``absorb_slot_r`` and ``absorb_entry_r``) and the record addresses are
left out of the common start state. A record write left over from power-up lands in the reset cycle, in a
different slot in each copy, so the record addresses can differ after reset. No consumer sees this, because
reset clears every ``o_absorbed`` bit and a slot's address is rewritten before its bit is shown again. The
induction is decided at depth 1 in about 15 seconds.

M29, tracker
~~~~~~~~~~~~

The row sets ``txrsp_trk_r`` in two more cases. With no response in either source the slot stays empty and
the flag is never read. When an ingress response is loaded while an entry also waits, the slot holds the
ingress flit but is marked as the tracker's, and when it leaves, ``rsp_done`` pulses for the entry named by
``txrsp_id_r``, the entry the arbiter offered in that cycle. ``rsp_done`` only clears ``rsp_busy_r``, so the
two copies stay equal as long as that entry never has ``rsp_busy_r`` set at that time.

``mutant_m29.sby`` proves this on the tracker alone, with the mutant's flag computed beside the real one
from the same signals. It shows that an entry holds ``rsp_busy_r`` only while its own flit is in the slot,
so the extra pulse always reaches an entry whose flag is already clear, and both copies move to the same
state in every cycle. The entries' response requests and allocations are cut points, free in every cycle,
which keeps the model small and only widens what the proof covers. The induction is decided at depth 1.
The proof reads ``txrsp_valid_r``, ``txrsp_trk_r``, ``txrsp_id_r``, ``rsp_load_en``, ``pick_ingress``,
``rsp_any``, ``rsp_want`` and ``alloc_en`` of ``ehn_tracker`` and ``rsp_busy_r`` of each entry by name, so a
rename or a move of these signals makes the proof stop with an error.

M32, ingress
~~~~~~~~~~~~

The row replaces ``recalc || recalc_q_r`` by ``recalc && recalc_q_r``. The mutant's ``resync`` is low in the
first cycle in which a drain holds requests and in the cycle after the drain request clears. Its only effect at the ports is that
the first PCrdGrant after a drain leaves one cycle earlier. The interface specification (Retry and protocol
credits) now gives the earliest cycle of that grant, and ``test-top-pcrdgrant-after-drain`` checks it, so the
row is run like any other.

M42, stash
~~~~~~~~~~

M42 is waived. The row swaps the two arms of ``o_dec.resp_err = first ? RESP_ERR_OK : i_table.resp_err`` in
the StashOnce branch of ``ehn_stash``. In the request pass the decision table gives RespErr OK for the read
that a StashOnce stands for, so the request pass is unchanged and the requester's Comp keeps OK. The later
passes only gather the line and send the stash snoop, and no completion leaves with their RespErr. The
CompData of a pull takes its RespErr from the pull pass, and the data buffer adds DERR from the line's own
snoop data. ``test-top-stash-pull-derr``, in which the owner returns the line with DERR and the target pulls
it, passes on the mutant with DERR on both beats. This was found by reading the RTL and by that run, not proved
by a tool. The row is one of the two waivers, with M14.

M33, tag pipe
~~~~~~~~~~~~~

The row fills the SLC tag read command ``o_slc_rd`` with ones instead of zeros before the set is written
into it. ``slc_rd_t`` holds only the set, ``SLC_SET_W_MAX`` (11) bits wide, and the next line writes its low
``SLC_SET_W`` bits. In the full build (2,048 sets) ``SLC_SET_W`` is 11, so every bit of the fill is
overwritten.

``mutant_m33.sby`` proves this on the full-build tag pipe, with the mutant's command computed beside the
real one from the same S1 address, and shows that the two are equal in every cycle from reset. Because the
value is the same, nothing that reads it can differ. The initialization walk's ``init_start_r`` and
``init_busy_r`` are cut points, free in every cycle, so that a pass can reach S1 without the 4,096-cycle
walk. This only widens what the proof covers. The induction is decided at depth 2, and the cover task
reaches a read whose set has its top bit set at step 1. The proof reads ``s1.pass.addr`` of
``ehn_tagpipe`` by name. The SECDED decoders of the tag pipe are black boxes with free outputs, because the
proof flow does not read their ``$onehot``.

The proof does not cover the layout build. There ``SLC_SET_W`` is 8, and the mutant drives bits 10 to 8 of
the set high. Run with the layout build's sizes, the same miter fails at step 1. These bits are not read.
``ehn_top`` connects ``o_slc_rd`` only to ``ehn_slc``, which passes it only to ``ehn_slc_tag``, and that
module reads only ``i_rd.set[SLC_SET_W-1:0]``. This was checked by reading the RTL, not by a proof, because
the proof flow cannot elaborate ``ehn_slc_tag``, which uses ``$onehot`` in its logic.

M45, DVM broadcast
~~~~~~~~~~~~~~~~~~

The row changes the index that the broadcast's first-set search in ``ehn_dvm_cast`` returns for an empty mask
from 0 to all ones. The search reads only the broadcast's remaining targets, and its result is used only while
one remains, and a new operation brings its first target from its slot. ``mutant_m45.sby`` proves by
k-induction at depth 1, from reset, that every register and output of the unchanged copy and the mutant copy
stays equal. Its cover task is reached, and a copy with a planted change of an output was not proved equal.

