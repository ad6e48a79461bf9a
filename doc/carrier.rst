Carrier recovery
================

``apd_carrier`` despreads the prompt, integrates it over each Manchester
half-symbol and closes a Costas loop on the carrier NCO of the front end. The
loop output is the Doppler word ``carrier_chain_doppler``, which the front end
adds to the IF increment. A triangular sweep moves the same word until a lock
detector on the half-symbol arms stops it. The unit runs once per baseband
sample for the despreader and arms, and once per half-symbol (at least 770
cycles apart) for everything else, so the half-symbol work shares one 18 x 18
multiplier.

The design follows the Costas loop, sweep and lock detection sections of
"Hardware Simulation of Ku-Band Spacecraft Receiver and Bit Synchronizer,
Volume I" (sections 4.1 to 4.5), with the changes below:

- the arms are digital integrate-and-dump filters matched to the half-symbol,
- the loop gain is normalized by the coherent arm power in track,
- a split-arm frequency check rejects false locks one symbol rate off.

The unit is split into five modules.

==========================  ==================================================
Module                      Contents
==========================  ==================================================
``apd_carrier``             mode decode, configuration latch, status
``apd_carrier_despread``    prompt despreader and the four half-symbol arms
``apd_carrier_loop``        update sequencer, arm AGC, Costas discriminator,
                            loop filter, sweep and Doppler word
``apd_carrier_lockdet``     lock detector dumps, false-lock check, lock flags
``apd_carrier_average``     mean of the Doppler word while every lock holds
==========================  ==================================================

Ports
-----

==============================  ===  ====================  =================================
Port                            Dir  Type                  Meaning
==============================  ===  ====================  =================================
``clk``                         in   logic                 333.33 MHz clock
``rst_n``                       in   logic                 asynchronous reset, active low
``codegen_carrier_replica``     in   ``replica_t``         baseband sample and shaped prompt
``symsync_carrier_hsym``        in   ``hsym_t``            half-symbol strobe
``hostif_carrier_cfg``          in   ``carrier_cfg_t``     run-time configuration
``supervisor_carrier_ctrl``     in   ``sup_ctrl_t``        receive state, entry, ``fast_reacq``,
                                                           ``locks_held``
``supervisor_carrier_reacq``    in   ``reacq_t``           stored Doppler word of a fast pass
``carrier_chain_doppler``       out  signed [31:0]         Doppler word, NCO units
``carrier_chain_prompt``        out  ``prompt_t``          despread prompt, one per sample
``carrier_supervisor_prelock``  out  logic                 preliminary lock
``carrier_supervisor_lock``     out  logic                 verified lock
``carrier_supervisor_settled``  out  logic                 tracking settled
``carrier_hostif_status``       out  ``carrier_status_t``  telemetry
==============================  ===  ====================  =================================

Every output is a flop. After reset all outputs are zero.

Modes
-----

The unit decodes its mode from ``supervisor_carrier_ctrl.state`` and
``entry`` into a register, so every column of the table below changes one
cycle after the state. A replica sample in the first cycle of CODE_PULLIN is
therefore not despread, and the first update that sees CARRIER_SWEEP (and its
entry) is the first to start after that cycle. The lock flags are the
exception. They restart from the state itself, because the supervisor acts on
them in the cycle after it changes state.

==================  =========  =========  ==============  ========  ===============  ======================
State               Prompt     Arms, AGC  Loop filter     Sweep     Lock detector    Doppler word
==================  =========  =========  ==============  ========  ===============  ======================
IDLE to PN_VERIFY   off        off        cleared         cleared   cleared          zero or stored word
CODE_PULLIN         on         on         cleared         cleared   cleared          zero or stored word
CARRIER_SWEEP       on         on         second order    runs      short dumps      sweep plus loop
CARRIER_VERIFY      on         on         second order    stopped   long dump        sweep plus loop
CARRIER_TRACK on    on         on         third order     stopped   long dumps       sweep plus loop
==================  =========  =========  ==============  ========  ===============  ======================

Note that the loop is open below CARRIER_SWEEP. The Doppler word is then held
at zero, or at the stored word in a fast pass (see Fast reacquisition). The
loop is also open while a false-lock skip runs (see below), and the Doppler
word then moves with the sweep alone.

The AGC gain is held, not cleared, below CODE_PULLIN, so a reacquisition starts
from the last arm level.

Prompt despreader
-----------------

For every replica sample with ``valid`` set and ``slewing`` clear, and with the
mode at CODE_PULLIN or later, the despreader forms

.. code-block:: text

   prompt.re = sat16((sample.re * shaped + 4) >>> 3)
   prompt.im = sat16((sample.im * shaped + 4) >>> 3)

The product of the 12-bit sample and the 8-bit shaped chip is 20 bits. The
shift by 3 keeps every product except (-2048)(-128) inside 16 bits, and that one
saturates to 32767. ``carrier_chain_prompt.valid`` is asserted exactly 2 cycles
after the replica ``valid``.

A sample with ``slewing`` set is discarded. It produces no prompt strobe and
does not enter the arms or the sample count. Below CODE_PULLIN no prompt strobe
is produced and the value holds.

Half-symbol arms
----------------

Each prompt is added into one of four 32-bit saturating accumulators, the I and
Q arms of the first part and of the second part of the half-symbol. Sample k of
the half-symbol (counting accumulated samples from 0) goes to the first part
when k < L >> 1, where L is the sample count of the previous half-symbol, and to
the second part otherwise. The count saturates at 65535. After reset L is zero
and every sample goes to the second part until the first strobe.

A prompt is in the accumulators by the cycle in which its strobe is visible, so
an hsym strobe up to 3 cycles after the prompt applies to the right sample. On
the strobe the four sums and L are copied for the update and the accumulators
restart from the next sample.

The full half-symbol arms are the sums of the two parts after normalization.
The split costs nothing in the Costas path and feeds the false-lock check.

Arm normalization and AGC
-------------------------

Each part sum A is first brought to 16 bits by a programmed shift and then
multiplied by the AGC gain G.

.. code-block:: text

   x   = sat16((A + r) >>> arm_shift)          r = 2^(arm_shift-1), or 0 if arm_shift = 0
   n   = sat16((x * Gh + 2^11) >>> 12)         Gh = G[23:8], unsigned Q4.12
   I   = sat16(nI1 + nI2)
   Q   = sat16(nQ1 + nQ2)

G is a 24-bit unsigned gain in Q4.20, reset to 1.0 and held between 2^-8 and
16 - 2^-20. Once per half-symbol it is updated from the arm power.

.. code-block:: text

   p    = I*I + Q*Q     (noncoherent)   or   I*I - Q*Q     (coherent)
   ref  = arm_ref                       or   coh_ref
   err  = sat17(ref - (p >>> 10))
   G    = clamp(G + ((Gh * err) >>> (s + 5)), 2^12, 2^24 - 1)

