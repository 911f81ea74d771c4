Bit synchronization
===================

lmk_bsync watches the dump bus beside the record unit and keeps a small state for each of the 48 slots.
It finds the data bit edge of a slot from the signs of its 1 ms prompts, and for GLONASS also the 10 ms meander edge and the time mark.
Once the bit edge is known it can switch the slot to its tracking mode through the slot's mode channel, and it sends the slot's symbols to the host in SYMBOLS records.

We take every transfer on the dump bus (``dump_i.valid`` and ``dump_take_i`` high together) into a 16-entry queue and never hold the bus.
The queue is served at one dump per cycle, so the burst of twelve dumps in a phase never fills it.
A dump passes a pipeline of five stages that reads the slot's state, updates it and writes it back.
The dump at the head of the queue waits while an earlier dump of its slot is still in the pipeline, so dumps of one slot are handled one after the other and in the order they were transferred.
Dumps of one slot are at least a millisecond apart, so the wait never occurs in operation.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - clk_i, rst_ni
     - in
     - logic
     - clock, asynchronous active-low reset
   * - dump_i, dump_take_i
     - in
     - dump_t, logic
     - dump bus and its transfer strobe
   * - cfg_i
     - in
     - bsync_cfg_t
     - BSYNC_* registers
   * - commit_o, commit_ready_i
     - out, in
     - mode_commit_t, logic
     - mode-channel commit, valid held with a stable payload until ready
   * - commit_rsp_i
     - in
     - commit_rsp_t
     - one pulse per accepted commit, ``refused`` set when the scheduler refused it
   * - rec_o, rec_valid_o, rec_ready_i
     - out, out, in
     - rec_t, logic, logic
     - SYMBOLS records, valid held with a stable record until ready
   * - reg_req_i, reg_req_ready_o, reg_rsp_o
     - in, out, out
     - unit_req_t, logic, unit_rsp_t
     - slot window words 0x70 to 0x7C, one response pulse per accepted request
   * - init_done_o
     - out
     - logic
     - the per-slot state is cleared, asserted 48 cycles after reset and held
   * - sync_o
     - out
     - logic
     - one-cycle pulse for interrupt bit SYNC

Every output is driven straight from a register.

Dumps used
----------

A dump of kind DUMP or STATUS is taken into the queue. Other kinds are ignored.
From a dump we use the slot, generation, band, epoch count, sample time, ``int_len``, the flags first, invalid and partial_valid, ``total.p_i``, ``partial.p_i`` and, from ``setting``, ``ms_in_bit``, ``spacing``, ``wipe`` and ``mode_hw``.

* A DUMP with the first flag set restarts the slot's state (below) with the dump's generation and band, and is then used.
* A DUMP without the first flag is used only if the slot's state is valid and holds the same generation. Any other dump is discarded, so dumps of an older generation never act on the slot.
* A STATUS dump of the slot's current generation sends the open batch of symbols (if it holds any) and then invalidates the slot's state. Any other STATUS dump is discarded.

A restart clears every field of the slot's state, including the open batch, which is not sent, and sets the commit state to NONE.
After reset every slot's state is invalid and the commit states are NONE.

We write e for the dump's epoch count, L for its ``int_len``, m for ``setting.ms_in_bit``, and P for ``total.p_i``.
The dump's integration covers epochs e - L to e.
The dump is contiguous when the slot's previous used dump ended at epoch e - L (32-bit equality), and the state holds the epoch count, sample time and ``setting.wipe`` of that previous dump.
Every used DUMP updates these three fields, whatever else it does.

Bit-edge search
---------------

The search works on the histogram, 20 counters h[0] to h[19], one per ms-in-bit position, 16 bits each and saturating at 65,535.
A used DUMP is a 1 ms piece when L is 1 and its invalid flag is clear.
Its position p = (m - 1) mod 20 is the ms-in-bit of the epoch it integrates.
When a contiguous 1 ms piece follows a 1 ms piece and their signs differ, we count an edge at the position p of the later piece.
A sign change is counted only until the bit edge is declared.

