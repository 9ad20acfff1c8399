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
     - Type
     - Default
     - Values
     - Meaning
   * - ``RING_EN``
     - ``bit``
     - 1
     - 1 (ring build), 0 (standalone build)
     - The standalone build has no ring stop and no snoop filter, ties the
       ring outputs low and its home agent covers all memory
   * - ``SIZE``
     - ``size_e`` (1 bit)
     - ``SIZE_FULL``
     - ``SIZE_FULL`` (0), ``SIZE_LAYOUT`` (1)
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
included. ``rst`` is synchronous and active high. It must come synchronized to
``clk``, for example through ``sp_reset_sync``, which delays both edges of its
request by ``STAGES`` rising edges and is not part of ``sp_node``. ``rst``
resets the whole node, and the four nodes of a complex must be reset together,
because a node that resets alone loses the lines it owns. Their releases may
differ by any number of cycles, and the ring link ``ready`` handshake covers
the difference.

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
     - Domain
     - Section
   * - Clock, reset, strap
     - ``clk``, ``rst``, ``node_id``, ``test_enable``
     - always-on
     - this page
   * - Core ports
     - ``core_req_*``, ``core_wdata_*``, ``core_rsp_*``, ``core_snp_*``,
       ``core_fill_*``, ``core_active``
     - cache
     - Core port
   * - Ring links
     - ``east_out_*``, ``east_in_*``, ``west_out_*``, ``west_in_*``
     - always-on
     - Ring links and the ring stop
   * - Memory
     - ``m_axi_*`` (AXI4 master, 512-bit data)
     - always-on
     - Memory port
   * - I/O
     - ``s_axi_*`` (AXI4 slave, 256-bit data)
     - always-on
     - I/O coherence port
   * - Registers
     - ``apb_*``
     - always-on
     - Registers
   * - Power
     - ``power_req_valid``, ``power_req_on``, ``power_accept``,
       ``power_deny``
     - always-on
     - Power manager
   * - Interrupt
     - ``irq``
     - always-on
     - Registers

Every port is synchronous to ``clk``. The domain column gives the reset
behind the port: ``rst`` for the always-on domain, and ``rst`` or the
cache-off reset for the cache domain (Power manager, Domains and resets).
``node_id`` must be stable from reset onwards. ``test_enable`` forces every
clock gate open and is low in normal operation.

Port list
~~~~~~~~~

The core ports are listed signal by signal in the Core port section. Every
other port of ``sp_node`` is listed below, and its section gives the
behaviour. The reset column gives an output's value while ``rst`` is high. A
dash marks an input, and "none" marks a payload output that has no reset
value and must be ignored while its valid is low.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Reset
     - Meaning
   * - ``clk``
     - in
     - 1
     - –
     - Clock of the whole node
   * - ``rst``
     - in
     - 1
     - –
     - Synchronous reset of the whole node, active high
   * - ``node_id``
     - in
     - 2
     - –
     - Node number on the ring, a strap
   * - ``test_enable``
     - in
     - 1
     - –
     - Forces every clock gate open
   * - ``irq``
     - out
     - 1
     - 0
     - Interrupt, registered (Registers)
   * - ``power_req_valid``, ``power_req_on``
     - in
     - 1 each
     - –
     - SoC power request and its direction, 1 to turn the cache on (Power
       manager)
   * - ``power_accept``, ``power_deny``
     - out
     - 1 each
     - 0
     - One-cycle answer to the SoC power request

Each ring link bundle has the seven signals of the Ring links section. The
ports are named ``<link>_<signal>``, with ``class`` for the link signal
``flit_class``. In the standalone build every ring output is tied low and the
ring inputs are ignored.

.. list-table::
   :header-rows: 1

   * - Ports
     - Direction
     - Width
     - Reset
   * - ``east_out_flit``, ``west_out_flit``
     - out
     - 256
     - none
   * - ``east_out_valid``, ``west_out_valid``
     - out
     - 1
     - 0
   * - ``east_out_class``, ``west_out_class``
     - out
     - 2 (``msg_class_e``)
     - none
   * - ``east_out_last``, ``west_out_last``
     - out
     - 1
     - none
   * - ``east_out_credit``, ``west_out_credit``
     - out
     - 3, one bit per class
     - 0
   * - ``east_out_wake``, ``west_out_wake``
     - out
     - 1
     - 0
   * - ``east_out_ready``, ``west_out_ready``
     - out
     - 1
     - 0, and for 16 cycles after ``rst`` falls
   * - ``east_in_flit``, ``west_in_flit``
     - in
     - 256
     - –
   * - ``east_in_valid``, ``west_in_valid``
     - in
     - 1
     - –
   * - ``east_in_class``, ``west_in_class``
     - in
     - 2 (``msg_class_e``)
     - –
   * - ``east_in_last``, ``west_in_last``
     - in
     - 1
     - –
   * - ``east_in_credit``, ``west_in_credit``
     - in
     - 3, one bit per class
     - –
   * - ``east_in_wake``, ``west_in_wake``
     - in
     - 1
     - –
   * - ``east_in_ready``, ``west_in_ready``
     - in
     - 1
     - –

The memory master has 7-bit IDs, 46-bit addresses, 512-bit data and 2 bits
of user poison per beat. The Memory port section gives the value of every
field. A port listed without a width in the AXI tables has one bit.

