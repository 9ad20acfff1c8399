Registers
=========

The register block (``sp_regs``) sits in the always-on domain and is reset by
``rst`` alone, so it keeps its contents while the cache domain is held in
reset. It holds the run-time settings that the banks and the home agent read,
the identification and status registers, the error counters and logs, the
interrupt, and it passes the power registers through to the power manager.
Software reaches it through the APB port of
``sp_node``. The C header ``include/sp_node_regs.h`` gives every offset, field
position, field mask and reset value below under the prefix ``SP_NODE_``.

APB port
--------

The port is an APB3 completer with a 12-bit address and 32-bit data. Every
transfer has exactly one wait state, so it takes three cycles: the setup
cycle, a first access cycle with ``apb_pready`` low and a second access cycle
with ``apb_pready`` high. The one exception is a write to ``WAY_ENABLE`` or
``POWER_CTRL`` while a power sequence is running, which waits until the
sequence ends, as the Power manager section sets out. Its last access cycle
then follows the cycle in which the write is applied.

.. list-table::
   :header-rows: 1

   * - Event
     - Behaviour
   * - Write to a mapped address
     - The register is updated at the end of the first access cycle, and the
       new value acts from the next cycle on.
   * - Read of a mapped address
     - ``apb_prdata`` holds, with ``apb_pready``, the value that the register
       had during the first access cycle.
   * - Access to an unmapped address
     - ``apb_pslverr`` is high with ``apb_pready``. A write has no effect and a
       read returns 0.
   * - Write to a read-only register or field
     - Ignored, with no error.

``apb_paddr[1:0]`` is ignored. Reserved bits read 0 and ignore writes.
``apb_pready`` and ``apb_pslverr`` are low outside the second access cycle,
and ``apb_prdata`` is 0 there. ``apb_pready`` is low while ``rst`` is high,
and a transfer that is in its access phase when ``rst`` falls completes with
the first cycle after reset as its first access cycle.

Access types
------------

.. list-table::
   :header-rows: 1

   * - Type
     - Meaning
   * - RO
     - Read only
   * - RW
     - Read and write
   * - W1C
     - Set by hardware, cleared where 1 is written
   * - WC
     - Counted by hardware, cleared by a write of any value

Register map
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x5350_0100
     - Block identification
   * - 0x004
     - ``CONFIG``
     - RO
     - from the build
     - Build and strap values
   * - 0x008
     - ``STATUS``
     - RO
     - 0x0000_0000
     - Cache initialization state
   * - 0x00C
     - ``SCRATCH``
     - RW
     - 0x0000_0000
     - Free for software
   * - 0x010
     - ``RETRY``
     - RW
     - 0x0000_0804
     - Home retry limit and requester backoff
   * - 0x014
     - ``GATE``
     - RW
     - 0x0100_0008
     - Clock-gate and SRAM sleep idle counts
   * - 0x020
     - ``WAY_ENABLE``
     - RW
     - 0x0000_000F
     - Way groups open for allocation
   * - 0x024
     - ``POWER_CTRL``
     - RW
     - 0x0000_0000
     - Cache-off request and software hold
   * - 0x028
     - ``POWER_STATUS``
     - RO
     - 0x0000_00F0
     - Cache power state and sequence step
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - 0x0000_0000
     - Uncorrected error seen, per category, and power event
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0x0000_0000
     - Interrupt enable, per bit of ``IRQ_STATUS``
   * - 0x040
     - ``UE_LOG``
     - W1C, RO
     - 0x0000_0000
     - First uncorrected error: flags, kind and source
   * - 0x044
     - ``UE_ADDR_LO``
     - RO
     - 0x0000_0000
     - First uncorrected error: PA[31:6]
   * - 0x048
     - ``UE_ADDR_HI``
     - RO
     - 0x0000_0000
     - First uncorrected error: PA[45:32]
   * - 0x050
     - ``CE_LOG``
     - W1C, RO
     - 0x0000_0000
     - First corrected error: flags, kind and source
   * - 0x054
     - ``CE_ADDR_LO``
     - RO
     - 0x0000_0000
     - First corrected error: PA[31:6]
   * - 0x058
     - ``CE_ADDR_HI``
     - RO
     - 0x0000_0000
     - First corrected error: PA[45:32]
   * - 0x060
     - ``ERR_COUNT_TAG``
     - WC
     - 0x0000_0000
     - Tag error counts
   * - 0x064
     - ``ERR_COUNT_DIR``
     - WC
     - 0x0000_0000
     - Directory error counts
   * - 0x068
     - ``ERR_COUNT_DATA``
     - WC
     - 0x0000_0000
     - Data array error counts
   * - 0x06C
     - ``ERR_COUNT_FILTER``
     - WC
     - 0x0000_0000
     - Snoop filter error counts
   * - 0x070
     - ``ERR_COUNT_MEM``
     - WC
     - 0x0000_0000
     - Memory read and write error counts
   * - 0x074
     - ``ERR_COUNT_PROTOCOL``
     - WC
     - 0x0000_0000
     - Protocol and illegal opcode error counts
   * - 0x078
     - ``ERR_COUNT_IO``
     - WC
     - 0x0000_0000
     - I/O port error counts

