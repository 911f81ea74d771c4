Registers
=========

The host reaches the baseband through a 32-bit AXI4-Lite slave with a 16-bit byte address.
Every register is 32 bits wide and word aligned.
The register block holds the configuration of the front ends, timebase, record writer, loops, bit synchronization, snapshot, search and clone in its own flops, and keeps the interrupt status.
It forwards slot window accesses to the unit that owns the word: the scheduler's host port for the context words and commands, the loops and bit synchronization for their own registers.
The addresses, field positions and reset values below are also given in the register package and in the C register header, and the test py_regs checks the three against each other.
It also checks that the register table of the top-level register tests holds every register below with its access type, reset value and writable bits.

Access types:

* RO: read only. A write answers SLVERR and changes nothing.
* RW: read and write. Reserved bits read 0 and ignore writes.
* W1C: a 1 written to a bit clears it, a 0 leaves it.
* WO: write only. The write acts once and a read returns 0 with OKAY.
* WC: any write clears the field, whatever the data.

The Reset column gives each field's value after reset.
For a read-only field it is the value that a read returns at the first access after reset, before any register is written or any slot is armed, as the rules of the unit that keeps the field give it.
SAMPLE_LO, GPS_BLOCK and GLO_BLOCK count from reset, so their Reset column says counting, and their rule is given below their table.

Bus protocol
------------

Handshakes
~~~~~~~~~~

No AXI handshake takes place while the block is in reset.
After reset, AWREADY, WREADY and ARREADY stay low until the cycle after ``init_done_i`` is first seen high, which takes at most a few hundred cycles.
The top level forms ``init_done_i`` as the AND of the init-done outputs of the scheduler (context memory written), the loops and bit synchronization (per-slot RAMs cleared).
From then on the slave accepts one write and one read at a time.
The write address and write data may arrive in either order or together, and a second write is not accepted until the first one's B handshake has completed.
A second read is not accepted until the first one's R handshake has completed.
AWPROT and ARPROT are ignored.

A response is OKAY or SLVERR, and the slave never answers DECERR.
SLVERR is returned for:

* an address that is not mapped,
* a misaligned address (bits 1 and 0 not zero),
* a write to an RO register,
* a write that breaks a rule given with its register below (a TIC period or a ring size below its minimum, a capture length above its maximum, a slot command without exactly one bit set, a strobe low in a write to a slot-window register of the loops or bit synchronization, or to a register of lmk_att),
* a slot access that the scheduler, the loops or bit synchronization refuses.

A refused write changes nothing.

Timing of register accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Accesses are executed one at a time.
An access is ready to execute on the cycle after its last channel handshake (for a write, the later of AW and W).
Every register outside the slot windows answers in a fixed time:

* A write executes in one cycle. The new value appears on the unit's configuration port, and BVALID is asserted, on the cycle after it executes. Pulses that a write produces (software TIC, ring restart, strobe error clear, clone, capture and search start) are asserted for one cycle on that same cycle.
* A read samples the register on the cycle it executes. RVALID is asserted with the data on the next cycle.

With no other access in the way, BVALID and RVALID are therefore first asserted two cycles after the last handshake.

Slot window accesses
~~~~~~~~~~~~~~~~~~~~

Context word reads and writes and the slot commands (CTRL) are carried out by the scheduler, so their latency varies.
The registers at offsets 0x50 to 0x7C are carried out the same way by the loops and bit synchronization (``unit_req_t`` and ``unit_rsp_t``).
When such an access executes, the register block raises a request to the owning unit on the next cycle and holds it until the unit accepts it.
The unit answers later with a one-cycle response, which carries an error flag and, for a read, the data.

For a write or a command, BVALID is first asserted on the cycle after the response.
For a read, RVALID is first asserted on the cycle after the response, with the response data.
An error flag turns into SLVERR.

The scheduler advances a slot's request number on the same clock edge on which it pulses the response of a commit.
The cycle of BVALID therefore tells which per-round copy of the request numbers includes the commit (see the tracking path specification, section "Request numbers and the copy cycle").

Slot STATUS and FLAGS are read from the scheduler's status outputs, so they answer in fixed time like any other register.

Ordering
~~~~~~~~

Requests that meet on one register or resource are resolved as follows.

* Accesses are executed in the order in which they become ready. If a write and a read become ready on the same cycle, the write is executed first, so the read returns the value written.
* A hardware event that sets a W1C bit in the cycle in which a write clears it wins: the bit stays set. This holds for IRQ_STATUS, STROBE_ERR and the slot FLAGS.
* A write to a staging register does not touch any slot. A commit copies the staging registers as they are on the cycle the commit executes, and a later write to them does not change a commit already taken.
* A clone and a shadow write into the same slot may be executed in either order. The order is free.
* A start (CLONE_CTRL, SNAP_CTRL, ACQ_CTRL) is passed to its unit as a pulse even while that unit is busy, and the operation in progress always continues. A clone start while CLONE_STATUS.BUSY is set is ignored and changes no status bit. A capture or search start while that unit is busy is rejected and sets the unit's REJECTED bit.
* A capture started while a search runs is rejected and sets SNAP_STATUS.REJECTED, and a search started while a capture runs is rejected and sets ACQ_STATUS.REJECTED.
* The configuration registers of the clone, snapshot and search may be written while their unit is busy. Each unit registers its configuration with the start pulse, so a later write does not change an operation in progress.

Byte strobes
~~~~~~~~~~~~

