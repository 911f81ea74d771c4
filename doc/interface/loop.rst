Tracking loops
==============

lmk_loop closes the carrier and code loops of every slot in hardware.
It observes the dump bus, keeps each dump it needs in a queue, and works through the queue one dump at a time on a fixed schedule with one pipelined CORDIC and one pipelined multiplier.
The loop state of the 48 slots is kept in a single-port RAM.
For a slot whose parameter word has ``rate_hw`` set, each dump that was not closed early by a mode update ends in a rate commit into the scheduler, whose target epoch is one integration after the dump's epoch, so the new rates apply two integrations after the one that was measured.
Every slot, hardware or software, gets its discriminators, lock flags and C/N0 in the slot window.

All arithmetic below is on integers.
A shift right (``>>>``) is arithmetic and rounds toward minus infinity, and ``sat_n(x)`` clamps x to the signed n-bit range.
Angles are in cycles, with the unit named at each quantity.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 18 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - core clock and asynchronous reset, active low
   * - ``dump_i``, ``dump_take_i``
     - in
     - ``dump_t``, logic
     - dump bus, a dump is transferred in each cycle with ``dump_take_i`` and ``dump_i.valid`` high
   * - ``clone_i``
     - in
     - ``clone_event_t``
     - clone event pulse from the scheduler
   * - ``cfg_i``
     - in
     - ``loop_cfg_t``
     - the eight loop profiles
   * - ``commit_o``, ``commit_ready_i``
     - out, in
     - ``rate_commit_t``, logic
     - rate commit, valid held until ready
   * - ``commit_rsp_i``
     - in
     - ``commit_rsp_t``
     - one pulse per accepted commit, with the refusal bit
   * - ``reg_req_i``, ``reg_req_ready_o``, ``reg_rsp_o``
     - in, out, out
     - ``unit_req_t``, logic, ``unit_rsp_t``
     - slot window words 0 to 7 of the loops (offsets 0x50 to 0x6C)
   * - ``init_done_o``
     - out
     - logic
     - the state RAM is cleared
   * - ``lock_lost_o``
     - out
     - logic
     - one-cycle pulse per lock loss, interrupt bit LOCK
   * - ``overflow_o``
     - out
     - logic
     - one-cycle pulse per dump dropped by the full queue, error code 7 (``ERR_LOOP_OVERFLOW``)
   * - ``slot_lock_o``
     - out
     - logic [47:0]
     - bit s is the phase-lock flag of slot s as its state was last written (below)
   * - ``aid_wr_i``, ``aid_wr_ready_o``
     - in, out
     - ``aid_wr_t``, logic
     - drain port of the aiding intake, one message per transfer, valid held until ready
   * - ``aid_gen_i``
     - in
     - logic [47:0][7:0]
     - present aiding generation of each slot
   * - ``aid_cfg_i``
     - in
     - ``aid_cfg_t``
     - MAX_AGE of AID_CTRL
   * - ``aid_stale_o``
     - out
     - logic
     - one-cycle pulse when a slot's stale flag ST rises, interrupt bit 19 (AID_STALE)

Queue
-----

Every dump transferred on the bus is written into the queue, whatever its slot, kind or ``rate_hw`` bit, in the cycle of the transfer.
The queue never holds the bus and has no ready.
It keeps the slot, kind, generation, band, epoch, bits 47 to 0 of ``sample_time``, ``int_len``, ``profile``, the flags ``partial_valid``, ``short_int`` and ``invalid``, both rates, the setting fields ``rate_hw``, ``fdma`` and ``int_len``, and the low 28 bits of every total and partial.
A status dump needs neither ``short_int`` nor ``invalid`` and an invalid dump does not need ``short_int``, so the kind and these two flags are kept in one 2-bit field.
The engine's totals stay below 2^26 in magnitude, so the 28 bits lose nothing.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Depth
     - 256 dumps (the smallest depth of the two-port SRAM macro)
   * - Entry
     - 512 bits in one two-port RAM row
   * - Write
     - in the cycle of the transfer
   * - Drop
     - a transfer that finds the queue full is dropped, ``overflow_o`` pulses once in the next cycle, and nothing else changes

The budget is 48 slots at 1 ms, which gives at most one dump per slot per epoch and one status dump per slot at a stop.
A slot's epochs are 1 ms apart (80,000 cycles), and the loop takes LOOP_DUMP_CYCLES = 73 cycles per dump (timing below, budget 400), so 48 dumps are served in 3,504 cycles.
The queue therefore holds at most 48 dumps plus the status dumps of the same millisecond, at most 96, and cannot overflow within the budget.
An assertion in the RTL checks that no transfer meets a full queue.

Order of processing
-------------------

The queue is served in order of transfer.
Clone events are kept in a two-entry FIFO in order of arrival, and every held event is served before the next queue entry, after the dump in progress.
A clone event does not wait for the response of an outstanding commit, because it changes only the target's state.
An event that arrives while one is held takes the second entry, so two events in consecutive cycles are both served, one after the other.
The scheduler runs one clone at a time and each needs a store capture and nine sequencer accesses, so a third event never meets two held ones. An assertion in the RTL checks this.
Every entry is read together with its slot's state, and the state is written back at the end, so each dump sees the state left by the previous dump of its slot.

The scheduler pulses the clone event before the target's first load and at least one code epoch (80,000 cycles) before the target's first dump.
An event waits at most for the dump in progress and one held event, which is far less, so the clone is always in the target's state before its first dump is read.
A dump of the target's old generation still in the queue is then discarded by the generation rule below.

For the entry's slot let d = (dump generation - state generation) mod 16.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Action
   * - state stage EMPTY
     - accepted, the dump initializes the slot (below)
   * - d from 8 to 15
     - discarded (a dump of an older generation), state unchanged
   * - d from 1 to 7
     - accepted, the dump initializes the slot
   * - d = 0, stage CLONED
     - accepted, the dump initializes the slot from the cloned integrators
   * - d = 0, stage PRIME or TRACK
     - accepted, normal processing

