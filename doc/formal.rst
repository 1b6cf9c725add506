Formal proofs
=============

SymbiYosys proves a small set of properties on the units where simulation is weakest: order through the
shared FIFO, progress through the round-robin arbiter, lines handed out once by the data-buffer pool, one
memory operation per line in the memory interface, protocol credits in ingress, the pass or fail of
exclusive stores in the exclusive monitor, the order of requests to one line in the tracker, one entry per
line in the victim buffer, and the ring order and Sync rule of the DVM slots. The same properties
run as concurrent assertions in the simulator, under random traffic, so that a property that holds only
because of a proof assumption shows up there.

Each unit has a wrapper, ``dv/formal/ehn_<unit>_fv.sv``. The wrapper instantiates the unit, holds a small
reference model of what the unit must do, and states the properties against that model. Under ``FORMAL``
the properties are immediate assertions in one ``always_comb`` block, which is what the proof flow reads.
Otherwise they are concurrent assertions with ``disable iff`` and implication, for the simulator. The two
blocks use the same reference signals, so they state the same thing. The simulator testbench for each
wrapper is ``dv/formal/sim_<unit>.sv``.

Running
-------

``make formal`` runs every proof and every simulation. ``make formal-prove-<unit>`` and
``make formal-sim-<unit>`` run one of them. Results and logs go to ``build/formal/``. The tasks of one proof
file take job slots from make, so they run side by side when you give ``-j`` and a slot is free, and one after
the other when make's other jobs hold the slots. The exclusive monitor's proof is run
by ``make formal-atomic`` from ``dv/unit/atomic``, which ``make formal`` includes. The equivalence proofs of
surviving mutants run as ``make formal-prove-mutant_m15``, ``make formal-prove-mutant_m29`` and
``make formal-prove-mutant_m33``. They have no simulation, because their second copy exists only inside the
proof.

The target fails when a task fails, when an induction step is not proved (status UNKNOWN), when a cover
point is not reached, and when a task runs past its timeout (900 seconds in each ``.sby`` file, 1,200
seconds for the whole file in ``test.mk``). A simulation fails on any assertion or when its traffic never
reached the tracked case.

How the proofs are built
------------------------

The proof reads the RTL apart from the wrapper, with the RTL's own concurrent assertions switched off,
because the proof flow takes only immediate or single-expression assertions. The unit's size is set when
the RTL is read, so under ``FORMAL`` the wrapper instantiates the unit without parameters.

An item or pair under watch is picked while reset is asserted, from a free input, and held after that.
The proof starts in reset, so the pick is arbitrary and the result holds for every item. The simulator
testbench picks a new one at each reset.

Where an unbounded proof needs facts about state inside the unit, the wrapper declares ``peek_*`` wires.
The proof script ties them to the unit's registers after flattening, and the simulator reads the same
registers by hierarchical name. These proofs depend on the register names below. A rename makes the
script stop with an error, and the target fails.

============================  ===========================================================================
Wrapper                       Registers read
============================  ===========================================================================
``ehn_databuf_pool_fv``       ``free_r``, ``owed_r``, ``count_r``, ``take_onehot_r``, ``owner_has_r``,
                              ``owner_line_r``, ``line_owner_r``
``ehn_sf_vb_m15_fv``          every register of both copies of ``ehn_sf_vb``
``ehn_tracker_m29_fv``        ``txrsp_valid_r``, ``txrsp_trk_r``, ``txrsp_id_r``, ``rsp_load_en``,
                              ``pick_ingress``, ``rsp_any`` and each entry's ``rsp_busy_r``, read by
                              hierarchical name; ``rsp_want`` and ``alloc_en`` are made cut points
``ehn_tagpipe_m33_fv``        ``s1.pass.addr``, read by hierarchical name; ``init_start_r`` and
                              ``init_busy_r`` are made cut points
``ehn_tracker_order_fv``      ``alloc_en``, ``live``, ``retire_sel``, ``has_next``, ``line_addr`` and
                              ``next_id`` of ``ehn_tracker``, and each entry's ``state_r``, ``absorb`` and
                              ``err_flow``, by hierarchical name
============================  ===========================================================================

Results
-------

All sizes not listed are those of ``ehn_pkg``: 64 data-buffer lines and 80 owners (64 tracker entries and 16
victim-buffer TxnIDs), 32 read and 16 write memory slots, 48 requesters, 4 QoS classes and 64 tracker
entries. The data-buffer pool tasks and the bounded memory-interface task run with the bitwuzla solver, and
the others with yices. With direct reads and writes added, the bounded memory-interface task ran past its
15-minute limit with yices at depth 7. It runs at depth 9 with bitwuzla, because an operation issues two
cycles after its command or after the completion it waits for.

