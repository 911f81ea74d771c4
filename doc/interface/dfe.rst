Digital front end
=================

Each antenna has one lmk_dfe.
It removes the DC offset of the 4-bit input, mixes the GPS and GLONASS bands to zero frequency, filters and decimates them to 10 Msps and 20 Msps, requantizes them to 4-bit I/Q and writes them into two sample rings.
The rings are replayed on the ring buses as the scheduler's round timing asks.
An AGC histogram of the raw input steps the 6-bit gain word of the front end.

The unit runs from reset on every master strobe, whether or not the antenna is enabled, so the mapping of band samples to input samples never depends on software.
Input sample m is the sample taken on the m-th master strobe after reset, counting from 0.
All four DFEs see the same strobe and therefore complete their blocks in the same cycles.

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
   * - strobe_i
     - in
     - logic
     - master strobe, one input sample in this cycle
   * - valid_i
     - in
     - logic
     - this antenna's own front-end valid
   * - enable_i
     - in
     - logic
     - antenna enabled, the strobe check applies only while set
   * - sample_i
     - in
     - fe_sample_t
     - this antenna's I/Q, taken in cycles with strobe_i set
   * - cfg_i
     - in
     - dfe_cfg_t
     - configuration, read every cycle
   * - strobe_error_clear_i
     - in
     - logic
     - clears the sticky strobe error
   * - status_o
     - out
     - dfe_status_t
     - published histogram, gain, sticky strobe error
   * - gain_o
     - out
     - logic [GAIN_W-1:0]
     - gain word to the front end
   * - time_i
     - in
     - sched_time_t
     - round timing from the scheduler
   * - round_ahead_i
     - in
     - round_ahead_t
     - round timing of the next cycle, from the scheduler
   * - gps_bus_o, glo_bus_o
     - out
     - ring_bus_t
     - ring buses
   * - gps_done_o, glo_done_o
     - out
     - logic
     - one-cycle pulse, a block completed
   * - gps_newest_o, glo_newest_o
     - out
     - logic [BLOCK_W-1:0]
     - newest complete block

Sample path
-----------

All arithmetic is two's complement and every width below is large enough that nothing wraps.
The path is the same for the I and Q rails except where the mixer combines them.

DC removal
~~~~~~~~~~

Each rail has a 22-bit signed accumulator ``acc``, reset to 0.
With the input x (4 bits) and s = cfg_i.dc_shift, on each strobe:

* if s is 0, or differs from the s used on the previous strobe, y = x and acc is set to 0
* otherwise e = acc >>> s (arithmetic shift, so rounding toward minus infinity), y = x - e and acc becomes acc + y

The s of the previous strobe is 0 after reset.
The output y is 6 bits signed and lies in [-16, 16].
dc_shift, like the frequency words below, is read in the cycle after the strobe.
A change of dc_shift restarts the estimate, because the old accumulator shifted by the new amount could lie far outside the sample range.

Mixers
~~~~~~

Two 32-bit phase accumulators (GPS and GLONASS) are reset to 0.
Input sample m uses the phase ``ph(m)``, the sum modulo 2^32 of the frequency words (cfg_i.gps_fcw, cfg_i.glo_fcw) read for samples 0 to m-1, so ``ph(0) = 0``.
The table index is k = ph(m)[31:26], with no rounding of the phase.
The tables hold cos_t(k) = round(127 cos(2 pi k / 64)) and sin_t(k) = round(127 sin(2 pi k / 64)), rounding half away from zero.
For k from 0 to 16, cos_t(k) is

   127, 126, 125, 122, 117, 112, 106, 98, 90, 81, 71, 60, 49, 37, 25, 12, 0

and the other entries follow by symmetry: sin_t(k) = cos_t(16 - k) for k up to 16, cos_t(32 - k) = -cos_t(k), sin_t(32 - k) = sin_t(k), cos_t(64 - k) = cos_t(k) and sin_t(64 - k) = -sin_t(k).

The DC-removed sample (yi, yq) is rotated by exp(-j 2 pi ph / 2^32) without rounding:

   vi = yi cos_t(k) + yq sin_t(k), vq = yq cos_t(k) - yi sin_t(k)

vi and vq are 13 bits signed (abs(v) is at most 16 x 180 = 2,880).

Decimating filters
~~~~~~~~~~~~~~~~~~

Both filters are odd-length, symmetric and centered, so band sample n is the filter output whose center tap is input sample Dn, with D = 4 for GPS and 2 for GLONASS.
With half length H and taps h[0..2H]:

   w(n) = sum over j = -H..H of h[j + H] v(Dn - j)

where v(m) is 0 for m < 0.
The GLONASS filter is a half-band filter with H_GLO = 5:

   h_glo = 3, 0, -16, 0, 77, 128, 77, 0, -16, 0, 3   (sum 256)

Its response is within 0.02 dB of flat up to 4.5 MHz and at least 54 dB down from 15.5 MHz to 20 MHz, the band that aliases onto the passband.

The GPS filter has H_GPS = 7:

   h_gps = -1, -2, 0, 7, 19, 34, 46, 51, 46, 34, 19, 7, 0, -2, -1   (sum 257)

It droops by 0.36 dB at 1.1 MHz and is at least 45 dB down from 8.9 MHz to 20 MHz.

The sums are exact in 21 bits signed (abs(w) is below 2,880 x 320).
Band sample n can be formed only once input sample Dn + H has arrived, so GLONASS block b is completed by input sample 128b + 126 + H_GLO = 128b + 131, and GPS block b by input sample 256b + 252 + H_GPS = 256b + 259.
We chose H_GPS = H_GLO + 2 so that GPS block b and GLONASS block 2b + 1 are completed by the same input sample.

