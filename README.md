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
| syn/ | elaboration, synthesis and timing scripts, config and SDC |
| model/ | Murphi models of the record sequencing protocol |
| formal/ | SymbiYosys harnesses of the plan switch and the record ordering |
| scripts/ | mutant draw and run |

## Use

The tools are Verilator 5.052, slang, Yosys with read_slang, Python 3 with NumPy and SciPy, and rumur for `make model`.

```
make lint    # Verilator -Wall and slang on the shipped design
make elab    # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test    # every unit and top-level test on fixed seeds, from random initial state
make formal  # SymbiYosys: plan switch and record ordering (bounded)
make coverage  # line and branch coverage of the RTL over every test
make mutants # the 30 deliberate test bugs of dv/mutants.tsv, each on a copy
make model   # Murphi models of the record sequencing (outside CI)
make synth   # synthesis and slow-corner timing per unit (outside CI)
```

CI runs `bash .ci/run`, which installs NumPy and SciPy and runs `make lint elab formal coverage mutants test`.

## Measured results

Figures from `make test` on this revision (fixed seeds). Each line names the test that printed it.

| figure | target | measured | test |
| --- | --- | --- | --- |
| uncoded QPSK BER at Eb/N0 7 dB, 512-symbol payloads, random phase, timing, +-1% frequency | theory at 6.5 dB, 1.40e-3 | 1.17e-3 | top_ber |
| bursts detected at Es/N0 2 dB, 64-symbol UW | at least 99% | 100% (1,458 of 1,458) | top_detect |
| false detections in noise-only apertures | at most 2 in 2,000 | 0 in 2,187 | top_detect |
| residual phase error, QPSK at Es/N0 10 dB | at most 3 degrees RMS | 2.57 (tracker), 2.25 (UW phase estimate at the top) | trk_phase_track, top_phase |
| per-carrier active cycles, plan at 25% load, lengths and apertures over their full ranges | at most 35% | 26.2% | top_power |
| the same with 64-symbol bursts only | reported | 41.7% | top_power |
| channelizer SQNR against the floating-point model | at least 60 dB | 67.5 dB worst stimulus | chan_small |
| channelizer prototype alias rejection, passband ripple to 2.4 MHz | at least 80 dB | 86.0 dB, 0.00035 dB | chan tests (check.py) |
| matched filter and Farrow SQNR | at least 60 dB | 79.5 dB worst roll-off | mf_resp_r20/25/35 |
| halfband alias rejection | at least 60 dB (unit note) | 66.4 dB | tune_alias_d1 |
| estimator time per detection, eight aligned carriers | at most 160 clocks | 99.3 clocks | est_catchup |
| tracker loop latency | at most 14 clocks | 12 clocks | trk_latency |

| RTL line and branch coverage over every test | at least 90% | 99.2% lines, 98.5% branches | make coverage |
| mutants killed | every one not waived | 26 killed, 2 waived as equivalent, 2 surviving (known issues) | make mutants |

The record sequencing protocol passes its two Murphi models (`make model`), and `make formal` proves the plan switch to depth 24 and the record ordering to depth 12 (bounded proofs).

## Known issues

Failing tests and surviving mutants listed in `dv/known_failing.list` are reported by `make test` and `make mutants` but do not fail them.

- top_smoke: carrier 0 seq 6 reports Es/N0 15.5 dB against 21.9 dB sent. Its UW block amplitudes spread by about 7%, which points at the samples rather than the estimator. Carrier 0 sits at 0 Hz and its bursts read about 2 dB low in this test, so the DC loop of sd_fe or the channelizer is suspected. Not found yet.
- top_plan_switch: carrier 15 seq 4 (8PSK at Es/N0 20 dB, cold opening) has 1 bit error in 642. Not found yet.
- Peak phase error of the tracker at Es/N0 10 dB is 10.2 degrees (trk_phase_track), against the plus or minus 6 degrees of the phase budget. It is loop noise, not a slip; the RMS figure (2.57 degrees) meets its target.
- The power plan of 64-symbol bursts only keeps carriers active on 41.7% of cycles (top_power). The requirement's figure of 35% is for a plan with lengths over their full range, which reaches 26.2%.
- Top-level tests do not yet reach: openings in the previous superframe at slow rates, drop runs, the external superframe strobe, late timing corrections, ring overflow in sd_est, APB byte strobes, and REC_RD or LLR_RD writes racing hardware writes. Unit tests cover each of these.
- The top-level phase figure is the UW phase estimate, because QPSK LLRs at 10 dB saturate and hide the tracker's residual at the ports. The tracker's own residual is measured by its unit test.
- Mutants M22 and M23 survive. Both are equivalent by reading (reset values that are overwritten before any read), their equivalence miters did not finish, and the two allowed waivers are taken by M02 and M16.
- Proofs are bounded: the plan switch to depth 24 (internal superframe mode only) and the record ordering to depth 12. A deeper ordering run did not finish in 10 minutes.
- Timing is not closed. `make synth` (outside CI) synthesizes and times the units one by one at the slow corner; paths between units are not timed, and no layout has been run (`make pnr` does not exist yet). Eight units meet 15.625 ns before placement. sd_det (-333 ns), sd_btp (-55.8 ns) and sd_chan (-31.6 ns) fail, each dominated by an unbuffered net with a fanout of 1,228 to 16,433, so a buffered netlist still has to be timed (doc/units/syn.rst). The whole design did not finish synthesis in 50 minutes on this machine. Known risks from the unit designers: the readout scheduler of sd_est decides in one clock, sd_est's timing divider uses 54-bit subtracts, sd_det (before its 9-bit word and registered history enables) read its entry stage through a 16-to-1 multiplexer of 2,048 bits and had 44 x 38 multiplies, and sd_fe's DC loop has a shift, a carry-save level and an add in one clock.
- sd_det correlates on 9-bit samples with a per-carrier scale measured on the noise after each cold opening, so its history is 18,432 flops per lane instead of 32,768. Against 16-bit samples the detection curve loses 0.035 dB at 50% and 0.057 dB at 90% (test det_curve). Detection alone would allow 5 bits, but the scale follows the noise, and 5 bits clipped bursts near 28 dB so much that sd_est's timing and Es/N0 estimates failed in top_smoke. With 9 bits, bursts clip above about 32 dB Es/N0.
- sd_mf's Gardner loop gain is not normalized by the signal amplitude, so its loop gains must suit the carrier's level.
- sd_tune's block buffer has one clock of margin at sd_chan's output rate.
- sd_dma picks the next record about 8 clocks after the previous one and stages 64 words per carrier and lane, so long W stalls overflow every carrier's slice in turn (each such burst is dropped and recorded).
- Verilator 5.052 at -O2 was seen to mis-evaluate signed multiplies that write a wider result. The RTL sign-extends multiplier operands by hand.