The noncoherent detector is used below CARRIER_TRACK and the coherent
detector from CARRIER_TRACK on. The shift s is ``agc_slow_shift`` while
``carrier_supervisor_settled`` is asserted and ``agc_fast_shift`` otherwise,
so the coherent gain settles with the fast time constant before the slow one
takes over.

In steady state the noncoherent AGC holds the mean of I² + Q² at
``arm_ref`` x 2^10, and the coherent AGC holds the mean of I² - Q² (the signal
power A²) at ``coh_ref`` x 2^10. The time constant of either is
2^(s-1) x 8192 / ``ref`` updates.

We use the coherent detector in track because the noncoherent level is mostly
noise at low C/N0. With a fixed I² + Q² the Costas slope would vary by a
factor of 2.8 between 48.7 and 54.7 dB-Hz, while a fixed I² - Q² gives the
same slope, and so the same BL, at every C/N0.

The pull-in loop keeps the noncoherent detector through CARRIER_VERIFY on
purpose. The coherent AGC raises the gain whenever the loop slips, which
widens the loop and makes the next slip more likely. In the wide pull-in loop
at 48.3 dB-Hz this runs away. In traced ``carrier_smoke`` runs with the
coherent AGC in CARRIER_VERIFY, one slip took the gain from 1.2 to 14 within
11 ms, the Doppler word wandered up to 5.6 kHz from a signal the loop had held,
and the verify dump failed. The noncoherent gain does not depend on the loop
phase, so a slip costs the dump only the few milliseconds the loop needs to
pull in again. The track loop is three times narrower and slips far less often.

Note that ``err`` is only saturated to its 17-bit operand. A clamp at
±``ref`` would make the AGC hold the median of p instead of its mean, and at
48.3 dB-Hz the median of I² - Q² is well below the mean.

The coherent AGC follows a signal that has faded towards its upper gain limit.
A fade that clears lock also clears settled, so the gain climbs and later
recovers with the fast time constant.

Level steps in track
~~~~~~~~~~~~~~~~~~~~

A fade or an antenna switch can drop the signal by several dB while the noise
stays. In CARRIER_TRACK with settled asserted the coherent AGC then runs with
the slow shift, and the loop gain K, the square of the arm gain against its
final value x, starts at the power ratio of the step. Near its reference the
AGC error is ``coh_ref (1 - x²)``, so x follows

.. code-block:: text

   ln(x / sqrt(1 - x²)) = ln(x0 / sqrt(1 - x0²)) + c k,   c = coh_ref / 2^(agc_slow_shift + 13)

over k updates, with c = 6.61e-5 at the reset values. The loop gain is back
within 10 % of its final value (x = 0.949) after these times at 216 ksym/s:

==========  =====  ==========================  ==========================
Level step  K0     K within 10 % of final      K below 0.38 (unstable)
==========  =====  ==========================  ==========================
-4 dB       0.40   19,750 updates, 46 ms       never
-6 dB       0.25   24,880 updates, 58 ms       4,560 updates, 10.6 ms
-8.7 dB     0.135  30,680 updates, 71 ms       10,350 updates, 24 ms
==========  =====  ==========================  ==========================

BL falls with K, and the third-order loop with a = 1.1 and b = 2.4 needs
a b K > 1, so after a drop of more than 4.2 dB it is unstable until the AGC has
brought K above 0.38. Nothing else changes in the unit. The lock detector does
not act on the level, V1, V2 and the settled flag keep their values, and once
the gain has recovered the loop is the loop of the new C/N0.

We measured a 6 dB drop on the tracking-subsystem bench with the baseband
source, from 54.7 to 48.7 dB-Hz, on seed 1. Lock held in every run.

- With the step 20 ms after the carrier settled, the loop gain read once per
  millisecond was 0.24, 0.37, 0.54 and 0.76 of its final value 0, 10, 20 and
  40 ms after the step, as the equation gives (0.25, 0.37, 0.51 and 0.77). The
  arm gain ended at 2.03 times its value before the step, and the 2φ jitter
  from 60 to 160 ms after the step was 20.41° against 19.00° for the
  double-precision model (ratio 1.074).
- With the step 150 ms after the carrier settled, past the wide start of the
  code loop (``track_level_step_6db``), the arm gain ended at 2.18 times its
  value before the step against 2.09 for the model's AGC on the same samples,
  and the loop gain, averaged over 5 ms, came within 10 % of that final value
  87 ms after the step, against the 70 ms that the test allows. The higher
  final gain stretches the last part of the approach. The jitter from 100 to
  200 ms after the step was 21.21° against 18.44° (ratio 1.150). A run at
  48.7 dB-Hz from the start with no step, judged over the same window, gave
  21.01° against 18.37° (ratio 1.144) and an arm gain 5.7 % above the model's,
  so that excess does not come from the step. The design before the error
  bound gave 21.54° against 18.37° (ratio 1.173) in that run. The test is a known issue.

Costas discriminator
--------------------

.. code-block:: text

   e = sat16((I * Q + 2^13) >>> 14)

With a residual carrier phase φ and arm amplitude A, I·Q = (A²/2) sin 2φ plus
noise, whatever the data sign. The slope at φ = 0 is

.. code-block:: text

   Kd = A² / 2^14   LSB of e per radian of φ

which is ``coh_ref``/16 in coherent mode and η x ``arm_ref``/16 in
noncoherent mode, with η = SNRh / (SNRh + 2) and SNRh = 2 (C/N0) Th for a
half-symbol of length Th. A positive error raises the Doppler word.

Loop filter
-----------

Each gain is a 16-bit unsigned mantissa k and a 6-bit shift s, g = k x 2^-s in
units of Doppler LSB per LSB of e. The products t = k·e are 33-bit signed and
are aligned into the integrator format Q32.32 (64-bit signed) as

.. code-block:: text

   T = sat64((t << 32) >>> s)          floor

At every loop update, with T1, T2, T3 from the active gain set:

.. code-block:: text

   second order (CARRIER_SWEEP, CARRIER_VERIFY)
     V1 = bound(sat64(V1 + T2))
     V2 = 0

   third order (CARRIER_TRACK on)
     V2 = sat64(V2 + T3)
     V1 = sat64(V1 + sat64(T2 + V2))

   Y  = sat64(V1 + T1)
   D  = sat32(((S << 24) + Y) >>> 32)   floor

S is the sweep register (below). V1 holds the loop frequency in Doppler LSB,
V2 the frequency change per update. Both saturate. V2 starts at zero on entry
to CARRIER_TRACK.

In the second-order states V1 is also held to ±2^17 Doppler LSB (±10.17 kHz),
so ``bound`` saturates it to the range -2^49 to 2^49 - 1 of Q32.32. This keeps
the pull-in loop near the sweep whatever it meets on noise after a false
preliminary lock. The bound is relative to the sweep register, which stays
inside the sweep limits, so the Doppler word stays within the sweep range plus
10.17 kHz and the proportional term. A true pull-in needs far less. The loop follows the sweep
with a lag of a few hundred Hz before the short dump stops it, and a fast pass
starts within the frequency change of a short dropout. CARRIER_TRACK has no
bound, because the Doppler of a pass can drift across the whole range while it
is tracked.

