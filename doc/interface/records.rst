Records and host ring
=====================

lmk_rec turns dumps, timebase records, symbol records of bit synchronization, search records and error pulses into 64-byte records, numbers them, buffers them in an SRAM FIFO and writes them into a ring in host memory with AXI4 bursts.
A record is never allowed to stall correlation. When the FIFO is full the record is dropped and counted, and its sequence number is left as a gap.

Record layout
-------------

A record is eight 64-bit beats, stored little-endian at a 64-byte aligned address.
Beat k occupies bytes 8k to 8k + 7.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0
     - type
     - record type (``rec_type_e``)
   * - 1
     - slot
     - slot 0 to 47, or 0xFF for a record of no slot
   * - 2 to 3
     - flags
     - per type
   * - 4 to 7
     - sequence
     - 32-bit sequence number
   * - 8 to 13
     - sample_time
     - 48 bits, an input sample (see each type and Sample time)
   * - 14 to 15
     - aux
     - per type
   * - 16 to 63
     - payload
     - twelve 32-bit words, word w at bytes 16 + 4w

Beat 0 is {sequence, flags, slot, type} and beat 1 is {aux, sample_time}, high bits on the left.
Beats 2 to 7 hold payload bits 0 to 383, low bits first, so payload word w is bits 32w + 31 to 32w.
Fields narrower than their word are right-aligned and zero-extended unless stated otherwise. Unused words, fields and flag bits are zero.
Signed quantities are two's complement.

Sequence numbers
~~~~~~~~~~~~~~~~

Every record takes the next 32-bit sequence number when it is created, whether it is later stored, dropped or lost to a write error.
A record is created when the intake takes it from its source (the dump bus, the timebase, bit synchronization or the search), or when the intake raises it from the error latch.
Numbers start at 0 after reset and wrap modulo 2^32. ``status_o.next_seq`` shows the next number.
Records reach the ring in sequence order, so a gap in the ring is exactly the set of records dropped in between.
Each burst carries the oldest stored record that no earlier burst has carried.
A stored record is therefore carried by one burst only and never passed over by a later one, and no burst carries a record that was dropped at the intake.

Sample time
~~~~~~~~~~~

Every record carries an input sample in sample_time, bits 47 to 0 of the 64-bit count of the timebase.
DUMP, STATUS, SYMBOLS and ACQ records carry the sample of what they report (an epoch sample, a block, the start of a symbol, the start of a capture), TIC, MEAS and DIFF records carry T, and EVENT records the sample of the tag.
An ERROR record, which reports pulses from many places, carries the input sample counter (``sample_count_i``) of the cycle in which the intake raises it.
It is therefore no earlier than the last of the pulses it counts and no earlier than the sample_time of any EVENT record numbered before it.

Types
~~~~~

.. list-table::
   :header-rows: 1

   * - Type
     - Code
     - Source
   * - DUMP
     - 0
     - dump bus, kind DUMP
   * - MEAS
     - 1
     - timebase, one per latch
   * - TIC
     - 2
     - timebase, one per TIC
   * - SYMBOLS
     - 3
     - bit synchronization
   * - ACQ
     - 4
     - search
   * - EVENT
     - 5
     - timebase, one per event tag
   * - ERROR
     - 6
     - error latch
   * - STATUS
     - 7
     - dump bus, kind STATUS
   * - DIFF
     - 8
     - timebase, for lmk_att, four pairs per record

Slot flags
~~~~~~~~~~

The records of a slot share these flag positions (the DUMP_F_* constants).

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Used by
   * - 0
     - first, first dump after start
     - DUMP
   * - 1
     - invalid, samples were skipped in the integration
     - DUMP
   * - 2
     - short, closed early by a mode update
     - DUMP
   * - 3
     - partial_valid
     - DUMP
   * - 4
     - rate_applied
     - DUMP
   * - 5
     - mode_applied
     - DUMP
   * - 9 to 6
     - generation
     - DUMP, MEAS, STATUS, SYMBOLS
   * - 12 to 10
     - profile
     - DUMP
   * - 13
     - band (0 GPS, 1 GLONASS)
     - DUMP, MEAS, STATUS, SYMBOLS

DUMP
~~~~

slot is the dump's slot, flags as above, sample_time is bits 47 to 0 of the input sample of the epoch sample, and aux is bits 15 to 0 of the epoch count.