WSTRB is honoured per byte lane for RW registers and for slot context words: a lane with its strobe low keeps its old value.
The registers of the loops and bit synchronization in the slot windows take whole words only, so a write to them with any strobe low answers SLVERR without reaching the unit.
For W1C and WO registers a lane with its strobe low is taken as all zeros, so it clears nothing and commands nothing.
The minimum checks of TIC_PERIOD and REC_SIZE and the maximum of SNAP_LENGTH apply to the value that results after the strobes are applied.

Interrupts
----------

IRQ_STATUS holds one sticky bit per interrupt source.
A source sets its bit with a one-cycle pulse, and software clears it by writing 1.
The status bit is visible on the cycle after the pulse.
The four interrupt lines are levels, each the OR of its status bits ANDed with IRQ_ENABLE, and each line is registered, so a line follows IRQ_STATUS and IRQ_ENABLE one cycle later.
IRQ_LINES reads the lines themselves.

The STROBE bit is set by the register block itself when the strobe mismatch flag of any antenna rises.
A mismatch that persists after STROBE_ERR is cleared keeps the flag set, so it raises no new interrupt.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
     - Line
   * - 0
     - REC
     - coalesced record interrupt of the record writer
     - 0
   * - 1
     - TIC
     - TIC closed (all latches collected)
     - 1
   * - 2
     - EVENT
     - event input tagged
     - 1
   * - 3
     - SEARCH
     - search done
     - 1
   * - 4
     - LATE
     - shadow update dropped as late
     - 2
   * - 5
     - SLOT_STOP
     - a slot stopped on a missed start or a lost resynchronization
     - 2
   * - 6
     - LOCK
     - lock lost for the programmed time on any slot
     - 2
   * - 8
     - STROBE
     - rising edge of any antenna's strobe mismatch (STROBE_ERR)
     - 3
   * - 9
     - OVERRUN
     - ring overrun
     - 3
   * - 10
     - CTX_ERROR
     - context double-bit error
     - 3
   * - 11
     - AXI_ERROR
     - error response to the record writer
     - 3
   * - 12
     - REC_DROP
     - record dropped
     - 3
   * - 13
     - TIC_SKIP
     - TIC skipped
     - 3
   * - 14
     - EVENT_MISS
     - event missed
     - 3
   * - 15
     - SNAP
     - capture done
     - 1
   * - 16
     - CLONE
     - clone done, aborted or rejected
     - 2
   * - 17
     - SYNC
     - bit synchronization or a time mark found on any slot
     - 2
   * - 18
     - NOTCH
     - a notch section of any antenna engaged (front end section, Notch sections)
     - 2
   * - 19
     - AID_STALE
     - the aiding of a slot became stale (inertial aiding section)
     - 2

Bit 7 and bits 20 to 31 are reserved.

Register map
------------

The map is divided into regions.

.. list-table::
   :header-rows: 1

   * - Base
     - Region
   * - 0x0000
     - global, interrupts, error counters
   * - 0x0100
     - digital front ends, 0x40 per antenna
   * - 0x0200
     - scheduler
   * - 0x0240
     - shadow staging
   * - 0x0300
     - timebase
   * - 0x0400
     - records
   * - 0x0500
     - clone
   * - 0x0600
     - loop profiles, 0x40 per profile
   * - 0x0800
     - bit synchronization
   * - 0x0900
     - snapshot
   * - 0x0A00
     - search and results
   * - 0x0C00
     - interference mitigation, 0x40 per antenna
   * - 0x0D00
     - attitude differences
   * - 0x0E00
     - attitude pair table, 8 bytes per pair (to 0x0F1F)
   * - 0x0F40
     - inertial aiding
   * - 0x1000
     - slot windows, 0x80 per slot

Global
~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0000
     - ID
     - RO
     - 31:0
     -
     - 0x4C4D4B31
     - block identifier
   * - 0x0004
     - VERSION
     - RO
     - 31:0
     -
     - 0x00010000
     - major version in bits 31:16, minor in 15:0
   * - 0x0008
     - FE_CTRL
     - RW
     - 3:0
     - ANT_ENABLE
     - 0
     - antenna enables, one bit per antenna
   * -
     -
     -
     - 5:4
     - MASTER
     - 0
     - antenna whose valid strobe is the master strobe
   * - 0x000C
     - STATUS
     - RO
     - 0
     - INIT_DONE
     - 1
     - context memory initialized
   * -
     -
     -
     - 1
     - REC_STOPPED
     - 0
     - record writer stopped by an error response
   * -
     -
     -
     - 2
     - REC_IDLE
     - 1
     - record writer has no burst outstanding
   * - 0x0010
     - IRQ_STATUS
     - W1C
     - 19:0
     -
     - 0
     - sticky interrupt status, see Interrupts
   * - 0x0014
     - IRQ_ENABLE
     - RW
     - 19:0
     -
     - 0
     - interrupt enables, same bits as IRQ_STATUS
   * - 0x0018
     - IRQ_LINES
     - RO
     - 3:0
     - LINE
     - 0
     - level of each interrupt line
   * - 0x0020
     - STROBE_ERR
     - W1C
     - 3:0
     - ANT
     - 0
     - sticky strobe mismatch per antenna
   * - 0x0040
     - CTX_CORRECTED
     - RO
     - 15:0
     - VALUE
     - 0
     - single-bit context errors corrected
   * - 0x0044
     - CTX_UNCORRECTED
     - RO
     - 15:0
     - VALUE
     - 0
     - double-bit context errors
   * - 0x0048
     - LATE_UPDATES
     - RO
     - 15:0
     - VALUE
     - 0
     - shadow updates dropped as late
   * - 0x004C
     - RING_OVERRUNS
     - RO
     - 15:0
     - VALUE
     - 0
     - ring overruns

