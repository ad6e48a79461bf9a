Symbol synchronizer
===================

The symbol synchronizer (``apd_symsync``) owns the symbol timing NCO, which
produces every half-symbol strobe in the receiver. Two loops steer that NCO.
From CODE_PULLIN to CARRIER_TRACK a noncoherent half-symbol timing loop
correlates a short window across each boundary with the difference of the
windows on either side, on the complex prompt. In SYMBOL_SYNC and
DATA_VALID a data-transition tracking loop (DTTL) on the in-phase prompt takes
over. The DTTL side also resolves the half-symbol ambiguity, holds the soft
symbol amplitude and delivers one 6-bit soft symbol per symbol.

The unit works once per baseband sample. Window accumulation and the strobe take
one cycle of the slot, and the loop updates finish within the next three
slots.

Ports
-----

============================================ ====== ======================= ==========================================
Port                                         Dir    Type                    Use
============================================ ====== ======================= ==========================================
``clk``                                      in     logic                   333.33 MHz
``rst_n``                                    in     logic                   asynchronous, active low
``carrier_symsync_prompt``                   in     ``prompt_t``            despread prompt, one valid per slot
``hostif_symsync_cfg``                       in     ``symsync_cfg_t``       active configuration
``supervisor_symsync_ctrl``                  in     ``sup_ctrl_t``          receive state, entry, DTTL restart
``symsync_chain_hsym``                       out    ``hsym_t``              half-symbol strobe and ``second``
``symsync_hostif_symbol``                    out    ``symbol_t``            soft symbol, DATA_VALID only
``symsync_supervisor_timing_settled``        out    logic                   level
``symsync_supervisor_no_transition``         out    logic                   level
``symsync_supervisor_lock``                  out    logic                   level, DTTL lock
``symsync_supervisor_resolved``              out    logic                   level, ambiguity resolved
``symsync_hostif_status``                    out    ``symsync_status_t``    status fields
============================================ ====== ======================= ==========================================

The data stream is ``prompt.re``. We assume that carrier recovery puts the
BPSK data on the real part once the Costas loop has locked.

Modes
-----

The unit decodes its mode from ``sup_ctrl.state``, ``fast_reacq`` and
``locks_held``.

================================ =============================================================
State                            Behaviour
================================ =============================================================
IDLE to PN_VERIFY                NCO free-runs at ``hsym_rate``, loop integrator and offset at zero
PN_VERIFY of a fast pass         NCO coasts at the held rate (see Coasting)
CODE_PULLIN                      noncoherent loop, window scan, no-transition detection
CARRIER_SWEEP, CARRIER_VERIFY    noncoherent loop, or free-running if no transitions were found
CARRIER_TRACK                    as above, and the amplitude loop runs
SYMBOL_SYNC                      DTTL, amplitude loop, lock metric, ambiguity resolver
DATA_VALID                       as SYMBOL_SYNC, and soft symbols on ``symsync_hostif_symbol``
================================ =============================================================

Strobes are produced in every state. The loop integrator is cleared on entry to
CODE_PULLIN of a full pass, so the NCO starts from ``hsym_rate``. It is carried from
CARRIER_TRACK into SYMBOL_SYNC, which keeps the rate continuous when the DTTL
takes over. The amplitude loop starts in CARRIER_TRACK so that its gain has
settled when the DTTL needs it.

A pulse on ``sup_ctrl.dttl_restart`` clears the DTTL lock average, the
ambiguity blocks and resolution, and the loop integrator and offset. The NCO
phase, ``mid_parity`` and the amplitude gain are kept.

Timing NCO and strobe rule
--------------------------

The NCO phase is a 32-bit unsigned fraction of a half-symbol and wraps by
design. For every prompt sample *n*

.. code-block:: text

   increment(n) = hsym_rate - offset(n)
   sum(n)       = phase(n-1) + increment(n) - step(n)      (34 bits, signed)
   phase(n)     = sum(n) mod 2^32
   strobe(n)    = 2^32 <= sum(n) < 2^33

``offset`` is the loop output, clamped to ``±(hsym_rate >> 2)`` so the
increment is always positive. ``step`` is zero except after a window scan
decision (see below). It is subtracted, so a step can only lengthen the
half-symbol in progress and never adds a strobe. Strobes are therefore never
closer than ``2^32 / (1.25 hsym_rate)`` samples, in every state. Both terms are
taken when the prompt valid arrives, so a loop update that completes later
applies from the next sample. The increment of the first sample after reset is
zero.

We call ``phase(n-1)``, the phase before the sample is added, the position of
sample *n*. A half-symbol then contains exactly the samples whose positions lie
in one turn ``[0, 2^32)``, and the strobe marks the last of them.

``symsync_chain_hsym.valid`` is asserted one cycle after the prompt valid of a
strobe sample. A parity bit toggles on every strobe. ``second`` is asserted
when the parity of the half-symbol that ended differs from ``mid_parity``, the
parity of first halves chosen by the ambiguity resolver, so ``second``
alternates for as long as ``mid_parity`` holds.

The supported range of ``hsym_rate`` is ``2^20`` to ``2^28`` (16 to 4096
samples per half-symbol, about 2.5 to 650 ksym/s).

Windows
-------

Every window is a range of sample positions relative to a half-symbol boundary
at position 0. A sample belongs to a window when its position, less the window
start and taken modulo ``2^32``, is below the window width. The window closes on
a member sample whose successor leaves the range or wraps into the next one.

With ``quarter = min(12 * hsym_rate, 2^30)`` (a quarter of a 48-sample window)
and ``mid = 2^(32 - dttl_window)``, the windows are:

=========== ==================================== =========================================
Window      Positions                            Use
=========== ==================================== =========================================
A           ``[-3 quarter, -quarter/2)``         noncoherent, complex
B1          ``[-quarter/2, 0)``                  noncoherent, complex, closes on the strobe
B2          ``[0, quarter/2)``                   noncoherent, complex
C           ``[quarter/2, 3 quarter)``           noncoherent, complex
I           ``[0, 2^32)``                        DTTL in-phase arm, closes on the strobe
M           ``[-mid/2, mid/2)``                  DTTL mid-phase arm
H           ``[-2^31, 2^31)``                    full-width mid-phase arm for the lock metric
=========== ==================================== =========================================

The four segments span 72 nominal samples, or one and a half half-symbols,
whichever is shorter. At 216 ksym/s C of one boundary overlaps A of the next,
so each segment has its own accumulator and a hold that takes its sum when it
closes. The processor reads the four holds when C closes. Outside a scan step
A of the next boundary closes at least half a quarter later.

Noncoherent timing loop
-----------------------

The loop is needed before carrier lock, when the residual carrier can turn by
180 degrees within a long half-symbol. We keep every coherent sum within 48
samples and place the windows around the boundary. Neither carrier phase nor
the ambiguity enters.

When C closes, the processor forms four complex sums from the outer
difference W = A - C, the middle window M = B1 + B2 and the halves P = A + B1
and Q = B2 + C:

.. code-block:: text

   X = W + 2M        Y = W - 2M        S = P + Q        D = P - Q

The eight real components are shifted right by a common amount so that the
largest magnitude fits in 15 bits. One multiplier then forms four energies and
one divider two ratios:

.. code-block:: text

   energy_x   = X.re^2 + X.im^2            energy_sum        = S.re^2 + S.im^2
   energy_y   = Y.re^2 + Y.im^2            energy_difference = D.re^2 + D.im^2
   error      = (energy_x - energy_y) / (energy_x + energy_y)
              = 4 Re(W* M) / (|W|^2 + 4 |M|^2)
   ratio      = (energy_difference - energy_sum) / (energy_difference + energy_sum)

Both quotients are Q1.15, formed by a restoring divider to 15 fraction bits
with truncation. A quotient is 0 when both energies are zero and ``±32767``
when one of them is zero.

``error`` is positive when the strobe is early. M measures where the
transition falls, and W gives its sign and carrier phase, so neither carrier
phase nor data enters the product. For a single transition *t* samples after
the boundary and a 48-sample window it is about ``t / 7.5`` while *t* is
within the middle window (±6 samples), and it keeps the right sign out to ±36
samples. Boundaries without a transition give zero mean error at any residual
carrier, because A and C lie symmetrically about M.

``ratio`` equals ``-2 Re(P Q*) / (|P|^2 + |Q|^2)``. It is near +1 for a transition, near -1
without one and zero mean on noise, and it does not depend on the signal
level.

Detector choice
~~~~~~~~~~~~~~~

The detector is chosen for its efficiency, the squared slope over the
variance of the error word, because the loop wander at a given bandwidth
scales with its inverse square root. We computed it with a behavioural model
of the windows on the testbench stimulus (16-bit prompt, 216 ksym/s, random
Bi-phase-L data) over 1.2 to 3.2 million boundaries. The slope is taken
between offsets of ±1 sample and includes the boundaries without a
transition. The single-boundary deviation is the error deviation over the
slope.

=============== ========= =========== =========== =========== =========== ==========
C/N0 (dB-Hz)    Residual  Slope, E-L  Slope, W M  Deviation,  Deviation,  Efficiency
                carrier   (LSB/samp.) (LSB/samp.) E-L (samp.) W M (samp.) ratio
=============== ========= =========== =========== =========== =========== ==========
48.7            0         107 to 111  234 to 241  161 to 168  78 to 81    4.2 to 4.6
48.7            60 kHz    102         222         175         85          4.2
48.7            120 kHz   68 to 71    168 to 170  251 to 263  111 to 112  5.0 to 5.6
51.3            0         205         425         88          44          4.0
60              0         1180        1860        15.4        9.1         2.8
=============== ========= =========== =========== =========== =========== ==========

E-L is the former detector, the normalized energy difference of the early
window A + B1 + B2 and the late window B1 + B2 + C with segments a quarter wide.
The bare product ``Re(W* M)``, without the division, would reach 5.9 at
48.7 dB-Hz. The division costs a quarter of that, but it makes the slope
independent of the signal level. A middle window twice as wide (B1 + B2 of the
former segments) reaches only 1.6. A middle window half as wide reaches about 9,
but in a loop model it wandered almost as much, and it pulled in from near
half a half-symbol too slowly for the supervisor timeout, because the error
away from lock shrinks with the middle window.

Without transitions and with a residual carrier of 0, 60 or 120 kHz the mean
error stays within 1.5 standard errors (±65 LSB) of zero at offsets from -12 to
+12 samples. A residual carrier turns W against M and lowers the slope by 30 %
at 120 kHz, which is less than the former detector loses there.

Window scan
~~~~~~~~~~~

Below about 140 ksym/s a half-symbol is longer than the capture range, and a
boundary that falls between the windows gives no error. The boundaries are
therefore taken in blocks of ``scan_len``, and the ratios of a block are summed
in a 28-bit register. A block whose sum is zero or less is a block without
transitions. After such a block the NCO steps back by ``2 quarter`` (half a
window), which ends that half-symbol up to half a window late. The Latency
table gives the sample that takes the step. Scans run only while the
noncoherent loop steers the NCO.

While ``hsym_rate`` is at least 59652324 (72 samples per half-symbol or less,
above about 145 ksym/s), the windows reach every boundary, and a scan is made
only after a block without transitions that brings the no-transition counter
to half of ``notrans_len`` or more. At low C/N0 a block of random data can sum
to zero or less by chance, and a step would throw a settled loop half a window
off. In our runs at 48.7 dB-Hz and 216 ksym/s such a block came every 25 to 35
blocks of 1024.