The sign of a piece is bit 31 of P, inverted when the engine negated the piece for the meander wipe, so that the search sees the signal as it was sent.
The engine negated the piece when the slot is GLONASS, the wipe of the piece's integration was set and p is 10 or more.
The wipe of the integration is ``setting.wipe`` of the previous used dump, or the dump's own ``setting.wipe`` when its first flag is set.
We undo the wipe because a slot can start with it set, as the clone of a synchronized GLONASS slot does. The engine has then removed the meander, and a search on the signs as dumped would take a bit edge for the meander edge and place the bit edge at mid-bit.

GPS
  h[p] is incremented. The unit keeps the best position b, its count B and the second count S, and updates them after each increment of h[p] to the value v:

  * if p = b, B = v,
  * else if v > B, S = B, b = p and B = v,
  * else if v > S, S = v.

  All three start at 0. Bit sync is declared on the increment after which B is at least ``gps_threshold`` and B - S is at least ``gps_margin``. The bit edge is at position b.

GLONASS, meander edge
  The sign of a GLONASS signal changes at mid-bit in every data bit, because of the meander, and sometimes at the bit edge, so both fall on one position modulo 10.
  h[p] is incremented as for GPS, and the best and second counts are kept the same way over the ten folded counts f[q] = h[q] + h[q + 10] (q = p mod 10, saturating at 65,535), with q in place of p.
  The meander edge is declared on the increment after which B is at least ``glo_threshold`` and B - S is at least ``glo_margin``. Its position k = b is in 0 to 9.
  From then on b, B and S are no longer updated, while h keeps counting.

GLONASS, bit edge
  From the increment that declares the meander edge on, including that one, each increment of a position p with p mod 10 = k compares x = h[p] with y = h[(p + 10) mod 20], both after the increment.
  The bit edge is declared when the larger of the two is at least ``glo_threshold`` and |x - y| is at least ``glo_margin``.
  The larger count belongs to the meander edge at mid-bit, so the bit edge is at (p + 10) mod 20 when x > y and at p otherwise.

Once the bit edge is declared the histogram stops, the slot is synchronized, and ``sync_o`` pulses once.
With the declaring dump's epoch e and ms-in-bit m and the edge position b, the unit keeps the bit-edge residue r = (e mod 20 + b - m) mod 20, the epoch count modulo 20 of every bit edge.
Everything after sync works from epoch counts and r, so a later ms-in-bit alignment of the slot does not move the unit's bit grid.

The epoch count wraps from 2^32 - 1 to 0, and 2^32 is 16 modulo 20, so the residue of the bit edges moves by 4 at the wrap.
A used DUMP of a slot that was synchronized before the dump, and whose epoch count is below that of the previous used dump (unsigned comparison), is taken to follow a wrap, and r becomes (r + 4) mod 20 before the dump is used.
The declaring dump takes no such step, because its r is formed from its own epoch count.
The epochs between two used dumps of a slot are far fewer than 2^31, so every wrap is seen exactly once.

Mode commit
-----------

If ``auto_align`` is set and the declaring dump has ``setting.mode_hw`` set, the slot's commit state becomes WANTED.
A commit is issued for a WANTED slot by that dump or by a later used DUMP of the slot, when no other commit of the unit is waiting for its handshake or its response.
Only one commit is outstanding at a time. A WANTED slot whose dump finds the port busy tries again on its next dump.
The commit carries the slot, the dump's generation, and these mode fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - target
     - e + d modulo 2^32, with d = (r - e mod 20) mod 20, plus 20 when d is below 2, so the target is a bit edge 2 to 21 epochs after the dump
   * - int_len
     - ``cfg_i.int_len``, or 20 when that is outside 1 to 20
   * - profile
     - ``cfg_i.profile``
   * - spacing
     - ``setting.spacing`` of the dump
   * - partial
     - 10 for GLONASS when int_len is 20, else 0
   * - wipe
     - 1 for GLONASS, 0 for GPS
   * - align, ms_in_bit
     - 1 and 0, so ms-in-bit counts from the bit edge from the target on
   * - reserved
     - 0