The strobe mismatch flags are kept sticky by the front ends.
STROBE_ERR reads them directly, and a 1 written to bit a sends a one-cycle clear pulse to antenna a.
A mismatch detected in the same cycle as the clear keeps the flag set.

The four error counters are kept by the scheduler and saturate at 0xFFFF.
The scheduler has no clear input, so the counters are cleared only by reset.
Software takes differences between reads.

STATUS reads 0x5 at the first access after reset.
The slave takes no access before the context memory is initialized, and the record writer is then neither stopped nor has a burst outstanding.

Digital front ends
~~~~~~~~~~~~~~~~~~

Antenna a (0 to 3) has its registers at 0x0100 + 0x40a plus the offset below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x00
     - DC_CTRL
     - RW
     - 3:0
     - SHIFT
     - 0
     - DC removal filter shift, 0 turns DC removal off
   * - 0x04
     - GPS_FCW
     - RW
     - 31:0
     -
     - 0
     - GPS mixer frequency word, cycles per input sample
   * - 0x08
     - GLO_FCW
     - RW
     - 31:0
     -
     - 0
     - GLONASS mixer frequency word
   * - 0x0C
     - REQ_SHIFT
     - RW
     - 3:0
     - GPS
     - 0
     - GPS requantizer right shift
   * -
     -
     -
     - 7:4
     - GLO
     - 0
     - GLONASS requantizer right shift
   * - 0x10
     - AGC_CTRL
     - RW
     - 0
     - MANUAL
     - 1
     - gain set by GAIN instead of the AGC
   * -
     -
     -
     - 13:8
     - GAIN
     - 32
     - manual gain word
   * -
     -
     -
     - 19:16
     - WINDOW
     - 8
     - histogram window of 2^(8 + WINDOW) master strobes
   * - 0x14
     - AGC_LIMITS
     - RW
     - 5:0
     - MIN
     - 0
     - lowest gain word of the AGC
   * -
     -
     -
     - 13:8
     - MAX
     - 63
     - highest gain word of the AGC
   * - 0x18
     - AGC_TARGET
     - RW
     - 17:0
     - VALUE
     - 0
     - wanted count of the top bin over a window
   * - 0x1C
     - AGC_DEADBAND
     - RW
     - 17:0
     - VALUE
     - 0
     - dead band around the target
   * - 0x20 to 0x2C
     - HIST0 to HIST3
     - RO
     - 17:0
     - COUNT
     - 0
     - histogram bins of the last complete window
   * - 0x30
     - GAIN
     - RO
     - 5:0
     - VALUE
     - 32
     - gain word in use

The histogram bins read 0 until the first window ends, 2^(8 + WINDOW) master strobes after reset (65,536 at the reset value of WINDOW).
GAIN reads 32 at the first access after reset, because MANUAL is set at reset and the gain takes the manual gain word one cycle after reset (front end section, AGC).

Scheduler and staging
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0200
     - GPS_BLOCK
     - RO
     - 15:0
     - INDEX
     - counting
     - newest complete GPS block
   * - 0x0204
     - GLO_BLOCK
     - RO
     - 15:0
     - INDEX
     - counting
     - newest complete GLONASS block
   * - 0x0208
     - SCRUB_CTRL
     - RW
     - 0
     - ENABLE
     - 1
     - context scrubber on
   * -
     -
     -
     - 31:16
     - INTERVAL
     - 256
     - cycles between scrub accesses
   * - 0x0240
     - RATE_CARR
     - RW
     - 31:0
     -
     - 0
     - carrier rate, signed cycles per sample, 2^-32 units
   * - 0x0244
     - RATE_CODE
     - RW
     - 31:0
     -
     - 0
     - code rate, chips per sample, 2^-32 units
   * - 0x0248
     - RATE_STEPS
     - RW
     - 15:0
     - CARR
     - 0
     - signed carrier phase step, 2^-16 cycle units
   * -
     -
     -
     - 31:16
     - CODE
     - 0
     - signed code phase step, 2^-15 chip units
   * - 0x024C
     - RATE_TARGET
     - RW
     - 31:0
     -
     - 0
     - target epoch of the rate update
   * - 0x0250
     - MODE_FIELDS
     - RW
     - 2:0
     - PROFILE
     - 0
     - loop profile
   * -
     -
     -
     - 3
     - WIPE
     - 0
     - meander wipe
   * -
     -
     -
     - 8:4
     - PARTIAL
     - 0
     - epoch of the partial, 0 for none
   * -
     -
     -
     - 11:9
     - SPACING
     - 0
     - tap offset in eighths of a chip, 0 for one chip
   * -
     -
     -
     - 16:12
     - INT_LEN
     - 0
     - integration length in epochs
   * -
     -
     -
     - 21:17
     - MS_IN_BIT
     - 0
     - ms-in-bit loaded when ALIGN is set
   * -
     -
     -
     - 22
     - ALIGN
     - 0
     - load MS_IN_BIT at the target epoch
   * - 0x0254
     - MODE_TARGET
     - RW
     - 31:0
     -
     - 0
     - target epoch of the mode update