======================  ========================  ==================================================  ==================  =====
Unit                    Size                      Property                                            Result              Time
======================  ========================  ==================================================  ==================  =====
``ehn_fifo``            ``WIDTH`` 4, ``DEPTH`` 3  count equals pushes less pops, valid and ready      unbounded (PDR)     1 s
                                                  follow the count, a marked item stays inside and
                                                  pops in its place with its data
``ehn_fifo``            ``WIDTH`` 4, ``DEPTH`` 4  as above                                            unbounded (PDR)     3 s
``ehn_rr_arb``          ``N`` 4 and 5             valid when any request, grant one-hot, a subset of  unbounded (PDR)     1 s
                                                  the requests and equal to its index, a held
                                                  request granted within ``N-1`` other grants
``ehn_databuf_pool``    full                      a taken line is never held, two takes differ, the   unbounded           24 s
                                                  free mask is the complement of the held set, the    (k-induction,
                                                  count equals a reference count, the offered lines   depth 1)
                                                  are free and one-hot, the next picks are offered
                                                  lines, ``o_freed`` pulses once per freed line
``ehn_databuf_pool``    full                      an owner lookup returns a line that owner holds     unbounded           45 s
                                                                                                      (k-induction,
                                                                                                      depth 1)
``ehn_databuf_pool``    full                      all of the above, plus the count equals the number  bounded, depth 8    69 s
                                                  of set bits of the free mask, the offered count,
                                                  and ``o_all_free``
``ehn_memif``           full, two lines           no operation is sent to a line while another to it  bounded, depth 9    218 s
                                                  is in flight, a marked command is sent after every
                                                  older one to its line, a read or direct write is
                                                  sent once per command with the return node of its
                                                  command, write data once per DBID, the write data
                                                  of an SLC victim only after its line has filled,
                                                  and every ReadReceipt and direct-write Comp
                                                  reaches its tracker entry two cycles later
``ehn_ingress``         full                      no PCrdGrant to a (requester, class) pair without   bounded, depth 9    62 s
                                                  a RetryAck owed to it, and a followed credit is
                                                  the next granted in its class (in every class when
                                                  every floor is 0) once no credit is owed ahead of
                                                  it, while fewer than 86 class credits are owed.
                                                  In a drain with no DVM slot live no request is
                                                  taken and no class PCrdGrant leaves, in every
                                                  drain no DVM PCrdGrant leaves and no DVMOp with
                                                  ``allow_retry = 1`` gets a slot (grants already
                                                  in the response slots aside)
``ehn_atomic_mon``      4 slots, two lines        an exclusive store passes exactly when a reference  bounded, depth 10   67 s
                                                  model of the slots says its slot holds the line,
                                                  under every operation (unique grants included)
``ehn_atomic_mon``      64 slots, two lines       as above                                            bounded, depth 8    173 s
``ehn_sf_vb``           full, two copies          mutant M15 matches the RTL at every output (each    unbounded           15 s
                                                  payload under its valid, each record address under  (k-induction,
                                                  its absorbed bit) and in every register             depth 1)
``ehn_tracker``         full, response requests   mutant M29 leaves every register of the RTL         unbounded           56 s
                        and allocations free      unchanged: the extra ``rsp_done`` reaches only an   (k-induction,
                                                  entry whose ``rsp_busy_r`` is clear                 depth 1)
``ehn_tagpipe``         full, initialization      mutant M33 drives the same SLC tag read command     unbounded           24 s
                        walk free                 as the RTL in every cycle                           (k-induction,
                                                                                                      depth 2)
``ehn_sf_vb``           full, lines of 2 address  no two valid entries hold one line, a valid entry   unbounded           7 s
                        bits                      keeps its line, an entry that leaves is reported    (k-induction,
                                                  on ``o_freed`` in that cycle, an allocation takes   depth 2)
                                                  a free entry
``ehn_tracker``         full, allocations held    at most one active entry per line, an entry starts  bounded, depth 12   345 s
                        to entries 0 to 3, lines  only after every older live entry to its line has
                        of 2 address bits,        started, a chained entry leaves the chain no later
                        events tied off,          than 3 cycles after the entry ahead of it retires
                        watchdog off
``ehn_dvm``             4 slots, 3 participants,  slots are allocated and freed in ring order, a      bounded, depth 12   48 s
                        watchdog off, inputs      slot frees only after its Comp, no Sync is
                        held to legal traffic     broadcast while an older operation is
                                                  unfinished, and no Comp leaves before every
                                                  answer is in
``ehn_dvm_cast``        full, two copies          mutant M45 matches the RTL in every register and    unbounded           \-
                                                  output                                              (k-induction,
                                                                                                      depth 1)
======================  ========================  ==================================================  ==================  =====

