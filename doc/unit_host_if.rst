kh_host_if
==========

``kh_host_if`` is the host AXI4 slave. It splits every burst into beats, judges
each beat against the access rules it can decide alone, and drives one
``kh_rb_req_t`` per accepted beat onto the register bus. It also owns the global
registers, the per-VI ``ENABLE`` bits, the read-back copy of the context lines
and the free-running ``TIME`` counter.

Beat pipeline
-------------

Each direction has a four-entry address queue (``kh_host_burst``) and a burst
register that produces one line address per beat. INCR, FIXED and WRAP bursts
and every size up to 64 bytes are handled. ``wlast`` is not used for framing,
because the beat count comes from ``awlen``. A round-robin arbiter
(``kh_rr_arb``) picks a write beat or a read beat each cycle, so a stream of
reads cannot hold writes back and the other way round. In a cycle with
``i_rb_hold`` from ``kh_pkt`` no beat is taken, which leaves the register bus
free two cycles later for packetizer work that waits behind register
accesses. Beats keep their order and their answers.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - t
     - W beat accepted or read beat issued
   * - t+1
     - decode register, access rules, ``ENABLE`` and teardown updates
   * - t+2
     - ``o_rb_req`` valid (refused beats stay off the bus)
   * - t+3
     - context and global registers committed and read
   * - t+4
     - ``i_rb_rsp`` ORed with the unit's own answer, B or R entry written

The TX budget of two cycles from the W accept to ``o_rb_req.valid`` is met
exactly. Responses come from flop queues, so ``bready`` and ``rready`` can drop
at any time without losing data. A write burst reserves its B entry when it
starts and a read beat reserves its R entry when it is issued. The queues
hold 8 entries each, which covers the five cycles from issue to queue, so
both a 64-byte store and a 64-byte load sustain one per cycle.

Access rules
------------

Beats are checked alone. When several reasons apply, the lowest number is
reported. The refusal code in the log record and the counter pulse come from
the answer stage, so reasons 5 and 9 (given by the owner through
``i_rb_rsp.err``) are logged like the others. Reason 5 is logged for payload
and command lines and reason 9 for the ring lines.

- ``CH_LAUNCH`` counts as written when any strobe of bytes ``0x48`` to
  ``0x4F`` is set. Reason 8 is given unless all of bytes ``0x48`` to ``0x4B``
  are set.
- ``TD_START`` counts as written when the strobe of byte 0 is set. A write to
  the teardown line without it has no effect.
- An error from this unit's own answer (a context read that met an
  uncorrectable word) is logged with reason 10.
- A ``HOST_SLVERR`` record carries the VI (bits 7:0 of the written data for a
  privileged write with byte 0 strobed in the teardown page), node zero, the
  beat's window offset (address bits 20:0) as its tag and the reason as its
  code. The unit keeps a four-record queue and drops into
  ``o_log_lost`` when it is full.
- A refused read beat returns zero data with SLVERR. A write burst gets
  SLVERR in B when any beat was refused, and its other beats take effect.

Enable and teardown
-------------------

``ENABLE`` is held in flops. A context write that sets bit 0 enables the VI,
and an accepted ``TD_START`` or an ``i_teardown`` pulse clears it. Both
updates are made in the decode stage, so the beat right behind already sees
them. Between an accepted ``TD_START`` and the cycle ``i_td_state`` shows
busy for the same VI, a local flag holds the teardown busy, so rules 6 and 7
cannot be passed in that window. The VI is compared because an ECC teardown
that ``kh_err`` starts in the same window shows busy with another VI, and
``kh_err`` then holds the ``TD_START`` until that teardown ends.

Context read-back
-----------------

