Design review
=============

The plan was reviewed before any design work by reviewers who had only the requirements and the
plan. They worked concrete cases through it and reported the faults they could show. A second
reading of the plan against the requirements raised five more cases (R13 to R17). Each row below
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
       contains the code generator.
   * - R2
     - Aiding added on top of a loop that already carried the code Doppler doubled the code rate
       at carrier lock.
     - serious
     - The loop integrator is in rate units. Aiding is the ratio times the Doppler change since
       engagement and is folded into the integrator when carrier lock is lost.
     - ``dll_smoke.aided_ramp`` (engagement and loss under a 500 Hz/s ramp) and the no-step
       assertions of ``apd_dll_checker``. Open: the top-level case at full Doppler and 5 Mchip/s.
   * - R3
     - Free-running half-symbol windows sat at a random static offset, and at half a window the
       arm power dropped to a quarter, so the sweep passed the signal.
     - serious
     - A noncoherent half-symbol timing loop steers the symbol NCO from CODE_PULLIN, and the
       sweep waits for it.
     - ``symsync_smoke.chain_offset_000`` to ``chain_offset_875`` (eight offsets across a
       half-symbol). Open: the same sweep at 48.7 dB-Hz.
   * - R4
     - A noncoherent arm AGC let the Costas slope vary by 2.8 between 48.7 and 54.7 dB-Hz.
     - serious
     - After preliminary lock the loop gain is normalized by the coherent power.
     - ``carrier_smoke.pullin_48`` and ``carrier_smoke.sweep_51`` bound the jitter. Open: the
       jitter targets against the double-precision model and the measured closed-loop BL.
   * - R5
     - Timeouts in every state dropped healthy links and looped an unmodulated carrier through
       reacquisition.
     - serious
     - Only waiting states time out, to the first state whose own lock is missing. IDLE leaves
       only on enable, DATA_VALID only on dropout or disable.
     - ``make formal`` proves the supervisor ordering and dropout properties (abc pdr, unbounded)
       and covers a SYMBOL_SYNC timeout and a sweep opened without transitions. The same
       properties run as SVA in ``apd_supervisor_checker``. Open: a long DATA_VALID run and
       the unmodulated-carrier case at the top level.
   * - R6
     - An apply of a structural field in mid-dwell cut a segment short or moved the replica.
     - serious
     - Structural fields are refused whole outside IDLE with an error flag. Run-time fields are
       taken at each unit's next boundary.
     - ``hostif_smoke.apply`` applies a change of every structural register in every non-IDLE
       state, and ``top.top_apb_basic`` refuses each structural register outside IDLE at the
       top. Open: a run-time field applied in mid-dwell at the top level.
   * - R7
     - Long coherent sums before carrier lock lost up to 10 dB at 60 kHz, and the swept residual
       could null the early and late arms.
     - serious
     - M is 32 to 64. Before carrier lock the early and late sums are cut at 48 samples and
       combined noncoherently.
     - ``dll_smoke.cut_10k`` (10 ksym/s with 30 kHz of residual carrier) and ``dll.low_rate``.
       Open: acquisition at ±60 kHz and the lowest symbol rate.
   * - R8
     - After a reset or enable the first dwells compared against a stale noise floor.
     - serious
     - A training dwell with detection suppressed loads the floor after a reset, an enable, or a
       change of M, dwell length or energy shift.
     - ``acq_smoke.training_on_dwell_change`` and ``acq.restart``. Open: the false-alarm
       measurement from the first dwell after enable.
   * - R9
     - A ±1 replica on the band-limited signal lost 0.44 dB at 5 Mchip/s.
     - serious
     - The data path uses a prompt replica shaped to the front-end passband.
     - The loss table in doc/codegen.rst from ``rtl/codegen/gen_shaped.py --loss``. Open: the
       symbol-error runs at 3.08 and 5 Mchip/s.
   * - R10
     - The acquisition budget left out data-transition loss, and verify re-dwelt on a drifted
       peak.
     - serious
     - M differs from the half-symbol length by at least 0.05 sample, and each verify dwell is
       centred on the previous peak.
     - ``acq.code_doppler`` and ``acq_smoke.search_verify_m48``. Open: the detection
       measurement at 48.3 dB-Hz.
   * - R11
     - A sweep pass at BL = 500 Hz took 4 to 8 s, and the sweep timeout could expire
       mid-triangle.
     - serious
     - A wider pull-in bandwidth, a sweep timeout longer than a full triangle, and full-range
       sweeps on the tracking subsystem.
     - ``carrier_smoke.sweep_51`` and ``carrier_smoke.reentry_60``. Open: the full-range sweep
       and the release run across ±60 kHz.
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
     - ``symsync_smoke.no_transition``. Open: the top-level unmodulated-carrier case.
   * - R17
     - Filtering sampled ±1 chips folds out-of-band chip power back in, so a FIR replica loses
       0.37 dB at 5 Mchip/s.
     - serious
     - The shaped replica is built from the code NCO fraction with a table of filtered chip
       edges.
     - The loss table in doc/codegen.rst and ``codegen.design_point`` (shaped values
       sample for sample). Open: the symbol-error run at 5 Mchip/s.