There is one set of staging registers for all slots.
Software fills them and then commits a channel of one slot through that slot's CTRL register.
The commit sends the scheduler the shadow words below, and the scheduler writes them into the slot's RATE_A, RATE_B or MODE word before it advances the request number.

.. list-table::
   :header-rows: 1

   * - Shadow word
     - High half
     - Low half
   * - RATE_A
     - RATE_CODE
     - RATE_CARR
   * - RATE_B
     - RATE_TARGET
     - RATE_STEPS (code step in 31:16, carrier step in 15:0)
   * - MODE
     - MODE_TARGET
     - MODE_FIELDS, with bits 31:23 zero

GPS_BLOCK and GLO_BLOCK read 0xFFFF (block -1) from reset until block 0 of their band completes, and then the newest complete block modulo 2^16.
GPS block b is completed by input sample 256b + 267 and GLONASS block b by input sample 128b + 139 (front end section, Band-sample mapping).
A read that executes in cycle e shows every block whose completing sample was strobed in cycle e - 27 or earlier, because the front end shows a block 26 cycles after that strobe and the scheduler's status follows one cycle later.

Timebase
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0300
     - SAMPLE_LO
     - RO
     - 31:0
     -
     - counting
     - input sample counter, low half
   * - 0x0304
     - SAMPLE_HI
     - RO
     - 31:0
     -
     - 0
     - high half captured by the last SAMPLE_LO read
   * - 0x0308
     - TIC_CTRL
     - RW
     - 0
     - PERIODIC
     - 0
     - periodic TICs on
   * -
     -
     - WO
     - 1
     - REQUEST
     -
     - software TIC request
   * - 0x030C
     - TIC_PERIOD
     - RW
     - 31:0
     -
     - 40,000
     - input samples between periodic TICs, bits 1:0 read 0
   * - 0x0310
     - TIC_FIRST_LO
     - RW
     - 31:0
     -
     - 0
     - input sample of the first periodic TIC, bits 1:0 read 0
   * - 0x0314
     - TIC_FIRST_HI
     - RW
     - 31:0
     -
     - 0
     - high half
   * - 0x0318
     - TIC_NUMBER
     - RO
     - 15:0
     - VALUE
     - 0
     - number of the last TIC closed
   * - 0x031C
     - TIC_SKIPPED
     - RO
     - 15:0
     - COUNT
     - 0
     - TICs skipped, saturating
   * - 0x0320
     - PPS_CTRL
     - RW
     - 0
     - ENABLE
     - 0
     - PPS output on
   * - 0x0324
     - PPS_TIME_LO
     - RW
     - 31:0
     -
     - 0
     - cycle time of the first PPS edge, low half
   * - 0x0328
     - PPS_TIME_HI
     - RW
     - 31:0
     -
     - 0
     - high half
   * - 0x032C
     - PPS_WIDTH
     - RW
     - 31:0
     -
     - 8,000,000
     - pulse width in cycles
   * - 0x0330
     - PPS_PERIOD_LO
     - RW
     - 31:0
     -
     - 80,000,000
     - PPS period in cycle time units, low half
   * - 0x0334
     - PPS_PERIOD_HI
     - RW
     - 31:0
     -
     - 0
     - high half
   * - 0x0340
     - EVENT_CTRL
     - RW
     - 1:0
     - ENABLE
     - 0
     - event input enables
   * -
     -
     -
     - 5:4
     - EDGE0
     - 1
     - edges tagged on event 0: 1 rising, 2 falling, 3 both
   * -
     -
     -
     - 7:6
     - EDGE1
     - 1
     - edges tagged on event 1
   * - 0x0344
     - EVENT0_MISSED
     - RO
     - 15:0
     - COUNT
     - 0
     - events missed on input 0, saturating
   * - 0x0348
     - EVENT1_MISSED
     - RO
     - 15:0
     - COUNT
     - 0
     - events missed on input 1, saturating

A TIC sample must be a multiple of 4, so bits 1:0 of TIC_PERIOD and TIC_FIRST_LO are not stored and read 0.
A write that would leave TIC_PERIOD below 40,000 (1 ms of input samples) answers SLVERR.
SAMPLE_LO counts input samples from 0 at reset. A read that executes in a cycle returns the sample counter N of that cycle, which is the number of master strobes before it (timebase section, Sample counter).
Reading SAMPLE_LO captures the upper half of the counter on the same cycle, so a read of SAMPLE_LO followed by SAMPLE_HI gives one consistent 64-bit value.

Records
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0400
     - REC_CTRL
     - RW
     - 0
     - ENABLE
     - 0
     - record writer on
   * -
     -
     - WO
     - 1
     - RESTART
     -
     - restart the ring after an error response
   * - 0x0404
     - REC_BASE
     - RW
     - 31:6
     - ADDR
     - 0
     - ring base address, bits 5:0 read 0
   * - 0x0408
     - REC_SIZE
     - RW
     - 15:0
     - VALUE
     - 64
     - records in the ring, at least 2
   * - 0x040C
     - REC_RD_INDEX
     - RW
     - 15:0
     - VALUE
     - 0
     - software read index
   * - 0x0410
     - REC_WR_INDEX
     - RO
     - 15:0
     - VALUE
     - 0
     - hardware write index
   * - 0x0414
     - REC_STATUS
     - RO
     - 0
     - STOPPED
     - 0
     - writer stopped by an error response
   * -
     -
     -
     - 1
     - IDLE
     - 1
     - no burst outstanding
   * - 0x0418
     - REC_COAL_COUNT
     - RW
     - 15:0
     - VALUE
     - 1
     - records per record interrupt
   * - 0x041C
     - REC_COAL_TIMEOUT
     - RW
     - 31:0
     -
     - 0
     - cycles from the oldest unreported record to the interrupt
   * - 0x0420
     - REC_NEXT_SEQ
     - RO
     - 31:0
     -
     - 0
     - sequence number of the next record
   * - 0x0440 + 4t
     - REC_DROPS[t]
     - RO
     - 15:0
     - VALUE
     - 0
     - records of type t (0 to 8) dropped, saturating