The late scan is still needed at these rates. A pull-in that starts near
midway between boundaries can see no transitions for all of ``notrans_len``,
and without a step the no-transition flag then stops the loop there. The
windows free-run off the Manchester halves, and the false-lock check of carrier
recovery rejects the true lock. We saw this at 60 dB-Hz in ``top.top_reset_hw``
(``scan_len`` 64, ``notrans_len`` 512), where every block of pull-in summed
below zero.

A step clears the loop integrator and offset, and restarts the settle test.
During a long pull-in from the wrong side the integrator charges in one
direction, and after the step it would push the loop away from the new
position for thousands of half-symbols. The windows that are open when the
phase moves back close early, so the boundary measured next mixes two
positions. It is used like any other.

No-transition detection
~~~~~~~~~~~~~~~~~~~~~~~

In CODE_PULLIN the unit adds ``scan_len`` to a counter for every block without
transitions and clears it on a block with transitions. When the counter reaches
``notrans_len``, ``symsync_supervisor_no_transition`` is asserted. The flag
holds until the state leaves the range CODE_PULLIN to CARRIER_TRACK. While it is
set the loop is held at zero offset, scans stop and the NCO free-runs at
``hsym_rate``.

``notrans_len`` must cover a whole scan of the half-symbol, that is at least
``scan_len * ceil(2^31 / quarter)`` half-symbols. Otherwise a slow signal with
data can be taken for a carrier without data. At 72 samples per half-symbol or
less the scan starts at half of ``notrans_len``, so there it must be at least
twice this figure.

Settling
~~~~~~~~

The settle test must hold at every C/N0. At 48.7 dB-Hz the detector slope is
about eight times lower than at 60 dB-Hz, so a fixed bound on an averaged error
would be met at any offset. We therefore compare the mean error with its own
spread. Over a block of ``settle_len`` boundaries the unit sums the error
words and their magnitudes, and the block passes when

.. code-block:: text

   |sum(e)| * 2^16 <= settle_thresh * sum(|e|)

``settle_thresh`` is U0.16. For noise-dominated errors ``sum(|e|)`` is about
``0.8 sigma N`` and ``sum(e)`` has a standard deviation of ``sigma sqrt(N)``,
so a bound of *z* standard deviations is

.. code-block:: text

   settle_thresh = z * 1.2533 / sqrt(settle_len) * 2^16

We use *z* = 2.5 to 3. An offset then fails the test once
``slope * offset`` exceeds about ``z * 1.25 * mean(|e|) / sqrt(settle_len)``,
which sets ``settle_len`` at each design point (see the settings below). The
product is formed one bit per cycle over 16 cycles after the block ends.

A block also passes only when the transition ratios of its boundaries sum
above zero. Midway between boundaries the error has zero mean as well, and at
48.7 dB-Hz the loop can rest there for tens of thousands of half-symbols, so
the error test alone would pass it. The mean ratio is about +0.04 at lock and
-0.02 midway at 48.7 dB-Hz, against a deviation of 0.58 per boundary, so the
sum over a block of 16384 lies 8.5 of its deviations above zero at lock and
3.8 below it midway. The margin shrinks with the residual carrier. At 120 kHz
the mean at lock falls to +0.009, and about one block in 40 fails there.

``symsync_supervisor_timing_settled`` is asserted while the last two blocks
passed and the last scan block had transitions, and only in CODE_PULLIN to
CARRIER_TRACK. Two blocks are needed because a loop that overshoots can cross
zero in the middle of one block and pass it. A scan step or entry to
CODE_PULLIN clears both results and restarts the block.

Note that the test judges the mean over a block, while the loop wanders within
it. At 48.7 dB-Hz the wander is set by the detector noise and the loop
bandwidth:

* One boundary measures the timing to about 80 samples (Detector choice),
  against 160 to 170 with the former detector.
* The design-point gains (16 and 30) at a slope of 240 LSB per sample give a
  noise bandwidth of 4.8e-5 per update (21 Hz) and a damping of 0.73, which
  predicts 0.76 sample rms. A behavioural model of the loop gives 0.77. In
  the testbench runs the strobe error between settling and the end of the
  hold, less the sampling error, is 0.74 samples rms over eight extra seeds
  and 1.1 over the ten runs of Verification, which include what is left of
  the pull-in. The former detector wandered by 1.7 samples rms in the four
  runs that failed with it.
* A block passes with a mean offset of up to about 1.7 samples at *z* = 2.5.

The wander is still a large part of the 1.45-sample limit that the testbench
applies to the mean error over 400 half-symbols after pull-in, so a single run
misses it with a probability of several percent (see Verification). The gains
cannot be narrowed much further. At 17 and 31 the model wanders by 0.6 sample
rms, but a pull-in from near half a half-symbol then takes about 70,000
boundaries, and ``timing_ki_shift`` has no larger value.

Wander at 48.7 dB-Hz
~~~~~~~~~~~~~~~~~~~~

The specified limit on the mean strobe error over 400 half-symbols is 0.03 of
a half-symbol (1.45 samples at 216 ksym/s), applied 20,000 half-symbols after
``timing_settled`` rises. At 48.7 dB-Hz the design-point loop wanders by
0.75 sample rms after settling, so a single run exceeds the limit with a
probability of about 5 %.

The specified second-order loop cannot do better at this detector efficiency.
A block passes the settle test with up to about 2.4 samples of offset left, and
the loop must remove most of it within the 20,000 half-symbols (46 ms), which
needs a decay rate of at least about 27 per second. At a damping of 0.73 that
is a noise bandwidth of at least 19.5 Hz, and with 80 samples of deviation per
boundary such a loop wanders by at least 0.73 sample rms. We tried a tracking
gear that halves the bandwidth at the same damping (``timing_kp_shift + 1``,
``timing_ki_shift + 2``, 0.53 sample rms predicted):

* Engaged when ``timing_settled`` rose, it brought ``chain_48dbhz_offset_375``
  to 1.29 samples after pull-in and 1.44 in DATA_VALID, but left
  ``chain_48dbhz`` 1.59 samples off, against 0.96 with the wide loop, because
  that run settled 2.4 samples off.
