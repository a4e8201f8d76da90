===============
Reference model
===============

1 Function
==========

The reference model is a transaction-level program in Python 3.11 that uses
the standard library only. It lives in ``dv/ref/`` and was written from the
specification without reference to the RTL. It answers three questions:

- which final states a litmus test may reach under TSO and under RVWMO,
- whether the trace of a run has a legal global order under the model of the
  mode the run used,
- whether the final state of one litmus run is among the allowed states.

The model knows the memory models, not the unit. Both TSO modes (in-order
drain and the request reorder buffer) are checked against ``tso``, because
the reorder buffer must not add outcomes. The RVWMO mode is checked against
``rvwmo``. A run that changes mode part way is checked against ``rvwmo``,
which allows every TSO execution of the same program.

2 Command line
==============

The three commands are listed below. Each one takes ``--model tso`` or
``--model rvwmo``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Command
     - Result
   * - ``python3 dv/ref/grf_ref.py enumerate FILE.lit --model M``
     - Every allowed final state, those that satisfy the condition marked,
       and whether the outcome named by the condition is allowed
   * - ``python3 dv/ref/grf_ref.py check TRACE --model M``
     - ``legal``, or the first violation found with a short cycle of events
   * - ``python3 dv/ref/grf_ref.py outcome FILE.lit STATES --model M``
     - ``allowed`` or ``forbidden`` for every run in ``STATES``

``enumerate`` and ``outcome`` also take ``--engine candidates`` (the default)
or ``--engine order``, which selects one of the two enumeration engines of
section 6.1. A final-state file holds one run per line as ``KEY=VALUE``
pairs with the keys of section 3.3. A run may name any subset of the keys,
and it is allowed when some allowed state agrees on every key it names.

The exit status is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Status
     - Meaning
   * - 0
     - Enumeration done, trace legal, or every run allowed
   * - 1
     - Trace illegal, or at least one run forbidden
   * - 2
     - A file does not parse, a trace cannot be decided (section 4.3), or the
       command line is wrong

3 Litmus files
==============

3.1 Statements
--------------

A litmus file is plain text in which ``#`` starts a comment. Its statements
must come in the order of the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Statement
     - Meaning
   * - ``litmus NAME``
     - Name of the test (letters, digits, ``_``, ``+``, ``.`` and ``-``)
   * - ``init LOC=VALUE ...``
     - Declares every location with its initial value; may repeat
   * - ``core N``
     - Starts the program of core ``N``; cores are numbered 0, 1, ... in order
   * - ``[LABEL:] INSTRUCTION``
     - One instruction of the current core, optionally labelled
   * - ``exists EXPR``, ``~exists EXPR`` or ``forall EXPR``
     - The condition, which must be the last statement

3.2 Instructions
----------------

The instructions are listed below. ``SRC``, ``A`` and ``B`` are a register or
an integer. Registers are named ``r`` followed by a number and all start at
zero.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Instruction
     - Effect
   * - ``ld rD, LOC``
     - Load
   * - ``st LOC, SRC``
     - Store
   * - ``amoOP[.aq|.rl|.aqrl] rD, LOC, SRC``
     - AMO with ``OP`` one of ``swap add and or xor max min maxu minu``;
       ``rD`` receives the old value
   * - ``lr[.aq|.rl|.aqrl] rD, LOC``
     - Load-reserved
   * - ``sc[.aq|.rl|.aqrl] rD, LOC, SRC``
     - Store-conditional; ``rD`` is 0 on success and 1 on failure
   * - ``fence PRED,SUCC``
     - Fence with sets made of ``r`` and ``w``; ``i`` and ``o`` are accepted
       and have no effect; ``fence`` alone means ``fence rw,rw``
   * - ``fence.tso``
     - FENCE.TSO
   * - ``li rD, IMM``, ``mv rD, rS``
     - Register set and copy
   * - ``add``, ``sub``, ``xor``, ``and``, ``or`` ``rD, A, B``
     - Arithmetic modulo 2\ :sup:`64`
   * - ``beq A, B, LABEL``, ``bne A, B, LABEL``, ``j LABEL``
     - Forward branches only, so every loop must be unrolled

