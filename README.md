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
                    │                      │           slew, closed rate  │ rate           │
                    │                      ▼                              ▼                │
                    └──────────── CARRIER RECOVERY ──► prompt ──► SYMBOL SYNC ──► HOST IF ─┘
                                  Costas, sweep,                  timing NCO,     APB4, IRQ,
                                  lock detector                   DTTL, soft      AXI4-Stream
                                                                  symbols
                     SUPERVISOR sequences the units and watches for dropouts
```

## Release 1.0

Release 1.0 is the whole receiver chain in RTL with its testbenches, proofs, mutation table,
layout flow and documents. It contains every unit of the specification (doc/interface.rst):
front end, code generator, acquisition engine with the code-rate handover, code loop, carrier
recovery, symbol synchronizer, supervisor with fast reacquisition and telemetry, and host
interface. Fast reacquisition is built but resets off (`SUP_REACQ`). The figures below say which
make target measured each one, and the known issues at the end give every target that is missed
or not yet measured, with its reason. The release does not yet meet every release criterion of
the requirements. The acquisition design point has not been shown to reach DATA_VALID in every
release run, the symbol-error limit is missed at 5 Mchip/s, parts of the code-rate handover are
not built, the 32-correlator acquisition engine misses hold at BC by 6.6 ps while every other
unit closes its layout, and after a
half-symbol slip the symbol synchronizer can deliver wrong symbols for up to 1.25 ambiguity
blocks before it leaves DATA_VALID.

## Features

See the known-issues list below for what is not built or not yet measured.

- Front end: 32-bit carrier NCO with a quarter-wave sine table, real-to-complex mixer, CIC
  decimate by 4 and two halfbands decimate by 2 to 20.833 MS/s, noncoherent AGC driving the
  8-bit VGA word and a digital gain.
- Code generator: two programmable LFSRs of up to 20 stages, maximal-length or Gold codes,
  truncated period, 48-bit code NCO in half-chips with bin, loop and aiding rate inputs, early,
  prompt and late at half-chip spacing, exact slews, a band-limited prompt replica built from
  the NCO fraction, and a mean of the total applied code rate, updated only while every lock
  holds, at which the NCO coasts in a fast reacquisition.
- Acquisition: 4096 half-chip hypotheses per dwell from 256 correlators time-shared 16 ways by
  segment replay, a segment buffer in one-port RAM macros, a code line with fixed taps (odd
  passes replay the segment backwards), noncoherent accumulators in sixteen 128x64
  register-file macros, streaming maximum and threshold on the last segment, recursive noise
  floor with training dwells, search with code-rate bins and long-code blocks, A-of-B verify
  that follows the peak across block edges, a closed code rate from the verify positions
  (shift-subtract divider) handed to the code loop, a final slew to the predicted position,
  hold-in with a miss event, a small verify window for fast reacquisition, and a reduced
  correlator count for layout (`AcqCorrelators`).
- Code loop: dedicated early and late correlators, normalized early-minus-late power
  discriminator with a shift-subtract divider, second-order loop loaded with the closed rate of
  verify and started in wide gears, carrier aiding from an averaged Doppler word with a
  continuous code rate across engagement and loss, narrowing held for four pull-in time
  constants and then taken in gears.
- Carrier recovery: prompt despreader, half-symbol arms, Costas discriminator clamped before the
  loop filter, second-order pull-in and third-order track, power normalization from
  CARRIER_TRACK on, triangular sweep after PN lock, I²-Q² lock detector with preliminary lock,
  verification with a second dump on a near miss and a check against false lock one symbol
  rate off, a bounded pull-in frequency, an averaged Doppler word, and a start from the stored
  Doppler without a sweep in a fast reacquisition.
- Symbol synchronizer: timing NCO, noncoherent half-symbol timing loop with a middle-window
  product detector, a held timing rate for a fast reacquisition, DTTL for Bi-phase-L,
  ambiguity resolver with margin, amplitude-scaled 6-bit soft symbols.
- Supervisor: receive-state sequence from IDLE to DATA_VALID, timeouts in waiting states,
  dropout detection, a lock-held flag that freezes every coasting value at the first miss, a
  fast reacquisition sequence with the full sequence as fallback and a store age limit (off at
  reset, see known issues), and telemetry latched on `tick` (C/N0 and Es/N0 by a sequential
  log2 with a bias table, averaged Doppler, code phase).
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
| doc/ | specification (`doc/interface.rst`), unit documents and the layout note |
| syn/ | OpenROAD flow configuration, constraints, elaboration, timing and layout report scripts |
| sw/ | register header and its generator |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Icarus Verilog, ccache, and the
OpenROAD flow with the ASAP7 platform in `$FLOW_HOME`.

| Command | What it does |
|---|---|
| `make lint test elab formal` | the test command: lint, every test, whole-design elaboration, proofs |
| `make lint` | Verilator `-Wall` and slang on the whole design and on the layout wrapper `apd_suphost`, waivers in `rtl/lint/waivers.vlt` and, for the wrapper alone, `rtl/lint/suphost.vlt` |
| `make test` | builds the testbenches of `dv/tb/` side by side and runs the tests of their `tests.txt` in parallel, the longest first, and prints each test's wall and processor time (also kept in `build/logs/results.txt`) |
| `make elab` | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| `make run TB=<tb> TEST=<name>` | one test |
| `make formal` | SymbiYosys proofs and covers: supervisor ordering, timeouts, dropout detection and the lock-held flag, and code-generator chip accounting |
| `make coverage` | line and branch coverage of rtl/ and the cover points of dv/checkers/, from the tests in dv/coverage/tests.txt, with exclusions and their reasons in dv/coverage/exclusions.txt; fails below 90 % or on a cover point never hit |
| `make mutants` | applies each one-line fault of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make release` | the long runs of `dv/tb/*/release.txt`, then `make synth` and `make netlist_test`, outside the per-landing CI |
| `make synth` | ASAP7 synthesis of the whole design and timing at the slow corner |
| `make netlist_test` | gate-level check of the `make synth` netlist: a reset from unknown values in Icarus with the ASAP7 cell models, then the `netlist.txt` tests of the top benches in Verilator on the netlist flattened over the Liberty cell functions |
| `make pnr UNIT=<unit>` | OpenROAD layout of one unit (`frontend`, `codegen`, `dll`, `carrier`, `symsync`, `suphost`, or `acq` with `PNR_PARAMS="AcqCorrelators 32"`) at 3.0 ns at the WC and BC corners; prints per-corner slack, cells, area, utilization, DRC and skew, and fails on a missing report or a missed target (doc/layout.rst) |
| `make pnr_sta UNIT=<unit> PNR_DIR=<folder>` | times a routed unit again against the present `syn/constraints.sdc` and checks it as `make pnr` does |

