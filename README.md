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
  discriminator with a shift-subtract divider, second-order loop, carrier aiding from an
  averaged Doppler word with a continuous code rate across engagement and loss, narrowing held
  for four pull-in time constants and then taken in gears, and a coast at the smoothed loop
  rate in a fast reacquisition.
- Carrier recovery: prompt despreader, half-symbol arms, Costas discriminator, second-order
  pull-in and third-order track, power normalization after preliminary lock, triangular sweep
  after PN lock, I²-Q² lock detector with preliminary lock, verification and a check against
  false lock one symbol rate off, a bounded pull-in frequency, and a start from the stored
  Doppler without a sweep in a fast reacquisition.
- Symbol synchronizer: timing NCO, noncoherent half-symbol timing loop, DTTL for Bi-phase-L,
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

`make mutants` (604 s on 8 jobs) kills 29 of the 30 rows, and
m03 is waived as equivalent with its reason in `dv/mutants/waivers.txt`. Row m24 left the
table when its line was removed, and m31 was drawn in its place. The mutation table lists
deliberate test bugs, applied only to copies under the build folder.

## Measured results

Every figure names the make target that measured it. `make test` runs every test named below
unless the row says `make release`. Synthesis figures are before placement, with ideal clocks
and no wire delay.

| Figure | Value | Measured by |
|---|---|---|
| Tests | 215 in 15 testbenches pass, and 13 listed known issues run | `make test` |
| Line and branch coverage of rtl/, 108 tests | lines 4,462 of 4,496 (99.2 %), branches 1,119 of 1,170 (95.6 %), lowest unit carrier at 96.6 % and 90.7 %; 68 of 68 cover points hit; 8 exclusions with reasons; 8 minutes on 6 jobs | `make coverage` |
| False alarms per dwell, noise only, from the first dwell after each enable | 0.310 (95 % interval 0.288 to 0.333) at a programmed 0.30 over 1,600 dwells, 0.101 (0.094 to 0.109) at 0.10 over 6,000 dwells (limits ±20 %) | `make test` (`acq_stats.false_alarm_30`, `false_alarm_10`) |
| Detection per dwell at 48.3 dB-Hz, M = 50 near the frozen offset, 60 kHz, half a bin of code Doppler | engine 0.469 over 64 dwells, model 0.446 over 1,000; decisions differ in 2 of 64 paired dwells, so the difference is bounded only to 9.5 points (target 5, known issue) | `make test` (`acq_stats.detect_paired`) |
| Detection per dwell at the design point (M = 48, N = 15,000), double-precision model only | 0.805 (0.745 to 0.854) over 200 dwells at 60 kHz, 0.77 over 100 dwells with no Doppler, against about 0.97 from a Gaussian estimate (known issue) | the `acq_stats` command in doc/acq.rst (no make target) |
| Carrier 2φ jitter at BL = 500 Hz, 216 ksym/s, reset values, bit-true front end | 6.56° at 54.7 dB-Hz (model 6.45°, limit 8°), 22.19° at 48.7 dB-Hz (model 21.26°, limit 28°), both within 10 % of the double-precision model on the same noise | `make test` (`track.track_jitter_54`, `track_jitter_48`) |
| Closed-loop carrier BL from a phase-step response | 493 Hz at 54.7 dB-Hz, 492 Hz at 48.7 dB-Hz (model 498 and 494 Hz) | `make test` (`track.track_bl_54`, `track_bl_48`) |
| Carrier phase at 51.3 dB-Hz, reset values | φ 5.70° rms, no slip, worst 1 ms block 13.2°, cos loss 0.043 dB | `make test` (`carrier_smoke.phase_51`) |
| Symbol timing at 51.3 dB-Hz, reset values, exact carrier, 60,000 symbols | 0.32 samples rms (0.34 % of a symbol), 0.050 dB (0.010 to 0.090) above an ideal receiver on the same samples | `make test` (`symsync_smoke.ser_51dbhz`) |
| Symbol errors at 51.3 dB-Hz, 20,000 symbols, whole chain | 3.08 Mchip/s: SER 0.142, loss 0.37 dB (95 % interval 0.20 to 0.55), model on the same samples 0.29 dB; 5 Mchip/s: SER 0.160, loss 1.02 dB (0.84 to 1.21), model 0.37 dB; limit 0.3 dB (known issue). An ideal receiver on the same samples is within 0.06 dB | `make test` (`top.top_symbol_errors_3m08_no_doppler`, `_5m_no_doppler`) |
| Symbol-error loss of the double-precision receiver model at 51.3 dB-Hz, 100,000 symbols, above an ideal receiver on the same samples | every loop live 0.239 dB (3.08 Mchip/s) and 0.352 dB (5 Mchip/s); carrier phase true 0.173 and 0.284; code phase true 0.230 and 0.336; symbol timing true 0.168 and 0.320; every loop true (band-limiting only) 0.110 and 0.251 | `make test` (`top.top_symbol_errors_model_3m08`, `_5m`) |
| Code error at 51.3 dB-Hz, reset values, aided, last 200 ms of 1.3 s | mean 0.019 chip, rms 0.0048 chip about the mean, prompt loss 0.16 dB | `make release` (`dll_smoke.design_point_3m08`) |
| Chain at 60 dB-Hz, 2.5 kHz Doppler, 216 ksym/s, 3.08 Mchip/s, strong-signal settings | DATA_VALID after 15.0 to 16.1 ms | `make test` (`top.top_reset_hw`, `top.top_chain_60dbhz`) |
| Chain at 70 dB-Hz | DATA_VALID after 16.7 ms, 2,042 symbols with no error | `make test` (`top.top_chain_70dbhz_no_errors`) |
| Recovery after a 12 ms fade in DATA_VALID | DATA_VALID 17.7 ms after the fade ends; a 2 ms fade causes no dropout | `make test` (`top_link.link_dropout`) |
| Fast reacquisition after a PN dropout at 60 dB-Hz | DATA_VALID 15.9 ms after the dropout against 14.1 ms for the full sequence (known issue); the code NCO coasts at 2.11 chip/s against a true 3.67 chip/s | `make test` (`top_link.link_fast_reacq`) |
| Fast reacquisition after a carrier dropout at 51.3 dB-Hz | 15.75 ms against 15.63 ms for the full sequence, no sweep step | `make test` (`top_link.link_fast_reacq_51dbhz`) |
| Fast pass that fails (fade 6 ms past the PN dropout) | fast PN_VERIFY fails into PN_SEARCH after 1.2 ms, DATA_VALID 20.1 ms after the dropout | `make test` (`top_link.link_fast_reacq_fallback`) |
| Unmodulated spread carrier | PN and carrier lock held through repeated SYMBOL_SYNC timeouts, never DATA_VALID; an unspread tone never gives PN lock | `make test` (`top_link.link_unmodulated`, `link_plain_tone`) |
| Telemetry against the stimulus, C/N0 and Es/N0 mean error (per-estimate spread) | 60 dB-Hz: -0.51 dB over 12 ticks; 54.7 dB-Hz: -0.26 dB (0.40 dB) over 20; 51.3 dB-Hz: -0.75 dB (1.00 dB) over 20; 48.3 dB-Hz: -1.53 dB (1.00 dB) over 11 | `make test` (`top_link.link_telemetry`, `link_telemetry_54dbhz`, `_51dbhz`, `_48dbhz`) |
| Telemetry Doppler and code phase against the stimulus | Doppler mean within 42 Hz, rms 269 Hz at 54.7 dB-Hz to 1,265 Hz at 48.3 dB-Hz; code phase -0.72 to -0.97 half-chip | `make test` (same tests) |
| Telemetry arithmetic against a double-precision model | at most 0.004 dB (C/N0, Es/N0) and 0.048 Hz (Doppler), 66 cycles per estimate | `make test` (`supervisor.telemetry`) |
| Resolution drop after a half-symbol slip | 80 half-symbols at 60 dB-Hz (bound 100), 1,136 at 51.3 dB-Hz (bound 1,540) | `make test` (`symsync_smoke.slip_and_restart`, `slip_51dbhz`) |
| NCO sine and cosine spurs | worst -68.1 dBc at the baseband output (limit -60 dBc) | `make test` (`frontend.nco_spurs_coarse`) |
| Band-limiting loss of the shaped prompt | 0.143 dB at 3.08 Mchip/s, 0.233 dB at 5 Mchip/s (plain ±1 replica 0.234 and 0.380 dB) | `python3 rtl/codegen/gen_shaped.py --loss` |
| Verilator speed | full top 118,000 cycles/s, tracking subsystem 476,000 to 608,000 (about 300,000 with the bit-true front end), acquisition engine alone 107,000 to 147,000 (one core) | `make test` (printed by each test) |
| Supervisor ordering, timeouts and bounded dropout detection | proved (abc pdr, unbounded) | `make formal` |
| Code-generator chip accounting at a 4-stage and a 3-stage LFSR | proved (abc pdr, unbounded) | `make formal` |
| Cells, area, macros | 319,122 cells, 47,059 µm², sixteen `fakeregfile_128x64` (RTL of the previous landing) | `make synth` |
| Worst setup slack at the slow corner, 3.0 ns clock | +1,066 ps (APB enable to `apb_pslverr`); the ten worst endpoints all start at APB ports, so every register-to-register path has +1,298 ps or more (RTL of the previous landing) | `make synth` |

