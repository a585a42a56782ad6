Shelduck-BDM interface
======================

This note specifies what is seen at the ports of ``sd_bdm`` and in its registers and memory, fully enough to verify the block from.
The behaviour behind it is described in ``design.rst``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - i_clk
     - in
     - 1
     - 64 MHz clock, also the ADC sample clock
   * - i_rst_n
     - in
     - 1
     - synchronous active-low reset of the whole block
   * - i_adc_i, i_adc_q
     - in
     - 12
     - ADC sample, two's complement, one complex sample per clock
   * - i_sf_strobe
     - in
     - 1
     - superframe announcement in external mode, one-clock pulse
   * - i_psel, i_penable, i_pwrite
     - in
     - 1
     - APB4 control
   * - i_paddr
     - in
     - 16
     - APB4 byte address, word aligned
   * - i_pwdata, o_prdata
     - in, out
     - 32
     - APB4 data
   * - i_pstrb
     - in
     - 4
     - APB4 byte strobes
   * - o_pready, o_pslverr
     - out
     - 1
     - APB4 response
   * - o_awid, o_awaddr, o_awlen, o_awsize, o_awburst, o_awcache, o_awprot, o_awvalid, i_awready
     - out, in
     - 4, 32, 8, 3, 2, 4, 3, 1, 1
     - AXI4 write address channel
   * - o_wdata, o_wstrb, o_wlast, o_wvalid, i_wready
     - out, in
     - 64, 8, 1, 1, 1
     - AXI4 write data channel
   * - i_bid, i_bresp, i_bvalid, o_bready
     - in, out
     - 4, 2, 1, 1
     - AXI4 write response channel
   * - o_irq
     - out
     - 1
     - level interrupt, high while any enabled status bit is set. It is formed from the IRQ_STATUS and IRQ_ENABLE flops without a flop of its own, so it changes in the same clock as they do (the clock after the access phase of a write to either)
   * - o_carrier_active
     - out
     - 16
     - per-carrier active bits (bit 8 is always 0)

Reset
-----

The block has one reset domain.
While i_rst_n is low, o_pready, o_awvalid, o_wvalid and o_bready are low, and every register returns to its reset value.
An APB access that starts in the first clock after reset completes normally.
The time base is 0 in the first clock after reset.

The AXI port is in the same reset domain, so the interconnect and memory behind it must be reset together with the block.
To reset the block alone, software first clears CTRL.RUN and waits for STATUS.IDLE, which is set when no burst is open, no record is waiting and no AXI write is outstanding.
A reset while a write burst is under way leaves the interconnect in an undefined state unless it is reset too.

APB
---

The APB4 slave takes 32-bit word accesses.
Registers answer without wait states.
The RAM-backed windows (plan bank, segment table, carrier settings) insert wait states until the RAM port is free, at most 8 clocks.
PSLVERR is asserted for an access outside the map and for a window write while a plan switch is pending (Run, superframes and plan switch).
A write with PSLVERR has no effect.
Reserved bits read 0 and ignore writes.

Byte strobes select the data bits that a write takes.
A data bit is taken only when the strobe of its byte is set, and this holds for RW fields, for the W1C bits of IRQ_STATUS and for bit 0 of PLAN_SWITCH.
A counter (access WC) is cleared by any write, whatever its data and strobes, including PSTRB = 0.
The plan bank honours the strobes.
The settings and segment windows take only full-word writes, and a partial write there is ignored, without error unless a switch is pending.

The access types of the tables below are:

* RW: read and write,
* RO: read only, writes ignored,
* WO: write only, reads 0,
* W1C: a bit is cleared where 1 is written,
* WC: read only, and any write clears the register.

Register map
------------

