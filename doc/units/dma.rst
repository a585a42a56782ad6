sd_dma
======

sd_dma writes the LLRs of every detected burst into its carrier's ring and one 32-byte record per ticket into the record ring.
It is built from four blocks:

* ``sd_dma_pack`` (one per lane) allocates ring space at the header, packs LLRs into the lane's staging RAM and keeps the estimate and allocation tables.
* ``sd_dma_axi`` takes staged bursts, issues AXI writes, collects write responses in order and turns the end of each staged burst into an outcome.
* ``sd_dma_seq`` is the record sequencer: ticket queues, drop runs, round robin and record assembly.
* ``sd_dma_fifo`` is the flop FIFO of the AW, W and response queues.

Carrier 8 has no channel, so sd_btp never issues a ticket for it and no burst of it reaches the DMA.
Its per-carrier state in the packer and the sequencer is held at zero, so synthesis removes those registers, and assertions check that no ticket or item names it.

Lane packer
-----------

Every LLR item enters a four-stage pipeline.
The header's estimates are written to the estimate table in the clock of the item.
Stage 1 registers the item and computes the burst's LLR bytes and its allocation in words from the header.
Each of the two is one three-input sum: the length times the bits per symbol as two terms, and a constant that holds the UW symbols and the rounding.
Stage 2 reads the carrier's allocation offset (LLR_WR) and the ring settings, stage 3 decides the fit and writes LLR_WR and the allocation table, and stage 4 packs the item.
Because stage 2 reads LLR_WR and stage 3 writes it, two allocating headers of one carrier must be at least two clocks apart.
This holds because an allocating burst has at least one item after its header, and an assertion checks it.
The sum takes no wrap of the payload length into account, because LENGTH_M1 is at least 63 and no UW is longer than 64 symbols, and an assertion checks this.

The stage registers other than the valid flags load in every clock without an enable.
An item's fields are read only while its stage valid is set, and the header's fields only with the first item, so a stage that took an idle clock's inputs is never read.
The item and header registers of ``sd_map`` that feed stage 1 hold while the lane is idle, so the stages do not toggle then.

The fit rule is the one of the interface note: with sizes in words, the burst fits when used + words < size, where used = (LLR_WR - LLR_RD) modulo size.
LLR_WR or LLR_RD at or beyond the size, after software has cut the ring, counts as 0.
Stage 2 compares both with the size beside the distance arithmetic and registers the used distance, the end and the start of the case that holds, so the compares add only a multiplexer to the stage.
A burst whose first item is already dropped upstream gets no allocation and ends with reason ring overflow.

Each lane has a staging RAM of two banks (even and odd words, 256 x 64 each), so an item that straddles two words writes both in one clock with bit masks.
Each carrier owns a slice of 64 words, used as a ring addressed by a 12-bit running word count.
4-bit LLRs are written as nibbles, and the last item of a burst also writes zeros to the end of its word.
An item that would run more than 64 words ahead of the AXI side's read position drops its burst with reason LLR overflow, and the rest of the burst is discarded.
A dropped item from upstream ends the burst with reason ring overflow.

AXI side
--------

Each carrier has one active staged burst and a queue of three more, so every open ticket of a carrier can be staged.
A candidate chunk is registered every clock per carrier.
Its length is the smallest of 16 beats, the words to the 4 KB page end, the words to the ring end and the words left in the burst, and the chunk is ready when that many words are complete in staging.
One issue engine serves the carriers round robin, taking turns with the record buffer.
For a chunk it pushes the AW entry and a response-queue entry, then reads one staging word per clock into the 16-entry W FIFO.
The candidate also registers the chunk's address, LLR_BASE plus eight times the burst's current word offset.
Length and address then come from the same LLR_BASE, so a base written by software in the clock before issue cannot send a chunk across a page.
The engine reserves W FIFO space before it issues, so the W channel never waits on staging.
At most four writes are outstanding, all with AWID 0, so responses return in issue order.

Every staged burst ends with exactly one response-queue entry marked last.
It is the last chunk of a complete burst, or a marker pushed when the burst was dropped.
The marker waits behind the chunks already issued, so a dropped burst's outcome also comes only after all its writes are acknowledged.
Drop reasons are kept per carrier and queue slot.
The first reason wins: LLR overflow or ring overflow from the packer, or bus error from an SLVERR or DECERR response.
A bus error also stops the packer from staging more of that burst.

Record sequencer
----------------