.. list-table::
   :header-rows: 1

   * - Channel
     - Outputs
     - Inputs
   * - Write address
     - ``m_axi_awid`` (7), ``m_axi_awaddr`` (46), ``m_axi_awlen`` (8),
       ``m_axi_awsize`` (3), ``m_axi_awburst`` (2), ``m_axi_awvalid``
     - ``m_axi_awready``
   * - Write data
     - ``m_axi_wdata`` (512), ``m_axi_wstrb`` (64), ``m_axi_wlast``,
       ``m_axi_wuser`` (2), ``m_axi_wvalid``
     - ``m_axi_wready``
   * - Write response
     - ``m_axi_bready``
     - ``m_axi_bid`` (7), ``m_axi_bresp`` (2), ``m_axi_bvalid``
   * - Read address
     - ``m_axi_arid`` (7), ``m_axi_araddr`` (46), ``m_axi_arlen`` (8),
       ``m_axi_arsize`` (3), ``m_axi_arburst`` (2), ``m_axi_arvalid``
     - ``m_axi_arready``
   * - Read data
     - ``m_axi_rready``
     - ``m_axi_rid`` (7), ``m_axi_rdata`` (512), ``m_axi_rresp`` (2),
       ``m_axi_rlast``, ``m_axi_ruser`` (2), ``m_axi_rvalid``

The I/O slave has 4-bit IDs, 46-bit addresses and 256-bit data, and no
cache, protection, QoS or user signals. The I/O coherence port section gives
the bursts it serves and its answers.

.. list-table::
   :header-rows: 1

   * - Channel
     - Inputs
     - Outputs
   * - Write address
     - ``s_axi_awid`` (4), ``s_axi_awaddr`` (46), ``s_axi_awlen`` (8),
       ``s_axi_awsize`` (3), ``s_axi_awburst`` (2), ``s_axi_awlock``,
       ``s_axi_awvalid``
     - ``s_axi_awready``
   * - Write data
     - ``s_axi_wdata`` (256), ``s_axi_wstrb`` (32), ``s_axi_wlast``,
       ``s_axi_wvalid``
     - ``s_axi_wready``
   * - Write response
     - ``s_axi_bready``
     - ``s_axi_bid`` (4), ``s_axi_bresp`` (2), ``s_axi_bvalid``
   * - Read address
     - ``s_axi_arid`` (4), ``s_axi_araddr`` (46), ``s_axi_arlen`` (8),
       ``s_axi_arsize`` (3), ``s_axi_arburst`` (2), ``s_axi_arlock``,
       ``s_axi_arvalid``
     - ``s_axi_arready``
   * - Read data
     - ``s_axi_rready``
     - ``s_axi_rid`` (4), ``s_axi_rdata`` (256), ``s_axi_rresp`` (2),
       ``s_axi_rlast``, ``s_axi_rvalid``

During ``rst`` every VALID and READY output of both AXI ports is low, as AXI4
requires of a master and a slave in reset. ``s_axi_awready``,
``s_axi_wready`` and ``s_axi_arready`` also stay low in the first cycle after
``rst`` falls. Every other output of the two ports has no reset value and is
ignored while its channel's VALID is low.

The register port is an APB3 completer (Registers).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Reset
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - –
   * - ``apb_paddr``
     - in
     - 12
     - –
   * - ``apb_pwdata``
     - in
     - 32
     - –
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1 each
     - 0
   * - ``apb_prdata``
     - out
     - 32
     - 0

Port types
~~~~~~~~~~

The core and ring ports use the types of ``sp_pkg`` below. A core port
signal carries one element of its type per core, with core 0 in the lowest
bits, so ``core_req_addr`` is 8 x 40 bits and ``core_req_addr[3]`` is bits
159 to 120. Values 5 to 7 of ``core_req_op`` are illegal opcodes, which the
node completes with ``CORE_FILL_ERROR`` (Core port).

.. list-table::
   :header-rows: 1

   * - Type
     - Width
     - Values
   * - ``node_id_t``
     - 2
     - Node 0 to 3
   * - ``line_addr_t``
     - 40
     - PA[45:6] of a line
   * - ``beat_data_t``
     - 256
     - One beat, beat 0 holding line bits 255 to 0
   * - ``core_txn_t``
     - 4
     - Core transaction number, 0 to 15
   * - ``core_snp_id_t``
     - 4
     - Snoop id, 0 to 15
   * - ``core_op_e``
     - 3
     - 0 ``CORE_RD_SHARED``, 1 ``CORE_RD_UNIQUE``, 2 ``CORE_UPGRADE``,
       3 ``CORE_WB_DIRTY``, 4 ``CORE_EVICT_CLEAN``
   * - ``core_wdata_kind_e``
     - 1
     - 0 ``CORE_WDATA_WB``, 1 ``CORE_WDATA_SNOOP``
   * - ``core_rsp_op_e``
     - 1
     - 0 ``CORE_RSP_FILL_ACK``, 1 ``CORE_RSP_SNOOP``
   * - ``core_snp_op_e``
     - 1
     - 0 ``CORE_SNP_SHARED``, 1 ``CORE_SNP_INV``
   * - ``core_fill_kind_e``
     - 2
     - 0 ``CORE_FILL_DATA``, 1 ``CORE_FILL_GRANT``, 2 ``CORE_FILL_WB_COMP``,
       3 ``CORE_FILL_ERROR``
   * - ``state_e``
     - 2
     - 0 ``STATE_I``, 1 ``STATE_S``, 2 ``STATE_E``, 3 ``STATE_M``
   * - ``flit_t``
     - 256
     - One ring flit, laid out as in the Ring and home protocol section
   * - ``msg_class_e``
     - 2
     - 0 ``CLASS_REQ``, 1 ``CLASS_SNP``, 2 ``CLASS_RSP``

Bit ``c`` of a ring link's ``credit`` belongs to the class whose
``msg_class_e`` value is ``c``. The node never sends class value 3.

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
