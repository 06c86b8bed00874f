Formal verification
===================

We prove with SymbiYosys, at small sizes, the properties that simulation
misses most easily: ordering, exclusive ownership, nothing lost or duplicated,
and progress within a bound. Every proof lives in ``dv/formal``. ``make
formal`` runs ``scripts/formal.sh``, which runs each task of every
``dv/formal/*.sby`` file and every ``dv/formal/*.eqy`` file, two at a time
(``FORMAL_JOBS``), and prints one line per proof with its result, its time and
its log under ``build/formal``. The target fails unless every proof ends in
``PASS``. A failed, undecided, erroring or timed-out proof (600 s by default,
``FORMAL_TIMEOUT``) fails it, and so do a model that contains no assertion and
an eqy run without a proved partition, because the tools pass both.
``scripts/formal.sh`` starts ``sby`` in ``dv/formal`` for every ``.sby`` file,
so the ``[files]`` paths of each file are relative to ``dv/formal``. eqy runs
from the repository root.

Method
------

Yosys proofs take immediate assertions, or a clocked ``assert property`` of
one expression, so every property is written twice:

- A harness under ``dv/formal`` drives the block from free inputs, keeps a
  small shadow model and checks it with immediate assertions. A harness is
  named after its block (``fifo_*``, ``fifo_ram_*``, ``rel_free_*``,
  ``net_prove``).
- A checker under ``dv/bind`` keeps the same shadow and states the same
  properties as concurrent SVA. It is bound into every instance of its block,
  so it runs in every Verilator build under ``make test``.

The design files carry concurrent assertions with implications, which the
Yosys front end refuses. The block is therefore read on its own with
``--ignore-assertions`` and the harness is read in a second ``read_slang``
call, which instantiates the block without parameters. A common-block
harness sees only the block's ports, so its properties are stated there. The
unit harnesses also read a few internal signals, as given under Unit proofs.
The block's own assertions run in Verilator only.

Every harness holds reset in its first cycle and leaves reset free after
that, so each proof covers a reset in mid-traffic and an access in the first
cycle after it. No proof here is bounded. ``abc pdr`` proves a property for
every reachable state. The ``smtbmc yices`` tasks run in prove mode, where a
pass is a k-induction proof, and the results table gives their k. The eqy
``sat`` strategy proves its partition by induction.

Common blocks and the free list
-------------------------------

The FIFO proofs use a tracked value. A free input picks one push, the harness
stores its data and the number of entries ahead of it, counts that number
down on each pop, and requires the word on ``o_data`` to be the tracked one
when the count reaches zero. Because the pick is free, the proof holds for
every push, so no word is lost, duplicated or reordered. A shadow count
checks ``o_count``, ``o_ready`` and ``o_valid`` exactly. In simulation the
checker tracks the next push whenever no word is tracked.

The ECC FIFO is proved on a stand-in for ``kh_ram_1r1w``
(``fifo_ram_ecc_fault_ram.sv``) that corrupts a word as two of its data bits
ask. A word marked for one fault comes back from the RAM with data bit 0
flipped, and a word marked for two faults also has its top check bit flipped.
Data bit 0 marks the tracked word, so the fault hits the field that decides
the order check. At most one word marked for two faults is inside the FIFO at
a time, so a drop can be named from the ports. The harness then checks that
a drop comes only for that word, that the tracked word is either popped
intact at its turn or dropped, that older words leave before it, that a
correction comes only while a word marked for one fault is inside, and that
``o_valid`` is high in the cycle after any cycle in which words are held but
none is shown and none is dropped. The
fault positions are fixed because free positions made the proof at
``DEPTH`` 3 take 5.5 minutes. Correction and detection of every single and
double error are covered by the SECDED unit tests.

The free list proof drives ``kh_rel_free`` with free take and free inputs. A
shadow live bit and the generation of the last free are kept for each index.
kh_rel frees only an index that a launcher holds, which the proof assumes and
the bound checker asserts in every kh_rel simulation. Generation bits above
bit 2 only pass through the list, so the proof holds them at zero to stay
short. It runs at ``NUM_TRACK`` 5, the smallest size at which the list RAM is
written. At 4 the offers are refilled from the list before it holds more than
its two output entries. The free list RAM has no faults in this proof.

.. list-table::
   :header-rows: 1

   * - Proof
     - Block and size
     - Properties
   * - ``fifo_depth3``, ``fifo_depth4``
     - ``kh_fifo``, 4 bits, 3 and 4 entries
     - tracked value, exact count, ``o_ready`` and ``o_valid``
   * - ``fifo_ram_depth3``, ``fifo_ram_depth4``
     - ``kh_fifo_ram``, 4 bits, 3 and 4 entries
     - as ``kh_fifo``, and no ECC report
   * - ``fifo_ram_ecc_depth3``, ``fifo_ram_ecc_depth4``
     - ``kh_fifo_ram`` with ``ECC``, 4 data bits, 3 and 4 entries
     - tracked value across corrections and drops, exact count and
       ``o_ready``, refill after a gap, reports only for faulted words
   * - ``rel_free``
     - ``kh_rel_free``, ``NUM_TRACK`` 5
     - an index is taken only while not live, the two offers taken in one
       cycle differ, an index comes back with the generation it was freed
       with, and after ``NUM_TRACK + 3`` cycles of both launchers ready with
       no free every index is live and no offer is valid
   * - ``host_if_mutant1``
     - ``kh_host_if``, small build
     - mutant row 1 equals the original (see Mutation check)

The checkers under ``dv/bind`` are ``kh_chk_fifo``, ``kh_chk_fifo_ram`` and
``kh_chk_rel_free``. The FIFO checker cannot name a dropped word from the
ports, so it ends the tracking at a drop and keeps checking the count across
it. The free list checker counts dropped words and allows for them in the
return check, and its return bound is also ``NUM_TRACK + 3`` cycles.

Message records are handed out by ``kh_tx`` and not by ``kh_rel``, so this
proof does not cover them. Two more free list proofs did not finish and are
not part of ``make formal``:

- ``NUM_TRACK`` 8 with every generation bit free, stopped after 10 minutes.
- ``NUM_TRACK`` 5 on the corrupting RAM stand-in, with one index at a time
  asking for a drop, stopped after 15 minutes of ``abc pdr``. Bounded model
  checking of it reached 9 cycles in 2 minutes.

The drop rule is therefore proved on the ECC FIFO alone. At the free list it
is covered by the kh_rel unit tests ``free_ecc_single`` and
``free_ecc_double``.

Mutant equivalence
~~~~~~~~~~~~~~~~~~

An eqy file named ``<unit>_mutant<N>.eqy`` compares ``rtl/`` with a copy that
has row N of the mutant table applied, written by ``scripts/mutants.py copy``
into ``build/formal/mutants``. ``host_if_mutant1.eqy`` reads both versions of
``kh_host_if`` at the small build's parameters with their submodules as black
boxes, since only ``kh_host_if.sv`` differs. All matched signals form one
partition, which the ``sat`` strategy proves by induction.

Unit proofs
-----------

We prove ordering, credit and progress properties of ``kh_net``, ``kh_mbx``,
``kh_rx`` and ``kh_axi_m``. Each harness drives every input freely except
where an assumption below restricts it. After ``flatten`` the proof script
connects a few internal signals of the block to undriven wires of the
harness with ``connect -nomap``. These probes carry the induction lemmas and,
for some proofs, name the entry or the pick that an event concerns.
``check -assert`` follows the connections, so a probe that lands on a wrong
or driven net stops the run.

We prove the ``kh_rx`` and ``kh_mbx`` properties on the submodules that hold
them, which keeps each proof small, and take the rules of the enclosing unit
as assumptions at the submodule's ports:

- the ``kh_rx`` answer rule on ``kh_rx_wr``, which holds the in-flight
  packet table, the burst split and the B responses,
- the ``kh_mbx`` publication rules on ``kh_mbx_pend``, which holds the
  pending table, publication and rollback, at 4 entries and 4 sets,
- the ``kh_net`` credit rule on ``kh_net_vc1_ingress``, which holds the VC1
  slot queues and the free mask, at 4 slots.

``kh_net`` and ``kh_axi_m`` are proved whole, ``kh_net`` at ``NUM_PATH`` 4
and 64 credits per VC.
The block RAMs are read through their behavioural models, and no property
depends on their data.

.. list-table::
   :header-rows: 1
   :widths: 44 14 22

   * - Property
     - Block
     - Harness, task
   * - A flit leaves on a VC only while the link partner has a credit of
       that VC for it
     - ``kh_net``
     - ``net_prove``, ``tx_credit``
   * - A copy dropped at the arbiter (for its age or by the mailbox retry
       stop) sends none of its flits. In the cycle after a flit of it is
       discarded, its VC carries no flit other than an answer on VC1, and
       the VC's credits change only by the credits returned and by that
       answer, so a drop takes no credit and gives none back
     - ``kh_net``
     - ``net_prove``, ``tx_credit``
   * - Credits returned never exceed flits taken from the ingress queues
       (VC0, VC1 data and VC1 answers), a credit is returned in every cycle
       in which one is owed, and a partner that sends only on a credit never
       finds VC0 full or VC1 holding 64 flits
     - ``kh_net``
     - ``net_prove``, ``rx_credit``
   * - A VC1 flit is written only to a free slot and read only from a held
       one. Every slot is free or named by exactly one entry of the two slot
       queues, and the held slots, the RAM reads in flight and the two
       output buffers add up to the flit count
     - ``kh_net_vc1_ingress``
     - ``net_prove``, ``vc1_slots``
   * - A VC1 flit that may go by VC1's own state (credits for its packet,
       no answer first, no quiet time) loses at most one cycle, to a VC0 flit
       or a dropped VC0 copy taking its turn
     - ``kh_net``
     - ``net_prove``, ``vc1_free``
   * - The published tail moves only over a slot whose write returned
       without a fault, with no older slot of its VI unpublished
     - ``kh_mbx_pend``
     - ``mbx_prove``, ``publish``
   * - A reserved slot ends once, published or NACKed by the rollback, and
       its entry is not taken again before that
     - ``kh_mbx_pend``
     - ``mbx_prove``, ``publish``
   * - With both answer paths ready, no accept and every slot write
       answered, no reserved slot outlives 4 cycles (``NUM_PEND``)
     - ``kh_mbx_pend``
     - ``mbx_prove``, ``publish``
   * - Every answer, ACK or NACK, leaves only once every burst of its packet
       has its B response, and an ACK only when none of them returned a
       fault
     - ``kh_rx_wr``
     - ``rx_prove``, ``answer``
   * - AR, AW and W keep valid and every payload field stable until ready
     - ``kh_axi_m``
     - ``axi_m_prove``, ``stable``
   * - No AR or AW carries an ID that the port still holds, so at most 32
       reads and 32 writes are outstanding
     - ``kh_axi_m``
     - ``axi_m_prove``, ``outstanding``
   * - Control grant bound, below
     - ``kh_axi_m``
     - ``axi_m_prove``, ``control``

``kh_rx_wr`` issues every burst of a packet, also after a fault, and
answers from its entry table only, so the answer proof covers every answer
of a WRITE or READ_RESP that has writes. Answers that ``kh_rx`` decides
without a write (NACK PROT of a disabled VI, NACK STALE, NACK BUSY) have no
write to wait for. The property holds for NACKs as well as ACKs, so an entry
answered as soon as a permission fault is seen, before the second burst's
response, violates it.

Dropped copies
~~~~~~~~~~~~~~

``kh_net`` drops a tracked copy at its head flit when it is older than
``DRAIN / 2`` or past the mailbox retry stop, and then consumes the rest of
the copy from its stream while a drop flag of the VC is set. The proof takes
a flit as discarded in the cycle in which its head is dropped or in which it
is popped under the flag.

Note that a dropped VC0 copy takes VC1's turn in the cycle it is dropped
although it sends nothing, so that port cycle is idle. The bound of one lost
cycle still holds, because VC1 has the next turn.

``vc1_free`` needs the stream rules of the input ports. With VC1 drops, a
flit offered behind a dropped head that had no tail is consumed as the rest
of that copy, whatever it is. A free VC1 stream could offer a new head there,
and a VC1 head with credits could then lose two cycles. The rules forbid such
a stream, so the task assumes them as ``tx_credit`` does.

VC1 ingress
~~~~~~~~~~~

``kh_net_vc1_ingress`` keeps VC1 flits in two queues of slot numbers over one
64-slot RAM, and a VC1 credit is returned as a flit leaves either output
buffer. When both queues give up a flit in one cycle the second credit is
owed and returned a cycle later. ``rx_credit`` therefore counts both queues
as flits taken and states the return exactly: ``o_rx_credit`` is high in
every cycle in which a flit taken earlier has no credit yet, and never
otherwise. On VC0 at most one credit is owed at a time. On VC1, where two
queues share the slots, the bound is on the count of held flits. A flit
reaches the buffer only while it holds fewer than 64 flits, and
``vc1_slots`` assumes exactly that.

``vc1_slots`` proves the slot bookkeeping on the submodule at 4 slots. Two
larger runs did not finish and are not part of ``make formal``:

- 8 slots with ``abc pdr``, stopped after 15 minutes.
- 8 slots with ``smtbmc yices`` and the lemmas of the 4-slot harness, whose
  induction step was stopped after 6 minutes.

At 64 slots the rule is covered by ``kh_chk_net_vc1_ingress`` in every
Verilator build.

Control grant bound
~~~~~~~~~~~~~~~~~~~

The ``kh_axi_m`` note keeps four IDs and six order entries for the control
class. We state the bound that follows from it and prove its two halves:

- A bulk write is granted only while more than four IDs are free and fewer
  than two bursts wait in the order FIFO, and a bulk read only while more
  than four IDs are free.
- A control write request (AW and first W beat valid) is granted in the
  first cycle in which the AW register can load, an ID is free and the order
  FIFO has room, or in the next such cycle when the other control client is
  granted first. The control read client is granted in the first cycle in
  which the AR register can load and an ID is free.

So, behind any amount of bulk traffic, with ``AWREADY`` high and the control
class holding fewer than four IDs and fewer than six order entries, a control
write asked at cycle t is granted at t or t + 1 and ``o_m_awvalid`` rises at
t + 1 or t + 2, the bound that the ``kh_axi_m`` note states. A control read
asked at t has ``o_m_arvalid`` at t + 1 under the same conditions for reads.

Assumptions
~~~~~~~~~~~

Every harness starts in reset and may assert reset again in any cycle. The
harness state is reset with the block. The other assumptions are:

- ``kh_net``, ``tx_credit`` and ``vc1_free``: each of the three input streams
  keeps the stream rules of the interface. A head names the packet's flit
  count (1 to 17), the flits follow with tail set on the last, and an answer
  is one flit with head and tail set. ``i_time``, the request time on the
  side inputs and every configuration field, ``DRAIN`` among them, are free
  in every cycle, which covers every age and every write of the register.
- ``kh_net``, ``tx_credit``: the link partner returns a credit only for a
  flit of that VC that it holds, so the unit never holds more than 64.
- ``kh_net``, every task: ``i_rx_rst_n`` is the port reset and ``i_rst_n``
  is it registered, so the unit leaves reset one cycle after the capture
  flop, as in ``kh_nic``.
- ``kh_net``, ``rx_credit``: the link partner sends a flit only with a credit
  of its VC, starting from 64 when the port reset ends. A flit sent in the
  last cycle of the unit's reset is therefore counted.
- ``kh_net_vc1_ingress``: a flit arrives only while fewer than 4 flits are
  held, which ``rx_credit`` proves for ``kh_net`` at 64.
- ``kh_mbx_pend``: an accept comes only with a free entry and never for a VI
  that is torn down or killed in the same cycle, and each slot write gets
  exactly one B response, for an entry that is waiting for it. These are the
  rules that ``kh_mbx`` keeps and that ``kh_mbx_pend`` checks with its own
  assertions.
- ``kh_rx_wr``: a job has 1 to 16 beats, and a B response carries the tag of
  an entry in flight that has not yet had a response for each of its bursts.
  A B response is not tied to its AW here, which only widens what is checked.
- ``kh_axi_m``: R and B responses come only for IDs that the port holds.

Bound checkers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Assertions
   * - ``kh_chk_net``
     - ``kh_net``
     - ``a_tx_flit_has_credit``, ``a_rx_credit_freed``, ``a_rx_credit_owed``,
       ``a_drop_no_flit``, ``a_drop_no_credit``, ``a_vc1_not_held_by_vc0``
   * - ``kh_chk_net_vc1_ingress``
     - ``kh_net_vc1_ingress``
     - ``a_slot_taken_free``, ``a_slot_read_held``, ``a_free_mask``,
       ``a_held_queued``, ``a_flits_counted``
   * - ``kh_chk_mbx_pend``
     - ``kh_mbx_pend``
     - ``a_publish_after_response``, ``a_publish_in_order``,
       ``a_rollback_once``, ``a_rollback_slot``, ``a_one_end_per_cycle``,
       ``a_slots_end_when_settled``, ``a_slot_ended_before_reuse``
   * - ``kh_chk_rx_wr``
     - ``kh_rx_wr``
     - ``a_answer_after_responses``, ``a_ack_after_responses``
   * - ``kh_chk_axi_m``
     - ``kh_axi_m``
     - ``a_ar_stable``, ``a_aw_stable``, ``a_w_stable``, ``a_ar_id_unique``,
       ``a_aw_id_unique``, ``a_control_write_wait``, ``a_control_read_wait``,
       ``a_bulk_write_room``, ``a_bulk_read_room``

The ``kh_chk_net`` and ``kh_chk_rx_wr`` checkers as they stand ran in the
unit tests of ``kh_net`` and ``kh_rx`` and in the top-level test
``test_packetizer``. ``kh_chk_net_vc1_ingress`` ran in the ``kh_net`` unit
tests at ``NUM_PATH`` 4. ``a_rx_credit_freed`` checks that no credit is
returned without a flit taken, and ``a_rx_credit_owed`` that a credit is
returned in every cycle in which one is owed, the two halves of
``rx_credit``. The ``kh_mbx_pend`` and ``kh_axi_m`` checkers ran in the
unit tests of ``kh_mbx`` and ``kh_axi_m`` and in the top-level tests
``test_slot_fault_out_of_order``, ``test_burst_two_senders`` and
``test_reset_receiver_in_traffic``. None of these runs had an assertion
failure. A failing checker assertion stops the simulation, so the test
fails.

Each unit proof was also run once with an added assertion that a checked
event never happens: a VC1 payload flit, a VC1 credit, a lost VC1 turn, a
VC1 slot read, a rollback with another slot live, a settled table with
answered slots, an ACK of a split packet, a held W beat, an AW while a write
is outstanding and a control client that lost its turn. Each such run
failed within ten cycles, so the assumptions leave the checked events
reachable. These runs are not part of the ``.sby`` files.

The smtbmc engines reject ``kh_mbx_pend`` because Yosys sees a logic loop at
word level in its flattened netlist. The ``abc`` engines map it bit by bit
and take it, so the ``kh_mbx`` proof uses ``abc pdr``. A failing run there
ends in ERROR rather than FAIL, because ``sby`` writes its trace through the
same SMT export.

Results
-------

One run of ``make formal`` (``FORMAL_JOBS=4 make formal``) gave the results
below. It took 39 s of wall time, and every time is the wall time of one
proof as ``scripts/formal.sh`` reports it, including the Yosys read. A
``smtbmc`` proof is listed with the k of its induction.

.. list-table::
   :header-rows: 1

   * - Proof
     - Depth
     - Engine
     - Result
     - Time (s)
   * - ``fifo_depth3``
     - unbounded
     - abc pdr
     - PASS
     - 1
   * - ``fifo_depth4``
     - unbounded
     - abc pdr
     - PASS
     - 1
   * - ``fifo_ram_depth3``
     - unbounded
     - abc pdr
     - PASS
     - 0
   * - ``fifo_ram_depth4``
     - unbounded
     - abc pdr
     - PASS
     - 1
   * - ``fifo_ram_ecc_depth3``
     - unbounded
     - abc pdr
     - PASS
     - 7
   * - ``fifo_ram_ecc_depth4``
     - unbounded
     - abc pdr
     - PASS
     - 28
   * - ``rel_free``
     - unbounded
     - abc pdr
     - PASS
     - 24
   * - ``host_if_mutant1``
     - unbounded (induction, depth 5)
     - eqy, sat
     - PASS
     - 14
   * - ``net_prove_tx_credit``
     - unbounded (k = 4)
     - smtbmc yices
     - PASS
     - 6
   * - ``net_prove_rx_credit``
     - unbounded (k = 4)
     - smtbmc yices
     - PASS
     - 2
   * - ``net_prove_vc1_free``
     - unbounded
     - abc pdr
     - PASS
     - 3
   * - ``net_prove_vc1_slots``
     - unbounded, 4 slots
     - abc pdr
     - PASS
     - 2
   * - ``mbx_prove_publish``
     - unbounded
     - abc pdr
     - PASS
     - 11
   * - ``rx_prove_answer``
     - unbounded
     - abc pdr
     - PASS
     - 4
   * - ``axi_m_prove_stable``
     - unbounded (k = 2)
     - smtbmc yices
     - PASS
     - 2
   * - ``axi_m_prove_outstanding``
     - unbounded (k = 2)
     - smtbmc yices
     - PASS
     - 1
   * - ``axi_m_prove_control``
     - unbounded (k = 2)
     - smtbmc yices
     - PASS
     - 11

``make formal`` reported 17 of 17 proofs passed in 39 s.
