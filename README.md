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
  prompt and late at half-chip spacing, exact slews, and a band-limited prompt replica built
  from the NCO fraction.
- Acquisition: 4096 half-chip hypotheses per dwell from 256 correlators time-shared 16 ways by
  segment replay, noncoherent accumulators in sixteen 128x64 register-file macros, streaming
  maximum and threshold on the last segment, recursive noise floor with training dwells,
  search, A-of-B verify, slew to the peak, code-rate bins, long-code blocks and hold-in.
- Code loop: dedicated early and late correlators, normalized early-minus-late power
  discriminator with a shift-subtract divider, second-order loop, carrier aiding with a
  continuous code rate across engagement and loss.
- Carrier recovery: prompt despreader, half-symbol arms, Costas discriminator, second-order
  pull-in and third-order track, power normalization after preliminary lock, triangular sweep
  after PN lock, I²-Q² lock detector with preliminary lock, verification and a check against
  false lock one symbol rate off.
- Symbol synchronizer: timing NCO, noncoherent half-symbol timing loop, DTTL for Bi-phase-L,
  ambiguity resolver with margin, amplitude-scaled 6-bit soft symbols.
- Supervisor: receive-state sequence from IDLE to DATA_VALID, timeouts in waiting states and
  dropout detection.
- Host interface: APB4 registers with a shadow set and apply, refusal of structural changes
  outside IDLE, level interrupt, 16-entry soft-symbol FIFO and AXI4-Stream master, soft reset.
  The C register header is sw/include/apd_regs.h.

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
| `make test` | builds every testbench in `dv/tb/` and runs every test in parallel |
| `make elab` | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| `make run TB=<tb> TEST=<name>` | one test |
| `make formal` | SymbiYosys proof and cover of the supervisor properties |
| `make mutants` | applies each one-line fault of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make synth` | ASAP7 synthesis of the whole design and timing at the slow corner |

CI runs `.ci/run`, which calls the test command and then `make mutants` for the units whose own
tests pass. The mutation table lists deliberate test bugs, applied only to copies under the
build folder.

## Measured results

Every figure names the make target that measured it. Synthesis figures are before placement,
with ideal clocks and no wire delay.

| Figure | Value | Measured by |
|---|---|---|
| Tests | 117 in 11 testbenches pass, and 1 listed known issue runs | `make test` |
| Chain at 60 dB-Hz, 2.5 kHz Doppler, 216 ksym/s, 3.08 Mchip/s | DATA_VALID after 14.6 to 17.6 ms; 2,041 symbols with 2 errors, against 3.35 expected for ideal coherent BPSK at the same Es/N0 | `make test` (`top.top_chain_60dbhz`) |
| Chain at 70 dB-Hz | DATA_VALID after 15.2 ms; 2,042 symbols with no error | `make test` (`top.top_chain_70dbhz_no_errors`) |
| Carrier Doppler word at 60 dB-Hz | within 7 Hz of the stimulus, averaged over 64 snapshots | `make test` (`top.top_chain_60dbhz`) |
| Verilator speed of the full top | 115,000 to 147,000 cycles/s on one core | `make test` (every top-level test prints it) |
| NCO sine and cosine spurs | worst -68.1 dBc at the baseband output (limit -60 dBc) | `make test` (`frontend.nco_spurs_coarse`) |
| Band-limiting loss of the shaped prompt | 0.143 dB at 3.08 Mchip/s, 0.233 dB at 5 Mchip/s (plain ±1 replica 0.234 and 0.380 dB) | `python3 rtl/codegen/gen_shaped.py --loss` |
| Supervisor ordering and bounded dropout detection | proved (abc pdr, unbounded) | `make formal` |
| Cells, area, macros | 309,248 cells, 45,888 µm², sixteen `fakeregfile_128x64` | `make synth` |
| Worst setup slack at the slow corner, 3.0 ns clock | +1,061 ps (APB enable to `apb_pslverr`); +1,279 ps or more on every register-to-register path | `make synth` |

The acquisition engine takes 194,000 of the 309,000 cells (`make synth`), against an estimate of 75,000 to 85,000.

## Known issues

Each line gives the issue and its reason. Tests marked `xfail` in a `tests.txt` run in
`make test` and are reported there without failing it.

- `symsync_smoke.chain_48dbhz_offset_400` (xfail): at 48.7 dB-Hz the half-symbol timing loop can
  declare settled at a mean error of 3.3 samples, over the 2.9-sample limit, because its jitter
  is too large for the settle block at that C/N0.
- At 60 dB-Hz and 216 ksym/s (Es/N0 6.66 dB) even an ideal receiver makes about one symbol error
  in 800, so `top.top_chain_60dbhz` allows the error count of ideal coherent BPSK less 0.3 dB at
  99.9% confidence. The error-free check runs at 70 dB-Hz (`top.top_chain_70dbhz_no_errors`).
- Not measured yet: carrier jitter at 48.7 and 54.7 dB-Hz against a double-precision model and
  the closed-loop BL, the symbol error rate at 51.3 dB-Hz, false alarms per dwell, and detection
  probability at 48.3 dB-Hz. The double-precision receiver model is not written yet.
- Not built yet: fast reacquisition from the stored code phase and Doppler (`fast_reacq` is
  always 0), C/N0, Es/N0 and Doppler telemetry (the unit status is latched on `tick`, with no
  ratio formed), and tests of chip and symbol rate retuning in IDLE.
- Not run yet: the coverage target, the full-chain sweep across ±60 kHz, top-level fades,
  antenna-switch phase steps and the unmodulated-carrier case, and placement and routing
  (`make pnr` does not exist yet).
- The acquisition engine is more than twice its area estimate (see above). The code line
  (about 62,000 cells) and the flop-built segment buffer are the next candidates.
- The register reset values are the 60 dB-Hz settings, so the block acquires with only
  `CTRL.ENABLE` set when the signal is strong and within about ±4 kHz. Weak signals and the full
  Doppler range need the other settings of the unit documents programmed first.
- Timing settles slowly at low C/N0 (40 to 60 ms at 51.3 dB-Hz), so `timeout_pullin` must be
  raised from its reset value there.
- For codes longer than 2048 chips the acquisition verify window is cut at the edges of the
  hypothesis range, so a peak that drifts across an edge fails verify.
- The code loop discriminator is normalized, so the loop bandwidth falls with C/N0 (about half
  at 48.3 dB-Hz).
- After a half-symbol slip the symbol synchronizer can deliver wrong symbols for up to 1.25
  ambiguity blocks before it leaves DATA_VALID.
- A shaped prompt value can be wrong for a sample that arrives within 10 cycles of a reset that
  follows an advance slew.
- The front end does not support `agc_ref` above about 1000, where the output clips noise.
- Mutation run (`make mutants`): of the 30 rows, 24 are killed, m03 is waived as equivalent,
  and five survive because no test reaches them yet: m08 (acquisition bin reset on a search
  restart, whose testbench model still keeps the old bin), m11 (verify window crossing the high
  edge), m19 (lock-metric saturation values, seen only in a status field), m21 (sign of the DTTL
  lock metric, never tested after lock is first reached) and m26 (re-entry of a state after its
  own timeout). CI therefore runs the mutants of the front end, code generator, code loop and
  host interface only.
- The top-level bench turns assertions off for the first 4 cycles of the power-on reset, because
  flops start from random values until the first clock edge with `rst_n` low.
