=====================================
Limerick-GNSS interface specification
=====================================

Limerick-GNSS is the digital baseband of a four-antenna GPS C/A and GLONASS L1OF receiver.
It takes 4-bit complex samples from four front ends, tracks up to 48 signals (a slot is one signal on one antenna) on twelve time-multiplexed correlator engines, and writes dumps, measurements and status as 64-byte records into a ring in host memory.
Software configures it through a 32-bit AXI4-Lite register slave.

This document describes what is seen at the ports and registers.
The sections included at the end give the rules of each part in enough detail to build a bit-accurate model.

Clock and reset
===============

There is one clock, ``clk_i``, at 80 MHz.
``rst_ni`` is asynchronous and active low, and it is released inside the block through a two-stage reset synchronizer, so the block leaves reset on the second rising edge after ``rst_ni`` rises.
Counting from the first rising edge of ``clk_i`` that samples ``rst_ni`` high as edge 1, the block leaves reset on edge 2, and its first cycle out of reset is the one that begins on edge 2.
Input sample 0 is the first master strobe in that cycle or a later one (see the timebase), and Front-end pin register gives what this means for a strobe at the pins.

While the block is in reset:

* no AXI port accepts or issues a transfer (every ready and valid output is low),
* ``fe_gain_o`` is 0, as the front end section gives for the gain after reset, and ``irq_o`` and ``pps_o`` are low.

``rst_ni`` is also the reset of the AXI4-Lite slave and the AXI4 master, so their peers must be reset with it, as the AXI reset rule requires, and no transfer or response may cross a reset on these ports.

After reset the scheduler writes a valid all-zero codeword into every context word (32 cycles), and the register slave holds its ready outputs low until that is done.
Every slot is then idle, every register holds its reset value and software must configure the block again.
Memory contents other than the context (the record FIFO) are not initialized and are never read before they are written.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 80 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``fe_valid_i``
     - in
     - 4
     - sample enable per antenna, nominally high every second cycle
   * - ``fe_i_i``, ``fe_q_i``
     - in
     - 4 x 4
     - two's complement I and Q per antenna, sampled in cycles where the master strobe is high
   * - ``fe_gain_o``
     - out
     - 4 x 6
     - gain word per antenna
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data (the register map is in the registers section)
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write master, 32-bit address, 64-bit data, 8-beat INCR bursts, ID 0, no read channels
   * - ``irq_o``
     - out
     - 4
     - level interrupts: 0 records, 1 search and time, 2 tracking, 3 errors
   * - ``pps_o``
     - out
     - 1
     - pulse per second
   * - ``event_i``
     - in
     - 2
     - asynchronous event inputs
   * - ``s_axis_aid_*``
     - 
     - 
     - AXI4-Stream slave for inertial aiding, 64-bit TDATA with TVALID, TREADY and TLAST (inertial aiding section)

Front-end strobe contract
=========================

The four front ends share one reference.
FE_CTRL.master selects the antenna whose ``fe_valid_i`` is the master strobe (antenna 0 after reset).
All four antennas are sampled in every cycle in which the master strobe is high, and each such cycle is one input sample.
Input samples are numbered from 0 at the first master strobe after reset, and this numbering is the time base of every measurement.

The strobe must not be high in two consecutive cycles for more than a short burst.
A faster strobe makes blocks complete faster than rounds can serve them, which the scheduler reports as a ring overrun.
For an enabled antenna (FE_CTRL.ant_enable) whose ``fe_valid_i`` differs from the master strobe in any cycle, the antenna's STROBE_ERR bit is set and the error interrupt is raised.
A disabled antenna is still sampled on the master strobe.

Front-end pin register
----------------------

The front-end pins (``fe_valid_i``, ``fe_i_i`` and ``fe_q_i``) pass one register at the top before any unit sees them.
Every cycle that this specification gives for a strobe, a sample or a cycle time refers to the registered strobe, which is high in the cycle after ``fe_valid_i`` is high at the pin.
The I and Q pins pass the same register, so the sample that goes with a registered strobe is the one at the pins in the cycle before it, and the master strobe, the strobe check and the sample counter all see the same delay.
FE_CTRL.master is applied at the pins, so the registered master strobe in a cycle is the ``fe_valid_i`` bit that FE_CTRL.master selected in the cycle before.