The Costas error that enters the loop filter is clamped to ±1024
(``ErrorBound``), four times its rms at the AGC levels. A locked signal gives
at most A²/2^15, that is 256 at ``arm_ref`` and 35 at ``coh_ref``, so the clamp
cuts only noise tails. On noise alone it clips 0.65 % of the updates, and
because the product I·Q has long tails that removes 6 % of the error variance
(a Monte Carlo of the product of two Gaussians, not part of the testbench).
It exists for the arm gain. After the signal is lost in CARRIER_TRACK the coherent AGC climbs
to its upper limit within about 0.4 ms, and that gain stays in force into the
first updates of a following CARRIER_SWEEP. Without the clamp the error then
saturates at ±32767, and single updates moved the Doppler word by up to
115 kHz (computed) in track and up to 145 kHz in the fast sweep (measured at
the top level). With the clamp the proportional term moves the Doppler word by
at most g1 x 1024 LSB in one update:

================  ========  ==============================
Loop              g1        Largest proportional step
================  ========  ==============================
pull-in           118.3     121,139 LSB (9.40 kHz)
track             45.26     46,346 LSB (3.60 kHz)
================  ========  ==============================

In the pull-in states the Doppler word then stays within 9.40 kHz plus the V1
bound of 10.17 kHz of the sweep register (or the stored word), whatever the
arm gain. In track V1 moves by at most g2 x 1024 LSB (2.4 Hz) per update.

V1 enters CARRIER_TRACK as its average over CARRIER_VERIFY instead of its last
value. The wide pull-in loop leaves about 100 Hz rms of noise on V1 at
48.3 dB-Hz, and a frequency error above about 250 Hz at the change of order
makes the narrow loop slip. A simulation of the loop equations alone (double
precision, no AGC, 1,000 entries at 48.3 dB-Hz, not part of the testbench)
gave a slip after 11 % of the entries with the last value and after 3 % with
the average. The average is a running mean in Q18.16 whose weight is
2^-k after 2^k updates, held at 2^-10 from 1024 updates on. It then behaves as
an exponential average of 2.4 ms, which lags a 500 Hz/s ramp by 1.2 Hz. The
time constant is kept short on purpose. A verify dump that starts while the
loop still pulls in from a few kHz away must not carry that transient into
CARRIER_TRACK. With a time constant of 9.5 ms ``track.track_sweep_reversal_48``
entered track from such a dump and lost the signal (2φ 79° rms), and with
2.4 ms it holds (23.6° rms). The count restarts at every update
outside CARRIER_VERIFY.

Define the loop constant

.. code-block:: text

   G0 = Kd x 2π x Th x Fclk / 2^32

with Fclk = 333.33 MHz (one Doppler LSB is 0.0776 Hz). The per-update gains are
Kp = G0 g1, Ki = G0 g2, Kii = G0 g3, and for Kp well below 1 the loop
bandwidth is

.. code-block:: text

   second order   BL = (Kp + Ki/Kp) / (4 Th)
                  ζ  = Kp / (2 sqrt(Ki))

   third order    w  = Kii^(1/3),  a = Ki / w²,  b = Kp / w
                  BL = (w / Th) (a b² + a² - b) / (4 (a b - 1))

The third-order loop is stable for a b > 1. We design it with a = 1.1 and
b = 2.4 (BL = 0.7845 w / Th), which leaves margin for the gain error of the
coherent AGC. It has no steady-state error for a constant Doppler rate, so the
500 Hz/s of the specification costs no phase. The second-order pull-in loop is
designed with ζ = 0.707 at 48.3 dB-Hz.

Note that Kd in CARRIER_SWEEP and CARRIER_VERIFY depends on η. We set
``coh_ref`` to η(48.3 dB-Hz) x ``arm_ref``, so the pull-in loop at
48.3 dB-Hz has the detector slope that CARRIER_TRACK has at any C/N0. At
higher C/N0 the pull-in loop is wider (5700 Hz at 60 dB-Hz with the
design-point gains). On the entry into CARRIER_TRACK the coherent AGC then
lowers the gain by η/η(48.3 dB-Hz) in power, a factor of 3 at 54.7 dB-Hz, with
the fast time constant of 946 updates (2.2 ms), so the step has decayed
within the 9.5 ms of ``settle_len`` at the design point.

Sweep
-----

S is a 40-bit signed register in Q32.8 Doppler LSB with a direction bit. It
steps once per loop update, and only in CARRIER_SWEEP with preliminary lock and
lock both clear. With u = ``sweep_step`` (unsigned Q16.8), H = ``sweep_high``
x 2^8 and L = ``sweep_low`` x 2^8:

- going up, S + u > H reverses the direction and S becomes S - u, else S
  becomes S + u,
- going down, S - u < L reverses the direction and S becomes S + u, else S
  becomes S - u.

S never jumps, so a start outside the limits walks towards them. The sweep
stops where it is when preliminary lock is asserted and resumes from that value
in the same direction if verification fails. After reset and below
CARRIER_SWEEP, S is zero and the direction is up.

On every entry into CARRIER_SWEEP the next update folds the loop into the
sweep (S becomes S + (V1 >>> 24)), clears V1 and V2, and takes no sweep step.
Steps resume at the next update. After a carrier loss
the sweep therefore restarts from the last tracked frequency. A failed
verification clears V1 and V2 without the fold, so the sweep resumes where it
stopped and not where the pull-in loop wandered during the verify dump.

The Doppler word changes only at a loop update, and is cleared on the second
clock edge in any state below CARRIER_SWEEP. The front end changes only its
increment, so the NCO phase stays continuous across sweep steps, reversals and
every update.

The default span is 240 kHz at the 2φ detector, that is ±60 kHz at the NCO
(``sweep_low`` = -773094, ``sweep_high`` = 773094). One pass then takes 1.0 s
at the design-point rate.

Sweep rate
~~~~~~~~~~

The loop holds a frequency ramp of R Hz/s at the NCO with a static 2φ error of
k = 2R / (ωn² / 2π) radians. The 90 % sweep rates of 15 to 28 kHz/s that the
reference gives at BL = 500 Hz correspond to k between 0.1 and 0.4, depending on
whether they are read at the detector or at the NCO, and we keep k at 0.19 at
48.3 dB-Hz. At BL = 500 Hz a pass would take 4 to 8 s. A pull-in BL of
1500 Hz allows 120 kHz/s and a pass of 1.0 s, at a 2φ jitter of about 35° rms
at 48.3 dB-Hz in the pull-in loop.

Fast reacquisition
------------------

