Digital front end
=================

Each antenna has one lmk_dfe.
It removes the DC offset of the 4-bit input, blanks pulses, notches up to two narrowband tones, mixes the GPS and GLONASS bands to zero frequency, filters and decimates them to 10 Msps and 20 Msps, requantizes them to 4-bit I/Q and writes them into two sample rings.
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

All arithmetic is two's complement and every width below is large enough that nothing wraps unless a wrap is stated.
``>>>`` is an arithmetic right shift, so it rounds toward minus infinity.
The path is the same for the I and Q rails except where a rotation combines them.
In order, a sample passes DC removal, the pulse blanker, notch section 0, notch section 1, the two mixers, the decimating filters and the requantizers.

The blanker delays the path by a look-ahead of LOOKAHEAD = 8 input samples, and the blanker and the two notch sections add a further PATH_CYCLES = 17 cycles.
Both delays are the same whether blanking and notching are on or off, so with both off every ring sample equals that of release 1.0, only later, once the mixers run on the words software wrote.
Note that a word written before the first strobe after reset reaches a mixer only by the rule of the Mixers subsection, so the first four GPS and seven GLONASS band samples after reset run on the reset word 0 and differ from those of release 1.0.

DC removal
~~~~~~~~~~

Each rail has a 22-bit signed accumulator ``acc``, reset to 0.
With the input x (4 bits) and s = cfg_i.dc_shift, on each strobe:

* if s is 0, or differs from the s used on the previous strobe, y = x and acc is set to 0
* otherwise e = acc >>> s, y = x - e and acc becomes acc + y

The s of the previous strobe is 0 after reset.
The output y(m) of input sample m is 6 bits signed and lies in [-16, 16].
dc_shift, like every blanker field, is read in the cycle after the strobe.
A change of dc_shift restarts the estimate, because the old accumulator shifted by the new amount could lie far outside the sample range.

Pulse blanker
~~~~~~~~~~~~~

We call the strobe of input sample s step s.
Input sample m is a hit when abs(y_i(m)) or abs(y_q(m)) is at least the threshold THRESHOLD read at step m.
A threshold of 0 makes every sample a hit, and one above 16 makes none.
Hits are found whether or not the blanker is enabled.

At step s the blanker releases sample k = s - 8 with a blanked flag b(k).
With the fields read at step s:

* the look-ahead hit is set when any of the samples k to k + min(PRE, 8) is a hit
* the extension hit is set when a counter c is above 0, and c is then loaded with POST if sample k is a hit, or otherwise decremented if it is above 0
* b(k) is ENABLE AND (look-ahead hit OR extension hit)

So with the blanker enabled, a hit at sample j blanks samples j - PRE to j + POST.
The counter c is 0 after reset.
At steps 0 to 7 the blanker releases samples -8 to -1, which are zero and not blanked.
A released sample is ŷ(k) = 0 on both rails when b(k) is set, and y(k) otherwise.

The blanked flag goes with the sample through both notch sections.
A blanked sample is zero at the notch output, freezes adaptation and the power estimates of both sections, and is kept out of the AGC histogram.

The blanked count sums b(k) over a window of 2^(8 + WINDOW) steps, where the first window starts at step 0.
The window length is compared with a step counter at every step, as in the AGC, so a change of WINDOW applies to the running window.
The count saturates at 2^16 - 1.
When the last step of a window is strobed in cycle t, BLANK_COUNT shows the count of that window from cycle t + 2 until the next window ends.
It reads 0 until the first window ends.

Notch sections
~~~~~~~~~~~~~~

Each section is a complex notch with one zero on the unit circle at the frequency of its phase accumulator and one pole on the same ray at radius 1 - 2^-R.
It works in a frame rotated by its phase, where the tone sits at zero frequency and the notch is a first-order DC notch.
The tone estimate T of that frame is the section's prediction of the tone, because it is formed from past inputs only.

Formats.
Section inputs and outputs are 10-bit signed values with four fraction bits (value / 16).
Section 0 takes u(k) = 16 ŷ(k), and section 1 takes the output of section 0.
The rotated sample x' and residual y'' below carry 8 fraction bits, T carries 20, and the powers are in units of 2^-16.

Table.
The section's sine table has 1,024 points.
With p = ph(k)[31:22] (no rounding of the phase), C(p) = round(2047 cos(2 pi p / 1024)) and S(p) = round(2047 sin(2 pi p / 1024)), rounding half away from zero.
No entry lies on a tie.

State.
Each section holds a 32-bit phase ph, a 32-bit frequency word w, the tone estimate (T_i, T_q) of 28 bits signed, the power accumulators A_T and A_X of 38 bits unsigned, the engaged flag and a queue of four frequency steps.
Everything is 0 after reset, the queue included.

