Design review
=============

The plan was reviewed before design work by reviewers who saw only the requirements and the plan.
They worked concrete cases through it and reported the faults they could show.
A second set of cases, found by reading the plan and the requirements, was worked into the specification later.
The table keeps each case, its severity, the fix, and the test or run that covers it.
A test named here that does not pass yet is listed in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Back-to-back bursts k (S = 1000, length 96, A = 16) and k+1 (S = 1096) at 3.2 Msym/s. Feeding stopped at k's latest end or at k's miss, inside k+1's window, so k+1 was missed.
     - high
     - One feed-until instant per carrier, the latest need of any open burst. A detection or miss lowers only its own burst's need.
     - btp_feed, top_smoke, top_b2b, top_opening
   * - R2
     - Superframe-relative time. A window closing after the superframe count restarts never closes, and an entry at S = 0 opens without fill time.
     - high
     - Free-running 48-bit time, per-carrier symbol period, intervals counted from the opening, openings in the previous superframe, bank decided a fixed lead before the boundary.
     - btp_plan, btp_sf_edge, top_smoke, top_early_open, top_ext_strobe, make formal (plan switch, unbounded)
   * - R3
     - Drop run not sticky. Queue holds 10 to 13, 14 joins a run, 10 is written, 15 is queued, 16 finds the queue full: a record is lost or 15 overtakes 14.
     - high
     - While a run is pending, every later ticket of the carrier joins it.
     - make model (seq_msgs_not_sticky shows the counterexample), dma_sticky_run, top_drop_run, make formal (record ordering, unbounded)
   * - R4
     - Reset in mid-burst with 6 of 16 beats sent: the next record's beats complete the old burst.
     - high
     - No second reset domain. The AXI interconnect is reset with the block, and software quiesces (RUN cleared, IDLE) before a reset of the block alone.
     - top_reset, top_quiesce
   * - R5
     - Fixed window reference drifts with a residual frequency error and then rejects every update.
     - medium
     - In fixed mode the reference advances by the loop's frequency integrator only.
     - trk_phase_fixed, trk_walk, top_walk, top_slip_qpsk_uw32 (the failing case with 512-symbol payloads, where the reference still lags after a large UW frequency error)
   * - R6
     - The eighth of eight aligned corrections lands after its payload and would act on the next burst's UW.
     - high
     - Corrections and seam flags carry the ticket. A late correction is discarded and the whole payload is interpolated.
     - mf_late_corr, mf_back_to_back, est_discard, est_seam, est_reset_seam (a seam from before a reset is not taken by the next burst with its ticket), top_b2b, top_seam_8psk, top_late_corr (every carrier at 3.2 Msym/s with aligned back-to-back 96-symbol bursts and the 64-symbol UW, where the last correction of lane 0 is discarded in all 31 groups and CNT_LATE_CORR reads 31, with every payload symbol and LLR sign checked)
   * - R7
     - Gardner loop and estimator correct the same timing error, leaving up to 0.145 T.
     - high
     - The loop is held at the nominal rate from the opening or the previous payload end until the burst's correction.
     - mf_gardner, mf_warm_open, mf_level, top_ber, top_ber_d2, top_ber_d4, top_gardner_level, top_ber_8psk_1e2, top_ber_8psk_1e3 (8PSK BER against theory)
   * - R8
     - One threshold per carrier cannot serve UWs with two and four segments.
     - medium
     - Each UW table entry carries its own threshold.
     - det_edges and det_random check every outcome against the model with a threshold per UW entry. det_pd_uw48, det_fa_uw48, det_pd_uw32 and det_fa_uw32 measure detections at Es/N0 2 dB and false detections in 2,000 noise-only apertures of the 48- and 32-symbol UW at the model's thresholds (1051 and 2056). top_detect_uw48 and top_detect_uw32 measure the detection rates and false detections of the same UWs at the top, in both lanes. det_pd, det_fa, det_curve, top_detect and top_detect_d4_1 to top_detect_d4_3 measure the 64-symbol UW
   * - R9
     - Recursive state never initialized, so a run from unknown state stays unknown.
     - medium
     - Every recursive state is set at reset or at a cold opening. Only delay lines may start unwritten.
     - Covered in two-state form only. top_twin_miss, top_twin_b2b, top_twin_plan_switch, top_twin_axi_drop, top_twin_drop_run and top_twin_gate_mix run a second ``sd_bdm`` beside the DUT on the same inputs, each block from its own random initial state, and require equal outputs in every clock from reset (payloads where their valid defines them). They pass through cold and warm openings, detections, misses, drops of six of the seven reasons (not ring overflow), a plan switch, every modulation and both LLR widths, so no output of those runs depends on state that was not set (``verification.rst``, Twin bench). The starts are random 0 and 1, never X, so the check finds such a state only where the two random values differ in a way that reaches an output, on one seed per test in ``make test`` (two more seeds were run by hand). No run from X opens a burst in the lane units that hold the recursive states of this finding (sd_tune, sd_mf, sd_det, sd_est, sd_trk), so the failing case as stated stays open, and the README lists it among its known issues. ``make gate-reset`` (reset from X in Icarus) has passed on the netlists of all eleven units and the second lane's sd_tune, and ``make gate-chip`` on a whole-chip netlist (the synthesis notes give the revisions), but both check the control outputs after reset with the inputs at zero, not the states set at an opening
   * - R10
     - Enables above 35% on short bursts with a fixed 32-sample block and feeding to the latest end.
     - high
     - Fixed 8-sample tuner blocks (C2), detection lowers the feed end, the active bit falls when the last symbol leaves sd_map.
     - top_power: with 64-symbol bursts only, active on 42.0% of cycles against the target of 35%, not met (top_power_active_64sym_max), and with lengths and apertures over their full ranges on 26.2% (top_power_active_max, the only figure that the test checks)
   * - R11
     - A 27-clock tracker loop lets the ring overflow after about 950 payload symbols, and eight aligned bursts need an estimate every 160 clocks.
     - medium
     - Tracker loop latency at most 14 clocks. Estimator at most 160 clocks per detection on average.
     - trk_latency (one carrier's symbols read every 14 clocks equal those read 40 to 90 clocks apart), est_catchup (133.5 clocks per detection, the worst of six groups, ``make test-est_catchup``), top_late_corr (85 clocks per detection with the 64-symbol UW)
   * - C1
     - A warm opening on a carrier still in use zeroed the tuner NCO phase and cleared the detector's power and history, turning the end of the earlier burst or its detection bad.
     - high
     - Openings are cold or warm. Only a cold opening (carrier inactive) initializes recursive state, and a warm one only queues the descriptor.
     - tune_warm_open, tune_cold_open, det_warm, est_opening, top_b2b, top_opening
   * - C2
     - Tuner blocks of 8 * 2^d samples overrun the ping-pong buffer and break the latency bound when one lane mixes d = 0 and d = 4.
     - high
     - Every carrier is served in fixed 8-sample blocks, and its whole state loads and stores within one block time.
     - tune_mixed_d0_d4, tune_full_mixed
   * - C3
     - A rate change after prefetch opens the next burst at a time computed from the old rate, and unbanked settings break either the old plan's last bursts or the new plan's first.
     - high
     - Carrier settings are banked with the plan, captured at prefetch and carried in the descriptor. An entry whose chain settings differ while the carrier is still active is dropped as a plan conflict.
     - btp_rate_switch, top_plan_switch, top_switch_mid, top_rates
   * - C4
     - In external strobe mode an entry at S = 0 at 200 ksym/s must open 6,720 clocks before a strobe that has not arrived.
     - high
     - The strobe is advance notice. The superframe starts SF_DELAY clocks after it, and SF_DELAY is at least the bank lead time.
     - btp_ext_strobe, top_ext_strobe, make formal (plan switch in both superframe modes, unbounded)
   * - C5
     - The ring space of a burst dropped after allocation is never freed, so every later burst of the carrier is dropped for LLR space.
     - high
     - Every record carries RING_NEXT, the ring offset after the carrier's last allocation, and software copies it to LLR_RD.
     - dma_ring_next, top_axi_drop, top_axi_stall_all, top_drop_run
   * - C6
     - A drop run that spans a plan switch cannot rebuild superframe and entry numbers for its records.
     - medium
     - Drop-run records carry ID_VALID = 0. Software identifies those bursts by sequence number.
     - dma_sticky_run, top_drop_run
