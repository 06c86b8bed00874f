Synthesis and timing
====================

We synthesize ``kh_nic`` with the OpenROAD flow on the ASAP7 PDK and time the
netlist at the slow corner against one 400 MHz clock. The flow reads the RTL
through ``read_slang`` from the same file lists as simulation
(``rtl/kh_nic_large.f`` or ``rtl/kh_nic_small.f``) with ``SYNTHESIS`` defined,
so every RAM over 4,096 bits is tiled onto ASAP7 macros by its wrapper. The configuration is ``syn/config.mk`` and the
constraints are ``syn/constraint.sdc``.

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
   * - ``make pnr``
     - The stock flow through routing and the final report, unit by unit at
       the small build's sizes, in ``build/syn/pnr/<unit>`` (``PNR_UNITS``
       and ``PNR_BUILD`` select the units and the build)
   * - ``syn/scripts/constant_flops.sh large``
     - The register bits that Yosys ties to a constant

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
- The flow refuses an inferred memory over 4,096 bits. Some flop arrays are
  inferred as memories above that size: the per-VI ring pointers of kh_cq and
  kh_mbx (up to 256 x 43 in the large build) and two FIFOs
  (``u_host_if.u_r_fifo``, 8 x 523, and ``u_pkt.u_data``, 4 x 1,025). We raise
  ``SYNTH_MEMORY_MAX_BITS`` to 16,384 so that they map to flops as written.
  Every RAM array above 4,096 bits is already on macros through the wrappers.
- The macros that the wrappers place are listed in ``ADDITIONAL_LEFS`` and
  ``ADDITIONAL_LIBS``, and the flow treats them as black boxes in synthesis.
  A wrapper that picks another size makes synthesis stop on an unknown module.

Constraints
-----------

There is one clock and no timing exception.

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

The synchronous reset ``i_rst_n`` is timed as an ordinary input.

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

The full ``kh_nic`` netlist was not finished within the time we had. Yosys
took 25 minutes to reach the memory check on the large build, and ABC then
ran for more than 45 minutes on the 503,000 generic gates of the small build
without finishing. Both runs were left going in ``build/syn/large`` and
``build/syn/small``. The figures below come from synthesizing units one at a
time at the large build's sizes with the same configuration and constraints
(``KH_UNIT``), which took 1 to 17 minutes per unit. They are pre-placement
figures with no wire load and no buffering of high-fanout nets.

.. list-table:: Units at the large build, WC corner
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (um2)
     - Setup WNS (ps)
     - Setup TNS (ps)
     - Hold WNS (ps)
   * - kh_host_if
     - 41,592
     - 8,110
     - 10
     - 8,665
     - 1,237
     - 0
     - 23
   * - kh_err
     - 24,202
     - 4,092
     - 0
     - 3,298
     - 1,096
     - 0
     - 23
   * - kh_fmt
     - 60,542
     - 6,466
     - 18
     - 12,670
     - 832
     - 0
     - 19
   * - kh_net
     - 37,111
     - 7,410
     - 18
     - 9,659
     - 591
     - 0
     - 2
   * - kh_axi_m
     - 14,294
     - 2,637
     - 0
     - 2,012
     - 1,160
     - 0
     - 23

No endpoint fails setup or hold in these units. The worst path of each runs
from a unit input to a unit output through logic only, so it spends the two
500 ps port budgets of the constraints and is really a cross-unit path:

.. list-table:: Worst path per unit
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ps)
   * - kh_net
     - ``i_path_avoid[1]``
     - ``o_path_id[2]``
     - 591
   * - kh_fmt
     - ``i_tx_desc[348]``
     - ``o_launch[100]``
     - 832
   * - kh_err
     - ``i_rst_n``
     - ``o_log_ready[3]``
     - 1,096
   * - kh_axi_m
     - ``i_w_valid[0]``
     - ``o_aw_ready[0]``
     - 1,160
   * - kh_host_if
     - ``i_rst_n``
     - ``o_s_bvalid``
     - 1,237

The RAM wrappers place 330 fakeregfile tiles in the large build (262 of
128x64, 52 of 64x64, 16 of 32x46) and 119 in the small one (38, 58 and 23).
No fakeram7 macro is used, so only the three fakeregfile sizes are listed in
the configuration.

The netlist check passed on kh_err, kh_fmt, kh_net and kh_axi_m. It fails on
kh_host_if, where read data bit 510 of the register-bus response register
(``u_regs.o_rb_rsp``) is a flop fed by a tie cell because
no line that it returns drives that bit. ``constant_flops.sh`` lists 12
constant register bits in the large build and 22 in the small one, all in
``u_rel.u_pipe.u_decide``: the log record kind (always the packet-failed
kind), and the upper bits of the tag index in the log and resend records,
which are wider than the tracking index.

Not run
-------

- The full-chip netlist of either build, and so the chip-level WNS, TNS and
  20 worst paths. ``make synth`` produces them when the run completes.
- The units kh_pkt, kh_rel, kh_rx, kh_mbx, kh_cq and kh_tx, whose synthesis
  did not finish in the time available.
- ``make pnr``.
