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
synthesized kh_nic does not hold one stage flop per unit.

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

Both builds of this release meet the clock before placement. The figures
come from ``make synth`` and ``make synth SYN_BUILD=small`` on the final RTL,
each run in a worktree of its own on a machine shared with one layout.

.. list-table:: ``make synth`` of the final RTL
   :header-rows: 1

   * - Figure
     - Small build
     - Large build
   * - cells
     - 1,051,702
     - 1,406,064
   * - flops
     - 162,458
     - 187,679
   * - area
     - 183,274 um2
     - 312,987 um2
   * - macros (fakeregfile 128x64, 64x64, 32x46)
     - 194 (74, 59, 61)
     - 495 (408, 54, 33)
   * - setup WNS / TNS, slow corner, after ``repair_design``
     - +119.7 ps / 0
     - +97.8 ps / 0
   * - setup WNS as mapped
     - +119.7 ps
     - -192.3 ps
   * - setup WNS without the paths from the reset stage flops
     - +119.7 ps
     - +127.3 ps
   * - ``i_rst_n`` to the stage flops (recovery)
     - +2,007.2 ps
     - +2,007.2 ps
   * - hold WNS, slow / fast corner, ideal clocks
     - +21.8 / -2.0 ps
     - +21.8 / -2.0 ps
   * - data endpoints within 50 ps of failing
     - none
     - none
   * - Yosys and ABC
     - 15 min, 2.2 GB peak
     - 28 min, 3.5 GB peak

.. list-table:: Cells and flops per unit (``make synth`` of the final RTL)
   :header-rows: 1

   * - Unit
     - Cells, small
     - Flops, small
     - Cells, large
     - Flops, large
   * - kh_nic glue
     - 3,586
     - 2
     - 3,586
     - 2
   * - kh_axi_m
     - 15,475
     - 2,637
     - 15,019
     - 2,637
   * - kh_cq
     - 70,065
     - 11,192
     - 49,988
     - 5,666
   * - kh_err
     - 26,620
     - 4,346
     - 32,823
     - 4,702
   * - kh_fmt
     - 63,122
     - 7,982
     - 62,967
     - 7,973
   * - kh_host_if
     - 39,455
     - 7,633
     - 44,777
     - 8,091
   * - kh_mbx
     - 185,903
     - 26,148
     - 172,418
     - 21,596
   * - kh_net
     - 48,576
     - 9,118
     - 50,220
     - 9,534
   * - kh_pkt
     - 91,485
     - 13,411
     - 147,586
     - 13,966
   * - kh_rel
     - 144,119
     - 22,850
     - 238,939
     - 30,430
   * - kh_rst_stage
     - 11
     - 11
     - 11
     - 11
   * - kh_rx
     - 103,917
     - 16,872
     - 158,664
     - 23,874
   * - kh_tx
     - 259,368
     - 40,256
     - 429,066
     - 59,197

The small build's 20 worst endpoints share one path, from kh_mbx_pend's
valid register into kh_mbx_ptr's published-tail array, whose 32 entries are
below the RAM threshold and sit in flops. In the large build the four worst
start at kh_fmt's reset stage flop. ``o_tx_room`` of kh_fmt is gated with the
unit's reset, so that flop starts a data path through the ring room into
kh_fmt's ring reservation registers. The next paths are kh_rel's stage RAM
read into the backoff deadline (+127.3 ps).

The fast-corner hold figure is a flop into the write data pin of a
fakeregfile macro before clock tree synthesis, with ideal clocks, as in
every earlier run. Hold is repaired and signed off in layout.

The netlist check passed on both builds with the 11 stage flops, no latch
and no constant-driven or self-held flop. ``constant_flops.sh`` lists the
upper bits of three fields that are sized for the large build, which the
small build's sizes never set (kh_tx_plan's read tag and entry, and the path
of kh_rel's launch write register), and two read-tag bits in the large
build. No flop is left for them.

The first run of this RTL, before the two changes below, failed setup by
48.9 ps in the large build and by 7.9 ps in the small build. The path started
at kh_fmt's transmit turn and ring room and ran through kh_tx_src's resend
and launch choice, a chain of fanout buffers on the chosen plan in
kh_tx_launch, the chunk-end add of kh_rx_rtab's open and its SECDED encoder,
into the read table RAM and completion bitmaps. The same path, started at
kh_fmt's reset stage flop through the reset gate of ``o_tx_room``, made the
setup figures of that run that were put down to the reset trees (-402.0 ps
small, -437.3 ps large). With the path fixed no reset net fails before
placement.

- kh_rx_rtab applies a chunk open one cycle after it arrives (unit notes of
  kh_rx, Read table).
- kh_tx_launch decodes the queue head and the staged resend each in full and
  selects only the results.

Arrays over 2,048 bits sit on fakeregfile tiles through ``kh_ram_1r1w``,
because from that size two 32x46 tiles take about a third of the area of the
same bits in flops.

We also tried ``repair_design -pre_placement -buffer_gain 4.0`` in the timing
script on the large build of the first run, to buffer the reset nets before
placement. It added 140,017 buffers and made setup worse (-824.0 ps, and
-445.7 ps without the reset stage flops), because the buffers add delay on
paths that have no wires yet, so the script keeps the plain
``repair_design``.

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