A fast pass follows a dropout out of tracking, when the supervisor holds a
stored Doppler word and sets ``fast_reacq`` (doc/supervisor.rst). The unit
reads the word from ``supervisor_carrier_reacq.doppler`` and ignores the other
fields.

- In PN_VERIFY and CODE_PULLIN of a fast pass the Doppler word is held at the
  stored word instead of zero, from the second clock edge in the state, so the
  front-end NCO stays on the carrier while the code is verified and pulled in.
- On entry into CARRIER_SWEEP of a fast pass the next update loads S with the
  stored word (S = word x 2^8), clears V1 and V2, and skips the fold. The
  sweep does not step while ``fast_reacq`` is set. The pull-in loop, the V1
  bound and the short dumps run as usual, so the loop pulls in from the stored
  word.
- CARRIER_VERIFY and CARRIER_TRACK of a fast pass behave as in a full pass.
- An entry into CARRIER_SWEEP with ``fast_reacq`` clear (a fast timeout, a
  failed verification or a carrier loss) starts the normal sweep. After a fast
  timeout the fold starts it from S + V1, which is the stored word plus what the
  pull-in loop found.

The stored word sits in S rather than in V1 so that the V1 bound keeps its
meaning, and so that a sweep after a failed fast verification starts from the
stored word. The Doppler word is the same either way.

Averaged Doppler word
---------------------

The supervisor stores the Doppler of a fast pass, and telemetry reports the
Doppler. A single word carries the proportional term of the loop, so the unit
keeps a mean of the word, ``doppler_avg`` in the status. It is updated only
while the supervisor reports that every lock held at its last evaluation
(``supervisor_carrier_ctrl.locks_held``), so it freezes at the first missed
hold-in dwell or lock evaluation and the wander after the signal is lost never
enters it.

* A Doppler load (one per loop update) enters the mean when ``locks_held`` is
  high in the cycle after the load.
* With k the number of loads that have entered since the last clear, including
  this one, and ``s = min(floor(log2 k), 12)``,
  ``M = M + floor((D * 2^12 - M) / 2^s)``. M is 45 bits signed in 2^-12
  Doppler LSB, so the first load sets M and the weight halves at each power of
  two of k down to 2^-12, an exponential mean over 4096 updates (9.5 ms at
  216 ksym/s).
* ``doppler_avg = floor(M / 2^12)`` takes the load at the end of the second
  cycle after it.
* M and k are cleared in every state below PN_VERIFY.

At 500 Hz/s the mean lags the word by 4.7 Hz. At the end of the tracking-subsystem
runs ``track_pullin_handover_late`` and ``_early`` (48.3 dB-Hz) and
``track_level_step_6db`` (48.7 dB-Hz) it read 0.4, 5.3 and 8.0 Hz below the
signal, with the locks counted as held in CARRIER_TRACK while lock is
asserted.

Lock detector
-------------

The lock detector sums, over a dump of N half-symbols,

.. code-block:: text

   C = Σ (I² - Q²)        48-bit signed, saturating
   P = Σ (I² + Q²)        48-bit unsigned, saturating

and the dump passes when 256 C > f P, with f the programmed fraction (unsigned,
2^-8 units). The product f P is formed by eight shift-and-add steps and is
exact. In lock, C/P tends to η E[cos 2φ]. With noise only it has zero mean and
a standard deviation of 1/sqrt(N).

The detector runs in three phases.

- Search. In CARRIER_SWEEP, dumps of ``prelock_len`` half-symbols with
  ``prelock_frac``. A pass asserts ``carrier_supervisor_prelock``, which stops
  the sweep.
- Verify. A dump of ``verify_len`` half-symbols starts with the next update.
  It passes when the ratio test with ``lock_frac`` passes and the false-lock
  check passes. A pass asserts ``carrier_supervisor_lock``. A dump that fails
  the ratio test but passes half of it (512 C > f P) is verified once more.
  The next dump starts at once, with preliminary lock still asserted and the
  loop running on, so the frequency that the loop holds is verified again
  before the sweep can resume. Any other failure, and a failure of that second
  dump, clears preliminary lock, clears both loop integrators at the next
  update, and sends the detector back to search.
- Monitor. Dumps of ``verify_len`` with ``lock_frac`` continue while locked. A
  failed dump clears lock, preliminary lock and settled, and a passing dump sets
  lock and preliminary lock again. In CARRIER_VERIFY a failed monitor dump is a
  failed verification.

``carrier_supervisor_settled`` is asserted after ``settle_len`` consecutive
updates with lock asserted in CARRIER_TRACK or later, and falls in the same
cycle as lock. Lock implies preliminary lock, and settled implies lock. On
entry into CARRIER_SWEEP and below it the detector restarts in search with
every flag clear. The flags clear on the first clock edge after the state
changes, and the dumps restart one edge later. A running false-lock skip
survives the entry and is cleared only below CARRIER_SWEEP.

The second verify dump is for a true lock that slips during one dump, which at
48.3 dB-Hz and 1 dB of prompt loss failed 3 of 15 verifications with the loop
on the signal, after which the sweep resumed a few kHz past it. Noise alone
reaches half the threshold in about one long dump in a hundred (C/P has a
standard deviation of 1/sqrt(8192) = 0.011 against a half threshold of 0.025),
so the retry costs the sweep little on false preliminary locks. A verification
takes at most two long dumps (38 ms at the design point), inside the 50 ms of
``timeout_cverify``. A ratio pass that fails the false-lock check is never
retried, so the protection below is unchanged.

A beat note that crosses the short threshold while the sweep passes the signal
stops the sweep with a residual frequency. If the pull-in loop does not lock in
the verify dump, the residual averages C towards zero and the ratio test fails.
If it does lock, the lock is real.

After each long dump, C/P is formed by a 16-step shift-subtract unit and
reported as ``lock_metric`` (signed Q1.15). A ratio of magnitude 1 is out of
that range and reads as +32767 (C = P, every Q zero) or -32767 (C = -P, every I
zero). The value -32768 never occurs. A dump with P = 0 reads as 0.

False-lock check
----------------

At 50 ksym/s (Th = 10 µs) a carrier error of 50 kHz turns the carrier by 180°
per half-symbol. The Costas error sees 2φ, which then turns by 360°, so I·Q is
the same as at zero error. The loop can lock there with 0.405 of the arm power,
and C/P is then 0.54 at 54.7 dB-Hz, against 0.40 for a true lock at
48.3 dB-Hz. No ratio threshold separates the two.

We test for the frequency offset directly. Over the verify dump we sum

.. code-block:: text

   X = Σ (nI1 nQ2 - nQ1 nI2)      50-bit signed, saturating
   Y = Σ (nI1 nI2 + nQ1 nQ2)      50-bit signed, saturating

which are the imaginary and real parts of Σ P2 conj(P1), with P1 and P2 the
normalized first- and second-part arms. The data sign is the same in both
parts, so it cancels. A residual frequency Δf turns P2 against P1 by
π Δf Th. The check passes when