A write that would leave REC_SIZE below 2 answers SLVERR.

Clone
~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0500
     - CLONE_SLOTS
     - RW
     - 5:0
     - SOURCE
     - 0
     - source slot
   * -
     -
     -
     - 13:8
     - TARGET
     - 0
     - target slot
   * -
     -
     -
     - 17:16
     - ANTENNA
     - 0
     - antenna of the target
   * - 0x0504
     - CLONE_CODE_OFFSET
     - RW
     - 31:0
     -
     - 0
     - signed code phase offset, 2^-16 chip units
   * - 0x0508
     - CLONE_CARR_OFFSET
     - RW
     - 31:0
     -
     - 0
     - signed carrier phase offset, 2^-32 cycle units
   * - 0x050C
     - CLONE_FREQ_OFFSET
     - RW
     - 31:0
     -
     - 0
     - signed carrier rate offset, 2^-32 cycle per sample units
   * - 0x0510
     - CLONE_MODE
     - RW
     - 4:0
     - INT_LEN
     - 1
     - initial integration length of the target
   * -
     -
     -
     - 10:8
     - PROFILE
     - 0
     - loop profile of the target
   * - 0x0514
     - CLONE_CTRL
     - WO
     - 0
     - START
     -
     - start the clone
   * - 0x0518
     - CLONE_STATUS
     - RO
     - 0
     - BUSY
     - 0
     - clone in progress
   * -
     -
     -
     - 1
     - DONE
     - 0
     - last clone completed, held until the next start
   * -
     -
     -
     - 2
     - ABORTED
     - 0
     - last clone aborted
   * -
     -
     -
     - 3
     - REJECTED
     - 0
     - last start rejected

CLONE_SLOTS to CLONE_MODE are passed to the scheduler as ``clone_req_t`` together with the start pulse, and CLONE_STATUS shows ``clone_status_t``.

Loop profiles
~~~~~~~~~~~~~

Profile p (0 to 7) has its registers at 0x0600 + 0x40p plus the offset below.
Offsets 0x20 to 0x3C of a profile are not mapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x00
     - LOOP_CTRL
     - RW
     - 1:0
     - PLL_ORDER
     - 2
     - PLL order, 2 or 3
   * -
     -
     -
     - 2
     - AMBIGUITY
     - 0
     - ambiguity count on
   * -
     -
     -
     - 3
     - FLL
     - 0
     - FLL assistance on
   * - 0x04
     - LOOP_PLL_K1
     - RW
     - 31:0
     -
     - 0
     - PLL filter coefficient 1
   * - 0x08
     - LOOP_PLL_K2
     - RW
     - 31:0
     -
     - 0
     - PLL filter coefficient 2
   * - 0x0C
     - LOOP_PLL_K3
     - RW
     - 31:0
     -
     - 0
     - PLL filter coefficient 3
   * - 0x10
     - LOOP_FLL_K1
     - RW
     - 31:0
     -
     - 0
     - FLL filter coefficient 1
   * - 0x14
     - LOOP_FLL_K2
     - RW
     - 31:0
     -
     - 0
     - FLL filter coefficient 2
   * - 0x18
     - LOOP_DLL_K1
     - RW
     - 31:0
     -
     - 0
     - DLL filter coefficient
   * - 0x1C
     - LOOP_LOCK
     - RW
     - 15:0
     - THRESHOLD
     - 0
     - lock detector threshold
   * -
     -
     -
     - 31:16
     - LOSS_TIME
     - 0
     - time in ms before lock is declared lost

A PLL_ORDER of 3 selects the third-order PLL, and any other value gives the second-order one.

Bit synchronization
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0800
     - BSYNC_CTRL
     - RW
     - 0
     - AUTO
     - 0
     - switch a slot to its tracking mode after bit synchronization
   * -
     -
     -
     - 12:8
     - INT_LEN
     - 20
     - tracking integration length in epochs
   * -
     -
     -
     - 18:16
     - PROFILE
     - 0
     - tracking loop profile
   * - 0x0804
     - BSYNC_GPS
     - RW
     - 15:0
     - THRESHOLD
     - 0
     - GPS bit-edge histogram threshold
   * -
     -
     -
     - 31:16
     - MARGIN
     - 0
     - lead of the best bin over the next
   * - 0x0808
     - BSYNC_GLO
     - RW
     - 15:0
     - THRESHOLD
     - 0
     - GLONASS meander and bit-edge threshold
   * -
     -
     -
     - 31:16
     - MARGIN
     - 0
     - lead of the best bin over the next
   * - 0x080C
     - BSYNC_MARK
     - RW
     - 4:0
     - ERRORS
     - 0
     - symbol errors allowed in a time mark