Every location is a separate 64-bit word. Values are taken modulo 2\ :sup:`64`
and AMO ``max`` and ``min`` compare them as signed numbers. Writing ``LOC@rN``
in place of ``LOC`` gives the access an address dependency on ``rN`` without
changing its address. A store of a register carries a data dependency, and a
branch on a register a control dependency, on every load the register was
computed from.

3.3 Conditions and outcomes
---------------------------

An outcome holds the final value of every register that some instruction of a
core writes, under the key ``C:rN``, and of every location, under its name.
A register that the path taken does not write keeps zero. The condition is
built from comparisons ``SUM = SUM`` and ``SUM != SUM``, where a sum joins
integers and keys with ``+``. Comparisons combine with ``/\``, ``\/``, ``~``
and parentheses. The outcome named by a test is allowed when at least one
allowed final state satisfies the expression.

3.4 Test set
------------

The files in ``dv/tests/cases/litmus/`` and the published verdict of the outcome
each one names are given below.

.. list-table::
   :header-rows: 1
   :widths: 26 44 15 15

   * - File
     - Shape
     - TSO
     - RVWMO
   * - ``sb.lit``
     - Store buffering
     - allowed
     - allowed
   * - ``sb_fences.lit``
     - Store buffering with FENCE W,R on both cores (DR-1)
     - forbidden
     - forbidden
   * - ``mp.lit``
     - Message passing
     - forbidden
     - allowed
   * - ``mp_fences.lit``
     - Message passing with FENCE W,W and FENCE R,R
     - forbidden
     - forbidden
   * - ``mp_fence_tso.lit``
     - Message passing with FENCE.TSO on both cores
     - forbidden
     - forbidden
   * - ``iriw.lit``
     - Independent reads of independent writes, four cores
     - forbidden
     - allowed
   * - ``iriw_fences.lit``
     - IRIW with FENCE R,R between the reads
     - forbidden
     - forbidden
   * - ``lb.lit``
     - Load buffering
     - forbidden
     - allowed
   * - ``lb_data.lit``
     - Load buffering with data dependencies
     - forbidden
     - forbidden
   * - ``2plus2w.lit``
     - 2+2W
     - forbidden
     - allowed
   * - ``corr.lit``
     - Read-read coherence
     - forbidden
     - forbidden
   * - ``dr4_store_amo.lit``
     - Store then AMO to one word, with a second core's AMO (DR-4)
     - forbidden
     - forbidden
   * - ``lrsc_increment.lit``
     - Increment by LR and SC on two cores
     - forbidden
     - forbidden
   * - ``lock2.lit``, ``lock4.lit``
     - Spin lock by ``amoswap.aq`` with release by ``fence rw,w`` and a store,
       two tries per core, counter increment inside; the condition is a lost
       increment
     - forbidden
     - forbidden

IRIW without fences is allowed under RVWMO because the two reads of a core
may be performed out of order. Multi-copy atomicity shows in
``iriw_fences.lit``, which both models forbid. In ``sb_fences.lit`` the
testbench places ``x`` at a higher line address than ``y`` to reproduce the
DR-1 case.

4 Run traces
============

4.1 Records
-----------