CI runs `.ci/run`, which installs what it needs (ccache among it), calls the test command, then
`make coverage`, then `make mutants` for every unit, since every unit's own tests pass.
Verilator's C++ is compiled through ccache, so the mutant copies reuse most objects of the test
builds. Verilator 5.052 counts as branches the two arms of an if that has an else and is not
part of an else-if chain, and the two outcomes of a `?:` whose value is assigned. Case items,
one-armed ifs and else-if chains count as lines only. The coverage build writes each model's
counters from a link-time wrapper of a Verilator destructor, because the testbenches' own
`main()` functions do not write coverage.

The statistics, symbol-error, jitter, BL and telemetry runs moved from `make test` to
`make release` with their arguments unchanged, because together they held `make test` at 35 to
40 minutes on 8 cores and each needs one to ten minutes of processor time. The targets they
measure are therefore checked by `make release`, not by every landing. They are
`acq_stats.false_alarm_30`, `false_alarm_10`, `detect_share_1` to `_8`, `detect_paired`,
`holdin_noise` and `holdin_signal_000`, `_010`, `_020`, the seven `top.top_symbol_errors*` runs,
`symsync_smoke.ser_51dbhz`, `track.track_jitter_54`, `_48`, `_54_unaided`, `_48_unaided`,
`track_bl_54`, `_48`, and `top_link.link_telemetry`, `_48dbhz`, `_51dbhz`, `_54dbhz`.

The mutation table lists deliberate test bugs, applied only to copies under the build folder.
Rows m32 to m42 were drawn by `dv/mutants/draw.py --file` from the RTL added in this release
(handover, divider, code line, segment buffer, coast mean, Doppler mean, telemetry table and
timing coast). Row m10 left the table when the code line was rebuilt and its line was removed,
and m24 left earlier for the same reason. Row m03 is waived as equivalent, with its reason in
`dv/mutants/waivers.txt`. Row m25 now runs `supervisor.random_1` and m18
`carrier_smoke.pullin_60`, which kill them on a copy (m25 at cycle 4,707 by the supervisor
model, m18 by 11.2° of 2φ jitter against 8°).

## Measured results

Every figure names the make target that measured it. Figures of `make test`, `make coverage`,
`make mutants` and `make formal` come from this release's commit. Figures of `make release`
name the commit they ran on, since the release runs are too long to repeat with every change.
Synthesis figures are before placement, with ideal clocks and no wire delay.