Every other address up to 0xFFC is unmapped.

Identification and status
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``ID``
     - 31:16
     - ``PART``
     - 0x5350
     - Part number, ASCII "SP"
   * - ``ID``
     - 15:8
     - ``MAJOR``
     - 1
     - Major number of the release
   * - ``ID``
     - 7:0
     - ``MINOR``
     - 0
     - Minor number of the release
   * - ``CONFIG``
     - 0
     - ``RING_EN``
     - ``RING_EN``
     - 1 in the ring build, 0 in the standalone build
   * - ``CONFIG``
     - 1
     - ``LAYOUT``
     - ``SIZE``
     - 1 at ``SIZE_LAYOUT``, 0 at ``SIZE_FULL``
   * - ``CONFIG``
     - 7:4
     - ``BANKS``
     - 8 or 2
     - Number of banks (8 at ``SIZE_FULL``, 2 at ``SIZE_LAYOUT``)
   * - ``CONFIG``
     - 9:8
     - ``NODE_ID``
     - ``node_id``
     - The ``node_id`` strap
   * - ``STATUS``
     - 0
     - ``INIT_DONE``
     - 0
     - Every bank has written its tags invalid after reset
   * - ``SCRATCH``
     - 31:0
     - ``VALUE``
     - 0
     - No effect

``ID`` and ``CONFIG`` hold no state. Their reset column gives what they read
from the first access after ``rst``, set by the build and the strap. Software
reports the release as ``MAJOR.MINOR`` in decimal, after checking that
``PART`` reads 0x5350. This release reads 0x5350_0100 (``SP_NODE_ID_RESET``),
which is reported as release 1.0.

Settings
~~~~~~~~

Each field drives one member of ``cfg_t`` and its reset value is the member's
value in ``CFG_DEFAULT``. A new value acts from the cycle after the write. A
miss tracker takes ``BACKOFF`` when the Retry arrives, and the home compares
``LIMIT`` when it decides a request.
``GATE_IDLE`` and ``SLEEP_IDLE`` apply to every bank, ``ENTRY_IDLE`` to every
miss tracker, home tracker and coherence engine entry, ``RING_IDLE`` to the
ring stop and ``HOME_IDLE`` to the home agent's pipeline gate. The Power manager section lists the gates.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``RETRY``
     - 3:0
     - ``LIMIT``
     - 4
     - Retry count at which the home reserves a tracker (``cfg.retry_limit``)
   * - ``RETRY``
     - 15:8
     - ``BACKOFF``
     - 8
     - Cycles a miss tracker waits before resending a retried request
       (``cfg.retry_backoff``)
   * - ``GATE``
     - 7:0
     - ``GATE_IDLE``
     - 8
     - Idle cycles before a bank clock gate closes (``cfg.gate_idle``)
   * - ``GATE``
     - 11:8
     - ``ENTRY_IDLE``
     - 0
     - Idle cycles before a tracker or engine entry gate closes
       (``cfg.entry_idle``)
   * - ``GATE``
     - 15:12
     - ``RING_IDLE``
     - 0
     - Idle cycles before the ring stop's datapath gate closes
       (``cfg.ring_idle``)
   * - ``GATE``
     - 27:16
     - ``SLEEP_IDLE``
     - 256
     - Idle cycles before a bank's RAMs sleep (``cfg.sleep_idle``)
   * - ``GATE``
     - 31:28
     - ``HOME_IDLE``
     - 0
     - Idle cycles before the home agent's pipeline gate closes
       (``cfg.home_idle``)