## Known issues

Each line gives the issue and its reason. Tests marked `xfail` in a `tests.txt` run in
`make test` and are reported there without failing it.

- The block does not reach DATA_VALID at its acquisition design point with its reset values.
  At 48.3 dB-Hz the search can detect the signal in the code-rate bin next to the right one,
  because a slip of about 0.6 chip per dwell still crosses the threshold, and the code loop
  then starts 17 to 21 chip/s off, beyond its pull-in range at that C/N0 (about 12 chip/s at
  51.3 dB-Hz and less at 48.3 dB-Hz). PN lock is lost within about 50 ms
  (`top.top_design_point_48dbhz`, 40 kHz, lost at 455 ms, and `top.top_design_point_13khz`,
  release, xfail). With 2.9 chip/s left (`top.top_design_point_2khz`, release) the chain
  held in a traced run, with the prompt about 1.8 dB below budget in pull-in. The search does
  not yet check the neighbouring bins, and no design-point test fits `make test`, because the
  training, search and verify dwells alone take 46M cycles. Pull gains of (30, 17) instead of
  the reset (29, 15) were tried in copies of the tree: the code loop then pulled in 21 to
  25 chip/s on the dll_smoke bench and held PN lock at 13 kHz at the top, but carrier
  verification then failed five times in 1.2 s, so they were not adopted. With them
  `top.top_design_point_2khz` reached DATA_VALID at 424.6 ms with a loss of 0.67 dB over
  4,000 symbols.