* Engaged one settle block later, ``chain_48dbhz`` held 1.10 samples, and
  ``chain_48dbhz_offset_375`` missed again (1.63 and 1.56 samples).

Both only move the failure between seeds, so the gear is not used, and
``chain_48dbhz_offset_375`` stays a known issue.

The status field ``timing_error`` is a separate running average,
``average += ((e << 8) - average) >>> 7``, kept for the host only.

Coasting
--------

In a fast pass the NCO coasts at the rate the loop had while every lock
held. The unit keeps a held rate, an average of the loop integrator that
follows it only at loop updates while ``locks_held`` is set:

.. code-block:: text

   held = held + ((integrator - held) >>> 12)      (S48, same units as the integrator)

``held`` is an average of saturated integrator values, so it stays inside the
integrator range without a limit of its own. It is cleared with the integrator
on entry to CODE_PULLIN of a full pass and by a scan step, and it is not
touched by a DTTL restart. The average spans
about 4096 updates (9.5 ms at 216 ksym/s), which takes most of the integrator
noise of the wide strong-signal gains out of the coasting rate.

The loop coasts in PN_VERIFY of a fast pass (``fast_reacq`` set). While it
coasts the loop does not update, the integrator is loaded with ``held`` and
the offset is ``held >>> 16``, so the NCO runs at the held rate with no
proportional term.

Between the loss of the signal and the dropout the loop still runs, and the
DTTL then follows the noise. We tried to freeze it in DATA_VALID once
``locks_held`` was clear and the DTTL lock had been gone for
2\ :sup:`lock_shift` half-symbols. That kept the ``coast`` test within 3.5
samples, but ``top_link.link_telemetry_48dbhz`` then dropped from DATA_VALID to
SYMBOL_SYNC within 40 ms of the step to 48.3 dB-Hz and did not return, where
the same run without the freeze held DATA_VALID. At that C/N0 the lock drops
for a while with the signal present, and a frozen loop cannot pull the timing
back. The freeze is therefore not used, and the timing error at the start of a
fast pass includes what the DTTL picked up from the noise.

On entry to CODE_PULLIN of a fast pass the integrator and offset are kept,
and the noncoherent loop continues from the held rate.

The unit also counts the half-symbol strobes since ``locks_held`` was last
set (15 bits, saturating). On entry to CODE_PULLIN of a fast pass, if the count
is below 2\ :sup:`15` - 1 (76 ms at 216 ksym/s), both settle results and the
transition flag are taken as passed, so ``timing_settled`` rises at once.
The settle blocks run as usual from there, and a block that fails drops the
flag. A longer coast restarts the
settle test as in a full pass. Within that coast the held rate moves the
timing by about 1.9 samples rms at 48.7 dB-Hz with the design-point gains (a
rate spread of about 5.8e-5 samples per update, which the average barely
reduces at that loop bandwidth), inside the middle window of ±6 samples.

Loop filter
-----------

Both loops share one second-order filter, updated once per boundary with a
16-bit signed error word ``e`` (positive means the strobe is early):

.. code-block:: text

   proportional = clamp((e <<< 16) >>> kp_shift, ±(hsym_rate >> 2))
   integrator   = clamp(integrator + ((e <<< 32) >>> ki_shift), ±(hsym_rate << 14))
   offset       = clamp((integrator >>> 16) + proportional, ±(hsym_rate >> 2))

The integrator keeps 16 bits below the offset LSB. Truncating the integral
term to the offset LSB would add -0.5 LSB per update, and at a
``ki_shift`` of 26 or more the loop cancels that only with a timing offset of
several samples at low C/N0.

The shifts are ``timing_kp_shift`` and ``timing_ki_shift`` in the noncoherent
loop and ``dttl_kp_shift`` and ``dttl_ki_shift`` in the DTTL. For an error word
slope of *s* LSB per sample of timing offset and *N* samples per half-symbol,
the proportional gain per update is ``s N^2 2^-(kp_shift + 16)`` and the
integral gain is ``s N^2 2^-(ki_shift + 16)``, both in samples of correction per
sample of offset. With 48-sample windows and random data the noncoherent slope
is about 1900 per sample at 60 dB-Hz, 430 at 51.3 dB-Hz and 240 at 48.7 dB-Hz,
because the window energy that normalizes the error is mostly noise at low
C/N0. The DTTL slope is about ``12 amp_ref / N`` at high C/N0.

DTTL
----

The in-phase arms accumulate ``prompt.re`` over the windows I, M and H. Each arm
sum is shifted right by ``arm_shift`` and saturated to ``±(2^19 - 1)`` before
use (the arm word). At the strobe that closes I(k+1) the DTTL has I(k), I(k+1)
and the M and H words of the boundary between them. A transition is taken when
the signs of I(k) and I(k+1) differ, and then

.. code-block:: text

   e = sat16((gain * (I(k) < 0 ? -M(k) : M(k)) + 2^11) >>> 12)

Without a transition ``e`` is zero. ``gain`` is the amplitude gain below, so
``e`` is in units of 1/16 soft-symbol LSB. The word is rounded because at low
C/N0 the slope is near one LSB per sample, and the integrator cancels the
-0.5 LSB mean of a truncated word only with a timing offset. In a 51.3 dB-Hz
run with truncation the DTTL held a mean error of 2.3 samples, and 0.3 with
rounding.

Lock metric
~~~~~~~~~~~

The lock metric compares the in-phase arm with the full-width mid-phase arm.
At correct timing H straddles a transition at three boundaries in four and
nearly cancels, while I does not. At half a half-symbol of offset the roles are
swapped.

.. code-block:: text

   x      = sat16((gain * sat20(|I(k+1)| - |H(k)|)) >>> 12)
   metric = metric + ((x << 8) - metric) >>> lock_shift      (8 fraction bits)