The sequencer keeps, per carrier, the head sequence number, the queue count (0 to 4) and the drop-run count (16 bits).
A ticket's slot is its sequence number modulo 4.
Slot state (free, open, done), status, reason and two flags (header seen, space allocated) are flops.
The plan identity of a queued ticket sits in a 64 x 35 RAM, and estimates and allocations in two RAMs per lane (32 entries of 115 and 64 bits).
Each table is written once per burst and read once per record, so it is declared with 64 words, the depth of the smallest 2P macro, and sits in SRAM (four and two 64 x 32 macros) rather than in flops.
The upper half of each macro is not used.

.. list-table::
   :header-rows: 1

   * - event
     - effect
   * - ticket, carrier busy
     - run count + 1
   * - ticket, carrier not busy
     - slot open (opened) or done (dropped at issue), queue count + 1
   * - miss, DMA outcome, header-time drop
     - slot done with status and reason
   * - record selected
     - head + 1, queue count - 1 or run count - 1

busy is queue full or run pending, computed from the registers only.
A carrier is ready when its head slot is done, or when its queue is empty and a run is pending.
The select stage picks a ready carrier round robin when the record ring has room, and the pop happens in the same clock.
The tables are read in that clock, and two clocks later the record enters the record buffer.
RING_NEXT is the record's own allocation end, or otherwise the previous record of the carrier, kept per carrier in words (allocation ends are multiples of 8 bytes).
It reads 0 where it is at or beyond the carrier's LLR_SIZE, which is compared in the clock before the record enters the buffer and held in a flag.
A new record is selected only when the table read and the record buffer are empty.

The record buffer holds no copy of the record.
It is a valid flag, and the record is assembled from the select stage's registers and the table read data for as long as the flag is set.
This works because no table is read again before the record is taken, and the RAM wrapper's output register keeps the last word read (the macro holds its output until its next read).
The AXI side passes the beat number and takes one 64-bit word of the record per beat into its W FIFO, and an assertion checks that the record stays stable while it waits.
The select stage loads at the pick and holds the record's fields until the buffer is taken, because no record is picked before that.
Only the valid flags step through the table stage.

A record goes out as one four-beat burst at REC_BASE + 32 * index.
The issue index advances at selection, and the ring is full when the issue index + 1 equals REC_RD.
An issue index or REC_RD at or beyond REC_SIZE counts as 0.
Each selected record pushes its next index into a FIFO of five entries, and its write response pops it into REC_WR.
REC_WR therefore follows the indices at which the records went, even when REC_SIZE changes while they are outstanding.
Five entries cover one record in the buffer and four record writes outstanding on the bus.
A REC_SIZE below 2 counts as full.
o_rec_ring_full pulses when a ready record first finds the ring full.
o_rec_written, o_detected and o_dropped pulse at the record's write response, and o_bus_error at every error response.

Choices the specification leaves open
-------------------------------------

* A record without an allocation has LLR offset 0.
* Modulation and LLR6 come from the header, so they are 0 in missed records and in records dropped before detection.
* A burst whose first item is dropped upstream gets no allocation.

Model checking
--------------

Two Murphi models in ``model/`` check the sequencing protocol with rumur (``make model``, outside CI).

``seq_msgs.m`` has tickets, outcomes as messages in any order, LLR writes and records on one in-order AXI ID, bus errors, staging drops, the record ring with software reads and plan switches.
An outcome that finds its slot not open, a ticket out of sequence, an opened ticket in a run, a record out of order, a record before its burst's writes are acknowledged and a record with the wrong bank are errors.
``seq_pipe.m`` is the sequencer clock by clock: ticket, miss and DMA outcome in one clock, select, table read, assembly, record buffer and AXI writes, with RING_NEXT checked against allocations in sequence order.

.. list-table::
   :header-rows: 1

   * - run
     - size
     - result
   * - seq_msgs
     - 2 carriers, queue depth 2, sequence modulo 4, 3 tickets in flight, ring of 2 slots, 2 writes outstanding
     - no error, 1,621,224 states, 60 s
   * - seq_msgs, run not sticky
     - same
     - counterexample: ticket queued behind a pending run, its outcome is not expected
   * - seq_msgs, busy sampled a clock late
     - same
     - counterexample: an opened ticket joins a drop run
   * - seq_pipe
     - 2 carriers, queue depth 2, sequence modulo 4, 3 tickets in flight, ring of 2 slots, allocation ends modulo 4, values relative (below)
     - no error, at most 1 write outstanding, 11,256 states, 6 s
   * - seq_pipe_ring3
     - same, ring of 3 slots
     - no error, 2 writes outstanding reached, 29,104 states, 20 s

