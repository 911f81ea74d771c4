Snapshot and search
===================

Snapshot
--------

lmk_snap copies one band stream of one antenna into the snapshot memory, resampled to two samples per chip and requantized to 2-bit I/Q.
A capture listens to a ring bus like an engine, so every band sample of the capture is taken exactly once and in order.
The memory is two 2048 by 64-bit SRAM macros behind the RAM wrapper, 65,536 samples in all, and the search reads it through the unit's read port.

Ports
~~~~~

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
   * - time_i
     - in
     - sched_time_t
     - round timing
   * - bus_i
     - in
     - ring_bus_t [8]
     - ring buses
   * - cfg_i
     - in
     - snap_cfg_t
     - source, length and rate, with a one-cycle start
   * - status_o
     - out
     - snap_status_t
     - busy, done, rejected, start sample and resampler phase
   * - done_o
     - out
     - logic
     - one-cycle pulse, interrupt bit SNAP
   * - busy_o
     - out
     - logic
     - a capture is running
   * - acq_busy_i
     - in
     - logic
     - a search is running
   * - rd_req_i, rd_addr_i
     - in
     - logic, 12 bits
     - search read of one 64-bit word
   * - rd_data_o
     - out
     - 64 bits
     - the word, two cycles after rd_req_i

Start and rejection
~~~~~~~~~~~~~~~~~~~

The unit registers cfg_i with the start pulse and checks the start in the next cycle.
It is accepted when busy_o and acq_busy_i are low in the checking cycle and the length is 1 to 65,536.
An accepted start clears done and rejected, sets busy and takes the source (antenna, band, fdma), length and half, all from the cycle after the check.
Any other start sets rejected and changes nothing else, so a running capture carries on.

Block selection
~~~~~~~~~~~~~~~

The unit extends the 16-bit block index of each band to an absolute count by watching the buses of antenna 0 (ring 0 for GPS, ring 1 for GLONASS), whose blocks are those of every antenna.
Let A be the absolute index of the newest block of the source band shown on those buses before the cycle of the start pulse (-1 if none has been shown yet).
The first block of the capture is B0 = A + 2, which gives the unit at least one round to prepare the resampler phase.

From then on the unit watches the source bus, ring 2 x antenna + band, at pair 0 of every phase, and compares its block B with the next block it needs using the signed 16-bit difference:

* B before the next block: a repeat, ignored
* B equal to the next block: the 32 pairs of this phase are taken, and the next block advances by one
* B after the next block: blocks were lost, and the capture ends. Two cycles after the bus shows B, done_o pulses and done and rejected are both set, with complete left clear

The capture reads only as many blocks as the length needs.

Channel mixer
~~~~~~~~~~~~~

Band sample n of the capture (n counted in the band from reset, n_s = 64 B0 the first sample of block B0) is mixed by the phase

   mu(n) = (n - n_s) w mod 2^32, with w = fdma x 120,795,955 mod 2^32 for GLONASS and w = 0 for GPS

where 120,795,955 is round(2^32 x 562.5 kHz / 20 MHz).
With j = mu(n)[31:27] and the tracking carrier table cos_t(j) = round(6 cos(2 pi j / 32)), sin_t(j) = round(6 sin(2 pi j / 32)), rounding half away from zero, the mixed sample is

   mi = I cos_t(j) + Q sin_t(j), mq = Q cos_t(j) - I sin_t(j)

without rounding (at most 64 in magnitude).

Resampler
~~~~~~~~~

The resampler is an accumulate and dump driven by a 32-bit phase that runs on the absolute band sample count:

   rho(n) = n x inc mod 2^32

.. list-table::
   :header-rows: 1

   * - Band
     - half
     - Rate (Msps)
     - inc
   * - GPS (10 Msps)
     - 0
     - 2.046
     - 878,750,309
   * - GPS (10 Msps)
     - 1
     - 1.022
     - 438,945,658
   * - GLONASS (20 Msps)
     - 0
     - 2.046
     - 439,375,154
   * - GLONASS (20 Msps)
     - 1
     - 1.022
     - 219,472,829