At high C/N0 with random data the metric settles near ``6 amp_ref`` and falls
to zero at a quarter half-symbol of offset. At 60 dB-Hz and 216 ksym/s it
settles near 60 for ``amp_ref = 16``. ``symsync_supervisor_lock`` is asserted
while ``metric >= lock_thresh`` (signed) in SYMBOL_SYNC and DATA_VALID. The
metric is cleared outside those states and by a DTTL restart.

Ambiguity resolver
------------------

Bi-phase-L always has a transition in mid-symbol and only sometimes at the
symbol boundary. While lock is asserted, the DTTL transitions are counted
separately for boundaries after even and after odd half-symbols, in quarters
of ``ambig_len / 2`` boundaries (an odd ``ambig_len`` is rounded down). After
every quarter the last four quarters, ``2 ambig_len`` boundaries, form a
block. A block is decisive when the two counts differ by at least
``ambig_margin``, and its winner is the parity with more transitions (even on
a tie). No block is formed until four quarters have been counted.

* Unresolved, a decisive block sets ``mid_parity`` to the winner and asserts
  ``symsync_supervisor_resolved``.
* Resolved, a decisive block for the other parity drops
  ``symsync_supervisor_resolved`` and keeps ``mid_parity``. The quarter
  history is cleared, so the next resolution rests on a whole block counted
  after the drop.
* Resolved, the last two quarters alone (``ambig_len`` boundaries) also drop
  the resolution, in the same way, when the other parity leads them by at
  least ``floor(181 ambig_margin / 256)``. This check is made after every
  quarter from the second quarter on.
* A block that is not decisive changes nothing.

The margin is set from the hard-decision error probability *p* of one
half-symbol. A true transition is then seen with probability
``P = 1 - 2p(1 - p)``. On idle fill both counts have mean ``N P`` for
``N = ambig_len``, and their difference has a standard deviation of
``sqrt(2 N P (1 - P))``. We set ``ambig_margin`` to at least five of these
deviations, which keeps a false resolution on idle fill below 1e-6 per block.
With random data the lead is ``N (P - 1/2)``, and *N* is chosen so that this
exceeds the margin by at least two deviations. At 60 dB-Hz and 216 ksym/s
(``p = 0.016``) a block of 64 symbols has a deviation of 2 and a lead of 30.
At 51.3 dB-Hz (``p = 0.21``) the same rule gives 1024 symbols and a margin of
105.

With constant data (idle fill) every boundary has a transition, both counts
are equal and no block is decisive. The resolver therefore never resolves on
idle fill, and a resolution made on random data survives it.

The half-block margin is the block margin divided by the square root of two
(181/256). The spread of the count difference over half a block is smaller by
the same factor, so a margin set to five deviations of the whole block is also
five deviations of the half block. On idle fill a false drop per check is
then as unlikely as with whole blocks, and with correctly paired random data it
is far less likely, because the right parity leads by half the block lead. With
the other pairing the lead is reversed, and at both design points it still
exceeds the half-block margin: 15 against 11 at 60 dB-Hz and 86 against 74 at
51.3 dB-Hz, where the half-block deviation is 15.

After a half-symbol slip the first two quarters counted wholly after it end
within three quarters, that is ``1.5 ambig_len`` half-symbols. When that
half-block check is decisive, at most ``0.75 ambig_len`` symbols are delivered
with the wrong pairing before ``symsync_supervisor_resolved`` drops. Otherwise
the whole block after the slip ends within five quarters, and the bound is
``1.25 ambig_len`` symbols. At 51.3 dB-Hz the half-block check is decisive with
a probability of about 0.79, and at 48.7 dB-Hz (``ambig_len`` 2560, margin
175, half-block margin 123 against a lead of 124) about one half. Losing lock
clears the quarter history.
Leaving SYMBOL_SYNC and DATA_VALID, or a DTTL restart, clears the resolution,
and ``symsync_supervisor_resolved`` falls in the same cycle as the state
leaves them.

Amplitude and soft symbols
--------------------------

The amplitude gain ``gain`` is unsigned U0.16, the upper 16 bits of a 24-bit
U0.24 register that resets to ``2^-8``. On every strobe from CARRIER_TRACK on

.. code-block:: text

   level    = min(255, (gain * |I(k+1)|) >> 15)
   register = sat[2^8, 2^24 - 1](register + (((amp_ref - level) <<< 8) >>> amp_shift))

so the mean of ``level`` is held at ``amp_ref``. With antipodal halves this is
the mean soft magnitude. On a strobe that ends a second half in DATA_VALID

.. code-block:: text

   difference = sat20(I(k) - I(k+1))                 (arm words, first minus second)
   symbol     = sat[-31, 31]((gain * difference + 2^15) >>> 16)

All products of one strobe use the gain from before that strobe's update. The
symbol is positive when the first half was positive on the in-phase prompt.
The range is symmetric, so -32 never occurs. ``symsync_hostif_symbol.valid`` is
asserted exactly 8 cycles after ``symsync_chain_hsym.valid`` with ``second``,
and only if the state was DATA_VALID in the cycle of the strobe.

Status
------

================== ====== ===============================================
Field              Bits   Content
================== ====== ===============================================
``gain``           16     amplitude gain, U0.16
``lock_metric``    16     DTTL lock average, signed, 1/16 soft LSB
``timing_error``   16     averaged noncoherent error, signed Q1.15
``count_even``     12     transitions after even half-symbols, last block
``count_odd``      12     transitions after odd half-symbols, last block
``mid_parity``     1      parity of first halves
================== ====== ===============================================

Fixed-point formats
-------------------

