# Apeldoorn-DSSS

Apeldoorn-DSSS is a spread-spectrum forward-link receiver for the digital transponder ASIC of a
LEO spacecraft. It takes 12-bit ADC samples of an 80 MHz IF at 333.33 MS/s, acquires a
PN-spread, Manchester-coded BPSK suppressed carrier, tracks code and carrier, and delivers 6-bit
soft symbols over AXI4-Stream. Software configures it through APB4 registers and one interrupt.
Everything runs on one clock, which is also the ADC sample clock.

```
 adc_sample ──► FRONT END ──────────── baseband I/Q, one sample per 16 cycles ─────────────┐
 vga_gain   ◄── NCO, mixer, CIC/4,         │                 │                 │            │
                HB/2, HB/2, AGC            ▼                 ▼                 ▼            │
                    ▲               CODE GENERATOR ──► ACQUISITION     CODE LOOP           │
                    │               2 LFSRs, code NCO, 256 correlators  early/late,        │
                    │ Doppler       E/P/L, shaped P    x 16 passes      aided loop         │
                    │                      │           slew, rate bin     │ rate           │
                    │                      ▼                              ▼                │
                    └──────────── CARRIER RECOVERY ──► prompt ──► SYMBOL SYNC ──► HOST IF ─┘
                                  Costas, sweep,                  timing NCO,     APB4, IRQ,
                                  lock detector                   DTTL, soft      AXI4-Stream
                                                                  symbols
                     SUPERVISOR sequences the units and watches for dropouts
```

## Features

See the known-issues list below for what is not built or not yet measured.

- Front end: 32-bit carrier NCO with a quarter-wave sine table, real-to-complex mixer, CIC
  decimate by 4 and two halfbands decimate by 2 to 20.833 MS/s, noncoherent AGC driving the
  8-bit VGA word and a digital gain.
- Code generator: two programmable LFSRs of up to 20 stages, maximal-length or Gold codes,
  truncated period, 48-bit code NCO in half-chips with bin, loop and aiding rate inputs, early,
  prompt and late at half-chip spacing, exact slews, coasting for fast reacquisition, and a
  band-limited prompt replica built from the NCO fraction.
- Acquisition: 4096 half-chip hypotheses per dwell from 256 correlators time-shared 16 ways by
  segment replay, noncoherent accumulators in sixteen 128x64 register-file macros, streaming
  maximum and threshold on the last segment, recursive noise floor with training dwells,
  search with code-rate bins and long-code blocks, A-of-B verify that follows the peak across
  block edges, slew to the peak, hold-in, and a small verify window for fast reacquisition.
- Code loop: dedicated early and late correlators, normalized early-minus-late power
  discriminator with a shift-subtract divider, second-order loop that starts every pull-in in
  wide gears, carrier aiding from an averaged Doppler word with a continuous code rate across
  engagement and loss, narrowing held for four pull-in time constants and then taken in gears,
  and a coast at the smoothed loop rate in a fast reacquisition.
- Carrier recovery: prompt despreader, half-symbol arms, Costas discriminator, second-order
  pull-in and third-order track, power normalization from CARRIER_TRACK on, triangular sweep
  after PN lock, I²-Q² lock detector with preliminary lock, verification and a check against
  false lock one symbol rate off, a bounded pull-in frequency, and a start from the stored
  Doppler without a sweep in a fast reacquisition.
- Symbol synchronizer: timing NCO, noncoherent half-symbol timing loop with a middle-window
  product detector, DTTL for Bi-phase-L,
  ambiguity resolver with margin, amplitude-scaled 6-bit soft symbols.
- Supervisor: receive-state sequence from IDLE to DATA_VALID, timeouts in waiting states,
  dropout detection, a fast reacquisition sequence with the full sequence as fallback (off at
  reset, see known issues), and
  telemetry latched on `tick` (C/N0 and Es/N0 by a sequential log2, Doppler, code phase).