Band sample n opens a snapshot sample when rho(n) < inc, which is the sample after a carry out of the phase.
The first captured band sample n_first is the first n at or after n_s that opens a sample, and the band samples before it are dropped.
Counting the opening band samples from n_first on as 0, 1, 2 and so on, snapshot sample k is the sum (SI, SQ) of the mixed samples from opening band sample k up to the band sample before opening band sample k + 1.
A sample therefore holds 4 or 5 band samples at 2.046 Msps from GPS and 19 or 20 at 1.022 Msps from GLONASS, and the sums are at most 1,280 in magnitude.

The capture keeps:

* start_sample = D x n_first, the input sample of the first captured band sample (D = 4 for GPS, 2 for GLONASS)
* phase = rho(n_first), in the range 0 to inc - 1

Sample k then covers the continuous band sample interval that starts at t_k = n_first - phase / inc + k 2^32 / inc.

Requantizer
~~~~~~~~~~~

The requantizer scales itself with a level L (unsigned), which is 0 at the start of a capture.
For each snapshot sample, in order:

#. Each rail v (SI, then SQ, with the same L) gives sign = (v < 0) and big = (32 |v| >= L + floor(L / 4)).
#. The 2-bit code of the rail is {sign, sign XOR big}. Read as a two's complement number b, the code stands for the level 2b + 1, that is +1, +3, -3 and -1 for 00, 01, 10 and 11.
#. L becomes L - floor(L / 16) + |SI| + |SQ|.

L settles at about 32 times the mean magnitude of a rail, so the big threshold sits near 1.25 times that mean, close to one standard deviation of a Gaussian input.

Memory layout and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sample k goes to bits 4(k mod 16) + 3 to 4(k mod 16) of word k div 16, with I in bits 1 to 0 of the nibble and Q in bits 3 to 2.
Words 0 to 2047 are in the first macro and 2048 to 4095 in the second.
A word is written once its 16 samples are known, and the last word of a capture has its unused nibbles written as zero.
The rest of the memory keeps its contents.

In the cycle after the last word is written, done_o pulses, busy falls and status done rises.
start_sample and phase are valid from the cycle of done_o and keep their values until the next capture finds its first sample.
The read port is for the search only, and it must not be used while a capture runs.
The macros give their word late in the cycle after the request, so the unit registers it and rd_data_o holds it in the second cycle after rd_req_i.
After reset the unit is idle and every status field is zero.

Search
------

lmk_acq correlates the snapshot against 128 code lags at once, one snapshot sample per cycle.
A pass fixes one Doppler bin and one group of 128 lags spaced half a chip.
Every sample is rotated by the bin's carrier NCO and broadcast to the 128 lags, and each lag adds it with the sign of its replica chip, taken from a 128-stage replica register that shifts one stage a sample.
At the end of every coherent period the accumulators move to holding registers in one cycle, and one pipelined squarer adds their powers into the noncoherent sums during the next period.
The sums of the last period of a pass go on from the squarer into the top-four list and the noise floor, which overlaps the next pass, so the array runs the passes back to back.

Ports
~~~~~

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
   * - cfg_i
     - in
     - acq_cfg_t
     - search window, with a one-cycle start
   * - snap_cfg_i, snap_status_i
     - in
     - snap_cfg_t, snap_status_t
     - snapshot band, rate, length, channel and start sample
   * - status_o
     - out
     - acq_status_t
     - busy, done, rejected and the results
   * - done_o
     - out
     - logic
     - one-cycle pulse, interrupt bit SEARCH
   * - busy_o
     - out
     - logic
     - a search is running or its record is waiting
   * - snap_busy_i
     - in
     - logic
     - a capture is running
   * - rd_req_o, rd_addr_o, rd_data_i
     - out, out, in
     - logic, 12 bits, 64 bits
     - snapshot read port
   * - cgen_req_o, cgen_gnt_i, cgen_rsp_i
     - out, in, in
     - cgen_req_t, logic, cgen_rsp_t
     - code generator port 12
   * - rec_o, rec_valid_o, rec_ready_i
     - out, out, in
     - rec_t, logic, logic
     - ACQ record, valid held until ready

Start and rejection
~~~~~~~~~~~~~~~~~~~

