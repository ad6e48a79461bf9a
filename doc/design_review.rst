Design review
=============

The plan was reviewed before any design work by reviewers who had only the requirements and the
plan. They worked concrete cases through it and reported the faults they could show. A second
reading of the plan against the requirements raised five more cases (R13 to R17), and
verification raised eleven more (R18 to R28). A later change of the plan, the code-rate
handover and the coasting rules of fast reacquisition, was reviewed in the same way (H1 to H5),
and the rows after it come from verification and layout of that change. Each row below
gives the failing case, its severity, the fix, and the test or run that covers it. Test names
are ``<testbench>.<test>`` from ``dv/tb/<testbench>/tests.txt`` and run under ``make test``
unless the row says otherwise. A row marked open has no covering test yet, and the README lists
it as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 27 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The code NCO counted chips while its carry stepped a half-chip register, so the replica ran
       at half rate and early and late sat a full chip from prompt.
     - serious
     - The code NCO counts half-chips (increment 2 Rc / 20.833 MHz), and every rate term is in
       those units.
     - ``codegen.rate_0p5`` and ``codegen.rate_5`` count half-chip steps against the programmed
       rate. The chip-accounting assertions of ``apd_codegen_checker`` run in every build that
       contains the code generator, and ``make formal`` proves chip accounting of the chip
       register at a 4-stage and a 3-stage LFSR (abc pdr, unbounded).
   * - R2
     - Aiding added on top of a loop that already carried the code Doppler doubled the code rate
       at carrier lock.
     - serious
     - The loop integrator is in rate units. Aiding is the ratio times the Doppler change since
       engagement and is folded into the integrator when carrier lock is lost. Narrowing is
       held for four time constants of the pull-in loop and then taken in gears, so the
       integrator has taken up the code Doppler before the gains drop.
     - ``dll.track_aid``, ``dll_smoke.aided_ramp`` (engagement and loss under a 500 Hz/s ramp),
       ``dll.gear_hold``, ``dll_smoke.aid_pullin_residual`` and the no-step assertions of
       ``apd_dll_checker`` on every update. ``top.top_code_dropout_5m_2k5`` takes 5 Mchip/s
       through carrier lock and a 10 ms fade at the top level, and
       ``top.top_code_dropout_5m_20k`` the same at 20 kHz. ``top.top_code_dropout_5m`` at
       60 kHz, whose single code-rate bin leaves 143 chip/s, passes with the wide start (R23).
   * - R3
     - Free-running half-symbol windows sat at a random static offset, and at half a window the
       arm power dropped to a quarter, so the sweep passed the signal.
     - serious
     - A noncoherent half-symbol timing loop steers the symbol NCO from CODE_PULLIN, and the
       sweep waits for it.
     - ``symsync_smoke.chain_offset_000`` to ``chain_offset_875`` (eight offsets across a
       half-symbol at 60 dB-Hz), and ``chain_48dbhz_offset_000`` to ``_875`` with
       ``chain_48dbhz_offset_400`` at 48.7 dB-Hz. The timing detector is the product of the
       outer-window difference and the middle window, which wanders about 0.75 sample rms at
       48.7 dB-Hz. Open: offset 375 at 48.7 dB-Hz is a known issue (README).
   * - R4
     - A noncoherent arm AGC let the Costas slope vary by 2.8 between 48.7 and 54.7 dB-Hz.
     - serious
     - After preliminary lock the loop gain is normalized by the coherent power.
     - ``track.track_jitter_54`` and ``track.track_jitter_48`` measure the 2φ jitter against the
       double-precision model on the same noise, and ``track.track_bl_54`` and
       ``track.track_bl_48`` measure the closed-loop BL from a phase-step response.
   * - R5
     - Timeouts in every state dropped healthy links and looped an unmodulated carrier through
       reacquisition.
     - serious
     - Only waiting states time out, to the first state whose own lock is missing. IDLE leaves
       only on enable, DATA_VALID only on dropout or disable.
     - ``make formal`` proves the supervisor ordering and dropout properties (abc pdr, unbounded)
       and covers a SYMBOL_SYNC timeout and a sweep opened without transitions. The same
       properties run as SVA in ``apd_supervisor_checker``. ``supervisor.timeout_reentry`` and
       ``supervisor.random_*`` compare the state machine with a cycle model, and
       ``top_link.link_unmodulated`` holds PN and carrier lock through repeated SYMBOL_SYNC
       timeouts without reaching DATA_VALID. ``top_link.link_dropout`` holds DATA_VALID through a
       2 ms fade.
   * - R6
     - An apply of a structural field in mid-dwell cut a segment short or moved the replica.
     - serious
     - Structural fields are refused whole outside IDLE with an error flag. Run-time fields are
       taken at each unit's next boundary.
     - ``hostif_smoke.apply`` applies a change of every structural register in every non-IDLE
       state, ``hostif_smoke.apply_runtime`` every run-time field in every state, and
       ``hostif_smoke.apply_limits`` the value limits. ``top.top_apb_basic`` and
       ``top_link.link_apply_states`` refuse structural applies at the top, and the latter
       applies ``thresh_mult`` in mid-dwell and checks that the next dwell takes it.
   * - R7
     - Long coherent sums before carrier lock lost up to 10 dB at 60 kHz, and the swept residual
       could null the early and late arms.
     - serious
     - M is 32 to 64. Before carrier lock the early and late sums are cut at 48 samples and
       combined noncoherently.
     - ``dll_smoke.cut_10k`` (10 ksym/s with 30 kHz of residual carrier), ``dll.low_rate``,
       ``acq.doppler_60khz_m64``, ``acq.m32`` and ``acq.m64_clamped``, and
       ``symsync_smoke.chain_30ksym_doppler`` (+60 kHz).
   * - R8
     - After a reset or enable the first dwells compared against a stale noise floor.
     - serious
     - A training dwell with detection suppressed loads the floor after a reset, an enable, or a
       change of M, dwell length or energy shift.
     - ``acq.training_triggers`` (each trigger), ``acq_smoke.training_on_dwell_change``,
       ``acq.restart``, and ``acq_stats.false_alarm_30`` and ``false_alarm_10``, which count
       from the first dwell after each enable across a 3 dB noise step.
   * - R9
     - A ±1 replica on the band-limited signal lost 0.44 dB at 5 Mchip/s.
     - serious
     - The data path uses a prompt replica shaped to the front-end passband.
     - The loss table in doc/codegen.rst from ``rtl/codegen/gen_shaped.py --loss``, and
       ``top.top_symbol_errors_3m08_no_doppler`` and ``_5m_no_doppler`` (20,000 symbols at
       51.3 dB-Hz), which also run the double-precision receiver model on the same samples
       (``top.top_symbol_errors_model_3m08`` and ``_5m`` run the model alone). Open: both RTL
       runs miss the 0.3 dB limit, and at 5 Mchip/s the model does too (known issue).
   * - R10
     - The acquisition budget left out data-transition loss, and verify re-dwelt on a drifted
       peak.
     - serious
     - M differs from the half-symbol length by at least 0.05 sample, and each verify dwell is
       centred on the previous peak.
     - ``acq.verify_max_drift``, ``acq.code_doppler``, ``acq_smoke.search_verify_m48``, and
       ``apd_acq_rule_checker`` (the M rule) in every top-level test. ``acq_stats.detect_share_*``
       run the detection case near the frozen offset. Open: ``acq_stats.detect_paired`` does
       not yet bound the detection difference to 5 points (known issue).
   * - R11
     - A sweep pass at BL = 500 Hz took 4 to 8 s, and the sweep timeout could expire
       mid-triangle.
     - serious
     - A wider pull-in bandwidth, a sweep timeout longer than a full triangle, and full-range
       sweeps on the tracking subsystem.
     - ``carrier_smoke.sweep_51``, ``carrier_smoke.reentry_60``, ``track.track_pullin_60k``,
       ``track.track_sweep_reversal_48`` and ``track.track_beatnote``. The jitter cases of the
       tracking bench run from the bit-true front-end model. Open: the release runs
       ``track.track_sweep_full_48`` and ``top.top_design_point_48dbhz`` have not passed, and
       ``track.track_pullin_60k`` is a known issue (8.90° against 8°, model 8.89°).
   * - R12
     - The cell estimate left out part of the acquisition engine.
     - minor
     - Corrected estimate.
     - ``make synth`` (figures in the README).
   * - R13
     - The carrier loop can lock one symbol rate off frequency, where I·Q cannot see the 180°
       turn per half-symbol, and no lock-ratio threshold separates it from a true lock.
     - serious
     - During lock verification the two halves of each half-symbol are compared, a frequency
       offset rejects the lock, and the sweep resumes in its direction.
     - ``carrier_smoke.falselock_50k`` and ``carrier_smoke.truelock_50k``.
   * - R14
     - At low symbol rates with full Doppler before carrier lock, the half-symbol window energy
       no longer depends on timing, so the timing loop never settles and the sweep never starts.
     - serious
     - Until carrier lock the timing loop uses windows of at most 48 samples around each
       boundary, and hold-in uses coherent pieces of at most 48 samples.
     - ``symsync_smoke.chain_60ksym_doppler`` and ``symsync_smoke.chain_30ksym_doppler``.
   * - R15
     - With idle fill both half-symbol positions show transitions, a wrong choice can win, and
       DATA_VALID then delivers wrong symbols for ever.
     - serious
     - The resolver needs a margin, keeps counting in DATA_VALID, and a reversal returns the
       supervisor to SYMBOL_SYNC.
     - ``symsync_smoke.idle_fill`` and ``symsync_smoke.slip_and_restart``.
   * - R16
     - A spread carrier without data has no transitions, so half-symbol timing never settles
       and the carrier sweep is never reached.
     - serious
     - With no transitions in a programmed time the supervisor enters CARRIER_SWEEP with
       free-running windows.
     - ``symsync_smoke.no_transition`` and ``top_link.link_unmodulated``.
   * - R17
     - Filtering sampled ±1 chips folds out-of-band chip power back in, so a FIR replica loses
       0.37 dB at 5 Mchip/s.
     - serious
     - The shaped replica is built from the code NCO fraction with a table of filtered chip
       edges.
     - The loss table in doc/codegen.rst and ``codegen.design_point`` (shaped values
       sample for sample), and ``top.top_symbol_errors_5m_no_doppler``. Open: that run misses
       the 0.3 dB limit (known issue).
   * - R18
     - Aiding engaged on the Doppler word of one update, which at 48.7 dB-Hz carries about 2 kHz
       rms of the pull-in proportional term, so the aiding term kept a 2 to 4 chip/s bias and
       the code slipped off in track.
     - serious
     - The aiding reference and term come from a 256-update average of the Doppler word.
     - ``dll_smoke.aid_noisy_word`` and ``track.track_jitter_48``.
   * - R19
     - For a code longer than 2048 chips the verify window was cut at the edge of the
       4096-hypothesis block, so a peak that drifted across the edge failed verify.
     - serious
     - A verify centre near a line edge is moved inside the line by a slew before the dwell, and
       a resumed search takes the net delay back.
     - ``acq.long_code_high_edge``, ``acq.long_code_low_edge`` and ``acq.window_wrap_2047``.
   * - R20
     - The threshold formula for independent cells overstates the multiple for short dwells,
       because a cell of a short segment holds few independent chip sums.
     - minor
     - Short-dwell multiples come from the double-precision model by Monte Carlo.
     - ``acq_stats.false_alarm_30`` and ``acq_stats.false_alarm_10``.
   * - R21
     - After a false preliminary lock the pull-in loop wandered up to 87 kHz, and the failed
       verification folded that into the sweep, which was thrown far outside its limits and
       never found a signal near -49 kHz.
     - serious
     - The pull-in frequency is bounded to ±10.17 kHz in CARRIER_SWEEP and CARRIER_VERIFY, and
       a failed verification resumes the sweep where it stopped.
     - ``carrier_smoke.wander_bound``, ``carrier_smoke.wander_sweep`` and the release run
       ``carrier_smoke.sweep_full_48``. The release run ``track.track_sweep_full_48`` locks
       at -49.2 kHz and holds, but fails its code-error check (known issue).
   * - R22
     - In a fast reacquisition the code NCO coasted at the rate of its last sample, which
       carries the proportional term of the wide loop (84 chip/s rms), so the coast held 25 to
       65 chip/s against a true 3.67 chip/s.
     - serious
     - During a coast the code generator holds only the bin, and the code loop drives its
       integrator share with the last aiding term folded in.
     - ``dll.fast_reacq``, ``dll_smoke.fast_reacq`` and ``codegen.coast``. Open:
       ``top_link.link_fast_reacq`` is still not faster than the full sequence (known issue).
   * - R23
     - At the design point the search can detect the signal in the neighbouring code-rate bin,
       which leaves 17 to 21 chip/s for a code loop whose pull-in range at 48.3 dB-Hz is
       smaller, so PN lock is lost.
     - serious
     - Every pull-in starts with ``pull_wide`` gears above the pull gains (reset 3, with 8, 4
       and 2 times K1 over 151 ms), which hold 48 chip/s at 48.3 dB-Hz.
     - ``dll_smoke.pullin_48dbhz_late``, ``pullin_48dbhz_early``, ``pullin_5m_single_bin``,
       ``dll.wide_start``, ``dll.wide_clamp``, ``track.track_design_point_13khz``, and the
       release run ``top.top_design_point_13khz``, which reaches DATA_VALID with only
       ``CTRL.ENABLE`` written. Open: a second 13 kHz seed and the 2 kHz case, which held
       before the wide start, lose PN lock early in CODE_PULLIN
       (``top.top_design_point_13khz_seed2`` and ``top_design_point_2khz``, release, xfail),
       and the 40 kHz run has not been repeated (README).
   * - R24
     - A preliminary lock switched the arm AGC to the coherent detector for CARRIER_VERIFY. A
       slip of the 1500 Hz pull-in loop then made the gain run away (1.2 to 14 in 11 ms), the
       loop wandered 5.6 kHz off a signal it held, and verification failed. This was the cause
       of the repeated verify failures at 13 kHz.
     - serious
     - The arm AGC stays noncoherent through CARRIER_VERIFY and turns coherent in
       CARRIER_TRACK, with the fast AGC shift until the loop has settled.
     - ``carrier_smoke.sweep_13k_48`` and ``sweep_13k_48_loss1``, both of which fail on the
       former rule with the same stimulus.
   * - R25
     - The hold-in threshold was taken at the dwell start from a product that lags the floor by
       about 25 cycles, so the first hold-in dwell compared with the floor from before the last
       verify dwell.
     - minor
     - Each hold-in dwell compares with the product of the cycle before its end.
     - ``acq_stats.holdin_threshold_after_training``.
   * - R26
     - The floor is trained with the signal present, which raises it by about 1.5 % at
       48.3 dB-Hz, so a perfect prompt gives 1.026 F in hold-in, not 1.07 F. At 0.992 F a dwell
       with 1.8 dB of prompt loss misses with a probability of about 0.14.
     - medium
     - None yet (open). The acquisition notes give the false-hold and false-drop probability
       per dwell at 48.3 dB-Hz from the floor model. Hold-in dwells of 2N pieces at 0.980 F
       would give a drop probability of 2e-4 at 1.8 dB of loss, and are not built.
     - ``acq_stats.holdin_noise``, ``holdin_signal_000``, ``_010``, ``_020`` and the release
       runs ``holdin_noise_design_point`` and ``holdin_signal_design_point``.
   * - R27
     - The noise floor was stated to spread as 1/sqrt(N D / 1.5), but every cell of a dwell is
       formed from the same samples, so it spreads about sixteen times more. At N = 15,000 the
       false-alarm rate of a dwell then moves by about 40 % rms.
     - medium
     - The acquisition document now gives the spread from the floor model and its effect. The
       double-precision model gives 0.102 per dwell at a programmed 0.10 over 2,598 dwells at
       N = 15,000, 0.035 at 0.03 (17 % high) and 0.010 at 0.01. The engine run is open.
     - The acq_stats floor model (``+model_only``), and the release run
       ``acq_stats.false_alarm_design_point`` (not run yet).
   * - R28
     - At 5 Mchip/s the count of ``top.top_symbol_errors_5m`` fell inside the recovery from the
       8.7 dB step to 51.3 dB-Hz. V1 entered CARRIER_TRACK from an average biased by the
       pull-in transient, and with the loop gain at 0.3 to 0.4 of its design value until the
       coherent AGC recovered, the third-order loop rang (2.19 dB), and a second seed lost
       carrier lock.
     - serious
     - The symbol-error counts start 185 ms after the step. With the AGC rule of R24 both seeds
       hold DATA_VALID. The loop gain after a level drop of more than about 4 dB in track is
       not measured (open).
     - ``top.top_symbol_errors_5m`` and ``top.top_symbol_errors_5m_seed2`` (xfail on its
       0.3 dB limit).