.. code-block:: text

   Y > 0   and   64 |X| <= h Y

with h = ``falselock_frac`` (unsigned Q2.6). The default h = 64 accepts a
turn of at most 45°, that is a residual frequency below 1/(4 Th) in magnitude.
The false lock above turns by 90° and fails with Y near zero. At 216 ksym/s and 48.3 dB-Hz a true lock gives
E[Y] = 0.156 σ² per half-symbol against a standard deviation of 1.52 σ² for X
and Y (σ² the noise variance of one part). Over 8192 half-symbols the margin
is 5.4 standard deviations. The turn between parts does not depend on the
loop phase, so loop jitter does not reduce Y.

The check relies on the half-symbol windows of symbol synchronization lining up
with the Manchester halves. A window that is off by *t* samples of a
half-symbol of *N* samples scales the part with the transition by about
``1 - 4t/N``, so Y falls to zero at a quarter of a half-symbol (12 samples at
216 ksym/s) and a true lock is then rejected. CARRIER_SWEEP is entered only
after the timing has settled, or with the windows free-running on a carrier
without data, where no sign changes.

When the ratio test passes and this check fails, the loop integrators are
cleared and the loop is held open for ``skip_len`` updates while the sweep runs.
The lock detector does not integrate during the skip. This carries the sweep
past the false point, which would otherwise capture the loop again. A failure
of the ratio test alone starts no skip. ``falselock_count`` in the status
counts these rejections and saturates at 255.

Update sequence and latency
---------------------------

On the hsym strobe the unit copies the part sums, the mode and the
configuration, and a sequencer runs the half-symbol arithmetic above through the
shared multiplier, one product per cycle with two cycles of latency.

==========================================  ==============================
Event                                       Cycles after the hsym strobe
==========================================  ==============================
new Doppler word at the output              28
lock flags after the last update of a dump  30
``lock_metric`` after a long dump           38
==========================================  ==============================

Flags that change after an update take effect at the next one. The sequencer
is busy for 26 cycles, and an hsym strobe must not arrive while it runs, which
the checker asserts.

Configuration fields are copied at the strobe, so an apply takes effect at the
next update as a whole.

The sweep covers its range only with ``sweep_low`` below ``sweep_high`` and a
``sweep_step`` of at least 1. Other values are accepted, but the sweep then
stays near its start.

Fixed-point formats and quantization
------------------------------------

==================  ==========================  ===========  ======================================
Quantity            Format                      Overflow     Quantization against the noise
==================  ==========================  ===========  ======================================
prompt              signed 16, integer          saturates    1/12 LSB² against about 2^22, below
                                                             -70 dB
part sums           signed 32, integer          saturates    exact
shifted part x      signed 16                   saturates    rounding, below -60 dB at part rms 2^10
AGC gain G          unsigned Q4.20, 2^-8 to 16  clamps       16-bit Gh used, 2^-12 relative step
normalized n, I, Q  signed 16                   saturates    rounding, below -70 dB at rms 2^11
error e             signed 16                   saturates    rounding, 1 LSB against a noise rms
                                                             of 35 (60 dB-Hz) to 250 (48.3 dB-Hz)
V1, V2, Y           signed Q32.32               saturates    2^-32 LSB, none in practice
V1 average          signed Q18.16               within V1    floor of each step, bias below 2^-4 LSB
sweep S             signed Q32.8                saturates    2^-8 LSB per update
Doppler D           signed 32, NCO units        saturates    floor, 0.0776 Hz, absorbed by V1
C, P                signed/unsigned 48          saturates    exact
X, Y                signed 50                   saturates    exact
==================  ==========================  ===========  ======================================

The error e carries at least 35 LSB of noise at every C/N0 of interest, so
its rounding adds below 0.01 % to the phase-noise variance. The floor of the
Doppler word is a frequency error below 0.08 Hz, which V1 removes. The total
quantization noise of the unit is therefore negligible against the 10 %
jitter budget. The largest fixed-point effect is the coherent AGC gain error
(17 % rms for a time constant of 946 updates at 48.3 dB-Hz), which moves BL by
the same fraction. Once tracking has settled the slow AGC reduces it to 6 %.

Configuration
-------------

===================  ======  ==============================================
Field                Bits    Meaning
===================  ======  ==============================================
``sweep_low``        32      lower sweep limit, signed Doppler LSB
``sweep_high``       32      upper sweep limit, signed Doppler LSB
``sweep_step``       24      sweep step per update, unsigned Q16.8
``pull_k1``          16      pull-in proportional mantissa
``pull_k1_shift``    6       its shift
``pull_k2``          16      pull-in integral mantissa
``pull_k2_shift``    6       its shift
``track_k1``         16      track proportional mantissa
``track_k1_shift``   6       its shift
``track_k2``         16      track first integral mantissa
``track_k2_shift``   6       its shift
``track_k3``         16      track second integral mantissa
``track_k3_shift``   6       its shift
``arm_shift``        5       part sum shift to 16 bits
``arm_ref``          16      noncoherent AGC level, 2^10 LSB² units
``coh_ref``          16      coherent AGC level, 2^10 LSB² units
``agc_fast_shift``   5       AGC shift while tracking has not settled
``agc_slow_shift``   5       AGC shift while tracking has settled
``prelock_len``      12      half-symbols per short dump, 0 acts as 1
``verify_len``       16      half-symbols per long dump, 0 acts as 1
``prelock_frac``     8       short threshold, 2^-8 units
``lock_frac``        8       long threshold, 2^-8 units
``falselock_frac``   8       false-lock tangent, Q2.6
``skip_len``         16      updates with the loop open after a false lock
``settle_len``       16      locked updates in track before settled
===================  ======  ==============================================

Status
------

===================  ======  ==============================================
Field                Bits    Meaning
===================  ======  ==============================================
``doppler``          32      current Doppler word
``lock_metric``      16      C/P of the last long dump, signed Q1.15
``arm_gain``         16      AGC gain Gh, unsigned Q4.12
``falselock_count``  8       false locks rejected, saturating
``doppler_avg``      32      averaged Doppler word, signed Doppler LSB
===================  ======  ==============================================

Settings at the design point
----------------------------

The design point is 216 ksym/s (Th = 2.3148 µs), 3.08 Mchip/s and BL = 500 Hz
in track, with acquisition at 48.3 dB-Hz across ±60 kHz. The design-point
column is the register reset state. The gains give a pull-in BL of 1500 Hz
(ζ = 0.707) at 48.3 dB-Hz and a track BL of 500 Hz. They assume a baseband
noise of about 256 LSB rms per component and a shaped chip of about 64 rms, for
which ``arm_shift`` = 3 puts the part sums near 2^10 rms. Another level changes
only ``arm_shift`` (one step per 6 dB), and the AGC covers the rest.

The strong-signal column is a programmed option for signals near 60 dB-Hz with
a few kHz of Doppler. It keeps the loop gains and uses a narrow sweep, shorter
dumps and higher thresholds, since the lock ratio in track is 0.70 there.

