Inertial aiding
===============

The navigation computer streams Doppler aiding for the hardware loops through an AXI4-Stream slave.
Each message gives one slot a carrier frequency and its rate at a time tag.
The aiding intake, lmk_aid, checks the framing, keeps up to 64 messages in a FIFO and hands each one, after its slot checks, to lmk_loop, which keeps one aiding record per slot.
A slot whose aiding is enabled adds the aiding, extrapolated to the target epoch of each update, to the carrier rate its loop commits.
The FLL and PLL then track only the residual, and the DLL's carrier aiding takes the total rate.

With aiding disabled on every slot the loops commit exactly what they commit without the port, and a stream on the port changes nothing but the intake's counters, its records and the slots' aiding records.

Port
----

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axis_aid_tvalid_i``
     - in
     - 1
     - beat valid
   * - ``s_axis_aid_tready_o``
     - out
     - 1
     - beat ready
   * - ``s_axis_aid_tdata_i``
     - in
     - 64
     - beat data
   * - ``s_axis_aid_tlast_i``
     - in
     - 1
     - last beat of a message

A beat is taken in every cycle in which TVALID and TREADY are both high.
TKEEP, TSTRB, TID, TDEST and TUSER are not used, and every byte of a beat is a data byte.
The port is in the core clock domain and is reset with the block.

TREADY is driven by a register.
It is high in a cycle exactly when the block is out of reset, lmk_loop has raised its init-done output in an earlier cycle, and the FIFO held fewer than 64 messages at the start of the cycle.
The FIFO counts a message from the edge that takes its second beat until the edge on which it leaves the FIFO head.
While TREADY is low a beat waits on the port, as AXI4-Stream requires, and nothing is dropped for it.

Message
-------

A message is every beat up to and including the next beat with TLAST high.
A valid message has exactly two beats:

