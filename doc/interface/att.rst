Attitude differences
====================

lmk_att forms carrier-phase single differences between antennas for attitude.
The four antennas share one reference and every slot latches on the same input sample at a TIC, so the difference of the latched carrier phases of one satellite on two antennas is free of the satellite and receiver clocks.
Software lists up to 36 pairs of slots in a pair table.
At each TIC lmk_att keeps the carrier phase and rate that every slot latched, and when the TIC window closes it walks the table and writes one signed difference per enabled pair, four pairs to a DIFF record, behind the TIC record.
Each difference carries flags for saturation, the half-cycle state, a cycle slip and the health of its two slots.

No mixer term enters a difference, because the four front ends hold one mixer phase for equal frequency words.
The mixer phase is a function of the sample counter alone, as the Mixers subsection of the digital front end section gives it.

With no pair enabled lmk_att writes no record, holds no TIC open and changes nothing that the rest of the block does.

Cycles
------

Cycles in this section count from the due strobe of a TIC, cycle c, as in the timebase section.
The TIC is active from c + 1 to c + 1,536, and ``tic_closed_o`` pulses in cycle X = c + 1,537.
Everything lmk_att does for that TIC is taken from what it has seen by the end of cycle X, and the walk starts in cycle X + 1.

Latches
-------

lmk_att takes a latch in exactly the cycles in which the timebase turns it into a measurement record: ``latch_i.valid`` and the timebase's ``latch_ready_o`` are both high, ``tic_o.active`` is high and ``latch_i.tic_number`` equals ``tic_o.number``.
A handshake is one cycle, so no latch is seen twice, and a latch that the timebase drops as late is not taken here either.

For each slot s lmk_att keeps, from its last latch taken:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - P(s)
     - 48
     - carrier phase in units of 2^-16 cycle, ``carr_cycles`` in bits 47 to 16 and bits 31 to 16 of ``carr_frac`` in bits 15 to 0
   * - r(s)
     - 33
     - carrier rate in 2^-32 cycle per four input samples, signed: ``carr_rate`` sign-extended for a GPS latch and ``carr_rate`` times 2 for a GLONASS latch (band samples are four and two input samples long)
   * - g(s)
     - 4
     - generation of the latch, 0 after reset
   * - L(s)
     - 1
     - latched for the current TIC

L is cleared for every slot in the first cycle in which ``tic_o.active`` is high after a cycle in which it was low, and set by each latch taken.
The other fields keep their values until the slot's next latch.

Restart flags
-------------

Each slot has a restart flag Q(s).
It is set by any of these:

* a dump-bus transfer of slot s of kind STATUS,
* a dump-bus transfer of slot s of kind DUMP with the ``first`` flag set,
* a latch taken for slot s whose generation differs from g(s) before the latch.

In cycle X the flags are copied for the walk and cleared.
Dump-bus transfers and latches in cycles up to c + 1,536 count for this TIC, and those from cycle c + 1,537 on count for the next one.

Lock flags
----------

The loops give the phase-lock flag of every slot as its last dump left it (``slot_lock_i``, bit s for slot s).
lmk_att copies ``slot_lock_i`` in cycle X for the walk.

Pair table
----------

Entry p (0 to 35) holds slot a, slot b, an enable bit and a calibration offset O, a signed 32-bit number of cycles with 16 fraction bits (units of 2^-16 cycle).

Besides its entry each pair keeps two kinds of state:

* a half-cycle state, built from the dump bus (below): for each of its two sides the epoch, sign and a valid bit of the last dump recorded, a 32-bit history H of comparison results, the number n of comparisons in H (0 to 32) and the number d of disagreements in H,
* a slip history, built by the walks: the raw difference Dh and rate difference qh of its last walk, and a valid bit V.

A write to the first word of an entry (slots and enable) clears both: the sides become invalid, H, n and d become 0 and V becomes 0.
A write to the offset word changes only O.

Half cycles
-----------

A Costas loop holds its carrier with a half-cycle ambiguity of its own, which shows as opposite prompt signs on the two antennas.
For every dump-bus transfer (``dump_i.valid`` and ``dump_ready_i`` both high) lmk_att updates every table entry whose slot a or slot b is the dump's slot s, enabled or not.
The sign of a dump is bit 31 of ``total.p_i`` (1 for negative), and its epoch is bits 15 to 0 of the dump's epoch count.

