sd_btp: burst time plan
=======================

sd_btp owns the time base, runs the superframes, holds the two plan banks with their segment tables and carrier settings, converts each carrier's next plan entry into clock times, issues tickets with their fates, sends opening requests to the lanes and drives the feed and active bits of every carrier.
It follows Shelduck-BDM design, Clock reset and time, Plan and apertures, and Bursts tickets and records (Enables).
The unit is split into six modules.

.. list-table::
   :header-rows: 1

   * - module
     - content
   * - ``sd_btp_frame``
     - time base, superframe timer, bank decisions, switch request and lock, table of superframe starts
   * - ``sd_btp_time_add``
     - time base plus an offset, added as two 24-bit halves in consecutive clocks
   * - ``sd_btp_bank``
     - two plan RAMs (``sd_ram_sp``, 1024 x 46), the carrier settings of both banks in one RAM (``sd_ram_sp``, 64 x 64), segment tables and enable bits in flops, register window
   * - ``sd_btp_fetch``
     - per-carrier pointer and slot, prefetch pipeline with the time conversion, due selection, plan error count
   * - ``sd_btp_issue``
     - sequence numbers, fates, tickets, opening requests, feed-until and active bit per carrier
   * - ``sd_btp_pkg``
     - internal types (slot, pointer, superframe table entry)

Time base and superframes
-------------------------

The time base counts clocks from 0 in the first clock after reset.
A second count runs two clocks ahead of it for the due test of the slots.
The time base wraps after 2^48 clocks (about 51 days), and every sum of an instant and an offset wraps with it.
Two instants are therefore never compared as plain numbers.
Instead, a is before b when bit 47 of a - b (modulo 2^48) is set, which gives the right order for any two instants less than 2^47 clocks apart.
Every compare in the unit meets that bound, because the instants compared are a slot's times, the time base, superframe starts and the end of the carrier's last burst, all within a few superframes of each other.
When RUN rises in clock r, the bank of superframe 0 is decided in clock r and the superframe starts at r + 16,384.
In internal mode every later decision follows the previous one by SF_LEN clocks.
In external mode a strobe in clock t announces a superframe that starts at t + SF_DELAY, and its bank is decided at that start minus 16,384.
SF_LEN and SF_DELAY below 16,384 act as 16,384, so at most one superframe is ever decided and not yet started.
Both are registered together with the values derived from them (SF_LEN - 1, SF_DELAY - 16,384 - 1, 16,384 + SF_LEN), so they are read two clocks before the decision or strobe that uses them.
They should only change while RUN is clear, and so should SF_EXT.
The start instants written to the table (strobe plus SF_DELAY, decision plus the lead, decision plus the lead and SF_LEN) are 48-bit sums formed as two 24-bit halves, the low half in the clock before and the high half with its registered carry in the clock of use.

A strobe that arrives while an announced superframe has not started is ignored and counted as a plan error.
A strobe in the start clock itself is accepted.

``o_sf_count`` and ``o_bank`` change in the start clock of a superframe, and ``o_plan_switched`` is high in that clock when the bank changed.
From the clock after RUN rises until the first superframe starts, ``o_sf_count`` reads 2^24 - 1, which sd_regs uses for STATUS.RUNNING.
The superframe count restarts from 0 at every rise of RUN.

Plan switch
-----------

A request sets the pending flag in the next clock and locks the shadow bank.
A decision flips the bank of its superframe when the flag is set in the decision clock and no flip is already waiting.
The switch happens at that superframe's start, which clears the flag.
While RUN is clear a pending request switches in the next clock, because no superframe is running.
When RUN is cleared between a decision and its start, the decided flip is dropped and the request stays pending.

A request in the clock of the switch, or while one is pending, has no effect, so every switch uses up one request.
In the clock before the switch the clearing of the flag wins over a request.
In the clock of the switch ``o_plan_switched`` is high and a request is dropped, because a request in that clock comes from a PLAN_SWITCH write whose access phase was still in the pending span.
sd_regs already holds back such requests (sd_regs notes, Registers), and the unit keeps the rule whatever drives ``i_switch_req``.

Banks and window
----------------