The dump's ``first`` flag is not used, because the generation and the stage tell a new start apart.
An accepted status dump (kind STATUS) clears the slot's state to zero with stage EMPTY and the dump's generation.
An accepted dump with the ``invalid`` flag commits nothing. It changes only the stage, to PRIME, and EL, unless it would initialize the slot, in which case the state is left as it was.

Per-slot state
--------------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Width
     - Content
   * - stage
     - 2
     - 0 EMPTY, 1 CLONED, 2 PRIME, 3 TRACK
   * - gen
     - 4
     - generation of the last accepted dump or clone event
   * - band
     - 1
     - band of the last accepted dump
   * - F
     - 50, signed
     - carrier frequency integrator, 2^-48 cycle per 100 ns
   * - A
     - 50, signed
     - frequency-rate integrator, same unit, per ms
   * - C0
     - 32
     - code rate at initialization
   * - R0
     - 32, signed
     - carrier rate at initialization
   * - PP
     - 2 x 16, signed
     - previous normalized prompt (I, Q)
   * - EP
     - 20, signed
     - previous two-quadrant prompt angle, 2^-20 cycle
   * - K
     - 6, signed
     - ambiguity count, half cycles
   * - S1, S2
     - 16, signed
     - carrier steps committed at the last and the one before, 2^-16 cycle
   * - PD, PC
     - 57, 57 signed
     - averaged half power of the prompt's change and lag-one correlation of the prompt
   * - AP, AV
     - 57, 57
     - averaged product of consecutive prompt magnitudes and half square of their change
   * - HS
     - 1
     - PC > 2 PD after the last update of the averages
   * - PM
     - 16
     - prompt magnitude mP of the last dump
   * - PH
     - 19
     - phase-lock value, averaged prompt angle magnitude, 2^-20 cycle
   * - G
     - 13, signed
     - power-lock value, 2^-8 dB from the LOCK THRESHOLD
   * - PS
     - 5
     - prompt shift shP of the last dump
   * - NL
     - 5
     - actual length n of the last dump, or 0 when the next dump has no pair
   * - V
     - 5
     - pairs since the averages restarted, 0 to 31
   * - EL
     - 5
     - low five bits of the epoch of the last accepted dump
   * - W
     - 32, signed
     - DLL integrator, 2^-48 chip per band sample
   * - RC
     - 33
     - code phase remainder, 2^-48 chip
   * - lock
     - 3
     - phase lock, power lock, lost
   * - H
     - 1
     - pulled-in flag, the FLL has handed the carrier to the PLL
   * - timer
     - 16
     - loss timer, ms
   * - CN0
     - 16
     - C/N0, 2^-8 dB-Hz
   * - DP, DF, DD
     - 26, 22, 17
     - last PLL, FLL and DLL discriminators
   * - LA
     - 32, signed
     - aid added to the last commit, 2^-32 cycle per band sample
   * - AF, ST
     - 1, 1
     - the last commit carried aid, stale flag

LA, AF and ST follow the rules of the inertial aiding section.
Each slot's aiding record (RF, RR, RT, RG and RW) and its ENABLE flag are kept beside the state, in a RAM and in flops that only the drain port, a clone event and the clear after reset write, so a dump's write-back never touches them.
The clear after reset writes zero into every record, and reset clears RG, RW and ENABLE.

The unit in ``F`` is the GPS band sample (10 Msps), so one set of coefficients serves both bands.
The NCO rate of a GLONASS slot (20 Msps) is half of it.
With b the band bit (0 GPS, 1 GLONASS), an NCO rate r (2^-32 per band sample) converts to r << (16 + b) and back by >>> (16 + b).

While ``rst_ni`` is low the unit takes no dump and no request, and it leaves reset with an empty queue and no commit outstanding.
After reset the unit writes zero into the state of all 48 slots, one slot per cycle, and then raises ``init_done_o``.
Dumps are queued during the clear and served after it, and slot window requests are not accepted before it.

``slot_lock_o`` is a register, reset to 0, that follows the phase-lock flags of the state RAM.
In the cycle after every write of a slot's state (a dump's write-back, the target's write of a clone event and the clear after reset), bit s of the written slot takes the phase-lock flag written.
A slot's bit is therefore cleared by a clone event onto it, by its initializing dump and by a status dump, and a discarded dump leaves it as it was.

A clone event copies the source's F and A to the target and adds the offset, F_target = sat_50(F_source + (freq_offset << (16 + b))), with the source's band.
Because A is kept per ms it needs no change when the target's integration length differs from the source's.
The target's other fields are cleared, its generation becomes the event's generation and its stage CLONED, or EMPTY if the source's stage is EMPTY.
The event also copies the source's LA and AF into the target's state, and its aiding record and ENABLE as the inertial aiding section states, so ST of the target is clear.
The source's state, record and flags are read in the first cycle of the event and the target's are written in its third.
The target's first dump (generation equal, stage CLONED) then initializes from these integrators.

Split-bit combining
-------------------

