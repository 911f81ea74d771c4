Timebase
========

lmk_tbase counts input samples, keeps the cycle time, runs the measurement epochs (TICs) and collects the slot latches, drives the PPS output and tags the two event inputs.
It is the only source of measurement, TIC and event records, and it carries the DIFF records of the attitude unit behind the TIC record.

Sample counter and cycle time
-----------------------------

The sample counter N is 64 bits wide and counts master strobes from reset.
Input sample 0 is the first master strobe in the first cycle out of reset, the one that begins on the second rising edge after ``rst_ni`` rises (see Clock and reset), or in a later cycle.
Input sample m is the m-th master strobe from there, counting from 0, so in the cycle in which the strobe of input sample m is asserted N equals m, and N becomes m + 1 on the clock edge that ends that cycle.
``sample_count_o`` and ``status_o.sample`` show N.

The cycle time t is a 64-bit count in units of half an input sample (one cycle at the nominal strobe rate).
In any cycle

* t = 2N if ``strobe_i`` is asserted in that cycle,
* t = 2N - 1 (modulo 2^64) otherwise.

At the nominal rate, with a strobe every second cycle, the strobe cycle of input sample m has t = 2m and the cycle after it has t = 2m + 1, so t advances by one per cycle.
Before the first strobe t reads 2^64 - 1.
If the strobe is late t holds, and if it comes early t steps by two, so a programmed cycle time can be skipped only while the strobe breaks its contract (which the front end reports as a strobe error).

TICs
----

A TIC is an input sample T, a multiple of 4, on which every running slot latches its NCO state.
TICs are numbered from 1 in the order they open, modulo 2^16.

Sources
~~~~~~~

Periodic
  When ``tic_periodic`` changes from 0 to 1 the next periodic sample is loaded from ``tic_first``.
  A periodic TIC is due on the strobe of that sample, and the next periodic sample then advances by ``tic_period``, whether or not the TIC opens.
  The two low bits of ``tic_first`` and ``tic_period`` are ignored (taken as zero).
  Software must set ``tic_first`` above the sample counter before it sets ``tic_periodic``, because a sample already passed is never due.
  ``tic_period`` must be at least 40,000 samples. Changes to ``tic_first`` while ``tic_periodic`` is set have no effect, and ``tic_period`` is used as it stood in the cycle before the due strobe.

Requested
  A ``tic_request`` pulse in a cycle with counter value N sets a requested TIC for T = 4 ceil((N + 8) / 4), the first multiple of 4 that is at least N + 8.
  The TIC is due on the strobe of T.
  A request made while another requested TIC is waiting for its sample is ignored.

A periodic and a requested TIC due on the same strobe are one TIC, and its record has both source flags set.

Opening and skipping
~~~~~~~~~~~~~~~~~~~~

A TIC is open from the cycle after its due strobe until its TIC record has been handed to the record unit.
While the attitude unit walks its pair table, the TIC stays open until the last DIFF record of the walk has been handed to the record unit (Attitude differences section).
When a TIC falls due while no TIC is open, it opens:

* the TIC number increments,
* ``tic_o`` shows active, T and the number from the cycle after the due strobe until the TIC closes,
* the expected mask is taken from ``slot_running_i`` in the due cycle.

A TIC that falls due while another is open is skipped.
It does not open, takes no number, increments the saturating 16-bit ``status_o.tic_skipped`` counter, and ``tic_skipped_o`` is asserted for one cycle.
The record unit turns that pulse into an error record (ERR_TIC_SKIPPED) when the two are connected at the top level.

Latch collection
~~~~~~~~~~~~~~~~

Engines present latches on ``latch_i`` with ``latch_ready_o`` as a valid and ready handshake.
A latch is taken in the cycle where ``latch_i.valid`` and ``latch_ready_o`` are both high.
``latch_ready_o`` leaves a flop and is high in every cycle in which the output record register is empty, from the second cycle out of reset.
The register takes a new record only while it is empty, so a record leaves it at most every second cycle, which is as fast as the record unit stores records.

* A latch taken while ``tic_o.active`` is high and whose ``tic_number`` equals ``tic_o.number`` becomes a measurement record at once, and its slot bit is set in the latched mask.
* Any other latch (for a closed TIC, or while no TIC is active) is dropped and increments the saturating 16-bit late-latch counter, which is carried in every TIC record.

The mapping of T to the block and sample that each engine latches is given under Measurement latch in the Tracking path section.

Closing
~~~~~~~

A TIC closes exactly 1,536 cycles after its due strobe: ``tic_o.active`` is high in the cycles after the due strobe c, from c + 1 to c + 1,536, and low from c + 1,537.
The TIC closes on the clock edge that ends cycle c + 1,536. In cycle c + 1,537 ``tic_closed_o`` is asserted for one cycle and ``status_o.tic_number`` shows its number, and its TIC record is queued.
A latch taken in cycle c + 1,536 still counts.
The TIC record therefore follows every measurement record of its TIC.