Global registers
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x5344_0100
     - block identity and version
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] RUN, [1] SF_EXT (external superframe strobe)
   * - 0x008
     - STATUS
     - RO
     - 0x1
     - [0] IDLE, [1] BANK (active bank), [2] SWITCH_PENDING, [3] RUNNING (first superframe started)
   * - 0x00C
     - SF_LEN
     - RW
     - 0x10000
     - [31:0] superframe length in clocks (internal mode), at least 16,384 (a smaller value acts as 16,384)
   * - 0x010
     - SF_DELAY
     - RW
     - 0x4000
     - [31:0] clocks from a strobe to its superframe start (external mode), at least 16,384 (a smaller value acts as 16,384)
   * - 0x014
     - SF_COUNT
     - RO
     - 0
     - [23:0] number of the current superframe, all ones from RUN until the first superframe starts
   * - 0x018
     - PLAN_SWITCH
     - WO
     - 0
     - write 1 to [0] to request a plan switch
   * - 0x01C
     - TIME_LO
     - RO
     - 0
     - time base [31:0]; reading it latches TIME_HI
   * - 0x020
     - TIME_HI
     - RO
     - 0
     - [15:0] time base [47:32] as latched
   * - 0x024
     - FE_CTRL
     - RW
     - 0x0000_0C15
     - [4:0] DC_SHIFT, [5] DC_FREEZE, [12:8] POWER_LOG2
   * - 0x028
     - FE_POWER
     - RO
     - 0
     - mean power of the last window, 16-bit LSB squared
   * - 0x02C
     - FE_DC
     - RO
     - 0
     - [15:0] I and [31:16] Q of floor(dc / 2^16), the estimates in use, two's complement in 16-bit LSBs (``units/fe.rst``, DC loop)
   * - 0x030
     - IRQ_STATUS
     - W1C
     - 0
     - event bits, below
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per event bit
   * - 0x038
     - CARRIER_ACTIVE
     - RO
     - 0
     - [15:0] active bits
   * - 0x040
     - REC_BASE
     - RW
     - 0
     - [31:5] record ring base address, [4:0] read 0 (32-byte aligned)
   * - 0x044
     - REC_SIZE
     - RW
     - 0
     - [15:0] record ring size in records, at least 2
   * - 0x048
     - REC_RD
     - RW
     - 0
     - [15:0] software read index
   * - 0x04C
     - REC_WR
     - RO
     - 0
     - [15:0] hardware write index
   * - 0x050
     - CNT_DETECTED
     - WC
     - 0
     - records with status detected
   * - 0x054
     - CNT_MISSED
     - WC
     - 0
     - records with status missed
   * - 0x058
     - CNT_DROPPED
     - WC
     - 0
     - records with status dropped
   * - 0x05C
     - CNT_PLAN_ERROR
     - WC
     - 0
     - plan errors
   * - 0x060
     - CNT_LATE_CORR
     - WC
     - 0
     - timing corrections discarded by sd_mf
   * - 0x064
     - CNT_BUS_ERROR
     - WC
     - 0
     - write responses with SLVERR or DECERR

Counters saturate at 2^32 - 1.
A write clears a counter, and an event in the clock of the access phase of that write is counted, so the counter then reads 1.

IRQ_STATUS and IRQ_ENABLE bits: [0] REC_WRITTEN, [1] REC_RING_FULL, [2] PLAN_SWITCHED, [3] PLAN_ERROR, [4] DROPPED, [5] BUS_ERROR, [6] POWER_READY, [7] LATE_CORRECTION, [8] MISSED, [9] DETECTED.
A status bit is set by its event and cleared by writing 1.
An event in the same clock as the clearing write leaves the bit set.

Per-carrier LLR rings
^^^^^^^^^^^^^^^^^^^^^

Carrier c has four registers at 0x100 + 16 * c.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0
     - LLR_BASE
     - RW
     - 0
     - [31:3] ring base address, [2:0] read 0 (8-byte aligned)
   * - 0x4
     - LLR_SIZE
     - RW
     - 0
     - [23:3] ring size in bytes, [2:0] read 0 (a multiple of 8), at least 64 or 0 (no ring: every detected burst is dropped for LLR space)
   * - 0x8
     - LLR_RD
     - RW
     - 0
     - [23:3] software read offset, [2:0] read 0 (a multiple of 8)
   * - 0xC
     - LLR_WR
     - RO
     - 0
     - [23:0] hardware allocation offset, the end of the carrier's last allocation

UW table
^^^^^^^^

UW entry u has eight words at 0x400 + 32 * u.
Words 0 to 3 hold the 64 symbols, two bits each, symbol n in bits 2n+1:2n of the 128-bit value (word 0 holds symbols 0 to 15).
Word 4 holds [1:0] LENGTH (0: 32, 1: 48, 2: 64 symbols) and [31:16] THRESHOLD T (unsigned 4.12).
We recommend T = 0x0808, 0x041B and 0x0296 for UW lengths L = 32, 48 and 64.
Noise then passes about once in 5.6e5 positions, and the detector window of an entry with aperture A tests 2 (2A + 3) positions.
The README's detection and false-alarm figures were measured at these thresholds, and ``sw/sd_bdm_regs.h`` defines them as SD_UW_CTRL_THRESHOLD_RECOMMENDED_32, _48 and _64.
Words 5 to 7 are reserved.
The value v of a symbol is the QPSK point (1 - 2 v[0]) + j (1 - 2 v[1]).
The table is not banked.
Software must not change an entry that an open burst uses, because the detector and the estimator read it during the burst.
Such a write never breaks record order or counts, but the burst's detection and estimates are then undefined.