A trace is a text file with one record per line. A record is a keyword
followed by ``KEY=VALUE`` fields in any order. Blank lines and text after
``#`` are ignored, and every other line that does not parse is an error. The
records are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 35 25 28

   * - Record
     - Required fields
     - Optional fields
     - Meaning
   * - ``ld``
     - ``core po addr size rdata``
     - ``addr_dep data_dep ctrl_dep io``
     - Load
   * - ``st``
     - ``core po addr size wdata``
     - ``addr_dep data_dep ctrl_dep io``
     - Store
   * - ``amo``
     - ``core po addr size op rdata wdata``
     - ``addr_dep data_dep ctrl_dep aq rl``
     - AMO
   * - ``lr``
     - ``core po addr size rdata``
     - ``addr_dep data_dep ctrl_dep aq rl``
     - Load-reserved
   * - ``sc``
     - ``core po addr size wdata ok``
     - ``addr_dep data_dep ctrl_dep aq rl``
     - Store-conditional
   * - ``fence``
     - ``core po pred succ``
     -
     - FENCE
   * - ``fence.tso``
     - ``core po``
     -
     - FENCE.TSO
   * - ``init``
     - ``addr size value``
     -
     - Initial memory; bytes not named start at zero
   * - ``line``
     - ``addr data``
     - ``core``
     - Line data seen by the home (section 4.3)

4.2 Fields
----------

The fields are defined in the following table. Numbers are decimal or
hexadecimal with ``0x``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Field
     - Meaning
   * - ``core``
     - Core number
   * - ``po``
     - Program-order index of the operation within its core; must increase
       from one record of the core to the next, and may skip values
   * - ``addr``
     - Physical byte address
   * - ``size``
     - 1, 2, 4 or 8 bytes; an access must not cross an 8-byte boundary, and an
       AMO, LR or SC must be a naturally aligned word or doubleword
   * - ``rdata``
     - The ``size`` bytes read from memory as an unsigned little-endian number
       (not the sign-extended register value); for an AMO, the old value
   * - ``wdata``
     - The value stored; for an AMO, the operand from the core, from which the
       model computes the value written
   * - ``op``
     - ``swap add and or xor max min maxu minu``
   * - ``ok``
     - 1 if the SC succeeded, 0 if it failed
   * - ``pred``, ``succ``
     - Fence sets made of ``i``, ``o``, ``r`` and ``w``
   * - ``aq``, ``rl``
     - 1 for an annotated atomic, 0 or absent otherwise
   * - ``addr_dep``, ``data_dep``, ``ctrl_dep``
     - Comma-separated ``po`` values of earlier reads of the same core on
       which the operation has an address, data or control dependency
   * - ``io``
     - 1 for a device access, which is parsed and left out of the check
   * - ``data``
     - The 64 bytes of the line as one number, byte 0 least significant
   * - ``core`` (``line``)
     - Accepted for the reader and not used

4.3 Rules for the testbench
---------------------------

The records of one core must appear in program order and hold only retired
operations. Records of different cores may interleave in any order.

Every value written must differ from every other value written to the same
footprint and from the initial value. This includes the values that AMOs
write, which the testbench can keep unique with ``amoswap`` of unique
operands, or with ``amoadd`` on a word that only ``amoadd`` writes. Where a
load reads part of a store, or stores of different sizes overlap, each byte a
load reads must also identify its writer. The model finds the store that a
load read from its value and reports a value that no store wrote as a
violation.

The home model writes a ``line`` record each time the data of a line reaches
it from a core (write-back or snoop response with data), and one more record
of every line written during the run after the run has drained. Records of
one line must appear in the order the home received them. Clean lines need
no record.

A trace of more than 400 events must have unique values and a complete set of
line records. A smaller trace may leave both out, and the model then searches
for a write order and read sources that fit. The search is limited to about
4,000,000 event visits, so 10,000 steps at 400 events. A trace that exceeds
either limit cannot be decided, which is an error (status 2).

A short trace of message passing that TSO forbids reads as follows.

.. code-block:: text

   st core=0 po=0 addr=0x1000 size=8 wdata=1
   st core=0 po=1 addr=0x1040 size=8 wdata=1
   ld core=1 po=0 addr=0x1040 size=8 rdata=1
   ld core=1 po=1 addr=0x1000 size=8 rdata=0
   line addr=0x1000 data=0x1
   line addr=0x1040 data=0x1

