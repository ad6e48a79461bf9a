Code tracking loop
==================

``apd_dll`` keeps the replica aligned with the received code from code
pull-in on. Dedicated early and late complex correlators integrate the
baseband sample against the early and late chips over each half-symbol. A
normalized early-minus-late power discriminator feeds a second-order loop
filter whose output is a code-rate offset for the code NCO. The loop is wide
and unaided during pull-in and the carrier sweep, and wider still for the
first 151 ms after the off mode. Once the carrier is tracked it is
carrier-aided, and it narrows in steps after a hold. The discriminator
and the loop filter run once per half-symbol, at least 770 cycles apart at
216 ksym/s, so they are sequential and share one adder and one divider.

==================  ====================================================
Module              Contents
==================  ====================================================
``apd_dll``         mode decode, configuration, status, update timing
``apd_dll_corr``    early and late correlators, 48-sample cut, powers
``apd_dll_disc``    normalizing shift-subtract divider
``apd_dll_filter``  loop filter, gears, aiding, handover load, settle detector
``apd_dll_pkg``     local types and constants
==================  ====================================================

Ports
-----

============================  ===  ====================  ==============================================
Port                          Dir  Type                  Meaning
============================  ===  ====================  ==============================================
``clk``                       in   logic                 333.33 MHz clock
``rst_n``                     in   logic                 asynchronous reset, active low
``codegen_dll_replica``       in   ``replica_t``         baseband sample with early and late chips
``symsync_dll_hsym``          in   ``hsym_t``            half-symbol end strobe
``hostif_dll_cfg``            in   ``dll_cfg_t``         configuration
``acq_dll_handover``          in   ``code_rate_t``       closed code rate, pulse with the verify pass
``supervisor_dll_ctrl``       in   ``sup_ctrl_t``        receive state
``carrier_dll_doppler``       in   signed 32             carrier Doppler word
``dll_codegen_loop``          out  signed 36             loop output, 2^-48 half-chip per sample
``dll_codegen_aid``           out  signed 36             aiding term, same unit
``dll_supervisor_settled``    out  logic                 level, the loop has settled
``dll_hostif_status``         out  ``dll_status_t``      last discriminator and integrator
============================  ===  ====================  ==============================================

Configuration
-------------

==================  ====  ===========================================================
Field               Bits  Meaning
==================  ====  ===========================================================
``pull_kp_shift``   5     proportional gain in pull-in, 2^shift in 2^-60 units
``pull_ki_shift``   5     integral gain in pull-in
``track_kp_shift``  5     proportional gain in track
``track_ki_shift``  5     integral gain in track
``pull_wide``       2     wide gears at the start of pull-in, 0 for none
``settle_len``      8     updates below the threshold before ``settled``, 0 acts as 1
``settle_thresh``   16    threshold on the smoothed discriminator, 2^-15 units
``aid_ratio``       24    Rc / f_RF in 2^-29 units, unsigned
``corr_shift``      4     right shift of the coherent sums before squaring
==================  ====  ===========================================================

All fields are run-time fields. Every field is read when it is used, so a gain
change takes effect at the next update.

Modes
-----

The mode follows the receive state.

=====================================  ==========  ====================================================
State                                  Mode        Behaviour
=====================================  ==========  ====================================================
IDLE to PN_VERIFY                      off         all cleared, outputs zero until a handover
CODE_PULLIN to CARRIER_VERIFY          pull        48-sample cut, pull gains, no aiding
CARRIER_TRACK to DATA_VALID            track       full half-symbol, aided, track gains after the hold
=====================================  ==========  ====================================================

In the off mode the correlators, powers, integrator, aiding state, settle
detector and outputs are held at zero, from the cycle after the state is seen.
An update still in progress is dropped. The exception is the handover below,
which loads the integrator before pull-in starts.

Handover
~~~~~~~~

Acquisition closes the code rate in verify and hands it to the loop with the
verify pass (``acq_dll_handover.valid`` for one cycle, ``rate`` in the unit of
the code NCO, 2^-48 half-chip per sample). From that cycle until the next
PN_SEARCH it drives its bin to zero, so the loop carries the whole measured
rate in its integrator.

* A handover in a cycle whose state is PN_VERIFY sets ``I = rate * 2^12``,
  ``dll_codegen_loop = rate`` and ``dll_codegen_aid = 0`` at the end of that
  cycle, and clears the rest as the off mode does.
* Both values hold for as long as the state stays PN_VERIFY. The first state
  after it is CODE_PULLIN, whose first update starts from them.
* Any other state clears the held rate, and a handover outside PN_VERIFY is
  ignored (the checker reports it).

The code rate is therefore continuous across the handover, since the bin
falls by the amount that the loop output rises, in the same cycle. In a full
pass the rate is the bin of the last verify dwells plus the drift that verify
measured. In a fast pass it is the coasting rate of the code generator plus
that drift (Fast reacquisition).

Correlators
-----------

Sample flow
~~~~~~~~~~~

Every replica with ``valid`` set and ``slewing`` clear, in a cycle whose state
is pull or track, is correlated. A chip bit b stands for v = 1 - 2b.

