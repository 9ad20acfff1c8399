Sapelo node controller interface
================================

``sp_node`` is the node system controller of one compute die in a
four-die coherent complex. It holds an inclusive shared cache for the die's
eight cores, the home agent and snoop filter for the memory behind the die, a
stop on the die-to-die ring, an I/O coherence port and a power manager. This
document specifies what you see at its ports and registers. The sections on
each port group follow the top-level tables.

Builds and parameters
---------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``RING_EN``
     - 1 (ring build), 0 (standalone build)
     - The standalone build has no ring stop and no snoop filter, ties the
       ring outputs low and its home agent covers all memory
   * - ``SIZE``
     - ``SIZE_FULL``, ``SIZE_LAYOUT``
     - Cache and tracker sizes, from the table below

.. list-table::
   :header-rows: 1

   * - Quantity
     - ``SIZE_FULL``
     - ``SIZE_LAYOUT``
   * - Banks, ways, sets per bank
     - 8, 16, 512 (4 MiB)
     - 2, 16, 256 (2 x 256 KiB)
   * - Bank select
     - PA[8:6]
     - PA[6]
   * - Miss trackers
     - 8 per bank
     - 8 per bank
   * - Writeback buffer entries
     - 16
     - 4
   * - Home trackers and writeback slots
     - 64 and 8
     - 16 and 4
   * - Snoop filter
     - 1024 sets of 64 ways
     - 128 sets of 64 ways

A line is 64 bytes, carried as two 32-byte beats. Physical addresses are 46
bits, and every address at the core and ring ports is a line address
(PA[45:6]). In the ring build the home of a line is PA[13:12].

Clock and resets
----------------

There is one clock, ``clk``, at 450 MHz for the whole node, ring interface
included. ``rst`` is synchronous and active high. It resets the whole node,
and the four nodes of a complex must be reset together, because a node that
resets alone loses the lines it owns. Their releases may differ by any number
of cycles, and the ring link ``ready`` handshake covers the difference.

The cache domain (core ports, banks, miss trackers, writeback buffer, snoop
handler and coherence engine) has a second reset, held by the power manager
while the cache is off. While it is held, ``core_active`` is low, the ring
stop, router, home agent, memory port, I/O port and registers keep running,
and a snoop responder answers every snoop for this node with an invalid
response. The writeback numbers of the node are kept across it.

No port accepts a transfer while the logic behind it is in reset. The core
ports signal it with ``core_active``, the ring links with ``ready``, and the
AXI and APB ports hold their ready outputs low. RAM contents are never relied
on after a reset.

Top-level ports
---------------

Per-core signals are packed arrays indexed by core.

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Section
   * - Clock, reset, strap
     - ``clk``, ``rst``, ``node_id``, ``test_enable``
     - this page
   * - Core ports
     - ``core_req_*``, ``core_wdata_*``, ``core_rsp_*``, ``core_snp_*``,
       ``core_fill_*``, ``core_active``
     - Core port
   * - Ring links
     - ``east_out_*``, ``east_in_*``, ``west_out_*``, ``west_in_*``
     - Ring links and the ring stop
   * - Memory
     - ``m_axi_*`` (AXI4 master, 512-bit data)
     - Memory port
   * - I/O
     - ``s_axi_*`` (AXI4 slave, 256-bit data)
     - I/O coherence port
   * - Registers
     - ``apb_*``
     - Registers
   * - Power
     - ``power_req_valid``, ``power_req_on``, ``power_accept``,
       ``power_deny``
     - Power manager
   * - Interrupt
     - ``irq``
     - Registers

``node_id`` must be stable from reset onwards. ``test_enable`` forces every
clock gate open and is low in normal operation.

.. include:: interface/core_port.rst

.. include:: interface/protocol.rst

.. include:: interface/ring_link.rst

.. include:: interface/router.rst

.. include:: interface/cache_bank.rst

.. include:: interface/data_array.rst

.. include:: interface/cache_agent.rst

.. include:: interface/coherence_engine.rst

.. include:: interface/snoop_handler.rst

.. include:: interface/home_agent.rst

.. include:: interface/memory_port.rst

.. include:: interface/io_port.rst

.. include:: interface/registers.rst

.. include:: interface/power.rst
