Slot scheduler
==============

lmk_sched keeps the context of the 48 tracking slots and hands it to the twelve engines on a fixed time-division schedule.
It counts rounds and phases, holds the lifecycle of every slot in flops, serves the host slot port, takes the per-round copy of the request numbers and scrubs the context memory.
The tracking rules it follows are given in the tracking path section (rounds and phases, request numbers and the copy cycle, slot lifecycle).
This section adds what is seen at the unit's ports.

Ports
-----

=====================  =====  ==================================================================
Port                   Dir    Meaning
=====================  =====  ==================================================================
clk_i, rst_ni          in     core clock, asynchronous active-low reset
glo_done_i             in     DFE 0 completed a GLONASS block (one-cycle pulse)
gps_newest_i           in     newest complete GPS block, used by the arm check and status
glo_newest_i           in     newest complete GLONASS block, used by the arm check and status
time_o                 out    round timing to the DFEs and engines
round_ahead_o          out    what the round timing does in the next cycle (see Round timing)
load_o[12]             out    slot context to each engine (one-cycle pulse)
store_i[12]            in     state words and lifecycle events from each engine
slot_req_i             in     host slot request, valid held until ready
slot_req_ready_o       out    the request is accepted in this cycle
slot_rsp_o             out    one-cycle pulse when the request has taken effect
slot_status_o[48]      out    lifecycle and sticky flags of every slot, from flops
slot_clear_i           in     clears sticky flags of one slot (write one to clear)
cfg_i                  in     scrubber enable and interval
status_o               out    newest blocks (one cycle after the inputs), init_done and the four saturating counters
init_done_o            out    context memory initialized
overrun_o              out    a GLONASS block was passed over (pulse)
double_error_o         out    at least one slot was faulted by a double-bit error (pulse)
late_o                 out    at least one late update was reported (pulse)
slot_stop_o            out    a slot stopped on a missed start or a lost resync (pulse)
slot_running_o[48]     out    slots in the running state
rate_commit_i          in     rate commit of the loops, valid held until ready
rate_commit_ready_o    out    the rate commit is taken in this cycle
rate_commit_rsp_o      out    one-cycle pulse per rate commit taken, refused flag
mode_commit_i          in     mode commit of bit synchronization, valid held until ready
mode_commit_ready_o    out    the mode commit is taken in this cycle
mode_commit_rsp_o      out    one-cycle pulse per mode commit taken, refused flag
commit_refused_o       out    a hardware commit was refused (one-cycle pulse)
clone_i                in     clone request with a one-cycle start
clone_status_o         out    busy, done, aborted and rejected
clone_event_o          out    the target's words are written (one-cycle pulse)
clone_end_o            out    the clone ended done, aborted or rejected (one-cycle pulse)
=====================  =====  ==================================================================

Reset and initialization
------------------------

Reset clears every control flop: all slots are idle with generation 0, request numbers, applied mirrors, the copy and all flags are zero, and the counters are zero.
The context memory is not reset.
From the first cycle after reset the scheduler writes the all-zero codeword (zero data, zero check bits) into the 32 words of all twelve banks in parallel, one address per cycle.
init_done_o rises on cycle 32 after reset and stays high.
slot_req_ready_o is low until then, so no slot request is accepted while the memory holds random data.
Rounds may run during the initialization, because no slot can be armed yet.

Round timing
------------

Round cycle 0 is the cycle after the one in which glo_done_i is high.
time_o carries the phase (round cycle div 64) and the cycle in the phase on every cycle, round_start on round cycle 0, and running from the first round on.
A round runs for 256 cycles.
A glo_done_i on round cycle 255 starts the next round directly.
A glo_done_i on cycles 0 to 254 of a running round waits, and the next round starts on the cycle after cycle 255.
Several pulses within one round start one round.

An overrun is counted for every GLONASS block that no round replays.
The rings take their newest block on round cycle 0, a block whose glo_done_i is high in that cycle included, so a glo_done_i is an overrun when no round cycle 0 has fallen from the cycle of the previous glo_done_i up to the cycle before this one.
A glo_done_i on cycle 0 of the round begun for a waiting block thus passes over that block, unless the waiting block's glo_done_i was on cycle 0 of the round before, which replayed it, and a second glo_done_i in a round passes over nothing when the first was on cycle 0.
overrun_o pulses on the cycle after the glo_done_i of an overrun, and the overrun counter increments.
Waiting alone is no overrun, so rounds that a strobe burst has shifted against the blocks run on back to back without one.