================================ ======================== ============ ============================
Quantity                         Format                   Overflow     Quantization
================================ ======================== ============ ============================
NCO phase                        U0.32 half-symbol        wraps        2^-32 half-symbol
Segment sums A, B1, B2, C        S24 prompt units         saturates    exact
X, Y, S, D after shift           S16                      by design    2^-15 of the largest
Energies                         U33                      none         exact
Timing error, transition ratio   S1.15                    saturates    2^-15, truncated
Block ratio sum                  S28                      none         2^-15
Timing error average             S1.23                    none         2^-23, truncated
Settle error sum                 S32, Q1.15 units         none         exact
Settle magnitude sum             U32, Q1.15 units         none         exact
Settle ratio sum                 S32, Q1.15 units         none         exact
Settle bound                     U48                      none         exact
Loop integrator                  S48, 2^-48 hsym/sample   saturates    2^-48 hsym/sample
Loop offset                      S32, 2^-32 hsym/sample   saturates    2^-32 hsym/sample
Held rate                        S48, 2^-48 hsym/sample   none         2^-48, truncated
In-phase arms I, M, H            S30 prompt units         saturates    exact
Arm words                        S20                      saturates    2^arm_shift prompt units
Amplitude register               U0.24                    saturates    2^-24
DTTL error word                  S16, 1/16 soft LSB       saturates    rounded
Lock metric                      S16.8, 1/16 soft LSB     saturates    truncated
Soft symbol                      S6, range ±31            saturates    rounded, ±0.5 LSB
================================ ======================== ============ ============================

Quantization budget
~~~~~~~~~~~~~~~~~~~

* The 32-bit NCO sets the rate to 2e-9 of a half-symbol per sample, and the
  integrator removes the rest.
* The common shift keeps at least 14 magnitude bits of the largest window
  component, about 80 dB below the window energy. This is well under the noise
  of any window that carries timing information.
* The divider truncates below 2^-15 of full scale, a timing bias under 0.001
  sample at 216 ksym/s.
* ``arm_shift`` is chosen so that a half-symbol arm word is near 2^12 (4 at
  216 ksym/s for a prompt amplitude of 2^11, plus one per doubling of the
  half-symbol). The arm truncation noise is then 2^-24 of the signal power, far
  below the noise at any usable C/N0, and the gain settles near 2^-8.6 with a
  resolution better than 1%.
* The soft symbol rounding adds 1/12 LSB² against a signal near ``amp_ref``
  LSB. At ``amp_ref = 16`` this is 35 dB below the signal, and the 6-bit
  saturation clips about 1% of symbols at Es/N0 = 3 dB.

Latency
-------

=================================================== =============================================
Event                                               Timing
=================================================== =============================================
Prompt valid to ``symsync_chain_hsym.valid``        1 cycle
Strobe to ``symsync_hostif_symbol.valid``           8 cycles
Noncoherent update, sample *n* closes C             new offset used from sample *n* + 5
DTTL update, strobe on sample *n*                   new offset used from sample *n* + 2
Scan decision on the boundary closed at sample *n*  step taken by sample *n* + 5
Last boundary of a settle block, C closed at *n*     ``timing_settled`` updated by sample *n* + 5
=================================================== =============================================

Settings at the design points
-----------------------------

Every column runs at 216 ksym/s and 3.08 Mchip/s with 48.225 samples per
half-symbol (``hsym_rate`` = 89060442). The design-point column is the register
reset state and serves acquisition at 48.3 dB-Hz and the carrier jitter
measurement at 48.7 dB-Hz. The 60 dB-Hz column is the strong-signal option,
which settles in a few milliseconds. ``arm_shift`` assumes a prompt signal
amplitude near 2^11 per sample.

=================== ============ =========== ========= ===========================
Field               Design point 51.3 dB-Hz  60 dB-Hz  Note
=================== ============ =========== ========= ===========================
``timing_kp_shift`` 16           16          14
``timing_ki_shift`` 30           31          24        damping 0.7 to 1.4
``dttl_kp_shift``   8            8           5
``dttl_ki_shift``   23           23          14
``dttl_window``     2            2           2         quarter half-symbol
``arm_shift``       4            4           4
``settle_len``      16384        8192        512       boundaries per block
``settle_thresh``   1604         2723        10890     *z* = 2.5, 3 and 3
``scan_len``        1024         1024        64
``notrans_len``     16384        16384       512
``lock_shift``      10           8           8
``lock_thresh``     3            4           16        1/16 soft LSB
``ambig_len``       2560         1024        64        symbols
``ambig_margin``    175          105         16
``amp_ref``         16           16          16        soft LSB
``amp_shift``       3            3           3
=================== ============ =========== ========= ===========================

The noncoherent slope is about twice that of the former detector at 48.7 and
51.3 dB-Hz, so the design-point shifts rose by one each, which keeps the loop
gains of the former 15 and 29. The 51.3 dB-Hz column keeps 16 and 31, because
``timing_ki_shift`` has no larger value. Its loop is therefore about twice as
wide as before, which the better detector more than pays for. At 60 dB-Hz the
slope rose by a factor of 1.6, and the column keeps 14 and 24 so that the
strong-signal pull-in stays short. The design-point damping is 0.73 and the
51.3 dB-Hz damping about 1.4.

The half-symbol error probability is 0.21 at 51.3 dB-Hz and 0.28 at
48.7 dB-Hz, which gives the ``ambig_len`` and ``ambig_margin`` values by the
rule in the resolver section. At 48.7 dB-Hz the lock metric is small and noisy,
so it is averaged longer and compared with a lower threshold. Otherwise lock
drops for a few boundaries now and then, each drop clears the quarter history,
and the resolver never completes a block.

With these settings the noncoherent loop settles in about 24,600 half-symbols
at 51.3 dB-Hz (57 ms) and in 32,800 to 82,000 at 48.7 dB-Hz (76 to 190 ms), see
Verification. The supervisor timeout for CODE_PULLIN at the design point is
0.5 s to allow for this.

At 60 ksym/s ``timing_kp_shift``, ``timing_ki_shift`` and ``arm_shift`` are
16, 22 and 6 at 60 dB-Hz, and at 30 ksym/s they are 18, 26 and 7.
``notrans_len`` rises to 4096 and 8192 there to cover the scan.