* A STATUS dump clears the pair's half-cycle state (sides invalid, H, n and d zero).
* A DUMP with ``first`` set clears it in the same way and is then used as below.
* A DUMP with ``invalid`` set and ``first`` clear is ignored.
* Any other DUMP is used: for the side of s (side a if s is slot a, side b if s is slot b), the other side is looked at as it stood before this dump. If that side is valid and holds the same epoch, the two signs are compared. The side of s then records the dump's epoch and sign and becomes valid.

A comparison with result x (1 when the signs differ) updates the pair in one step:

* H becomes (H shifted left by one, x in bit 0), keeping 32 bits,
* d becomes d + x - (bit 31 of H before the shift),
* n becomes the smaller of n + 1 and 32.

H therefore holds the last n comparisons and d the disagreements among them.
If slot a and slot b are the same slot, both sides record the dump and no comparison is made.

A dump-bus transfer in cycle y acts on the pair state at the end of cycle y + 1, using the table entry as it stands in cycle y + 1.
In cycle X the values of d and n at the end of the cycle are copied for the walk, so they include the transfers up to cycle c + 1,536.
A write to the first word of an entry that lmk_att takes in cycle w clears the pair at the end of cycle w, so transfers up to cycle w - 1 are lost for that pair and transfers from cycle w on use the new entry.

The walk decides the pair's half-cycle state from the copied d and n and the programmed share K (ATT_CTRL.SHARE), taken as 17 when it is below 17 and as 32 when it is above 32:

.. list-table::
   :header-rows: 1

   * - Condition
     - State
   * - d >= K
     - half: half a cycle is added to the difference, flag HALF
   * - n - d >= K
     - whole: nothing is added
   * - neither
     - flag UNDECIDED, nothing is added

Because K is above 16 at most one of the first two conditions holds, and a pair stays undecided until at least K comparisons have been made since its last clear.

The walk
--------

A walk runs for a TIC if at least one entry is enabled at the end of cycle X.
It visits entries 0 to 35 in order and forms one result for each enabled entry.
An entry that is not enabled gets V = 0 and no result.

The walk also uses these values, common to all pairs:

* T, the TIC's sample (``tic_o.sample``), and its number,
* Tp, the T of the previous walk (0 after reset),
* the spacing S = (T - Tp) / 4 in units of four input samples, and the gap flag G, set when T - Tp (modulo 2^64) is 2^28 or more.

Each walk sets Tp to its own T after forming S and G. A TIC without a walk leaves Tp unchanged.

For an enabled entry p with slots a and b, all arithmetic below is exact in two's complement at the stated width:

.. list-table::
   :header-rows: 1

   * - Value
     - Width
     - Rule
   * - M (MISSING)
     - 1
     - L(a) or L(b) is 0
   * - U (UNLOCKED)
     - 1
     - the copied lock flag of a or b is 0
   * - R (RESTART)
     - 1
     - the copied restart flag of a or b is 1
   * - Draw
     - 48
     - P(a) - P(b), modulo 2^48
   * - q
     - 34
     - r(a) - r(b), signed
   * - Dfull
     - 48
     - Draw - O (sign-extended) + 2^15 if the half-cycle state is half, modulo 2^48, read as signed
   * - difference
     - 32
     - Dfull limited to -2^31 and 2^31 - 1, flag SAT when it is limited
   * - checked
     - 1
     - V, G clear and M, U and R all clear
   * - A
     - 48
     - Draw - Dh, modulo 2^48, read as signed
   * - E
     - 61
     - (qh + q) times S, signed (S taken from bits 27 to 2 of T - Tp)
   * - residual
     - 49
     - A - floor(E / 2^17), signed
   * - SLIP
     - 1
     - checked, and the magnitude of residual is above ATT_SLIP.THRESHOLD

The difference is a - b - offset with 16 integer and 16 fraction bits, in cycles.
The residual is the change of the raw difference since the pair's previous walk less the trapezoid of the two latched rate differences times the actual spacing, in units of 2^-16 cycle.
The raw difference leaves out the offset and the half cycle, so a change of either moves no residual.
When M is set the difference and the residual are written as 0 and SAT is clear.
HALF and UNDECIDED are reported from the copied half-cycle counts whatever the other flags, so a MISSING result still carries its half-cycle state.
When checked is clear the residual is written as 0 and SLIP is clear.

