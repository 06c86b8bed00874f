Common blocks
=============

The blocks in ``rtl/common`` are shared by every unit. They are listed in
``rtl/common.f``. Every block has one clock (``i_clk``) and, where it holds
control state, the synchronous active-low reset ``i_rst_n``. Valid and ready
outputs are low from the first clock edge in reset, and a transfer is accepted
in the first cycle after reset ends. Parameters are plain integers, so no
package is needed.

RAM wrappers
------------

We never infer a RAM outside these wrappers. In simulation, and in synthesis
for arrays of at most 2,048 bits, the wrapper holds a behavioural array
(``kh_ram_1rw``, which no unit uses, keeps the flow's limit of 4,096).
Under ``SYNTHESIS`` a larger array is tiled onto ASAP7 macros. The macro is
chosen at elaboration as the candidate with the smallest total area after
padding the width and depth up to whole tiles, with fewer tiles winning a tie.
Only the addressed row of tiles is enabled, and the read data is muxed on the
registered row select.

The macros have no simulation models in the PDK, so ``rtl/common_sim_macros.f``
lists our own behavioural models of them (``rtl/common/asap7_macros``). A
testbench that defines ``SYNTHESIS`` must add that list.

.. list-table:: Macros used
   :header-rows: 1

   * - Wrapper
     - Family
     - Sizes (depth x width)
   * - ``kh_ram_1r1w``
     - fakeregfile (1R1W, write mask tied high)
     - 128x64, 64x64, 32x46
   * - ``kh_ram_1rw``
     - fakeram7 (one port, no write mask)
     - 2048x39, 256x256, 64x256, 256x34, 256x32, 128x64, 64x28, 64x25, 64x21

For example, a 1,024 x 512 1R1W array becomes 8 x 8 fakeregfile_128x64 tiles,
and a 300 x 40 single-port array becomes 5 x 2 fakeram7_64x21 tiles.

kh_ram_1r1w
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
   * - ``i_clk``
     - 1
     - in
   * - ``i_wr_en``, ``i_rd_en``
     - 1
     - in
   * - ``i_wr_addr``, ``i_rd_addr``
     - ``$clog2(DEPTH)``
     - in
   * - ``i_wr_data``
     - ``WIDTH``
     - in
   * - ``o_rd_data``
     - ``WIDTH``
     - out

Read data is valid in the cycle after ``i_rd_en`` and is held until the next
read. A read and a write of the same address in one cycle return the old data,
so a caller that needs the new data must bypass it itself. The array is never
reset. ``DEPTH`` must be at least 2.

kh_ram_1rw
~~~~~~~~~~

Ports are ``i_clk``, ``i_en``, ``i_we``, ``i_addr`` (``$clog2(DEPTH)``),
``i_wdata`` and ``o_rdata`` (``WIDTH``). A read is ``i_en`` with ``i_we`` low,
and its data is valid in the next cycle. Callers must not rely on
``o_rdata`` after a write cycle.

kh_ram_ecc_1r1w
~~~~~~~~~~~~~~~

The ports are those of ``kh_ram_1r1w`` with ``WIDTH`` replaced by ``DATA_W``,
plus ``i_rst_n`` and the following outputs.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``o_rd_valid``
     - Read data valid, two cycles after ``i_rd_en`` (RAM, then decode register)
   * - ``o_rd_data``
     - Corrected data, held until the next valid read
   * - ``o_err_corrected``
     - Single-bit error corrected, pulses with ``o_rd_valid``
   * - ``o_err_uncorrectable``
     - Double-bit error detected, pulses with ``o_rd_valid``

The stored word is ``{check, data}`` with ``CHECK_W`` check bits. The product
has no error injection port. A testbench corrupts the stored code word through
the behavioural array ``u_ram.g_behav.mem_r[address]`` (``DATA_W + CHECK_W``
bits wide).

SECDED code
-----------

``kh_secded_enc`` (``i_data``, ``o_code``) and ``kh_secded_dec`` (``i_code``,
``o_data``, ``o_corrected``, ``o_uncorrectable``) are combinational and
implement a Hsiao code. Data column i of the parity matrix is the i-th odd
weight pattern of weight three or more, lightest first, and the check bits sit
above the data in the code word. ``CHECK_W`` is the smallest r with
2^(r-1) - r >= ``DATA_W``, computed as
``$clog2(DATA_W + $clog2(DATA_W) + 1) + 1``.

.. list-table::
   :header-rows: 1

   * - ``DATA_W``
     - ``CHECK_W``
   * - 32
     - 7
   * - 64
     - 8
   * - 121 to 247
     - 9
   * - 248 to 502
     - 10
   * - 512
     - 11

A syndrome equal to a data column or to a single check bit is corrected. Any
other nonzero syndrome is reported as uncorrectable. ``DATA_W`` must be at
least 4.

FIFOs
-----

``kh_fifo`` (flops) and ``kh_fifo_ram`` (``kh_ram_1r1w`` storage, meant for
64 or more entries of 512 bits) share these ports. ``kh_fifo_ram`` adds the
three ECC report outputs at the end of the table.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
   * - ``i_clk``, ``i_rst_n``
     - 1
     - in
   * - ``i_valid``, ``o_ready``, ``i_data``
     - 1, 1, ``WIDTH``
     - in, out, in
   * - ``o_valid``, ``i_ready``, ``o_data``
     - 1, 1, ``WIDTH``
     - out, in, out
   * - ``o_count``
     - ``$clog2(DEPTH+1)``
     - out
   * - ``o_corrected``, ``o_lost``
     - 1
     - out
   * - ``o_lost_addr``
     - ``$clog2(DEPTH)``
     - out

- Exactly ``DEPTH`` entries fit, for any ``DEPTH`` of 2 or more.
- ``o_ready`` is a registered not-full flag gated by ``i_rst_n``. It never
  depends on ``i_ready``, so a full FIFO that is popped takes its next push in
  the following cycle.
- A push into an empty FIFO is visible on ``o_valid`` in the next cycle, and
  one push and one pop can complete in every cycle.
- ``o_count`` counts the entries held, including those on their way to the
  output.
- ``kh_fifo_ram`` keeps two output entries in flops, so ``o_data`` comes from
  a register. A push skips the RAM when nothing older is in the RAM or being
  read from it.

ECC option
~~~~~~~~~~

With ``ECC`` set, ``kh_fifo_ram`` stores ``{check, data}`` code words of
``WIDTH + CHECK_W`` bits (``kh_secded_enc`` on the write, ``kh_secded_dec`` in
the cycle after the RAM read), and ``WIDTH`` must be at least 4. Words that
skip the RAM are never encoded. The reports refer to the RAM read that lands
in the cycle they are asserted.

- A corrected word continues to the output with its data repaired, and
  ``o_corrected`` pulses.
- An uncorrectable word is dropped. ``o_lost`` pulses with the word's RAM slot
  on ``o_lost_addr``, ``o_count`` goes down as for a pop, and the next word is
  read in the same cycle. The output buffer does not wait for a dropped word,
  so ``o_valid`` can be low for a cycle while ``o_count`` is not zero.
- Without ``ECC`` the three reports are tied low and ``o_valid`` is high
  exactly when ``o_count`` is not zero.

The free list of ``kh_rel`` uses the option. Its code word is reached by a
testbench as ``u_ram.g_behav.mem_r[slot]`` under the FIFO instance.

Arbiters
--------

kh_rr_arb
~~~~~~~~~

Ports are ``i_clk``, ``i_rst_n``, ``i_req[N-1:0]``, ``i_accept``,
``o_grant[N-1:0]`` (one-hot), ``o_grant_index`` (``$clog2(N)``, at least one
bit) and ``o_valid``. The grant is combinational from the requests and a
registered pointer. The pointer moves past the winner only when ``i_accept`` is
high, and ``i_accept`` must only be asserted with ``o_valid``. A request held
high is granted before N - 1 other accepted grants have passed.

kh_first_set
~~~~~~~~~~~~

Ports are ``i_req[N-1:0]``, ``o_valid`` and ``o_index`` (``$clog2(N)``, at
least one bit). It is combinational and gives the lowest set bit through a
binary tree of two-input nodes, so its depth is ``$clog2(N)`` nodes. With no
request ``o_index`` is zero. kh_tx uses it for its free entry picks.
kh_axi_m, kh_mbx_pend and kh_rx_rtab keep lowest-bit functions of their own
for their small vectors.

kh_prio_enc2
~~~~~~~~~~~~

Ports are ``i_clk``, ``i_rst_n``, ``i_req[N-1:0]``, ``i_accept``, ``o_valid``
and ``o_index`` (``$clog2(N)``). ``GROUP`` must be a power of two that divides
``N`` (256 and 16 by default).

- Stage 1 registers, per group, whether any request is up and the first one at
  or after the group pointer. Stage 2 picks a group round-robin and registers
  ``o_valid`` and ``o_index``.
- A request reaches ``o_valid`` two cycles after it rises. The pick can change
  from cycle to cycle until it is accepted.
- On ``i_accept`` both the group pointer and the pointer of the picked group
  move past the pick in the same cycle. The accepted request is masked in that
  cycle, so the requester must drop it by the next cycle unless it has more
  work, in which case it will be served again on a later round.
- A request that drops without being accepted can still be shown for up to
  two cycles. The consumer must check that the picked request is still
  pending before it accepts.
- With requests in two or more groups a pick is accepted every cycle. A lone
  requester is picked every third cycle.
- A request held high is accepted after at most N accepted picks of others.

kh_crc32_512
------------

The CRC is CRC-32 with the IEEE polynomial, reflected, initial value and final
XOR 0xFFFFFFFF, which equals ``zlib.crc32`` over the message bytes.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_valid``, ``i_sop``, ``i_eop``
     - 1
     - Beat valid, first and last beat of a packet
   * - ``i_data``
     - 512
     - Message byte 0 in bits 7:0
   * - ``o_valid``
     - 1
     - Pulses ``LATENCY`` = 2 cycles after the eop beat
   * - ``o_crc``
     - 32
     - CRC of the packet, valid with ``o_valid``

A packet is 1 to 17 whole beats, and packets can follow each other without a
gap. Stage 1 registers the data contribution of a beat, an XOR tree over the
512 data bits. Stage 2 advances the 32-bit state by a 32 x 32 matrix and XORs
in the registered term. Both matrices are computed by constant functions at
elaboration.

kh_deadline_sweep
-----------------

The packetizer and the RDMA engine keep each open operation's start time in a
SECDED RAM of their own and look for expired entries with this block. The RAM
stays in the owner, and the block drives its ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_now``, ``i_limit``
     - ``STAMP_W``
     - Current time and the deadline, in the same stamp units
   * - ``i_stamp_valid``, ``i_stamp_ent``
     - 1, ``ENT_W``
     - Write the current time for an entry (a launch or arm)
   * - ``i_hold``, ``i_rewind``
     - 1
     - Keep the sweep pointer on its entry, or send it back to the entry of
       the current verdict
   * - ``o_ram_wr_*``, ``o_ram_rd_ent``
     -
     - RAM write port and read address. The RAM is read every cycle.
   * - ``i_ram_rd_*``, ``i_ram_corrected``, ``i_ram_bad``
     -
     - RAM read data and its SECDED flags, one cycle after the address
   * - ``o_check_*``
     - 1, ``ENT_W``
     - Verdict on one entry (valid, expired, corrected, uncorrectable), two
       cycles after its read
   * - ``i_check_used``
     - 1
     - The owner still times the verdict's entry

The pointer walks every entry, one per cycle. A new stamp takes the write
port ahead of a repair, and a repair that loses is found again on the next
pass. A word written in the cycle of its read or the next one comes out old,
so its verdict is dropped. One tick is added to the limit, because two rounded
stamps can make an age read one tick longer than it is.

Verification
------------

``python3 -m pytest dv/tests/unit/common`` runs one self-checking cocotb test
per block on Verilator with fixed seeds. The RAMs are checked against a
dictionary model, on the behavioural array and on the tiled macro path
(``SYNTHESIS`` defined, 200 x 70 on fakeregfile_128x64 and 300 x 40 on
fakeram7_64x21). The SECDED pair is checked for every single and double error
at 32 and 64 data bits, and for every single and 3,000 random double errors at
512. The ECC RAM test flips stored bits through the array. The FIFO, arbiter
and CRC tests add random stalls and a reset in mid-traffic, and the CRC is
compared with ``zlib.crc32``. The ECC FIFO runs the plain FIFO test, and a
second test flips one or two bits of words waiting in its RAM and checks the
reports, the slot of each dropped word, the count and the order of the rest.

The FIFOs also carry bound checkers and formal proofs, described in the
formal verification notes.
