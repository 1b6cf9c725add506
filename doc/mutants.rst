Mutants
=======

A mutant is a deliberate one-line fault in the unit RTL. It is applied to a copy of the repository and never
to ``rtl/``, and the product has no switch that turns it on. The test named for the mutant must fail on that
copy. Each mutant that passes shows a gap in the tests, or a change that does not alter the design.

The slice carries 34 mutants, drawn as 30 and then 4 more. They are kept in one table,
``dv/mutants/table.tsv``, which is committed before any run. The table is the only list of mutants. This page does not repeat it.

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
status      ``open`` (not run yet), ``killed``, ``survived``, ``waived``, ``equivalent``, ``gone`` or ``no-build``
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
runs each named test there unchanged. If one fails, no mutant is judged and the script exits with 2. Then,
for each row, it copies the same folders to ``build/mutants/<id>/tree/``, replaces the line (found exactly
once by its text, keeping its indentation), elaborates the changed design with slang, builds the top-level
harness where the test needs it, and runs the row's make target there. Two mutants run at once unless you
give ``--jobs 1``.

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

In CI
-----

``dv/mutants/test.mk`` adds ``test-mutants`` to ``make test``. It runs the rows of the units listed in
``MUTANT_UNITS``. A unit is added to that list once every row of it is killed, waived, equivalent or gone,
and from then on its mutants must all be killed::

    make test-mutants MUTANT_UNITS="snoop common tracker"

Survivors
---------

A surviving mutant is closed in one of three ways:

1. A new or stronger test kills it. The row's test column names that test, and its status becomes ``killed``.
2. It is proved equivalent to the RTL with eqy or mcy. The row becomes ``equivalent``, and note names the
   proof and where it is kept.
3. It is waived, with its reason in note. At most two rows in the table may be waived.

Waived and equivalent rows are not run.
