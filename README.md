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
  averaged Doppler word with a continuous code rate across engagement and loss.
- Carrier recovery: prompt despreader, half-symbol arms, Costas discriminator, second-order
  pull-in and third-order track, power normalization after preliminary lock, triangular sweep
  after PN lock, I²-Q² lock detector with preliminary lock, verification and a check against
  false lock one symbol rate off.
- Symbol synchronizer: timing NCO, noncoherent half-symbol timing loop, DTTL for Bi-phase-L,
  ambiguity resolver with margin, amplitude-scaled 6-bit soft symbols.
- Supervisor: receive-state sequence from IDLE to DATA_VALID, timeouts in waiting states,
  dropout detection, a fast reacquisition sequence (off at reset, see known issues), and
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
| `make release` | the long runs of `dv/tb/*/release.txt`, outside the per-landing CI |
| `make mutants` | applies each one-line fault of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make synth` | ASAP7 synthesis of the whole design and timing at the slow corner |

CI runs `.ci/run`, which calls the test command and then `make mutants` for every unit, since
every unit's own tests pass. `make mutants` (707 s on 4 jobs) kills 29 of the 30 rows, and
m03 is waived as equivalent with its reason in `dv/mutants/waivers.txt`. Row m24 left the
table when its line was removed, and m31 was drawn in its place. The mutation table lists
deliberate test bugs, applied only to copies under the build folder.

## Measured results

Every figure names the make target that measured it. `make test` runs every test named below
unless the row says `make release`. Synthesis figures are before placement, with ideal clocks
and no wire delay.

| Figure | Value | Measured by |
|---|---|---|
| Tests | 190 in 15 testbenches pass, and 11 listed known issues run | `make test` |
| False alarms per dwell, noise only, from the first dwell after each enable | 0.310 (95 % interval 0.288 to 0.333) at a programmed 0.30 over 1,600 dwells, 0.101 (0.094 to 0.109) at 0.10 over 6,000 dwells (limits ±20 %) | `make test` (`acq_stats.false_alarm_30`, `false_alarm_10`) |
| Detection per dwell at 48.3 dB-Hz, M = 50 near the frozen offset, 60 kHz, half a bin of code Doppler | engine 0.469 over 64 dwells, model 0.446 over 1,000; decisions differ in 2 of 64 paired dwells, so the difference is bounded only to 9.5 points (target 5, known issue) | `make test` (`acq_stats.detect_paired`) |
| Carrier 2φ jitter at BL = 500 Hz, 216 ksym/s, reset values | 6.46° at 54.7 dB-Hz (model 6.23°, limit 8°), 23.44° at 48.7 dB-Hz (model 21.47°, limit 28°), both within 10 % of the double-precision model on the same noise | `make test` (`track.track_jitter_54`, `track_jitter_48`) |
| Closed-loop carrier BL from a phase-step response | 493 Hz at 54.7 dB-Hz, 492 Hz at 48.7 dB-Hz (model 498 and 494 Hz) | `make test` (`track.track_bl_54`, `track_bl_48`) |
| Symbol errors at 51.3 dB-Hz, 20,000 symbols, whole chain | 3.08 Mchip/s: SER 0.149, loss 0.63 dB (95 % interval 0.46 to 0.81); 5 Mchip/s: SER 0.164, loss 1.15 dB (0.97 to 1.34); limit 0.3 dB (known issue). An ideal receiver on the same samples is within 0.06 dB | `make test` (`top.top_symbol_errors_3m08_no_doppler`, `_5m_no_doppler`) |
| Chain at 60 dB-Hz, 2.5 kHz Doppler, 216 ksym/s, 3.08 Mchip/s, strong-signal settings | DATA_VALID after 15.0 to 16.1 ms | `make test` (`top.top_reset_hw`, `top.top_chain_60dbhz`) |
| Chain at 70 dB-Hz | DATA_VALID after 16.7 ms, 2,042 symbols with no error | `make test` (`top.top_chain_70dbhz_no_errors`) |
| Recovery after a 12 ms fade in DATA_VALID | DATA_VALID 17.7 ms after the fade ends; a 2 ms fade causes no dropout | `make test` (`top_link.link_dropout`) |
| Unmodulated spread carrier | PN and carrier lock held through repeated SYMBOL_SYNC timeouts, never DATA_VALID; an unspread tone never gives PN lock | `make test` (`top_link.link_unmodulated`, `link_plain_tone`) |
| Telemetry at 60 dB-Hz over 12 ticks | C/N0 and Es/N0 0.51 dB low, Doppler +3.0 Hz, code phase -0.72 half-chip against the stimulus | `make test` (`top_link.link_telemetry`) |
| Telemetry arithmetic against a double-precision model | at most 0.004 dB (C/N0, Es/N0) and 0.048 Hz (Doppler), 66 cycles per estimate | `make test` (`supervisor.telemetry`) |
| NCO sine and cosine spurs | worst -68.1 dBc at the baseband output (limit -60 dBc) | `make test` (`frontend.nco_spurs_coarse`) |
| Band-limiting loss of the shaped prompt | 0.143 dB at 3.08 Mchip/s, 0.233 dB at 5 Mchip/s (plain ±1 replica 0.234 and 0.380 dB) | `python3 rtl/codegen/gen_shaped.py --loss` |
| Verilator speed | full top 118,000 cycles/s, tracking subsystem 476,000 to 608,000, acquisition engine alone 107,000 to 147,000 (one core) | `make test` (printed by each test) |
| Supervisor ordering, timeouts and bounded dropout detection | proved (abc pdr, unbounded) | `make formal` |
| Code-generator chip accounting at a 4-stage and a 3-stage LFSR | proved (abc pdr, unbounded) | `make formal` |
| Cells, area, macros | 319,122 cells, 47,059 µm², sixteen `fakeregfile_128x64` | `make synth` |
| Worst setup slack at the slow corner, 3.0 ns clock | +1,066 ps (APB enable to `apb_pslverr`); the ten worst endpoints all start at APB ports, so every register-to-register path has +1,298 ps or more | `make synth` |

## Known issues

Each line gives the issue and its reason. Tests marked `xfail` in a `tests.txt` run in
`make test` and are reported there without failing it.

- Symbol errors at 51.3 dB-Hz miss the 0.3 dB limit: 0.63 dB at 3.08 Mchip/s and 1.15 dB at
  5 Mchip/s (`top.top_symbol_errors_3m08_no_doppler` and `_5m_no_doppler`, xfail, 20,000
  symbols). With 2.5 kHz of Doppler over 5,000 symbols the loss is 0.68 dB and 1.05 dB
  (`top.top_symbol_errors_3m08`, `_5m`, xfail). The split between carrier phase, code
  tracking and symbol timing has not been measured. These runs acquire at 60 dB-Hz and then
  drop to 51.3 dB-Hz, and they set `holdin_misses` to 255, because hold-in with their
  2048-segment dwell lost PN lock in every dwell at 51.3 dB-Hz.
- The code loop loses code Doppler that the wide pull-in loop still carries in its proportional
  term when it narrows, because the settle detector reacts in about 0.3 ms while the
  integrator takes about 38 ms (`dll_smoke.aid_pullin_residual` and `top.top_code_dropout_5m`
  at 60 kHz, xfail). R2 is therefore open at full Doppler. At 20 kHz
  (`top.top_code_dropout_5m_20k`) the chain relocks after a fade with 5 errors in 500 symbols,
  at the test's limit.
- `acq_stats.detect_paired` (xfail): the engine and the model differ in 2 of 64 paired dwells,
  which bounds the detection difference only to 9.5 points. About 300 paired dwells are needed
  for the 5-point target. The release detection runs (about 16 CPU-hours) have not been run.
- At 48.7 dB-Hz the noncoherent half-symbol timing loop wanders by one to several samples after
  it settles, which the settle test cannot see (`symsync_smoke.chain_48dbhz_offset_000`,
  `_375`, `_750`, `_875`, xfail). Four other offsets and `chain_48dbhz_offset_400` pass.
- Fast reacquisition is only partly built. The supervisor, code generator and acquisition
  engine run the fast sequence, but carrier recovery does not start from the stored Doppler
  and the code loop does not start from the coasting rate, so `SUP_REACQ` resets to off. After
  a 7 ms fade the fast sequence reaches DATA_VALID 13.5 ms after the fade against 14.7 ms for
  the full one (`top_link.link_fast_reacq`).
- Release runs: `top.top_design_point_48dbhz` (only `CTRL.ENABLE` written, 48.3 dB-Hz, 40 kHz,
  500 Hz/s) reached CODE_PULLIN at 381 ms, lost PN lock at 455 ms, and had not reached
  DATA_VALID when it was stopped at 0.8 s of signal. `track.track_sweep_full_48` failed its one
  run (lock lost after verification near -49.2 kHz, while the model held it).
  `carrier_smoke.sweep_full_48` and the `acq_stats` detection runs have not been run. The
  `acq_stats` 3 % and 1 % false-alarm cases were run on their own and passed (0.0294 over
  30,000 dwells, 0.0093 over 60,000).
- The tracking bench feeds white noise and a band-limited baseband source, not the bit-true front
  end, and its double-precision model has ideal code and symbol timing. The acquisition
  statistics bench has no front-end band-limiting either.
- Telemetry accuracy is measured at 60 dB-Hz only. The estimation accuracy in
  doc/interface.rst for lower C/N0 is computed, not measured.
- At 60 dB-Hz and 216 ksym/s (Es/N0 6.66 dB) even an ideal receiver makes about one symbol error
  in 800, so `top.top_chain_60dbhz` allows the error count of ideal coherent BPSK less 0.3 dB at
  99.9 % confidence. The error-free check runs at 70 dB-Hz (`top.top_chain_70dbhz_no_errors`).
- The design-point hold-in multiple assumes a hold-in noise of 0.968 of the floor, and the
  design-point detection probability of about 0.97 per dwell is computed. Neither is measured.
- A resumed search does not take back a net advance of the long-code recentre, so up to 64
  hypotheses are searched twice.
- After a `chip_rate` change in IDLE or AGC_SETTLE the shaped-prompt fraction can be stale for
  16 cycles. No unit uses the replica before PN_SEARCH.
- The 48-bit code NCO adders are outside the chip-accounting proof. The code-generator checker
  compares their carries with its own model in every simulation.
- Not tested at the top level: `adc_sample` being ignored during either reset, a write-one-to-
  clear or `IRQ_ENABLE` write in the cycle of a new cause, and a structural apply in
  PN_VERIFY (covered in `hostif_smoke.apply` only).
- After a false preliminary lock the pull-in loop can wander tens of kHz beyond the sweep
  limits during CARRIER_VERIFY before the sweep resumes.
- A pull-in that sees no transitions for half of `notrans_len` takes window-scan steps before it
  settles (reasoned, not measured).
- The code loop discriminator is normalized, so the loop bandwidth falls with C/N0 (about half
  at 48.3 dB-Hz).
- After a half-symbol slip the symbol synchronizer can deliver wrong symbols for up to 1.25
  ambiguity blocks before it leaves DATA_VALID.
- The acquisition engine is more than twice its area estimate of 75,000 to 85,000 cells (194,000
  cells in the per-module report of the previous landing's `make synth`). The code line and the
  flop-built segment buffer are the next candidates.
- Two testbench headers (dv/models/case_file.h and dv/harness/options.h) each define a
  different `apd::CaseFile`. No testbench links both today, but one that did would break the
  one-definition rule. The bit-true front-end model also keeps its history without bound, so
  long runs use a baseband source instead.
- Not run yet: the coverage target, and placement and routing (`make pnr` does not exist yet).
- The top-level bench turns assertions off for the first 4 cycles of the power-on reset, because
  flops start from random values until the first clock edge with `rst_n` low.
