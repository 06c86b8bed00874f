kh_axi_m memory master
======================

Design
------

``kh_axi_m`` joins the NIC's memory clients onto the one AXI4 master with
ACE-Lite signals. Reads and writes are arbitrated separately. In each
direction the control clients are served first, round-robin among
themselves, and the bulk clients share what is left, also round-robin. Each
grant takes an AXI ID from a pool of 32 per direction, and the ID returns to
the pool with the last R beat or the B response. The client index and the
client's tag are kept per ID, so responses in any order are routed back by
ID.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_RD``
     - 2
     - read clients (0 descriptor fetch, 1 source reads)
   * - ``RD_CONTROL``
     - ``2'b01``
     - read clients of the control class
   * - ``NUM_WR``
     - 3
     - write clients (0 mailbox, 1 CQ, 2 receive writes)
   * - ``WR_CONTROL``
     - ``3'b011``
     - write clients of the control class

Client ports
------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_rd_valid``, ``o_rd_ready``, ``i_rd_req``
     - in, out, in
     - read request per client (``kh_mem_req_t``)
   * - ``o_r_valid``, ``o_r``
     - out
     - read beat, valid bit per client, shared ``kh_mem_rbeat_t``
   * - ``i_aw_valid``, ``o_aw_ready``, ``i_aw``
     - in, out, in
     - write request per client
   * - ``i_aw_full``
     - in
     - the burst has all 64 strobes on every beat (WriteLineUnique)
   * - ``i_w_valid``, ``o_w_ready``, ``i_w``
     - in, out, in
     - write beats per client
   * - ``o_b_valid``, ``o_b``
     - out
     - write response, valid bit per client, shared ``kh_mem_bresp_t``

``i_aw_full`` is not in the shared client type. The client knows its strobes
before the AW leaves, and the arbiter cannot see them in time, so the client
states it.

Write ordering
--------------

A write is granted only while the client's W channel is valid. The W beat
shown is the burst's first beat or a beat of a burst of the same client that
was granted earlier, and in both cases the client must deliver the rest of
its beats on consecutive cycles while ``o_w_ready`` is high. Granted bursts
enter an order FIFO of eight entries, and the W stream takes bursts from it
in grant order, staying on one client until ``wlast``. So W order equals AW
order, and the AW register is loaded in the cycle of the grant while the
first beat reaches ``o_m_wvalid`` one cycle later at the earliest. The
mailbox slot writer relies on this. Its AWs are granted while their beats
wait in its W queue behind a bulk burst, up to the eight entries of the
order FIFO.

The W output has a skid register, so ``o_w_ready`` is a flop and a low
``wready`` never opens a gap inside a burst on the memory side.

Control class room
------------------

Bulk grants stop at 28 outstanding IDs and at two bursts waiting in the order
FIFO. This keeps four IDs and six order entries for the control class, so a
control write whose first beat is ready at cycle t has ``o_m_awvalid`` at
t + 1 or t + 2 while the AW channel is accepting, behind any amount of bulk
traffic. The second cycle is taken when the other control client is granted
first, because the class grants one burst per cycle round-robin.

Signalling
----------

Every burst is INCR of 64-byte beats, with cache ``4'b1111``, prot
``3'b010``, domain ``2'b01``, bar 0 and lock 0. ``awsnoop`` is
WriteLineUnique when ``i_aw_full`` is set and WriteUnique otherwise. Reads use
ReadOnce. ``qos`` is 1 for the control class and 0 for bulk, and ``user``
carries the request's ASID. ``rready`` and ``bready`` follow ``i_rst_n``.
kh_nic also gates these and the three valids with its reset port, because
the unit's ``i_rst_n`` is a registered copy that falls a cycle late.

The fault code returned to a client is RUSER or BUSER, or 3 when it is zero
with SLVERR or DECERR. A read burst keeps the first nonzero code it sees,
and reports it on every later beat including the last, so a client may judge
a read on its last beat alone.

Verification
------------

The testbench (``dv/tests/unit/axi_m``) puts the shared memory model on the
master port and drives two read and three write clients from Python. The
memory model checks the port rules (alignment, 4 KiB, ID reuse, outstanding
limits, W gaps, AW before W, ACE-Lite values). The testbench checks routing,
data, strobes, fault codes, QoS and snoop values, and control before bulk in
every cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``mixed_clients``
     - all clients at random, stalls on AW, W and AR, random R gaps, B and R
       out of order
   * - ``id_pool_limit``
     - 300-cycle responses, peaks of exactly 32 reads and 32 writes
   * - ``bulk_leaves_control_room``
     - bulk alone peaks at 28, then a control write still leaves within two
       cycles
   * - ``fault_codes``
     - codes 1 to 3 on reads and writes, SLVERR with code 0, a fault on one
       middle beat of a read burst
   * - ``control_latency``
     - 60 control writes behind continuous 16-beat bulk bursts, each within
       two cycles of its request
   * - ``reset_in_traffic``
     - reset with all channels busy, requests taken in the first cycle after
       reset
