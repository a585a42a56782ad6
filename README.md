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
| dv/ | unit testbenches (`dv/unit`), reference model (`dv/model`), top-level testbench (`dv/top`), gate-level benches (`dv/gate`), test lists (`dv/tests.d`) |
| doc/ | specification (`design.rst`, `interface.rst`), design review, verification plan, unit notes, synthesis and layout notes (`units/syn.rst`) |
| sw/ | C register header `sd_bdm_regs.h` |
| syn/ | elaboration, synthesis, timing and layout scripts, one config and SDC |
| model/ | Murphi models of the record sequencing protocol |
| formal/ | SymbiYosys harnesses of the plan switch and the record ordering, equivalence proofs of two mutants |
| scripts/ | mutant draw and run, coverage report |

## Use

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Python 3 with NumPy and SciPy, rumur for `make model`, and the OpenROAD flow with the IHP SG13G2 PDK and Icarus Verilog for the targets outside CI.

```
make lint      # Verilator -Wall and slang on the shipped design
make elab      # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test      # every unit and top-level test on fixed seeds, from random initial state
make formal    # SymbiYosys: plan switch and record ordering, equivalence of mutants M22 and M23
make coverage  # line and branch coverage of the RTL over every test
make mutants   # the deliberate test bugs of dv/mutants.tsv, each on a copy
make model     # Murphi models of the record sequencing (outside CI)
make synth     # unit-by-unit synthesis, buffered timing, the joined chip timed as a whole (outside CI)
make synth-sd_det  # one unit's synthesis and timing (outside CI)
make pnr       # layout of the units in PNR_UNITS with the stock OpenROAD flow (outside CI)
make gate      # unit netlists from X in Icarus, one top-level test with netlists in Verilator (outside CI)
make gate-chip # the whole chip's netlist from X in Icarus (outside CI)
make gate-ram  # the SRAM macro mapping against the flop model in Icarus (outside CI)
```

CI runs `bash .ci/run`, which installs NumPy and SciPy and runs `make lint elab formal coverage mutants test`.

`make pnr` lays out each unit of `PNR_UNITS` on its own. A run named `<unit>_lc2` lays the unit out with two channels per lane instead of eight (`SD_LANE_CHANNELS`), which keeps its structure and shrinks its per-channel state.
`doc/units/syn.rst` says which units have been laid out whole, which at a reduced size, and which runs did not finish on this machine.

## Release status

This revision is not release 1.0.
Every feature of the requirements is built and reached from the ports, except that no top-level test makes a timing correction arrive late or overflows the sample ring of sd_est (the unit tests do both).
Only sd_fe has been laid out, the whole chip has not been synthesized and timed in one run, and sd_det and sd_est do not yet meet 64 MHz before buffering.
The known issues below list everything that is open.

## Measured results

Figures from `make test` on this revision (fixed seeds), except where another make target is named. Each line names the test that printed it.