Snapshot
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0900
     - SNAP_CTRL
     - WO
     - 0
     - START
     -
     - start a capture
   * - 0x0904
     - SNAP_SOURCE
     - RW
     - 1:0
     - ANTENNA
     - 0
     - antenna captured
   * -
     -
     -
     - 4
     - BAND
     - 0
     - band (0 GPS, 1 GLONASS)
   * -
     -
     -
     - 11:8
     - FDMA
     - 0
     - signed GLONASS channel
   * - 0x0908
     - SNAP_LENGTH
     - RW
     - 16:0
     - VALUE
     - 65,536
     - samples to capture, at most 65,536
   * - 0x090C
     - SNAP_RATE
     - RW
     - 0
     - HALF
     - 0
     - 1.022 Msps instead of 2.046 Msps
   * - 0x0910
     - SNAP_START_LO
     - RO
     - 31:0
     -
     - 0
     - input sample of the first captured sample, low half
   * - 0x0914
     - SNAP_START_HI
     - RO
     - 31:0
     -
     - 0
     - high half
   * - 0x0918
     - SNAP_PHASE
     - RO
     - 31:0
     -
     - 0
     - resampler phase at the first captured sample
   * - 0x091C
     - SNAP_STATUS
     - RO
     - 0
     - BUSY
     - 0
     - capture in progress
   * -
     -
     -
     - 1
     - DONE
     - 0
     - last capture completed
   * -
     -
     -
     - 2
     - REJECTED
     - 0
     - last start rejected
   * -
     -
     -
     - 3
     - COMPLETE
     - 0
     - last capture ran to its full length, which a search needs

A write that would leave SNAP_LENGTH above 65,536 answers SLVERR.
SNAP_START_LO, SNAP_START_HI and SNAP_PHASE describe the last completed capture.

Search and results
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0A00
     - ACQ_CTRL
     - WO
     - 0
     - START
     -
     - start a search
   * - 0x0A04
     - ACQ_SIGNAL
     - RW
     - 5:0
     - PRN
     - 0
     - PRN searched
   * -
     -
     -
     - 8
     - BAND
     - 0
     - band (0 GPS, 1 GLONASS)
   * - 0x0A08
     - ACQ_LAGS
     - RW
     - 7:0
     - FIRST
     - 0
     - first group of 128 lags
   * -
     -
     -
     - 23:16
     - COUNT
     - 0
     - groups searched
   * - 0x0A0C
     - ACQ_BINS
     - RW
     - 15:0
     - FIRST
     - 0
     - signed first Doppler bin
   * -
     -
     -
     - 23:16
     - COUNT
     - 0
     - bins searched
   * - 0x0A10
     - ACQ_BIN_SPACING
     - RW
     - 31:0
     -
     - 0
     - bin spacing in carrier rate units
   * - 0x0A14
     - ACQ_INTEGRATION
     - RW
     - 3:0
     - COHERENT
     - 1
     - coherent length, 1 to 10 ms
   * -
     -
     -
     - 15:8
     - NONCOHERENT
     - 1
     - noncoherent sums
   * - 0x0A18
     - ACQ_STATUS
     - RO
     - 0
     - BUSY
     - 0
     - search in progress
   * -
     -
     -
     - 1
     - DONE
     - 0
     - last search completed
   * -
     -
     -
     - 2
     - REJECTED
     - 0
     - last start rejected
   * - 0x0B00 + 0x10k
     - ACQ_RESULT_POWER[k]
     - RO
     - 31:0
     -
     - 0
     - power of the k-th strongest cell (k = 0 to 3)
   * - 0x0B04 + 0x10k
     - ACQ_RESULT_CELL[k]
     - RO
     - 15:0
     - LAG
     - 0
     - lag of that cell in half chips
   * -
     -
     -
     - 23:16
     - BIN
     - 0
     - signed Doppler bin of that cell
   * - 0x0B40
     - ACQ_NOISE_SUM
     - RO
     - 31:0
     -
     - 0
     - noise floor sum
   * - 0x0B44
     - ACQ_NOISE_COUNT
     - RO
     - 31:0
     -
     - 0
     - cells in the noise floor sum

The results and the noise floor describe the last completed search.

Interference mitigation
~~~~~~~~~~~~~~~~~~~~~~~