===================  ==============  ===============  ============================
Field                Design point    Strong signal    Meaning of the value
===================  ==============  ===============  ============================
``sweep_low``        -773094         -51540           -60 kHz and -4 kHz
``sweep_high``       773094          51540            +60 kHz and +4 kHz
``sweep_step``       916             916              120 kHz/s
``pull_k1``          60592           60592            g1 = 118.3
``pull_k1_shift``    9               9
``pull_k2``          35907           35907            g2 = 0.548
``pull_k2_shift``    16              16
``track_k1``         46342           46342            g1 = 45.26
``track_k1_shift``   10              10
``track_k2``         32089           32089            g2 = 0.0306
``track_k2_shift``   20              20
``track_k3``         44071           44071            g3 = 4.10e-5
``track_k3_shift``   30              30
``arm_shift``        3               3
``arm_ref``          8192            8192             arm rms 2048
``coh_ref``          1109            1109             η(48.3) x 8192
``agc_fast_shift``   8               8                τ = 128 and 946 updates
``agc_slow_shift``   11              11               τ = 7566 updates
``prelock_len``      1024            256              2.4 ms and 0.59 ms
``verify_len``       8192            1024             19 ms and 2.4 ms
``prelock_frac``     18              77               0.070 and 0.30
``lock_frac``        13              77               0.051 and 0.30
``falselock_frac``   64              64               45°
``skip_len``         7200            7200             2.0 kHz of sweep
``settle_len``       4096            2048             9.5 ms and 4.7 ms
===================  ==============  ===============  ============================

One pass across ±60 kHz takes 1.0 s at the design-point rate, and a full
triangle from the start at zero takes 2.0 s. The supervisor therefore needs a
CARRIER_SWEEP timeout above 2.0 s plus the time spent in failed
verifications, and the design point uses 3.0 s. A verification takes one long
dump (19 ms), and settled follows 9.5 ms of lock in track.

Other symbol rates use the same equations with the Th of that rate, and with
``coh_ref`` recomputed from η(48.3 dB-Hz) at that Th.

Acquisition at the design point
-------------------------------

The dump thresholds are set for 48.3 dB-Hz. In pull-in the code loop can leave
the prompt below that level, so we also give their margins with the prompt
0.5 dB to 2 dB down. The figures treat each dump sum as Gaussian and take the
2φ jitter of the pull-in loop as 35° rms at 48.3 dB-Hz, scaled with
(1 + 1/(2 SNRh)) / (C/N0) at the other levels. They assume that the loop holds
the signal for the whole dump.

===========  ===========  ==========  ===========  ================
Prompt loss  C/P in lock  Short dump  Long dump    Long dump
                          detection   margin (sd)  fails a true lock
===========  ===========  ==========  ===========  ================
0 dB         0.112        0.92        5.7          7 x 10^-9
0.5 dB       0.098        0.81        4.3          8 x 10^-6
1 dB         0.084        0.67        3.1          1 x 10^-3
1.5 dB       0.072        0.52        1.9          0.03
2 dB         0.060        0.37        0.85         0.20
===========  ===========  ==========  ===========  ================

Noise alone passes a short dump with probability 0.012, which gives 5.2 false
preliminary locks per second of sweep, each of which stops the sweep for one
verify dump (19 ms). Noise passes the long dump at 4.6 standard deviations,
and the false-lock check must pass as well. The thresholds therefore leave
margin for 1 dB of prompt loss. At 2 dB one true verification in five fails.

We measured acquisition on ``carrier_smoke`` with the design-point registers at
48.3 dB-Hz, 500 Hz/s and the sweep starting from zero (``+prompt_loss`` lowers
the signal). A verification counts as near the signal when the mean NCO
frequency over its dump is within 1 kHz of the signal. The rows marked
coherent were run on a copy of the unit with the coherent AGC in
CARRIER_VERIFY. The 3 kHz runs last 0.1 s and the 13 kHz runs 0.6 s (1.2 s with
the coherent AGC, one of them stopped at 0.8 s).

==============  ===========  ====  =======  =============  ==========  =============
Signal, loss    AGC in       Runs  Reached  Failed         Passes      Median time
                verify                      verifications  with no     to track
                                            (near signal)  prelock
==============  ===========  ====  =======  =============  ==========  =============
3 kHz, 0 dB     coherent     10    10       1 (1)          0           0.036 s
3 kHz, 1 dB     coherent     10    5        15 (8)         1           0.040 s
3 kHz, 0 dB     noncoherent  10    10       1 (1)          0           0.036 s
3 kHz, 1 dB     noncoherent  10    9        2 (1)          1           0.040 s
13 kHz, 0 dB    coherent     3     3        2 (1)          0           0.126 s
13 kHz, 0.5 dB  coherent     3     3        1 (1)          0           0.126 s
13 kHz, 1 dB    coherent     3     2        6 (4)          0           0.129 s
13 kHz, 0 dB    noncoherent  4     4        2 (0)          0           0.119 s
13 kHz, 0.5 dB  noncoherent  4     4        1 (1)          0           0.124 s
13 kHz, 1 dB    noncoherent  4     3        8 (3)          0           0.135 s
==============  ===========  ====  =======  =============  ==========  =============

Reached counts the runs that entered CARRIER_TRACK, and the median time to
CARRIER_TRACK is taken from the start of the sweep. The 3 kHz runs used seeds
41 to 50 and the 13 kHz runs seeds 31 to 34 (31 to 33 with the coherent AGC).

With the coherent AGC in CARRIER_VERIFY most failures near the signal came
from the pull-in loop. A single slip made the gain run away (see Arm
normalization and AGC), and a 1 dB loss made that the common case. With the
noncoherent AGC the 3 kHz runs lost that failure mode, but the 13 kHz runs
show that the thresholds themselves have less margin than the table above
gives.

- At 1 dB, 3 of 15 verifications with the loop on the signal (mean frequency
  within 125 Hz) failed, and 1 of 5 at 0.5 dB. The passing verify dumps read a
  mean C/P (``lock_metric``) of 0.101 at 0 dB (14 dumps) and 0.076 at 1 dB
  (12 dumps), 10 % below the estimate although the failing dumps are left
  out. The pull-in loop therefore jitters more than 35° in CARRIER_VERIFY, and
  at 1 dB the long dump fails a true lock far more often than one in a
  thousand.
- A failed verification resumes the sweep from S, which can lie a few kHz
  past the signal, since the loop held the signal with V1 while the sweep moved
  on before the short dump stopped it. At 1 dB (seed 34) the sweep resumed
  above the signal and left it, and the next pass comes about 0.8 s later.
- At 3 kHz, seed 48 failed once at 0 dB and once at 1 dB while the loop still
  pulled in (mean frequency 370 and 580 Hz off over the dump). Both times the
  sweep resumed at the signal and locked 21 ms later.