* ``E.re += v_early * sample.re`` and ``E.im += v_early * sample.im``
* ``L.re += v_late * sample.re`` and ``L.im += v_late * sample.im``

The four coherent sums are 24 bits signed and saturate at -2^23 and 2^23 - 1
after every addition. Samples with ``slewing`` set are not counted at all.

Pieces
~~~~~~

The coherent sums are emptied into the power stage in pieces.

* In pull mode (state of the sample's ``valid`` cycle), the piece ends after
  the 48th correlated sample since the piece began. This cut keeps a residual
  carrier of up to 120 kHz from nulling the arms at low symbol rates.
* A ``symsync_dll_hsym`` strobe ends the piece and the half-symbol. A strobe in
  the same cycle as a replica takes that sample into the piece first.

A piece ends with its last sample in it, and the next sample starts a new
piece from zero. After a change from track to pull mode, the first pull-mode
sample that finds 48 or more samples in the piece ends it. A half-symbol that ends right after a cut ends with an empty
piece, which adds nothing. At 216 ksym/s a half-symbol is 48.2 samples, so
most half-symbols hold one piece of 48 samples and one of 0 or 1 sample.

Powers
~~~~~~

Each of the four sums x of a piece is requantized and squared.

* ``y = clamp(x >>> corr_shift, -32768, 32767)``, where ``>>>`` is an
  arithmetic shift (floor)
* ``PE += yE.re^2 + yE.im^2`` and ``PL += yL.re^2 + yL.im^2``

``PE`` and ``PL`` are 40 bits unsigned and saturate at 2^40 - 1. They hold the
noncoherent sum over the pieces of one half-symbol.

Update timing
-------------

Let u be the cycle in which ``symsync_dll_hsym.valid`` is high. In cycle
u + 8 the half-symbol is closed. ``PE`` and ``PL`` are taken and cleared, and
the mode and ``carrier_dll_doppler`` are read for the update. The outputs
``dll_codegen_loop`` and ``dll_codegen_aid`` and the status take their new
values at the end of cycle u + 100, so they are first seen in cycle u + 101.
The settle flag follows one cycle later. A strobe while the state is in the
off mode does nothing. Strobes must be at least 96 cycles apart. A half-symbol
that closes while the previous update is still running is dropped, and the
checker reports it.

Discriminator
-------------

The discriminator D is (PE - PL) / (PE + PL) in 16 bits signed, 2^-15 units.
The shift-subtract unit forms it as follows.

#. ``s = PE + PL`` (41 bits) and ``d = PE - PL``. If s is 0, D = 0.
#. z is the number of leading zeros of s in 41 bits. ``S = (s << z)[40:24]``
   and ``M = (|d| << z)[40:24]``, both 17 bits.
#. ``Q = floor(M * 2^15 / S)`` by 16 steps of restoring division.
#. ``D = sign(d) * min(Q, 32767)``.

D is positive when the early arm is stronger, that is when the replica is
late, and the loop then raises the code rate. With rectangular chips, half-chip
spacing and a half-symbol signal-to-noise ratio rho = C Th / N0, the mean
slope near zero error is about

* ``Kd = 4 rho / (rho + 4)`` per chip, or ``2 rho / (rho + 4)`` per
  half-chip.

The normalization by the total power makes the slope follow the
signal-to-noise ratio. At 51.3 dB-Hz and 216 ksym/s (rho = 0.312) it is 0.145
per half-chip, 14 times below its high-SNR value.

Loop filter
-----------

The integrator I is 48 bits signed in units of 2^-60 half-chip per sample. Its
top 36 bits are the code rate in the unit of the NCO, 2^-48 half-chip per
sample, and the 12 bits below keep small integral steps from being lost. For
update k with discriminator D, and with kp and ki the shifts of the current
mode,

* ``I[k] = sat48(I[k-1] + F[k] + D * 2^ki)``
* ``loop[k] = sat36(floor((I[k] + D * 2^kp) / 2^12))``

where F[k] is the aiding fold (below) and sat48 and sat36 clamp to the signed
range of that width. The proportional term is not stored. The filter is a
type-2 loop in code phase. With N samples per half-symbol and Th the
half-symbol time, its coefficients per update are

* ``K1 = N Kd 2^(kp - 60)`` and ``K2 = N Kd 2^(ki - 60)``,

with Kd in 2^-15 units per half-chip, which gives ``wn = sqrt(K2) / Th`` and
``zeta = K1 / (2 sqrt(K2))``.

Wide start
~~~~~~~~~~

At 48.3 dB-Hz the search can detect the signal in the code-rate bin next to
the right one, because a slip of about 0.6 chip per dwell still crosses the
threshold. The loop then starts 17 to 21 chip/s and up to 0.6 chip off. With
the pull gains the proportional term holds only about 6 chip/s at that C/N0
(Settings at the design point), and the integrator is far too slow to help.
Every pull-in therefore starts with W = ``pull_wide`` gears above the pull
gains, widest first. Gear w has 2^w times the K1 and 2^(2w - 1) times the K2
of the pull gains, so every wide gear has sqrt(2) times their damping (0.68 at
48.3 dB-Hz), and a step from one wide gear to the next halves wn at constant
zeta.

Let c be the number of updates made since the last off mode, and ``n = clamp(pull_kp_shift - pull_ki_shift + 2, 0,
20)``, so that H = 2^n (Narrowing). With W > 0:

* The wide start is made of the updates with c < H.
* Such an update uses gear ``w = W - b``, where b is the number of bits of
  ``floor(c / 2^s)`` (0 for 0) and ``s = max(n + 1 - W, 0)``.
* Gear w uses ``kp = pull_kp_shift + w`` and
  ``ki = min(pull_ki_shift + 2 w - 1, 34)``.

When n + 1 >= W, gear 1 takes the second half of the wide start, gear 2 the
quarter before it, and so on, and the widest gear takes the first
2^(n + 1 - W) updates. The rule is the same in pull and track mode. The shifts
may pass the 5-bit register range. The integral shift stops at 34 because
D 2^34 plus the integrator still fits the 52-bit adder, and a gear that
reaches the limit has more damping. W = 0 gives the loop without a wide start.

At the design gains and W = 3 the gears are (32, 20) for 38 ms, (31, 18) for
38 ms and (30, 16) for 76 ms. At 48.3 dB-Hz the widest gear lasts about four
of its time constants 1 / (zeta wn) and the others about two. A step that
halves wn turns the rate noise held in the integrator into a code error of
about twice the jitter of the gear before. The last step, into the pull gains,
lowers wn by sqrt(2) only, because the pull gains are less damped.

Narrowing
~~~~~~~~~

Right after pull-in the loop still carries part of the rate error in its
proportional term, and the integrator takes that share over slowly. The share
decays with the slower of two time constants: 2 / K1 updates while the loop is
underdamped, and 2^(pull_kp_shift - pull_ki_shift) updates once a strong
signal overdamps it. At the design gains both are close to 16,400 updates
(38 ms) from 51.3 dB-Hz up. The track gains divide K1 by 8, so a share that is
still there when the loop narrows needs eight times the phase error, and the
narrow integrator takes 2^18 updates to remove it. The share cannot be
measured in time either, because a mean of D good to 0.1 chip/s of
proportional rate takes about 10^6 updates at 51.3 dB-Hz.

The integrator also carries rate noise of its own, roughly the phase jitter
times wn, or 0.5 to 1 chip/s rms with the pull gains at 51.3 dB-Hz. A single step to the track gains, whose wn
is 11 times lower, turns that noise into a code error of about 0.1 chip that
lasts for several hundred ms. We therefore hold the pull gains first and then
narrow in gears that halve K1 and quarter K2, which keeps zeta, so that each
gear starts from rate noise that its own bandwidth can follow.

* ``H = 2^clamp(pull_kp_shift - pull_ki_shift + 2, 0, 20)`` updates, four
  time constants of the pull-in loop.
* After the wide start, every update in pull mode and every update in track
  mode with c < 2H (c < H when W = 0) uses the pull gains.
* The other track updates are counted by a ladder count L, which starts at 0
  and is cleared by every pull update and by the off mode. An update with L
  earlier counted updates uses gear ``g = floor(log2(floor(L / H) + 2))``.
* Gear g uses ``kp = pull_kp_shift - g`` while that is above
  ``track_kp_shift`` and ``track_kp_shift`` after, and
  ``ki = pull_ki_shift - 2 g`` while that is above ``track_ki_shift`` and
  ``track_ki_shift`` after.

Gear g therefore lasts 2^g H updates, which is four time constants of that
gear. At the design gains H is 65,536 updates (151 ms at 216 ksym/s), and the
gears are (28, 13), (27, 11), (26, 9) and then the track gains (26, 8), which
are reached 2.27 s after the end of the wide start, or 2.42 s after pull-in.
Of a share present when the hold begins, about 3% is left at 51.3 dB-Hz when
the first gear starts, 2% at higher C/N0 and 17% at
48.3 dB-Hz, where the carrier sweep usually takes longer than the hold. At
other symbol rates H follows the integral shift and stays near 150 to 200 ms.
The count c is cleared only in the off mode, so after a carrier loss and
relock the ladder starts again from gear 1, and no second wide start is made.
The gains and ``aid_ratio`` of an update are taken at its close. Aiding
engages and folds by mode, as described below, whatever the gear.

Aiding
~~~~~~

Aiding follows the carrier Doppler word w (2^-32 cycle per clock, 0.0776 Hz).
A single word carries the proportional term of the carrier loop, about 2 kHz
rms at 48.7 dB-Hz in pull-in, so the filter uses an average of the word for
both the reference and the aiding term. Let w[k] be the word read for update k.

* ``M[k] = M[k-1] + w[k] - floor(M[k-1] / 256)``, 41 bits signed, and
  ``wm[k] = floor(M[k] / 256)``. The first update after the off mode sets
  ``M = w * 256``.
* The first update in track mode engages aiding. It stores ``w_ref = wm[k]``
  and sets ``aid[k] = 0``, so the code rate has no step.
* Every later update in track mode sets
  ``aid[k] = sat36(floor(aid_ratio * (wm[k] - w_ref) / 2^8))``.
* The first update in pull mode after aiding was engaged disengages it. It adds
  ``F[k] = aid[k-1] * 2^12`` to the integrator in the same update and sets
  ``aid[k] = 0``.
* F[k] is 0 in every other update.

The average has a time constant of 256 updates (0.59 ms at 216 ksym/s). It
leaves about 90 Hz rms of the 2 kHz (0.13 chip/s at the design point) and lags
a 500 Hz/s ramp by 0.3 Hz. The average runs in pull mode as well, because the
reference must come from words of a locked carrier loop. The shortest carrier
verify dump (1024 half-symbols) is four time constants, which brings the lag
left over from the sweep below 6 Hz at engagement.

Between updates ``dll_codegen_aid`` holds its value, so a fold uses the last
aided value, not a word that the resumed sweep has already moved. The
total offset ``loop + aid`` therefore changes at both switches only by the
loop filter terms of that update. The product of the 33-bit word difference and
the 24-bit ratio is formed by a sequential shift-add multiplier.

A word step of one LSB moves the code rate by Rc / f_RF x 2^21 in 2^-48 units,
and ``aid_ratio`` = Rc / f_RF x 2^29 gives exactly that after the shift by 8.

Settle detector
---------------

A single discriminator is noise-dominated at the design point (a uniform-like
spread with an rms near 0.58), so the detector works on a smoothed value.

* ``A[k] = A[k-1] + D - floor(A[k-1] / 64)``, 23 bits signed, starting at 0
  at pull-in.
* The update counts as quiet when ``|floor(A[k] / 64)| < settle_thresh``.
* ``settle_count`` counts consecutive quiet updates, saturating at 255, and a
  loud update clears it.
* ``dll_supervisor_settled`` is high while ``settle_count >= max(settle_len, 1)`` and
  the mode is not off.

The smoothing has a time constant of 64 updates (148 µs at 216 ksym/s), which
brings the rms near 0.05 at the design point. Note that a normalized
discriminator also averages to zero when the code is lost, so this flag says
that the loop transient has ended. Loss of the code is detected by the
acquisition hold-in.

Fast reacquisition
------------------

In a fast pass the supervisor returns to PN_VERIFY with ``fast_reacq`` set,
and the code generator coasts at its smoothed total rate (doc/codegen.rst).
The loop is off during the coast, so its outputs are zero and the code NCO
does not read them. The fast verify ends with a handover like a full pass,
whose rate is the coasting rate plus the residual drift that verify measured.
CODE_PULLIN then starts from that integrator. Aiding restarts from zero, the
first update primes the Doppler average again, and the first track update
engages aiding with a new reference. A fast verify that fails enters
PN_SEARCH, whose off mode clears everything. The wide start, the hold and the
ladder count again from the start of pull-in, because the phase pull-in after
the verify slew can leave a rate excursion of its own.

Before the handover the loop took its coast rate from its own integrator plus
the last aiding term. That rate left out the bin and the proportional term,
and at the top level it could be tens of chip/s out of date after minutes of
aided track. The coast now uses the mean of the whole applied rate, which
freezes at the first missed lock.

Status
------

==================  ====  ==========================================
Field               Bits  Meaning
==================  ====  ==========================================
``discriminator``   16    D of the latest update
``integrator``      36    ``I[47:12]`` after the latest update
==================  ====  ==========================================

Fixed-point formats
-------------------

=====================  ===========  ==============================  ==========
Quantity               Width        Unit                            Overflow
=====================  ===========  ==============================  ==========
coherent sums          24 signed    baseband LSB                    saturates
requantized sums y     16 signed    2^corr_shift LSB                clamped
``PE``, ``PL``         40 unsigned  2^(2 corr_shift) LSB^2          saturates
D                      16 signed    2^-15                           clamped
I                      48 signed    2^-60 half-chip per sample      saturates
``loop``, ``aid``      36 signed    2^-48 half-chip per sample      saturates
A                      23 signed    2^-21                           cannot
M                      41 signed    2^-40 cycle per clock           cannot
=====================  ===========  ==============================  ==========

Quantization budget
~~~~~~~~~~~~~~~~~~~

* The coherent sums are exact. With ``corr_shift`` = 0 the requantization is
  exact too. Otherwise the rule below puts the noise in y between 2^11 and 2^12
  LSB rms, so the floor adds noise 77 dB below it, and the clamp sits at least
  18 dB above it.
* The powers are exact. The normalization keeps 17 significant bits, and the
  quotient is floored, so D is within 3 LSB (1e-4) of the exact ratio, against a
  noise of about 0.58 per update.
* The integrator keeps 12 bits below the output LSB, so the smallest integral
  step at the design point (2^ki x 2^-60 with ki = 8) is kept whole. The output
  floor to 2^-48 half-chip per sample (3.7e-8 chip/s) is removed by the
  integrator.
* ``aid_ratio`` resolves Rc / f_RF to 2^-29, a relative error below 2e-6 at
  the design point, which the integrator also removes.

Timing and area
---------------

The loop filter adds 52-bit operands as two 26-bit halves with a registered
carry, and the aiding product is a shift-add over 24 cycles, because an update
has at least 770 cycles. We synthesized the unit alone in the ASAP7 flow at
the slow corner with 30% of the period as input and output delay. Before
placement the worst setup slack is +1.0 ns at 3.0 ns, on the saturating add of
the correlators, and the unit has about 9,700 cells. Layout was not run.
These figures predate the wide start, which adds a comparator, a shifter and
a gain multiplexer ahead of the gain registers. The unit was not synthesized
again.

Settings at the design point
----------------------------

The design point is 216 ksym/s (N = 48.2 samples, Th = 2.315 µs), 3.08 Mchip/s
and an S-band carrier of 2.1 GHz. The values below are the register reset
state, and the strong-signal option uses the same values. The gains are set for
51.3 dB-Hz (Kd = 0.145 per half-chip, 4748 in 2^-15 units). They scale with Kd,
so the bandwidths halve at the 48.3 dB-Hz acquisition point (9 Hz in pull-in,
1 Hz in track) and grow about fivefold at 60 dB-Hz.

==================  =============  ==============================================================
Field               Design point   Formula or reason
==================  =============  ==============================================================
``pull_kp_shift``   29             K1 = 1.07e-4, with ki below BL = 18 Hz and zeta = 0.66
``pull_ki_shift``   15             K2 = 6.5e-9
``track_kp_shift``  26             K1 = 1.33e-5, with ki below BL = 1.9 Hz and zeta = 0.94
``track_ki_shift``  8              K2 = 5.1e-11
``pull_wide``       3              pull-in range at 48.3 dB-Hz (below)
``settle_len``      64             updates, 148 µs
``settle_thresh``   4096           0.125, about 2.4 times the smoothed noise rms
``aid_ratio``       787411         round(Rc / f_RF x 2^29) = round(3.08e6 / 2.1e9 x 2^29)
``corr_shift``      0              smallest shift with sigma sqrt(48) / 2^shift below 2^12
==================  =============  ==============================================================

The baseband noise is about 401 LSB rms per rail with the AGC at its design
reference, so a 48-sample sum has a noise of 2778 LSB rms and needs no shift.
In general ``corr_shift`` is the smallest value with sigma sqrt(N) below
2^(12 + corr_shift), where N is the longest piece (48 before carrier lock, the
half-symbol after). Each step covers 6 dB of level or a factor of 4 in N.

At another symbol rate the proportional shifts stay, because K1 / Th does not
depend on N. The integral shifts grow by log2(N / 48.2) rounded, since K2 /
Th^2 falls with N (at 10 ksym/s, ``pull_ki_shift`` = 19).

The pull-in loop follows 500 Hz/s of Doppler rate (0.73 chip/s^2 of code
Doppler rate at 3.08 Mchip/s) with a steady error of 6e-4 chip.

Wide start at the design point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The integrator of the pull gains takes a rate up far too slowly to help
pull-in, so without a wide start the proportional term alone must hold the
code rate error left by the acquisition bin. It can do so within about half a
half-chip of phase error, which is ``0.5 K1 / N`` half-chip per sample, or
about 6 chip/s at 48.3 dB-Hz, 12 chip/s at 51.3 dB-Hz and 60 chip/s at
60 dB-Hz. The design-point dwell (15,000 segments) leaves at most 7.2 chip/s
in the right bin, but a detection in the next bin leaves up to 21 chip/s
(one and a half bin steps of 14 chip/s).

The table gives the first gear of each W at the design gains, computed for the
linear loop with a discriminator noise of 0.58 per update. The range is that
of the proportional term as above. The peak error is that of the linear loop
for a 21 chip/s step at 48.3 dB-Hz. The jitter is
``(0.58 / Kd) sqrt(2 BL Th)`` in the first gear.

===  ==============================  ===========  ==========  ==========  ==============================
W    Gears (kp, ki), length          BL, 48.3     Range,      Peak        Jitter at 48.3, 51.3, 60 dB-Hz
                                     dB-Hz        48.3 dB-Hz  error
===  ==============================  ===========  ==========  ==========  ==============================
0    none                            13 Hz        6 chip/s    0.47 chip   0.029, 0.018, 0.007 chip
1    (30, 16) 151 ms                 19 Hz        12 chip/s   0.28 chip   0.036, 0.023, 0.009 chip
2    (31, 18) 76 ms,                 37 Hz        24 chip/s   0.14 chip   0.050, 0.033, 0.013 chip
     (30, 16) 76 ms
3    (32, 20) 38 ms,                 74 Hz        48 chip/s   0.07 chip   0.071, 0.047, 0.019 chip
     (31, 18) 38 ms, (30, 16) 76 ms
===  ==============================  ===========  ==========  ==========  ==============================

The linear figures would allow W = 2, but the start is not linear. It begins up to
0.6 chip off, near the edge of the discriminator, and each gear step leaves a
code error of about twice the jitter of the gear before. We therefore chose
W = 3 from runs of the dll_smoke bench (below). The cost is a wider loop for
151 ms after every pull-in. At 51.3 dB-Hz the jitter of the three gears
(0.047, 0.033 and 0.023 chip) corresponds to a prompt loss of roughly 0.33,
0.23 and 0.16 dB, against 0.13 dB with the pull gains. A symbol-error count 16 to 40 ms after pull-in,
inside the wide start, lost 0.525 dB at 3.08 Mchip/s with the reset values and
0.389 dB with ``pull_wide`` = 0 written before the enable, on the same samples.
The top-level symbol-error tests therefore count from 185 ms after the level
step, after the wide start.

Wide start with the handover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verify now closes the code rate, so pull-in starts a few chip/s off instead of
up to 21 chip/s, with the prompt within a quarter chip. We measured whether the
wide start is still needed on the tracking-subsystem bench (``dv/tb/track``) at
48.3 dB-Hz, 13 kHz and 500 Hz/s, with the reset values and the design-point
sweep, from CODE_PULLIN on seed 21. The start rate was 3 and 6 chip/s off, and
the replica a quarter chip off in the direction in which the rate error widens
the phase error. The runs with W = 0 had ``pull_wide`` = 0 written over the
reset values. These eight runs gave the start rate through the bin with the
integrator at zero, which the loop cannot tell from a handover (both put the
same total rate on the code NCO and the loop filter sees only D). The loss is
that of the prompt of rectangular chips, from the mean error of each 30 ms
window, which is close to a hold-in dwell of 36 ms.

=====================  ===  ================================  =============
Start                  W    Loss in the first three windows   Worst window
=====================  ===  ================================  =============
-3 chip/s, 0.25 late   3    0.79, 0.37, 0.39 dB               0.94 dB
-3 chip/s, 0.25 late   0    2.44, 1.62, 0.71 dB               2.44 dB
-6 chip/s, 0.25 late   3    1.09, 0.36, 0.61 dB               1.09 dB
-6 chip/s, 0.25 late   0    2.90, 2.59, 1.56 dB               2.90 dB
+3 chip/s, 0.25 early  3    1.34, 0.83, 0.93 dB               1.34 dB
+3 chip/s, 0.25 early  0    2.29, 1.87, 1.13 dB               2.29 dB
+6 chip/s, 0.25 early  3    1.44, 0.72, 0.80 dB               1.44 dB
+6 chip/s, 0.25 early  0    2.85, 3.02, 2.51 dB               3.02 dB
=====================  ===  ================================  =============

The pull gains take 60 to 90 ms to remove a quarter chip at 48.3 dB-Hz, and at
6 chip/s the error first grows to 0.30 chip, because their proportional term
holds only about 6 chip/s. The prompt then stays 2.3 to 3.0 dB down for one to
three hold-in dwells, against the 1.8 dB at which a dwell misses with a
probability of about 0.14, so two misses in a row are likely. With the wide
start the worst window lost 0.9 to 1.4 dB. Every run reached CARRIER_TRACK. We
therefore keep the wide start with W = 3, and the register field stays. The
tests ``track.track_pullin_handover_late`` and ``_early`` run the 6 chip/s
cases through the handover port with the reset values. Both pass, with the
worst 10 ms mean code error 0.170 chip (late) and 0.138 chip (early) in the
first 30 ms and below 0.2 chip after it.

Verification notes
------------------

The bound checker ``dv/checkers/apd_dll_checker.sv`` recomputes each update from
D, the Doppler word, the mode, the gains and ``aid_ratio`` with its own
arithmetic and checks both outputs and the integrator. Like the filter, it takes
the gains and the ratio at the close. At aiding engagement and at each fold two
concurrent assertions check that ``loop + aid`` moved by no more than the
loop-filter terms of that update and that the aiding term is zero. It keeps
its own counts for the wide start, the hold and the gears. It checks that
both outputs are
zero whenever the mode has been off for a cycle unless a handover is held, that
after a handover the loop output is the handed-over rate and the aiding term is
zero, that a handover arrives only in PN_VERIFY,
that the discriminator is done before every commit, that no half-symbol closes
while an update runs, and that no piece reaches the power stage while it is
busy.

The top-level test ``top_link.link_aid_ratio_apply`` applies ``aid_ratio`` 120
times in DATA_VALID at 70 dB-Hz, alternating between 779537 and 795285 at 200
to 2,000 cycles apart, so that some applies fall between the close and the
commit of an update.

The testbench ``dv/tb/dll_smoke`` closes the loop through ``apd_codegen``. It
builds a Bi-phase-L, Gold-coded baseband with rectangular chips and white noise
at 401 LSB rms per rail, runs the hardware from CODE_PULLIN on with the design
gains, and drives the Doppler word as a locked carrier loop would. The word
follows the signal from CARRIER_VERIFY on, which the bench enters 2.5 ms
before CARRIER_TRACK, and it can carry white noise that changes once per
half-symbol (``+word_noise``, Hz rms) in place of the carrier loop's
proportional term. Every pass ends PN_VERIFY with a handover of the bin, which
the bench then drops to zero as acquisition does. A fast pass (``+fast_at``)
enters PN_VERIFY with ``fast_reacq`` and ``coast`` set, removes the signal for
the coast, hands over the coasting rate and then runs CODE_PULLIN,
CARRIER_VERIFY and CARRIER_TRACK again. The locks count as held from
CODE_PULLIN on outside the coast. The bench keeps its own mean of the offsets
it applied with the locks held and checks that every coast sample runs at
exactly that mean, and that the first sample after each handover runs at
exactly the handed-over rate. Every replica sample is compared with a C++ model of the
code NCO, the chips and the shaped value, and every discriminator with a C++ model of the correlators and
the divider. It also checks that the loop output changes only 101 cycles after
a strobe. The code error is the received code position minus the replica
position.

====================  ===============================================  ==========================  ==================
Test                  Condition                                        Code error, last part       Rate, true
====================  ===============================================  ==========================  ==================
pullin_55             55 dB-Hz, 10 kHz, no bin, 0.25 chip start        mean 0.006, rms 0.015 chip  13.39, 14.67 chip/s
cut_10k               10 ksym/s, 30 kHz residual carrier, ki = 19      mean 0.014, rms 0.026       14.44, 14.67
aided_ramp            500 Hz/s, track at 50 ms, carrier loss at 80 ms  mean -0.026, rms 0.028      30.51, 29.41
aid_noisy_word        word noise 2 kHz rms, track at 30 ms             mean 0.006, rms 0.023       1.58, 1.54
aid_pullin_residual   bin 2 chip/s off, track at 30 ms, 0.3 s, W = 0   mean -0.002, rms 0.006      1.50, 1.64
fast_reacq            fast pass with a 2 ms coast at 60 ms             mean 0.031, rms 0.044       1.09, 1.55
pn_loss               PN loss in track                                 outputs zero from the loss
pullin_5m             5 Mchip/s, -20 kHz                               mean -0.003, rms 0.021      -47.80, -47.62
pullin_500k           0.5 Mchip/s, 54.7 dB-Hz, 30 kHz                  mean 0.007, rms 0.014       9.03, 7.14
pullin_5m_single_bin  5 Mchip/s, 60 dB-Hz, 60 kHz, no bin              mean -0.002, rms 0.011      142.69, 142.86
pullin_48dbhz_late    48.3 dB-Hz, 21 chip/s off, 0.6 chip late         mean 0.023, rms 0.024       18.43, 19.28
pullin_48dbhz_early   48.3 dB-Hz, 21 chip/s off, 0.6 chip early        mean -0.013, rms 0.014      19.29, 19.28
====================  ===============================================  ==========================  ==================

Except for aid_pullin_residual, the last part of each run falls inside the
wide start, so the errors are larger than those of the pull gains alone. Before
the wide start, pullin_55 had an rms of 0.005 chip and fast_reacq 0.022 chip.

The unit bench ``dv/tb/dll`` compares the outputs and the settle flag with a
C++ model in every cycle, and its ``settle_len_zero`` case checks that a
``settle_len`` of 0 acts as 1. Its ``gear_hold`` case uses pull gains (24, 21)
and track gains (21, 15) without a wide start, so that the hold (32 updates),
gears (23, 19) and (22, 17), the track gains and a restart of the ladder after
a carrier loss fall within 420,000 cycles. Its ``wide_start`` case runs the
same gains with ``pull_wide`` = 3, so the gears (27, 27), (26, 25) and
(25, 23) last 8, 16 and 32 updates. Track begins inside the wide start, and a
fast pass and a return to the off mode each start it again. Its
``wide_clamp`` case has pull gains (31, 29), where both shifts of the widest
gear stop at 34. Both cases check that the model made at least one whole wide
start. Every case ends PN_VERIFY with a handover of its bin and then drops the
bin, and checks that the first sample after the handover runs at exactly the
handed-over rate. Its ``fast_reacq`` case runs a fast pass out of aided track
against the code generator model and hands over the model's coasting rate plus
a residual of 3,000,000 LSB (0.11 chip/s).

In aided_ramp the largest code error within 10 ms of either switch was 0.061
chip, in pn_loss 0.065 chip and in fast_reacq 0.083 chip. In fast_reacq the
coast ran at 1.19 chip/s against a true 1.51 chip/s. The mean behind it covers
the 60 ms since pull-in, most of it in the wide start, whose total rate carries
hundreds of chip/s of noise. The rate step at the handover was 0. All twelve
tests pass with every
checker assertion on. With the aiding reference taken from a single word, aid_noisy_word fails
(mean error 0.13 chip, 1.6 chip/s of rate error on seed 27, and 0.21 chip on
seed 28).

aid_pullin_residual starts 0.3 half-chip off with a bin 2 chip/s off, enters
track after 30 ms and runs into the first gear at 151 ms. It runs with
``+pull_wide=0``, because with the wide start the first gear would begin at
303 ms, after the end of the run. With a single step
to the track gains at 30 ms it failed (mean error -0.069 chip, 2.10 against
1.56 chip/s). fast_reacq drops PN lock in track, coasts for 2 ms without
signal and pulls in again from the handed-over rate.

Pull-in from the neighbouring bin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests ``pullin_48dbhz_late`` and ``pullin_48dbhz_early`` start the loop at
48.3 dB-Hz with the reset values, 13 kHz and 500 Hz/s, a bin 21 chip/s below
the code Doppler and the replica 0.6 chip late or early. They pass when the
mean code error of every 20 ms window after the first stays below 0.25 chip
(``+window_max``) and the last window ends within 0.1 chip. Seed 41 runs in
``make test`` and seeds 42 to 44 in ``make release``.

====  =====  ======================================  ==========================
Seed  Start  Largest window mean after the first     Last window (0.28 to 0.3 s)
====  =====  ======================================  ==========================
41    late   0.109 chip                              0.023 chip
41    early  0.148                                   -0.013
42    late   0.147                                   0.095
42    early  0.100                                   -0.046
43    late   0.165                                   -0.106 (fails)
43    early  0.110                                   -0.005
44    late   0.091                                   -0.003
44    early  0.156                                   0.030
====  =====  ======================================  ==========================

Every window bound is met. After the wide start the 20 ms means still wander
by about 0.1 chip on the pull gains, whose own damping is 0.48 at this C/N0,
so the bound at 0.3 s was missed by seed 43 on the RTL of this table. With the
present code loop ``pullin_48dbhz_late_43`` passes, with a largest window mean
of 0.214 chip and a last window of -0.093 chip. Two other forms of the rule
were run on the same cases before this one was chosen.

=====================================================  ============  ===============================================
Rule                                                   Runs passing  Failures
=====================================================  ============  ===============================================
``ki = pull_ki_shift + 2 w - 1``, as built             7 of 8        seed 43 late ends at -0.106 chip
``ki = pull_ki_shift + 2 w`` (zeta kept)               6 of 8        seed 42 late ends at 0.111, seed 44 late
                                                                     window 0.270
``ki = pull_ki_shift + 2 w``, gear w for               6 of 7        seed 43 late ends at -0.172, seed 44 late not
2^(n + 1 - w) updates (265 ms)                                       run
=====================================================  ============  ===============================================

With W = 2 and the longer gears of the last row, seed 41 early failed the
window bound (0.296 chip).

With no bin at 5 Mchip/s, 60 dB-Hz and 60 kHz the loop must take up 143 chip/s
(``pullin_5m_single_bin``). With the reset values it passes (table above). With
``+pull_wide=0`` the same run slipped by more than 10 chips (mean error 10.7
chip over the last 30 ms, rate 14.9 chip/s). At the top level the same case
(``top.top_code_dropout_5m``, one bin at 5 Mchip/s and 60 kHz) passes with the
reset values, with DATA_VALID again 39.6 ms into the run after its 10 ms fade.

Code error at the design point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We measured the code error on the dll_smoke bench at 51.3 dB-Hz with the
reset values, aided, with an exact bin, an aligned start and track from
30 ms. The runs take 1.3 s of simulated time, so they are the release runs
``dll_smoke.design_point_3m08`` and ``design_point_5m`` of ``make release``.
The loss is that of the prompt of rectangular chips,
``-20 log10(1 - mean |e|)`` over each 100 ms window.

=================  ===============  ====================
Time after start   Gains            3.08 Mchip/s
=================  ===============  ====================
0 to 0.15 s        wide start       0.40 dB
0.15 to 0.30 s     pull (hold)      0.36 to 0.40 dB
0.30 to 0.61 s     gear 1           0.22 to 0.29 dB
0.61 to 1.21 s     gear 2           0.03 to 0.21 dB
1.21 to 1.3 s      gear 3           0.04 dB
=================  ===============  ====================

The windows to 0.2 s and to 0.3 s each hold 50 ms of the gears before. At
3.08 Mchip/s the last 200 ms had a mean error of 0.007 chip and an rms of
0.013 chip about it, a loss of 0.10 dB. Within every window after 0.3 s the
error moves by only 0.002 to 0.02 chip rms, while the window means wander
between -0.03 and +0.02 chip over hundreds of ms. Loop noise alone would give
about 0.018 chip rms with the pull gains and 0.006 chip with the track gains,
and it would not hold an offset that long. We
think the offset comes from the bench: with unfiltered chips at 6.76 samples
per chip (close to 27/4) the discriminator is a staircase with steps near
0.037 chip, and the loop can rest anywhere on a step. The front-end filter of
the chain rounds the chip edges and removes the staircase. This was not
checked with band-limited chips, and the track gains themselves (reached at
2.42 s) were not measured. With a single step to the track gains at 151 ms
(seed 31, before the wide start) the mean error was 0.11 chip and the loss
1.05 dB over 0.2 to 0.4 s, because the step froze the rate noise of the wide
integrator.

Before the wide start the same run gave 0.13 to 0.28 dB over its first
150 ms, on the pull gains, so the wide start costs about 0.15 to 0.25 dB of
prompt at 51.3 dB-Hz while it lasts. The 5 Mchip/s run
(``design_point_5m``) was not repeated with the wide start.

The tests use ideal rectangular chips, so at 5 Mchip/s (25/6
samples per chip) the error wanders by a few hundredths of a chip as the chip
edges move across the sample grid. The statistics at 48.3 dB-Hz and the
front-end filter are left to the tracking subsystem tests.