The commit state becomes ISSUED when the commit is issued, and DONE or REFUSED with the response.
A response changes the commit state only while it is ISSUED, so a slot that restarted after its commit was issued keeps the state of its new generation.
A refused commit is not retried. The scheduler has already flagged it and sent error code 8.
A late update is dropped by the engine, which flags it and raises the tracking interrupt. The unit does not see it and does not retry. The slot then keeps its search mode until the host arms it again.
Because the target is at least two epochs ahead and the unit's latency is a few cycles, a commit is late only when the scheduler leaves it waiting for over a millisecond.

Symbols
-------

After sync the unit cuts each slot's prompt into symbols on the bit grid: bits of 20 ms for GPS, and for GLONASS the two 10 ms halves of each 20 ms bit, taken as a pair.
For a used DUMP of a synchronized slot we form the position of its end in the bit, pe = (e mod 20 - r) mod 20, and of its start, ps = (pe - L) mod 20 taken in 0 to 19.
The dump that declares the bit edge is the first one cut, with the r it has just formed.
It is a contiguous 1 ms piece and never breaks the stream. When the bit edge lies at its start (ps = 0) it starts the first good bit, so that bit is not lost.
With the commit issued by that dump, this bit is the one that ends at the commit target, and the first dump of the tracking length gives the next symbol.

A dump breaks the symbol stream when any of these holds:

* it is not contiguous,
* its invalid flag is set,
* L is outside 1 to 20,
* it crosses a bit edge (ps + L > 20),
* for GLONASS it crosses mid-bit (ps < 10 and ps + L > 10) and is not split. A dump is split when ps = 0, L = 20 and partial_valid is set. The unit takes its partial to end at mid-bit.

A break sends the open batch (if it holds any symbols), marks the current bit bad and empties the time-mark window.
A contiguous dump with ps = 0 that does not break starts a new good bit and clears the sums.

The pieces are summed in 32-bit two's complement. For GLONASS each piece is first put into meander-removed form: a piece in the second half (ps at least 10) is negated unless the wipe of its integration was set, which is ``setting.wipe`` of the previous dump.
A first-half piece adds to the first-half sum, a second-half piece to the second-half sum, and for GPS every piece adds to the bit sum.
A split dump gives the first half ``partial.p_i`` and the second half P - ``partial.p_i``, the second negated unless the previous dump's wipe was set.

A bit ends on the dump with pe = 0. If the bit is good it gives one symbol (GPS) or two (GLONASS, first half then second half), otherwise nothing.

Soft values
~~~~~~~~~~~

Each slot keeps a scale exponent x (0 to 31) and a flag that it is set.
For a sum s, let lead(s) be the bit index of the leading one of |s| (0 for s = 0).
When a good bit ends, the exponent used for all its symbols is x, or lead of the first symbol's sum when x is not yet set.
Each soft value is s shifted right arithmetically by that exponent minus 5 (no shift when the exponent is below 5), then clamped to -127 to 127.
After the bit, x is set and steps by one towards lead of the last symbol's sum (the second half for GLONASS), or stays when they are equal.
A typical symbol then reads 32 to 63 in magnitude.

Time mark
~~~~~~~~~

The GLONASS time mark is the 30-bit sequence 111110001101110101000010010110, sent first bit first as 10 ms symbols without the meander.
These are the first 30 bits of the sequence of 1 + x^3 + x^5 given in the reference thesis on the multi-antenna GPS/GLONASS receiver, section 2.3.5.2.
It starts at a bit edge, so it spans 15 bits of 20 ms.

