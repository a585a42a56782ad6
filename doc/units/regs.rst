sd_regs: APB registers and interrupts
=====================================

sd_regs is the APB4 slave of the block.
It holds the global registers, the LLR and record ring settings, the UW table, the counters and the interrupt block, and it bridges the shadow windows (carrier settings, segment table, plan bank) to sd_btp.
It also forms the interrupt events and STATUS.IDLE from the signals of the units that raise them, so that ``sd_bdm`` holds no logic of its own.
The register map, access types and reset values are those of Shelduck-BDM interface, Register map, and ``sw/sd_bdm_regs.h`` lists them for software.

APB transfer
------------

A transfer starts in the clock where PSEL is high and no transfer is under way, which is the setup phase.
PREADY, PRDATA and PSLVERR are registered.

The request (word address, write data and strobes) is registered in the setup phase, which APB holds stable into the access phase.
A register write lands at the end of the access phase, driven from these flops and from a one-clock write flag decided in the setup phase, so no APB port reaches the D input of the register bank.
Only the 107 flops loaded in the setup phase (the request itself, the read data, TIME_HI, the answer flags and the transfer state) then need hold repair against the 0.5 ns minimum input delay of the ports.
The window request takes its address and data from the same flops, and a partial plan write merges the old word into the registered data.

.. list-table::
   :header-rows: 1

   * - access
     - PREADY
     - PSLVERR
   * - register
     - first access clock (no wait state)
     - address outside the map
   * - window read or full write
     - one clock after sd_btp's answer
     - ``err`` of sd_btp
   * - partial write to the plan bank
     - one clock after the second answer (read, merge the strobed bytes, write)
     - ``err`` of either answer
   * - partial write to the settings or segment window
     - first access clock, nothing written
     - never
   * - window write while SWITCH_PENDING
     - first access clock, no window request
     - always
   * - reserved UW words, write-only and read-only registers
     - first access clock
     - never

With sd_btp answering in 1 to 3 clocks, window accesses take 2 to 4 wait states and partial plan writes 6.
An access phase whose setup phase fell into reset is also answered, one clock later.
PREADY is low in reset, and an access whose setup phase is the first clock after reset completes normally.
Read data is captured at the start of the transfer, and so is the TIME_HI latch of a TIME_LO read, so TIME_LO and TIME_HI belong to one instant.

The window request (``win_req_t``) is raised in the clock after the setup phase and holds its fields until sd_btp acknowledges it.
It drops in the clock after the acknowledge, or, for the second half of a partial plan write, changes to the write in that clock.

Registers
---------

* Writable registers keep only their defined fields, and byte strobes select the bytes written.
  The alignment bits of the ring registers (REC_BASE[4:0], LLR_BASE, LLR_SIZE and LLR_RD [2:0]) have no flops and read 0.
  PLAN_SWITCH needs bit 0 and its strobe, and gives a one-clock ``o_switch_req`` in the clock after the write, unless a switch is pending (below).
* The counters (CNT_DETECTED, CNT_MISSED, CNT_DROPPED, CNT_PLAN_ERROR, CNT_LATE_CORR, CNT_BUS_ERROR) count their events (below) and saturate at 2^32 - 1.
  Any write clears a counter, whatever its data and strobes, and an event in the clock of the clearing write leaves it at 1.
* IRQ_STATUS bits are set by their events and cleared by writing 1 with the byte strobe.
  An event in the clock of the clearing write leaves its bit set.
  ``o_irq`` is the OR of the status bits masked by IRQ_ENABLE, taken from the registers.
* STATUS.IDLE (``i_dma_idle`` and not ``i_plan_busy``) and BANK follow the inputs of the same clock.
  SWITCH_PENDING is ``i_switch_pending`` or ``o_switch_req``, because sd_btp sets its flag one clock after the request.
  The same signal locks the windows, so a window write is refused exactly when a STATUS read in its setup clock shows SWITCH_PENDING, and sd_btp never sees a write while its own flag is set.
  A PLAN_SWITCH write whose access phase finds the signal set makes no request, so sd_btp never sees a request while a switch is pending or in the clock of the switch.
  sd_btp clears its flag in the clock of the switch, so a write with its access phase in that clock or later requests a new switch.
  STATUS.RUNNING is set once sd_btp shows a superframe number other than 2^24 - 1 in a clock after RUN was set, and it is cleared with RUN, so it follows the first superframe start by two clocks.
* The UW table and the ring registers are flops with reset value 0 and drive ``o_uw_table``, ``o_llr_ring`` and ``o_rec_ring`` directly.