.. list-table::
   :header-rows: 1

   * - Words
     - Content
   * - 0 to 5
     - totals E_I, E_Q, P_I, P_Q, L_I, L_Q (signed)
   * - 6 to 11
     - partials in the same order (zero when partial_valid is clear)

STATUS
~~~~~~

A slot status (``status_code_e``) from the scheduler, such as a disable, a missed start, a fault or a lost resynchronization.
slot is its slot, flags hold generation and band, sample_time is bits 47 to 0 of the dump's sample time (the input sample of the block at which the status was raised), and aux is the status code: 1 DISABLED, 2 START_MISSED, 3 FAULT, 4 RESYNC_LOST.
Word 0 is the dump's epoch count. Words 1 to 11 are zero.

MEAS
~~~~

One measurement record per latch taken for the active TIC.
slot is the latched slot, flags hold generation and band, sample_time is bits 47 to 0 of T, and aux is the TIC number.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - epoch count
   * - 1
     - chip in bits 9 to 0, ms-in-bit in bits 20 to 16
   * - 2
     - code fraction (2^-32 chip)
   * - 3
     - carrier cycles
   * - 4
     - carrier fraction (2^-32 cycle)
   * - 5
     - carrier rate (2^-32 cycle per band sample, signed)
   * - 6
     - code rate (2^-32 chip per band sample)
   * - 7 to 11
     - zero

TIC
~~~

One record per TIC, written after its window closes and after all its measurement records.
The DIFF records of the TIC, if any, follow it.
slot is 0xFF, sample_time is bits 47 to 0 of T, and aux is the TIC number.
Flag bit 0 is set for a periodic TIC and bit 1 for a requested one (both when the two fell due together).

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0 to 1
     - T, 64 bits, low word first
   * - 2 to 3
     - latched mask, slots 0 to 31 in word 2 and 32 to 47 in bits 15 to 0 of word 3
   * - 4 to 5
     - expected mask, the same way
   * - 6
     - skipped TICs in bits 15 to 0 and late latches in bits 31 to 16, both counted from reset and saturating
   * - 7 to 11
     - zero

EVENT
~~~~~

One record per event tag.
slot is 0xFF, flag bit 0 is 1 for a rising and 0 for a falling edge, aux is the input index, and sample_time is bits 48 to 1 of the tag (the input sample of the last strobe at the tag).

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0 to 1
     - the 64-bit cycle-time tag, low word first
   * - 2
     - missed events of this input in bits 15 to 0, counted from reset and saturating, as read when the record was formed
   * - 3 to 11
     - zero

ERROR
~~~~~

Raised from the error latch.
slot is 0xFF, flags are zero, aux is the error code (``err_code_e``) and word 0 holds the number of error pulses of that code that the record stands for, at least 1.
sample_time is the intake's sample counter (see Sample time).

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Pulsed by
   * - 1
     - ERR_RING_OVERRUN
     - scheduler, GLONASS ring overrun
   * - 2
     - ERR_STROBE
     - front ends, a rise of the OR of the antennas' strobe mismatch flags
   * - 3
     - ERR_CTX_DOUBLE
     - scheduler, double-bit context error
   * - 4
     - ERR_TIC_SKIPPED
     - timebase, TIC skipped
   * - 5
     - ERR_EVENT_MISSED
     - timebase, one pulse per missed event
   * - 6
     - ERR_LATE_UPDATE
     - scheduler, shadow update dropped as late
   * - 7
     - ERR_LOOP_OVERFLOW
     - loops, dump dropped by the loop queue
   * - 8
     - ERR_COMMIT_REFUSED
     - scheduler, hardware commit refused
   * - 9
     - ERR_AID_DROP
     - aiding intake, one pulse per dropped message

DIFF
~~~~

Carrier-phase differences of the attitude pairs, written through the timebase after the TIC record of their TIC.
slot is 0xFF, sample_time is bits 47 to 0 of T and aux is the TIC number.
The flags, the three payload words of each of up to four results and the record order are given in the attitude differences section.

SYMBOLS
~~~~~~~