The mutant proofs are described with their rows in the mutant documentation. Their times are processor
times, as the wall-clock time depended on the load of the machine. Each also has a cover task. For M15 and
M29 it reaches a cycle in which the two copies differ inside (step 1 for M15, step 2 for M29). For M33 it
reaches, at step 1, an SLC tag read whose set has its top bit set, in 26 seconds. The M33 proof holds for
the full build only. With the layout build's sizes the same miter fails at step 1.

An entry is active on its line from the cycle it leaves the new and chained states until it is freed, unless
it completes through the error flow or is absorbed. The victim-buffer proof assumes that every allocation goes
into a free entry and names a line that no valid entry holds, which the snoop filter and the tag pipe
guarantee and no proof here covers. The tracker proof uses the ABC bmc3 engine and has no cover task. With the
absence of a chained start asserted in a copy, the engine finds one at step 8, so depth 12 spans a full chain
hand-off and the 3-cycle bound. Expiry and absorbing entries are left to the simulation, which binds the same
checker to the tracker's unit testbench, whose traffic includes every event and absorbing entries, and fails
when no chained request starts, and to the absorb testbench (``test-tracker-absorb``), which holds a pass in the
tag pipe while the entries behind it expire and are cleared.

Depth counts cycles from reset, reset included. The bounded memory-interface run reaches a second
operation to the watched line at step 8, and the bounded ingress run reaches a PCrdGrant at step 6. Both
are checked by cover tasks (``reach``), which take 58 and 55 seconds. The ingress cover task also reaches a
request taken in a drain with a live DVM slot at step 3, a drain that holds the link after its last slot is
freed at step 4, and a class PCrdGrant with a live slot and a credited DVMOp given its slot in a drain at
step 7. The memory-interface cover task also
reaches a memory event for a direct operation after the watched line was used, at step 7.

Assumptions
-----------

The unit's inputs are free except for the rules below. Each is a rule of the interface specification or a
limit of the proof, and each is met by the simulator testbench.

* ``ehn_databuf_pool``: a take only within ``o_free_count``, two takes for two different owners below 80,
  a free or hand-off only of a line that is held, and three frees in one cycle name three different lines.
  The unbounded task also requires that a take finds a free line in the reference set, which follows from
  the first rule once the count and the mask agree (checked by the bounded task and by the simulator).
  The owner-lookup task assumes the pool facts proved by the first task and looks up the watched owner.
* ``ehn_databuf_pool``: at most 124 frees wait to be announced on ``o_freed``. See the limit below.
* ``ehn_memif``: commands only into a free slot, one outstanding read or direct write per tracker entry, a
  direct command never returns to the slice's own node ID, which stays steady, memory answers only operations
  it was sent, each answer once (CompData for a read, ReadReceipt for a direct read, Comp for a direct write),
  and write data is reported done only after it left. Commands name the watched line or the line next to it,
  which keeps the bounded search small.
* ``ehn_ingress``: the configuration is steady after reset, only the watched pair sends with ``allow_retry
  = 0`` and only while it holds a credit, and an entry retires only from a class that holds one.

What is not proved
------------------

* The data-buffer pool announces each freed line by one pulse of ``o_freed``, counted in a 7-bit backlog.
  When more than one line is freed per cycle for a long time (two takes and two frees in every cycle), the
  backlog passes 127 and wraps, and pulses are lost. In a run of 400 such cycles 798 lines were freed and
  414 pulses sent. The proof therefore assumes a backlog of at most 124.
* The count of the data-buffer pool is related to its free mask only to depth 8, because the induction
  step does not finish with a population count of 64 bits. The unbounded proof relates the count to a
  reference count and the mask to a reference set.
* The memory-interface proof is bounded and uses two lines. It covers two operations in order on one line
  and an operation to the other line passing them, not long chains.
* The tracker order proof runs with the watchdog off and no absorb clear. With the watchdog tick, its limit
  and the clear left free at depth 16, the bounded search found no failure through step 14, and step 14 alone
  took 11 minutes of solver time, so that form stays out of ``make formal``.
* The ingress proof is bounded at depth 9. It covers a first RetryAck and PCrdGrant, and the grant order of a
  followed credit. The fairness bound of 48 grants is measured by the retry tests and is not proved.
* No property here states progress for the data-buffer pool, the memory interface or ingress. A lost wake
  or a request that never issues is found only by the tests.
* The exclusive monitor is proved only to depth 10 with 4 slots and depth 8 with 64. An unbounded run (PDR)
  did not finish within 10 minutes.
* The DVM proof is bounded at depth 12 with the watchdog off, so expiry and the notes of expired uses, which
  need a slot's third use, are checked only by the DVM unit testbench and the top-level tests. Depth 14 did
  not finish within the 15-minute limit. Its checker does not model the notes.
* ``ehn_snoop_gather`` has no wrapper. Its merge of up to 32 snoop responses per owner is checked by the
  snoop unit testbench against its model.