Context words ``0x00`` to ``0x20`` are kept in a ``kh_ram_ecc_1r1w`` of
``NUM_VI`` x 320 bits (10 check bits, ``OUT_REG`` 0, RAM code 0x01). The RAM
has no write mask, so a write is a read-modify-write: the read is issued with
the bus request and the merge is written one cycle later. The merged line of
the previous cycle is forwarded, because the RAM returns old data for a read
in the cycle of a write. Unlisted bits are masked on write and on read, so
even a miscorrected word reads as zero there. Bit 0 is read from the
``ENABLE`` flop. A line never written since reset reads as zero through a
per-VI valid flop, because the RAM itself is not reset. With ``ENABLE`` and
the valid flops the unit holds 512 per-VI flops in the large build.

A write that strobes all 40 bytes of the line does not read it. A read whose
word is used (written, not forwarded) reports a corrected error in
``o_ecc.corrected``. An uncorrectable word is handled by the access that
read it:

- a read answers SLVERR with zero data, logged as ``HOST_SLVERR`` with reason
  10, and the report sets ``disable_vi`` when the VI is enabled, so that
  ``kh_err`` tears it down,
- a partial write merges into zero and is never refused, because the units
  that snoop context writes have already taken it. The error is counted and
  logged, and software must write the whole line again.

Every uncorrectable read is counted in ``o_ecc.uncorrected`` and named with
the VI as its index.

Global registers
----------------

The global registers are flops with the reset values of the interface
specification, driven to every unit as ``o_cfg``. ``lifetime_written`` is set
by the first write with any strobe on ``LIFETIME``. ``PATH_ENABLE`` resets to
``NUM_PATH`` ones. ``PATH_STATUS``, ``STATUS``, ``BUILD`` and ``TIME`` ignore
writes.

The answer register holds, per 64-bit slot of a line, only as many bits as
the widest context word or global register in that slot (48, 48, 24, 48, 48,
16, 32 and 24 bits). ``BUILD`` is a constant, so only a flag that the build
line is read is registered and the word is ORed in after the register. No
answer bit is then a flop tied to a constant, and an assertion checks that
the unregistered bits of every answer are zero.

Verification
------------

``dv/tests/unit/host_if`` runs the small build under Verilator with a raw
AXI driver (random valid gaps, ``bready`` and ``rready`` backpressure), an
owner model that answers the bus at latency 2 and refuses some payload and
ring writes, and a Python model of the access rules, context lines and global
registers written from the interface specification.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_reset_and_first_cycle``
     - ready and valid outputs low in reset, AW and AR taken in the first cycle
   * - ``test_access_rules``
     - each reason 1 to 9, counter pulses, log records, refused beats off the bus
   * - ``test_context_and_teardown``
     - strobed read-back, rules 6 and 7 on back-to-back beats, teardown
   * - ``test_global_registers``
     - partial strobes on every global, ``o_cfg``, read-only words
   * - ``test_reset_values_keep_rules``
     - the globals read after reset keep every software rule of the Global
       registers section for M up to 3,000 cycles, with the ``OP_DEADLINE``
       rule worked out for the ``NUM_TRACK`` of both builds
   * - ``test_bursts_random``
     - 300 random bursts of each type and size with refusals and stalls
   * - ``test_long_bursts``
     - 256-beat INCR write and read
   * - ``test_throughput_and_latency``
     - 200 stores in 202 cycles, W to bus within 2 cycles, reads at full rate
   * - ``test_reset_mid_traffic``
     - reset under traffic, then access in the first cycle and fresh state
   * - ``test_axi_master``
     - stores and loads through cocotbext-axi ``AxiMaster``
   * - ``test_context_ecc``
     - single-bit error corrected and counted, double-bit error on a disabled
       VI (SLVERR, zero data, reason 10, no teardown request), a partial write
       over it merging into zero, a whole-line write over a bad line without
       a read, a double-bit error on an enabled VI with ``disable_vi``. Errors
       are injected by flipping bits of the RAM's behavioural array

The random tests keep the VIs and lines that reads check apart from those
that writes change, because the order of a read beat against a write beat is
set by the arbiter and is not visible at the ports.