Software always addresses the shadow bank (the bank that is not active).
Window words are decoded from the address given by sd_regs.

.. list-table::
   :header-rows: 1

   * - area
     - addresses
     - storage
     - answer
   * - carrier settings
     - 0x800 to 0x9FF, words 6 and 7 reserved
     - RAM, reads 0 until written
     - writes one clock, reads three clocks after acceptance, words 6 and 7 one clock
   * - segment table
     - 0xC00 to 0xC3F
     - flops, reset 0
     - one clock after acceptance
   * - plan entries
     - 0x2000 to 0x3FFF
     - RAM, not reset, bits 63:46 not stored
     - writes one clock, reads three clocks after acceptance
   * - anything else
     - 
     - 
     - error one clock after acceptance

A request is accepted in a clock where no read is outstanding, the previous answer is not being presented and the engine does not read its second settings word, so every access is answered within 4 clocks of its first request clock.
A write while the switch is pending is answered with ``err`` and changes nothing.
The window takes the RAM ports ahead of the prefetch engine, which then waits one clock.

The settings RAM holds two 64-bit words per carrier and bank, at address {bank, carrier, word}.
Word 0 holds NCO_FREQ (bits 31:0) and SYM_PERIOD (bits 63:32).
Word 1 holds SYM_INC (23:0), the four gains (39:24, in the order of the GAINS register), WIN_TAN (55:40), and ROLLOFF, WIN_TRACK and LLR6 (59:56).
ENABLE is a flop per carrier and bank, because the engine reads it in the clock it moves a pointer to a new superframe.
The RAM is not cleared at reset.
Instead a flag per word, reset to 0, marks it written, a word without the flag reads 0, and its first write fills the rest of the word with zeros.
So the settings read 0 after reset, as before any write.
Reserved bits read 0.
Byte strobes are handled by sd_regs.

Prefetch and time conversion
----------------------------

Each carrier has one pointer (superframe number, bank, entry, entries left) and one slot for the converted entry.
A pointer in state ``PTR_ADV`` asks the engine for its next entry.
The lowest such carrier is picked one clock ahead, with a registered copy of its pointer, and served in the next clock.
A read takes the plan RAM and both settings words, the second in the clock after, so the engine serves at most one read every two clocks.
When a carrier's entries of a superframe are exhausted, its pointer moves to its segment in the bank decided for the next superframe as soon as that superframe is decided, so first entries are read 16,384 clocks before the start.
A disabled carrier's segment is skipped without reading it, and the entries of carrier 8's segment are all counted as plan errors without reading them.

The pipeline has eight stages after the RAM request: RAM (two clocks), decode with the small factors, products, low halves of the sums, high halves, low halves of the absolute times, high halves, checks.
No stage holds more than one multiply or one add of 28 bits.
With P the symbol period (unsigned 16.16), S the start symbol, A the aperture, L the UW length, N the length and t_sf the superframe start, all products and sums are kept with 16 fraction bits and floored once at the end (``x >> 16`` arithmetic).
The need and the lowered need are single products, (2 A + 42 + N) P and (N + 4 - L) P, and t_open and t_end come from S P - (A + 20) P and S P + N P, added as two 26-bit halves.

.. list-table::
   :header-rows: 1

   * - value
     - definition
   * - t_S
     - t_sf + floor(S P)
   * - t_open
     - t_sf + floor(S P - (A + 20) P)
   * - t_end
     - t_sf + floor(S P + N P)
   * - need
     - floor(2 (A + 20) P + N P + 2 P), clocks from the opening, saturated to 24 bits
   * - lowered need
     - floor(N P + 4 P - L P), clocks from the detection, 0 if negative, saturated to 24 bits

An entry is a plan error, and gets no ticket, when its carrier field differs from its segment's carrier, its modulation or its UW table entry's length code is reserved, or its aperture is above 16.
It is also a plan error when t_S is at or beyond the start of the following superframe.
Such an entry and all later entries of its carrier in that superframe are counted at once, because entries are stored in time order.
The start of the following superframe is known at the decision in internal mode and at the strobe in external mode, so a slot is checked when it is written and again by a scan that visits one slot per clock.
Plan errors are registered before they are added to a 16-bit saturating counter, and leave as one ``o_plan_error`` pulse per clock.