Between rounds time_o rests at phase 3, cycle 63 with round_start low.
Units must therefore act on a cycle value only when it follows the previous cycle of the round (or use round_start), because the resting value can last any number of cycles.
We would rather carry an explicit active bit in sched_time_t.

The rings drive their buses from registers, so they need the round timing one cycle ahead.
round_ahead_o gives it from flops, for everything but the glo_done_i of the current cycle:

=====  ===================================================================================
Bit    High in a cycle when
=====  ===================================================================================
open   a glo_done_i in this cycle starts a round in the next (no round runs, or this is round cycle 255)
due    a round starts in the next cycle whatever glo_done_i does (a waiting block and round cycle 255)
step   a round runs and this is not round cycle 255, so without a start time_o steps by one cycle
=====  ===================================================================================

A round starts in the next cycle exactly when due is high, or open and glo_done_i are high together.
Without a start, time_o steps by one cycle when step is high and holds otherwise.

Context memory
--------------

Each engine has its own bank of four slots (phases 0 to 3) of eight 72-bit words, 2,304 bits in flops behind the single-port RAM wrapper.
Slot s lives in bank s mod 12 at addresses 8 (s div 12) to 8 (s div 12) + 7, word w at address 8 (s div 12) + w.
A codeword holds the data in bits 63 to 0 and the check bits in bits 71 to 64.

The code is a (72,64) Hsiao code.
The column of data bit i is the i-th 8-bit value of weight 3 in ascending numerical order for i from 0 to 55 (0x07, 0x0B, 0x0D, 0x0E, 0x13 and so on), and the values of weight 5 in ascending order for i from 56 to 63 (0x1F, 0x2F, 0x37, 0x3B, 0x3D, 0x3E, 0x4F, 0x57).
Check bit j has column 1 << j.
Check bit j is the XOR of the data bits selected by row mask j:

=========  ====================  ===========
Check bit  Row mask (hex)        Data bits
=========  ====================  ===========
0          DF04225844B12CB7      28
1          EF0844A88952555B      28
2          F710893112649A6D      28
3          7B2111C22388E38E      27
4          BD421E043C0F03F0      27
5          3E83E007C00FFC00      26
6          C0FC0007FFF00000      23
7          00FFFFF800000000      21
=========  ====================  ===========

The syndrome is the stored check bits XOR the check bits recomputed from the stored data.

* A zero syndrome is a clean word.
* A syndrome equal to the column of data bit i flips data bit i, and one of weight 1 marks a check bit error. Both count as corrected.
* Any other nonzero syndrome (even weight, or odd weight matching no column) is uncorrectable.

The decoded data of an uncorrectable word is the raw stored data.

Port schedule
-------------

Every bank has one port, used by at most one access per cycle.
The load of the next slot uses fixed cycles, and the other clients take the free cycles in this order of priority:

1. Initialization writes (first 32 cycles after reset).
2. Load reads, on cycles 2 to 9 of every phase of a running round.
3. The second and third cycle of a shared access in progress.
4. Write-back of words that the load corrected.
5. Store drain, one state word a cycle.
6. A new shared access (host or scrubber), from cycle 11 to cycle 63 of a phase.

A shared access (read, corrected write-back or host merge) takes three consecutive port cycles and nothing else reaches the bank in between, so it is atomic.
It starts no earlier than cycle 11 and no later than cycle 63, so it always ends before the next load read on cycle 2.
It also waits while a load write-back or a store drain is pending.
A shared access ends within 48 cycles of the cycle in which its request reaches the bank, as long as every engine stores only a slot it holds and only after its previous store has drained.
A shared access may start in the cycle a store arrives, and that store's drain follows the access.
The host and the scrubber have one shared access between them, and its owner keeps it until it ends.
Only the owner sees the end of its access: a request waiting behind the other agent's access is not answered by it, and reaches the bank after it.
A plain write (commit or arm) takes one port cycle.

Load
----

In phase p each bank loads the slot of phase p + 1 (phase 0 of the next round in phase 3).
On cycle 2 the scheduler decides whether the slot is loaded at all: it is loaded when it is armed or running, or when it is faulted with a fault report due.
Idle slots and faulted slots whose report has been sent are neither read nor loaded, and load_o stays low for them.
The eight words are read on cycles 2 to 9, decoded and corrected, and load_o is a one-cycle pulse on cycle 12 (LOAD_CYCLE) with these fields:

================  ==============================================================
Field             Value
================  ==============================================================
slot              12 (p + 1 mod 4) + engine
state             lifecycle state, or faulted if this load found a double error
disable_req       the slot's disable request
fault_report      the slot faulted since its last load, sent once
rate_req          rate request number from the last copy
mode_req          mode request number from the last copy
generation        the slot's generation
ctx               the eight decoded and corrected words (PARAM in bits 63 to 0)
================  ==============================================================