Shadow carrier settings
^^^^^^^^^^^^^^^^^^^^^^^

Carrier c has eight words at 0x800 + 32 * c in the shadow bank.
They take effect with the plan switch.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - fields
   * - 0x00
     - CFG
     - [0] ENABLE, [2:1] ROLLOFF (0: 0.2, 1: 0.25, 2: 0.35), [3] WIN_TRACK, [4] LLR6
   * - 0x04
     - NCO_FREQ
     - carrier offset in cycles per channel sample, signed 0.32 (f / 8 MHz)
   * - 0x08
     - SYM_PERIOD
     - clocks per symbol, unsigned 16.16, 20.0 to 320.0
   * - 0x0C
     - SYM_INC
     - [23:0] half symbols per sd_mf input sample, unsigned 0.24
   * - 0x10
     - GAINS
     - [3:0] TIM_KP, [7:4] TIM_KI, [11:8] CAR_KP, [15:12] CAR_KI (gain 2^-n)
   * - 0x14
     - WIN_TAN
     - [15:0] tan(m), unsigned 2.14

The settings must be consistent.
With d = 0 for SYM_PERIOD below 40, 1 below 80, 2 below 160, 3 below 320 and 4 at 320, SYM_INC must equal 16 * 2^d / SYM_PERIOD within 2^-20.
The carrier's occupied band, Rs (1 + roll-off) wide around its offset, must lie within 2.4 MHz of the channel centre.
The occupied bands of two carriers must not overlap.
After reset every settings word of both banks reads 0 until it is written, and words 6 and 7 always read 0.
Zero is no working value of SYM_PERIOD, SYM_INC or GAINS (every loop gain 2^0), so software writes all six words of every carrier that it enables.

CAR_KP and CAR_KI set the carrier loop's gains on the phase error in cycles, 2^-CAR_KP on the phase and 2^-CAR_KI on the frequency.
On a QPSK burst the gains are 2^-(CAR_KP - 1) and 2^-(CAR_KI - 2) for every payload symbol whose index from the UW start is below 64, which is the first 32 payload symbols after a 32-symbol UW, the first 16 after a 48-symbol UW and none after a 64-symbol UW.
These wider gains are limited to 2^p, the largest power of two not above the burst's amplitude estimate in sample LSBs (the record's amplitude, 0 taken as 1), which only CAR_KP 0 or CAR_KI below 2 with an amplitude below 4 can reach.
pi/2-BPSK and 8PSK bursts use 2^-CAR_KP and 2^-CAR_KI for every symbol.

We recommend the GAINS word 0x0000A5D4 for every carrier.
It sets TIM_KP 4 and TIM_KI 13 (timing-loop gains 2^-4 and 2^-13) and CAR_KP 5 and CAR_KI 10 (carrier-loop gains 2^-5 and 2^-10), the gains of the reference model.
With them the residual phase target is met in top_loop_trk_N and the BER target is met without a slip in top_loop_gardner_N (``make test``).
At these gains top_reg_rules still has one wrong 8PSK bit at Es/N0 18.6 dB, which the README lists as a known issue.
``sw/sd_bdm_regs.h`` defines the word as SD_CFG_GAINS_RECOMMENDED.

Shadow plan bank and segment table
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The segment word of carrier c is at 0xC00 + 4 * c: [9:0] FIRST entry, [20:10] COUNT.
Plan entry e occupies 0x2000 + 8 * e (bits 31:0) and 0x2004 + 8 * e (bits 63:32).

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - description
   * - 3:0
     - CARRIER
     - carrier number (8 is invalid)
   * - 23:4
     - START
     - start symbol S of the UW within the superframe
   * - 35:24
     - LENGTH_M1
     - burst length in symbols minus one, 63 to 4095, UW included
   * - 37:36
     - MOD
     - 0: pi/2-BPSK, 1: QPSK, 2: 8PSK
   * - 40:38
     - UW
     - UW table entry
   * - 45:41
     - APERTURE
     - A, 0 to 16 symbols
   * - 63:46
     - reserved
     - 0