| Figure | Value | Measured by |
|---|---|---|
| Tests | 248 in 15 testbenches pass, and 19 listed known issues run; 13,185 s of test processor time on a machine shared with three layout runs | `make test` |
| CI time | 151 min 55 s for the whole `.ci/run` of commit 99c7898 in a clean clone with an empty HOME, on 8 cores shared with three layout runs and a netlist build, with the run paused for about 20 minutes to keep the layouts in memory; mutants 516 s. The time on 8 free cores was not measured for this release (known issue) | `.ci/run` |
| Line and branch coverage of rtl/, 116 tests | lines 4,890 of 4,930 (99.2 %), branches 1,262 of 1,307 (96.6 %), lowest unit carrier at 96.7 % and 91.7 %; 72 of 72 cover points hit; 9 exclusions with reasons | `make coverage` |
| Mutants | 40 rows: 38 killed, m03 and m33 waived with their reasons, 516 s on 8 jobs of a shared machine | `make mutants` |
| False alarms per dwell, noise only, from the first dwell after each enable | 0.310 (95 % interval 0.288 to 0.333) at a programmed 0.30 over 1,600 dwells, 0.101 (0.094 to 0.109) at 0.10 over 6,000 dwells (limits ±20 %), commit 97955d3; `false_alarm_30` gave 0.3100 again with the rebuilt code line and segment buffer | `make release` (`acq_stats.false_alarm_30`, `false_alarm_10`) |
| False alarms per dwell at N = 15,000, double-precision model, noise only, 2,598 dwells | 0.102 (0.091 to 0.115) at 0.10, 0.035 (0.029 to 0.043) at 0.03, 0.010 (0.007 to 0.015) at 0.01; the engine run `false_alarm_design_point` has not run | model runs of `acq_stats` (doc/acq.rst) |
| Detection per dwell at 48.3 dB-Hz, M = 50 near the frozen offset, 60 kHz, half a bin of code Doppler | engine 0.469 over 64 dwells, model 0.446 over 1,000, commit 97955d3; decisions differ in 2 of 64 paired dwells, and in 3 of 50 in the first share of the 300-dwell run, so the difference is bounded only to 9.5 points (target 5, known issue) | `make release` (`acq_stats.detect_paired`, `detect_paired_share_1`) |
| Detection per dwell at the design point (M = 48, N = 15,000), double-precision model | 0.800 over 200 dwells; 0.990 for the same dwells against the noise-only floor; N = 25,000 with 21 bins gives 0.975 (0.929 to 0.992) over 120 dwells | model runs of `acq_stats` (doc/acq.rst) |
| Carrier 2φ jitter at BL = 500 Hz, 216 ksym/s, reset values, bit-true front end, 100 ms from 150 ms after the carrier settles | 5.80° at 54.7 dB-Hz (model 5.82°, limit 8°), 19.72° at 48.7 dB-Hz (model 19.01°, limit 28°), both within 10 % of the double-precision model on the same noise, with the Costas error clamp of this release | `make release` (`track.track_jitter_54`, `track_jitter_48`) |
| Closed-loop carrier BL from a phase-step response | 493 Hz at 54.7 dB-Hz, 492 Hz at 48.7 dB-Hz (model 498 and 494 Hz), commit 97955d3 | `make release` (`track.track_bl_54`, `track_bl_48`) |
| Carrier acquisition at 48.3 dB-Hz with the prompt 1 dB down, seeds 31 to 38 | no verification failed next to the signal (6 before the second verify dump), every seed reached CARRIER_TRACK | `make test` (`carrier_smoke.sweep_13k_48_loss1`, `_32`, `_34`, `_37`) |
| Symbol timing at 51.3 dB-Hz, reset values, exact carrier, 60,000 symbols | 0.295 samples rms (0.31 % of a symbol), 0.038 dB (-0.001 to 0.077) above an ideal receiver on the same samples, commit 97955d3 | `make release` (`symsync_smoke.ser_51dbhz`) |
| Symbol errors at 51.3 dB-Hz, 20,000 symbols, whole chain, counted from 185 ms after the step from 60 dB-Hz | at commit 82a8b6a: 3.08 Mchip/s SER 0.1397, loss 0.282 dB (95 % interval 0.111 to 0.458), model on the same samples 0.291 dB; 5 Mchip/s SER 0.1425, loss 0.383 dB (0.211 to 0.560), model 0.309 dB (known issue); limit 0.3 dB. An ideal receiver on the same samples is within 0.05 dB | `make release` (`top.top_symbol_errors_3m08_no_doppler`, `_5m_no_doppler`) |
| Symbol-error loss of the double-precision receiver model at 51.3 dB-Hz, 100,000 symbols, above an ideal receiver on the same samples | every loop live 0.239 dB (3.08 Mchip/s) and 0.352 dB (5 Mchip/s); carrier phase true 0.173 and 0.284; code phase true 0.230 and 0.336; symbol timing true 0.168 and 0.320; every loop true (band-limiting only) 0.110 and 0.251, commit 97955d3 | `make release` (`top.top_symbol_errors_model_3m08`, `_5m`) |
| Rectangular-chip energy outside the ±10.417 MHz complex band of 20.833 MS/s | 3.10 % (0.137 dB) at 3.08 Mchip/s, 5.00 % (0.223 dB) at 5 Mchip/s, so even an ideal receiver after the decimation loses that much | computed from the sinc² chip spectrum, no make target |
| Code pull-in from the handover at 48.3 dB-Hz, 13 kHz, 6 chip/s and a quarter chip off | with the wide start the worst 30 ms window loses 1.09 and 1.44 dB of prompt, without it 2.90 and 3.02 dB, so the wide start stays | track bench runs in doc/dll.rst; `make test` (`track.track_pullin_handover_late`, `_early`) |
| Pull-in at 48.3 dB-Hz from CODE_PULLIN, ±3 chip/s and a quarter chip after the handover, 500 Hz/s, hold-in modelled on the prompt | CARRIER_TRACK reached with no hold-in miss at 2, 13, 40 and 60 kHz, both signs; three cases exceed the bench's 0.2 chip code-error limit in one 10 ms block (known issue) | `make test` (`track.track_handover_*`) |
| Acquisition design point, 48.3 dB-Hz, 500 Hz/s, reset values, only `CTRL.ENABLE` written | the eight runs at ±2, ±13, ±40 and ±60 kHz and the earlier 2, 13 (two seeds) and 40 kHz runs were started on commit 82a8b6a and stopped unfinished, after 70 to 330 ms of signal, to leave the machine to the CI run (known issue); at commit 97955d3 the 13 kHz run reached DATA_VALID at 488.3 ms with 981 errors in 4,001 symbols (983 allowed), and on the verification branch of this release `top_design_point_plus13khz` reached PN_VERIFY at 69.8 ms, CODE_PULLIN 277.2, CARRIER_TRACK 502.4 and DATA_VALID 526.5 ms with 897 errors in 4,001 symbols (983 allowed), before the code-rate handover was merged | `make release` (`top.top_design_point_*`) |
| Hold-in energy over the floor trained on the same signal, N = 1,500, 48.3 dB-Hz | noise 0.970 (model 0.969), code error 0, 0.1 and 0.2 chip: 1.012, 1.022 and 1.016 (model 1.025, 1.019, 1.007); at N = 15,000 noise 0.971 and signal 1.026, commit 97955d3 | `make release` (`acq_stats.holdin_noise`, `holdin_signal_*`, `holdin_*_design_point`) |
| Chain at 60 dB-Hz, 2.5 kHz Doppler, 216 ksym/s, 3.08 Mchip/s, strong-signal settings | DATA_VALID after 16.1 ms | `make test` (`top.top_chain_60dbhz`) |
| Chain at 70 dB-Hz | DATA_VALID after 19.6 ms, 2,041 symbols with no error | `make test` (`top.top_chain_70dbhz_no_errors`) |
| Recovery after a 12 ms fade in DATA_VALID | a 2 ms fade causes no dropout, and the chain returns to DATA_VALID after the 12 ms fade | `make test` (`top_link.link_dropout`) |
| Fast reacquisition after a dropout, against the full sequence on the same samples | 60 dB-Hz: 9.53 ms against 17.65 ms; full Doppler: 9.55 ms against 14.72 ms; 51.3 dB-Hz: 14.27 ms against 14.36 ms | `make test` (`top_link.link_fast_reacq`, `_full_doppler`, `_51dbhz`) |
| Coast rate after 200 ms of aided track at 5 Mchip/s and 500 Hz/s | the code NCO coasts at the frozen mean, within the verify window of the stimulus over the 201 ms store age, and the code loop starts at the coast rate | `make test` (`top_link.link_fast_reacq_long_track`) |
| Fast pass that fails (fade 6 ms past the PN dropout, or the code back 311.5 chips later) | fast PN_VERIFY fails into PN_SEARCH, DATA_VALID 23.0 ms after the dropout; relay switch 23.9 ms | `make test` (`top_link.link_fast_reacq_fallback`, `link_relay_switch`) |
| Unmodulated spread carrier | PN and carrier lock held through repeated SYMBOL_SYNC timeouts, never DATA_VALID; an unspread tone never gives PN lock | `make test` (`top_link.link_unmodulated`, `link_plain_tone`) |
| Telemetry against the stimulus, C/N0 mean error (spread of one estimate), with the bias table | 60 dB-Hz: -0.20 dB; 54.7 dB-Hz: +0.01 dB (0.42 dB); 51.3 dB-Hz: -0.12 dB (0.87 dB); 48.3 dB-Hz: -0.92 dB (1.16 dB, known issue), on the branch of the telemetry change before the averaged Doppler word was connected | `make release` (`top_link.link_telemetry`, `_54dbhz`, `_51dbhz`, `_48dbhz`) |
| Telemetry arithmetic against a double-precision model, with the bias table | at most 0.0035 dB (C/N0), 0.0024 dB (Es/N0) and 0.048 Hz (Doppler), 66 cycles per estimate | `make test` (`supervisor.telemetry`) |
| Resolution drop after a half-symbol slip | 80 half-symbols at 60 dB-Hz (bound 100), 1,136 at 51.3 dB-Hz (bound 1,540) | `make test` (`symsync_smoke.slip_and_restart`, `slip_51dbhz`) |
| NCO sine and cosine spurs | worst -68.1 dBc at the baseband output (limit -60 dBc) | `make test` (`frontend.nco_spurs_coarse`) |
| Band-limiting loss of the shaped prompt | 0.143 dB at 3.08 Mchip/s, 0.233 dB at 5 Mchip/s (plain ±1 replica 0.234 and 0.380 dB) | `python3 rtl/codegen/gen_shaped.py --loss` |
| Verilator speed, processor time | full top 170,000 to 260,000 cycles/s, tracking subsystem about 300,000 with the bit-true front end | `make test` (printed by each test) |
| Supervisor ordering, timeouts, bounded dropout detection and the lock-held flag | proved (abc pdr, unbounded) | `make formal` |
| Code-generator chip accounting at a 4-stage and a 3-stage LFSR | proved (abc pdr, unbounded) | `make formal` |
| Acquisition engine cells by module, engine synthesized alone | before this release 198,356 (code line 61,974, correlators 66,129, lanes 47,482, segment buffer 7,856); now 180,370 (code line 51,025, correlators 64,422, lanes 48,893, segment buffer 1,636 with two `fakeram7_64x21`); 30,469 at 32 correlators | flow synthesis of `apd_acq` with the config of `make synth` (doc/acq.rst) |
| Cells and macros of the whole design, RTL of commit 1403017 (before this release's acquisition and carrier changes) | 321,642 cells, 18 macros (sixteen `fakeregfile_128x64` and two `fakeram7_64x21`) | `make synth` |
| Worst setup slack at the slow corner, 3.0 ns clock, same netlist | +1,066.3 ps | `make synth` |
| Gate-level reset from unknown values (Icarus, ASAP7 cell models, project macro models), same netlist | every control output and both data outputs known in all 76 checked cycles | `make netlist_test` |

## Layout results

`make pnr` lays out one unit at a time (doc/layout.rst). The whole design, about 320,000 cells
after synthesis, cannot be routed flat on a 24 GiB machine, since a 60,000-cell ASAP7 block
already needs about 18 GB. The acquisition engine is laid out at 32 correlators, the largest
reduced size whose routing fits in the memory of one layout run. Every unit below was laid out
on the RTL of commit 451b119, with the port timing of doc/interface.rst (Clocking), which
splits each hold path that crosses a unit boundary between the two units. Slack is in ps at
3.0 ns, WC then BC. Every TNS is zero except the acquisition engine's hold TNS at BC
(-22.4 ps).

| Unit | Cells, area, utilization | Setup WNS | Hold WNS | DRC | Result | Measured by |
|---|---|---|---|---|---|---|
| Front end (`frontend`) | 23,643 cells, 2,953 µm², 45.0 % | +625.6 / +1,391.6 | +32.0 / +3.4 | 0 | met | `make pnr UNIT=frontend` |
| Code generator (`codegen`) | 11,437 cells, 1,405 µm², 46.0 % | +376.5 / +1,292.5 | +44.0 / +5.2 | 0 | met | `make pnr UNIT=codegen` |
| Code loop (`dll`) | 13,364 cells, 1,653 µm², 44.0 % | +134.7 / +1,175.5 | +43.1 / +5.0 | 0 | met | `make pnr UNIT=dll` |
| Carrier recovery (`carrier`) | 34,462 cells, 4,215 µm², 44.0 % | +391.8 / +1,278.3 | +14.2 / +3.1 | 0 | met | `make pnr UNIT=carrier` |
| Symbol synchronizer (`symsync`) | 32,521 cells, 4,028 µm², 43.0 % | +255.6 / +950.0 | +13.8 / +3.2 | 0 | met | `make pnr UNIT=symsync` |
| Supervisor, telemetry and host interface (`suphost`) | 31,173 cells, 3,897 µm², 48.0 % | +593.3 / +1,069.4 | +14.9 / +1.1 | 0 | met | `make pnr UNIT=suphost` |
| Acquisition engine at 32 correlators (`acq`) | 48,941 cells, 6,881 µm², 46.0 % | +659.7 / +936.4 | +52.9 / -6.6 | 0 | hold missed at BC | `make pnr UNIT=acq PNR_PARAMS="AcqCorrelators 32"` |

## Known issues

Each line gives the issue and its reason. Tests marked `xfail` in a `tests.txt` run in
`make test`, and those in a `release.txt` in `make release`. Both report them without failing.

- The code-rate handover is built only in part. Verify positions are whole hypotheses, because
  the fraction needs a read of the neighbour cells in the lane and energy modules. The retune
  after the first verify dwell, the window centred on the predicted position and sized for
  B - A + 1 dwells are specified in doc/interface.rst and not built. The seven model-based
  tests `acq_stats.handover_*` (xfail) fail against the double-precision model's 99 % bounds,
  and in most of their trials the closed rate falls back to the bin rate.
- The residual rate of the handover is formed from whole positions over a span of one dwell,
  so with short dwells it can be far off. `top.top_code_dropout_5m` (xfail, it passed before
  this release) hands over 258 chip/s against 143 chip/s of code Doppler and loses PN lock
  once. A copy without the residual passes.
- The model's 99 % bound of the handover rate error is 8.8 chip/s at 48.3 dB-Hz and
  3.08 Mchip/s and up to 29 chip/s at 51.3 dB-Hz with a start three or four bins off, which
  is outside the pull-in range of the pull gains (6 and 12 chip/s) but inside the first wide
  gear (48 and 96 chip/s). The tracking-subsystem handover cases start ±3 chip/s off, not at
  that bound. Three of the eight (`track.track_handover_2khz_low`, `_13khz_high`,
  `_40khz_low`, xfail) reach CARRIER_TRACK with no hold-in miss but exceed the bench's 0.2 chip
  code-error limit in one 10 ms block (0.238 to 0.264 chip).
- `track.track_design_point_2khz` (xfail) starts at 48.3 dB-Hz in the right bin, 2.9 chip/s off,
  and holds 0.251 chip of code error in its worst 10 ms block against 0.2. The cause has not been
  traced.
- `dll_smoke.pullin_48dbhz_late_43` (release) passes at commit 1403017 with little margin: a
  mean code error of -0.093 chip in its last 20 ms window against 0.1, and a largest window mean
  of 0.214 chip against 0.25. The 20 ms means wander by about 0.1 chip on the pull gains (Code
  tracking loop, Pull-in from the neighbouring bin), so this seed can fail again after a change
  to the loop. It no longer carries the xfail mark.
- `track.track_sweep_reversal_48` (xfail) passed before this release. With the Costas error
  clamp the pull-in path changed, and seed 8 now holds 0.234 chip of code error in one 10 ms
  block against 0.2. Seed 9 passes with and without the clamp.
- The acquisition design point (48.3 dB-Hz, reset values, only `CTRL.ENABLE` written) has not
  been run to the end with this release's RTL. The eight runs across ±60 kHz were stopped
  unfinished, and at commit 97955d3 only one of three runs reached DATA_VALID. The hold-in margin is small (next
  item), and a detection in a neighbouring bin still relies on the wide start of the code loop.
- The hold-in margin at the design point is small. The floor is trained with the signal
  present, which raises it by about 1.5 %, so a perfect prompt gives 1.026 F against the
  threshold of 0.992 F. From the floor model a dwell with 1.8 dB of prompt loss misses with a
  probability of 0.14 and two in a row with 0.019. Hold-in dwells of 2N pieces at 0.980 F would
  bring this to 2e-4 and are not built.
- Detection at the design point is 0.80 per dwell in the double-precision model at N = 15,000,
  against the 0.97 that the specification's earlier estimate gave. The signal's partial
  correlations raise the floor by 1.45 % (doc/acq.rst). N = 25,000 with 21 bins gives 0.975
  in the model, and the reset values are not changed, because the engine has not run at it.
- False alarms at N = 15,000 are measured on the model only. At a programmed 0.03 the rate is
  17 % high with an interval past the limit, 0.01 is not resolved by 2,598 dwells, and the 15
  dwells after training run higher. The engine run `acq_stats.false_alarm_design_point`
  (release) has not run.
- `acq_stats.detect_paired` (release, xfail): the engine and the model differ in 2 of 64 paired
  dwells and in 3 of 50 of the first 300-dwell share, which bounds the detection difference only
  to 9.5 points against the 5-point target. `detect_paired_300` has not completed.
- Symbol errors at 51.3 dB-Hz over 20,000 symbols: 3.08 Mchip/s met the 0.3 dB limit at commit
  97955d3 (0.277 dB), 5 Mchip/s missed it (0.408 dB, `_5m_no_doppler`, xfail). The
  double-precision receiver model on the same samples loses 0.322 dB at 5 Mchip/s, so the
  specified loops miss the limit in double precision too (`top_symbol_errors_model_5m`, xfail).
  Of the loss, 0.223 dB is the share of rectangular-chip energy outside the 20.833 MS/s complex
  band at 5 Mchip/s, which even an ideal receiver after the specified decimation loses. With
  Doppler the counts have 5,000 symbols and a 95 % interval of about ±0.35 dB, and two of them
  are xfail (`top_symbol_errors_5m_seed2`, `_3m08`).
- Fast reacquisition resets off (`SUP_REACQ`). It is faster than the full sequence in the three
  comparison tests of `make test`, but the fades of 5, 20 and 100 ms at 48.3, 51.3 and
  60 dB-Hz on the reset values (`top_link.link_fade_*`, release) have not run, and at
  51.3 dB-Hz it gains only 0.1 ms. A 20 ms fade with the strong-signal settings outlasts the
  fast verify, which falls back, so the fast pass is slower
  (`top_link.link_fade_20ms_60dbhz_strong`, xfail).
- The 60 s aided track before a fade (H4, H5) needs about 40 hours of simulation at the top
  level, so only a 200 ms track runs (`top_link.link_fast_reacq_long_track`). At 48.3 dB-Hz the
  coast rate is 1 to 2 chip/s off, limited by the wander of the code error.
- During a coast the symbol synchronizer's DTTL follows noise in DATA_VALID until the dropout
  is declared, so after 8,000 half-symbols the timing is 12.1 samples off against a limit of 6
  (`symsync_smoke.coast`, xfail). Freezing it at the first miss gave 3.5 samples but lost
  DATA_VALID in the 48.3 dB-Hz telemetry run, so it is not used.
- After a drop of the signal level of more than 4.2 dB in track the third-order carrier loop is
  unstable for a while (10.6 ms after 6 dB, 24 ms after 8.7 dB). The specification computes a
  gain recovery of 58 ms after 6 dB, and 87 ms was measured (`track.track_level_step_6db`,
  xfail). The antenna switch at 51.3 dB-Hz drops carrier lock and returns to DATA_VALID, and
  the loop gain is back within 10 % only after 13 to 14.5 ms against the 9.5 ms the test uses
  as its limit (`top_link.link_antenna_switch`, xfail).
- `top_link.link_antenna_switch_reset` (release, xfail) makes the same switch on the register
  reset values. At commit 1403017 the loop gain was back within 10 % only after 33.75 ms against
  9.5 ms, PN lock was lost 92.5 ms after the switch, and the chain was still in CODE_PULLIN
  600 ms after it, where the test stops waiting for DATA_VALID. The cause has not been traced.
- The Doppler bound of the Costas error clamp (9.40 kHz per update with the pull-in gains) is
  computed, and no test loses the signal in track to measure it.
- Telemetry at 48.3 dB-Hz reads C/N0 and Es/N0 0.92 dB low after the bias table, against the
  0.5 dB target (`top_link.link_telemetry_48dbhz`, xfail). The statistical model of the table
  explains about 0.5 dB of the bias. The mean of `TLM_DOPPLER`, now the averaged word, sits
  1.04 Hz off the stimulus at 60 dB-Hz, outside the bound of `top_link.link_telemetry_60dbhz`
  (xfail).
- At 48.7 dB-Hz the half-symbol timing loop wanders about 0.75 sample rms after it settles, so
  `symsync_smoke.chain_48dbhz_offset_375` (xfail) holds 1.3 to 1.8 samples off against 1.45.
  A loop that removes the 2.4 samples a settle block can pass within 46 ms needs at least
  19.5 Hz of bandwidth, which wanders at least 0.73 sample rms.
- After a half-symbol slip the symbol synchronizer delivers wrong symbols for up to 0.75
  ambiguity blocks when the half-block check decides (about 79 % of slips at 51.3 dB-Hz) and up
  to 1.25 blocks otherwise, before it leaves DATA_VALID.
- `track.track_sweep_full_48` (release) locked at -49.2 kHz and held at commit 97955d3, but
  failed its code-error check with 0.268 chip in one 10 ms block against 0.2.
- The 32-correlator acquisition engine misses hold at BC by 6.6 ps (TNS -22.4 ps) on paths
  from the segment-buffer index flops to the address pins of a `fakeram7_64x21` macro, whose
  clock pin sits 29 ps later than the launching flop and which asks for 50 ps of hold. Hold
  repair left them at its 10 ps margin on estimated parasitics, and the extracted parasitics
  moved them by about 17 ps (doc/layout.rst). This is the first layout of the engine on the
  final port budget, and no ECO or second run was made.
- The whole design with the units as hard macros was not attempted, because the acquisition
  engine has not closed. No KLayout DRC or LVS was run.
- The port budget assumes that the top-level clock tree delivers the edge to every unit's flops
  within the 50 ps clock uncertainty, as the whole design with the units as hard macros has
  not been built to show it.
- `.ci/run` was timed only on a machine shared with three layout runs (151 min 55 s). Its test
  processor time grew from 8,299 s to 13,185 s, partly from the shared machine and partly from
  the comparison copy of the supervisor and host interface that every top-level test now
  simulates, so it may exceed the 30 minutes on 8 free cores that the project aims at.
- `make netlist_test` now reads every macro of `syn/macros.txt` and runs to the Verilator
  tests, but they had not all finished when this release was cut. On the `make synth` netlist
  of commit 1403017, Yosys flattened the netlist and Verilator built the top and top_link
  netlist models (the top model's front end took 8.5 GB). `top.top_apb_basic` and
  `top_link.link_irq_races` passed on the netlist. The two reset tests and the 70 dB-Hz chain
  test simulate at about 2,000 cycles/s, so each needs one to several hours, and had not
  finished. The netlist of this release's final RTL was not synthesized.
- The platform's own simulation model of `fakeram7_64x21` ORs a write into the old word, reads
  in a write cycle and drives unknown data while not selected. The engine assumes the
  behaviour of the project's macro model (rtl/macro_models), which the netlist checks use.
- The reduced acquisition engine of the layout holds only the first 16 x `AcqCorrelators`
  hypotheses of a block and has no model-checked bench.
- The acquisition engine is more than twice its area estimate of 75,000 to 85,000 cells
  (180,370 cells, of which the correlators take 64,422 and the code line 51,025).
- The acquisition engine offers a segment with its load tag while a slew is still in flight,
  although no dwell can start then, so a segment that begins in the cycle after the code
  generator's busy falls could carry a load tag with no dwell started (found by reading the
  RTL, not probed). No test reaches that cycle.
- The 36-bit saturation of the bin offset is not tested, and the acquisition bench does not
  model it, so a case with a very large `bin_step` would stop in the bench.
- The carrier specification does not say whether a long dump whose last product meets a state
  change in the cycle after its last strobe (a PN dropout declared at that strobe) counts as
  completed, nor whether a monitor dump applies the false-lock check. The carrier bench does
  not cover either case, and its lock model does not cover the short dumps.
- In `apd_dll_filter` the hold count saturates at the hold end (2H) of the settings in force
  at each commit, while the code loop specification counts every update since the off mode.
  An apply of larger pull gains in track after the count has saturated therefore holds the
  pull gains longer than specified (found by reading the RTL, not run). The code-loop checker
  copies the saturation, so it cannot catch this.
- The supervisor proofs hold `eval_len` and `dropout_count` constant, so a dropout-field apply
  in mid-interval is checked in simulation only (`top_link.link_dropout_apply_*`).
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
- The tracking bench's BL, phase-step, pull-in, beat-note and symbol cases still use the
  band-limited baseband source, except the handover and jitter cases, which run from the
  bit-true front end. The double-precision receiver model has no acquisition, sweep or
  ambiguity resolver and starts from the true signal.
- The hold-in test of `acq_stats` uses a double-precision front end (exact mixer and gain, no
  AGC) in place of the bit-true one.
- At 60 dB-Hz and 216 ksym/s (Es/N0 6.66 dB) even an ideal receiver makes about one symbol error
  in 800, so `top.top_chain_60dbhz` allows the error count of ideal coherent BPSK less 0.3 dB at
  99.9 % confidence. The error-free check runs at 70 dB-Hz (`top.top_chain_70dbhz_no_errors`).
- The top-level bench turns assertions off for the first 4 cycles of the power-on reset, because
  flops start from random values until the first clock edge with `rst_n` low.
- The code line and segment buffer were rebuilt in this release, and that change of the
  architecture was reviewed by one reviewer only (doc/design_review.rst, C1 and C2).