The window covers the worst case, a T on the first sample of a GPS block:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles from the strobe of T
   * - last sample of the block (input sample T + 252) strobed
     - 504
   * - GPS chain and ring write latency (budget)
     - up to 384
   * - wait for the next round and for the slot's phase
     - up to 512
   * - engine processing and latch path to lmk_tbase (budget)
     - up to 136
   * - total, the close window
     - 1,536

A slot that stops before its latch (disabled, faulted, or past the block of T after an overrun) is missing from the latched mask but present in the expected mask, so it never holds up later TICs.
A slot that starts after the due strobe and still latches T is in the latched mask but not the expected one.

PPS
---

While ``pps_enable`` is low ``pps_o`` is low.
When ``pps_enable`` changes from 0 to 1 the next edge time is loaded from ``pps_time``.
When the cycle time equals the next edge time, ``pps_o`` rises on the clock edge that ends that cycle, stays high for ``pps_width`` cycles, and the next edge time advances by ``pps_period`` as it stood in the cycle before.
With a strobe every second cycle and cycle time E, ``pps_o`` is high in the cycles with cycle times E + 1 to E + ``pps_width``.
An edge that falls while ``pps_o`` is still high restarts the width count. A width of 0 gives no pulse, but the edge time still advances.
Software must program ``pps_time`` ahead of the cycle time before it sets ``pps_enable``. An edge time that the cycle time never equals gives no pulse.

Event inputs
------------

Each ``event_i`` pin passes through a two-stage synchronizer.
In the cycle in which the synchronizer output first shows a new level, the edge is compared against ``event_edge`` (1 rising, 2 falling, 3 both, 0 none) and, if the input is enabled in ``event_enable``, it is detected.
The detection cycle is the second cycle after the clock edge that first samples the new level, and the tag is the cycle time of the detection cycle minus 2.
At the nominal strobe rate the tag is therefore the cycle time of the cycle at whose end the first synchronizer stage sampled the new level.
Because the pin is asynchronous, the first sampling edge can be one cycle later than the level change, so a tag is exact to within one cycle.
Pulses shorter than two cycles may be lost.

Each input has a queue of four tags.
A detected edge with a full queue is missed: the saturating 16-bit ``status_o.event_missed`` counter of the input increments and ``event_missed_o`` is asserted for one cycle, in the cycle after the detection cycle.
``event_missed_o`` gives one pulse per missed edge. When both inputs miss in the same cycle, the second pulse follows in a later cycle.
Missed edges that have not been pulsed yet are held in a 17-bit count that saturates, which can happen only with edges on both inputs at nearly every cycle.
``event_o`` is asserted for one cycle, in the cycle after an edge is queued, on either input or both.
Both pulses leave flops, which is why they follow the detection cycle.
Each queued tag becomes one event record, in order per input, and the two inputs take turns.

Records
-------

The measurement, TIC and event formats are given in the Records and host ring section.
Measurement records go out as latches are taken. A queued TIC record goes out ahead of the event queues, and the two event queues alternate.
The DIFF records of a walk follow the TIC record of their TIC, in the order that the Attitude differences section gives.
The output holds ``rec_valid_o`` with a stable record until ``rec_ready_i``.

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
   * - strobe_i
     - in
     - 1
     - master strobe
   * - cfg_i
     - in
     - tbase_cfg_t
     - configuration
   * - status_o
     - out
     - tbase_status_t
     - sample counter, last TIC closed, skipped TICs, missed events
   * - event_i
     - in
     - NUM_EVENT
     - asynchronous event pins
   * - pps_o
     - out
     - 1
     - PPS output, a flop
   * - sample_count_o
     - out
     - TIME_W
     - N
   * - tic_o
     - out
     - tic_t
     - active TIC broadcast
   * - latch_i, latch_ready_o
     - in, out
     - latch_t, 1
     - latches from the engines
   * - slot_running_i
     - in
     - NUM_SLOT
     - running slots, sampled at the due strobe
   * - rec_o, rec_valid_o, rec_ready_i
     - out, out, in
     - rec_t, 1, 1
     - measurement, TIC and event records
   * - tic_closed_o, tic_skipped_o, event_o, event_missed_o
     - out
     - 1 each
     - one-cycle pulses

Reset
-----

Reset clears the sample counter, the TIC number and state, the counters, the tag queues, the event edge detectors and the output record register.
``pps_o``, ``rec_valid_o`` and ``latch_ready_o`` are low during reset and in the first cycle after it.
The synchronizers reset to 0, so an input held high through reset gives a rising edge after reset if it is enabled for rising edges.