Each antenna has a block of 0x40 for its pulse blanker and its two notch sections.
The rules of each field are given in the front end section (Pulse blanker, Notch sections).
A section's status words read its state as the section shows it, so a read during tracking returns the value of some recent sample.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0C00 + 0x40a
     - BLANK_CTRL
     - RW
     - 0
     - ENABLE
     - 0
     - blanking on, for antenna a (0 to 3)
   * -
     -
     -
     - 12:8
     - THRESHOLD
     - 16
     - a sample is hit when the magnitude of I or Q reaches this
   * -
     -
     -
     - 19:16
     - PRE
     - 0
     - samples blanked ahead of a hit, above 8 taken as 8
   * -
     -
     -
     - 31:24
     - POST
     - 0
     - samples blanked after a hit
   * - 0x0C04 + 0x40a
     - BLANK_WINDOW
     - RW
     - 3:0
     - WINDOW
     - 8
     - count window of 2^(8 + WINDOW) master strobes
   * - 0x0C08 + 0x40a
     - BLANK_COUNT
     - RO
     - 15:0
     - COUNT
     - 0
     - blanked samples in the last complete window, saturating
   * - 0x0C0C + 0x40a
     - NOTCH_STATUS
     - RO
     - 1:0
     - ENGAGED
     - 0
     - engaged flag of section 0 (bit 0) and section 1 (bit 1)
   * - 0x0C10 + 0x40a
     - NOTCH_CTRL0
     - RW
     - 1:0
     - MODE
     - 0
     - section 0: 0 off, 1 manual, 2 automatic, 3 off
   * -
     -
     -
     - 7:4
     - RADIUS
     - 6
     - pole at radius 1 - 2^-RADIUS, above 12 taken as 12
   * -
     -
     -
     - 12:8
     - STEP
     - 16
     - shift of the normalized frequency step
   * -
     -
     -
     - 20:16
     - ENGAGE
     - 3
     - engage when the tone power reaches the input power shifted right by ENGAGE
   * -
     -
     -
     - 28:24
     - RELEASE
     - 5
     - let go when the tone power falls below the input power shifted right by RELEASE
   * - 0x0C14 + 0x40a
     - NOTCH_FREQ0
     - RW
     - 31:0
     -
     - 0
     - section 0 frequency word in modes off and manual, cycles per input sample in 2^-32
   * - 0x0C18 + 0x40a
     - NOTCH_TRACK0
     - RO
     - 31:0
     -
     - 0
     - section 0 frequency word in use
   * - 0x0C1C + 0x40a
     - NOTCH_POWER0
     - RO
     - 27:0
     - VALUE
     - 0
     - section 0 tone power estimate Q_T, in 2^-16 of the clean sample's LSB squared
   * - 0x0C20 + 0x40a
     - NOTCH_CTRL1
     - RW
     - 1:0
     - MODE
     - 0
     - section 1, fields as in NOTCH_CTRL0
   * -
     -
     -
     - 7:4
     - RADIUS
     - 6
     -
   * -
     -
     -
     - 12:8
     - STEP
     - 16
     -
   * -
     -
     -
     - 20:16
     - ENGAGE
     - 3
     -
   * -
     -
     -
     - 28:24
     - RELEASE
     - 5
     -
   * - 0x0C24 + 0x40a
     - NOTCH_FREQ1
     - RW
     - 31:0
     -
     - 0
     - section 1 frequency word
   * - 0x0C28 + 0x40a
     - NOTCH_TRACK1
     - RO
     - 31:0
     -
     - 0
     - section 1 frequency word in use
   * - 0x0C2C + 0x40a
     - NOTCH_POWER1
     - RO
     - 27:0
     - VALUE
     - 0
     - section 1 tone power estimate

With both ENABLE and every MODE at their reset values the front end passes every sample as release 1.0 did, only later by the fixed latency of the front end section.

Attitude differences
~~~~~~~~~~~~~~~~~~~~

These registers are kept in lmk_att and reached like the unit registers of a slot window, so their latency varies, and an access waits while a walk runs.
The rules of each field are given in the attitude differences section.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0D00
     - ATT_CTRL
     - RW
     - 5:0
     - SHARE
     - 24
     - comparisons of the last 32 that decide the half-cycle state, taken as 17 to 32
   * - 0x0D04
     - ATT_SLIP
     - RW
     - 23:0
     - THRESHOLD
     - 0x4000
     - slip threshold on the magnitude of the residual, in 2^-16 cycle
   * - 0x0D08
     - ATT_STATUS
     - RO
     - 15:0
     - TIC
     - 0
     - number of the TIC of the last walk
   * - 0x0D0C
     - ATT_SLIPS
     - RO
     - 15:0
     - COUNT
     - 0
     - results flagged SLIP since reset, saturating
   * - 0x0E00 + 8p
     - ATT_PAIR[p]
     - RW
     - 5:0
     - SLOT_A
     - 0
     - slot a of pair p (0 to 35)
   * -
     -
     -
     - 13:8
     - SLOT_B
     - 0
     - slot b
   * -
     -
     -
     - 31
     - ENABLE
     - 0
     - pair enabled
   * - 0x0E04 + 8p
     - ATT_OFFSET[p]
     - RW
     - 31:0
     - VALUE
     - 0
     - calibration offset, signed, in 2^-16 cycle

Inertial aiding
~~~~~~~~~~~~~~~

These registers belong to the aiding intake, and the rules of each field are given in the inertial aiding section.
The region starts at 0x0F40 because the attitude pair table runs to 0x0F1F.
A write of any value to AID_TAKEN, AID_DROP_A, AID_DROP_B or AID_DROP_C answers OKAY and clears the register's counters from the cycle after the write, and a counter incremented in that cycle takes the increment over the clear.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Bits
     - Field
     - Reset
     - Description
   * - 0x0F40
     - AID_CTRL
     - RW
     - 15:0
     - MAX_AGE
     - 100
     - largest age of a fresh aid at the target sample, ms
   * - 0x0F44
     - AID_STATUS
     - RO
     - 6:0
     - LEVEL
     - 0
     - messages in the FIFO, 0 to 64
   * -
     -
     -
     - 8
     - READY
     - 1
     - TREADY as driven in the cycle of the read
   * - 0x0F48
     - AID_TAKEN
     - WC
     - 31:0
     -
     - 0
     - messages accepted into a slot record, wrapping
   * - 0x0F4C
     - AID_DROP_A
     - WC
     - 15:0
     - RANGE
     - 0
     - messages dropped for a slot of 48 or more, saturating
   * -
     -
     -
     - 31:16
     - IDLE
     - 0
     - messages dropped for a slot neither armed nor running, saturating
   * - 0x0F50
     - AID_DROP_B
     - WC
     - 15:0
     - SOFT
     - 0
     - messages dropped for a slot whose rate channel the loops do not own, saturating
   * -
     -
     -
     - 31:16
     - GEN
     - 0
     - messages dropped for a generation mismatch, saturating
   * - 0x0F54
     - AID_DROP_C
     - WC
     - 15:0
     - FRAME
     - 0
     - framing errors, saturating