Power
-----

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``WAY_ENABLE``
     - 3:0
     - ``GROUP``
     - 0xF
     - Bit ``g`` keeps ways 4g to 4g+3 of every bank powered and open for
       allocation
   * - ``POWER_CTRL``
     - 0
     - ``CACHE_OFF``
     - 0
     - The cache is to be off. Also set and cleared by accepted SoC requests
   * - ``POWER_CTRL``
     - 1
     - ``HOLD_ON``
     - 0
     - Software holds the cache on, and the SoC's requests to turn it off
       are denied
   * - ``POWER_STATUS``
     - 1:0
     - ``CACHE_STATE``
     - 0
     - 0 on, 1 flushing, 2 off, 3 waking
   * - ``POWER_STATUS``
     - 2
     - ``BUSY``
     - 0
     - A way shutdown, group wake or cache transition is running
   * - ``POWER_STATUS``
     - 7:4
     - ``GROUP_ACTIVE``
     - 0xF
     - Way groups whose RAMs are awake, 0 while the cache is off
   * - ``POWER_STATUS``
     - 11:8
     - ``STEP``
     - 0
     - Step of the running sequence, 0 when none runs

The power manager (``sp_power``) holds these registers and runs the
sequences that their writes start. The Power manager section specifies the
sequences, the SoC handshake and the arbiter that orders register writes
against SoC requests. A write of 0 to ``WAY_ENABLE.GROUP`` is ignored. A
cleared bit stops allocation into its group in every bank from the cycle after
the write is applied, and the group is then flushed and put to sleep. A set
bit opens its group only after the cleared groups are flushed and the group is
woken, so a write that keeps none of the open groups (0x4 to 0x1) leaves no
group open for allocation in between, and misses wait for the new groups.

Errors
------

Every unit sends one ``err_report_t`` a cycle on its ``err`` output: each
bank, the core ports, the home agent, the memory port, the I/O port and the
always-on snoop responder. The report stands for every error that the unit
found in that cycle. ``kind`` and ``addr`` name one of them, and ``more[k]``
counts the others of kind ``k`` (5 bits each). The named error is the unit's
first uncorrected error of the cycle, or its first corrected error when it has
no uncorrected one. ``more`` is zero while ``valid`` is low. The register
block takes every source's report in every cycle, and counts every error in it
once, in a category and a class given by its kind and source.

.. list-table::
   :header-rows: 1

   * - Source
     - Kind
     - Category
     - Class
   * - bank, core ports, home agent, memory port or snoop responder
     - ``ERR_TAG_CE``, ``ERR_TAG_UE``
     - tags
     - corrected, uncorrected
   * - same
     - ``ERR_DIR_CE``, ``ERR_DIR_UE``
     - directory
     - corrected, uncorrected
   * - same
     - ``ERR_DATA_CE``, ``ERR_DATA_UE``
     - data
     - corrected, uncorrected
   * - same
     - ``ERR_FILTER_CE``, ``ERR_FILTER_UE``
     - filter
     - corrected, uncorrected
   * - same
     - ``ERR_MEM_READ``, ``ERR_MEM_WRITE``
     - memory
     - uncorrected
   * - same
     - ``ERR_PROTOCOL``, ``ERR_CORE_OPCODE`` and any other kind
     - protocol
     - uncorrected
   * - I/O port
     - any corrected kind (``ERR_*_CE``)
     - I/O
     - corrected
   * - I/O port
     - any other kind
     - I/O
     - uncorrected