After its result the entry's slip history becomes Dh = Draw, qh = q and V = not (M or U or R), so a pair flagged MISSING, UNLOCKED or RESTART starts its history afresh at the next TIC.
A slip does not clear V: the next TIC compares against the difference after the slip.
The half-cycle state is not changed by the walk.

Results and records
-------------------

Results go out as DIFF records through the timebase's record source, four enabled entries to a record in ascending entry order.
The last record of a walk holds the remaining one to four results.
A walk with k enabled entries writes ceil(k / 4) records.

.. list-table::
   :header-rows: 1

   * - Header field
     - Content
   * - type
     - DIFF (8)
   * - slot
     - 0xFF
   * - flags
     - bits 2 to 0: the number of results in the record (1 to 4), bit 3: last DIFF record of the TIC
   * - sample_time
     - bits 47 to 0 of T
   * - aux
     - the TIC number

Result j of the record (0 to 3) takes payload words 3j to 3j + 2. Words of absent results are zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 3j
     - 31:0
     - difference, signed, 2^-16 cycle
   * - 3j + 1
     - 5:0
     - entry p
   * -
     - 15:8
     - pair flags (below)
   * -
     - 21:16
     - copied d
   * -
     - 29:24
     - copied n
   * - 3j + 2
     - 31:0
     - residual limited to -2^31 and 2^31 - 1, signed, 2^-16 cycle

.. list-table::
   :header-rows: 1

   * - Flag bit
     - Name
     - Set when
   * - 0
     - SAT
     - the difference was limited
   * - 1
     - HALF
     - half a cycle was added
   * - 2
     - UNDECIDED
     - the half-cycle state is undecided
   * - 3
     - SLIP
     - the residual is above the threshold
   * - 4
     - MISSING
     - slot a or slot b did not latch this TIC
   * - 5
     - UNLOCKED
     - slot a or slot b was not phase locked at its last dump
   * - 6
     - RESTART
     - slot a or slot b restarted since the previous TIC
   * - 7
     - FRESH
     - no slip test was made (checked is clear)

Record order
~~~~~~~~~~~~

The DIFF records of a TIC follow its TIC record and come before any measurement record of the next TIC.
Event records can come between them, because the timebase offers a DIFF record only when one is ready and an event record may be waiting.
The timebase offers its records in this order of priority: measurement, TIC, DIFF, event.

A TIC with a walk stays open, in the sense of the timebase section, until its last DIFF record has been handed to the record unit.
A TIC that falls due before then is skipped and counted like any other TIC that falls due while one is open.
At the nominal strobe rate and with the record unit not stalled by a full FIFO, a walk of 36 enabled entries has handed over its last record within 400 cycles of X.

DIFF records enter the record FIFO like any other record.
When the FIFO is full a DIFF record is dropped, counted in REC_DROPS[8] and leaves a gap in the sequence, and the walk goes on.

Register accesses
-----------------

The pair table and the attitude registers are kept in lmk_att and reached through the register block like the unit registers of a slot window (``unit_req_t`` and ``unit_rsp_t``).
The word index of an access is its byte offset from 0x0D00 divided by four, carried in the request's slot and word fields as one number ({slot, word}), so the pair table's entry p has its first word at index 0x40 + 2p and its offset word at 0x41 + 2p.
lmk_att takes an access in a cycle in which the request is valid and its ready is high, and answers in the next cycle.
The answer to a write carries zero data.
A write takes effect at the end of the cycle in which lmk_att takes it, two cycles before BVALID.

While a walk runs lmk_att takes no access, from cycle X + 1 until the cycle in which the timebase takes the last DIFF record, and an access waits for it.
The walk therefore uses the table and the registers as they stand at the end of cycle X: every write whose BVALID comes in cycle X + 2 or earlier, and no later one.
A pair-table write that software issues during the walk takes effect when the walk has ended and first acts at the next TIC.
Reads wait in the same way, so an access never sees a walk in progress.
Outside walks an access is taken in the cycle its request is raised.

