# Shelduck-BDM

Shelduck-BDM is a 15-carrier MF-TDMA burst demodulator for the return link of a satellite hub.
It takes one complex 64 Msps ADC stream, serves carriers of 200 ksym/s to 3.2 Msym/s on a 4 MHz grid, demodulates pi/2-BPSK, QPSK and 8PSK bursts of 64 to 4,096 symbols, and writes soft bits and one record per scheduled burst to memory for an external FEC decoder.
The block is hand-written SystemVerilog for IHP SG13G2 on one 64 MHz clock.

```
             +-------+   +---------+  lane 0 (carriers 0-7)
 ADC I/Q --->| sd_fe |-->| sd_chan |==+==> sd_tune -> sd_mf -+-> sd_det --> sd_est -> sd_trk -> sd_map --+
 12 bit      +-------+   +---------+  |                      +-----------> (ring)                      |
                                      +==> lane 1 (carriers 9-15), same chain ------------------------+-> sd_dma -> AXI4
                                                                                                       |
 APB4 <-> sd_regs (registers, IRQ)      sd_btp (time base, plan banks, apertures, tickets, enables) --+
```

## Features

- DC removal and band power meter on the input.
- 16-channel 2x oversampled polyphase channelizer (192-tap prototype, 2-parallel pipelined 16-point FFT), two channel samples per clock.
- Per carrier: NCO of plus or minus 2 MHz and a halfband cascade decimating by 2^d, served in fixed 8-sample blocks with state in SRAM.
- Folded 33-tap RRC matched filter (roll-off 0.2, 0.25 or 0.35 at run time), cubic Farrow interpolator and Gardner loop held until the burst's timing correction.
- Non-coherent unique-word detection on both sample phases in 16-symbol segments, normalized by power, with a per-UW threshold and a four-sample maximum search.
- Data-aided estimates of timing, frequency, phase, amplitude and SNR, payload buffered in SRAM so the first payload symbol is already corrected.
- Decision-directed carrier loop with a programmable phase window (fixed or tracking reference) and max-log LLRs of 4 or 6 bits.
- Double-buffered burst time plan of 1,024 entries with banked carrier settings, switched at superframe boundaries, internal or external superframe timing.
- 64-bit AXI4 write master for per-carrier LLR rings and a record ring, with a record sequencer that never loses or duplicates a record.
- Per-carrier enables from the plan, so a carrier's chain runs only from its aperture to the end of its burst.

## Layout

| folder | contents |
| --- | --- |
| rtl/ | RTL, one folder per unit, file lists `rtl/sd_bdm.f` and `rtl/<unit>/sd_<unit>.f` |
| dv/ | unit testbenches (`dv/unit`), reference model (`dv/model`), top-level testbench (`dv/top`), test lists (`dv/tests.d`) |
| doc/ | specification (`design.rst`, `interface.rst`), design review, verification plan, unit notes |
| sw/ | C register header `sd_bdm_regs.h` |
| syn/ | elaboration and synthesis scripts |
| model/ | Murphi models of the record sequencing protocol |
| scripts/ | mutant draw and run |

## Use

The tools are Verilator 5.052, slang, Yosys with read_slang, Python 3 with NumPy and SciPy, and rumur for `make model`.

```
make lint    # Verilator -Wall and slang on the shipped design
make elab    # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test    # every unit and top-level test on fixed seeds, from random initial state
make model   # Murphi models of the record sequencing (outside CI)
```

CI runs `bash .ci/run`, which installs SciPy and runs `make lint elab` and `make test`.

## Measured results

## Known issues