The source number in the logs is the bank number (0 to 7) for a bank, 8 for
the core ports, 9 for the home agent, 10 for the memory port, 11 for the I/O
port and 12 for the snoop responder (``SP_NODE_SOURCE_*`` in the C header).
The snoop responder reports only ``ERR_PROTOCOL``, for a message other than
a snoop that it takes while the cache cannot answer (Remote snoop handler,
Reset and cache off).

A report that a unit presents in cycle ``t`` is registered at the end of
``t`` and applied to the counters, logs and ``IRQ_STATUS`` at the end of
``t + 1``. A read whose first access cycle is ``t + 2`` or later sees it.

Counters
~~~~~~~~

Each ``ERR_COUNT_*`` register holds two counts of its category.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``ERR_COUNT_*``
     - 15:0
     - ``CE``
     - WC
     - 0
     - Corrected errors of the category
   * - ``ERR_COUNT_*``
     - 31:16
     - ``UE``
     - WC
     - 0
     - Uncorrected errors of the category

Each count adds the number of errors of its category and class applied in a
cycle, from every source and including those counted in ``more``, and it
stops at 0xFFFF. A write of any value clears both counts of the register.

Logs
~~~~

``UE_LOG`` with ``UE_ADDR_LO`` and ``UE_ADDR_HI`` keeps the first uncorrected
error, and ``CE_LOG`` with ``CE_ADDR_LO`` and ``CE_ADDR_HI`` keeps the first
corrected one. The two logs work alike.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``UE_LOG``, ``CE_LOG``
     - 0
     - ``VALID``
     - W1C
     - 0
     - The log holds an error
   * - ``UE_LOG``, ``CE_LOG``
     - 1
     - ``OVERFLOW``
     - W1C
     - 0
     - A further error of the log's class arrived while the log was held, or
       in the cycle that filled it
   * - ``UE_LOG``, ``CE_LOG``
     - 7:4
     - ``KIND``
     - RO
     - 0
     - The report's ``err_kind_e`` value
   * - ``UE_LOG``, ``CE_LOG``
     - 11:8
     - ``SOURCE``
     - RO
     - 0
     - Source number
   * - ``UE_ADDR_LO``, ``CE_ADDR_LO``
     - 31:6
     - ``ADDR``
     - RO
     - 0
     - PA[31:6] of the reported line
   * - ``UE_ADDR_HI``, ``CE_ADDR_HI``
     - 13:0
     - ``ADDR``
     - RO
     - 0
     - PA[45:32] of the reported line

``KIND`` holds one of the values below (``SP_NODE_KIND_*`` in the C header).
Value 0 (``ERR_NONE``) is never logged. The units that report each kind are
given in their own sections.

.. list-table::
   :header-rows: 1

   * - Value
     - Kind
     - Error
   * - 1
     - ``ERR_TAG_CE``
     - Tag single-bit error, corrected
   * - 2
     - ``ERR_TAG_UE``
     - Tag double-bit error
   * - 3
     - ``ERR_DIR_CE``
     - Directory single-bit error, corrected
   * - 4
     - ``ERR_DIR_UE``
     - Directory double-bit error
   * - 5
     - ``ERR_FILTER_CE``
     - Snoop filter single-bit error, corrected
   * - 6
     - ``ERR_FILTER_UE``
     - Snoop filter double-bit error
   * - 7
     - ``ERR_DATA_CE``
     - Data array single-bit error, corrected
   * - 8
     - ``ERR_DATA_UE``
     - Data array double-bit error
   * - 9
     - ``ERR_MEM_READ``
     - Memory read answered with an error
   * - 10
     - ``ERR_MEM_WRITE``
     - Memory write answered with an error
   * - 11
     - ``ERR_PROTOCOL``
     - Unexpected message, answer or request
   * - 12
     - ``ERR_CORE_OPCODE``
     - Illegal core opcode
   * - 13
     - ``ERR_IO_SLVERR``
     - I/O access answered with SLVERR
   * - 14
     - ``ERR_IO_DECERR``
     - I/O access answered with DECERR
   * - 15
     - ``ERR_IO_EXCLUSIVE``
     - I/O exclusive access, answered OKAY