Let N be the code length (1,023 for GPS, 511 for GLONASS), C the coherent length in ms, M the noncoherent count and K = 2 N C M the samples of a pass.
The unit registers cfg_i, the snapshot settings and snap_status_i.start_sample with the start pulse (in cycle t) and decides in cycle t + 1.
The start is accepted when all of these hold:

* busy_o and snap_busy_i are low in cycle t + 1, and snap_cfg_i.start is low in cycles t and t + 1
* C is 1 to 10, and M, lag_count and bin_count are not zero
* cfg_i.band equals snap_cfg_i.band, and the snapshot has two samples per chip (GPS with half clear, or GLONASS with half set)
* K is at most snap_cfg_i.length
* the snapshot status shows complete set in cycle t + 1, so a search never runs on memory that no capture has written since reset, or on a capture that ended early because blocks were lost

An accepted start clears done and rejected and sets busy, and a refused one sets rejected and changes nothing else, both from cycle t + 2.
The snapshot registers should therefore still describe the capture when the search starts.

Window and pass order
~~~~~~~~~~~~~~~~~~~~~

The search runs lag_count x bin_count passes, with the lag group outer and the bin inner.
Pass (g, b), for g from 0 to lag_count - 1 and b from 0 to bin_count - 1, uses the lag group G = lag_first + g and the bin index beta = bin_first + b (16-bit signed).

Samples of a pass
~~~~~~~~~~~~~~~~~

A pass reads snapshot samples k = 0 to K - 1 in order, word k div 16 of the memory and nibble k mod 16.
The 2-bit codes bI and bQ of a sample stand for the levels I = 2 bI + 1 and Q = 2 bQ + 1.

The bin's carrier rate is r = beta x bin_spacing mod 2^32, in units of 2^-32 cycles per snapshot sample.
The carrier phase is theta_k = k r mod 2^32, so it starts from 0 at the first sample of every pass and runs on across the coherent periods.
With j = theta_k[31:27] and the table of the snapshot mixer, the rotated sample is

   xI = I cos_t(j) + Q sin_t(j), xQ = Q cos_t(j) - I sin_t(j)

which lies within 24 in magnitude.

Replica and lags
~~~~~~~~~~~~~~~~

Lag l of the pass (0 to 127) is the code phase lambda = 128 G + l in half chips, relative to the first sample of the snapshot.
For sample k it takes the chip floor((lambda + k) / 2) mod N, and it counts the sample with +1 for a code bit 0 and -1 for a code bit 1.
A lag lambda is the hypothesis that the code position at the start of snapshot sample 0 (t_0 in the snapshot section) is lambda / 2 chips.
Lags lambda and lambda + 2N are the same hypothesis, so 16 groups cover the 2,046 GPS hypotheses, with lags 2,046 and 2,047 repeating lags 0 and 1.

Coherent and noncoherent sums
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Coherent period p of a pass (0 to M - 1) covers samples 2 N C p to 2 N C (p + 1) - 1.
For each lag it gives the sums A and B of the signed xI and xQ, which are exact in 20 bits signed.
The squarer forms the power q = floor((A^2 + B^2) / 256), which fits in 31 bits.
The noncoherent sum Z of a lag is the sum of its q over the M periods, saturating at 2^32 - 1.

Results
~~~~~~~

Every cell (Z, lambda, beta) of every pass is scanned, in pass order and lag order within a pass.
The top-four list starts as four entries of power 0, lag 0 and bin 0.
A cell enters the list ahead of the first entry whose power is below Z, and the entries behind it move down by one, dropping the last.
A cell equal in power to an entry therefore stays behind it, and a cell of power 0 never enters.

The noise-floor sum is the sum of floor(Z / 16) over every cell, saturating at 2^32 - 1, and the noise-floor count is the number of cells, 128 x lag_count x bin_count.
Software can take the peaks out of the floor exactly by subtracting floor(Z / 16) of each of them and reducing the count.

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - peak[i].power
     - Z of the i-th list entry, strongest in entry 0
   * - peak[i].lag
     - lambda, 16 bits
   * - peak[i].bin
     - beta[7:0], so bin indices outside -128 to 127 are ambiguous in the registers but not in the record
   * - noise_sum, noise_count
     - the noise floor

The result fields take their new values in the cycle of done_o, together with status done, and keep them until the next search ends.