Requantizer
~~~~~~~~~~~

With the shift r (cfg_i.gps_shift or cfg_i.glo_shift, 0 to 15):

* if r is 0, z = w
* otherwise z = (w + 2^(r-1)) >>> r, which is rounding half up

The ring sample is z saturated to [-8, 7] on each rail, in an ``iq_t``.
The shift is read in the cycle in which the band sample is requantized, 8 cycles after the strobe of input sample Dn + H.

Rings
-----

Each band has a ring of RING_DEPTH = 4 blocks of 64 samples in flops.
Band sample n is written to slot (n div 64) mod 4 at position n mod 64, so block b holds band samples 64b to 64b + 63 in slot b mod 4.
Writing position 63 completes the block.

Done timing
~~~~~~~~~~~

Let t be the cycle in which strobe_i is set for the input sample that completes a block (128b + 131 for GLONASS block b, 256b + 259 for GPS block b).
In cycle t + 9:

* the done pulse of the band is high for one cycle
* the newest output shows b modulo 2^16
* the ring holds every sample of block b

This delay of 9 cycles does not depend on the strobe pattern.
The outputs are the same whether or not the antenna is enabled.
After reset the newest outputs are 16'hFFFF (block -1) until the first block of the band completes.

The scheduler starts a round on the cycle after glo_done_o of DFE 0 is high, which is cycle t + 10.
Because GPS block b completes on the same input sample as GLONASS block 2b + 1, gps_done_o is high in the same cycle as that glo_done_o, which is the cycle before a round starts (cycle 255 of the running round when the strobe is nominal).
Every second round therefore starts with a new GPS block, and the GPS pulse never falls inside the part of a round that follows its start.
The first round starts after GLONASS block 0 and finds no complete GPS block, so the GPS buses stay invalid for that round.

Replay
~~~~~~

In the cycle in which time_i.round_start is set, each ring takes its newest complete block (and whether it has one) as the block of the round.
In every cycle in which time_i.running or time_i.round_start is set and time_i.cycle is below 32, and the ring had a complete block at the round's start, the bus carries in that same cycle:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - valid
     - 1
   * - block
     - block of the round
   * - pair
     - time_i.cycle
   * - sample[0]
     - sample 2 x pair of that block
   * - sample[1]
     - sample 2 x pair + 1 of that block

In every other cycle the whole bus is zero.
In the round-start cycle the bus already shows pair 0 of the new block.
The samples are read from the ring one cycle ahead, so the unit relies on time_i.cycle stepping by one (modulo 64) per cycle between round starts while time_i.running is set, and an assertion checks this.

The buses leave flops with the cycles above.
Each ring forms its bus one cycle ahead, from time_i, round_ahead_i and the unit's own GLONASS done pulse: a round starts in the next cycle when round_ahead_i.due is high, or round_ahead_i.open and glo_done_o are high together, and otherwise time_i steps by one cycle when round_ahead_i.step is high and holds when it is low.
This holds for every DFE because all four complete their blocks in the same cycles as DFE 0.
An assertion checks that time_i follows this forecast in every cycle.

Within a round the ring writes at most two further GLONASS blocks, or one GPS block, even with the strobe high in every cycle, so a write never reaches the slot being replayed.
An assertion checks this too.

AGC
---

The histogram counts the magnitudes of the raw input samples (before DC removal), I and Q separately, so each strobe adds two counts.

.. list-table::
   :header-rows: 1

   * - Bin
     - Magnitude of I or Q
   * - 0
     - 0, 1
   * - 1
     - 2, 3
   * - 2
     - 4, 5
   * - 3
     - 6, 7, 8

A window is 2^(8 + agc_window) strobes, and the first window starts with input sample 0.
The window length is compared with a strobe counter at every strobe, so a change of agc_window applies to the running window, and a window already past the new length ends at the next strobe.
Counts saturate at 2^18 - 1, which only windows of agc_window 9 or more can reach.

When the strobe of the last sample of a window is in cycle t:

* status_o.hist shows the counts of that window (including the last sample) from cycle t + 2 until the next window ends, and the counts restart from 0 with the next sample
* in automatic mode the gain steps once, and the new gain appears on gain_o and status_o.gain in cycle t + 3

The step compares the top bin count c3 with agc_target and agc_deadband:

* if c3 > agc_target + agc_deadband, the gain decreases by 1
* if c3 + agc_deadband < agc_target, the gain increases by 1
* otherwise it stays

The result is then clamped to gain_min and then to gain_max, so gain_max wins if the limits cross.
The comparison reads agc_target and agc_deadband in cycle t + 1, and the clamp reads gain_min and gain_max in cycle t + 2.
The clamp applies at every window end, so a gain outside the limits is pulled inside even when no step is due.
While agc_manual is set, the gain register takes gain_manual in every cycle, so gain_o follows it one cycle later.
The histogram keeps running in manual mode.
The gain is 0 after reset, and status_o.hist is zero until the first window ends.

Strobe check
------------

In every cycle with enable_i set and valid_i different from strobe_i, status_o.strobe_error is set from the next cycle on.
It stays set until a cycle with strobe_error_clear_i high.
An error in the clear cycle itself keeps the flag set.

Test notes
----------

The unit bench (``make test-one TEST=unit_dfe``) checks every output against a model written from this section in every cycle. Besides random stimulus it has two directed cases:

* In automatic mode the target is moved at the last strobe of a window so that c3 lies exactly on agc_target + agc_deadband or on agc_target - agc_deadband. The gain must not step there, and each edge must be met in at least two windows.
* enable_i is held low for cycles 14,000 to 15,999 with a valid and strobe mismatch in cycle 15,001. The outputs must match the model, which does not depend on enable_i, and status_o.strobe_error must stay clear.