Fields.
A section reads MODE, RADIUS, STEP, ENGAGE, RELEASE and FREQ once per sample, in cycle c0 of that sample (defined under Pipeline), and uses those values for every step of that sample.
MODE is 0 for off, 1 for manual and 2 for automatic, and 3 acts as off.
R is RADIUS with values above 12 taken as 12, and S is STEP (0 to 31).

For each sample k processed by a section, with blanked flag b:

#. Rotate down: a_i = u_i C + u_q S and a_q = u_q C - u_i S, then x'_i = (a_i + 2^6) >>> 7 and x'_q = (a_q + 2^6) >>> 7 (16 bits).
#. Residual: if b is set, r = 0; otherwise r_i = x'_i 2^12 - T_i and r_q = x'_q 2^12 - T_q (29 bits). A blanked sample thus takes the prediction T as its input.
#. Tone estimate: T becomes T + (r >>> R) on each rail. In mode off T is set to 0 instead.
#. Rounded residual: y''_i = (r_i + 2^11) >>> 12 and y''_q = (r_q + 2^11) >>> 12 (16 bits).
#. Rotate up: o_i = y''_i C - y''_q S and o_q = y''_q C + y''_i S, then v = (o + 2^14) >>> 15 saturated to [-512, 511] on each rail.
#. Output: 0 if b is set; otherwise u(k) in mode off, u(k) in automatic mode while not engaged, and v in every other case.

Adaptation uses the tone estimate before step 3, t_i = T_i >>> 12 and t_q = T_q >>> 12 (16 bits):

* g = y''_q t_i - y''_i t_q, P_T = t_i^2 + t_q^2 and P_X = x'_i^2 + x'_q^2
* if P_T is 0, or b is set, or the mode is not automatic, the step d(k) is 0
* otherwise, with L the position of the leading one of P_T (0 to 31), e = (g 2^16) >>> L saturated to [-2^19, 2^19 - 1], and d(k) = ((e 2^13) >>> S) modulo 2^32

e approximates 2^16 g / P_T, and g / P_T is close to 2^R sin(delta) for a tone delta radians per sample above w, so the step is normalized by the tone power and its sign holds across the whole band.

The word and the phase then advance, modulo 2^32:

* w(k + 1) = w(k) + d(k - 4) in automatic mode, where d of a sample before the first is 0 (the queue holds four zeros after reset)
* w(k + 1) = FREQ in modes off and manual
* ph(k + 1) = ph(k) + w(k) in every mode

The step queue is filled and emptied by every processed sample, whatever the mode, so a step computed in automatic mode is applied four samples later only if the mode is still automatic.

Power estimates, in modes manual and automatic and on samples that are not blanked:

* A_T becomes A_T + P_T - (A_T >>> 10), and A_X becomes A_X + P_X - (A_X >>> 10)
* the tone power estimate is Q_T = A_T >>> 10, and the input power estimate Q_X = A_X >>> 10

In mode off both accumulators are set to 0.
A blanked sample leaves them as they are.

Engaged flag, for the next sample, from the estimates after this sample:

* mode off: clear
* mode manual: set
* mode automatic, flag set: cleared when Q_T < Q_X >>> RELEASE
* mode automatic, flag clear: set when Q_T >= Q_X >>> ENGAGE and Q_T is not 0

RELEASE above ENGAGE gives the hysteresis, because the tone must then fall a further 3 dB per step of difference before the section lets go.
Every rise of the engaged flag of any section pulses the unit's notch interrupt once (IRQ_STATUS bit NOTCH).

Pipeline.
A section takes one sample per cycle at most, and needs two.
Cycle c0 of a sample is the cycle in which it sits in the section's input register: 2 cycles after the strobe of step k + 8 for section 0, and 10 cycles after it for section 1.
The section's output leaves it 8 cycles after c0.
A sample whose c0 follows the c0 of the previous processed sample in the very next cycle (only possible with a strobe faster than the contract) is passed through unchanged, or as zero if blanked, and leaves the whole state of the section as it is, phase and step queue included.
Every other sample is processed.

Status.
The frequency word w(k + 1) shows from cycle c2 of sample k, Q_T after sample k from cycle c7, and the engaged flag for sample k + 1 from cycle c8.

Mode and frequency changes
~~~~~~~~~~~~~~~~~~~~~~~~~~

A write reaches a section at its next c0, so it applies from the next sample that section processes.

* Off to manual or automatic: T and the power estimates start from 0, and w from FREQ. Manual engages at once and pulses the interrupt.
* Manual to automatic: w adapts from FREQ, T and the estimates carry on, and the flag stays set until the release rule clears it.
* Automatic to manual: w jumps to FREQ at the next sample, T and the estimates carry on, and the flag is set.
* Any mode to off: T and the estimates are cleared, the flag clears, and the output is the input from that sample on.
* A FREQ write in modes off and manual moves w at the next sample. The phase carries on without a jump, and in manual mode T is kept, so the old tone estimate then rotates at the new frequency and decays with 2^-R per sample.
* RADIUS, STEP, ENGAGE and RELEASE apply from the next sample and change no state.