Produced by bit synchronization.
slot, generation and band as for a dump, sample_time is bits 47 to 0 of the input sample at which the first symbol starts, and aux is the symbol count n (1 to 32).

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - epoch count at the start of the first symbol
   * - 1
     - symbol length in ms in bits 7 to 0, meander removed in bit 8, time mark found in bit 9, time-mark polarity in bit 10, index of the symbol ending the time mark in bits 20 to 16
   * - 2 to 9
     - symbols 0 to n - 1 as signed 8-bit soft values, symbol i in bits 8i + 7 to 8i of the 256-bit field, the oldest first
   * - 10 to 11
     - zero

ACQ
~~~

Produced by the search.
slot is 0xFF, flag bit 13 is the band, sample_time is bits 47 to 0 of the snapshot's start sample, and aux is the PRN (GPS) or the FDMA channel as a signed value (GLONASS).

.. list-table::
   :header-rows: 1

   * - Words
     - Content
   * - 0 to 7
     - four cells, strongest first, each two words: power (unsigned) and then the lag in half chips in bits 15 to 0 with the Doppler bin index (signed) in bits 31 to 16
   * - 8
     - noise-floor sum
   * - 9
     - noise-floor cell count
   * - 10 to 11
     - zero

Intake and FIFO
---------------

The intake takes records from five sources: the dump bus, the timebase, bit synchronization, the search and the error latch.
Each of the first four is a valid and ready handshake in which valid is held until ready.
The intake registers its grant.
In each cycle it decides which source it takes in the next cycle, among those that offer a record and are not taken in the current cycle, so a ready is only ever asserted to a source whose valid is high, and at the earliest in the cycle after that valid rises.
The dump bus is served first whenever the record taken before was from another source, so dumps get at least every other record.
The other four are served in rotation in the order above, skipping any with nothing to offer, and a record from the dump bus does not move the rotation.
A stored record takes two cycles of the FIFO write port (256 bits a cycle), so the intake stores at most one record every two cycles, 32 in a 64-cycle phase. A record that is dropped takes one cycle.
In the worst case a phase brings 12 dumps and 12 measurement records, which take 48 cycles and leave 16 cycles for event, TIC, symbol, search and error records.
The dump bus therefore sees its ready at most five cycles after its valid rises, so the twelve dumps of a phase are taken within 48 cycles and no engine holds a dump into its next block.
Any other source waits for at most three others and the dumps between them, so its ready follows its valid by at most thirteen cycles.

The error latch keeps a pending count for each of the nine error codes.
A pulse on ``error_i[k]`` adds one to the count of code k + 1, in the same cycle as the count of that code is taken, if it is.
When the rotation reaches the error latch it raises one record for the next pending code after the last one served, carrying the whole count, and clears it.
No pulse is lost. Several pulses of one code that arrive before their record is raised share one record.

The FIFO holds 128 records in a 256 by 256-bit two-port SRAM.
A record occupies the FIFO from its intake to the acceptance of its last write beat.
A record that arrives when the FIFO holds 128 records is dropped.

Dropped records
~~~~~~~~~~~~~~~

A record is dropped when the FIFO is full at its intake, when its burst receives an error response, or when it is still unpublished at a restart (see below).
Each drop increments the saturating 16-bit counter ``status_o.drops`` of its type and asserts ``drop_o`` for one cycle.
When two records drop in the same cycle both counts are taken at once, and the second ``drop_o`` pulse follows in a later cycle, so the number of pulses always equals the number of drops.

Writer
------

Software owns the ring: a base address (``base``, 64-byte aligned, the low six bits are ignored), a size in records (``size``, at least 2) and the read index (``rd_index``).
The writer owns the write index W (``status_o.wr_index``).
Records from rd_index up to W - 1, modulo size, are published and can be read.
The ring is full when (W + 1) mod size equals rd_index, so it holds at most size - 1 records.

The writer keeps an issue index I, which runs ahead of W by the bursts in flight.
It starts a burst for the oldest FIFO record not yet issued when all of these hold:

* ``enable`` is set, the writer is not stopped and no restart is in progress,
* fewer than four bursts are in flight,
* (I + 1) mod size is not rd_index,
* AWVALID is low, so no address waits for AWREADY.

A burst is issued in the cycle in which these conditions hold, and its AWVALID rises in the next cycle.
The burst writes ring entry I at address base + 64 I, and I then advances modulo size.
Its write data follows in order through a register, from the cycle after AWVALID rises at the earliest, and may start before AWREADY.
The write index advances by one, modulo size, at the end of each cycle that takes an OKAY response for a burst issued since the last restart.
Responses come in order because every burst uses ID 0.
A burst is in flight from the cycle its AWVALID rises until its response is taken.