- Symbol errors at 51.3 dB-Hz miss the 0.3 dB limit at both chip rates (figures in the
  results table; `top.top_symbol_errors_3m08_no_doppler`, `_5m_no_doppler`, `_5m`, xfail).
  The double-precision receiver model on the same samples loses 0.24 dB at 3.08 Mchip/s and
  0.35 dB at 5 Mchip/s above an ideal receiver, of which band-limiting is 0.11 and 0.25 dB, so
  at 5 Mchip/s the specified loops miss the limit in double precision too
  (`top.top_symbol_errors_model_5m`, xfail). The RTL loses more than the model on the same
  samples; in the unit benches carrier phase (0.04 dB), symbol timing (0.05 dB) and the code
  loop (0.16 dB late in track) do not account for the rest, which is not located. The
  20,000-symbol count falls inside the code loop's 151 ms hold at the pull gains. With
  2.5 kHz of Doppler over 5,000 symbols the loss is 0.21 dB at 3.08 Mchip/s
  (`top.top_symbol_errors_3m08`, passes, 95 % interval up to 0.56 dB) and 2.19 dB at
  5 Mchip/s (`top.top_symbol_errors_5m`, xfail), worse than the 1.05 dB of the previous
  landing, with the symbol lock metric at 7 to 9 during the count; the cause is not located.
- The code loop keeps the pull gains for 151 ms after carrier lock and reaches the track gains
  only 2.27 s after pull-in. During the hold and the first gears the prompt loss at 51.3 dB-Hz
  is 0.07 to 0.55 dB per 100 ms window (`dll_smoke.design_point_3m08`, release). The
  5 Mchip/s release run was stopped at 0.7 s.
- `top.top_code_dropout_5m` (xfail): its register file has one code-rate bin, so the pull-in
  loop must take up 143 chip/s of code Doppler at 60 kHz, and PN lock drops in CARRIER_SWEEP
  before the loop narrows. Narrowing itself no longer loses rate (`dll_smoke.aid_pullin_residual`
  passes).
