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
an eqy run without a proved partition, because the tools pass both. SymbiYosys
runs in the folder of its ``.sby`` file, so ``[files]`` paths start there, and
eqy runs from the repository root.

Method
------

Yosys proofs take immediate assertions, or a clocked ``assert property`` of
one expression, so every property is written twice:

- A harness under ``dv/formal`` drives the block from free inputs, keeps a
  small shadow model and checks it with immediate assertions. A harness is
  named after its block (``fifo_*``, ``fifo_ram_*``, ``rel_free_*``).
- A checker under ``dv/bind`` keeps the same shadow and states the same
  properties as concurrent SVA. It is bound into every instance of its block,
  so it runs in every Verilator build under ``make test``.

The design files carry concurrent assertions with implications, which the
Yosys front end refuses. The block is therefore read on its own with
``--ignore-assertions`` and the harness is read in a second ``read_slang``
call, which instantiates the block without parameters. The harness only sees
the block's ports, so every property here is stated at the ports. The
block's own assertions run in Verilator only.

Every harness holds reset in its first cycle and leaves reset free after
that, so each proof covers a reset in mid-traffic and an access in the first
cycle after it. We use ``abc pdr``, which proves a property for every reachable
state, so no proof here is bounded and no depth needs to be stated. Each
harness was also run once against a broken copy of its block (a wrong pointer
wrap, a push that skips the RAM past an older word, a dropped word passed on
or not counted, two equal first offers, a mutant that is not equivalent), and
each broken copy failed at least one task.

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

Results
~~~~~~~

``make formal`` on 2 parallel jobs:

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Time (s)
   * - ``fifo_depth3``, ``fifo_depth4``
     - PASS
     - 1, 2
   * - ``fifo_ram_depth3``, ``fifo_ram_depth4``
     - PASS
     - 0, 1
   * - ``fifo_ram_ecc_depth3``, ``fifo_ram_ecc_depth4``
     - PASS
     - 6, 32
   * - ``rel_free``
     - PASS
     - 37
   * - ``host_if_mutant1``
     - PASS
     - 29

The run of all 16 proofs under ``dv/formal``, these and the unit proofs below,
took 76 s.

Unit proofs
-----------

This section holds the proofs of kh_net, kh_mbx, kh_rx and kh_axi_m.