| figure | target | measured | test |
| --- | --- | --- | --- |
| uncoded QPSK BER at Eb/N0 7 dB, 512-symbol payloads, random phase, timing, +-1% frequency, 3.2 Msym/s | theory at 6.5 dB, 1.40e-3 | 9.77e-4 | top_ber |
| the same at 0.8 Msym/s (d = 2) | 1.40e-3 | 9.93e-4 (122,880 bits) | top_ber_d2 |
| the same at 0.2 Msym/s (d = 4) | 1.40e-3 | 1.09e-3 (81,920 bits) | top_ber_d4 |
| QPSK BER at Eb/N0 7 dB, 4,096-symbol bursts at levels -10 to +10 dB, 100 ppm symbol clock offset | 1.40e-3, no slip | 8.19e-4, no slip in 10 bursts | top_gardner_level |
| bursts detected at Es/N0 2 dB, 64-symbol UW, 3.2 and 1.6 Msym/s | at least 99% | 100% (1,584 of 1,584) | top_detect |
| false detections in noise-only apertures | at most 2 in 2,000 | 0 in 2,070 | top_detect |
| bursts detected at Es/N0 2 dB and false detections at 0.2 Msym/s (d = 4) | 99%, at most 2 in 2,000 | 100% (981 of 981), 0 in 2,079 | top_detect_d4 |
| residual phase error through sd_trk, QPSK at Es/N0 10 dB, carrier loop gains 2^-5 and 2^-11 | at most 3 degrees RMS | 2.97 | top_trk_phase |
| the same with the testbench's default gains 2^-4 and 2^-9 | reported | 3.27 | top_trk_phase +car_kp=4 +car_ki=9 |
| UW phase estimate error, QPSK at Es/N0 10 dB | reported | 2.37 degrees RMS | top_phase |
| per-carrier active cycles, plan at 25% load, lengths and apertures over their full ranges | at most 35% | 26.2% | top_power |
| the same with 64-symbol bursts only | reported | 42.0% | top_power |
| detector word length: loss against 16-bit samples at 50% and 90% detection | at most 0.1 dB | 0.035 dB and 0.057 dB | det_curve |
| channelizer SQNR against the floating-point model | at least 60 dB | 67.3 dB worst stimulus | chan_small |
| channelizer prototype alias rejection, passband ripple to 2.4 MHz | at least 80 dB | 86.0 dB, 0.00035 dB | chan tests (check.py) |
| matched filter and Farrow SQNR | at least 60 dB | 75.2 dB worst roll-off | mf_resp_r20/25/35 |
| Gardner loop gain spread over -10 to +10 dB | within a factor of 2 | 1.33 (roll-off 0.2), 1.14 (0.35) | mf_level |
| estimator time per detection, eight aligned carriers | at most 160 clocks | 99.3 clocks | est_catchup |
| tracker loop latency | at most 14 clocks | 12 clocks | trk_latency |
| RTL line and branch coverage over every test | at least 90% | 99.2% lines (4,332 of 4,365), 98.5% branches (5,340 of 5,419) | make coverage |
| layout of sd_fe at 64 MHz: nets routed, router DRC, worst setup and hold slack at slow / fast | all routed, none, no negative slack | all 11,569 routed, 0, setup 5.953 / 10.192 ns, hold 0.556 / 0.037 ns | make pnr |
| mutants (30 rows, M31 to M34 drawn to replace rows whose lines are gone) | every one killed, proved equivalent or waived (at most two waived) | 27 killed, 2 proved equivalent (M22, M23), 1 waived (M16) | make mutants |

`make formal` proves the record ordering (sd_dma_seq at two carriers and a full queue of four, k-induction) and the superframe timer and bank switch of the plan (both superframe modes, PDR) without a bound.
That every ticket carries the bank decided for its superframe is proved on the whole sd_btp in both modes without a bound (k-induction at a bank lead of 64 clocks and two enabled carriers).
Mutants M22 and M23 are proved equivalent by `make formal-equiv-M22` and `make formal-equiv-M23`.
The record sequencing protocol passes its two Murphi models (`make model`).

Synthesis figures per unit, before and after this revision's area work, are in `doc/units/syn.rst`. Counting both lanes, the standard cells went from 3.69 to 2.77 million cells and from 46.1 to 37.0 mm2 (`syn/synth_unit.sh` per unit, the step of `make synth` that synthesizes one unit).

## Known issues

Failing tests listed in `dv/known_failing.list` are reported by `make test` but do not fail it.