READY is 1 at the first access after reset, because TREADY rises in the cycle after lmk_loop's init-done output and the register slave answers only after that.

Slot windows
~~~~~~~~~~~~

Slot s (0 to 47) has its window at 0x1000 + 0x80s.
Offset 0x4C and addresses from 0x2800 up are not mapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Description
   * - 0x00 + 8w
     - context word w, low half
     - RW or RO
     - bits 31:0 of word w
   * - 0x04 + 8w
     - context word w, high half
     - RW or RO
     - bits 63:32 of word w
   * - 0x40
     - CTRL
     - WO
     - slot command
   * - 0x44
     - STATUS
     - RO
     - lifecycle state
   * - 0x48
     - FLAGS
     - W1C
     - sticky slot flags
   * - 0x50 + 4w
     - loop word w (0 to 7)
     - RO, RW, W1C, WC
     - per-slot lock, C/N0, discriminator and aiding state of the loops (word 6 LOOP_AID)
   * - 0x70 + 4w
     - bit synchronization word w (0 to 3)
     - RO
     - per-slot state of bit synchronization

The context words are numbered 0 PARAM, 1 CARR, 2 RATES, 3 CODE, 4 CTRL, 5 RATE_A, 6 RATE_B and 7 MODE, and their fields are defined in the tracking path specification.
Every word can be read at any time, and a read returns the word as it is in the context memory.
Words 0 to 4 can be written while the slot is idle or faulted, and the scheduler refuses the write otherwise.
Words 5 to 7 are written only by a commit, so a host write to them answers SLVERR without reaching the scheduler.
Each half word is written on its own, so software writes both halves of a word before it arms the slot.

The split fields of the PARAM and CTRL words are placed as follows.

.. list-table::
   :header-rows: 1

   * - Half word
     - Bits
     - Field
   * - PARAM low
     - 0
     - band (0 GPS, 1 GLONASS)
   * -
     - 2:1
     - antenna
   * -
     - 8:3
     - prn
   * -
     - 12:9
     - fdma, signed
   * -
     - 13
     - rate_hw
   * -
     - 14
     - mode_hw
   * -
     - 17:15
     - profile
   * -
     - 31:18
     - start_block bits 13:0
   * - PARAM high
     - 1:0
     - start_block bits 15:14
   * - CTRL low
     - 2:0
     - profile
   * -
     - 3
     - wipe
   * -
     - 8:4
     - partial
   * -
     - 11:9
     - spacing
   * -
     - 16:12
     - int_len
   * -
     - 17
     - invalid
   * -
     - 18
     - first
   * -
     - 19
     - started
   * -
     - 20
     - mode_applied
   * -
     - 21
     - rate_applied
   * -
     - 22
     - behind
   * -
     - 27:23
     - part_cnt
   * -
     - 31:28
     - dump_cnt bits 3:0
   * - CTRL high
     - 0
     - dump_cnt bit 4
   * -
     - 5:1
     - ms_in_bit
   * -
     - 15:6
     - chip
   * -
     - 31:16
     - next_block

CARR, CODE, RATES and RATE_A hold the fraction or carrier rate in the low half and the cycles, epoch or code rate in the high half.
RATE_B holds the carrier step in bits 15:0 and the code step in bits 31:16 of the low half and the target in the high half.
MODE holds the MODE_FIELDS layout in the low half and the target in the high half.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Description
   * - CTRL
     - 0
     - ARM
     - arm the slot with its context words
   * -
     - 1
     - DISABLE
     - return the slot to idle at its next load
   * -
     - 2
     - COMMIT_RATE
     - commit the rate staging registers
   * -
     - 3
     - COMMIT_MODE
     - commit the mode staging registers
   * - STATUS
     - 1:0
     - STATE
     - 0 idle, 1 armed, 2 running, 3 faulted
   * -
     - 5:2
     - GENERATION
     - incremented by every accepted arm
   * -
     - 6
     - RATE_PENDING
     - rate update committed and not yet applied or dropped
   * -
     - 7
     - MODE_PENDING
     - mode update committed and not yet applied or dropped
   * - FLAGS
     - 0
     - START_MISSED
     - start block passed before the slot started
   * -
     - 1
     - RATE_LATE
     - rate update dropped as late
   * -
     - 2
     - MODE_LATE
     - mode update dropped as late
   * -
     - 3
     - REFUSED
     - a commit or an arm was refused
   * -
     - 4
     - FAULT
     - double-bit context error
   * -
     - 5
     - RESYNC_LOST
     - slot faulted after too many missed blocks

A CTRL write must have exactly one of bits 3:0 set and bits 31:4 clear, or it answers SLVERR without reaching the scheduler.
The scheduler answers every command and refuses an arm or a commit under the rules of the tracking path specification (section "Slot lifecycle" and "Request numbers and the copy cycle").
A refused command answers SLVERR.
A disable is never refused.

A 1 written to a FLAGS bit sends the scheduler a one-cycle clear for that slot and flag on the cycle that BVALID is first asserted.

An access to offsets 0x50 to 0x7C reaches the owning unit as ``unit_req_t`` with the slot, the word index w and, for a write, the data.
The unit decides which words exist, which are writable and when it refuses an access, and a refusal answers SLVERR.
The contents of these words are defined with the loops and with bit synchronization.