- Fast reacquisition is built in every unit but is not faster at 60 dB-Hz in the one seed
  tested: 15.9 ms against 14.1 ms for the full sequence (`top_link.link_fast_reacq`, xfail),
  because CODE_PULLIN of the fast pass waited 2.3 ms longer for half-symbol timing to settle,
  which is not investigated. At full Doppler the fast pass stays in CODE_PULLIN until the
  watchdog (`top_link.link_fast_reacq_full_doppler`, xfail), as the first acquisition there
  needs three pull-in attempts. `SUP_REACQ` therefore still resets to off. The first sample of
  a coast can still use the last full rate (one sample, not measured).
- `acq_stats.detect_paired` (xfail): the engine and the model differ in 2 of 64 paired dwells,
  which bounds the detection difference only to 9.5 points. About 300 paired dwells are needed
  for the 5-point target. The release detection runs (about 16 CPU-hours) have not been run.
  The model's design-point detection of about 0.80 is well below the 0.97 of the Gaussian
  estimate in doc/acq.rst, and the cause is not found.
- At 48.7 dB-Hz the noncoherent half-symbol timing loop wanders by about 1 sample rms after it
  settles, because each boundary measures the timing only to about 96 samples and the loop
  bandwidth is about 25 Hz (`symsync_smoke.chain_48dbhz_offset_000`, `_125`, `_750`, `_875`,
  xfail; the other six offsets pass). Offset 125 passed before only because the test's strobe
  reference was half a sample early. A detector of lower noise is computed, not built.
- After a half-symbol slip the symbol synchronizer delivers wrong symbols for up to 0.75
  ambiguity blocks when the half-block check decides (about 79 % of slips at 51.3 dB-Hz) and up
  to 1.25 blocks otherwise, before it leaves DATA_VALID.
- `track.track_pullin_60k` (xfail): after a pull-in at 60 kHz the 2φ jitter over its 20 ms
  window is 8.90° against the 8° limit, with the double-precision model at 8.89° on the same
  noise. It passed before on another pull-in path (a failed verification no longer moves the
  sweep). A 0.1 s window was tried once and gave 8.03° (model 7.57°).
- Telemetry at 48.3 dB-Hz reads C/N0 and Es/N0 about 1.5 dB low and passes its test by
  0.11 dB. The specification sets no bias bound, so the test's lower limit is the jitter at
  the requirements' limit plus the 0.3 dB symbol-error allowance at 99 % confidence.
  `TLM_DOPPLER` follows the instantaneous Doppler word (0.27 to 1.3 kHz rms).
- Release runs: `track.track_sweep_full_48` has not been rerun since the pull-in bound (a
  shorter case near -49 kHz that lost lock before now locks in `carrier_smoke`);
  `carrier_smoke.sweep_full_48`, the `acq_stats` detection runs and the `top_link` telemetry
  runs have not been run. The `acq_stats` 3 % and 1 % false-alarm cases were run on their own
  and passed (0.0294 over 30,000 dwells, 0.0093 over 60,000).
- The tracking bench's BL, phase-step, pull-in, beat-note and symbol cases still use the
  band-limited baseband source. Only the jitter cases run from the bit-true front end. The
  double-precision receiver model has no acquisition, sweep or ambiguity resolver and starts
  from the true signal.
- The hold-in noise was measured once in a traced copy at 0.956 of the floor against 0.969
  computed, and its dwell-to-dwell spread was far smaller than expected. No make target
  measures it. `holdin_mult` now resets to 254 (0.992) so that the pull-in loss at the design
  point does not drop PN lock.
- A single update of the carrier loop's proportional term can move the Doppler word by up to
  about 300 kHz when noise drives the AGC to its gain limit. The pull-in frequency itself is
  bounded to ±10.17 kHz around the sweep.
- Coverage: 85 points stay unhit, mostly saturation arms in carrier, dll and symsync (listed by
  `make coverage` in its `uncovered.txt`), and the supervisor's CARRIER_VERIFY and
  CARRIER_TRACK timeouts are never taken. The track, top_link and acq_smoke benches are not in
  the coverage list because of their run time.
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
- The acquisition engine is more than twice its area estimate of 75,000 to 85,000 cells (194,000
  cells in the per-module report of an earlier `make synth`). The code line and the
  flop-built segment buffer are the next candidates. `make synth` was not rerun on this
  landing's RTL.
- Not run yet: placement and routing (`make pnr` does not exist yet).
- The top-level bench turns assertions off for the first 4 cycles of the power-on reset, because
  flops start from random values until the first clock edge with `rst_n` low.