A word with a single-bit error is delivered corrected, written back in the first free cycles from cycle 10 on, and counted.
A double-bit error faults the slot, and the same load carries state faulted with fault_report set.
The fault report is cleared by the load that carries it.

The engine must answer every load with exactly one store for the same slot, with write clear when it has nothing to write back (a faulted slot, a disable or a missed start).
We expect the store after the slot's block, between cycle 32 of the slot's phase and cycle 11 of the next phase.
The scheduler accepts a store on any cycle, as long as the previous store of the same engine has drained, which takes at most 23 cycles.
The slot is held by its engine from the load until the store is accepted.

Store
-----

A store is accepted on the cycle in which store_i.valid is high.
With write set, and unless the slot is faulted by then, the four state words (CARR, RATES, CODE, CTRL in that order) are drained into the bank in the next free cycles.
A store for a faulted slot writes nothing, because the host may already be rewriting the words.
The events update the lifecycle on the same edge, and they are ignored unless the slot is armed or running:

==============  ==============================================================
Event           Effect
==============  ==============================================================
started         state running
stopped         state idle, disable request cleared
start_missed    state idle, start_missed flag, slot_stop_o
resync_lost     state faulted, resync flag, slot_stop_o (the engine writes its own record)
rate_applied    rate applied mirror takes the request number
mode_applied    mode applied mirror takes the request number
rate_late       as rate_applied, plus rate_late flag, late counter, late_o
mode_late       as mode_applied, plus mode_late flag, late counter, late_o
skipped         no effect here
==============  ==============================================================

A channel is pending while its request number differs from its applied mirror.

Request numbers and the copy
----------------------------

A commit toggles the channel's request number on the same clock edge that raises slot_rsp_o.valid.
The copy register of all 96 request numbers loads on the edge that ends round cycle 189.
A commit whose response pulse is on cycle 189 or earlier is therefore in the copy, and one whose response is on cycle 190 or later is not.
With the register block raising BVALID on the cycle after the response, this is the rule of the tracking path section: included when BVALID is first asserted on cycle 190 or earlier.
Every load from cycle 204 of round r (phase 0 slots of round r + 1) to cycle 140 of round r + 1 (phase 3 slots) uses the copy taken in round r.
An accepted arm clears the slot's request numbers, applied mirrors and copy bits on the same edge.

Host slot port
--------------

The port takes one request at a time.
slot_req_ready_o leaves a flop, and so do the commit readies.
The sequencer grants one requester at a time: in a cycle in which it is free, will stay free and init_done_o is high, it grants the first waiting requester in the turn (see "Hardware commits"), and that requester's ready is high in the next cycle.
Because the valid is held until ready, the request is taken in that cycle, so a request that meets a free port is taken in the cycle after its valid rises.
The response is a one-cycle pulse at least four and at most 788 cycles later.
Its latency varies with the bank schedule, and it carries error for a refused or invalid request.
A slot number of 48 or more answers error with no effect.

READ
  Reads the word and returns its lower (hi clear) or upper half in rdata.
  A single-bit error is corrected, written back and counted, except in a state word of a held slot, which the engine's store rewrites anyway.
  An uncorrectable word answers error and faults the slot.
  Any word of any slot can be read in any state.

WRITE
  Writes words 0 to 4 of an idle or faulted slot by read, merge of the byte strobes into the selected half, and write with new check bits.
  Any other word or state answers error.
  A double-bit error found by the read faults the slot (if it is not faulted yet), and the merge still goes to memory, so that two half writes repair the word.

ARM
  Refused (error and refused flag) unless the slot is idle, or faulted with its fault report sent.
  Otherwise it reads PARAM and CTRL, then writes zero into RATE_A, RATE_B and MODE, and checks the rules of the arming paragraph of the tracking path section.
  The start block is compared with gps_newest_i or glo_newest_i (by band) as seen two cycles before the response, as start_block - newest >= 2 in signed 16-bit arithmetic.
  An uncorrectable PARAM or CTRL word refuses the arm and faults the slot.
  An accepted arm increments the generation, clears the request numbers, applied mirrors, copy bits and disable request, takes rate_hw and mode_hw from PARAM into flops, and sets the slot armed.
  Note that a refused arm of an idle or faulted slot has still cleared its shadow words.

DISABLE
  Sets the disable request of an armed or running slot.
  The next load carries it, the engine answers stopped, and the slot returns to idle.
  A disable of an idle or faulted slot does nothing and answers without error.