Times are rumur's own, from one ``make model`` run on the shared build machine at a load average near 22 (116 s for the whole target with compilation).
``make model`` gives each verifier 2 threads, and ``RUMUR_THREADS`` sets another count (0 takes every core).

``seq_pipe`` stores sequence numbers, allocation ends and record ring pointers relative to each other.
At the end of every clock each carrier's allocation ends are moved so that its last RING_NEXT is 0, its sequence numbers by a multiple of the queue depth so that its head lies below the depth, and the ring pointers so that the software read pointer is 0.
Every check compares values of one kind and one carrier, and no slot index or ring distance changes, so the shift leaves out no behaviour.
With absolute values the same model reached 720,384 states, exactly 64 times as many, and took 849 s on two cores under the same load, past the 300 s that ``make model`` gives a model.
A ring of 2 slots holds one record at a time, so ``seq_pipe`` has at most one record write outstanding, although its AXI limit ``OUTS`` is 2.
Its invariant ``outs <= RSIZE - 1`` checks this.
``seq_pipe_ring3`` gives the ring a third slot, and the cover property ``outs = 2`` that ``make model`` adds to it shows two writes outstanding at once (hit 1,472 times).
rumur reports a cover that is never hit as an error.
In ``seq_msgs`` the ring of 2 slots also holds one record, so its two writes outstanding are an LLR write and a record.
A run of ``seq_msgs`` with the invariant that no two record writes are outstanding passed (1,621,224 states), and one with ``outs <= 1`` failed on an LLR write followed by a record.

The first counterexample is the case of the design review's finding R3, and the second shows why busy must come from the registers of the ticket's own clock.
Both are directed tests (dma_sticky_run, and the back-to-back tickets of dma_sticky_run and dma_ring_next).
The models leave out more than three tickets in flight, record rings above two slots (three in ``seq_pipe_ring3``), more than two writes outstanding, two record writes outstanding outside ``seq_pipe_ring3``, more than one LLR write per burst in ``seq_msgs`` and the data path.
A ``seq_pipe`` run without the select stall found no hazard at a 3-slot ring, because RING_NEXT is read and written in the same stage. We kept the stall, so the record buffer has a single entry.

Verification
------------

The unit testbench (``dv/unit/dma``) plays sd_btp and the lanes and has an AXI memory with random stalls on AW, W and B, W ahead of AW, and error injection.
Its reference model follows the interface note and checks every record field, the LLR bytes with their padding, LLR_WR, REC_WR and the event pulse counts.
Drops that depend on bus timing (LLR overflow, bus error) are accepted only where they are possible: overflow in the tests that allow it, bus error only when an error response hit the burst's allocation.
A record whose write gets an error response cannot be read back, but the model still counts its status and carries its allocation end to the carrier's next RING_NEXT, because the ring advances as if the write had succeeded.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - dma_random
     - random traffic, stalls on all channels
   * - dma_random_busy
     - heavy traffic, long runs, 40% stalls
   * - dma_stall_drop
     - long W stalls drop bursts of one heavy carrier, the others lose none
   * - dma_ring_full
     - 3-slot record ring and slow software
   * - dma_llr_space
     - small LLR rings
   * - dma_bus_error
     - error responses on LLR writes
   * - dma_rec_error, dma_rec_error_s12, _s14, _s15, _s16
     - error response on the first record write after ticket 50, on seeds 7, 12, 14, 15 and 16
   * - dma_reset
     - reset in mid-traffic with the memory reset, ticket in the first clock after
   * - dma_sticky_run
     - the R3 sequence across a plan switch, with the run's first and last tickets dropped for a plan reason
   * - dma_ring_next
     - records of one carrier back to back with and without allocation
   * - dma_llr_cut_idle
     - LLR rings of three carriers cut to at or below LLR_WR whenever the block is idle (24 cuts), LLR_RD written with LLR_WR or 0
   * - dma_rec_cut_idle
     - REC_SIZE cut to at or below REC_WR whenever the block is idle, with stalls
   * - dma_rec_cut_stale_rd
     - LLR and record rings cut with LLR_RD and REC_RD left at or beyond the new sizes, software away for 3,000 clocks
   * - dma_ring_move_idle
     - idle cuts that also move LLR_BASE and REC_BASE
   * - dma_ring_cut_run_same_base
     - 30 ring sizes changed at random clocks while traffic runs, bases kept
   * - dma_ring_cut_run_1, dma_ring_cut_run_2
     - the same with bases moved too, known failing (README, Known issues)
   * - dma_overflow_hang, dma_overflow_data
     - write responses held back on 95 % of clocks, so that staging slices fill and bursts are dropped for LLR overflow at their first item, known failing (README, Known issues)
   * - dma_base_flip
     - LLR_BASE of every carrier written back and forth about every 40 clocks between two bases of different 4 KB phase, sizes kept, B stalled 95 % of clocks so that chunks wait and issue right after a response. Every AW against the 4 KB rule, every LLR word at its offset under a base that held during its burst, and at least 20 AWs (at least one per carrier) issued in the first clock after their carrier's base changed