Addresses outside the map are 0x03C, 0x068 to 0x0FF, 0x200 to 0x3FF, 0x500 to 0x7FF, 0xA00 to 0xBFF, 0xC40 to 0x1FFF and 0x4000 upwards.

Events
------

Each event is a one-clock pulse that sets its IRQ_STATUS bit and, where it has one, increments its counter.

.. list-table::
   :header-rows: 1

   * - input
     - from
     - event
   * - ``i_rec_written``
     - sd_dma
     - REC_WRITTEN, and MISSED when neither ``i_detected`` nor ``i_dropped`` is set in the same clock
   * - ``i_detected``, ``i_dropped``
     - sd_dma, in the clock of the record they describe
     - DETECTED, DROPPED
   * - ``i_rec_ring_full``, ``i_bus_error``
     - sd_dma
     - REC_RING_FULL, BUS_ERROR
   * - ``i_plan_switched``, ``i_plan_error``
     - sd_btp
     - PLAN_SWITCHED, PLAN_ERROR
   * - ``i_power_ready``
     - sd_fe
     - POWER_READY
   * - ``i_late_corr`` (one bit per lane)
     - sd_mf of each lane
     - LATE_CORRECTION
   * - ``i_dma_idle``, ``i_plan_busy``
     - sd_dma, sd_btp
     - none (STATUS.IDLE)

Both lanes can discard a timing correction in the same clock, but a counter takes one event per clock.
A 2-bit count keeps the corrections not yet counted, and LATE_CORRECTION is raised in every clock in which that count or a new correction is nonzero.
A pair in one clock is therefore counted in that clock and the next, and CNT_LATE_CORR ends equal to the number of discarded corrections.
The count is loaded in every clock, because it is zero whenever its total is, so it needs no enable.

Assertions
----------

Concurrent assertions check the APB protocol (access phase after setup, address, direction, data and strobes stable while waiting, PREADY only in an access phase, every access answered within 12 clocks), the request stage (a register write only in the access phase of a write without error, with the address, data and strobes still on the ports, for one clock, and the registered address stable while a transfer is under way and equal to PADDR while a window request is out), the window handshake (fields stable until acknowledged, an acknowledge only for a request, an answer within 8 clocks, no write request while a switch is pending), no switch request after a PLAN_SWITCH write whose access phase finds a switch pending, that an IRQ status bit only falls by its own clearing write, that the late corrections not yet counted fit their count (``a_late_pending``), and that a detection or a drop comes only with its record and never both (``a_missed_record``).

Synthesis and layout
--------------------

``make synth-sd_regs`` (flow synthesis, then the slow corner with ideal clocks) gives 15,884 cells, 2,764 flops and 281,678 um2, with a worst setup slack of 9.184 ns before buffering and 9.044 ns after ``repair_design``, which adds 20 buffers (``syn.rst``, Synthesis results).
The worst path runs from ``i_paddr`` into the read data register ``prdata_r``.
The LLR ring and UW writes merge each register with its own old value instead of reading the old word back through the carrier or entry select, which takes fewer cells.

``make pnr`` lays the unit out whole.
Every net is routed with no router DRC violation and no negative slack at either corner, but the run takes 5,450 hold buffers (34.3 % of its cells, 5,360 of them at clock tree synthesis) against the layout plan's 5 % (``syn.rst``, Runs).
They come from the hold loops of the register bank and from the 2,673 output bits, most of them register settings driven straight from flops (``syn.rst``, Hold repair).

Verification
------------

``dv/unit/regs`` drives APB transfers and stands in for sd_btp with a window responder that answers after 0 to 8 clocks and refuses writes while its lock is set.
Expected values come from the register list of the interface note and from a reference of the event rules above, both kept in the testbench.
``dv/unit/regs/btp`` joins sd_regs to sd_btp for the rules of the interface note under Run, superframes and plan switch, with the clocks given there as expected values.