.. list-table::
   :header-rows: 1

   * - AXI signal
     - Value
   * - AWID
     - 0
   * - AWLEN
     - 7 (eight beats)
   * - AWSIZE
     - 3 (8 bytes)
   * - AWBURST
     - INCR
   * - AWCACHE
     - 0011 (normal, non-cacheable, bufferable)
   * - AWPROT
     - 000
   * - WSTRB
     - all ones
   * - BREADY
     - high from the first cycle after reset, driven by the top from the last stage of its reset synchronizer

A burst never crosses a 4 KB boundary because it is 64 bytes long and aligned.
Valid signals come from registers and held state, never combinationally from a ready.
Clearing ``enable`` stops new bursts. Bursts in flight finish and publish normally.
``base`` and ``size`` must only be changed while ``enable`` is clear and ``status_o.idle`` is set, followed by a restart.

Error responses
~~~~~~~~~~~~~~~

A SLVERR or DECERR response sets ``status_o.stopped`` and asserts ``axi_error_o`` for one cycle.
No burst is issued from the cycle that takes the error response on, but the writer finishes the data of bursts already issued.
The record of the failed burst is dropped, and so is the record of every response taken while stopped or while a restart is in progress, whatever that response is. W does not move for them.
Records in the FIFO that were not issued stay there and are written after the restart.

Restart
~~~~~~~

A ``restart`` pulse starts a restart, and a pulse during a restart has no further effect.
No burst is issued from the cycle of the pulse on, and from that cycle responses no longer move W.
The restart completes in the first cycle in which no burst is in flight, so every issued burst has finished its data and taken its response. Each of those records is dropped.
On completion W and I become 0 and ``stopped`` is cleared.
Software should set ``rd_index`` to 0 before the pulse, so the ring is empty afterwards.
The records in the FIFO, and the coalescing state, are not changed by a restart.

Record interrupt
----------------

A record is published in the cycle that takes its OKAY response.
Let u be the number of records published since the last record interrupt, including those of the current cycle.
In a cycle where either of these holds, ``rec_irq_o`` is asserted in the next cycle and u returns to 0:

* u is at least ``coal_count`` (a count of 0 is taken as 1),
* ``coal_timeout`` is not 0, the oldest record counted in u was published at least ``coal_timeout`` cycles before the current cycle, and u is at least 1.

``status_o.irq`` is set while u is not 0.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk_i, rst_ni
     - in
     - 1
     - clock and asynchronous active-low reset
   * - dump_i, dump_ready_o
     - in, out
     - dump_t, 1
     - dump bus, valid in ``dump_i.valid``
   * - tbase_rec_i, tbase_valid_i, tbase_ready_o
     - in, in, out
     - rec_t, 1, 1
     - timebase records
   * - sync_rec_i, sync_valid_i, sync_ready_o
     - in, in, out
     - rec_t, 1, 1
     - symbol records of bit synchronization
   * - acq_rec_i, acq_valid_i, acq_ready_o
     - in, in, out
     - rec_t, 1, 1
     - search records
   * - sample_count_i
     - in
     - 64
     - input sample counter of the timebase, for the sample_time of error records
   * - error_i
     - in
     - 9
     - one-cycle pulses, bit k for error code k + 1
   * - cfg_i, status_o
     - in, out
     - rec_cfg_t, rec_status_t
     - ring configuration and status
   * - m_axi_aw*, m_axi_w*, m_axi_bvalid_i, m_axi_bid_i, m_axi_bresp_i
     - 
     - 
     - AXI4 write master, 32-bit address, 64-bit data, without BREADY
   * - rec_irq_o
     - out
     - 1
     - one-cycle pulse, coalesced record interrupt
   * - axi_error_o
     - out
     - 1
     - one-cycle pulse on an error response
   * - drop_o
     - out
     - 1
     - one-cycle pulse per dropped record

Reset
-----

Reset clears the FIFO, the error latch, the sequence number, both ring indexes, the drop counters, the stopped flag and the coalescing state.
No AXI valid or ready is asserted during reset, and the source ready signals are low during reset and in the first cycle after it.