Entries of one carrier must lie in time order within its segment.
An entry that is reached 63 clocks or more after its aperture opens, which only many entries opening at nearly the same instant can cause, is dropped with reason plan conflict.
Reads of the windows return the shadow bank.

Run, superframes and plan switch
--------------------------------

Below, clock w is the access phase of the APB write named (the clock in which PREADY is high).
A register write takes effect from clock w + 1.
SF_LEN, SF_DELAY and SF_EXT should be changed only while RUN is clear.

In external mode a strobe is taken in a clock where RUN is in effect, that is from clock w + 1 of the CTRL write that sets RUN up to clock w of the write that clears it.
A strobe outside that span is ignored and is not counted as a plan error, and so is every strobe in internal mode.
The first strobe taken after RUN is set announces superframe 0.

A PLAN_SWITCH write with bit 0 set requests a switch.
The clock of the switch is the first clock in which the new bank is active.
From clock w + 1 of the request until the clock before the switch, STATUS.SWITCH_PENDING reads 1 and the shadow bank is locked.
A window write gets PSLVERR, and has no effect, exactly when a STATUS read with its setup phase in the same clock would show SWITCH_PENDING.
BANK shows the new bank, and SWITCH_PENDING is clear, in STATUS reads whose setup phase is in the clock of the switch or later.

* While RUN is set, the switch takes place at a superframe start, as the design note gives under Plan and apertures.
* While RUN is clear, the switch takes place in clock w + 3 of the PLAN_SWITCH write, so STATUS reads with their setup phase in clock w + 1 or w + 2 show SWITCH_PENDING and the old bank.
* When RUN is cleared while a switch is pending, the switch takes place in clock w + 2 of that CTRL write.

Every switch sets IRQ_STATUS.PLAN_SWITCHED, which shows in reads whose setup phase is at least one clock after the clock of the switch.
A switch made while RUN is clear applies from superframe 0 of the next run.
A window read whose setup phase lies in the four clocks before the switch may return the word of either bank.

Signals
-------

Constellations, with unit-magnitude points:

* QPSK (Gray): bits (b0, b1) map to ((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2).
* 8PSK (Gray): label b0 b1 b2 maps to angle k * pi/4, with 000 to k = 0, 001 to 1, 011 to 2, 010 to 3, 110 to 4, 111 to 5, 101 to 6 and 100 to 7.
* pi/2-BPSK: symbol n of the burst, counted from the first UW symbol, is (1 - 2 b) * exp(j pi/4) * j^n.
* UW symbols are QPSK points of the UW table for every modulation.

A burst is its UW followed by the payload, with root-raised-cosine pulses of the carrier's roll-off.
The payload carries bits-per-symbol times (length - UW length) bits.

Memory
------

LLRs
^^^^

A burst's LLRs are written to its carrier's ring in symbol order, and b0 first within a symbol.
A 6-bit LLR takes one byte, sign-extended.
4-bit LLRs take a nibble each, the first in bits 3:0 of the byte.
Bytes are little-endian in the 64-bit bus word.
A burst starts at an 8-byte aligned ring offset, and its allocation is its LLR byte count rounded up to 8 bytes, with zero padding.
At the end of the ring the LLRs continue at offset 0.
The ring is full when an allocation would bring LLR_WR within 8 bytes of LLR_RD, so free space is (LLR_RD - LLR_WR - 8) modulo LLR_SIZE.
A burst whose allocation does not fit when its header arrives is dropped for LLR space.
LLR_WR reads the end of the carrier's last allocation, and the next allocation starts there.
An offset at or beyond LLR_SIZE, in LLR_WR or in LLR_RD, counts as 0, so after LLR_SIZE is written at or below LLR_WR the next allocation starts at offset 0.

Records
^^^^^^^

Record k of the ring is written at REC_BASE + 32 * k as four 64-bit words, and REC_WR then advances modulo REC_SIZE.
The ring is full when REC_WR + 1 equals REC_RD modulo REC_SIZE, and records then wait in the block.
An index at or beyond REC_SIZE, in REC_WR or in REC_RD, counts as 0, so after REC_SIZE is written at or below REC_WR the next record is written at index 0.
A record is written only after all LLR writes of its burst have been acknowledged.
A carrier holds at most four tickets (the sequence numbers that entries take when their apertures open) whose records have not been selected for writing, besides those of a drop run.
A ticket's place frees in the clock after its record is selected, before the record's write address is issued.
A ticket that finds four, or a drop run pending, joins the drop run and is dropped with reason queue full, and the run stays pending until its last record is selected.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 15:0
     - sequence number (per carrier, from 0 after reset)
   * - 0
     - 19:16
     - carrier
   * - 0
     - 21:20
     - status (0 detected, 1 missed, 2 dropped)
   * - 0
     - 24:22
     - reason (below)
   * - 0
     - 25
     - ID_VALID: superframe, entry and bank are valid
   * - 0
     - 27:26
     - modulation
   * - 0
     - 28
     - LLR6
   * - 0
     - 29
     - bank
   * - 0
     - 39:30
     - entry index
   * - 0
     - 63:40
     - superframe number
   * - 1
     - 23:0
     - LLR ring offset of the burst's first byte (0 without an allocation)
   * - 1
     - 47:24
     - RING_NEXT: ring offset at which the carrier's allocations continue after this burst, 0 where that is at or beyond LLR_SIZE when the record is selected
   * - 1
     - 63:48
     - LLR length in bytes (0 unless detected)
   * - 2
     - 15:0
     - frequency, cycles per symbol, signed 0.16
   * - 2
     - 31:16
     - phase at the first UW symbol, cycles, signed 0.16
   * - 2
     - 47:32
     - fractional timing, symbols, signed 1.15
   * - 2
     - 63:48
     - amplitude, sample LSBs at the demodulator's scale
   * - 3
     - 15:0
     - Es/N0 in dB, signed 8.8
   * - 3
     - 31:16
     - detection metric C / (2P) at the peak, unsigned 8.8
   * - 3
     - 47:32
     - start offset in half symbols from the nominal UW start, signed
   * - 3
     - 63:48
     - reserved, 0

Reasons: 0 none, 1 plan conflict, 2 payload rule, 3 queue full, 4 LLR space, 5 LLR overflow, 6 ring overflow, 7 bus error.
A missed record has reason 0.
Estimates, the metric, the modulation and LLR6 are given for detected bursts and for bursts dropped after their detection, and are 0 otherwise.
An Es/N0 beyond the range of its field reads as the nearest end of that range (0x7FFF or 0x8000).
Records of a drop run have ID_VALID = 0, status dropped, reason queue full, and zero in every field but sequence, carrier, status, reason and RING_NEXT.
Software identifies those bursts by their sequence numbers.

Software copies RING_NEXT to LLR_RD once it has consumed a record, whatever its status.

To move or resize a ring, software clears CTRL.RUN and waits for STATUS.IDLE, writes the ring's BASE and SIZE registers, and then writes the read pointer with the point where the block continues.
That is LLR_WR for LLR_RD and REC_WR for REC_RD, or 0 where that pointer is at or beyond the new size.
The ring is then empty, and the block places every later allocation and record inside it.

AXI
---

The master writes only.
Bursts are INCR (AWBURST 1) with AWSIZE 3 (8 bytes), AWLEN 0 to 15, and never cross a 4 KB boundary.
AWCACHE is 0b0011 and AWPROT is 0b000.
At most four writes are outstanding, and the AW and W channels may lead each other.
An SLVERR or DECERR response on an LLR write drops the burst with reason bus error and is counted.
A bus error on a record write is counted and raises BUS_ERROR, and the record ring advances as if the write had succeeded.

Ordering and races
------------------

* Every scheduled burst yields exactly one record.
  Records of one carrier are written in sequence order.
  The order between carriers is free.
* An LLR_RD or REC_RD write in the same clock as a hardware allocation or record write takes effect either before or after it.
  Both orders are safe, because the pointer only moves forward and frees space.
* A write to the shadow windows between PLAN_SWITCH and the switch gets PSLVERR and is ignored (Run, superframes and plan switch).
  A switch requested while one is pending has no further effect.
* A write to a carrier's LLR_BASE or LLR_SIZE, or to REC_BASE or REC_SIZE, while the block is not idle applies to the LLRs and records of every burst that opens after it, and these lie inside the ring as written.
  The LLRs and records of bursts in flight are placed by the old ring's registers, by the new ones or by a mix of the two (the new base with an offset in the old ring), so they can land outside both rings, and RING_NEXT, LLR_WR and REC_WR count them as placed.
  A read pointer at or beyond the new size counts as 0, so entries that software has not read yet can be overwritten.
  The block never hangs on such a write, and every burst still yields exactly one record.
* Clearing RUN stops new openings at once.
  Open bursts finish and write their records.
* Entries that open in the same clock are issued one per clock in carrier order, carrier 0 first.