- One pass at 1 dB (seed 47) crossed the signal with no preliminary lock. The
  loop held the signal for 3.5 ms only, and the next pass costs a full
  triangle.
- One entry into CARRIER_TRACK at 1 dB (13 kHz, seed 32) slipped 31 times in
  20 ms and lost lock at the first monitor dump. With the coherent AGC two of
  five entries at 3 kHz and 1 dB did the same.

We measured the second dump with ``sweep_13k_48_loss1`` (1 dB of prompt
loss) on seeds 31 to 38, for 0.6 s each, once on the design before it and once
with it and the error bound. The error bound changes the loop from the first
clipped update on, so the two runs of a seed are not paired sample for sample.

=====================================  ================  ================
Seeds 31 to 38, 48.3 dB-Hz, 1 dB loss  Before            With second dump
=====================================  ================  ================
verifications failed near the signal   6 (seeds 32,      0
                                       34, 35, 36, 38)
runs that passed the test              3 of 8            8 of 8
runs that never reached CARRIER_TRACK  1 (seed 34)       0
verify dumps taken a second time       none              2 (seeds 33, 37)
median time to CARRIER_TRACK           0.135 s (7 runs)  0.126 s
=====================================  ================  ================

Seeds 33 and 37 had a first verify dump with C/P of 0.026 and 0.046 against
the threshold of 0.051, and both locked on the second. Seed 32 failed two
verifications away from the signal, on noise. Seeds 32, 34 and 37 are test
cases (``sweep_13k_48_loss1_32``, ``_34`` and ``_37``).

We have not changed the thresholds. With ``lock_frac`` lowered from 13 to 10
(``+lock_frac_word=10``), the failed verifications of seeds 32 and 34 with the
loop on the signal failed again, so in those dumps the loop slipped rather
than meeting a threshold set too high. The table above was measured before
the second verify dump and the error bound. We therefore verify a near miss
once more with the loop running on (Lock detector), so that a slip during one
dump no longer resumes the sweep past the signal.

Noise alone gave 7 false preliminary locks in the 1.46 s of
``carrier_smoke.sweep_full_48``, against 7.6 from the short-dump estimate.

Verification
------------

Assertions
~~~~~~~~~~

The checker ``apd_carrier_checker`` is bound into every instance of
``apd_carrier``. It judges the mode by the receive state of the previous
cycle, which is the state the unit acts on, and asserts that:

- the sweep steps only in CARRIER_SWEEP, never while preliminary lock or lock
  is asserted, and never in a fast pass,
- the Doppler word changes only after a loop update or in a state below
  CARRIER_SWEEP, and there it is zero, or the stored word in a fast pass,
- every sweep step is followed by a Doppler load,
- a prompt strobe follows every accepted replica sample by exactly 2 cycles,
  never comes without one, and lasts one cycle,
- no hsym strobe arrives while the update sequencer runs, and no update reaches
  the lock detector while it evaluates a dump,
- lock implies preliminary lock, settled implies lock, and settled is only
  asserted from CARRIER_TRACK on,
- every flag is clear after a cycle below CARRIER_SWEEP.

Testbench
~~~~~~~~~

``dv/tb/carrier_smoke`` drives ``apd_carrier`` alone. A C++ model of the front
end NCO closes the loop. It builds a despread Bi-phase-L baseband (random chips
at 3.08 Mchip/s times a shaped replica of ±64, random data, Manchester halves),
turns it by the received offset and Doppler rate minus the NCO phase, which
integrates the Doppler word with a delay of 21 samples, and adds Gaussian noise
of 256 LSB rms per component. The testbench also plays the supervisor and
issues the hsym strobes 1 to 3 cycles after the prompt. Gains come from the
equations above, except in the tests marked design-point registers, which load
the register values of the design-point column as they stand. Every expected value comes from the stimulus (the offset, the
false point, the sweep rate) or from this document (the despreader arithmetic
and the latencies).

Every test checks the prompt value and timing of every sample, a zero Doppler
word in CODE_PULLIN outside a fast pass, the latencies of the Doppler word
and the lock flags, and that ``doppler_avg`` never changes unless the locks
were held in the cycle after a Doppler load or the state is below PN_VERIFY.
The bench plays the supervisor and reports the locks held in CARRIER_TRACK
while lock is asserted and no fast pass runs. The fast-pass tests also check the stored word on the
Doppler output in every cycle of PN_VERIFY and CODE_PULLIN after the first.
The wander tests set the proportional gain to zero, so that the Doppler word is
S + V1 and the bound can be judged exactly. Every test reports its preliminary
locks, its failed verifications and the time from the start of the sweep to
CARRIER_TRACK. The ``sweep_13k`` tests lower the signal with ``+prompt_loss``
to stand for the code error of pull-in.

The ``metric`` tests model the arms, the arm AGC and the sums of each long
dump from the sections above. They check the arm gain at every hsym strobe,
the flags after every long dump, and ``lock_metric`` 38 cycles after the last
strobe of the dump, where it must be within one LSB of 2^15 C/P. The signal is
removed for chosen dumps, so that the dump fails and the bench moves the state
to CARRIER_SWEEP or below while the dump is still evaluated.

=====================  =====================================================================  ===========================================
Test                   Case                                                                   Result
=====================  =====================================================================  ===========================================
pullin_60              60 dB-Hz, 3 kHz, 500 Hz/s, strong-signal settings                      locked, 2φ 4.1° rms, mean -0.9°, 0.3 Hz
sweep_51               51.3 dB-Hz, 12 kHz, 500 Hz/s, design-point registers                   locked at 0.083 s, 2φ 11.1° rms, 0.4 Hz
pullin_48              48.3 dB-Hz, 2.5 kHz, 500 Hz/s, design-point registers                  locked, 2φ 19.7° rms over 0.1 s, 0.1 Hz
falselock_50k          50 ksym/s, 54.7 dB-Hz, offset 51 kHz (false point at 1 kHz)            8 false locks rejected at 996 to 1005 Hz,
                                                                                              sweep resumed, never verified
truelock_50k           50 ksym/s, 54.7 dB-Hz, 1 kHz                                           locked, no rejection, 2φ 4.3° rms
reset_60               reset in track with a sample in the first cycle after it               outputs zero in reset, locked again
reentry_60             return to CARRIER_SWEEP from track at 12 kHz                           Doppler continuous, prelock after 0.6 ms
beatnote_54            open loop, 54.7 dB-Hz, the sweep passes 2.5 kHz twice                  prelock at 2275 and 2313 Hz, both
                                                                                              verifications failed, sweep resumed
saturate_60            open loop, no noise, Q = 0, then a 90° phase step in track             lock_metric +32767, then -32767, and
                                                                                              lock cleared by the dump after the step
fast_reacq_hold        open loop, stored word 2.5 kHz, PN dropout out of a running sweep      Doppler word equal to the stored word in
                                                                                              every cycle and update of the fast pass
