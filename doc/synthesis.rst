Synthesis and timing
====================

We synthesize ``kh_nic`` with the OpenROAD flow on the ASAP7 PDK and time the
netlist at the slow corner against one 400 MHz clock. The flow reads the RTL
through ``read_slang`` from the same file lists as simulation
(``rtl/kh_nic_large.f``, ``rtl/kh_nic_small.f`` or the reduced layout set
``rtl/kh_nic_layout.f``) with ``SYNTHESIS`` defined, so every RAM over 4,096
bits is tiled onto ASAP7 macros by its wrapper. The configuration is
``syn/config.mk`` and the constraints are ``syn/constraint.sdc``. Both builds
are far past the specification's limit of 40,000 cells for laying out a
block whole, so ``make pnr`` lays out the units one at a time at the layout
set.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make synth``
     - Synthesis of the large build, timing and netlist checks in
       ``build/syn/large``
   * - ``make synth SYN_BUILD=small``
     - The same for the small build, in ``build/syn/small``
   * - ``make synth SYN_BUILD=layout``
     - The same at the layout set, in ``build/syn/layout``. Its netlist is
       the one that the netlist simulations run
   * - ``make pnr``
     - The stock flow through routing and the final report, unit by unit at
       the layout set, in ``build/syn/pnr/<unit>``, each run checked by
       ``check_pnr.py`` (``PNR_UNITS``, ``PNR_BUILD`` and ``PNR_CORES``
       select the units, the build and the flow's thread count)
   * - ``make netlist_test``
     - One two-NIC cocotb test on the layout netlist in Icarus
   * - ``make netlist_reset``
     - The layout netlist started from X in Icarus, with every control
       output checked after reset
   * - ``syn/scripts/constant_flops.sh large``
     - The register bits that Yosys ties to a constant
   * - ``syn/scripts/flop_groups.py <netlist>``
     - Flops of a synthesized netlist grouped by register, largest first

``make synth`` writes three reports into the build folder:

- ``synth_timing.txt`` holds the cell count, area, macros, setup WNS and TNS,
  the figures per unit and the 20 worst endpoints (start, end, slack).
- ``synth_paths.txt`` holds the full detail of those 20 paths, and
  ``synth_hold.txt`` the worst hold paths.
- ``netlist_check.txt`` lists latches, flops fed by a tie cell or by nothing,
  and flops that only hold their own output. The target fails if any is
  found.

A single unit is synthesized from the same configuration and constraints by
naming it, for example ``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=syn/config.mk WORK_HOME=build/syn/units_large/rel KH_BUILD=large
KH_UNIT=rel synth``. The unit then gets the build's parameters wherever it has
parameters of the same name, and its own defaults (the large sizes) otherwise.
The two scripts of ``make synth`` run on it through the flow's ``run`` target
with ``KH_REPORT_DIR`` set.

The flow itself needs ``FLOW_HOME`` from the environment, and the targets stop
when it is not set. They set
``TMPDIR=/tmp`` because ABC hangs on a long temporary path.

Settings
--------

- Yosys runs with ``SYNTH_ARGS = -noabc`` and an empty ``ADDER_MAP_FILE``, and
  the flow maps the logic with its own ABC script afterwards.
- ``CORNERS = WC BC``. Synthesis and the reported setup figures use the slow
  corner (``WC``), and hold is checked at both.
- The flow refuses an inferred memory over 4,096 bits. Two FIFOs are inferred
  as memories just above that size (``u_host_if.u_r_fifo``, 8 x 523, and
  ``u_pkt.u_engine.u_send.u_data``, 4 x 1,025). We raise
  ``SYNTH_MEMORY_MAX_BITS`` to 16,384 so that they map to flops as written.
  Every RAM array above 4,096 bits is already on macros through the wrappers.
- Synthesis is hierarchical (``SYNTH_HIERARCHICAL = 1``,
  ``SYNTH_MINIMUM_KEEP_SIZE = 2000``), so ABC maps one module at a time.
  Flat synthesis of the whole block did not finish. Note that constants are
  not propagated across a kept module boundary, so a field that is constant
  in one build must be cut in the RTL of the module that registers it.
- The macros that the wrappers place are listed in ``ADDITIONAL_LEFS`` and
  ``ADDITIONAL_LIBS``, and the flow treats them as black boxes in synthesis.
  A wrapper that picks another size makes synthesis stop on an unknown module.

Constraints
-----------

There is one clock and no timing exception, neither in the constraints nor
in ``synth_timing.tcl``.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value (ps)
     - Reason
   * - ``i_clk`` period
     - 2,500
     - 400 MHz
   * - input delay, max
     - 500
     - partner clock-to-output and wire, a fifth of the period
   * - input delay, min
     - 50
     - partner fastest clock-to-output
   * - output delay, max
     - 500
     - partner setup and wire
   * - output delay, min
     - -20
     - partner hold time

The synchronous reset ``i_rst_n`` is timed as an ordinary input. Every
input except ``i_clk`` gets both a minimum and a maximum input delay, and
every output both output delays.

We keep the reset port's load small. ``i_rst_n`` drives only these:

- the reset stage ``u_rst`` of kh_nic, one flop per unit, which clears as
  the port falls and is released on a clock edge (recovery and removal at
  the clear pin, setup and hold at D),
- the RX capture flop of kh_net, which leaves reset with the port so that a
  flit in the first cycle after reset is kept,
- the AND gates that hold the valid and ready outputs low, which are short
  port-to-port paths.

Each stage flop drives the reset tree of one unit, so no reset net spans the
block. ``repair_design`` buffers nothing before placement, so
``synth_timing.tcl`` times each tree as one unbuffered net from its stage
flop, and the summary also gives setup with the paths from the stage flops
left out. ``make pnr`` of a unit times its buffered tree from the unit's
``i_rst_n`` port with the usual 500 ps input delay, which stands for the
stage flop's clock-to-output and wire. ``check_netlist.tcl`` fails when the
synthesized kh_nic does not hold one stage flop per unit. Only the first
results below (Small build of the current release) were taken with the
stage.

The port delays are taken from the clock at one of the block's own flops
(``-reference_pin``, the first edge-triggered register clock pin), because
the host, memory and fabric partners hang on the same clock tree. Before
clock tree synthesis that pin sees the ideal clock, so synthesis timing is
unchanged. After it, the port delays follow the tree's insertion delay at
each corner. Taken from the ideal clock edge instead, every input bit of
kh_axi_m failed hold by up to 125 ps after clock tree synthesis, and the
flow stopped at its hold buffer limit after 3,649 buffers.

Because ``VERILOG_FILES`` holds only the package, the flow does not notice an
RTL change, so ``make synth`` starts with the flow's ``clean_synth``.

Netlist checks
--------------

``check_netlist.tcl`` fails ``make synth`` on any latch cell, on any flop whose
``D`` is driven by a tie cell or by nothing, and on any flop that only feeds
its own ``QN`` back through an inverter.

The flow drops initial values without a warning, and Yosys replaces a
register that never changes by a constant, so such a register leaves no flop
behind to check. ``constant_flops.sh`` therefore reads the RTL as synthesis
does, runs only the Yosys flop optimization and lists every register bit that
it ties to a constant or finds holding its own value. These bits are reviewed
by hand.

Results
-------

Small build of the current release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYN_BUILD=small`` on the RTL of the current release took about
20 minutes for Yosys and ABC. The netlist check passed with 11 reset stage
flops, each an ASAP7 flop with an asynchronous clear.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells, flops, macros
     - 1,052,936, 162,302, 194
   * - area
     - 183,360 um2
   * - setup WNS / TNS
     - -402.0 ps / -267,838 ps, 1,165 endpoints, every one on an unbuffered
       reset tree (1,164 in kh_rx, one in kh_fmt)
   * - setup WNS / TNS without the reset trees
     - -7.9 ps / -70.2 ps
   * - ``i_rst_n`` to the stage flops
     - +2,007.2 ps (recovery)
   * - hold WNS, WC / BC
     - +21.8 / -2.0 ps

The failing data path starts at the room flag of a kh_fmt transmit ring and
runs through kh_tx_src's resend and launch choice, a chain of ten fanout
buffers in kh_tx_launch, the chunk-end add of kh_rx_rtab's open and its
SECDED encoder into the read table RAM (bit 86 of every word). It is the
first run of this tree, and no change has been made for it yet.

``make synth`` of the large build on the same RTL took about 40 minutes and
gave 1,403,514 cells, 187,519 flops, 495 macros and 312,713 um2. Setup is
-437.3 ps (TNS -1,606,118 ps, 4,087 endpoints) on the reset trees, and
-48.9 ps (TNS -51,933 ps) without them, on the same path as the small
build's, from kh_fmt's transmit turn into kh_rx_rtab's read table RAM and
bitmap. Hold is +21.8 / -2.0 ps, and the netlist check passed with the 11
stage flops.

Large build before the per-VC resend lane
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` was run on the tree with the landing regions, the page-fault
cancel, the launch by ring room and the out-of-order resend slots, before
the resend lane got a side for each VC and before the kh_net fix below.
Yosys and ABC took about 2 hours on a machine shared with three layouts and
the unit tests, and the timing and netlist checks 12 minutes more. The
netlist check passed (165,769 flops, no latch, no constant-driven or
self-held flop).

.. list-table:: Large build (``make synth``), tree before the per-VC resend lane
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 1,256,015
   * - flops
     - 165,769
   * - area
     - 283,652 um2
   * - macros
     - 461
   * - setup WNS / TNS, slow corner
     - -48.2 ps / -372.6 ps, 17 failing endpoints (as mapped -196.1 ps)
   * - hold WNS, slow / fast corner, ideal clocks
     - 47.8 / -2.0 ps

Every failing endpoint is a CRC data-term flop of a kh_fmt transmit ring, at
the end of one path. It starts at the read pointer of kh_tx_src's
descriptor FIFO, passes kh_fmt's ring grant (about 500 ps with the buffer
tree of the grant index), the avoided path of a resend into kh_net's 16-path
round robin (about 1,080 ps), and returns as the path ID into the head flit
and the CRC terms. The same path had +112.0 ps on the previous release's
tree. kh_net now finds the first two usable paths from registered state, so
the late avoided path only selects between them. Alone at the large build,
kh_net's logic from the avoid input to ``o_path_id`` went from 964.6 to
489.4 ps, and its worst port path is now from ``i_cfg`` (+564.3 ps). Taking
the 475 ps saved off the failing path gives about +400 ps, an estimate only,
because the whole block was not synthesized again.

Large build with the stage-1 lookup fix
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` was run on the tree with random initial state, the resend lane
of 24, the operation deadlines, the teardown fence and kh_rel's stage-1
lookups taken off the allocation wait path, but before the landing regions,
the page-fault cancel, the launch by ring room and the out-of-order resend
slots. It meets the clock before placement, and the kh_rel path that failed
by 18.5 ps before now has +120.3 ps. The netlist check passed (166,064 flops,
no latch, no constant-driven or self-held flop). Yosys and ABC took 3 hours
38 minutes on a machine shared with layouts and simulations, at 3.2 GB peak.

.. list-table:: Large build (``make synth``)
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 1,255,222
   * - flops
     - 166,064
   * - area
     - 283,599 um2
   * - macros
     - 461 (fakeregfile 128x64: 374, 64x64: 54, 32x46: 33)
   * - setup WNS / TNS, slow corner
     - +112.0 ps / 0, no failing endpoint (as mapped, before
       ``repair_design``: -192.4 ps)
   * - hold WNS, slow / fast corner, ideal clocks
     - 47.8 / -2.0 ps
   * - worst paths
     - kh_tx_src into the CRC data term of kh_fmt's VC1 ring (+112.0 ps),
       kh_rel's allocation index into stage 1 (+120.3 ps), kh_tx_db's ring
       pointer RAM read into its write data (+123.7 ps)

The largest units are kh_tx (377,617 cells, 52,637 flops), kh_rel (211,401,
26,796) and kh_rx (158,337, 23,714). The final tree of this release was not
synthesized.

Small build after the fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYN_BUILD=small`` was run again on this release with the two
fixes at the end of this section. It meets the clock before placement, and
its netlist check passed (156,914 flops, no latch, no constant-driven or
self-held flop). ``constant_flops.sh`` lists the same six kh_tx_plan bits as
before.

.. list-table:: Small build (``make synth SYN_BUILD=small``)
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 995,608
   * - flops
     - 156,914
   * - area (um2)
     - 162,377
   * - macros
     - fakeregfile 128x64: 40, 64x64: 58, 32x46: 24
   * - setup WNS (ps)
     - 151.5
   * - setup TNS (ps)
     - 0
   * - failing endpoints
     - 0
   * - hold WNS, WC / BC (ps)
     - 47.8 / -2.0
   * - Yosys and ABC wall time
     - 23 min 46 s, 2.0 GB peak

The worst hold path is the one described below, a flop into the write data
pin of a fakeregfile macro (here in kh_cq's record store), with ideal
clocks. The 20 worst setup endpoints share one path, from kh_mbx_pend's
valid register to kh_mbx_ptr's published-tail RAM, whose 32 entries sit
below the macro size and are flops.

.. list-table:: Small build after the fixes, 20 worst endpoints
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
   * - ``u_mbx/u_pend/valid_r[18]``
     - ``u_mbx/u_ptr/u_ptail_ram`` entries 10 to 29, bit 38
     - 151.5 each

.. list-table:: Cells and flops per unit, small build after the fixes
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
   * - top level
     - 2,948
     - 2
     - 265
   * - kh_axi_m
     - 14,393
     - 2,637
     - 2,069
   * - kh_cq
     - 81,855
     - 13,568
     - 11,560
   * - kh_err
     - 26,371
     - 4,346
     - 3,609
   * - kh_fmt
     - 56,047
     - 6,619
     - 12,526
   * - kh_host_if
     - 38,802
     - 7,587
     - 6,491
   * - kh_mbx
     - 155,119
     - 20,804
     - 22,381
   * - kh_net
     - 35,209
     - 6,995
     - 9,429
   * - kh_pkt
     - 144,211
     - 23,856
     - 21,723
   * - kh_rel
     - 138,918
     - 22,392
     - 21,043
   * - kh_rx
     - 102,620
     - 16,716
     - 17,586
   * - kh_tx
     - 199,115
     - 31,392
     - 33,696

Large build after the fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` of the large build was run twice in this release. The first
run took the RTL of the small run above with the kh_rel allocation register
added (the allocation words written a cycle after the launch). The second
took a later tree that also has the drain counted from the last unanswered
copy, the resend lane of kh_tx and kh_pkt, and kh_net's copy age bound, but
not the kh_rel review fixes that followed. Yosys and ABC took 41 minutes in
the first run, at 3.2 GB peak.

.. list-table:: Large build (``make synth``)
   :header-rows: 1

   * - Figure
     - First run
     - Second run
   * - cells
     - 1,179,747
     - 1,212,137
   * - flops
     - 155,906
     - 163,057
   * - area (um2)
     - 262,832
     - 270,270
   * - macros
     - 414
     - 422
   * - setup WNS (ps), after ``repair_design``
     - 23.8
     - -18.5
   * - setup WNS (ps), as mapped
     - -944.8
     - -1,108.6
   * - failing endpoints
     - 0
     - 1
   * - hold WNS, WC / BC (ps)
     - 47.8 / -2.0
     - 47.8 / -2.0
   * - netlist check
     - passed
     - one constant flop

In both runs the worst endpoints start at kh_rel's registered allocation
index (``u_rel/u_pipe/o_alloc_link_index``), which the issue select compares
so that an event of the entry being written waits a cycle, and end at the
stage-1 live, fresh and departed bits that are looked up by the issued index
(``s1_live`` 23.8 ps and -18.5 ps, ``s1_fresh`` 65.6 ps and 23.4 ps). The next
path runs from a kh_tx_src flop into kh_fmt's VC1 CRC terms (105.3 ps and
59.2 ps). The second run grew kh_tx by 5,600 flops for the resend lane and
queues. Its netlist check found bit 2 of kh_rel's count of uncorrectable
tracking words tied low, because at most three words of an entry can be
lost in one read. That count is now two bits wide. The kh_rel path is not
fixed, and neither build was synthesized on the final tree.

Largest flop groups
~~~~~~~~~~~~~~~~~~~

``flop_groups.py`` groups the flops of the small-build netlist by register.
The 20 largest groups hold 61,028 of the 156,914 flops. Eleven of them are
RAM wrappers (one under a FIFO) whose arrays sit just below the 4,096-bit
macro threshold, so the wrapper builds them from flops, and one more is the
32-entry error log FIFO. These twelve hold 35,616 flops and are marked
below, because a fakeregfile tile holds them in a fraction of the area (a
64x64 tile is 234 um2 for 4,096 bits). The shallow wide FIFOs and staging
registers are read and written in the same cycle at full rate, and the
pending-message table is searched by key in every entry, so they stay in
flops.

.. list-table:: 20 largest flop groups, small build
   :header-rows: 1

   * - Register
     - Flops
     - Module
     - Purpose
     - RAM cheaper
   * - ``u_host_if.u_r_fifo``
     - 4,184
     - kh_fifo
     - host read-data FIFO, 8 x 523
     - no
   * - ``u_pkt.u_engine.u_send.u_data``
     - 4,100
     - kh_fifo
     - packetizer payload FIFO, 4 x 1,025
     - no
   * - ``u_rel.u_pipe.u_store.u_msg_ram``
     - 4,032
     - kh_ram_ecc_1r1w
     - message records, 48 x 84 with ECC (table)
     - yes
   * - ``u_mbx.u_pend.msg_r``
     - 3,712
     - kh_mbx_pend
     - pending mailbox messages, 32 entries searched by key (table)
     - no
   * - ``u_tx.u_msg.u_plan.u_plan_fifo``
     - 3,704
     - kh_fifo
     - planned packets, 8 x 463 (pipeline staging)
     - no
   * - ``u_pkt.u_cmd.g_chan[0..3].u_ram``
     - 4 x 3,328
     - kh_ram_ecc_1r1w
     - per-VI command lines of each channel, 32 x 104 (table)
     - yes
   * - ``u_rel.u_wheel.g_next.u_next``
     - 3,328
     - kh_ram_ecc_1r1w
     - timer wheel links, 128 x 26 (table)
     - yes
   * - ``u_net.g_stream.u_stream``
     - 3,304
     - kh_fifo
     - transmit stream skid buffer, 2 x 1,652
     - no
   * - ``u_mbx.u_ctx.u_ram``
     - 2,784
     - kh_ram_ecc_1r1w
     - mailbox context per VI, 32 x 87 (table)
     - yes
   * - ``u_tx.u_db.u_ctx_ram``
     - 2,784
     - kh_ram_ecc_1r1w
     - descriptor ring context per VI, 32 x 87 (table)
     - yes
   * - ``u_rel.u_pipe.u_issue.u_ans_fifo``
     - 2,464
     - kh_fifo_ram
     - answers waiting to issue, 32 x 77 (FIFO on a RAM wrapper)
     - yes
   * - ``u_rx.u_wr.u_w``
     - 2,308
     - kh_fifo
     - memory write beats, 4 x 577
     - no
   * - ``u_err.u_log_fifo``
     - 2,304
     - kh_fifo
     - error log records, 32 x 72 (FIFO)
     - yes
   * - ``u_cq.u_ctx.u_ctx_ram``
     - 2,304
     - kh_ram_ecc_1r1w
     - completion queue context per VI, 32 x 72 (table)
     - yes
   * - ``u_tx.u_db.u_ptr_ram``
     - 2,304
     - kh_ram_ecc_1r1w
     - doorbell pointers per VI, 32 x 72 (table)
     - yes
   * - ``u_tx.u_src.u_beat_fifo``
     - 2,052
     - kh_fifo
     - source read beats, 4 x 513
     - no
   * - ``u_mbx.u_wr.payload_r``
     - 2,048
     - kh_mbx_wr
     - mailbox slot payloads, 4 x 512 (staging)
     - no


Small RAMs on macros
~~~~~~~~~~~~~~~~~~~~

Eleven of the twelve storage groups above are RAM wrappers whose arrays lie
between 2,048 and 4,096 bits. ``kh_ram_1r1w`` now places every array over
2,048 bits on fakeregfile tiles instead of 4,096, because from that size two
32x46 tiles take about a third of the area of the same bits in flops. The
error log FIFO is a ``kh_fifo`` and stays in flops. Simulation is not
affected, since the wrapper builds its behavioural array outside
``SYNTHESIS``.

We ran ``make synth SYN_BUILD=small`` twice on the same tree (this release
before the changes of the release review), once with each threshold. Both
runs meet setup. Units that did not change are left out of the table.

.. list-table:: Small build, macro threshold 4,096 and 2,048 bits (``make synth SYN_BUILD=small``)
   :header-rows: 1

   * - Unit
     - Cells, 4,096
     - Cells, 2,048
     - Flops, 4,096
     - Flops, 2,048
     - Area um2, 4,096
     - Area um2, 2,048
   * - kh_axi_m
     - 14,306
     - 14,303
     - 2,637
     - 2,637
     - 2,066
     - 2,018
   * - kh_cq
     - 82,086
     - 69,950
     - 13,568
     - 11,192
     - 11,573
     - 10,048
   * - kh_err
     - 26,371
     - 26,394
     - 4,346
     - 4,346
     - 3,609
     - 3,606
   * - kh_fmt
     - 56,145
     - 56,123
     - 6,919
     - 6,919
     - 12,618
     - 12,615
   * - kh_host_if
     - 38,813
     - 38,723
     - 7,587
     - 7,587
     - 6,492
     - 6,486
   * - kh_mbx
     - 154,708
     - 140,047
     - 20,804
     - 17,933
     - 22,344
     - 20,463
   * - kh_pkt
     - 149,532
     - 78,228
     - 25,012
     - 11,284
     - 22,478
     - 13,709
   * - kh_rel
     - 141,059
     - 103,922
     - 22,683
     - 16,027
     - 21,629
     - 17,222
   * - kh_tx
     - 227,311
     - 200,678
     - 36,990
     - 31,743
     - 37,830
     - 34,440
   * - whole block
     - 1,030,757
     - 868,794
     - 164,412
     - 133,534
     - 167,842
     - 147,811

The block loses 30,878 flops (19%) and 12% of its area, and the macros go
from 123 to 149 (26 more 32x46 tiles). Setup WNS is +233.6 ps with the old
threshold and +188.4 ps with the new one, and hold is 47.8 ps (WC) and
-2.0 ps (BC) in both, into a macro's write data pin with ideal clocks. The
worst path of the new run goes from kh_mbx_pend's delivered flags into the
published-tail RAM of kh_mbx_ptr, whose 32 words stay below the threshold
and in flops.
The netlist check passed on the new run (133,534 flops, no latch, no
constant flop). The large build was not synthesized with the new threshold.

The earlier runs below came before the fixes.


All figures are before placement, after ``repair_design``, at the slow corner
(``WC``) for setup and at both corners for hold, with ideal clocks and no wire
load. Both builds were synthesized whole by ``make synth`` from the same
tree, which is this release without the two fixes at the end of this
section.

.. list-table:: Full-chip synthesis (``make synth``)
   :header-rows: 1

   * - Figure
     - Small build
     - Large build
   * - cells
     - 995,371
     - 1,176,625
   * - flops
     - 156,915
     - 155,816
   * - area (um2)
     - 162,346
     - 262,641
   * - macros
     - fakeregfile 128x64: 40, 64x64: 58, 32x46: 24
     - fakeregfile 128x64: 340, fakeregfile 32x46: 20, fakeregfile 64x64: 54
   * - setup WNS (ps)
     - -389.3
     - -271.0
   * - setup TNS (ps)
     - -35,050
     - -8,091
   * - failing endpoints
     - 114
     - 127
   * - setup WNS as mapped (ps)
     - -389.3
     - -783.9
   * - hold WNS, WC / BC (ps)
     - 47.8 / -2.0
     - 47.8 / -2.0
   * - Yosys and ABC wall time
     - 56 min
     - 1 h 41 min

The flops per unit come from the summary of ``synth_timing.tcl`` in this
release, run again on the two ``make synth`` netlists.

.. list-table:: Cells and flops per unit (``make synth``)
   :header-rows: 1

   * - Unit
     - Small cells
     - Small flops
     - Large cells
     - Large flops
   * - top level
     - 2,948
     - 2
     - 2,948
     - 2
   * - kh_axi_m
     - 14,393
     - 2,637
     - 14,425
     - 2,637
   * - kh_cq
     - 81,855
     - 13,568
     - 49,448
     - 5,666
   * - kh_err
     - 26,371
     - 4,346
     - 32,655
     - 4,702
   * - kh_fmt
     - 56,047
     - 6,619
     - 56,021
     - 6,613
   * - kh_host_if
     - 38,802
     - 7,587
     - 44,260
     - 8,045
   * - kh_mbx
     - 155,184
     - 20,804
     - 124,895
     - 13,381
   * - kh_net
     - 35,209
     - 6,995
     - 37,198
     - 7,411
   * - kh_pkt
     - 143,973
     - 23,857
     - 119,644
     - 10,671
   * - kh_rel
     - 138,839
     - 22,392
     - 212,845
     - 27,757
   * - kh_rx
     - 102,620
     - 16,716
     - 156,137
     - 23,714
   * - kh_tx
     - 199,130
     - 31,392
     - 326,149
     - 45,217

Failing paths
~~~~~~~~~~~~~

In the small build all 114 failing endpoints sit at the end of one path that
crosses four units. It starts at a kh_tx_src flop, passes kh_fmt's transmit
handshake, kh_rel's launch count and issue select (the ready of the final
count), and then kh_tx_sched's housekeeping pick, and ends at kh_tx's
READ_ERR count (``err_left_r``) and the read data register of the served-job
reply RAM. The 20 worst endpoints are:

.. list-table:: Small build, 20 worst endpoints
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
   * - ``u_tx.u_src`` flop
     - ``u_tx.err_left_r`` bits 4, 2, 7, 1, 5, 6, 3
     - -389.3, -382.8, -381.8, -373.5, -369.3, -369.3, -366.1
   * - ``u_tx.u_src`` flop
     - ``u_tx.u_msg/u_job.u_reply/u_ram.o_rd_data`` bits 45 to 57
     - -348.9 each

The run before the kh_tx and kh_rel changes of this release met the clock
with 180.1 ps of slack in the small build, so the path grew with the
scheduler split and the issue boost.

In the large build the 127 failing endpoints start at the same kh_tx_src
flop. 79 are in kh_tx, on the same path as in the small build (worst -271.0
ps at ``err_left_r``), and also end at the work pick register and the read
enable of the message table's tiles, which follow the same pick. 48 are in
kh_rel (worst -118.3 ps). They leave kh_fmt's transmit handshake for kh_rel's
allocation and end at the write data of the static tracking RAM tiles. The
20 worst endpoints are:

.. list-table:: Large build, 20 worst endpoints (all from one ``u_tx.u_src`` flop)
   :header-rows: 1

   * - End
     - Slack (ps)
   * - ``u_tx.err_left_r`` bits 4, 2, 7, 1, 5, 6, 3, 0
     - -271.0, -264.5, -263.7, -255.3, -251.0, -251.0, -247.9, -164.9
   * - ``u_tx.u_msg/u_sched/u_work_pick/o_index`` bits 0 to 3
     - -140.5, -140.5, -140.5, -138.8
   * - read enable of message table tiles 0 to 5
     - -125.0 each
   * - ``u_tx.u_msg/u_sched/u_work_pick/first_r[41]``
     - -119.7
   * - ``u_rel/u_pipe/u_store/u_static_ram`` tile write data bit 14
     - -118.3

The kh_tx part is cut by the final-count change below. The kh_rel part,
from kh_tx_src through kh_fmt into the allocation write, is not fixed yet.

The worst hold path at the fast corner runs from a kh_rel flop into the write
data pin of a fakeregfile macro, whose hold time is 50 ps. With ideal clocks
no hold is fixed yet, and the flow repairs hold after clock tree synthesis.

Netlist check
~~~~~~~~~~~~~

The large build's netlist check passed (155,816 flops, no latch, no
constant-driven or self-held flop). The small build's found no latch and no
self-held flop, and
one flop fed by a tie cell: bit 2 of the corrected count in kh_pkt's ECC
report, which sums three reads and so never reaches 4. kh_pkt now holds each
count in a two-bit register. ``constant_flops.sh`` lists six bits in the
small build and two in the large one, the entry and read-tag bits of
kh_tx_plan's stage register above their widths. The RTL sets them to zero before the register so that Yosys
removes them, and no flop is left for them.

Fixes after the runs
~~~~~~~~~~~~~~~~~~~~

Two changes came after these runs and were checked by the unit and
top-level tests. The small build was synthesized again with both (see the
start of this section), but the large build was not:

- ``kh_tx_sched`` loads a new final count only into an empty register, so
  kh_rel's ready reaches nothing but that register's valid bit. This cuts
  the failing small-build path above.
- kh_pkt's ECC report counts are two-bit registers.

Units alone at the large build
------------------------------

Each unit was also synthesized alone at the large build, from the same
configuration and constraints (``KH_UNIT``, ``KH_BUILD=large``), to find its
failing paths before the whole chip finished. Every port of a unit then
carries the 500 ps input or output delay, which is harsher than inside the
block for a port fed from a register, such as the teardown pulse from kh_err.
The setup figures are after ``repair_design``, except for kh_tx, which was
timed as mapped. The runs were made on the RTL of this release, except that
kh_tx was timed before the last kh_rel change, which does not touch it.

.. list-table:: Units alone, large build
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Setup WNS (ps)
     - Wall time
   * - kh_tx
     - 330,073
     - 45,217
     - 53,904
     - 255.1
     - 35 min
   * - kh_rel
     - 214,040
     - 27,757
     - 55,874
     - 136.3
     - 15 min
   * - kh_rx
     - 155,600
     - 23,714
     - 25,372
     - 428.0
     - 20 min
   * - kh_mbx
     - 127,316
     - 13,381
     - 37,067
     - 216.5
     - 17 min
   * - kh_pkt
     - 120,769
     - 10,671
     - 41,631
     - 504.3
     - 9 min
   * - kh_fmt
     - 57,921
     - 6,615
     - 12,692
     - 864.8
     - 6 min
   * - kh_cq
     - 49,678
     - 5,666
     - 10,579
     - 279.0
     - 12 min
   * - kh_host_if
     - 44,241
     - 8,045
     - 9,654
     - 569.2
     - 3 min
   * - kh_net
     - 37,237
     - 7,411
     - 9,767
     - 499.7
     - 3 min
   * - kh_err
     - 32,669
     - 4,702
     - 4,307
     - 635.0
     - 3 min
   * - kh_axi_m
     - 14,221
     - 2,637
     - 2,031
     - 1,147.8
     - 1 min

Five units failed at first and were fixed in the RTL:

- kh_pkt took about 50 minutes in ABC inside the whole chip, because its
  1,024 channel states had eleven indexed writers in one flat block. The
  states now sit in ``kh_pkt_state`` with one write decode per writer, and
  the unit maps in 9 minutes. As mapped, its payload RAM read address drives
  64 tile pins from one gate and reads -285.6 ps. ``repair_design`` sizes
  that driver.
- kh_tx was still in ABC after more than half an hour. The entry state,
  counts and scheduler picks of ``kh_tx_msg`` moved into ``kh_tx_ent``,
  ``kh_tx_count`` and ``kh_tx_sched``, with one read per picked entry. ABC
  still spends 18 of its 28 minutes on ``kh_tx_count``.
- kh_rx failed at -151.8 ps from the teardown input into the write engine.
  The teardown is now compared with each VC1 slot's copy of its VI (+18.7
  ps), and the VC1 decision reads a per-slot ``ENABLE`` copy kept a cycle
  ahead (+428.0 ps).
- kh_mbx failed at -215.8 ps, from the 256-way ``ENABLE`` and written
  selects of the context merge into the pointer zeroing. Those bits are now
  registered in the read cycle, the pending count that feeds ``o_rx_ready``
  is a register, and the dedup read address selects on an offered head
  flit. As mapped, that address still drives the 64 way macros from one net
  (-239.7 ps), which ``repair_design`` sizes.
- kh_rel failed at -510.6 ps after its issue boost was added, from the
  rescue candidate through the live lookup and the boost into the stage-1
  lookups. The pop offered to issue, its rescue flag and its live bit now
  come from flops (+136.3 ps). Its worst path runs from the cancel input
  through the issue select and an index net of 65 loads into the stage-1
  live lookup.

The resend lane with a side for each VC (28 resend slots, a 716-line
landing buffer and a second resend queue in the scheduler) came after the
whole-chip runs. We synthesized its two changed modules alone at the large
build, with the same configuration and port delays, on the tree that has
it:

.. list-table:: Resend lane modules alone, large build
   :header-rows: 1

   * - Module
     - Cells
     - Flops
     - Macros
     - Area (um2)
     - Setup WNS (ps)
     - Worst path
   * - kh_tx_src
     - 74,671
     - 10,528
     - 70
     - 25,613
     - +128.7
     - room input ``i_vc_room[1]`` through the launch pick into the slot
       allocation register of ``kh_tx_resend``
   * - kh_tx_sched
     - 77,037
     - 9,504
     - 0
     - 9,396
     - +531.8
     - final-count input into the item output

Hold at the fast corner is +2.0 ps (kh_tx_src) and +23.6 ps (kh_tx_sched)
with ideal clocks. Inside ``kh_nic`` the room input comes from kh_fmt's ring
room and, for VC0, kh_pkt's descriptor valid through the VC0 turn. The unit
run stands for that part of the path only with the 500 ps input delay of
the constraints, and no whole-chip run was made on this tree.

Layout
------

``make pnr`` runs the stock flow (floorplan, placement, clock tree, global
and detailed routing, final report) on one unit at a time at the layout set
of ``rtl/kh_nic_layout.f``, from the same configuration and constraints as
synthesis. A unit gets the layout parameters wherever it has parameters of
the same name. A unit that is still over about 60,000 cells at that size is
laid out as its largest submodules instead, named in ``PNR_UNITS`` without
the ``kh_`` prefix (``tx_msg`` for ``kh_tx_msg``).

.. list-table:: Layout parameter set
   :header-rows: 1

   * - Parameter
     - Layout
     - Small
     - Large
   * - ``NUM_VI``
     - 16
     - 32
     - 256
   * - ``NUM_TRACK``
     - 32
     - 128
     - 1,024
   * - ``NUM_PATH``
     - 2
     - 4
     - 16
   * - ``NUM_DEDUP``
     - 64
     - 512
     - 4,096
   * - ``NUM_MSG``
     - 8
     - 32
     - 128
   * - ``NUM_RCHUNK``
     - 4
     - 16
     - 64
   * - ``NUM_SERVED``
     - 8
     - 16
     - 64

``NUM_VI`` cannot go below 16, because kh_tx_db picks a VI with
``kh_prio_enc2`` in groups of 16, and kh_tx_sched's pickers need
``NUM_MSG + NUM_SERVED`` to be a multiple of 16 as well. slang elaborates
``kh_nic`` and each of the eleven units alone with this set and no error.
``NUM_DEDUP`` of 8 and ``NUM_RCHUNK`` of 2 also elaborate, but no test has
run at those sizes, and the netlist test below passes on the RTL at 64 and 4.

The settings that only layout uses are:

- ``NUM_CORES`` comes from ``PNR_CORES`` (4 by default).
- A unit alone has several 512-bit buses on its ports, more pins than one
  layer pair holds along the edge of a die sized by its cells (kh_axi_m has
  4,011 pins against 2,988 places on M4 and M5). Pins go on M4 and M6
  across and M5 and M7 up and down.
- ``pnr_corners.tcl`` runs after the flow's final report
  (``POST_FINAL_REPORT_TCL``) and writes ``6_corners.rpt`` with the clock
  period, whether every net is routed, and the worst slack and TNS for setup
  and hold at each corner.

``syn/scripts/check_pnr.py`` reads one run and fails on an unrouted net, on
any router DRC violation left after the last detailed-routing iteration, on
negative setup or hold slack at ``WC`` or ``BC``, on a clock period other
than 2,500 ps, and on any report or report line that it cannot find.
``make pnr`` calls it after each unit and fails at the end if any unit
failed. It also prints the cell count and area from the final report, the
summed run time of the flow steps and the largest peak memory of any step.

Layout results
~~~~~~~~~~~~~~

Every run used ``PNR_CORES=4`` on a shared machine whose load average stayed
near 40, so the run times are long for the cell counts. Cells and area are
the final standard-cell figures, after clock tree, buffering and hold
repair. Peak memory is the largest of any flow step (detailed routing).

.. list-table:: ``make pnr`` at the layout set
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WNS / TNS, WC (ps)
     - Setup WNS / TNS, BC (ps)
     - Hold WNS, WC / BC (ps)
     - DRC
     - Run time
     - Peak memory
   * - kh_axi_m
     - 18,240
     - 2,360
     - +934.0 / 0
     - +1,290.2 / 0
     - +80.2 / +34.1
     - 0
     - 49 min
     - 6.1 GB
   * - kh_err
     - 27,069
     - 3,708
     - +265.2 / 0
     - +1,137.0 / 0
     - +29.5 / +31.1
     - 0
     - 51 min
     - 8.8 GB
   * - kh_net
     - 43,082
     - 5,818
     - +622.3 / 0
     - +1,230.2 / 0
     - +55.2 / +22.9
     - 0
     - 51 min
     - 15.9 GB
   * - kh_mbx_wr
     - 15,203
     - 1,983
     - +1,123.9 / 0
     - +1,370.5 / 0
     - +82.6 / +51.5
     - 0
     - 2 h 16 min
     - 5.1 GB
   * - kh_mbx_ptr
     - 16,224
     - 2,133
     - +430.0 / 0
     - +1,189.6 / 0
     - +65.3 / +36.1
     - 0
     - 65 min
     - 5.8 GB
   * - kh_rx_vc1
     - 17,967
     - 2,373
     - +734.5 / 0
     - +1,212.8 / 0
     - +30.0 / +30.0
     - 0
     - 48 min
     - 6.1 GB
   * - kh_rel_wheel
     - 18,712
     - 2,490
     - +245.9 / 0
     - +1,084.6 / 0
     - +29.3 / +39.5
     - 0
     - 2 h 23 min
     - 6.5 GB
   * - kh_tx_db
     - 26,651
     - 3,685
     - +217.9 / 0
     - +1,265.0 / 0
     - +30.5 / +27.0
     - 0
     - 1 h 59 min
     - 8.3 GB
   * - kh_rel_issue
     - 24,288
     - 3,323
     - +94.8 / 0
     - +856.7 / 0
     - +17.5 / +6.5
     - 0
     - 2 h 7 min
     - 7.7 GB
   * - kh_cq
     - 56,088
     - 7,551
     - +77.8 / 0
     - +1,171.4 / 0
     - +26.8 / -3.3 (TNS -40.7)
     - 0
     - 1 h 16 min
     - 16.4 GB
   * - kh_mbx_dedup
     - 44,573
     - 6,152
     - +100.0 / 0
     - +968.6 / 0
     - +83.8 / +44.3
     - 0
     - 1 h 10 min
     - 13.3 GB
   * - kh_rx_wr
     - 32,088
     - 4,185
     - +422.2 / 0
     - +975.3 / 0
     - +59.3 / -1.7 (TNS -1.7)
     - 0
     - 21 min
     - 12.7 GB

kh_mbx_wr, kh_mbx_ptr and kh_rx_vc1 were laid out from the tree at the
start of the release review, while the machine also ran two syntheses and
seven simulation jobs (load average 30 to 70), so their run times say
little about the flow. Since then kh_mbx_wr and kh_rx_vc1 are unchanged,
and the SECDED RAMs of kh_mbx_ptr gate their ports with reset (two AND
gates each), which was not laid out. kh_axi_m and kh_err were laid out from the tree before the copy age bound,
and kh_net from the final tree, with the machine less loaded. Every net of
the three units is routed, and the detailed router went from 3,505
(kh_axi_m) and 5,720 (kh_err) violations after its first iteration to none.
Clock tree synthesis found no setup or hold violation in either unit. kh_err
alone takes its own defaults for the number of log and teardown sources (8
and 10, against 9 and 6 inside ``kh_nic``), because the top sets them as
local parameters.

kh_cq and kh_mbx_dedup were laid out with ``PNR_CORES=2`` from the tree
at the start of the current release's fixes, which leave both modules as
they are, while simulations and builds shared the machine. kh_mbx_dedup passes. kh_cq routed with no violation and met setup
at both corners and hold at the slow corner, but ended 3.3 ps short of hold
at the fast corner (TNS -40.7 ps), after hold repair with the 20 ps margin. That is its first attempt. The fixes of the current
release changed kh_net, kh_mbx_wr, kh_tx_db and kh_rel_issue, so their rows
above are of earlier RTL and they need a new layout. kh_rx_wr was laid out
from the RTL of the current release (unchanged since its first attempt, which
the kernel killed for memory) with ``PNR_CORES=6`` on an otherwise quiet
machine. It routed with no violation and met setup, but one endpoint ended
1.7 ps short of hold at the fast corner. That is its second attempt.

kh_rel_wheel and kh_tx_db were laid out from the tree at the start of the
last changes of this release, which leave both modules as they are, so their
results stand for the final RTL. Three runs shared the machine with a
whole-chip synthesis and up to four simulation jobs. kh_rel_issue ran from
the same tree in the same batch. It routed with no violation (13,538 cells,
1,841 um2) and met setup at both corners (+198.9 and +908.6 ps) and hold at
the slow corner (+14.8 ps), but ended at -2.2 ps of hold at the fast corner
(TNS -5.9 ps), in 85 minutes at 4.7 GB. That is its first attempt. Hold is
now repaired with 20 ps of margin (``HOLD_SLACK_MARGIN`` in
``syn/config.mk``), because the parasitics of detailed routing took the last
picoseconds off the fast corner. The second attempt, on the final RTL with
that margin, passed (the row in the table). Its cell count grew from 13,538
to 24,288 and its area from 1,841 to 3,323 um2, mostly hold buffers, which
is the cost of the margin.

The cell counts of the units at the layout set decide which go whole. They
come from the Yosys statistics of the flow's synthesis of ``kh_nic`` at that
set (the synthesis step of ``make synth SYN_BUILD=layout``, run without its
timing and netlist checks):

.. list-table:: Units at the layout set
   :header-rows: 1

   * - Unit
     - Cells
     - Laid out as
   * - kh_mbx
     - 166,807
     - ``mbx_pend`` (66,174), ``mbx_dedup`` (44,633), ``mbx_ptr``
       (15,894), ``mbx_wr`` (13,793)
   * - kh_tx
     - 144,102
     - ``tx_msg`` (59,810), ``tx_src`` (58,460), ``tx_db`` (25,832)
   * - kh_rel
     - 134,055
     - ``rel_store`` (62,303), ``rel_issue`` (17,996), ``rel_wheel``
       (17,828)
   * - kh_pkt
     - 98,359
     - ``pkt_cmd`` (40,436), ``pkt_engine`` (34,338)
   * - kh_rx
     - 74,308
     - ``rx_wr`` (25,630), ``rx_vc1`` (18,733)
   * - kh_fmt
     - 55,713
     - whole
   * - kh_cq
     - 55,102
     - whole
   * - kh_host_if
     - 38,173
     - whole
   * - kh_net
     - 33,762
     - whole
   * - kh_err
     - 26,094
     - whole
   * - kh_axi_m
     - 14,232
     - whole

Reducing the sizes removes little, because most of the logic is 512-bit
datapath that no size parameter scales (the whole block is 845,890 cells at
the layout set against 995,608 in the small build). A submodule laid out
alone gets ``NUM_SETS``, ``NUM_REC`` and ``NUM_ENT`` from the layout file
list, the sizes that its parent derives at the layout set.

Netlist simulation
------------------

Both netlist simulations run the ``kh_nic`` netlist that ``make synth
SYN_BUILD=layout`` writes (``1_2_yosys.v``) in Icarus, with the platform's
RVT cell models and ``empty.v`` read from the flow's platform folder, and
the fakeregfile models of ``rtl/common/asap7_macros``. The layout netlist
has 878,843 cells. ``dv/netlist/netlist.py`` copies it into
``build/netlist`` with the seven size parameters added to its top module, so
that the testbench top can pass them, and elaboration stops if any differs
from the layout set.

``make netlist_test`` runs ``netlist_tb.py`` on the two-NIC testbench top.
Both NICs enable four VIs, read the ``BUILD`` word against the model, and
each sends two RDMA writes through the packetizer (64 bytes, and 23 bytes
at an unaligned address) and two mailbox messages (64 and 17 bytes) to the
other. The test waits for every channel to show ``ACKED`` and then runs the
usual end checks against the reference model (memory, mailbox rings and
counters). The models take the layout sizes. The same test passes on the
RTL at the layout sizes in Verilator (about 1,800 cycles).

``make netlist_reset`` compiles ``kh_reset_x_tb.sv`` with the netlist. Every
flop and macro word starts at X, every input is idle and known, and reset is
held for 8 cycles. In those cycles the bench checks that every valid and
ready output is 0 and ``o_rx_credit`` is zero. For 64 cycles after reset it
checks that the
host port's ``awready``, ``wready``, ``bvalid``, ``bresp``, ``arready``,
``rvalid`` and ``rresp``, the memory port's ``awvalid``, ``wvalid``,
``wlast``, ``bready``, ``arvalid`` and ``rready``, and the fabric port's
``o_tx_valid`` and ``o_rx_credit`` are known.

Icarus needs about 15 GB to compile the two-NIC netlist testbench, and
about 8 GB for the reset bench with one NIC. Verilator reads the cell
models too (it skips their specify blocks), but it ran out of 10 GB on the
two-NIC testbench.

Results
~~~~~~~

The netlist came from ``make synth SYN_BUILD=layout`` of the tree without
the source page-fault bit of the launcher cancel (a change to ``kh_pkg``,
kh_pkt_engine, kh_rel_issue and kh_tx_src that leaves kh_axi_m alone). Yosys and
ABC took 69 minutes on a loaded machine, and the timing and netlist check
steps that follow were stopped, so they have no result. For the runs with
the kh_axi_m fix below, kh_axi_m was synthesized alone at the layout set
from the same configuration and its module replaced the one in that
netlist.

.. list-table:: Netlist simulation results
   :header-rows: 1

   * - Target
     - Netlist
     - Result
   * - ``make netlist_test``
     - Layout netlist as synthesized
     - Passes (4,507.5 ns, 16 minutes of simulation after 12 minutes of
       compile). This run used ``netlist_tb.py`` with the same sources and
       seed, with a waveform dump module added. A later run of the make
       target itself was stopped by the out-of-memory killer during
       compile.
   * - ``make netlist_test``
     - With the kh_axi_m fix
     - Not run, for lack of memory and time
   * - ``make netlist_reset``
     - With the kh_axi_m fix
     - Passes: all 15 control outputs are known for the 64 cycles after
       reset
   * - ``make netlist_reset``
     - Layout netlist as synthesized
     - Fails on ``o_m_wlast`` alone, which is X in 63 of the 64 cycles
       from the first cycle after reset on. The other 14 outputs are
       known.

An earlier run of ``make netlist_reset`` failed because ``o_s_bresp[1]``
and both bits of ``o_s_rresp`` stayed X. They came from the head entries
of kh_host_if's B and R FIFOs, whose storage is not reset, and kh_host_if
now drives them to zero while no beat is offered.

Unknown W beat on an idle memory port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An earlier layout netlist failed ``make netlist_test`` at 3,437.5 ns, when
one NIC's ``o_m_awvalid`` went X during the first packets. The fresh
netlist above passes the same test, so that failure no longer reproduces. Its netlist was not kept, and the RAM wrappers and the RAM
ports in reset have changed since, so its cause was not found.

We then checked kh_axi_m alone, because the unknown had appeared on its
port. The memory-port arbiter's module was cut out of the layout netlist
and run in Icarus from X, driven cycle by cycle with the inputs of both
NICs' kh_axi_m recorded from the Verilator RTL run of the same test, and
its outputs were compared with the recorded RTL outputs. Every client
payload, B and R field was also driven to X whenever its valid was low.
The handshake outputs matched the RTL in all 1,849 cycles after reset
and were never X. However, ``o_m_wlast`` and ``o_m_wstrb`` were X in 1,844
of those cycles. While the W channel was idle, the W output register
loaded the beat of ``w_client`` in every cycle, and with no burst granted
``w_client`` is the head of the W order FIFO, whose storage is not reset
and is written only when a burst is granted.

The fix is in kh_axi_m. The W output register now loads only a beat that
is taken (a push or the skid entry) and holds its value otherwise. The
port is unchanged whenever ``o_m_wvalid`` is high. The same replay on
kh_axi_m synthesized alone with the fix shows no X on ``o_m_wlast`` or
``o_m_wstrb`` and no difference from the RTL. ``make netlist_reset`` now
checks ``o_m_wlast`` too, and fails on the netlist without the fix.

Word-level forms of the RTL are not a substitute for the gates. Yosys can
write the layout build back as Verilog after ``proc`` for Icarus (which
cannot compile the RTL itself), but the word-level form fails 17 cycles
after reset, because a shift by an unwritten index gives X where the gates
give zero. The same design with flop arrays, shifts and case statements
written as mux trees, and then with every mux as AND-OR gates, passes
``netlist_tb.py`` from X.

Per-VI flops
------------

``make flops`` elaborates the large build with Yosys at 256 and at 128 VIs,
counts the flop bits outside the RAM wrappers by source folder, and doubles
the difference. Register arrays that Yosys keeps as memories count as flops.

.. list-table:: Per-VI flops, large build (``make flops``)
   :header-rows: 1

   * - Unit
     - Per-VI flops
     - What they are
   * - kh_pkt
     - 3,600
     - channel states (3 x 1,024), ``ENABLE``, PDID written-since-reset
   * - kh_cq
     - 794
     - ``ENABLE``, room and second-room bits
   * - kh_tx
     - 780
     - ``ENABLE``, doorbell pending, written-since-reset
   * - kh_rel
     - 528
     - count epoch and fresh bits
   * - kh_rx
     - 528
     - ``ENABLE``, written-since-reset
   * - kh_host_if
     - 518
     - ``ENABLE``, written-since-reset
   * - kh_mbx
     - 516
     - ``ENABLE``, written-since-reset
   * - common blocks
     - 308
     - registers of the two-stage VI pickers in kh_tx and kh_err
   * - kh_err
     - 256
     - ECC teardown requests
   * - total
     - 7,828
     - budget 8,192

Counters and indexes whose width grows with the VI count add a few bits to
some units, which is why several figures sit a little above a multiple of
256.

Not run
-------

- ``make synth`` of either build on the final tree, with the per-VC resend
  lane and the kh_net path fix. The large build was last run on the tree
  before them (above), the small build on the tree at the start of the
  previous release's review.
- ``make pnr`` on every unit. Only the units in the layout results table
  have passed. On the first attempt of kh_rx_wr (final tree) the detailed
  router was killed by the kernel at 11.1 GB while a test run shared the
  machine, and kh_pkt_engine was stopped early in detailed routing to leave
  memory for that run, so neither has a result.
- ``make synth SYN_BUILD=layout`` and the netlist simulations on the final
  tree.