All pass but dma_ring_cut_run_1 and _2 and dma_overflow_hang and _data (``make test-unit/dma``), and dma_rec_error also passes on seeds 9 to 26 (``+seed=N``), which are not in the list.
The SymbiYosys run in ``formal/dma`` proves the sequencer at two carriers without a bound (k-induction with strengthening invariants, see the verification plan): records leave in sequence order, the queue and run account for every ticket without a record, open tickets stay in the queue, and a ready head leaves when the ring has room.

Synthesis and layout
--------------------

``sd_dma`` is laid out in two runs: ``sd_dma_rest`` (``sd_dma`` with ``sd_dma_axi`` left out, its connections as pins) and ``sd_dma_axi``.
SG13G2 has no flop with an enable, so a register that holds loops through a mux from its own output, and that short path takes a hold buffer in layout.
A register therefore keeps an enable only where it must hold its value:

* The packer's stage registers and the staging read delays (``rd_odd_d1_r`` in the packer, ``rd_lane_r`` and ``rd_last_r`` on the AXI side) load in every clock.
* The sequencer's select stage holds the record from the pick until it is taken, and the per-carrier state of the packer, the sequencer and the AXI side holds between events, so they keep their enables.

The record buffer keeps no copy of the record, which also keeps 190 pins out of ``sd_dma_rest``.

.. list-table:: ``sd_dma`` runs (``make synth-<run>``, ``make pnr``)
   :header-rows: 1

   * - run
     - cells
     - flops
     - layout (``syn.rst``, Runs)
   * - ``sd_dma_rest``
     - 26,384
     - 3,637
     - macros in edge columns, no overflow in global routing, 3,759 hold buffers (13.5 %), 1 short after detailed routing and 4 violations in the routing after antenna repair when the run was stopped
   * - ``sd_dma_axi``
     - 47,928
     - 6,271
     - routed, no router DRC violation, 5,762 hold buffers (12.0 %), setup missed at the slow corner by 0.816 ns (below)

Cells are standard cells, and the 22 SRAM macros of ``sd_dma_rest`` are not counted.
The 464 flops that ``sd_dma_axi`` gained hold each carrier's next write address (16 carriers of 29 bits).
After flow synthesis the worst setup slack of ``sd_dma_rest`` is 4.042 ns at the slow corner, and the one-stage LLR count of stage 1 has 7.251 ns.
In a flow run up to clock tree synthesis on earlier RTL, the tightest setup path (0.36 ns at the slow corner) ran from the AXI side's read positions through the packer's room check to its drop notes.
Both of its ends are pins of the split, so it is a path inside ``sd_dma`` that only the joined netlist of ``make synth`` times whole.

Setup of sd_dma_axi
^^^^^^^^^^^^^^^^^^^

The ``make pnr`` run of ``sd_dma_axi`` misses setup at the slow corner by 0.816 ns, with a total of -95.136 ns over 331 endpoints.
Every failing path starts at the write credit count (``credit_r``) and passes through the round-robin choice of the next LLR carrier (``llr_ok``, ``llr_carrier``) in the same clock.

* Eleven end at the staging read word (``o_rd_word``), after about 35 cells and a hold delay cell of 0.6 ns, which the port's minimum output delay asks for.
* 320 end in the word offsets of the active bursts (``act_offset_r``, -0.470 ns at worst), where the chosen carrier's offset, chunk length and ring size are selected, added and compared.

No path into the address FIFO fails, because the address is now registered in the candidate stage.
``make synth`` meets these paths, because it times ideal clocks without wires.
The choice has to be registered before the staging read and the offset update. That pipeline stage would change the engine's read latency and the record bypass rule, and this revision does not make it.