fast_reacq_timeout     open loop, stored word 2.5 kHz, fast timeout in CARRIER_SWEEP          200 updates of the full sweep step exactly
                                                                                              from the stored word
fast_reacq_60          60 dB-Hz, 3 kHz, 500 Hz/s, PN dropout in track, 1 ms of PN_VERIFY      prelock 0.6 ms into CARRIER_SWEEP,
                       and 2 ms of CODE_PULLIN in the fast pass                               locked, 2φ 2.8° rms, no full sweep
fast_reacq_carrier_60  as fast_reacq_60, carrier dropout straight into CARRIER_SWEEP          prelock after 0.6 ms, locked, 2φ 2.3° rms
wander_bound           noise only, short threshold 0.02, sweep held at zero, integral gain    4 failed verifications, V1 stopped at
                       of a 20 kHz loop                                                       -131072 and +131071
wander_sweep           noise only, short threshold 0.02, sweep across ±4 kHz                  4 failed verifications, Doppler word
                                                                                              within the range and the bound
phase_51               51.3 dB-Hz, 2.5 kHz, 500 Hz/s, design-point registers                  no slip, φ 5.72° rms, cos loss 0.043 dB
sweep_13k_48           48.3 dB-Hz, 13 kHz, 500 Hz/s, design-point registers, sweep from zero  CARRIER_TRACK 0.092 s after the sweep
                                                                                              start, no failed verification, 2φ
                                                                                              17.9° rms
sweep_13k_48_loss1     as sweep_13k_48 with the prompt 1 dB down                              CARRIER_TRACK 0.128 s after the sweep
                                                                                              start, first verify dump C/P 0.026,
                                                                                              locked on the second, 2φ 23.9° rms
sweep_13k_48_loss1_32  as sweep_13k_48_loss1, seed 32                                         CARRIER_TRACK 0.164 s, two failed
                                                                                              verifications on noise, 22.7° rms
sweep_13k_48_loss1_34  as sweep_13k_48_loss1, seed 34                                         CARRIER_TRACK 0.123 s, no failed
                                                                                              verification, 21.4° rms
sweep_13k_48_loss1_37  as sweep_13k_48_loss1, seed 37, a second verify dump required          CARRIER_TRACK 0.138 s, first verify dump
                                                                                              C/P 0.046, locked on the second,
                                                                                              30.6° rms
metric_verify_fail     70 dB-Hz, 1 kHz, ``verify_len`` 512, the signal removed on each entry  5 failed verify dumps, C/P -0.045 to
                       into CARRIER_VERIFY                                                    +0.050, each in ``lock_metric``
metric_second_fail     as metric_verify_fail, ``lock_frac`` 0.996, the signal removed for     3 first dumps C/P 0.954 to 0.960, 3 failed
                       the second verify dump                                                 second dumps C/P -0.129 to -0.068, each
                                                                                              in ``lock_metric``
metric_monitor_verify  as metric_verify_fail, state held in CARRIER_VERIFY after lock, the    3 failed monitor dumps, C/P 0.012 to
                       signal removed for the monitor dump                                    0.064, each in ``lock_metric``
metric_monitor_search  first monitor dump in CARRIER_TRACK without the signal, PN_SEARCH      C/P -0.078 in ``lock_metric`` after the
                       in the cycle after lock falls                                          restart
=====================  =====================================================================  ===========================================

Whether a beat note crosses the short threshold depends on the carrier phase
as the sweep passes, so ``beatnote_54`` relies on its seed. The 2φ figures are
measured against the stimulus phase after settling. They
are not the jitter target of the specification, which the tracking-subsystem
bench judges against the double-precision model on the same noise
(``track.track_jitter_54`` and ``track_jitter_48``).

Phase error at 51.3 dB-Hz
~~~~~~~~~~~~~~~~~~~~~~~~~

The symbol-error target at the system design point depends on the carrier only
through the phase φ of the prompt. We measured it in track with the register
reset values, 500 Hz/s of Doppler rate and no phase steps.

==========================================  =================  =================  ==========================
Run                                         φ rms              Worst 1 ms block   Slips, cos loss
==========================================  =================  =================  ==========================
``carrier_smoke.phase_51``, 0.2 s           5.72°              13.2°              none, 0.043 dB
``track`` bench, jitter case at 51.3 dB-Hz  6.20° (model       not measured       not measured, 0.051 dB
with the 48.3 dB-Hz columns, 0.1 s          6.06°)                                from the rms
==========================================  =================  =================  ==========================

The loss of a symbol decision with a phase error φ is close to
-20 log10(E[cos φ]), so carrier recovery takes about 0.05 dB of the 0.3 dB
budget. The lock detector does not change the loop in track when a monitor dump
fails, and the coherent AGC moves the loop gain by a few percent, so neither
adds bursts. The worst 1 ms block is what a 500 Hz loop gives over 200 blocks.
The track-bench run is not in a test list. It used
``+case=jitter +cn0=51.3 +measure=0.1 +duration=0.25 +seed=3`` with the
settings files of ``track.track_jitter_48``.

Timing estimate
~~~~~~~~~~~~~~~

The unit alone was synthesized with Yosys onto the ASAP7 RVT cells at the slow
corner, and OpenROAD then repaired the fanout without placement. This gives
about 22,000 cells (2,500 flops, 2,470 µm²) and a worst path of 2.38 ns
against the 3.0 ns clock. Wire delay is not included. That estimate predates
the V1 bound, the V1 average and the fast pass, which add a 34-bit average
with a 13-bit count and a 64-bit mux ahead of the V1 adder. They have not been
synthesized on their own.

Release runs
~~~~~~~~~~~~

The full-range sweeps at 48.3 dB-Hz are too long for ``make test`` and run in
``make release``. Both start the sweep at zero, so it goes up to +60 kHz and
comes back down to the signal.

===============================  ======================  =============================================
Run                              Signal                  Result
===============================  ======================  =============================================
``carrier_smoke.sweep_full_48``  -55 kHz, 500 Hz/s       passes. CARRIER_TRACK 1.593 s after the sweep
                                                         start, 7 failed verifications on noise, 2φ
                                                         24.3° rms over 0.1 s, mean 1.5°, NCO 0.29 Hz
                                                         off
``track.track_sweep_full_48``    -50 kHz, 500 Hz/s,      fails on the code error (0.268 chip in a
                                 code aiding off         10 ms block against 0.2). The carrier locked
                                                         at 1.549 s at -49.2 kHz after 7 failed
                                                         verifications on noise and held, 2φ 22.98°
                                                         rms against 27.65° for the model
===============================  ======================  =============================================

Not yet run
~~~~~~~~~~~

- a measured slip rate at the entry into CARRIER_TRACK. The RTL slipped in
  none of 9 pull-ins at 48.3 dB-Hz without the average and none of 7 with it,
  too few to confirm the estimate of the loop-equation simulation,
- layout in the project flow.