- Host interface: APB4 registers with a shadow set and apply, refusal of structural changes
  outside IDLE and of values outside the documented field limits, level interrupt, 16-entry
  soft-symbol FIFO and AXI4-Stream master, soft reset. The registers reset to the design
  point (48.3 dB-Hz, ±60 kHz, 216 ksym/s, 3.08 Mchip/s, 1023-chip Gold code). The C register
  header is sw/include/apd_regs.h, written by sw/gen_regs.py.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog, one folder and file list (`.f`) per unit, `rtl/apd.f` for the whole design |
| rtl/macro_models/ | simulation models of the ASAP7 register-file and RAM macros |
| dv/ | C++ Verilator testbenches, signal harness, bit-true models, bound checkers, test cases |
| doc/ | specification (`doc/interface.rst`) and unit documents |
| syn/ | OpenROAD flow configuration, constraints, elaboration and timing scripts |
| sw/ | register header and its generator |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, and the OpenROAD flow with the
ASAP7 platform in `$FLOW_HOME`.

| Command | What it does |
|---|---|
| `make lint test elab formal` | the test command: lint, every test, whole-design elaboration, proofs |
| `make lint` | Verilator `-Wall` and slang on the whole design, waivers in `rtl/lint/waivers.vlt` |
| `make test` | builds every testbench in `dv/tb/` and runs every test in parallel, the long statistics runs first |
| `make elab` | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| `make run TB=<tb> TEST=<name>` | one test |
| `make formal` | SymbiYosys proofs and covers: supervisor ordering, timeouts and dropout detection, and code-generator chip accounting |
| `make coverage` | line and branch coverage of rtl/ and the cover points of dv/checkers/, from the tests in dv/coverage/tests.txt, with exclusions and their reasons in dv/coverage/exclusions.txt; fails below 90 % or on a cover point never hit |
| `make release` | the long runs of `dv/tb/*/release.txt`, outside the per-landing CI |
| `make mutants` | applies each one-line fault of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make synth` | ASAP7 synthesis of the whole design and timing at the slow corner |

CI runs `.ci/run`, which calls the test command, then `make coverage`, then `make mutants` for
every unit, since every unit's own tests pass. Verilator 5.052 counts as branches the two arms
of an if that has an else and is not part of an else-if chain, and the two outcomes of a `?:`
whose value is assigned. Case items, one-armed ifs and else-if chains count as lines only. The
coverage build writes each model's counters from a link-time wrapper of a Verilator destructor,
because the testbenches' own `main()` functions do not write coverage.

`make mutants` (787 s on 8 jobs) kills 29 of the 30 rows, and
m03 is waived as equivalent with its reason in `dv/mutants/waivers.txt`. Row m24 left the
table when its line was removed, and m31 was drawn in its place. The mutation table lists
deliberate test bugs, applied only to copies under the build folder.

## Measured results

Every figure names the make target that measured it. `make test` runs every test named below
unless the row says `make release`. Synthesis figures are before placement, with ideal clocks
and no wire delay.

| Figure | Value | Measured by |
|---|---|---|
| Tests | 239 in 15 testbenches pass, and 10 listed known issues run | `make test` |
| Line and branch coverage of rtl/, 116 tests | lines 4,465 of 4,493 (99.4 %), branches 1,137 of 1,175 (96.8 %), lowest unit carrier at 96.6 % and 90.7 %; 68 of 68 cover points hit; 9 exclusions with reasons; 8 minutes on 8 jobs | `make coverage` |
| False alarms per dwell, noise only, from the first dwell after each enable | 0.310 (95 % interval 0.288 to 0.333) at a programmed 0.30 over 1,600 dwells, 0.101 (0.094 to 0.109) at 0.10 over 6,000 dwells (limits ±20 %) | `make test` (`acq_stats.false_alarm_30`, `false_alarm_10`) |
| Detection per dwell at 48.3 dB-Hz, M = 50 near the frozen offset, 60 kHz, half a bin of code Doppler | engine 0.469 over 64 dwells, model 0.446 over 1,000; decisions differ in 2 of 64 paired dwells, so the difference is bounded only to 9.5 points (target 5, known issue) | `make test` (`acq_stats.detect_paired`) |
| Detection per dwell at the design point (M = 48, N = 15,000), double-precision model only | 0.805 (0.745 to 0.854) over 200 dwells at 60 kHz, 0.77 over 100 dwells with no Doppler, against about 0.97 from a Gaussian estimate (known issue) | the `acq_stats` command in doc/acq.rst (no make target) |
| Carrier 2φ jitter at BL = 500 Hz, 216 ksym/s, reset values, bit-true front end, 100 ms from 150 ms after the carrier settles | 5.81° at 54.7 dB-Hz (model 5.82°, limit 8°), 20.37° at 48.7 dB-Hz (model 19.00°, limit 28°), both within 10 % of the double-precision model on the same noise | `make test` (`track.track_jitter_54`, `track_jitter_48`) |
| Closed-loop carrier BL from a phase-step response | 493 Hz at 54.7 dB-Hz, 492 Hz at 48.7 dB-Hz (model 498 and 494 Hz) | `make test` (`track.track_bl_54`, `track_bl_48`) |
| Carrier phase at 51.3 dB-Hz, reset values | φ 5.72° rms, no slip | `make test` (`carrier_smoke.phase_51`) |
| Carrier acquisition at 48.3 dB-Hz, reset values, signal at 13 kHz, sweep from 0 | CARRIER_TRACK 0.111 s after the sweep starts, 2φ 20.6° rms; with the prompt 1 dB down 0.123 s, 24.8° | `make test` (`carrier_smoke.sweep_13k_48`, `sweep_13k_48_loss1`) |
| Full sweep at 48.3 dB-Hz to a signal at -55 kHz | CARRIER_TRACK 1.593 s after the sweep starts, 7 false preliminary locks (7.6 expected), 2φ 24.3° rms | `make release` (`carrier_smoke.sweep_full_48`) |
| Symbol timing at 51.3 dB-Hz, reset values, exact carrier, 60,000 symbols | 0.295 samples rms (0.31 % of a symbol), 0.038 dB (-0.001 to 0.077) above an ideal receiver on the same samples | `make test` (`symsync_smoke.ser_51dbhz`) |
| Symbol errors at 51.3 dB-Hz, 20,000 symbols, whole chain, counted from 185 ms after the step from 60 dB-Hz | 3.08 Mchip/s: SER 0.1395, loss 0.277 dB (95 % interval 0.105 to 0.452), model on the same samples 0.282 dB; 5 Mchip/s: SER 0.143, loss 0.408 dB (0.236 to 0.586), model 0.322 dB (known issue); limit 0.3 dB. An ideal receiver on the same samples is within 0.04 dB | `make test` (`top.top_symbol_errors_3m08_no_doppler`, `_5m_no_doppler`) |
| Symbol-error loss of the double-precision receiver model at 51.3 dB-Hz, 100,000 symbols, above an ideal receiver on the same samples | every loop live 0.239 dB (3.08 Mchip/s) and 0.352 dB (5 Mchip/s); carrier phase true 0.173 and 0.284; code phase true 0.230 and 0.336; symbol timing true 0.168 and 0.320; every loop true (band-limiting only) 0.110 and 0.251 | `make test` (`top.top_symbol_errors_model_3m08`, `_5m`) |
| Code error at 51.3 dB-Hz, reset values, aided, last 200 ms of 1.3 s | mean 0.007 chip, rms 0.013 chip, prompt loss 0.10 dB; 0.40 dB per 100 ms window in the wide start | `make release` (`dll_smoke.design_point_3m08`) |
| Code pull-in at 48.3 dB-Hz, reset values, 21 chip/s and 0.6 chip off (neighbouring rate bin) | largest 20 ms window mean 0.109 chip (replica late) and 0.148 chip (early), end 0.023 and -0.013 chip | `make test` (`dll_smoke.pullin_48dbhz_late`, `pullin_48dbhz_early`) |
| Acquisition design point, 48.3 dB-Hz, 13 kHz and 500 Hz/s, reset values, only `CTRL.ENABLE` written | PN_VERIFY 69.8 ms, CODE_PULLIN 139.0 ms, CARRIER_TRACK 466.1 ms, DATA_VALID 488.3 ms; 981 errors in 4,001 symbols (1.19 dB, 983 allowed); a second seed and the 2 kHz case lose PN lock (known issue) | `make release` (`top.top_design_point_13khz`) |
| Design point from CODE_PULLIN on, tracking subsystem, 13 kHz detected in the neighbouring bin | CARRIER_TRACK 168.3 ms, worst 10 ms code error 0.170 chip | `make test` (`track.track_design_point_13khz`) |
| Hold-in energy over the floor trained on the same signal, N = 1,500, 48.3 dB-Hz | noise 0.970 (model 0.969), code error 0, 0.1 and 0.2 chip: 1.012, 1.022 and 1.016 (model 1.025, 1.019, 1.007); at N = 15,000 noise 0.971 and signal 1.026 | `make test` (`acq_stats.holdin_noise`, `holdin_signal_000`, `_010`, `_020`), `make release` (`holdin_noise_design_point`, `holdin_signal_design_point`) |
| Chain at 60 dB-Hz, 2.5 kHz Doppler, 216 ksym/s, 3.08 Mchip/s, strong-signal settings | DATA_VALID after 14.98 to 16.1 ms | `make test` (`top.top_reset_hw`, `top.top_chain_60dbhz`) |
| Chain at 70 dB-Hz | DATA_VALID after 16.7 ms, 2,042 symbols with no error | `make test` (`top.top_chain_70dbhz_no_errors`) |
| Recovery after a 12 ms fade in DATA_VALID | DATA_VALID 13.5 ms after the fade ends; a 2 ms fade causes no dropout | `make test` (`top_link.link_dropout`) |
| Fast reacquisition after a PN dropout at 60 dB-Hz | DATA_VALID 15.30 ms after the dropout against 14.09 ms for the full sequence (known issue); the code NCO coasts at 4.79 chip/s against a true 3.67 chip/s | `make test` (`top_link.link_fast_reacq`) |
| Fast reacquisition at full Doppler | 12.98 ms against 14.69 ms for the full sequence | `make test` (`top_link.link_fast_reacq_full_doppler`) |
| Fast pass that fails (fade 6 ms past the PN dropout) | fast PN_VERIFY fails into PN_SEARCH, DATA_VALID 20.1 ms after the dropout | `make test` (`top_link.link_fast_reacq_fallback`) |
| Unmodulated spread carrier | PN and carrier lock held through repeated SYMBOL_SYNC timeouts, never DATA_VALID; an unspread tone never gives PN lock | `make test` (`top_link.link_unmodulated`, `link_plain_tone`) |
| Telemetry against the stimulus, C/N0 and Es/N0 mean error (per-estimate spread) | 60 dB-Hz: -0.36 dB over 12 ticks; 54.7 dB-Hz: -0.18 dB (0.42 dB) over 20; 51.3 dB-Hz: -0.38 dB (0.91 dB) over 20; 48.3 dB-Hz: -1.65 dB over 11 (known issue) | `make test` (`top_link.link_telemetry`, `link_telemetry_54dbhz`, `_51dbhz`, `_48dbhz`) |
| Telemetry Doppler and code phase against the stimulus | Doppler mean within 19 Hz at 60 and 54.7 dB-Hz and within 210 Hz at 51.3 and 48.3 dB-Hz, rms 157 Hz at 60 dB-Hz to 979 Hz at 51.3 dB-Hz; code phase -0.57 to -0.80 half-chip | `make test` (same tests) |
| Telemetry arithmetic against a double-precision model | at most 0.004 dB (C/N0, Es/N0) and 0.048 Hz (Doppler), 66 cycles per estimate | `make test` (`supervisor.telemetry`) |
| Resolution drop after a half-symbol slip | 80 half-symbols at 60 dB-Hz (bound 100), 1,136 at 51.3 dB-Hz (bound 1,540) | `make test` (`symsync_smoke.slip_and_restart`, `slip_51dbhz`) |
| NCO sine and cosine spurs | worst -68.1 dBc at the baseband output (limit -60 dBc) | `make test` (`frontend.nco_spurs_coarse`) |
| Band-limiting loss of the shaped prompt | 0.143 dB at 3.08 Mchip/s, 0.233 dB at 5 Mchip/s (plain ±1 replica 0.234 and 0.380 dB) | `python3 rtl/codegen/gen_shaped.py --loss` |
| Verilator speed | full top 118,000 cycles/s, tracking subsystem 476,000 to 608,000 (about 300,000 with the bit-true front end), acquisition engine alone 107,000 to 147,000 (one core) | `make test` (printed by each test) |
| Supervisor ordering, timeouts and bounded dropout detection | proved (abc pdr, unbounded) | `make formal` |
| Code-generator chip accounting at a 4-stage and a 3-stage LFSR | proved (abc pdr, unbounded) | `make formal` |
| Cells, area, macros | 321,379 cells, 47,405 µm², sixteen `fakeregfile_128x64` | `make synth` |
| Worst setup slack at the slow corner, 3.0 ns clock | +1,066 ps (APB enable to `apb_pslverr`); the worst register-to-register path has +1,244 ps (acquisition energy lane) | `make synth` |

## Known issues

Each line gives the issue and its reason. Tests marked `xfail` in a `tests.txt` run in
`make test` and are reported there without failing it.

- The acquisition design point (48.3 dB-Hz, reset values, only `CTRL.ENABLE` written) reaches
  DATA_VALID in one of three release runs. Every pull-in now starts with three wide gears of
  the code loop (`DLL_GAIN.pull_wide`), so a detection in the neighbouring code-rate bin
  (19 chip/s at 13 kHz) is pulled in, and `top.top_design_point_13khz` reaches DATA_VALID at
  488 ms with 981 errors in 4,001 symbols, 2 below its allowance. The same signal on a second
  seed (`top_design_point_13khz_seed2`, xfail) and the 2 kHz signal
  (`top_design_point_2khz`, xfail, which passed before the wide start) lose PN lock 74 ms into
  CODE_PULLIN, two hold-in dwells after its start. A copy with `pull_wide` = 0 held the
  2 kHz case, and a copy with three hold-in misses instead of two lost PN lock one dwell
  later in both runs, so the prompt stays low for over 100 ms after the wide gears start. The gear steps leave code errors of up to 0.25 chip for 10 ms at 48.3 dB-Hz
  (`track.track_design_point_2khz`, xfail), and the hold-in margin is small (next item).
  `top_design_point_48dbhz` (40 kHz) has not been run with the wide start; its tracking-bench
  counterpart passes (`track.track_design_point_40khz`, release). No design-point run fits
  `make test`, because the training, search and verify dwells alone take 46M cycles.
- The hold-in margin at the design point is small. The noise floor is trained with the signal
  present, which raises it by about 1.5 %, so a perfect prompt gives 1.026 F against the
  threshold of 0.992 F (`acq_stats.holdin_signal_*`, release `holdin_signal_design_point`).
  From the floor model, a dwell with 1.8 dB of prompt loss misses with a probability of about
  0.14, and two in a row end PN lock with 0.019. A lower `holdin_mult` or more misses would
  widen it; neither is measured at the top level yet.
- The floor of one dwell spreads about 2.6e-3 at N = 15,000 (sixteen times the figure that
  doc/acq.rst gave before this landing), which moves the design-point false-alarm rate by
  about 40 % rms from dwell to dwell. False alarms at N = 15,000 are not measured.
- Symbol errors at 51.3 dB-Hz over 20,000 symbols: 3.08 Mchip/s meets the 0.3 dB limit
  (0.277 dB, `top.top_symbol_errors_3m08_no_doppler`), 5 Mchip/s misses it (0.408 dB,
  `_5m_no_doppler`, xfail). The double-precision receiver model on the same samples loses
  0.282 and 0.322 dB, so at 5 Mchip/s the specified loops miss the limit in double precision
  too (`top.top_symbol_errors_model_5m`, xfail). With Doppler the counts have 5,000 symbols
  and a 95 % interval of about ±0.35 dB: 0.165 dB at 5 Mchip/s (`top_symbol_errors_5m`),
  0.518 dB on a second seed (`_5m_seed2`, xfail, model 0.468 dB) and 0.569 dB at 3.08 Mchip/s
  (`top_symbol_errors_3m08`, xfail, model 0.468 dB, an ideal receiver 0.273 dB on the same
  samples). The counts now start 185 ms after the step from 60 to 51.3 dB-Hz. Counted 5 ms
  after the step, as before this landing, the 5 Mchip/s run lost 2.19 dB, because V1 entered
  CARRIER_TRACK from an average biased by the pull-in transient and the third-order loop rang
  while the coherent AGC recovered from the 8.7 dB step with the loop gain at 0.3 to 0.4 of
  its design value; a second seed lost carrier lock. With the arm AGC rule of this landing both
  seeds hold DATA_VALID through the step, but the loop gain after a level drop of more than
  about 4 dB in track (a fade, an antenna switch) is not measured.
- The code loop's wide start costs prompt power for 151 ms after every pull-in (0.40 dB per
  100 ms window at 51.3 dB-Hz, `dll_smoke.design_point_3m08`, release), and a count inside it
  lost 0.525 dB at 3.08 Mchip/s. The carrier jitter at 48.7 dB-Hz is also higher inside it
  (23.4° against 21.2° for the model, ratio 1.105), so the jitter tests measure from 150 ms
  after the carrier settles. The ladder reaches the track gains 2.42 s after pull-in.
  `dll_smoke.pullin_48dbhz_late_43` (release, xfail) ends 0.106 chip off against 0.1.
- At 48.3 dB-Hz with the prompt 1 dB down, 3 of 15 carrier verifications failed with the loop
  on the signal, and a failed verification can resume the sweep past the signal
  (`carrier_smoke.sweep_13k_48_loss1` passes on its seed). Lowering `lock_frac` did not help,
  since the loop slips during the dump.
- `track.track_sweep_full_48` (release) locks at -49.2 kHz and holds, with 2φ at 22.98°
  against 27.65° for the model, but fails its code-error check with 0.268 chip in one 10 ms
  block against 0.2.
- `track.track_design_point_13khz` passes, with 2φ at 32.9° over its 20 ms window against
  21.3° for the model, inside only its 35° absolute limit.
- Fast reacquisition: the fast pass saves only PN_SEARCH, and the half-symbol timing restarts
  after a fade, so which pass is quicker depends on where pull-in falls in the settle-block
  grid. At 60 dB-Hz the fast pass took 15.30 ms against 14.09 ms
  (`top_link.link_fast_reacq`, xfail). At full Doppler it is now faster (12.98 against
  14.69 ms, `link_fast_reacq_full_doppler`). `link_fast_reacq_51dbhz` (xfail) fails because the
  Doppler word swings up to 145 kHz from the stored value in the fast sweep, the known kicks of
  the proportional term when noise drives the arm AGC up. `SUP_REACQ` therefore still resets to
  off. The first sample of a coast can still use the last full rate (one sample, not
  measured).
- At 48.7 dB-Hz the half-symbol timing loop wanders about 0.75 sample rms after it settles, so
  `symsync_smoke.chain_48dbhz_offset_375` (xfail) holds 1.3 to 1.8 samples off against a
  limit of 1.45. The nine other offsets pass.
- After a half-symbol slip the symbol synchronizer delivers wrong symbols for up to 0.75
  ambiguity blocks when the half-block check decides (about 79 % of slips at 51.3 dB-Hz) and up
  to 1.25 blocks otherwise, before it leaves DATA_VALID.
- Telemetry at 48.3 dB-Hz reads C/N0 and Es/N0 about 1.65 dB low, 0.04 dB past the lower
  limit of its test (`top_link.link_telemetry_48dbhz`, xfail). The specification sets no bias
  bound, so that limit is the jitter at the requirements' limit plus the 0.3 dB symbol-error
  allowance at 99 % confidence. `TLM_DOPPLER` follows the instantaneous Doppler word (0.16 to
  1.0 kHz rms).
- After the signal is lost in CARRIER_TRACK the coherent AGC climbs towards its limit, and
  single updates of the proportional term can move the Doppler word by up to 115 kHz
  (computed, not measured) until the supervisor leaves the state. The pull-in frequency
  itself is bounded to ±10.17 kHz around the sweep.
- `acq_stats.detect_paired` (xfail): the engine and the model differ in 2 of 64 paired dwells,
  which bounds the detection difference only to 9.5 points. About 300 paired dwells are needed
  for the 5-point target. The release detection runs (about 16 CPU-hours) have not been run.
  The model's design-point detection of about 0.80 is well below the 0.97 of the Gaussian
  estimate in doc/acq.rst, and the cause is not found.
- Release runs not run with this landing's RTL: `top.top_design_point_48dbhz`,
  `dll_smoke.design_point_5m`, the `acq_stats` detection runs and the `top_link` telemetry
  runs.
- The tracking bench's BL, phase-step, pull-in, beat-note and symbol cases still use the
  band-limited baseband source. Only the jitter cases run from the bit-true front end. The
  double-precision receiver model has no acquisition, sweep or ambiguity resolver and starts
  from the true signal.
- The hold-in test of `acq_stats` uses a double-precision front end (exact mixer and gain, no
  AGC) in place of the bit-true one.
- Coverage: 66 points stay unhit, mostly saturation arms in carrier, dll and symsync
  (listed by `make coverage` in its `uncovered.txt`). The track, top_link and acq_smoke
  benches are not in the coverage list because of their run time.
- At 60 dB-Hz and 216 ksym/s (Es/N0 6.66 dB) even an ideal receiver makes about one symbol error
  in 800, so `top.top_chain_60dbhz` allows the error count of ideal coherent BPSK less 0.3 dB at
  99.9 % confidence. The error-free check runs at 70 dB-Hz (`top.top_chain_70dbhz_no_errors`).
- A resumed search does not take back a net advance of the long-code recentre, so up to 64
  hypotheses are searched twice.
- After a `chip_rate` change in IDLE or AGC_SETTLE the shaped-prompt fraction can be stale for
  16 cycles. No unit uses the replica before PN_SEARCH.
- The 48-bit code NCO adders are outside the chip-accounting proof. The code-generator checker
  compares their carries with its own model in every simulation.
- A pull-in that sees no transitions for half of `notrans_len` takes window-scan steps before it
  settles (reasoned, not measured).
- The code loop discriminator is normalized, so the loop bandwidth falls with C/N0 (about half
  at 48.3 dB-Hz).
- The acquisition engine is more than twice its area estimate of 75,000 to 85,000 cells. In
  the per-module report of `make synth` it has about 195,000 cells, of which the code line
  and the correlators take about 62,000 and 63,000 and the sixteen energy lanes about 48,000.
  The code line and the flop-built segment buffer are the next candidates.
- Not run yet: placement and routing (`make pnr` does not exist yet).
- The top-level bench turns assertions off for the first 4 cycles of the power-on reset, because
  flops start from random values until the first clock edge with `rst_n` low.