Tickets and fates
-----------------

A slot is due in clock t when t_open is not after t.
The lowest due carrier is chosen in clock t - 2 from the count two clocks ahead, its slot is registered in t - 1 through one-hot selects, and its ticket is presented in clock t.
So tickets come one per clock in carrier order, exactly at t_open when nothing else is due.
A request presented after its t_open says how late it is in ``late``, the presentation clock minus t_open, formed in t - 1 from the whole 48-bit instants and saturating at 63.
With all 15 carriers due in one clock, the last one is presented 14 clocks late.
A pile of entries can hold an entry back much longer (below), and the lane can place a mark only from ``late``, so an entry presented 63 clocks or more after its t_open is dropped as a plan conflict.
The fate is decided in the presentation clock, in this order:

.. list-table::
   :header-rows: 1

   * - reason
     - condition
   * - plan conflict
     - t_S before the t_end of the carrier's last opened burst, the carrier active and its chain settings (NCO frequency, symbol period, symbol increment, roll-off, timing gains) different from those of the last opened burst, or the entry presented 63 clocks or more after its t_open
   * - payload rule
     - N - L < 32
   * - queue full
     - ``i_seq_busy`` of the carrier in the presentation clock
   * - none
     - the burst opens, ``o_open`` of its lane carries the descriptor, ``cold`` = carrier inactive and ``late``

The end of the last opened burst is kept per carrier with a valid bit, which is cleared at reset and set by every opening.
The bit is cleared again once the top 8 bits of the time base minus those of the end lie in 64 to 127, that is after about 2^46 clocks.
Without it, an end kept for more than 2^47 clocks would read as a future instant and turn every later entry into a plan conflict.

Every ticket takes the carrier's next 16-bit sequence number.
``o_ticket`` and ``o_open`` depend on ``i_seq_busy`` and RUN in the same clock, because the sequencer's busy bit covers every ticket before that clock.
Clearing RUN suppresses the ticket of that clock and empties every pointer and slot.
Delay of piled entries
^^^^^^^^^^^^^^^^^^^^^^

The next entry of a carrier is read only after its ticket.
With the engine free it can be presented 11 clocks after that ticket (pick, RAM request, eight stages, due selection), and a plan error costs its carrier the same 11 clocks.
The engine serves one read every two clocks over all carriers, lowest carrier first.
Entries of a carrier lie in time order, yet 17 of them can open in the same clock (start S + j with aperture j, j = 0 to 16), and entries with equal starts are in order too.
Every entry that is dropped or is a plan error therefore adds its conversion to the delay of the entries behind it.
With all 1,024 entries opening in one clock, the last is reached after about 2,000 clocks (one read every two clocks), so the delay has no bound below 63 clocks (or 256) in a legal plan.
Two openings of a carrier at one rate lie at least 48 symbols (960 clocks) apart, so only plans with dropped entries or plan errors between openings are affected.
Because such an entry is dropped at 63 clocks, ``late`` is exact for every opening.

Feed and active bits
--------------------

Every opened burst waits in a per-carrier queue of depth 4 for its note from sd_det.
The feed-until instant is kept as two counters of clocks left, one for the latest opened burst that has not had its note, one for detected bursts, each counting down to 0.

* An opening loads the first counter with need - 1, or keeps its value if that is larger and an earlier burst still waits for its note.
* A detection in clock y takes the head of the queue and raises the second counter to its lowered need - 1 if that is larger, so the feed lasts to y + lowered need.
* A miss takes the head of the queue and leaves both counters.
* ``o_feed`` is high while the second counter is nonzero, or while the first is nonzero and a burst waits for its note. So feed-until is the latest need of any open burst, and a note never shortens another burst's need.

The active bit rises with an opening and falls in the clock where the feed has ended and no burst of the carrier is in the lane (openings minus misses minus ``i_end``).
All of these are registered, so a change made by the events of clock t shows from clock t + 1.
``o_busy`` is the OR of the active bits.

Assertions
----------