COMMIT_RATE, COMMIT_MODE
  Refused (error and refused flag) if the slot is neither armed nor running, if the channel is pending, or if the channel's owner flop (rate_hw or mode_hw, taken at arm) is set.
  Otherwise RATE_A and RATE_B (or MODE) are written from the staging fields of the request, and the request number toggles with the response.
  The words are written one port cycle each, so a load that reads them between the first write and the response can carry the words written so far. The engine still applies nothing of the commit, because the load carries the request number copied before it toggles.

Hardware commits
----------------

The loops commit the rate channel and bit synchronization the mode channel of the slots they own.
The two commit ports and the host slot port are served by the same request sequencer, one request at a time.
When more than one waits, the sequencer takes them in turn (host, rate, mode, clone, then host again), and the order is not part of the specification.
A port's ready is high for one cycle when the sequencer has granted it (see "Host slot port"), so a commit is taken at the earliest in the cycle after its valid rises, and in the cycle where its valid and ready are both high.
A commit is refused when any of these holds in the cycle after the one in which it is taken:

* the slot number is 48 or more,
* the generation in the commit differs from the slot's generation,
* the slot is neither armed nor running,
* the channel is pending,
* the channel is not hardware-owned (rate_hw or mode_hw, taken at arm, is clear).

An accepted rate commit writes RATE_A and RATE_B, and a mode commit writes MODE, like a host commit.
Every commit taken is answered by one response pulse on its own port, with refused set for a refused one.
An accepted commit toggles the request number on the edge that raises the response, so the copy at the end of round cycle 189 includes it when its response is high on cycle 189 or earlier.
A refused commit writes nothing, sets the slot's refused flag on the edge that raises the response (unless the slot number is 48 or more) and raises commit_refused_o in the same cycle as the response.
The response of an accepted commit comes at least four cycles after it is taken, and a refused one exactly four cycles after.
Every commit, from a hardware port or the host slot port, is answered within 200 cycles of the cycle in which it is taken.

Clone
-----

The clone follows the rules of the tracking path section.
It uses the request sequencer as a fourth requester, after the mode port in the turn, for one read of the source's PARAM word and one sequence of eight plain writes into the target, and it watches the source's stores.

Let t be the cycle in which clone_i.start is high.
A start while BUSY is high is ignored.
Otherwise the request is latched on the edge that ends cycle t, BUSY rises, and DONE, ABORTED and REJECTED clear.
The request checks use the slot states of cycle t + 1.
A rejected clone ends on the edge that ends cycle t + 1.
If the source is not running in cycle t + 1 the clone is aborted on the edge that ends it.
Otherwise, with c the first cycle from t + 2 on in which the source is not running, the clone is aborted on the edge that ends cycle c + 1, unless a store of the source accepted before cycle c is captured.

The capture takes the first store of the source accepted from cycle t + 2 on with write set and none of stopped, start_missed or resync_lost, which is not postponed under the tracking path rule.
The code length for the postponement comes from the band that the lifecycle took from PARAM when the source was armed or cloned.
The design decides on a store two cycles after accepting it, and a clone whose store is captured is unaffected by the source stopping afterwards.
The source's PARAM word is read through the sequencer while the clone waits, and if that read finds an uncorrectable word the source is faulted and the clone ends aborted on the edge that raises the read's response.

The target's eight words are then written in order PARAM, CARR, RATES, CODE, CTRL, RATE_A, RATE_B, MODE.
From the request until the clone ends the target is reserved, and a host ARM of it is refused.
A host WRITE of the target's words meanwhile may land before or after the clone's write of the same word.
On the edge that raises the response of the last write the target is armed and the clone ends done.
If the target is not idle, or is faulted with its fault record not yet written, on that cycle, it is not armed and the clone ends rejected instead, with the words already written.

A clone ends on one edge.
On that edge BUSY clears and exactly one of DONE, ABORTED and REJECTED rises, and clone_end_o is high for the following cycle.
The three flags hold until the next start.
For a done clone clone_event_o is high in the same cycle as clone_end_o, with the source, the target, the target's new generation and the frequency offset.
It is therefore high in the first cycle in which the target's status shows it armed, which is before the target's first load and at least one code epoch before its first dump.
When the source's phase comes late in the round the target's first load can follow the event by less than a round, because the target starts one block after the captured state.

Scrubber
--------

While cfg_i.scrub_enable is high the scrubber reads one word, corrects it and writes it back as one atomic shared access.
It walks all 384 words in slot order (word 0 to 7 of slot 0, then slot 1, up to slot 47) and starts again.
The next access is requested scrub_interval cycles after the previous one completed (an interval of 0 acts as 1), and it then waits for a free shared cycle of its bank.
The host and the scrubber take turns when both wait.
A state word (1 to 4) of a slot held by an engine is skipped and counts as visited, because its correction would race the engine's store.
A single-bit error is corrected and counted, and a double-bit error faults the slot.