The step of an automatic section shrinks with sin(delta), so a tone near half the input rate away from w is pulled in slowly.
Software therefore writes the center of the band to protect into FREQ before it selects automatic mode, for example -14.58 MHz for GPS and 12 MHz for GLONASS with the front-end LO of the testbench.

Mixers
~~~~~~

The GPS and GLONASS mixers each hold an active word w_a, reset to 0.
The phase of input sample m is ph(m) = w_a(m) x m modulo 2^32, where m counts input samples from 0 at reset, modulo 2^32.
For a constant word the phase is thus the same function of the sample index in all four DFEs, whatever the time of the word's write.

A mixer reads its frequency word (cfg_i.gps_fcw or cfg_i.glo_fcw) in the cycle in which sample m enters it, 18 cycles after the strobe of step m + 8.
When the word read differs from w_a and no change is running, a change starts at sample m: samples m to m + 15 still use the old w_a, and from sample m + 16 on w_a is the word read at sample m.
A further write during a change is read again at the first sample of the new word, sample m + 16.
Samples -8 to -1 are zero and enter the mixers too.

The table index is k = ph(m)[31:26], with no rounding of the phase.
The tables hold cos_t(k) = round(127 cos(2 pi k / 64)) and sin_t(k) = round(127 sin(2 pi k / 64)), rounding half away from zero.
For k from 0 to 16, cos_t(k) is

   127, 126, 125, 122, 117, 112, 106, 98, 90, 81, 71, 60, 49, 37, 25, 12, 0

and the other entries follow by symmetry: sin_t(k) = cos_t(16 - k) for k up to 16, cos_t(32 - k) = -cos_t(k), sin_t(32 - k) = sin_t(k), cos_t(64 - k) = cos_t(k) and sin_t(64 - k) = -sin_t(k).

The mixer input (ui, uq) is the output of notch section 1, with four fraction bits.
It is rotated by exp(-j 2 pi ph / 2^32) without rounding:

   vi = ui cos_t(k) + uq sin_t(k), vq = uq cos_t(k) - ui sin_t(k)

vi and vq are 18 bits signed (abs(v) is at most 512 x 180 = 92,160).
With both features off u = 16 y, so v is 16 times the release mixer output.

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

The sums are exact in 26 bits signed (abs(w) is below 92,160 x 320).

Band-sample mapping
~~~~~~~~~~~~~~~~~~~

Band sample n stays centered on input sample Dn.
It can be formed only once input sample Dn + H has left the look-ahead, which takes the strobe of input sample Dn + H + 8.
GLONASS block b is therefore completed by input sample 128b + 126 + H_GLO + 8 = 128b + 139, and GPS block b by input sample 256b + 252 + H_GPS + 8 = 256b + 267.
We chose H_GPS = H_GLO + 2 so that GPS block b and GLONASS block 2b + 1 are completed by the same input sample.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
   * - LOOKAHEAD
     - 8 input samples
   * - PATH_CYCLES
     - 17 cycles, blanker and both notch sections
   * - GLONASS block b completed by input sample
     - 128b + 139
   * - GPS block b completed by input sample
     - 256b + 267
   * - Done delay after the strobe of that sample
     - 26 cycles
   * - First round start after that strobe
     - 27 cycles

The configuration package (``lmk_cfg_pkg``) carries the same constants (``DFE_LOOKAHEAD``, ``DFE_PATH_CYCLES``, ``DFE_GLO_DONE_OFFSET``, ``DFE_GPS_DONE_OFFSET``, ``DFE_DONE_DELAY``).
The register specification quotes them for GPS_BLOCK and GLO_BLOCK.

Requantizer
~~~~~~~~~~~

With the register shift r (cfg_i.gps_shift or cfg_i.glo_shift, 0 to 15), the requantizer shifts by r + 4, so that it also drops the four fraction bits:

   z = (w + 2^(r+3)) >>> (r + 4)

which is rounding half up.
For w = 16 w' this equals the release result for w', r = 0 included.
The ring sample is z saturated to [-8, 7] on each rail, in an ``iq_t``.
The shift is read in the cycle in which the band sample is requantized, 25 cycles after the strobe of input sample Dn + H + 8.

Rings
-----

Each band has a ring of RING_DEPTH = 4 blocks of 64 samples in flops.
Band sample n is written to slot (n div 64) mod 4 at position n mod 64, so block b holds band samples 64b to 64b + 63 in slot b mod 4.
Writing position 63 completes the block.