.. list-table::
   :header-rows: 1

   * - test
     - case
     - status
   * - regs_map
     - reset value of every register, three rounds of random writes with random strobes and readback of every register and output (all 32 bits of SF_LEN and SF_DELAY, alignment bits of the rings reading 0), status inputs, TIME latch, STATUS.IDLE for each state of ``i_dma_idle`` and ``i_plan_busy``, holes in the map with PSLVERR, PLAN_SWITCH pulses and its strobe, no pulse when the pending input is high in the access phase (each of the four combinations of the pending input in setup and access phase), SWITCH_PENDING and the window lock in the clock after PLAN_SWITCH, 300 clocks of random event sources (a detection or drop only with its record, late corrections of both lanes within what the count holds) with the counters and IRQ_STATUS compared in every clock against a reference in the testbench, late corrections of both lanes in one clock and back to back counted one per clock, records written alone, detected and dropped against CNT_MISSED, IRQ_STATUS cleared byte by byte, every IRQ bit and every counter cleared in the clock of an event, counters cleared with PSTRB = 0, interrupt masking, saturation from a value placed at 2^32 - 3, window reads and writes with wait states, merged partial plan write, dropped partial segment write, refused writes while a switch is pending, refusal by the window passed on, RUNNING, an access in the first clock after reset, reset during a window access and during a register write, an access phase across the end of reset
     - pass
   * - regs_btp
     - ``dv/unit/regs/btp``, sd_regs joined to sd_btp as in sd_bdm with idle lanes: strobes while RUN is clear, in clock w of the CTRL write that sets RUN, in clock w + 1 of the write that clears it and in internal mode are ignored and not counted, a strobe in clock w + 1 of the setting write starts superframe 0 SF_DELAY clocks later, STATUS and IRQ_STATUS read in clocks w + 1 to w + 6 of a PLAN_SWITCH write while RUN is clear, window writes in clocks w + 1 to w + 4, SWITCH_PENDING in clock w + 1 while running, RUN cleared with a switch pending and STATUS read in clocks w + 1 to w + 3
     - pass
   * - regs_btp_switch_again_1 to regs_btp_switch_again_12
     - the joined bench, internal mode at SF_LEN 16,384: two PLAN_SWITCH writes, each second write followed at once by a STATUS read, one twelfth of the spacings in each test, see below
     - pass
   * - regs_btp_switch_again_ext_1 to regs_btp_switch_again_ext_8
     - the same in external mode, SF_DELAY 20,000 and a strobe in every start clock, one eighth of the spacings in each test
     - pass

In the ``switch_again`` tests the first write has its access phase in clock w, and the second one in clock a.
Every test starts with RUN clear, where a runs from w + 2 to w + 6 across the switch in w + 3, with SF_EXT clear in internal mode and set in external mode.
While running, w lies 200 clocks before a decision, so the switch comes in w + 16,584, and a takes every clock from w + 2 to w + 16,587, three clocks past the switch (16,586 pairs).
Each pair takes two superframes in internal mode and one strobe period in external mode, and more when its second write switches again, so the running pairs are split into shards of consecutive spacings.
The plusargs ``+shard=K`` and ``+shards=N`` select the K-th of N equal parts, and the test list runs twelve shards in internal mode and eight in external mode as tests of their own.
Without them the bench runs every spacing in one test.

A write with a before the switch must leave one switch, and a later one must switch again at the start of the first superframe decided at least two clocks after a.
The STATUS read set up in a + 1 must show SWITCH_PENDING and BANK as the interface note gives them, and so must a read after the last switch.
A further STATUS read is set up in each switch clock and must show the new bank with no switch pending.
The bus has no room for it in the first switch clock when a lies from two clocks before that switch to two clocks after it, and for a one clock before the switch the read set up in a + 1 is already in the switch clock.
The clocks in which the active bank changes must equal the expected switch clocks, which come from the decision times (RUN plus a multiple of SF_LEN, or a strobe plus SF_DELAY minus 16,384).
A shard fails unless it ran all of its pairs.

We timed the shards with the test runner at two jobs (``bash dv/bin/run_tests build dv/tests.d 2 unit/regs/btp``, which is ``make test-unit/regs/btp`` at two jobs instead of one), once without coverage and once with it (``SD_COVERAGE=1``, the build of ``make test COVERAGE=1``), on the shared 8-core machine at a load average of about 10 to 17.
Every shard passed.

.. list-table::
   :header-rows: 1

   * - tests
     - running spacings per test
     - CPU time per test, without / with coverage (s)
     - wall-clock time per test, without / with coverage (s)
   * - regs_btp_switch_again_1 to _12
     - 1,382 or 1,383
     - 74 to 83 / 108 to 116
     - 101 to 120 / 165 to 264
   * - regs_btp_switch_again_ext_1 to _8
     - 2,073 or 2,074
     - 70 to 75 / 101 to 105
     - 83 to 123 / 191 to 209

The twenty shards take 1,502 s of CPU time in all without coverage and 2,159 s with it, as CI runs them.