The register is cleared by reset and holds its clear value on the edge that ends the last reset cycle (edge 2 in Clock and reset).
For a strobe at the pins around reset, this gives:

* A strobe at the pins in the last reset cycle (the cycle that ends on edge 2) is lost. The registered strobe is low in the first cycle out of reset, and no input sample, strobe error or histogram count comes from it.
* A strobe at the pins in the first cycle out of reset (the cycle that begins on edge 2) is registered on edge 3. It is high in the second cycle out of reset, and it is input sample 0.

The event pins, the register slave and the record master do not pass this register.
An event tag is still the cycle time of the detection cycle minus 2, with the cycle time taken from the registered strobe.

Requests that meet
==================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - AXI-Lite read and write in the same cycle
     - given in the registers section
   * - A register write and a hardware update of the same register
     - given in the registers section (a set from hardware wins over a W1C clear in the same cycle)
   * - Host commit and the per-round copy of request numbers
     - decided by the cycle of BVALID against the copy cycle (tracking section)
   * - A rate or mode update and its target epoch in the same block
     - applied if the copy used for the block shows it, else late (tracking section)
   * - A commit and the engine's store that applies or drops the channel's previous update
     - the commit is refused while the store has not been taken and accepted after it, and the order between the two is free within the phase that processes the target epoch
   * - A TIC on the sample of a dump
     - both happen, the latch sees the state after the dump (tracking section)
   * - Host access to a slot word and an engine store or the scrubber
     - the bank port serves one at a time, and the order is free (scheduler section)
   * - Two sources offering a record in the same cycle
     - the record unit arbitrates, and the order is free (records section)
   * - A clone request and a shadow write of the same slot
     - the clone is a later feature, and the order is free
   * - An aiding message and a dump of the same slot
     - the dump uses the slot's aiding record as it stands when the dump's state is read, and a message accepted later applies from the next dump (inertial aiding section)

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Outcome
   * - Single-bit context error (load, host read or scrub)
     - corrected, written back, counted in CTX_CORRECTED
   * - Double-bit context error
     - slot faulted, one FAULT status record, CTX_UNCORRECTED counts, error interrupt
   * - Late shadow update
     - dropped, counted in LATE_UPDATES, slot flag, tracking interrupt
   * - Commit into a pending channel, a hardware-owned channel or a slot that is neither armed nor running
     - SLVERR and the slot's refused flag
   * - Start block missed
     - slot returns to idle, start-missed flag, status record, tracking interrupt
   * - Ring overrun
     - counted, error record, error interrupt, running slots skip the missed blocks with the invalid flag
   * - Strobe mismatch
     - STROBE_ERR bit, error interrupt, and an error record unless another antenna's flag is already set
   * - Record FIFO full
     - record dropped, counted per type, sequence gap, error interrupt
   * - AXI write error response
     - writer stops, sticky stopped status, error interrupt until software restarts the ring
   * - Invalid slot parameter or start block at arm
     - SLVERR and the refused flag, shadow words cleared, slot otherwise unchanged
   * - Slot disabled mid-integration
     - no further dumps, accumulators discarded, one DISABLED status record
   * - Event faster than its tag queue
     - counted as missed, error record, error interrupt
   * - TIC due while the previous one is open
     - TIC skipped, counted, error record, error interrupt
   * - Slot stops before its TIC latch
     - the TIC closes on time and its record marks the slot missing

.. include:: interface/tracking.rst
.. include:: interface/dfe.rst
.. include:: interface/cgen.rst
.. include:: interface/sched.rst
.. include:: interface/corr.rst
.. include:: interface/time.rst
.. include:: interface/records.rst
.. include:: interface/units.rst
.. include:: interface/loop.rst
.. include:: interface/aiding.rst
.. include:: interface/bsync.rst
.. include:: interface/acq.rst
.. include:: interface/att.rst
.. include:: interface/registers.rst