Code-rate handover, fast reacquisition and layout
-------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 27 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - At 51.3 dB-Hz and above the first bin to cross can be three or four bins off. The peak
       smears over several cells, and a drift taken from fixed-rate dwells is 10 to 15 chip/s
       off.
     - serious
     - Verify closes the rate from the verify positions with a shift-subtract divider and
       hands it to the code loop, whose integrator is loaded in the same cycle as the bin
       falls to zero. The fractional position and the retune after the first verify dwell
       are specified but not built (open).
     - ``acq.handover_closed_rate``, ``dll.*`` (rate after each handover),
       ``track.track_pullin_handover_late`` and ``_early``. Open: ``acq_stats.handover_3m08``
       and ``handover_5m`` (xfail) against the model's 99 % bounds.
   * - H2
     - The slew went to the peak of the last dwell, a mid-dwell position, so the prompt could
       start about 8 dB down.
     - serious
     - The final slew goes to the latest position carried forward by the residual drift to
       the decision. The drift during the slew itself (under 0.11 half-chip) is left out.
     - ``acq.handover_closed_rate`` and ``handover_0m5`` (delay left within 1 half-chip at
       5 Mchip/s and 3 at 0.5 Mchip/s). Open: ``acq_stats.handover_0m5`` and ``handover_5m``
       (xfail).
   * - H3
     - After a failed dwell inside A of B the window sits on a noise maximum and the peak moves
       past its edge.
     - serious
     - Edge maxima give no position, positions come only from dwells that cross, and they
       unwrap modulo the code period. The predicted centre and the window sized for
       B - A + 1 dwells are specified but not built (open).
     - ``acq.handover_failed_dwell``, ``handover_wrap``, ``handover_long_code``. Open:
       ``acq_stats.handover_failed_dwell``, ``handover_wrap``, ``handover_long_code`` (xfail).
   * - H4
     - A fast pass loaded the code loop from an old search bin, and with A = 1 the drift
       divided by a zero span.
     - serious
     - The code loop is loaded with the handed-over rate, which in a fast pass is the coasting
       rate plus the residual. The residual is added only when the passing dwells span at least
       N M samples.
     - ``acq.handover_a1``, ``acq.handover_fast_coast``, ``dll.fast_reacq``,
       ``dll_smoke.fast_reacq``, ``top_link.link_fast_reacq_long_track`` (coast within
       0.03 chip/s of the stimulus after 200 ms of aided track at 500 Hz/s). Open:
       ``acq_stats.handover_a1`` (xfail) and the 60 s track (too slow to simulate).
   * - H5
     - The coast rate left out the aiding term, and a smoother that kept running after the
       signal was lost averaged noise until the dropout.
     - serious
     - The code generator coasts at the mean of the total applied rate, and carrier recovery
       keeps an averaged Doppler word. Both update only while the supervisor's
       ``locks_held`` is set, which clears at the first missed hold-in dwell or lock
       evaluation.
     - ``codegen.coast``, ``supervisor.locks_held``, the ``locks_held`` properties of
       ``make formal``, the frozen-average check of every ``carrier_smoke`` test, and
       ``top_link.link_fast_reacq_long_track``.
   * - R29
     - The double-precision model detected 0.80 per dwell at the design point, against 0.97
       from the Gaussian estimate. With segments of about seven chips the partial correlations
       of the signal raise every cell, so the floor and the threshold rise by 1.45 % while the
       peak does not gain. Against the noise-only floor the same dwells detect 0.99.
     - serious
     - The estimate in the acquisition notes now raises the threshold by the floor rise and
       draws the straddle per dwell (0.78 against the model's 0.80). N = 25,000 with 21 bins
       gives 0.975 in the model. The reset values are not changed (open).
     - The acq_stats model runs named in the acquisition notes. The engine has not run at the
       new N.
   * - R30
     - At 48.3 dB-Hz with the prompt 1 dB down, true preliminary locks failed verification and
       the sweep resumed past the signal (6 failures over seeds 31 to 38).
     - serious
     - A verify dump that misses the threshold but passes half of it is verified once more
       with the loop running on. The false-lock check is unchanged. No failure over the same
       seeds afterwards.
     - ``carrier_smoke.sweep_13k_48_loss1``, ``sweep_13k_48_loss1_32``, ``_34`` and ``_37``
       (second dump taken), and ``carrier_smoke.falselock_50k``.
   * - R31
     - After the signal is lost in CARRIER_TRACK, or in a fast sweep, the arm AGC climbs and
       single updates of the proportional term moved the Doppler word by up to 115 kHz
       (computed) and 145 kHz (measured).
     - serious
     - The Costas error is clamped to ±1024 before the loop filter, so one update moves the
       Doppler word by at most 9.40 kHz with the pull-in gains and 3.60 kHz with the track
       gains.
     - None direct (open). ``top_link.link_fast_reacq_51dbhz`` (xfail) still sees swings of
       more than 12 kHz in the fast sweep.
   * - R32
     - After a fade the half-symbol timing restarted, so the fast pass was slower than the full
       sequence (15.30 against 14.09 ms at 60 dB-Hz).
     - serious
     - The timing NCO coasts at a held rate in a fast PN_VERIFY, and the settle results are
       kept through a short coast.
     - ``top_link.link_fast_reacq`` (9.50 against 14.09 ms), ``link_fast_reacq_full_doppler``.
       Open: ``symsync_smoke.coast`` (xfail, the DTTL follows noise before the dropout) and
       the fade runs of ``make release``.
   * - R33
     - At 48.7 dB-Hz the noncoherent timing loop wanders about 0.75 sample rms after it
       settles, so ``symsync_smoke.chain_48dbhz_offset_375`` holds 1.3 to 1.8 samples off.
     - minor
     - None. A settle block can pass with 2.4 samples of offset, and removing that within
       46 ms needs at least 19.5 Hz of loop bandwidth, which wanders at least 0.73 sample rms.
       A narrower gear after settling moved the failure to another seed.
     - ``symsync_smoke.chain_48dbhz_offset_375`` (xfail) and the other 48.7 dB-Hz chain runs.
   * - R34
     - After a level drop of more than 4.2 dB in track the carrier loop gain is low, and the
       third-order loop is unstable for 10.6 ms after 6 dB.
     - medium
     - None. The specification states the recovery time from the AGC response (58 ms after
       6 dB). The measured time is 87 ms (open).
     - ``track.track_level_step_6db`` and ``top_link.link_antenna_switch`` (both xfail).
   * - L1
     - The front end misses hold at the fast corner by 5.3 ps after detailed routing, on short
       paths inside the second halfband. Hold was repaired to zero on estimated parasitics.
     - medium
     - Hold is repaired with a 10 ps margin. The code loop closes with it. The front end has
       not been laid out again (open).
     - ``make pnr UNIT=frontend``, ``make pnr UNIT=dll``.
   * - L2
     - ``make synth`` timed the top with the segment-buffer macros as black boxes, because the
       timing script did not read their Liberty file.
     - minor
     - The synthesis timing script and the flow read the macro.
     - ``make synth`` (no missing-module warning).
   * - L3
     - The Verilator model of the 321,000-cell netlist did not finish compiling (the front end
       took 8.5 GB and left 496 MB of C++), so the top-level tests have not run on the netlist.
     - medium
     - None yet (open). The Icarus reset check from unknown values runs.
     - ``make netlist_test``.
   * - C1
     - The platform's own model of the segment-buffer macro ORs a write into the old word,
       reads during a write and drives unknown data while not selected. The engine assumes an
       overwriting write, no read in a write cycle and data held while not selected, which is
       what the project's macro model does.
     - minor
     - The acquisition notes state the assumptions. The netlist checks use the project's macro
       models.
     - ``acq.*`` (bit-true cell checks with the project's model) and ``make netlist_test``.
   * - C2
     - A reduced acquisition engine holds only the first 16 x ``AcqCorrelators`` hypotheses of a
       block, so no top-level test at a larger code delay can pass on a reduced netlist, and the
       bench has no reduced model.
     - minor
     - The reduced size is for layout only, and the README says which size was laid out. The
       netlist checks run on the full-size netlist.
     - ``make pnr UNIT=acq PNR_PARAMS="AcqCorrelators 32"`` (layout only).