Record
~~~~~~

The ACQ record is offered from the cycle after done_o, with valid held until ready.
Its slot is 0xFF, flag bit 13 is the band and the other flags are zero, sample_time is start_sample[47:0] and aux is the PRN zero-extended for GPS or the snapshot's fdma sign-extended for GLONASS.
Word 2i of the payload is the power of list entry i and word 2i + 1 holds its lag in bits 15 to 0 and beta sign-extended to 16 bits in bits 31 to 16.
Word 8 is the noise-floor sum, word 9 the count, and words 10 and 11 are zero.
busy_o falls in the cycle after the record is taken.

Code windows
~~~~~~~~~~~~

The replica of a pass for group G is the chip sequence from chip 64 G mod N on, two stages a chip.
The unit asks port 12 of the code generator for 16-chip windows of it, at chips 64 G mod N + 16 i mod N.
The first four windows fill a prefetch register during the previous pass (during the setup for the first pass), and the register loads all 128 stages in the cycle after the pass's last sample.
The later windows pass through a four-window queue, and stage 127 takes a new chip every second sample.
The unit keeps two windows in the queue or on their way before it asks for prefetch windows, so the array never waits for a window, which an assertion checks.
Requests hold their payload until granted, as the code generator section asks.

Timing
~~~~~~

Let the start pulse be in cycle t.
The setup takes the chip base of the first group, the rate of the first bin and the first six code windows (four for the prefetch register and two for the queue).
The search begins in cycle t_b, which is t + 26 if the code generator grants every request of port 12 as early as its registered grant allows and later when port 12 waits in its arbiter.
The first sample enters the array in cycle t_b + 4, a pass takes exactly K cycles and the passes follow one another without a gap.
After the last sample the squarer, the sums and the list take the last 128 lags, and done_o pulses in cycle t_b + P K + 139 for P passes.

The search of 16 lag groups by 41 bins over 4 ms of GPS snapshot (K = 8,184) therefore ends 656 x 8,184 + 165 = 5,368,869 cycles after the start pulse when the port is granted as early as it can be.
The requirements allow 5.5 million cycles from the start write to the done interrupt.
With all twelve engine ports asking the code generator in three cycles of four, make test-one TEST=unit_acq_budget measured 5,368,930 cycles for that search (the first pass began 87 cycles after the pulse) and found the true cell.
The design testbench (make test-one TEST=unit_acq_design) checks every search it runs against the rule above.

Reset
~~~~~

After reset the unit is idle, the status and the results are zero and no record is offered.

Handover to tracking
--------------------

A satellite found at lag lambda in bin beta of a snapshot with start sample S and phase phi is armed in a slot of the same antenna and band as follows.
Let D be 4 for GPS and 2 for GLONASS, f_s the band rate (10 MHz or 20 MHz), inc the resampler word of the capture, R the chip rate (1.023 or 0.511 Mchip/s) and f_L the carrier frequency (1,575.42 MHz for GPS, 1,602 MHz + 562.5 kHz x fdma for GLONASS).

The start of snapshot sample 0, in band samples, is

   t_0 = S / D - phi / inc

The bin's Doppler is

   f_D = r x inc x f_s / 2^64 Hz, with r = beta x bin_spacing mod 2^32 read as a signed 32-bit number

and the slot's rates, in 2^-32 cycles or chips per band sample, are

   carrier rate = round(2^32 (f_c + f_D) / f_s), with f_c = 562.5 kHz x fdma for GLONASS and 0 for GPS

   code rate = round(2^32 R (1 + f_D / f_L) / f_s)

For a start block b the code position at the first sample of the block is

   x = lambda / 2 + (64 b - t_0) x code rate / 2^32 chips

taken modulo N.
The slot's chip is floor(x) and its code fraction is the rest times 2^32, rounded down.
The carrier phase is written as 0, because the loops pull it in.

The start block must meet the arm rule of the tracking section.
The search leaves an error of up to a quarter chip in x and half a bin in f_D, which the loops remove.
The frequency error also moves the code by R / f_L chips a second for every hertz (0.16 chip a second for 250 Hz on GPS), so the start block should follow the snapshot within a fraction of a second.