Counters and events
-------------------

The four counters in status_o saturate at 65,535 and follow their events by three cycles.

=============  ===============================================================
Counter        Counts
=============  ===============================================================
corrected      corrected words found by loads, host reads or writes, arms and the scrubber
uncorrected    double-bit errors found on a slot that was not faulted yet
late           late events, rate and mode counted separately
overruns       GLONASS blocks passed over
=============  ===============================================================

A double-bit error found on a slot that is already faulted is not counted again, so uncorrected counts slots faulted by double errors.
double_error_o, late_o and slot_stop_o pulse one cycle after the event that causes them, once per cycle however many slots are involved.

Sticky flags of slot_status_o are set by the events above and cleared by slot_clear_i, whose mask follows slot_status_t order (start_missed in bit 5 down to resync in bit 0).
A flag set and cleared on the same cycle stays set.

Properties
----------

The following properties are written as concurrent assertions for simulation and, where marked, in the one-expression form for the formal flow.

* A load for slot s leaves only on cycle 12 of the phase before the slot's phase, from the slot's own engine (formal).
* A slot is loaded at most once per round, and every slot that is loadable on cycle 2 of the phase before its own is loaded on cycle 12 (formal).
* A store names a slot of its own engine (formal) and one that the engine holds.
* No shared access overlaps a load read, and nothing else reaches the bank during a shared access (formal).
* The end of a shared access reaches only the agent that owns it.
* No correction write-back by a read or scrub reaches a state word of a held slot (formal).
* Initialization writes one address per cycle and ends after 32 cycles.
* A fault report is pending only on a faulted slot (formal), and an applied or late event only arrives for a pending channel.
* Every commit taken is answered within 200 cycles, and every shared access ends within 48 cycles of reaching its bank (formal).
* Commits reach the lifecycle only for an armed or running slot and a free channel, host commits only for a host-owned channel and hardware commits only for a hardware-owned channel of the current generation.
* Each port's valid is held until its ready, and every commit taken is answered once on its own port.
* A clone arms its target only from rest, and a clone event comes only with a done clone.

Verification
------------

The unit testbench (dv/unit/sched) drives glo_done_i every 256 cycles, later moves it into the round so that every round starts late and then onto cycle 0 of the round begun for the waiting block, and adds pulses within single rounds.
It plays the twelve engines with a model that answers every load with a store, and drives host requests, both hardware commit ports and clone requests.
It checks every cycle of time_o, every load (timing, slot, lifecycle fields, copy bits and all eight words), every response and the status of all slots against its own model written from this section, and it checks the counters and the whole memory image at the end of each test.
Errors are planted in the bank flops through hierarchical references.
The tests cover initialization from a random state, host write and read round trips, each arm refusal, commit refusals, commits answered on round cycles 189 and 190, single-bit errors found by a load, a host read and the scrubber, double-bit faults with their report, disable, missed start, lost resync, late updates, the scrubber skipping held state words, host half writes to idle slots competing with a scrubber at a short interval, load write-backs and store drains in the same banks, shifted rounds with no overrun, and one or two overruns in a round, including a pulse on cycle 255 while another waits.
They also cover a pulse on cycle 0 of the round begun for a waiting block, pulses on cycle 0 of every following round, which pass over nothing because each round before replayed the waiting block, and second pulses, also on cycle 255, after a pulse on cycle 0.
For hardware commits they cover each refusal on both ports (generation, idle slot, pending channel, host-owned channel) and a slot number past 47 on the rate port, a host commit into an owned channel, the host and both ports requesting in the same cycle, and rate commits answered on round cycles 189 and 190 beside competing requests.
For the clone they cover every rejection, an idle source, capture at the next write-back, postponement by a pending epoch and by an advance that reaches the epoch exactly, a one-chip borrow and carry with the ms-in-bit wrapping, a source with behind set, a clone of a cloned GPS slot, the reserved target, a start while busy, a target with its fault record due, a source disabled or faulted before the capture, and the event's fields and timing.
They also start a clone of a GPS source after its load for a bus block that it has already processed, and check that the store of that repeated block, which carries the words as loaded, is the capture and gives the target's words and start block. The testbench prints and checks the number of such captures.
One case of the abort rule is not produced by the testbench: a source faulted, on the edge that accepts its store, by a read that began just before the store. The clone must then still capture that store, and nothing checks that it does.