Implementation
--------------

The unit was synthesized alone in the ASAP7 flow and taken to floorplan with a
3.0 ns clock and 300 ps of input and output delay. It mapped to 26,800 cells
(3,395 µm²), 2,170 of them flops. Before placement the worst setup slack was
+1.21 ns, on the path from ``hsym_rate`` through the offset clamp of the loop
filter. Placement and routing were not run.

Those figures predate the settle test, the wider loop integrator, the quarter
history of the resolver and the shared normalizing shifter, and the flow has
not been run since. A generic Yosys mapping of the unit alone (``synth
-flatten`` and ``abc`` to simple gates) gives 22,897 cells with 2,160 flops
before these changes and 23,819 cells with 2,364 flops after them. The eight
window components now pass through one shifter as they enter the multiplier,
and the 128 flops of normalized words are gone. The new logic costs more than
that saves. The window compares of the NCO still run every cycle, and sharing
them over the 16-cycle slot remains open.

The W M detector needs no new multiplier or divider. It removes the 144 flops
that held A, B1 and B2 for the processor and adds 106 (two registered window
widths, the settle ratio sum and one more bit in each formed component), by
count from the RTL. Neither the flow nor the generic mapping has been run on
it.

Verification
------------

The unit testbench (``dv/tb/symsync_smoke``) drives ``apd_symsync`` with a
prompt stream generated in C++. It holds Bi-phase-L data at a known boundary
offset with AWGN at the stated C/N0 and a residual carrier before carrier lock,
and it steps the receive state itself. Every expected value comes from the
stimulus. Strobe error is the distance in samples from the end of a strobe
sample to the nearest true boundary, where sample *n* covers the stimulus time
from *n* to *n* + 1. The ideal strobe sample holds the boundary in its later
half, or the next sample holds it in its earlier half, so the strobe error is
the timing error plus a sampling error within half a sample. The chain tests
check that ``timing_settled`` rises only while the mean error of the last 64
strobes is below 0.06 of a half-symbol (2.9 samples at 216 ksym/s), and that
this mean stays below 0.09 while it is asserted. The mean error after pull-in
and in DATA_VALID must be below 0.03 of a half-symbol (1.45 samples). The sign
check allows three times the coherent BPSK error count plus four standard
deviations. The 48.7 dB-Hz runs use the design-point settings with no override,
the 60 dB-Hz runs the strong-signal column, and the 51.3 dB-Hz runs that column.
All figures are from ``make test`` (``dv/tb/symsync_smoke``).

========================== ================================ ========= ======= ======= ======= ======= =========
Test                       Case                             Settled   Error   Error   Lock,   Error   Sign
                                                            (hsym)    at rise after   resolve data    errors
                                                                      (samp.) pull-in (hsym)  (samp.) /2000
========================== ================================ ========= ======= ======= ======= ======= =========
chain_offset_000 to 875    offsets 0 to 7/8 of a half-symb. 1044-3092 0.3-1.1 0.3-0.6 195-225 0.3-0.4 1-7
chain_doppler_60k          +60 kHz before carrier lock      1811      1.18    0.41    206     0.43    9
chain_60ksym_doppler       60 ksym/s, +60 kHz               1170      0.50    1.07    183     1.20    0
chain_30ksym_doppler       30 ksym/s, +60 kHz, scan needed  1295      0.68    0.96    182     1.93    0
chain_51dbhz               51.3 dB-Hz, offset 0.3           24596     0.91    0.52    2111    0.50    318
chain_51dbhz_offset_800    51.3 dB-Hz, offset 0.8           24596     2.40    0.26    2123    0.28    314
chain_48dbhz_offset_000    48.7 dB-Hz, offset 0             32788     0.77    0.67    5369    0.44    451
chain_48dbhz_offset_125    48.7 dB-Hz, offset 1/8           32788     0.81    1.06    5326    0.28    450
chain_48dbhz_offset_250    48.7 dB-Hz, offset 1/4           81940     0.76    0.34    5380    0.77    465
chain_48dbhz_offset_375    48.7 dB-Hz, offset 3/8 (xfail)   81940     0.45    1.79    5351    1.67    453
chain_48dbhz_offset_500    48.7 dB-Hz, offset 1/2           44051     2.01    0.54    5370    0.33    435
chain_48dbhz_offset_625    48.7 dB-Hz, offset 5/8           40980     0.76    0.37    5563    0.80    490
chain_48dbhz_offset_750    48.7 dB-Hz, offset 3/4           65556     0.51    0.67    5720    0.92    492
chain_48dbhz_offset_875    48.7 dB-Hz, offset 7/8           49172     1.31    1.32    5574    0.29    429
chain_48dbhz               48.7 dB-Hz, offset 0.3           49172     2.40    0.96    5631    0.31    462
chain_48dbhz_offset_400    48.7 dB-Hz, offset 0.4           81940     0.99    0.90    6195    0.32    428
========================== ================================ ========= ======= ======= ======= ======= =========

``coast`` (known issue) runs at 60 dB-Hz with the strong-signal settings and a
stimulus 3e-5 off the programmed rate, and removes the signal in DATA_VALID for
2000 half-symbols before a fast PN_VERIFY. After a coast of 8000 half-symbols
the mean strobe error of the last 64 strobes was 12.11 samples, against 11.57
for a coast at the programmed rate and the 6-sample half width of the middle
window, because the DTTL followed the noise before the fast pass began (3.52
samples with the freeze described under Coasting). ``timing_settled`` rose in
the entry cycle of CODE_PULLIN. After 33,000 half-symbols the settle test
restarted. The DTTL locked and resolved after both.

Errors at 60 ksym/s and 30 ksym/s are in samples of a longer half-symbol (174
and 347 samples), so their limits are larger. Ideal coherent BPSK gives about
264 sign errors in 2000 symbols at 51.3 dB-Hz and 407 at 48.7 dB-Hz.