- top_late_corr: no top-level test makes a timing correction arrive after its payload has ended, so the discarded correction and the readout that interpolates a whole payload are tested only in their units (mf_late_corr, est_discard). With every carrier at 3.2 or 2.5 Msym/s, aligned UWs and 32-symbol payloads, the estimator (99 clocks per detection) still delivers every correction in time, and CNT_LATE_CORR read 0 in every top-level test.
- top_opening: 5 of 892 bursts sent at Es/N0 25 to 28 dB with frequency offsets near 1% of the symbol rate and a 32-symbol UW report Es/N0 18.5 to 19.5 dB, below the estimate's tolerance. Their start offsets and LLRs are right. The SNR estimator's noise term is not found free of the frequency offset at this SNR; the cause is open.
- No top-level test overflows the sample ring of sd_est. Within the specification's limits no valid plan can overrun it (the readout takes a carrier's symbols at least once per 14 clocks, against at most one arriving per 20), so the overflow status is tested only by est_overflow.
- No tracker update outside its window is checked by the concurrent assertion a_update_in_window inside sd_trk, which runs in every top-level test. The accept event is not visible at any port, so the scoreboard checks it only through its effect (no slip, no bit error).
- The peak phase error of the tracker exceeds the plus or minus 6 degrees of the phase budget (21.0 degrees in top_trk_phase, 10.2 in trk_phase_track). It is loop noise, not a slip, and the RMS figure meets its target.
- top_trk_phase meets 3 degrees RMS with the carrier loop gains 2^-5 and 2^-11 (2.97); with the testbench's default gains 2^-4 and 2^-9 it reads 3.27. The margin at the chosen gains is small and was measured on one seed.
- The power plan of 64-symbol bursts only keeps carriers active on 42.0% of cycles (top_power). The requirement's figure of 35% is for a plan with lengths over their full range, which reaches 26.2%.
- Timing is not closed. Before buffering, sd_det fails by 18.16 ns from its decision-stage channel register (fanout 1,009) and sd_est by 5.01 ns at 53 endpoints where a multiplexer indexed by rot_count_r feeds a multiply (`syn/synth_unit.sh`). Buffered timing was run on sd_fe, sd_map and sd_regs only. The whole chip has not been synthesized and timed in one run: a single flow run was stopped after 2 h 15 min before ABC, and the unit-by-unit `make synth` that joins the netlists did not complete on this machine.
- One layout has finished (`make pnr`). sd_fe routes every net with no router DRC violation and no negative setup or hold slack at the slow and fast corners (setup 5.953 ns and 10.192 ns, hold 0.556 ns and 0.037 ns, 11,568 cells at 47.9% utilization). sd_regs needed 5,259 hold buffers (28,058 cells from 16,126) against the 0.5 ns minimum input delay and was stopped in global routing, and sd_map was stopped in clock tree synthesis. The eight larger units are not laid out, and reduced sizes would need RTL changes in sd_chan and sd_tune.
- Gate level: the unit netlists of sd_fe, sd_map and sd_regs leave reset from X with every control output known in Icarus (`make gate`). The whole chip needs about 35 GB in Icarus and does not fit this machine, and the top-level test on netlists has not run to completion.
- The ticket-bank proof of the plan switch (`make formal-btp`) is unbounded but covers two enabled carriers with at most two entries per superframe at a bank lead of 64 clocks, and assumes the time base below 2^47 clocks. Past 2^48 clocks (about 51 days at 64 MHz) the time base wraps, and the due test and slot checks of sd_btp compare instants without regard to the wrap.
- sd_det scales its 9-bit word from the noise after each cold opening, so bursts above about 32 dB Es/N0 clip, and a signal in items 18 to 33 after a cold opening gives a coarser scale to the whole warm chain.
- sd_mf normalizes its timing error by the burst's level measured with noise, so the loop gain scales with S/(S+N) and is half of nominal at Es/N0 0 dB. Payloads shorter than about 34 symbols after the seam end before tracking starts. By the unit's loop model the model's default timing gains (6 and 12) give a poorly damped loop and 4 and 13 are better; this was not measured.
- After a negative timing step the readout takes the mid sample before the seam when it lies within half an sd_mf input sample of the corrected instant, and the seam item otherwise, so the seam symbol can be up to half an input sample (0.125 symbol at four samples per symbol) off its instant. top_seam_8psk (8PSK at 20 dB) passes with this rule.
- sd_btp forms an opening's delay from the low 8 bits of the two instants, with an assertion that the delay is below 256 clocks.
- sd_dma picks the next record about 8 clocks after the previous one and stages 64 words per carrier and lane, so long W stalls overflow every carrier's slice in turn (each such burst is dropped and recorded).
- The specification does not give the widths of SF_LEN and SF_DELAY, whether the alignment bits of REC_BASE and LLR_BASE are kept, whether byte strobes apply to write-only, read-to-clear and W1C registers, whether a strobe is taken while RUN is clear in external mode, or when STATUS.BANK shows a switch requested while RUN is clear. top_apb and top_ext_strobe avoid these cases.
- Verilator 5.052 at -O2 was seen to mis-evaluate signed multiplies that write a wider result. The RTL sign-extends multiplier operands by hand.