5 Axioms
========

5.1 Candidate executions
------------------------

An execution holds the memory operations of every core with three relations.
Reads-from (rf) links a write to each read that takes its value. The write
order (co) is a total order of the writes to each location. From-read (fr)
links a read to every write that follows, in co, the write it read. Relations
between operations of different cores are external (rfe) and between
operations of one core internal. Program order restricted to one location is
po-loc.

The unit of location is the cell. A cell is a set of bytes of one doubleword
that the same set of access footprints covers, so every access covers each of
its cells whole. rf and co are kept per cell and lifted to the operations.
Every access is single-copy atomic, including a misaligned access within one
doubleword.

The axioms checked are listed below. Both models have the same coherence and
atomicity axioms and differ in the order axiom.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Axiom
     - TSO
     - RVWMO
   * - Coherence
     - po-loc, rf, co and fr are acyclic
     - Same
   * - Atomicity
     - An AMO reads the write just before it in co; see 5.4 for LR and SC
     - Same
   * - Order
     - TSO program order (5.2), rfe, co and fr are acyclic
     - Preserved program order (5.3), rfe, co and fr are acyclic

5.2 TSO
-------

TSO program order holds between every two memory operations of a core except
a store and a later load. A store and a later load are ordered when a FENCE
with W in its predecessor set and R in its successor set lies between them.
Every AMO, LR and SC, whether the SC succeeds or not, orders all operations
before it against all operations after it, as an x86 locked instruction does.
FENCE.TSO and the ``aq`` and ``rl`` bits add nothing in TSO. A load may read
its own earlier store before that store is visible to other cores, because
rfi is left out of the order axiom.

5.3 RVWMO
---------

Preserved program order follows the RVWMO chapter of the RISC-V unprivileged
specification. Every rule is implemented, as the following table shows.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Rule
     - Operation a is ordered before a later operation b of the same core if
     - Source of the facts
   * - 1
     - b is a store and a and b overlap
     - Addresses
   * - 2
     - a and b are loads of a common byte with no store to it between them,
       and they read that byte from different writes
     - Addresses and rf
   * - 3
     - a is an AMO or SC and b is a load that reads from a
     - rf
   * - 4
     - A FENCE between them orders the kind of a before the kind of b;
       FENCE.TSO orders reads before reads and writes, and writes before writes
     - Fence records
   * - 5
     - a has ``aq``
     - Annotations
   * - 6
     - b has ``rl``
     - Annotations
   * - 7
     - a and b are both annotated atomics (RCsc)
     - Annotations
   * - 8
     - a is an LR and b the SC paired with it
     - Pairing (5.4)
   * - 9
     - b has an address dependency on a
     - ``@`` operands, ``addr_dep``
   * - 10
     - b is a store with a data dependency on a
     - Stored registers, ``data_dep``
   * - 11
     - b is a store with a control dependency on a
     - Branches, ``ctrl_dep``
   * - 12
     - b is a load that reads from a store m between them which has an address
       or data dependency on a
     - Dependencies and rf
   * - 13
     - b is a store and an operation m between them has an address dependency
       on a
     - Dependencies

A trace without dependency fields is checked without rules 9 to 13, which
makes the check weaker, never stricter.

5.4 LR and SC
-------------

An SC is paired with the most recent LR of its core if no other SC lies
between them. A successful SC must be paired, and its address must lie in the
64-byte line of the LR, which is the reservation granule of the unit; a
successful SC without such an LR is a violation. An SC may fail at any time.
Between the write that the LR read and the SC, no core other than the SC's
own may write a byte that the LR read. For a byte that the SC also writes this
is checked in co. For a byte it does not write, the SC is ordered before the
first such write of another core, and the order axiom decides.

6 Derivation of expected values
===============================

6.1 Enumeration
---------------