At 48.7 dB-Hz nine of the ten runs pass every check, and the DTTL locks and
resolves the ambiguity in all ten. In ``chain_48dbhz_offset_375`` the
noncoherent loop holds 1.3 to 1.8 samples off through the hold after settling,
which misses the 1.45-sample limit after pull-in, and the DTTL starts from that
offset and misses it in DATA_VALID as well (1.67 samples). This is the wander
of Settling, which still leaves a single run a failure probability of several
percent. With the former detector the same run passed (1.32 and 1.04 samples),
and offsets 0, 1/8, 3/4 and 7/8 failed, with 1.7 to 2.0 samples after pull-in
or a settled flag that rose 4.1 samples off.

Without the ratio condition of the settle test the design-point loop at gains
17 and 31 declared settled at offset 1/2 while it rested midway between
boundaries, 18 samples off. The 48.7 dB-Hz runs in the table have that
condition, and none of them settled more than 2.4 samples off.

========================== ======================================================================
Test                       Result
========================== ======================================================================
idle_fill                  no resolution over 40 blocks of idle fill, resolved 82 half-symbols
                           after random data starts, resolution and signs held through idle fill
slip_and_restart           a half-symbol slip drops the resolution after 80 half-symbols (the
                           bound is 1.5 ``ambig_len`` + 4 = 100), it returns with the right parity
                           128 half-symbols later, and a DTTL restart clears lock and resolution
slip_51dbhz                as slip_and_restart at 51.3 dB-Hz with its column, dropped after 1136
                           half-symbols (bound 1540), resolved again 2048 later, 65 sign errors
                           in 1000 symbols after it, lock and resolution 2116 after a restart
reset_in_data              outputs quiet during reset in DATA_VALID, lock and correct symbols after
no_transition              asserted 510 half-symbols into CODE_PULLIN on a carrier without data, held in
                           CARRIER_SWEEP, cleared below CODE_PULLIN
signal_loss                signal removed in DATA_VALID, lock drops after 304 half-symbols (the bound
                           is 4 x 2^lock_shift = 1024), stays low for 97% of the next 1024, and
                           returns 111 half-symbols after the signal does
========================== ======================================================================

Without the half-block check the two slip runs drop the resolution after 112
and 1648 half-symbols, which fails both bounds.

Symbol errors at 51.3 dB-Hz
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ser_51dbhz`` runs the register reset values at 51.3 dB-Hz with the carrier
removed exactly. After pull-in and resolution it lets 1,000 symbols pass in
DATA_VALID and then counts 60,000. The hard decision is the sign bit of the
soft symbol. An ideal receiver in the testbench integrates the same samples
over the true half-symbols, shares a straddling sample by its fractions, and
decides on the difference of the halves. We take the loss against it from the
two error rates and its 95 % interval from the symbols that only one of the two
decided wrongly, which gives a standard deviation of about 0.02 dB over 60,000
symbols. The rms timing error is the rms strobe error less the 1/12 sample² of
sampling. The test fails above 1 % of a symbol rms timing error or 0.1 dB of
loss.

The other rows are runs of the testbench with ``+test=ser`` and the overrides
shown (plusargs ``+symbols``, ``+seed``, ``+phase_jitter`` in degrees,
``+amplitude``, ``+dttl_kp`` and ``+dttl_ki``). The phase jitter is a first-order low-pass process of 500 Hz bandwidth on the carrier
phase, which the ideal receiver sees as well. The chain scale is a prompt of
233 signal and 2047 noise rms per sample, as the chain delivers it at
51.3 dB-Hz, against 2048 and 18,000 otherwise.

====================================== ============ ========= ========= ==========================
Run                                    Timing error Design    Ideal     Loss against the ideal
                                       rms (samp.)  errors    errors    receiver, dB (95 %)
====================================== ============ ========= ========= ==========================
``ser_51dbhz``                         0.32         8106      8024      0.050 (0.010 to 0.090)
``ser_51dbhz``, phase jitter 6° rms    0.30         8344      8284      0.036 (-0.004 to 0.076)
20,000 symbols, seed 91                0.38         2710      2702      0.015 (-0.059 to 0.088)
20,000, seed 91, phase jitter 15° rms  0.39         2976      2905      0.128 (0.053 to 0.202)
20,000, seed 91, chain scale           0.48         2743      2684      0.107 (0.029 to 0.185)
20,000, seed 91, DTTL shifts 6 and 19  0.62         2781      2714      0.121 (0.042 to 0.201)
20,000, seed 91, DTTL shifts 4 and 15  1.27         2881      2726      0.280 (0.184 to 0.376)
====================================== ============ ========= ========= ==========================

Symbol timing therefore costs about 0.05 dB at 51.3 dB-Hz with the reset
values, which is about what the integer-sample windows and 0.3 to 0.5 % of a
symbol of rms timing error give together. With 6° rms of phase jitter the loss
is unchanged. The 20,000-symbol runs with 15° of jitter and at the chain scale
lose 0.13 and 0.11 dB. Each is a single run within about two standard
deviations of 0.05 dB, and we have not repeated them. At the testbench scale
without jitter both receivers lose a further 0.06 to 0.12 dB against coherent
BPSK, because the 16-bit prompt clips the testbench noise at 1.8 standard
deviations.

The bound checker ``apd_symsync_checker`` asserts the strobe spacing in every
state, between ``2^32 / (1.25 hsym_rate)`` samples and
``(2^32 + 2 quarter) / (0.75 hsym_rate)`` samples plus two, while the rate is in
the supported range and unchanged since the previous strobe. It also asserts
the strobe position in the slot, the alternation of ``second`` while resolved,
exactly one symbol 8 cycles after each second-half strobe in DATA_VALID and
none otherwise, the symmetric saturation, and the states in which each level
may be asserted.