While ``VALID`` is clear, the first named error of the log's class fills the
log and sets ``VALID``. When that cycle holds several errors of the class,
whether from several sources or counted in one source's ``more``, the error
named by the lowest source number is kept and ``OVERFLOW`` is set. While
``VALID`` is set, every further error of the class, named or counted, sets
``OVERFLOW`` and leaves the rest of the log unchanged. A corrected error that
a unit counts in ``more`` behind an uncorrected one has no address, so it
fills no log, but it sets ``OVERFLOW`` of a corrected log that is held.
Clearing ``VALID`` leaves ``KIND``, ``SOURCE`` and the address as they were
until the next report fills the log.

Interrupt
---------

``IRQ_STATUS`` bit ``c`` is set by every uncorrected report of category
``c``, and ``IRQ_ENABLE`` bit ``c`` enables it. Corrected errors raise no
interrupt. Bit 7 is set at the end of every power sequence. Both registers
reset to 0, and bits 31:8 are reserved.

.. list-table::
   :header-rows: 1

   * - Bit
     - Category
     - Header name
   * - 0
     - tags
     - ``SP_NODE_CATEGORY_TAG``
   * - 1
     - directory
     - ``SP_NODE_CATEGORY_DIR``
   * - 2
     - data
     - ``SP_NODE_CATEGORY_DATA``
   * - 3
     - filter
     - ``SP_NODE_CATEGORY_FILTER``
   * - 4
     - memory
     - ``SP_NODE_CATEGORY_MEM``
   * - 5
     - protocol
     - ``SP_NODE_CATEGORY_PROTOCOL``
   * - 6
     - I/O
     - ``SP_NODE_CATEGORY_IO``
   * - 7
     - power event
     - ``SP_NODE_IRQ_POWER``

``irq`` is a registered output. In every cycle outside reset it is high
exactly when ``IRQ_STATUS & IRQ_ENABLE`` as read in that cycle is not zero,
and it is low during ``rst``.

Register writes that meet hardware updates
------------------------------------------

A write and a hardware update can reach the same register at the end of one
cycle. The write is applied first, and the hardware update is then applied to
the result:

- A W1C write to ``IRQ_STATUS`` that clears a bit in the cycle in which a new
  uncorrected report of that category is applied leaves the bit set.
- A write to an ``ERR_COUNT_*`` register in the cycle in which reports are
  applied leaves each count at the number of reports of that cycle.
- A write that clears ``VALID`` of a log in the cycle in which a report of its
  class is applied leaves the log filled with that report, with ``OVERFLOW``
  set only if several arrived in that cycle. A write that clears only
  ``OVERFLOW`` while ``VALID`` stays set, in the cycle of a further report,
  leaves ``OVERFLOW`` set.

The settings registers and ``WAY_ENABLE`` have no hardware updates.
``POWER_CTRL.CACHE_OFF`` is changed by accepted SoC requests, which the
power manager's arbiter never grants in the cycle of a register write.

Verification
------------

``make regs_unit`` runs the block alone against an APB master model, in the
ring build at full size, and ``make regs_unit_layout`` runs it in the
standalone build at layout size. A reference model written from this section
checks every APB answer, ``irq``, ``cfg`` and the SoC answers in every cycle.
The tests read the register offsets from the C header and check every
register's reset value and access type, PSLVERR on unmapped addresses, the
first access after reset, reports from several sources in one cycle (the snoop
responder's protocol report among them), each log's overflow, the same-cycle
cases above, the counter limit, the interrupt raised and cleared, a reset in
mid-traffic and random traffic on every offset.
In these tests a stand-in for the power manager applies every power register
write at once. The power registers with the real power manager, and the SoC
handshake, are checked by ``make power_unit``. ``make top_regs`` reaches the block through
``sp_node`` in the four-node ring build. It reads the identification and
settings registers, writes a setting, checks PSLVERR, and follows an illegal
core opcode into the protocol count, the log and the interrupt.

The unit tests also send reports that count several errors of one source in
one cycle in ``more``, and check the counts and the logs' overflow that they
cause.