.. list-table::
   :header-rows: 1
   :widths: 10 12 14 64

   * - Beat
     - Bits
     - Field
     - Content
   * - 0
     - 5:0
     - SLOT
     - slot number, 0 to 47
   * - 0
     - 7:6
     - 
     - ignored
   * - 0
     - 15:8
     - GEN
     - the slot's aiding generation, as software reads it in LOOP_AID
   * - 0
     - 63:16
     - TAG
     - time tag, bits 47 to 0 of the input sample count (40,000 input samples per ms nominal)
   * - 1
     - 31:0
     - FREQ
     - aiding carrier frequency at the tag, signed, 2^-32 cycle per band sample (the unit of the slot's carrier rate)
   * - 1
     - 63:32
     - RATE
     - aiding frequency rate, signed, 2^-40 cycle per band sample per ms

The band sample is the slot's own, 10 Msps for GPS and 20 Msps for GLONASS, so one LSB of FREQ is 2.33 mHz on a GPS slot and 4.66 mHz on a GLONASS slot, and one LSB of RATE is 2^-8 of that per ms.
FREQ is the Doppler of the slot's carrier, with the sign of the slot's carrier rate (a carrier rate of FREQ alone would track a signal of that Doppler with no loop error).

A message of one beat, or of three beats or more, is dropped as a framing error when its beat with TLAST is taken.
The intake does not look at the data of a dropped message, and the beat after the TLAST starts the next message.

Intake
------

A valid message enters the FIFO on the edge that takes its second beat.
The FIFO holds 64 messages of 126 bits in a two-port RAM behind the RAM wrapper, in order of arrival.

The message at the FIFO head is checked, in this order, against the slot state in the cycle of the check, and the first rule that applies drops it:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Reason
     - Rule
   * - RANGE
     - SLOT is 48 or more
   * - IDLE
     - the slot is neither armed nor running (the scheduler's slot state)
   * - SOFT
     - the slot's rate channel is not owned by the loops (``rate_hw`` as the scheduler took it at arm)
   * - GEN
     - GEN differs from the slot's aiding generation

A message is checked in the cycle after the message before it has left the FIFO, and at the earliest in the third cycle after the edge that takes its second beat.
A dropped message leaves the FIFO in the cycle after its check.
A message that passes is offered to lmk_loop on the drain port and leaves the FIFO on the edge on which lmk_loop accepts it.
Messages leave the FIFO one at a time and in order, so at most one message is in flight between the FIFO and the slot records.
A message for an armed slot is taken, so a slot's aiding can be in place before its first update.

Every dropped message, framing errors included, increments the counter of its reason (saturating at 65535) and pulses error code 9 (``ERR_AID_DROP``) once, so the error latch raises an error record for it.
The counter of a framing error is incremented on the edge that takes the beat with TLAST, and that of a failed check on the edge on which the message leaves.
The pulses are given one per cycle from the cycle after the drop, so a framing error and a failed check on the same edge pulse in two consecutive cycles.
Every message accepted by lmk_loop increments AID_TAKEN.

Aiding generation
-----------------

Each slot has an 8-bit aiding generation, kept by the intake, which software reads in LOOP_AID and writes into every message.
It is 0 after reset and advances by one (mod 256) on the edge that ends a cycle in which the scheduler's status for the slot differs from its status in the cycle before in either of these ways:

* the slot's generation has changed (an accepted arm, or a clone onto the slot), or
* the slot was armed or running and is now idle or faulted (a disable, a stop or a fault).

A slot advances at most once a cycle.
Messages queued for the satellite that a slot tracked before its last arm therefore fail the GEN check, and a record that such a message wrote before the arm is no longer valid (below).

Aiding record
-------------

lmk_loop keeps for each slot one aiding record, written only by the drain port and by a clone event:

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Width
     - Content
   * - RF
     - 32, signed
     - FREQ of the last message taken
   * - RR
     - 32, signed
     - RATE of the last message taken
   * - RT
     - 48
     - TAG of the last message taken
   * - RG
     - 8
     - the aiding generation that the record belongs to
   * - RW
     - 1
     - written since reset

A record is valid for its slot when RW is set and RG equals the slot's present aiding generation.
Arming or cloning onto a slot advances its generation and so clears its record in effect, with no write, and messages taken after the arm make it valid again.
The drain port writes RF, RR, RT, RG (the message's GEN) and RW = 1 in one cycle.
The clear after reset writes zero into every record.

A dump uses the record as it stands in the cycle in which the dump's slot state is read, the first cycle of its processing.
A message accepted in a later cycle, even while the dump is still being processed, applies from the slot's next dump, and a message still in the FIFO or on the port is not seen.
The write-back of a dump never writes the record, so no message is lost to a dump of the same slot in progress.

Besides the record each slot has an enable flag ENABLE, written by software in LOOP_AID and cleared only by reset, and three loop-state fields written with the slot's state:

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Width
     - Content
   * - LA
     - 32, signed
     - aid added to the last commit, 2^-32 cycle per band sample, 0 if none
   * - AF
     - 1
     - the last commit carried aid
   * - ST
     - 1
     - stale flag

ENABLE is kept across arms, disables and initializing dumps.

Extrapolation
-------------

Every accepted dump of kind DUMP without the invalid flag and without ``short_int``, in a slot whose ``setting.rate_hw`` is set, computes the aid for its commit.
This includes the dump that initializes the slot and PRIME dumps.
With b the band bit, and every quantity an integer:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Quantity
     - Rule
   * - t
     - target sample, (``sample_time`` + 40,000 ``setting.int_len``) mod 2^48
   * - age
     - (t - RT) mod 2^48, taken as a signed 48-bit value
   * - q
     - (sat_32(age) x 26844) >>> 20, the age in 2^-10 ms
   * - fresh
     - ENABLE is set, the record is valid, and -(MAX_AGE << 10) <= q <= MAX_AGE << 10
   * - aid
     - sat_32(RF + ((RR x q) >>> 18)) if fresh, else 0

MAX_AGE is AID_CTRL.max_age in ms.
26844 is 2^30 / 40,000 rounded.
Both products are taken on the loop's shared multiplier.

The aid changes the integrator only where aiding starts or ends, so the committed rate does not jump:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Integrator
   * - fresh, AF set
     - unchanged
   * - fresh, AF clear
     - F = sat_50(F - (aid << (16 + b))), aiding starts or returns
   * - not fresh, AF set
     - F = sat_50(F + (LA << (16 + b))), the last aided rate is held in F
   * - not fresh, AF clear
     - unchanged

The change is made before the filter rules of the loop section, on the F that the dump reads (or, on the initializing dump, on F as the first-dump rule sets it), and the filter then runs on the changed F.
The committed carrier rate is then rc = sat_32(sat_32(F >>> (16 + b)) + aid), and the DLL's aiding term a takes this rc.
After the dump LA = aid, AF = fresh, and ST is set when ENABLE is set, fresh is clear, and AF or ST was set before the dump. ST clears otherwise.
When ST rises the loop pulses the tracking interrupt AID_STALE once, in the cycle after the dump's state write-back.

A dump that computes no aid (a short, invalid, status or discarded dump, or a software slot's dump) leaves F, LA, AF and ST as the loop section's rules leave its state.
A status dump clears LA, AF and ST with the rest of the state.
An initializing dump from a new generation, or from stage EMPTY, starts with LA = 0 and AF = 0 before the rules above, also when it computes no aid, and a clone's first dump keeps the cloned LA and AF.

Clone
-----

A clone event copies the source's record, LA and AF to the target, together with its integrators.
The copied record takes RG = the target's aiding generation in the cycle of the target's write, and RW as the source's, and it is written only if the source's record is valid, or else the target's RW is cleared.
The target's ENABLE takes the source's.
The source's record, its validity and ENABLE are taken in the cycle in which the event reads the source's state, as the loop section gives it.
The target's first update then commits the source's aided rate plus the clone's offset, instead of dropping the whole aid.

Timing
------

The drain port yields to dump processing and to clone events.
lmk_loop accepts a message in a cycle in which its state RAM is not read or written for a dump, a clone event or the clear after reset, nor held by a dump that waits in its last cycle for a commit response, and with the queue served one dump every LOOP_DUMP_CYCLES cycles the wait for the port is bounded by AID_DRAIN_WAIT cycles, given in the loop section.
With 48 slots dumping every millisecond the loops are busy for about 4,000 cycles of every 80,000, so one message per slot per millisecond drains with no backpressure on the port after the first millisecond.

Registers
---------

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
     - RO, WC
     - 31:0
     - 
     - 0
     - messages accepted into a slot record, wrapping, any write clears
   * - 0x0F4C
     - AID_DROP_A
     - RO, WC
     - 15:0, 31:16
     - RANGE, IDLE
     - 0
     - dropped messages by reason, saturating, any write clears both
   * - 0x0F50
     - AID_DROP_B
     - RO, WC
     - 15:0, 31:16
     - SOFT, GEN
     - 0
     - dropped messages by reason, saturating, any write clears both
   * - 0x0F54
     - AID_DROP_C
     - RO, WC
     - 15:0
     - FRAME
     - 0
     - framing errors, saturating, any write clears

A counter that is incremented in the cycle of a clearing write takes the increment over the clear, so no drop goes uncounted.
The region starts at 0x0F40 because the attitude pair table runs to 0x0F1F.
READY reads 1 at the first access after reset, since the register slave answers only after the init-done outputs are high.

Slot window word 6 of the loops (offset 0x68) is LOOP_AID:

.. list-table::
   :header-rows: 1
   :widths: 10 12 20 58

   * - Bits
     - Type
     - Field
     - Content
   * - 0
     - RW
     - ENABLE
     - aiding enabled for the slot
   * - 1
     - RO
     - VALID
     - the slot's record is valid
   * - 2
     - RO
     - APPLIED
     - AF, the last commit carried aid
   * - 3
     - RO
     - STALE
     - ST
   * - 15:8
     - RO
     - GEN
     - the slot's aiding generation
   * - 31:16
     - RO
     - 
     - zero

Interrupt bit 19 (AID_STALE, line 2) is set by the loop's pulse when a slot's ST rises.

Reset
-----

While the block is in reset the port takes no beat and TREADY is low.
A message whose first beat was taken before a reset is lost, and the first beat taken after it starts a new message.
After reset the FIFO is empty, every counter and aiding generation is 0, and TREADY rises only after lmk_loop has cleared its slot RAM, records included.