The search runs on the raw halves, before meander removal: the first-half sum as it is and the second-half sum negated.
A raw half gives the hard bit 1 when it is 0 or more and 0 otherwise.
Each good GLONASS bit shifts its two hard bits, first half first, into a 30-bit window, and the window's fill count rises by two up to 30.
When the window is full we count the errors n, the bits that differ from the sequence with the oldest bit against the first bit sent.
The time mark is found in normal polarity when n is at most ``mark_errors``, and else in inverted polarity when 30 - n is at most ``mark_errors``.
On a find ``sync_o`` pulses, the fill count returns to 0, and the time-mark register fields and the open batch record the find.

Records
-------

Good symbols are collected in a batch of at most 32 per slot and sent as one SYMBOLS record.
The batch is sent when it reaches 32 symbols, on a break, or on a STATUS dump, and is not sent when it is empty.

A sent record waits in a queue until the record unit takes it, and the queue offers at most one record every other cycle.
The queue holds 65 records: 64 in a RAM and the one in the register that drives ``rec_o``.
No record is dropped, because the queue holds the worst case.
Each record of a slot after its first needs a good bit that began after the one before was sent, so two records of a slot are at least 20 ms apart and the 48 slots send at most 48 records in any 20 ms.
The queue can therefore fill only if the record unit takes no symbol record for 20 ms, and its rotation of sources never allows that.
An assertion checks that a record never finds the queue full.
A record in the queue is no longer part of its slot's state. It is sent even when the slot restarts, and carries the generation it was formed with.

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - slot, flags, aux
     - the slot, generation in bits 9 to 6 and band in bit 13, and the symbol count n
   * - sample_time
     - sample time of the dump that ended at the start of the first symbol
   * - word 0
     - the epoch count at the start of the first symbol
   * - word 1
     - 20 (GPS) or 10 (GLONASS) in bits 7 to 0, 1 in bit 8 for GLONASS, and in bits 9, 10 and 20 to 16 a time mark found in this batch, its polarity (1 inverted) and the index of the symbol ending it
   * - words 2 to 9
     - the soft values as given in the record section

Slot window registers
---------------------

Words w = 0 to 3 of the slot window at 0x70 + 4w are read-only. A write, a word above 3 or a slot above 47 is answered with an error.
``reg_req_ready_o`` is a register, so a request is accepted at the earliest in the cycle after it is raised.
It is accepted in a cycle only when, in the cycle before, the request was raised and not accepted, the dump queue was empty, no dump was transferred or entering the queue, and no dump or read of its slot was in the pipeline.
A read therefore returns the state after every dump transferred before the cycle in which the request is accepted.
After a STATUS dump every field reads 0 except the commit state.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - 1:0
     - stage: 0 no valid state, 1 searching, 2 GLONASS meander edge found, 3 synchronized
   * -
     - 6:4
     - commit state: 0 NONE, 1 WANTED, 2 ISSUED, 3 DONE, 4 REFUSED
   * -
     - 8, 15:12
     - band and generation of the state
   * -
     - 20:16
     - bit-edge position b (ms-in-bit at the declaring dump)
   * -
     - 27:24
     - GLONASS meander position k
   * - 1
     - 15:0, 31:16
     - best count B and second count S of the search
   * - 2
     - 31:0
     - epoch count at the end of the last time mark found
   * - 3
     - 15:0, 16, 28:24
     - time marks found (saturating), polarity of the last one (1 inverted) and its error count (n, or 30 - n when inverted)

Reset and memory
----------------

The per-slot state sits in a RAM that the unit clears after reset, one slot a cycle. ``init_done_o`` rises when all 48 are cleared, and dumps wait in the queue until then.
The histogram sits in a second RAM, five words per slot, and the first 24 symbols of a batch in a third. Neither is cleared, because a per-slot mask tells which histogram words are written since the restart and only words of the open batch are read.
The record queue is a fourth RAM of 64 records with a registered head, and only its pointers are reset.