The default engine enumerates candidate executions. For every combination of
paths through the cores' programs, where each branch and each SC outcome is a
choice, it builds the write order of one location at a time as an
interleaving of the cores' own write orders. An AMO reads the write just
before it. It then picks the write that each load and LR reads among those
coherence allows. After each choice it runs the programs on the values known
so far, drops the choice if a branch goes against the path, and checks the
atomicity and order axioms on what is known, which can only gain edges.
Complete executions that pass all three axioms give the allowed final states.

The second engine builds the global memory order of the RVWMO chapter
directly. It places one operation at a time once every operation that
preserved program order puts before it is placed. A load takes its value
from the latest earlier store of its own core that is not yet placed, else
from the latest placed store. TSO uses the same search with TSO program
order. The engines share only the parser and the program interpreter, and
they must give the same set of final states for every test.

6.2 Trace check
---------------

The checker finds for every read and every cell the write with the value
read. It takes the write order of each cell from the line records. Each
record names a write by its value, and the writes of that write's core since
its previous named write, in program order, fill the order up to it. A record
that goes back to an earlier write or to the initial value is a write-order
violation. When every read has one possible source and every written cell has
its order, the checker builds the execution and tests the axioms once.
Otherwise it searches within the limit of section 4.3 and reports the first
candidate's violation if no candidate is legal.

A violation names its axiom. A cycle is reported from a strongly connected
part of the relation graph, and the shortest one found from up to 200
starting events is printed, with runs of one transitive relation folded into
one step (for example ``co+``).

6.3 Self-tests
--------------

The self-tests run with ``make test-ref``, which runs
``python3 -m unittest discover -s dv/ref -p 'test_*.py'``. They are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_litmus.PublishedOutcomes``
     - The verdicts of section 3.4, hand-counted numbers of final states, and
       14 further shapes (lock without ``aq``, AMOs in store buffering,
       release and acquire, address and control dependencies, the RVWMO
       examples of rules 2, 3, 12 and 13, store forwarding, spurious SC
       failure)
   * - ``test_litmus.EngineAgreement``
     - Equal final-state sets from both engines for every file but
       ``lock4.lit``, every further shape and 80 random programs of loads,
       stores, fences, AMOs, LR and SC, and TSO states within RVWMO states
   * - ``test_litmus.Parser``
     - Rejection of malformed litmus files, outcome keys and conditions
   * - ``test_trace.Shapes``
     - 27 short traces with the expected verdict and axiom under each model,
       malformed records, and the short report cycle
   * - ``test_trace.LitmusRuns``
     - Every RVWMO final state of ten plain litmus tests, written as a trace,
       is legal exactly when the second engine allows it
   * - ``test_trace.RandomRuns``
     - Traces of an operational store-buffer TSO machine (``tso_machine.py``)
       are legal under both models: 40 short runs, and one run of 20,000
       events in under 10 seconds, whose copy with one stale load is caught
   * - ``test_trace.CommandLine``
     - Exit status of every command

On the development machine the whole set ran in about 30 seconds, and the
check of the 20,000-event trace took about 1.7 seconds under each model.

The published verdicts come from the x86-TSO model (Sewell, Sarkar, Owens,
Zappa Nardelli and Myreen, "x86-TSO: A Rigorous and Usable Programmer's Model
for x86 Multiprocessors") and from the RVWMO chapter of the RISC-V
unprivileged specification with its litmus examples.

7 Limits
========

The model does not cover the following.

- Device accesses and the ``i`` and ``o`` fence bits.
- Accesses that cross an 8-byte boundary, which the unit returns as
  misaligned.
- Sub-word locations and ``.w`` arithmetic in litmus files, where every
  location is a 64-bit word.
- Progress. Forward progress, the bound on parked requests and squash counts
  are measured by the testbench.
- Speculation. A trace holds retired operations only.
- Dependencies that the trace does not name (section 5.3).
- Traces beyond the limits of section 4.3.