Hold buffers of sd_dma_rest
^^^^^^^^^^^^^^^^^^^^^^^^^^^

``sd_dma_rest`` is far above the 5 % of hold buffers that the layout plan allows, and where its buffers sit in the ``make pnr`` run has not been traced.
The latest trace is from a flow run up to clock tree synthesis on earlier RTL, whose stage registers had no enables (27,928 cells, 4,129 flops, 4,817 hold buffers).
That run captured the ports at one virtual-clock latency for both corners.
We followed the worst hold path through each buffer (OpenSTA in the flow's ``4_1_cts.odb`` with placement parasitics).
Stages 1 and 4 below are the stages of that RTL, whose ring-distance stage is now stage 2.

.. list-table::
   :header-rows: 1

   * - endpoint
     - buffers
     - largest groups
   * - registers that hold, through their own mux
     - 1,844 (38 %)
     - ``last_next_r`` 384, LLR_WR (``wr_r``) 320, ``head_r`` 256, the packer's nibble counts 253, ``in_end_r`` 192, slot states 128
   * - SRAM inputs fed from input pins
     - 1,163 (24 %)
     - estimate tables from ``i_hdr`` 983, identity table from ``i_ticket`` 155
   * - registers fed from input pins
     - 1,151 (24 %)
     - ring size and read pointer in packer stage 4 from ``i_llr_ring`` 497, packer stage 1 from ``i_llr`` and ``i_hdr`` 330, the record address from ``i_rec_ring`` 112
   * - registers copied from another register without logic between
     - 515 (11 %)
     - the packer's item and sequence number from stage to stage
   * - SRAM inputs fed from registers
     - 143 (3 %)
     - allocation tables and staging banks

An SRAM data input has a hold time of 0.3 to 0.45 ns at the fast corner and about 1 ns at the slow corner.
An input pin that feeds a macro directly took about four buffers (983 on the 230 data pins of the estimate tables), and a register that feeds one about one (83 on the 128 data pins of the allocation tables).
A register fed from an input pin took about three: 330 on the 120 flops of stage 1, 497 on the 172 ring-distance flops and 112 on the 32 flops of the record address.
A register in front of the estimate table (230 flops) would move most of each pin's buffers to its own input and add a register-to-macro path, and would save about one buffer per flop at best.
In the hold proxy below, such a register and its path to the macro fall further below the margin together than the direct path, at every tree latency from 0.36 to 1.2 ns (221 against 187 ns of summed hold deficit on the estimate tables at 1.0 ns).
The estimate and identity tables are therefore fed straight from the pins.

The present RTL keeps fewer registers than the traced one:

* The packer counts the LLR bytes and words in one stage instead of three, so two stages of item and sequence registers and the intermediate counts are gone (about 230 flops, most of them direct copies).
* The select stage holds the record from the pick, and the table stage keeps no copy of its fields (60 flops).
* The state of carrier 8 is held at zero and removed in synthesis (about 145 flops), and RING_NEXT is kept in words (45 flops).

The hold proxy counts endpoints without a layout run.
OpenSTA reads the netlist of ``make synth-sd_dma_rest`` with the fast-corner libraries of the cells and macros and the SDC of that time, whose ports were timed against a virtual clock, and a source latency of 0.36 ns on ``clk`` stands in for the tree.
Every hold endpoint below the flow's 0.2 ns margin is counted once and sorted by its worst path.
The script is kept outside the repository and run outside make.

.. list-table::
   :header-rows: 1

   * - endpoint
     - traced RTL
     - present RTL
   * - output ports
     - 939
     - 905
   * - registers that hold, through their own mux
     - 1,828
     - 1,715
   * - registers copied from another register without logic between
     - 468
     - 292
   * - registers fed from another register through logic
     - 129
     - 21
   * - SRAM inputs fed from input pins
     - 385
     - 385
   * - SRAM inputs fed from registers
     - 728
     - 750
   * - registers fed from input pins
     - 0
     - 0
   * - all
     - 4,477
     - 4,068

On the traced RTL the counts of holding loops and direct copies match the buffers that the flow put on them (1,844 and 515).
The port counts do not, because the proxy's ports see the virtual clock's latencies against a tree of 0.36 ns, so it finds no input pin to register below the margin and 939 output ports that the flow did not buffer.
What remains on the present RTL is per-carrier state that must hold (LLR_WR, RING_NEXT, the sequence heads, the nibble counts, the allocation ends, the slot states), the pins of the split and the input pins.