For each tap X (E, P, L) and component (I, Q) the dump gives two pieces.
With ``partial_valid`` set the first piece is the partial and the second the total minus the partial. Without it the first piece is the total and the second is zero.
The pieces agree when the I components of the prompt pieces have the same sign (a negative value against a zero or positive one disagrees).
The combined value is the first piece plus the second when they agree and the first minus the second otherwise, for all six components with the prompt's decision.
Combined values are taken as signed 28-bit numbers (the engine's totals stay below 2^26 in magnitude).

Normalization
-------------

The prompt and the pair early and late are each scaled to 16-bit signed values by a common right shift.
For a group of values v, let m be the bitwise OR of their magnitudes and n the bit length of m (0 for m = 0).
The shift is sh = max(0, n - 15) and each value becomes v >>> sh.
The prompt (I, Q) gives the normalized prompt PN with shift shP, and the four early and late components give EN and LN with one shift.

CORDIC
------

The CORDIC has 16 iterations (i = 0 to 15), 20-bit signed x and y, and a 22-bit signed angle z in 2^-20 cycle.
A normalized value (PN, EN, LN) enters shifted left by 2, written ``<< 2`` in the rules below, which keeps two guard bits and inputs of at most 2^17 in magnitude.
The shift is part of the rule and changes the angle in its low bits.
For example the prompt PN = (-11736, 6838) gives V(-46944, 27352) with the angle -88046, so the first step is -88046 >>> 4 = -5503, whereas V(-11736, 6838) would give -88066.
The FLL products and the DLL magnitudes enter as written, without this shift.
No x, y or z value overflows its width for any input of the rules below.
The angle table is ATAN(i) = round(2^20 atan(2^-i) / 2 pi):

131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5.

Each iteration computes x' and y' from x >>> i and y >>> i of the same iteration.

Vectoring V(x0, y0)
  If x0 < 0 both inputs are negated, which makes the arctangent two-quadrant.
  z starts at 0. In iteration i, if y >= 0 then x += y >>> i, y -= x >>> i, z += ATAN(i), otherwise x -= y >>> i, y += x >>> i, z -= ATAN(i).
  The results are the angle z and the magnitude x (gain 1.6468 not removed).
  If x0 = y0 = 0 the angle is taken as 0.

Rotation R(x0, y0, z0)
  In iteration i, if z >= 0 then x -= y >>> i, y += x >>> i, z -= ATAN(i), otherwise x += y >>> i, y -= x >>> i, z += ATAN(i).
  The results are x and y.

Actual length
-------------

A dump closed early by a mode update (``short_int`` set) reports the ``int_len`` of the mode that ended, not the time that passed.
The loop therefore uses n, the actual length in ms, wherever a rule below needs the length of the integration that ended:

* for a short dump that does not initialize the slot, n = (epoch - EL) mod 32 if that is from 1 to ``int_len`` - 1,
* for every other dump, and for a short dump whose difference falls outside that range, n = ``int_len``.

Every accepted dump of kind DUMP writes the low five bits of its epoch into EL, except an invalid dump that would initialize the slot.

Discriminators
--------------

PLL
  ep = angle of V(PN.I << 2, PN.Q << 2), in 2^-20 cycle, two-quadrant (within about ±2^18).

Ambiguity count
  The count applies on a TRACK dump when the profile's AMBIGUITY bit is set and n is 4 ms or more. Otherwise K is 0 and eU = ep.
  The count follows the thesis (section 6.3.1.2, expression 6.3) with the known carrier step of the integration removed from the difference.
  With s = S2 (the step that took effect at the start of the integration that ended), D_a = ep - EP + 16 s and K = sat_6(K - ((D_a + 2^18) >>> 19)).
  The phase error is eU = K 2^19 + ep (2^-20 cycle).

FLL
  The cross and dot products of the previous and the current normalized prompt are
  cross = PP.I PN.Q - PP.Q PN.I and dot = PP.I PN.I + PP.Q PN.Q.
  With a the angle of V(dot >>> 14, cross >>> 14), the FLL discriminator is DF = a' + 16 S2, in 2^-20 cycle per integration.
  It is the frequency error measured between the centres of the two integrations, and the carrier step between them is added back.
  Normally a' = a, which is two-quadrant and blind to a data or meander transition between the two dumps, but limited to a quarter cycle per integration (250 Hz at 1 ms).
  The range is extended on a dump with n = 1 while the slot's pulled-in flag H is clear: if dot >>> 14 is negative and both a and the slot's previous DF are 2^17 (an eighth cycle) or more in magnitude, a' is the four-quadrant angle, a - 2^19 for a > 0 and a + 2^19 otherwise.
  This gives three eighths of a cycle per integration (375 Hz at 1 ms) in pull-in.
  A transition in a pair then reads half a cycle off when the error is above an eighth of a cycle, which the FLL averages, and it reads correctly below, where the loop locks.
  Near lock a single noisy reading beyond an eighth of a cycle is common at 35 dB-Hz, and two in a row are rare, so the previous DF keeps transitions from kicking a loop that is about to lock.

FLL hand-off
  On a dump with n = 1 the FLL terms (g1 and g2) are taken as 0 while H is set, so the PLL alone holds a slot that has locked at 1 ms.
  H is set by a dump that leaves the slot locked (phase and power lock) when the slot's previous dump had left it locked and V was 4 or more before the dump, and it is cleared by the initializing dump and by every dump that leaves the lost flag set.
  It is updated with the lock flags, and the dump that sets it already runs its FLL terms.
  The FLL's noise at 1 ms and 35 dB-Hz (about 90 Hz rms per reading) would otherwise move the carrier by several hertz rms and slip the PLL, and the phase-lock flag alone flickers at that level, so the hand-off is held until the loss timer declares a loss.
  At 5 ms and more the FLL always runs with its profile.

DLL
  With mE and mL the magnitudes of V(EN.I << 2, EN.Q << 2) and V(LN.I << 2, LN.Q << 2), theta = angle of V(mE >>> 2, mL >>> 2) and y the y result of R(19898, 0, 2 theta - 2^18), the DLL discriminator is DD = -y.
  This is 2^15 (|E|^2 - |L|^2) / (|E|^2 + |L|^2), normalized by the CORDIC without a divider (19898 is 2^15 divided by the CORDIC gain).
  If EN and LN are all zero, DD = 0.
  A positive DD means the received code is ahead of the prompt, so the code rate goes up.

Filters
-------

The coefficients come from the profile that the dump carries (``dump.profile``), so they change together with ``int_len`` on the first integration of a new mode.
With k1 to k3 the profile's PLL_K, f1 and f2 its FLL_K and kd its DLL_K, all unsigned 32-bit:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Rule
   * - t3
     - (k3 eU) >>> 16 if PLL_ORDER is 3, else 0
   * - g2
     - (f2 DF) >>> 16 if FLL is set and the hand-off (above) does not apply, else 0
   * - A
     - sat_50(A + t3 + g2)
   * - g1
     - (f1 DF) >>> 16 if FLL is set and the hand-off (above) does not apply, else 0
   * - F
     - sat_50(F + ((k2 eU) >>> 16) + g1 + n A), with the new A, on F as the aiding rules leave it
   * - s
     - sat_16((k1 eU) >>> 28), the carrier step, 2^-16 cycle
   * - carrier rate
     - rc = sat_32(sat_32(F >>> (16 + b)) + aid), with aid from the inertial aiding section (0 on a dump that computes none)
   * - aiding
     - a = (AID (rc - R0)) >>> 24, in 2^-48 chip per band sample, on the aided rc
   * - DLL term
     - t = (kd DD) >>> (8 + b), same unit
   * - DLL integrator
     - W = sat_32(W + ((kd DD) >>> (18 + b)))
   * - code rate
     - c = (C0 << 16) + a + t + W with the new W, and the committed rate is c >>> 16 clamped to 0 to 2^32 - 1
   * - code fraction
     - f = c mod 2^16, or 0 if the rate was clamped
   * - code step
     - with m = 10,000 (1 + b) ``setting.int_len`` band samples and P = RC + f m, the code step is P >>> 33 (2^-15 chip) and RC becomes P mod 2^33

A is per ms, so F moves by n A for the n ms that passed since the slot's previous dump.
The code rate keeps 16 bits below the NCO's 2^-32 chip per band sample.
The fraction that the NCO cannot take is committed as a code step for the next integration, and what is left below 2^-15 chip is carried in RC.
W integrates 2^-10 of the DLL term per integration. It absorbs the difference between the true code rate and C0 plus the aiding, which C0's quantization alone makes up to one NCO step, so the noiseless steady-state code error goes to zero instead of settling at that difference over the DLL gain.
The carrier drives the code through the aiding.
AID is the code-to-carrier frequency ratio times 2^40, round(2^40 / 1540) for GPS and round(2^40 x 0.511 / (1602 + 0.5625 k)) for GLONASS channel k (the slot's ``fdma``), the ratio of the channel's code rate (0.511 MHz) to its carrier (1602 + 0.5625 k MHz).
The same formula gives the values for k = -8 and k = +7, which the 4-bit field can hold although the band plan stops at -7 and +6:

.. list-table::
   :header-rows: 1

   * - Channel
     - AID
   * - GPS
     - 713968589
   * - k = -7 to -1
     - 351582270, 351458561, 351334938, 351211403, 351087954, 350964592, 350841317
   * - k = 0 to 6
     - 350718128, 350595026, 350472010, 350349081, 350226238, 350103480, 349980809
   * - k = -8 and +7 (outside the band plan)
     - 351706067, 349858224

Coefficients from bandwidths
----------------------------

The filter is designed in the discrete domain for the two-integration delay, after the thesis (section 6.3.1.1).
Per integration of T seconds, with e the phase error and d the frequency error in cycles per integration, the loop is a += kappa3 e + phi2 d, u += kappa2 e + phi1 d + a, step = kappa1 e, where u is the frequency in cycles per integration and a its change per integration.
The register A holds a per ms, which adds a second 1/T(ms) to the gains of A.
The step and u computed from integration n apply from the start of integration n + 2.
The closed-loop characteristic polynomial of the PLL is

2 z (z - 1)^3 + (z + 1)(kappa2 (z - 1) + kappa3 z) + 2 kappa1 (z - 1)^2.

Its roots sum to 3, so we place a triple root at rho and the fourth falls at 3 - 3 rho.
Matching coefficients gives, with q = 3 - 3 rho, c2 = 6 rho (rho + q), c1 = -2 rho^2 (rho + 3 q) and c0 = 2 rho^3 q:

kappa1 = (c2 + c0 - c1 - 8) / 8, kappa2 = 2 kappa1 - c0, kappa3 = c1 + 2 + 4 kappa1.

For the second-order PLL (kappa3 = 0) the polynomial is 2 z (z - 1)^2 + (z + 1) kappa2 + 2 kappa1 (z - 1), with a double root at rho and the third at q = 2 - 2 rho:

kappa2 = rho^2 + 2 rho q - 1 - rho^2 q, kappa1 = (kappa2 + 2 rho^2 q) / 2.

The FLL is one order below the PLL.
With the third-order PLL the FLL is second order: it alone gives 2 z^2 (z - 1)^2 + (z + 1)((phi1 + phi2) z - phi1), and phi1 and phi2 put a double root at rho by solving the two linear equations P(rho) = 0 and P'(rho) = 0.
With the second-order PLL the FLL is first order (phi2 = 0, so A stays 0): it alone gives (z - 1)(2 z^3 - 2 z^2 + phi1 (z + 1)), and phi1 = 2 rho^2 (1 - rho) / (1 + rho) puts a root at rho.
A second-order FLL on a second-order PLL winds A up during pull-in, and the PLL then works A off through a slow root (0.9953 per ms for 15 Hz and 8 Hz at 1 ms), which holds a static phase error of up to a quarter cycle and keeps the loop out of phase lock for hundreds of ms.
The root follows from the noise bandwidth Bn as rho = exp(-Bn T / beta), with beta = 1.04 for the third-order PLL, 0.625 for the second-order PLL and the second-order FLL, and 0.25 for the first-order FLL (the small-BnT limits of Bn T / -ln rho for these root patterns).
The achieved bandwidth grows above the nominal one as Bn T grows: the dynamic profile below (30 Hz at 5 ms) has 36.2 Hz, from the closed-loop impulse response.
The registers are

PLL_K1 = round(kappa1 2^24), PLL_K2 = round(kappa2 2^44 / N), PLL_K3 = round(kappa3 2^44 / (N T(ms))), FLL_K1 = round(phi1 2^44 / N), FLL_K2 = round(phi2 2^44 / (N T(ms))), DLL_K1 = round(4 Bn_DLL T (1 - dt) / 2 x 2^41 / N),

where N = 10,000 T (ms) and dt is the tap offset in chips (DD is about 2^16 tau / (1 - dt) for a code error of tau chips).
With kappa_d = 4 Bn_DLL T the code loop is z^2 (z - 1)^2 + kappa_d (z - 1) + 2^-10 kappa_d z, whose slow root (about 1 - 2^-10 per integration) is the settling of W.
The script ``dv/unit/loop/loop_coeffs.py`` evaluates these formulas and checks the roots of the combined carrier loop and of the code loop.

.. list-table::
   :header-rows: 1

   * - Profile
     - Pull-in
     - Dynamic
     - Aided
   * - Integration
     - 1 ms
     - 5 ms, bit-aligned
     - 10 ms, bit-aligned
   * - LOOP_CTRL
     - order 2, FLL, no ambiguity count (0x0A)
     - order 3, FLL, ambiguity count (0x0F)
     - order 3, no FLL, ambiguity count (0x07)
   * - Bandwidths PLL, FLL, DLL
     - 15, 10, 4 Hz
     - 30, 2, 0.5 Hz
     - 5, none, 0.5 Hz
   * - PLL_K1, K2, K3
     - 762921, 942405, 0
     - 4658893, 11457992, 101799
     - 2092615, 993833, 1563
   * - FLL order, FLL_K1, K2
     - first, 64949878, 0
     - second, 10687488, 16888
     - none, 0, 0
   * - DLL_K1 (spacing 4, 1/2 chip)
     - 879609
     - 109951
     - 109951
   * - LOCK THRESHOLD
     - 6656 (26 dB-Hz)
     - 6656 (26 dB-Hz)
     - 6656 (26 dB-Hz)
   * - LOSS_TIME
     - 100 ms
     - 500 ms
     - 500 ms
   * - Largest closed-loop root, carrier and code
     - 0.9570, 0.99896
     - 0.9496, 0.99890
     - 0.9531, 0.99897

The pull-in profile must take a slot armed from a search result into phase and power lock.
Its pull-in range is a carrier offset of at least half a search bin (250 Hz), either sign, together with a code offset of half a chip, at 35 dB-Hz and above.
Its pull-in time is 800 ms: by then the slot has phase and power lock, and from then on it declares no loss and its carrier slips no half cycle.
The FLL's extended range at 1 ms covers the carrier offset, and the DLL's discriminator is linear over the half chip.
The DLL at 4 Hz takes most of the time, because the prompt is halved at half a chip and phase lock needs it near full.
The pull-in campaign of ``make loop-targets`` measures both from 250 Hz and 300 Hz.

The aided profile is meant for a slot whose aiding is enabled and fresh, so its PLL tracks only what the aiding leaves, and it is sized for a slot at 30 dB-Hz through a 10 g step with aiding of 1 Hz rms error and 10 ms latency:

* The aiding carries the step's Doppler and its rate, so the loop sees the step only for the latency, when the missing rate (515 Hz/s on GPS L1) builds a frequency error of about 5 Hz, or 0.03 cycle of phase, before the next message removes it.
* A message error of 1 Hz rms that changes from commit to commit adds a random walk of 0.01 cycle rms per 10 ms integration, which a 5 Hz loop holds to about 0.02 cycle rms.
* The thermal jitter of a 5 Hz Costas loop at 30 dB-Hz is about 0.012 cycle rms at 10 ms, where C/N0 T is 10, against about 0.03 cycle for the dynamic profile at 5 ms, so the PLL stays far inside its quarter cycle with the ambiguity count keeping the cycle.
* The FLL is left off, because at 30 dB-Hz its noise would exceed what the aiding leaves for it, and the third-order PLL already removes a constant error of the aiding's rate.
* 10 ms is bit-aligned on GPS and on the GLONASS meander, and halves the Costas squaring loss against 5 ms at 30 dB-Hz.

A slot whose aiding goes stale keeps the last aided rate in F, and the narrow PLL then has only its own third order against the dynamics, so an aided slot that may lose its aiding for long should be moved to the dynamic profile.

Commit
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - slot, generation
     - the dump's
   * - rate_a.carr_rate
     - rc
   * - rate_a.code_rate
     - the code rate above
   * - rate_b.target
     - dump epoch + ``setting.int_len`` (mod 2^32)
   * - rate_b.carr_step
     - s (the step from the first dump, or 0 on a PRIME dump)
   * - rate_b.code_step
     - the code step above

A commit is made for an accepted dump of kind DUMP without the invalid flag and without ``short_int`` whose ``setting.rate_hw`` is set.
A short dump commits nothing, because the commit of the slot's previous dump targets an epoch after it and would still be pending in the scheduler, which refuses the commit.
The unit has at most one commit outstanding and waits for its response before it offers the next.
A refused response increments the slot's 8-bit REFUSED count, which saturates at 255.
A late update is the scheduler's outcome (tracking section) and is not seen here.

First dump and the stages
-------------------------

The dump that initializes a slot (stage EMPTY, a newer generation or the clone's first dump) does the following, and nothing else.

* F = R << (16 + b) with R the dump's carrier rate and A = 0, or the cloned F and A, and then the aiding rules on this F.
* C0 and R0 take the dump's code and carrier rates.
* PP = PN, EP = ep, K = 0, S2 = 0, S1 = s, with s = ep >>> 4 the prompt's argument as a carrier step (ep from V(PN.I << 2, PN.Q << 2) as in the PLL rule).
* The averages, V, HS, CN0, PH, G, PM, the lock flags and the timer are set as the lock-detector rules state, NL = 0, and the stage becomes PRIME.
* W = 0, RC = 0 and t = 0, and W takes no increment on this dump, so c = (C0 << 16) + a.
* The window shows eU = ep, DF = 0 and this dump's DD.
* The commit carries F, the code rate and code step from c, and the step s.

A PRIME dump still carries the error from before the first step, so the PLL and FLL terms (t3, g2, k2 eU and g1) are taken as 0, K stays 0 and its commit's step is 0.
F still adds n A, and the PRIME commit carries that new F.
The DLL with W and RC, the lock detectors and C/N0 run, and the stage becomes TRACK.
A TRACK dump runs everything.
A short dump runs the discriminators, the lock detectors and C/N0 with its n, takes the PLL and FLL terms as 0 and adds n A to F, and holds W and RC. It commits nothing and its stage rules are those of its stage.
A slot whose ``rate_hw`` is clear runs the same rules, except that F, A, W and RC are held after its initializing dump.
S1 takes the carrier step of this dump's commit, or 0 if it makes none.
After every accepted dump PP = PN, EP = ep, PS = shP, and S2 takes S1 before S1 takes its new value. NL follows the pair rule of the lock detectors.

Lock detectors and C/N0
-----------------------

Both lock detectors average per-dump values that do not grow with the signal, so their response to a loss of the signal does not depend on the C/N0 held before it.
The phase-lock detector averages the magnitude of the prompt's angle, and the power-lock detector averages this dump's C/N0 against the threshold in dB, clamped to a few dB on either side.
Their weights are set per length, so that both settle within about 16 to 40 ms.
The C/N0 reading uses two estimators over the same pairs of consecutive dumps.
The coherent one is the lag-one estimator of the narrowband and wideband powers, which is unbiased at low C/N0 T while the phase changes little from dump to dump.
The amplitude one uses only the magnitudes of the prompt, so the loop's phase changes between dumps do not reach it, and it is taken wherever it reads C/N0 T of 4 or more.

Pairs and restarts
~~~~~~~~~~~~~~~~~~

The estimators compare each dump with the slot's previous one, which is only meaningful while both have the same length and the same phase reference.
A dump has a pair when the slot's stage is TRACK before the dump and n = NL.
The initializing dump and the PRIME dump write NL = 0, and every other accepted dump of kind DUMP without the invalid flag writes NL = n.
The first TRACK dump, whose integration is the first with the first carrier step applied, therefore has no pair, and neither has a dump whose length differs from the previous one (a mode change or a short dump) or the first dump after a clone.

A dump without a pair leaves PC, PD, AP, AV, HS, G and CN0 unchanged and sets V = 0, so the next dump with a pair restarts the averages.
A dump with a pair updates each of the four averages X (PC, PD, AP, AV) from its value x as X = X + ((x - X) >>> w), computed on at least 59 bits, with w = floor(log2(V + 1)) up to 5, and then sets V = min(V + 1, 31).
The first pair after a restart thus replaces the averages, and the weight follows 1 / (V + 1) in powers of two (1, 1/2, 1/2, 1/4 four times, 1/8 eight times, 1/16 sixteen times) down to the steady 1/32 from the 32nd pair.
The averages are then close to plain means of the pairs since the restart, so no early pair holds more than its share.
A weight that halved on every pair would leave the first two pairs about a tenth of the average each 40 pairs later, so a restart would hold a few early pairs, and any transient in them, for tens of dumps.
It then sets HS = 1 if PC > 2 PD (PC taken as signed) and HS = 0 otherwise, and computes CN0 and the power-lock value below from the new averages.

The initializing dump sets PC = PD = AP = AV = 0, V = 0, HS = 0, CN0 = 0, PH = 2^17, G = -1, PM = mP and clears the lock flags and the timer.
G starts just short of power lock, so that the first dump on which it moves can set it, and a new slot locks within a few dumps.

Per-dump values
~~~~~~~~~~~~~~~

The prompt's magnitude is mP = x >>> 3 (16 bits, unsigned), with x the magnitude result of the vectoring V(PN.I << 2, PN.Q << 2) of the PLL rule.
The CORDIC gain is not removed, because it cancels in every ratio below.
After every accepted dump of kind DUMP without the invalid flag, PM = mP.

The coherent pair is as before.
With dot from the FLL rule and PS the prompt shift of the slot's previous dump, c = s dot, where s is the sign of dot (so c = |dot|) when n is 5 or more or HS is set before the dump, and s = 1 otherwise.
Then x_C = c << (shP + PS) (57 bits, signed), DI = (PN.I << shP) - s (PP.I << PS), DQ = (PN.Q << shP) - s (PP.Q << PS) and x_D = (DI^2 + DQ^2) >> 1 (57 bits).

The amplitude pair is x_A = (mP PM) << (shP + PS) and x_V = DA^2 >> 1 with DA = (mP << shP) - (PM << PS) (57 bits each, unsigned).
For a prompt of amplitude A with noise of variance sigma^2 in each component, and C/N0 T = q = A^2 / (2 sigma^2), AP tends to the square of the mean magnitude and AV to the variance of the magnitude.
At high q these are A^2 and sigma^2, and for noise alone they are (pi / 2) sigma^2 and (2 - pi / 2) sigma^2.
The ratio AP / (2 AV) tends to q + 0.75, so we take q = (AP - 1.5 AV) / (2 AV), which reads 0.17 dB high at q = 4, 0.07 dB at q = 6 and less above.

C/N0
~~~~

LOG(x) = 256 p + m for x >= 1, with p the index of the leading one of x and m the eight bits below it (filled with zeros below bit 0).
LT(n) = round(256 log2(1000 / n)) for the actual length n from 1 to 20 (a length outside that range takes LT(1)):

2551, 2295, 2145, 2039, 1957, 1889, 1833, 1783, 1740, 1701, 1666, 1633, 1604, 1577, 1551, 1527, 1505, 1484, 1464, 1445.

On a dump with a pair, from the averages after its update:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Quantity
     - Rule
   * - SA
     - AP - AV - (AV >> 1), signed
   * - L_A, amplitude
     - LOG(SA) - LOG(AV) - 256, valid if SA > 0 and AV > 0
   * - L_C, coherent
     - LOG(PC) - LOG(PD), valid if PC > 0 and PD > 0
   * - selection
     - amplitude if L_A is valid and L_A >= 512 (q of 4 or more), otherwise coherent
   * - L
     - L_A or L_C as selected; CN0 = 0 if the selected one is not valid
   * - CN0
     - clamp of (3083 (L + LT(n))) >>> 10 to 0 to 65535, in 2^-8 dB-Hz

The coherent estimator is the narrowband-wideband ratio over a span of two dumps.
PC tends to A^2, because the noise of two dumps is independent, and PD to 2 sigma^2, because the signal cancels in the change, so PC / PD = q.
Noise alone gives the signed correlation a mean of zero, so its reading stays far below every threshold, and at 1 ms and 25 dB-Hz (q = 0.32) it has no bias.
With the sign of each pair (from 5 ms on, or above q = 2) noise alone reads 1 / T (23 dB-Hz at 5 ms, 17 dB-Hz at 20 ms).
A change of delta rad rms in the phase from dump to dump moves about delta^2 A^2 / 2 from PC into PD, which at 20 ms and 30 dB-Hz in the closed loop takes the coherent reading 8 dB low.
The amplitude estimator does not see that change, but it reads 1.9 dB high at q = 1 and 1.08 for noise alone, so it is taken only from q = 4 on.
Noise alone thus reads far below 4 on the amplitude estimator on average, and the coherent estimator gives the noise reading at every length.

Power lock
~~~~~~~~~~

The power-lock value G (13 bits, signed, -2048 to 1024) is updated on a dump with a pair whose V was 2 or more before the dump, and is otherwise unchanged.
With the selection of the same dump:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Quantity
     - Rule
   * - y, r (amplitude)
     - y = x_A - (AV << 2) + (AV >> 2), signed, and r = LOG(y) - LOG(AV) - 256
   * - y, r (coherent)
     - y = x_C and r = LOG(y) - LOG(PD)
   * - c
     - (3083 (r + LT(n))) >>> 10, signed, the dump's own C/N0 in 2^-8 dB-Hz, if y > 0 (and the average in the divisor is not 0)
   * - g
     - clamp of c - LOCK THRESHOLD to -2048 to 1024, or -2048 if y <= 0 or the divisor is 0
   * - G
     - G + ((g - G) >>> WG(n))

Power lock holds when G >= 0.
The amplitude value takes 3.75 AV off the product, a little more than noise alone gives, so noise alone puts y below zero on about half the dumps instead of reading C/N0 T near 1.
The clamp holds G within 8 dB below and 4 dB above the threshold, so after a loss G falls through zero within a fixed number of dumps whatever the C/N0 was.

Phase lock
~~~~~~~~~~

The phase-lock value PH (19 bits, unsigned, in 2^-20 cycle) averages u = |ep|, the magnitude of this dump's two-quadrant prompt angle.
It is updated on every accepted dump of kind DUMP without the invalid flag except the initializing one, as PH = PH + ((u - PH) >>> WP(n)).
Phase lock holds when PH < PT(n) and power lock holds, because a slot without power lock has no carrier to hold.
A prompt locked in phase reads u near 0, and noise alone reads u uniform over a quarter cycle, with a mean of 2^17 (an eighth of a cycle).

.. list-table::
   :header-rows: 1

   * - Actual length n
     - WP(n)
     - WG(n)
     - PT(n)
   * - 1
     - 4
     - 4
     - 98304 (3/32 cycle)
   * - 2, 3
     - 3
     - 3
     - 98304
   * - 4 to 7
     - 2
     - 2
     - 65536 (1/16 cycle)
   * - 8 and more
     - 0
     - 1
     - 65536

From 8 ms on, PH is the decision of a single dump.
Noise alone passes it on one dump in four, and more often on a GLONASS slot whose split-bit combining favours I, so it is the power-lock condition that clears phase lock after a loss at these lengths.

Loss timer and lost flag
~~~~~~~~~~~~~~~~~~~~~~~~

The slot is locked when both flags hold, that is when phase lock holds.
The loss timer clears while the slot is locked and otherwise adds n (saturating at 65535).
When it reaches LOSS_TIME (not 0) and the lost flag is clear, the lost flag and the slot's sticky LOST bit are set and ``lock_lost_o`` pulses once, in the cycle after the dump's state write-back.
The lost flag clears when the slot is locked again. The slot keeps running throughout.
The lock flags, PH and the timer update on every accepted dump of kind DUMP without the invalid flag, except the one that initializes the slot, and H follows them as the FLL hand-off rule states.

Loss of lock is the lost flag.
The phase-lock flag alone may drop during a dynamic transient that the loop rides out, because the Costas detector sees the error only within a quarter cycle while the ambiguity count keeps the cycle.
A profile keeps lock across an event when the lost flag stays clear and the carrier slips no half cycle, so LOSS_TIME must be longer than the phase-lock dropout of the largest event the profile is meant for.
For the dynamic profile a 10 g step gives a peak carrier error of 0.34 cycle and 260 ms without phase lock in the noiseless run of ``make test-one TEST=unit_loop``, with no slip.
Its LOSS_TIME of 500 ms leaves margin above that dropout and still reports a real loss half a second after the slot stops counting as locked.
The worked LOCK THRESHOLD is 26 dB-Hz, written as 26 x 256 = 6656.
It lies 9 dB below the 35 dB-Hz floor, which covers the 2 dB of the estimate and the spread of single readings.

Requirements
~~~~~~~~~~~~

* The mean C/N0 reading lies within 2 dB of the truth from 25 to 50 dB-Hz at 1, 5, 10 and 20 ms, both systems, in the closed loop.
* Noise alone reads under the LOCK THRESHOLD on average at every length.
* Phase lock holds on at least 90 % of the dumps from 35 dB-Hz.
* From any C/N0 held before between 25 and 50 dB-Hz, both flags clear within 100 ms plus two dumps of a loss of the signal at 1, 5, 10 and 20 ms, so the lost flag is set within LOSS_TIME plus that.
* The 10 g step at 35 dB-Hz on the dynamic profile never sets the lost flag.
* The reading lies within 2 dB of the truth 40 dumps after phase lock at every length.

The C/N0, noise-only, phase-lock share, loss-time, step and 40-dump campaigns of ``make loop-targets`` measure these against the signal generator's truth, and the figures are given in the README.

Slot window registers
---------------------

Word w is at offset 0x50 + 4w of the slot's window.
Words 8 to 15 answer with an error. A read or write of words 0 to 7 never does, and writes to read-only fields are ignored.

.. list-table::
   :header-rows: 1
   :widths: 8 18 10 12 52

   * - Word
     - Name
     - Type
     - Bits
     - Content
   * - 0
     - LOOP_LOCK
     - RO, W1C
     - 0, 1, 2, 3, 5:4, 31:16
     - phase lock, power lock, lost, sticky LOST (write 1 clears), stage, loss timer in ms
   * - 1
     - LOOP_CN0
     - RO
     - 15:0
     - C/N0 in 2^-8 dB-Hz
   * - 2
     - LOOP_PLL
     - RO
     - 31:0
     - eU, signed, 2^-20 cycle
   * - 3
     - LOOP_FLL
     - RO
     - 31:0
     - DF, signed, 2^-20 cycle per integration
   * - 4
     - LOOP_DLL
     - RO
     - 31:0
     - DD, signed, 2^-15
   * - 5
     - LOOP_AMB
     - RO
     - 5:0
     - ambiguity count K, signed
   * - 6
     - LOOP_AID
     - RW, RO
     - 0, 1, 2, 3, 15:8
     - ENABLE (write), VALID, APPLIED, STALE and the aiding generation, as the inertial aiding section gives them
   * - 7
     - LOOP_REFUSED
     - RO, WC
     - 7:0
     - refused commits, saturating, any write clears

Signed fields are sign-extended to 32 bits.
The sticky LOST bit and the REFUSED count clear only by reset or by the host, and are set by hardware with priority over a clear in the same cycle.
Each accepted request gets one response pulse two cycles after it is accepted. A write takes effect in the cycle of acceptance and its response carries zero data.
Requests wait (``reg_req_ready_o`` low) while the state of a dump or a clone is read or written, while a dump waits in its last cycle for a commit response, and during the clear after reset.

Timing
------

The schedule is fixed and does not depend on the data.
A model can use the two quantities below, which are exact.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Quantity
     - Cycles
     - Definition
   * - LOOP_DUMP_CYCLES
     - 73
     - cycles per dump from queue pop to state write-back, one dump after another (the budget is 400)
   * - LOOP_COMMIT_CYCLES
     - 74
     - from the cycle of a dump's transfer to the first cycle in which its commit is offered, for a unit that is idle with no commit outstanding and no clone event held
   * - AID_DRAIN_WAIT
     - 1
     - the most cycles in a row with ``aid_wr_ready_o`` low after the clear, while no dump waits in its last cycle for a commit response

Every output port is driven by a register.
The aiding takes its two products in cycles of the shared multiplier that the schedule left free, so it adds no cycle and both quantities are as they were without it.
The drain port's ready is low in exactly the cycles in which slot window requests wait, that is while the state RAM is read or written for a dump, a clone event or the clear after reset, and while a dump waits in its last cycle for a commit response.
A dump reads the state in the cycle after its queue pop and writes it back in its last cycle, and a clone event reads the source in its first cycle and writes the target in its third, so outside the clear these cycles never follow one another and a message waits at most AID_DRAIN_WAIT cycles, plus the wait of a dump for its commit response.
Dumps are served back to back. With the queue never empty, ready high and every response within 72 cycles, the k-th dump after the first offers its commit LOOP_COMMIT_CYCLES + k LOOP_DUMP_CYCLES cycles after the first dump's transfer.
A dump that commits and reaches its last cycle while the previous commit is still offered or waits for its response stays in its last cycle until the cycle after the response, and its time grows by those cycles.
A dump that makes no commit (a software slot, a status, invalid or short dump, or a discarded dump) always takes LOOP_DUMP_CYCLES cycles.
A commit is held until ready.
A clone event is served in 3 cycles after the dump in progress (4 cycles per held event, one idle cycle between), and the next dump starts in the cycle after.

.. list-table::
   :header-rows: 1

   * - Measured by ``make test-one TEST=unit_loop``
     - Cycles
   * - Gap between commits, 48 slots at 1 ms without backpressure
     - 73, every gap
   * - Commit offered after the transfer to an idle unit
     - 74
   * - Queue peak with 48 slots at 1 ms
     - 48 dumps
   * - State clear after reset
     - 48