The registers (ATT_CTRL, ATT_SLIP, ATT_STATUS, ATT_SLIPS and the pair table ATT_PAIR and ATT_OFFSET) are given in the registers section.
A write with any byte strobe low, a write to an RO register and an access to an unmapped address from 0x0D10 to 0x0D3F answer SLVERR and change nothing.
A slot field may hold any value from 0 to 63. A slot above 47 never latches, is never locked and never restarts, so an enabled entry that names one gives a result flagged MISSING and UNLOCKED.
ATT_STATUS.TIC takes the TIC number when the walk starts, and ATT_SLIPS counts as each result is formed.

Reset
-----

Reset clears the pair table (every entry disabled, slots and offsets 0), sets ATT_CTRL and ATT_SLIP to their reset values, and clears every pair's half-cycle state and slip history, the per-slot phases, rates, generations and flags, Tp, the walk and its record and ATT_SLIPS.
A walk cut by reset writes no further record, and the timebase and the record unit are reset with it.
The request ready of lmk_att is low during reset and in the first cycle after it, so the first access after reset is taken from the second cycle on and sees the reset values.

Loop profile
------------

A difference holds the carrier tracking errors of its two slots, because each slot runs its own loop, so it is only as good as the profile they track with and the time they have tracked.
The other satellites on an antenna move the phase of a 1 ms prompt from dump to dump through their code cross-correlation, by a different amount on each antenna.
This matters in two places:

* At 1 ms the FLL of the pull-in profile reads these moves as frequency errors and leaves the carrier up to about 1.5 Hz off when it hands over to the PLL, which then works the error off over about 100 ms (the roll test run on the pull-in profile).
* The first dump of a new or cloned slot steps its carrier by the whole of its prompt angle, and the error of that one prompt stays in the carrier until the PLL has worked it off. In the roll test (``make test-one TEST=track_att_roll``) the two slots of a pair start up to 0.04 cycle apart this way.

Slots used for attitude therefore track with a third-order PLL at 25 Hz and 1 ms without the FLL, from the formulas of the loop section, once they are pulled in or started on a known carrier:

.. list-table::
   :header-rows: 1

   * - Register
     - Value
   * - LOOP_CTRL
     - 0x03, order 3, no ambiguity count, no FLL
   * - PLL_K1, PLL_K2, PLL_K3
     - 1125434, 2755967, 21893
   * - FLL_K1, FLL_K2
     - 0, 0
   * - DLL_K1
     - 879609, 4 Hz at spacing 4

The largest root of its carrier loop is 0.9763.
It holds no steady phase error under a constant phase acceleration such as that of the roll, and it works off the error of the first dump faster than a 15 Hz loop.
A clone copies the carrier frequency of its source, so a clone of a slot on this profile starts in track.
Software uses the differences of a slot from 15 ms after its start or clone, the time the roll test allows.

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
   * - tic_i
     - in
     - tic_t
     - active TIC broadcast of the timebase
   * - tic_closed_i
     - in
     - 1
     - the timebase's TIC close pulse, cycle X
   * - latch_i, latch_ready_i
     - in
     - latch_t, 1
     - latch handshake between the engines and the timebase, observed
   * - dump_i, dump_ready_i
     - in
     - dump_t, 1
     - dump bus, observed
   * - slot_lock_i
     - in
     - NUM_SLOT
     - phase-lock flag of every slot from the loops
   * - req_i, req_ready_o, rsp_o
     - in, out, out
     - unit_req_t, 1, unit_rsp_t
     - register accesses from the register block
   * - rec_o, rec_valid_o, rec_ready_i
     - out, out, in
     - rec_t, 1, 1
     - DIFF records to the timebase
   * - busy_o
     - out
     - 1
     - a walk is running, from X + 1 to the cycle the last DIFF record is taken

The timebase gains the matching ports ``diff_rec_i``, ``diff_valid_i``, ``diff_ready_o`` and ``att_busy_i``.
``diff_ready_o`` is high while the timebase's output register is empty, no TIC is active and no TIC record waits, and a DIFF record is taken in a cycle in which ``diff_valid_i`` and ``diff_ready_o`` are both high.
A TIC is open while ``att_busy_i`` is high.