Concurrent assertions check: the second count two clocks ahead of the time base, one superframe at most between decision and start, the start exactly 16,384 clocks after its decision, the active bank changing only at a switch, a pending flag that rises only after a request outside the switch clock and is clear in the switch clock and the clock after, no window write while locked, every window request answered within 3 clocks of its acceptance, no engine settings read while the window or the second word holds the settings port, one pipeline entry per carrier, one-hot selects that follow their carrier numbers, a picked job that still holds its carrier's pointer, a presented slot that is due, consecutive sequence numbers per carrier, one opening per ticket that is not dropped, no opening whose ``late`` saturates, the active-bit rise and fall rules, no feed shortening, and the note queue bounds.

Area and timing
---------------

State that is read in parallel every clock stays in flops: the slot opening instants (due test), pointer states, the feed and active bookkeeping, segment tables and enable bits.
State that is touched once per burst per carrier is either in the settings RAM (both banks' carrier settings) or written once into the slot by the pipeline and read once through one-hot selects.
Wide selections by carrier number are driven from registered one-hot copies of the number, one per pipeline stage, so no select net fans out over a whole array.

.. list-table:: ``bash syn/synth_unit.sh sd_btp`` with the slow-corner libraries of ``make synth``
   :header-rows: 1

   * - cells
     - flops
     - standard-cell area
     - macros
     - worst setup slack
   * - 148,666
     - 14,560
     - 2,076,812 um2
     - 3 (578,381 um2)
     - +3.08 ns

The worst path is the 20 x 32 product S P in the fourth pipeline stage.
These figures were measured before the wrap-safe compares and the valid bits of the last burst ends were added, and have not been measured again.
The due test is still one 48-bit subtract per carrier in one clock, as deep as the 48-bit compare it replaced.
Hold slack before placement is -0.84 ns, which the layout flow repairs.
In ``sd_btp_lc2`` the repair takes 5,998 hold buffers (11.1 % of its cells), over the layout plan's 5 % (``syn.rst``, Runs).

For layout the unit can be built with fewer carriers.
``PLAN_CARRIERS`` of ``sd_btp_pkg`` is ``NUM_LANES * LANE_CHANNELS``, unless the define ``SD_PLAN_CARRIERS`` sets it (a power of two, at least 2), and it sizes every per-carrier array, one-hot select and loop of ``sd_btp_bank``, ``sd_btp_fetch`` and ``sd_btp_issue``.
A carrier uses the slot given by its lane bit and its low bits (one bit fewer than the slot number has), which at eight channels per lane is the carrier number itself.
At two channels per lane (run ``sd_btp_lc2``) the slots serve carriers 0, 1, 8 and 9.
Segment and enable writes of any other carrier then land on the slot of the same lane and low bits.
The carrier ports keep their 16 bits, with ``o_feed`` and ``o_active`` at 0 for carriers without a slot.
With ``SD_PLAN_CARRIERS=2`` (run ``sd_btp_pc2``) the slots serve carriers 0 and 8.
Carrier 8 is the unused channel, so only carrier 0 opens bursts in that form, while the entries of carrier 8 still take the plan error path.
The plan and settings RAMs, the frame timer and the prefetch pipeline are the same at every size.

Verification
------------

The testbench ``dv/unit/btp`` drives the window like sd_regs and a lane model that answers every opening with a detection or miss and a burst end.
Its reference model (``btp_model.svh``) recomputes decisions, banks, entry times, fates, sequence numbers, feed and active bits from the plan it wrote, and the testbench compares every clock: ``o_ticket``, ``o_open`` of both lanes, ``o_feed``, ``o_active``, ``o_busy``, ``o_time``, ``o_sf_count``, ``o_bank``, ``o_switch_pending`` and ``o_plan_switched``.
The plan error pulses are counted and compared with the model's count at the end.
Each test prints the enable duty of every carrier (share of clocks with the active bit high).

.. list-table::
   :header-rows: 1

   * - test
     - case
     - status
   * - btp_plan
     - random plans on 15 carriers at random rates over 4 superframes, disabled carrier, entries with reserved codes, wrong carrier, aperture above 16, carrier 8, entries beyond the superframe
     - pass
   * - btp_queue
     - as above with random ``i_seq_busy``
     - pass
   * - btp_sf_edge
     - S = 0 with A = 16 at 320 clocks per symbol (opens 11,520 clocks before its superframe), t_S one symbol before the next start, t_S at the next start, six back-to-back bursts with no guard
     - pass
   * - btp_feed
     - review case R1 at 20 clocks per symbol: k at S = 1000 (length 96, A = 16) missed after k + 1 at S = 1096 opened, a detection at the earliest point, a miss reported after the burst's need has passed
     - pass
   * - btp_switch
     - switch requested in superframe 0 with a burst straddling the switch (its ticket and its successor's conflict carry the old and new bank), a request after the decision of superframe 2 that switches at superframe 3, refused writes to the three window areas while pending, readback, write after the switch
     - pass
   * - btp_switch_again
     - internal mode at SF_LEN 16,384, a second request after a first one, see below
     - pass
   * - btp_switch_again_ext
     - the same in external mode, SF_DELAY 20,000 and a strobe in every start clock
     - pass
   * - btp_rate_switch
     - rate and NCO change with the plan switch, an entry with the new settings that opens while the old burst is active (plan conflict), later bursts open cold with the new settings
     - pass
   * - btp_ext_strobe
     - external strobes with varying spacing, an early strobe (plan error), an entry beyond the following start that is only known after prefetch
     - pass
   * - btp_reset
     - reset in the middle of a run, settings and segments back at 0, a fresh run
     - pass
   * - btp_stop
     - RUN cleared in the middle of a superframe, open bursts finish, a new run starts at superframe 0
     - pass
   * - btp_window
     - plan reads followed at once by segment, settings and plan accesses, and a write read back
     - pass
   * - btp_feed_rate
     - an idle carrier with a stale longer need, then a shorter-need burst after a rate-changing switch whose miss comes after its need
     - pass
   * - btp_open_late
     - all 15 carriers due in the same clock twice per superframe at 32 clocks per symbol, over 3 superframes; besides the model's per-clock compare, every opening's ``late`` must equal the count of used carriers below its own (0 to 14)
     - pass
   * - btp_open_pile
     - 1,020 entries at 20 clocks per symbol, four groups of 17 per carrier and superframe opening in one clock, the first 16 of a group dropped by the payload rule (half of them plan errors in the last group), the last opening 0, 30, 8 and 0 symbols later, over 3 superframes; presentation clocks come from the unit and everything else from the model, every entry must get its ticket, and the test fails unless an entry is held back 256 clocks or more, one is dropped for its delay and one opens more than 14 clocks late
     - pass (largest delay 741 clocks, 2,145 entries dropped for their delay, largest ``late`` of an opening 41)
   * - btp_reset_short
     - btp_reset with the reset held for a single clock
     - pass
   * - btp_wrap_plan
     - btp_plan with RUN rising 20,000 clocks before the time base wraps, so superframe 0 starts 3,616 clocks before the wrap
     - pass
   * - btp_wrap_ext
     - btp_ext_strobe with RUN rising 24,000 clocks before the wrap
     - pass
   * - btp_wrap_open_late
     - btp_open_late with RUN rising 20,000 clocks before the wrap
     - pass

The two ``switch_again`` tests first send pairs of requests with RUN clear, the second 1 to 5 clocks after the first, so it falls into the pending clock, the switch clock and the three clocks after.
While running they place the first request 1 clock, 200 clocks and 0 clocks before a decision, and the second one clock after it up to three clocks past the switch.
The pending span is about 16,400 clocks long there, and every pair takes one to three superframes, so the spacings are swept clock by clock at the edges of the span only.
With the first request 1 clock ahead they are 1 to 64 and the last 64 before the switch clock.
With 200 and 0 clocks ahead they are 1 to 8, the 33 or 17 spacings around the decision that flips the bank, and the last 16 before the switch clock.
Every placement adds the switch clock and the three clocks after it.
One more pair repeats the request in every clock from the first request to the switch clock.
Besides the model's per-clock compare, the clocks of ``o_plan_switched`` must equal those that the spacing gives from the decision times (RUN rise plus a multiple of SF_LEN, or a strobe plus SF_DELAY minus the lead).

The tests run with ``make test-<name> BUILD=<dir>``.
For the wrap tests the testbench writes the time base registers of ``sd_btp_frame`` from outside (``+time_start``) just before RUN rises, because the unit has no port that loads the time base and the TIME registers are read-only.
The model keeps counting past 2^48, so its instants never wrap, and each wrap test fails unless it sees tickets on both sides of the wrap.
With the earlier plain compares, all three wrap tests fail.
The checker was tried against faults planted in copies of the model (t_open one clock late, need one clock long) and of the RTL (the opening's need one clock long, a slot due one clock late), and each was caught by btp_plan, btp_feed or btp_sf_edge.

Formal
------

``make formal-btp`` proves the plan switch in two parts.

``formal/btp/btp_frame.sby`` (task ``prove``) is an unbounded proof by PDR of ``sd_btp_frame`` with ``sd_btp_bank``, in internal and external mode.
The bank lead is 4 clocks, set in the harness, and SF_LEN and SF_DELAY are free values below 16 that hold while RUN is set, so superframes shorter than the lead, equal to it and longer are all covered.
The plan and settings RAMs are replaced by ``sd_ram_free.sv``, whose reads return free values, and the engine side of the window is free except that it never reads while the window holds the port.
The harness assumes that RUN rises once and stays, and window requests that hold until answered.
It checks against its own model of the decisions, starts and banks:

* decisions and superframe starts come in the clocks the model gives (internal mode every SF_LEN clocks from RUN, external mode SF_DELAY - 4 clocks after an accepted strobe, start 4 clocks after the decision),
* the active bank, the pending flag, the decided superframe and bank, and the bank in its table entry equal the model's in every clock,
* a switch lands on the superframe of the first decision after the request, or happens at once while RUN is clear,
* no write is accepted while the switch is pending, so the shadow bank does not change,
* every switch uses up one request that came while no switch was pending and outside the clock of a switch, and the pending flag is clear in the clock after a switch,
* a strobe while a superframe is announced is a strobe error.

The task ``cover`` reaches a switch in each mode, a switch while RUN is clear, a request in the clock of a switch, a strobe error and a refused write.

``formal/btp/btp_switch.sby`` checks on the whole ``sd_btp``, in both modes, that every ticket carries the bank decided for its superframe.
The bank lead is 64 clocks, carriers 0 and 1 are enabled with at most two entries per superframe, the other 14 are disabled, and every width is the unit's own.
A ticket's bank comes from the four-entry superframe table, so the proof also shows that a pointer never trails the decisions by more than two superframes, with invariants on the superframe timer, the slot times and the progress of each pointer.
The tasks ``timer`` (superframe timer invariants, depth 1) and ``adv`` (pointer and pipeline shapes and a wait of at most 12 clocks in ``PTR_ADV``, depth 11) prove what the task ``prove`` (depth 1) assumes, and ``prove`` proves the lag, the progress of each pointer and the property.
The verification notes (Formal) list the assumptions and the invariants.

The task ``prove`` of ``btp_switch.sby`` does not pass since the due test and the slot checks compare instants modulo 2^48.
Its induction step fails at the harness assertion that a slot that lost the due selection to a lower carrier is picked in the next clock.
With an unsigned compare, a slot that was due stays due because the time base (held below 2^47 by the harness) only grows.
With the modulo compare, a slot whose opening lies just under 2^47 clocks behind the time base in an unreachable start state stops being due, and no invariant of the harness bounds how far behind the time base a waiting slot's opening can be.
An invariant that keeps every waiting slot less than 2^46 clocks overdue was tried in the task ``adv`` and was not proved by induction at depth 11, so it is not in the harness.
The tasks ``prove`` of ``btp_frame.sby``, ``timer`` and ``adv`` pass, and ``make formal`` runs the property as the bounded task ``bmc`` (depth 24) instead of ``prove``.

Before the proofs, the frame and ticket-bank harnesses run their properties as concurrent assertions in Verilator under random stimulus (``formal/btp/btp_frame_sim.sv``, eight seeds of 50,000 clocks, and ``formal/btp/btp_switch_sim.sv``, eight seeds of 200,000 clocks).