Done timing
~~~~~~~~~~~

Let t be the cycle in which strobe_i is set for the input sample that completes a block (128b + 139 for GLONASS block b, 256b + 267 for GPS block b).
In cycle t + 26:

* the done pulse of the band is high for one cycle
* the newest output shows b modulo 2^16
* the ring holds every sample of block b

This delay of 26 cycles does not depend on the strobe pattern.
The outputs are the same whether or not the antenna is enabled.
After reset the newest outputs are 16'hFFFF (block -1) until the first block of the band completes.

The scheduler starts a round on the cycle after glo_done_o of DFE 0 is high, which is cycle t + 27.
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
While ENABLE of the blanker is clear, step s counts raw sample s, as in release 1.0.
While it is set, step s counts instead the raw sample k = s - 8 that the blanker releases at that step, and nothing if b(k) is set, so blanked samples stay out of the histogram.
Samples -8 to -1 count as raw zeros.
ENABLE is read at every step, so at a change of ENABLE up to eight samples are counted twice or not at all.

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
The window length is compared with a strobe counter at every strobe, using agc_window as it stands in the cycle after the strobe, so a change of agc_window applies to the running window, and a window already past the new length ends at the next strobe.
Counts saturate at 2^18 - 1, which only windows of agc_window 9 or more can reach.

When the strobe of the last sample of a window is in cycle t:

* status_o.hist shows the counts of that window (including the last sample) from cycle t + 2 until the next window ends, and the counts restart from 0 with the next sample
* in automatic mode (agc_manual clear in cycle t + 2) the gain steps once, and the new gain appears on gain_o and status_o.gain in cycle t + 3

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

Gain control with a strong tone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a tone dominates the input, c3 counts the tone's peaks and changes steeply with the gain.
With a narrow dead band one gain step can then carry c3 from below the band to above it, and the gain toggles by one step in almost every window.
The tone is then modulated by 0.5 dB at half the window rate.
The notch follows only the carrier, so the sidebands of that modulation pass into the bands as interference.

Software should therefore widen the dead band while a section is engaged, so that one step cannot cross it.
We use AGC_TARGET 180 and AGC_DEADBAND 40 at agc_window 0 (27 % to 43 % of the counts in the top bin), written when the notch interrupt reports the engage.
This also loads a tone 20 dB above the noise to about 6.4 LSB, where the 4-bit quantization error raises the floor less than at a 10 % target, because the noise then spans a larger part of one LSB.
Software restores its own setting when the section releases.

Strobe check
------------

In every cycle with enable_i set and valid_i different from strobe_i, status_o.strobe_error is set from the next cycle on.
It stays set until a cycle with strobe_error_clear_i high.
An error in the clear cycle itself keeps the flag set.

Reset
-----

The unit has the one reset of the design.
After reset every register of the path is 0: the DC accumulators, the look-ahead (eight zero samples, no hits), the blanker counter and windows, the state of both sections and their step queues, both mixers' active words and phases, the filter lines and the rings.
The sample counter of the mixers restarts so that input sample 0 is m = 0 again.
Reset clears no register field, which the register block owns, so a section whose MODE was left on starts again from zero state with the fields it finds.

Notch status
------------

status_o carries for each section its frequency word w, its engaged flag and Q_T, the blanked count of the last window, and a one-cycle notch pulse for every rise of an engaged flag.
The register block sets IRQ_STATUS bit NOTCH on that pulse.
The fields are those of the register specification's interference region at 0x0C00: BLANK_CTRL (ENABLE, THRESHOLD, PRE, POST), BLANK_WINDOW (WINDOW), BLANK_COUNT, NOTCH_STATUS and, per section, NOTCH_CTRL (MODE, RADIUS, STEP, ENGAGE, RELEASE), NOTCH_FREQ (FREQ), NOTCH_TRACK (w) and NOTCH_POWER (Q_T).

Test notes
----------

The unit bench (``make test-one TEST=unit_dfe``) checks every output against a model written from this section in every cycle.
Seeds 1 and 2 run with the blanker and both sections off.
Seeds 3 to 6 add a tone to the input, turn the blanker on or off and give each section a random mode, radius, step, thresholds and frequency, which change three times in mid-run.
These runs also compare the blanked count in every cycle and every output of section 1 with the reference model of the top-level tests.
Besides random stimulus the bench has two directed cases:

* In automatic mode the target is moved at the last strobe of a window so that c3 lies exactly on agc_target + agc_deadband or on agc_target - agc_deadband. The gain must not step there, and with the features off each edge must be met in at least two windows.
* enable_i is held low for cycles 14,000 to 15,999 with a valid and strobe mismatch in cycle 15,001. The outputs must match the model, which does not depend on enable_i, and status_o.strobe_error must stay clear.
