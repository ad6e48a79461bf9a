Front end
=========

The front end (``apd_frontend``) turns the 12-bit real IF samples of the ADC
into complex baseband at 20.833 MS/s. A 32-bit carrier NCO drives a
real-to-complex mixer at the full clock rate. A fourth-order CIC filter
decimates by 4, and two identical 15-tap halfband filters each decimate by 2.
A digital gain then scales the result to 12 bits, and a noncoherent AGC sets
both that gain and the 8-bit word of the analog VGA.

.. code-block:: text

   adc --> mixer --> CIC /4 --> HB1 /2 --> HB2 /2 --> digital gain --> baseband
            ^         333.33     83.33      41.67      20.833 MS/s        |
            |                                                             v
   if_word + doppler --> phase --> sine/cosine table      AGC level, gain, VGA word

The data path runs from reset in every receive state. It does not depend on
the supervisor, so ``frontend_chain_bb.valid`` is asserted one cycle in every
16 from the first output on. Only the AGC follows the receive state.

Every stage after the mixer is an integer filter with one rounding at its
output, so the whole path can be modelled bit-true as a chain of FIR filters
on integers. The rules below are written that way.

Ports
-----

=============================== === ===================== =========================================
Port                            Dir Type                  Use
=============================== === ===================== =========================================
``clk``                         in  logic                 333.33 MHz, also the ADC sample clock
``rst_n``                       in  logic                 asynchronous, active low
``adc_frontend_sample``         in  logic signed [11:0]   one IF sample per cycle
``frontend_vga_gain``           out logic [7:0]           VGA word, 0.25 dB per step, 128 is 0 dB
``hostif_frontend_cfg``         in  ``frontend_cfg_t``    active configuration
``supervisor_frontend_ctrl``    in  ``sup_ctrl_t``        only ``state`` is used
``carrier_frontend_doppler``    in  logic signed [31:0]   Doppler word from carrier recovery
``frontend_chain_bb``           out ``bb_t``              baseband sample and one-cycle valid
``frontend_supervisor_settled`` out logic                 level, AGC settled
``frontend_hostif_status``      out ``frontend_status_t`` VGA word, level, digital gain
=============================== === ===================== =========================================

The sample field of ``frontend_chain_bb`` changes only on the cycle its valid
is asserted and holds its value in between.

Configuration and status
------------------------

============== ===== ====================================================== =========
Field          Bits  Meaning                                                Range
============== ===== ====================================================== =========
``if_word``    32    NCO increment at zero Doppler, 2^-32 cycle per clk     any
``agc_ref``    16    target mean of ``|I| + |Q|`` at the output, LSB        16 to 1000
``agc_shift``  4     gain loop shift, larger is slower                      1 to 15
``vga_init``   8     VGA word in IDLE and at the start of AGC_SETTLE        any
``vga_freeze`` 1     1 holds the VGA word, the digital gain still adapts    any
``settle_len`` 16    in-tolerance samples needed for settled                any
============== ===== ====================================================== =========

================= ===== =========================================
Status field      Bits  Meaning
================= ===== =========================================
``vga_gain``      8     current VGA word
``level``         16    last window level L (0 to 4096)
``digital_gain``  16    current digital gain G, unsigned Q4.12
================= ===== =========================================

Settings at the design point
----------------------------

The design point is an 80 MHz IF, 48.3 dB-Hz, 216 ksym/s and 3.08 Mchip/s.
These are also the reset values. The signal lies 24.9 dB below the noise in
the 20.83 MHz output band at 48.3 dB-Hz and 12.5 dB below it at 60 dB-Hz, so
the AGC sees noise alone at every C/N0 the receiver works at, and the same
values serve there. Symbol and chip rate do not change any front-end setting,
and the same values serve at 5 Mchip/s.

================ ========================== ===================================================
Field            Value                      Reason
================ ========================== ===================================================
``if_word``      1030792151 (3D70A3D7h)     round(80 MHz / 333.333 MHz x 2^32)
``agc_ref``      640                        noise rms about 401 LSB per rail, 5.1 sigma to full scale
``agc_shift``    2                          gain loop moves 25% to 50% of the error per window
``vga_init``     128                        0 dB
``vga_freeze``   0                          VGA loop active
``settle_len``   2048                       eight clean windows, 98 us
================ ========================== ===================================================

Sample and cycle numbering
--------------------------

We number clock edges from the first rising edge of ``clk`` at which ``rst_n``
is high. That edge is edge 0. Every register holds its reset value before edge
0, and all pipeline registers reset to zero.

* ``x[k]`` is ``adc_frontend_sample`` taken at edge k.
* ``W[k]`` is ``(if_word + carrier_frontend_doppler) mod 2^32`` taken at edge k.
  The Doppler word is two's complement, so a negative word lowers the
  frequency.

All later sequences are zero for negative indices. The model therefore starts
from zero history, which is what the reset registers give.

Carrier NCO
-----------

The increment is registered before it is added, and the phase accumulator is
never loaded after reset. A change of ``if_word`` or of the Doppler word
therefore changes only the slope of the phase.

* ``P[0] = 0``
* ``P[k+1] = (P[k] + W[k]) mod 2^32``

``P[k]`` is the phase used for ``x[k]``. In the RTL the increment register
holds ``W[k]`` after edge k, and the accumulator holds ``P[k]`` after edge k,
so a new word reaches the phase one edge after it is taken. The phase wraps
by design.

The table is addressed by the top 12 phase bits, ``n = P[k] >> 20``. Its
values are

* ``S(n) = round(2047 sin(2 pi (n + 0.5) / 4096))``
* ``C(n) = round(2047 cos(2 pi (n + 0.5) / 4096))``

rounded to the nearest integer (no value falls on a tie). The half-step offset
makes the four quadrants exact mirrors, so the RTL holds one 1024 x 11-bit
quarter-wave table and forms the rest by address inversion and negation. The
generator ``rtl/frontend/gen_sincos.py`` writes the table and checks it
against both formulas for all 4096 addresses.

The worst spur of the sine and of the cosine, including phase truncation and
amplitude quantization, is -68.3 dBc. We obtained it with
``gen_sincos.py --spurs``, which runs an FFT over one full period of the table
output for 128 increments of the form ``odd x 2^(32-N)``, N from 13 to 20. That
matches the known -6.02 dB per phase bit plus 3.9 dB bound for 12 bits. The
target is -60 dBc.

Mixer
-----

The mixer forms ``x (C - jS)`` with one rounding per rail.

* ``mI[k] = floor((x[k] C(n) + 256) / 512)``
* ``mQ[k] = floor((-x[k] S(n) + 256) / 512)``

The products fit 23 bits signed. The results lie in -8188 to 8188, so the
14-bit signed mixer output cannot overflow.

CIC decimator
-------------

The CIC has order 4, rate change 4 and differential delay 1. Its integrators
and combs are 22 bits wide and wrap by design, because the CIC relies on
modular arithmetic. The true comb output never exceeds 256 x 8188, so the
wrapped result is exact. With zero initial state the CIC equals a 13-tap FIR,
which is how we model it.

* ``v[j] = sum over i = 0..12 of c[i] m[4j + 3 - i]``
* ``c = 1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1`` (sum 256)
* ``y1[j] = floor((v[j] + 64) / 128)``

The output shift of 7 gives a DC gain of 2 and an output range of -16376 to
16376 in a 16-bit word. Rails I and Q are filtered alike.

Halfband decimators
-------------------

Both halfbands use the same 15 integer taps, scaled by 4096.

========== ========
Taps       ``h[k]``
========== ========
0 and 14   -15
2 and 12   84
4 and 10   -296
6 and 8    1251
7          2048
others     0
========== ========

* ``y2[i] = floor((sum over k = 0..14 of h[k] y1[2i + 1 - k] + 2048) / 4096)``
* ``y3[i] = floor((sum over k = 0..14 of h[k] y2[2i + 1 - k] + 2048) / 4096)``

The sum of the tap magnitudes is 5340, which bounds ``|y2|`` by 21350 and
``|y3|`` by 27835. Both fit 16 bits signed with margin, so the halfbands need
no saturation. Each halfband shares one multiplier between its four
coefficient pairs and both rails, so the accumulation order differs from the
formula. The sums are exact, so the result does not depend on it.

Each halfband is flat within +0.004/-0.002 dB up to 0.125 of its input rate
and attenuates by at least 67.7 dB from 0.375 to 0.5 of its input rate.

Decimation phase and latency
----------------------------

Output sample i holds ``y3[i]`` after the digital gain. Its newest input is
``x[16i + 15]``, so output sample 0 is the first one that contains ``x[15]``.
The chain of phases is ``y3[i]`` from ``y2[2i+1]``, from ``y1[4i+3]``, from
``m[16i+15]``.

``frontend_chain_bb.valid`` is high in the cycle after edge ``16i + 54``, which
is 39 cycles after the edge that took ``x[16i + 15]``. Counted from the
edge that takes the newest ADC sample, the stage latencies are

* 1 cycle for the table lookup, 2 for the product and its rounding
* 4 for the integrators and 5 for the combs with the output rounding
* 12 for each halfband, from its input register to its output register
* 3 for the digital gain and the output register

Digital gain and output
-----------------------

The digital gain G is an unsigned Q4.12 number (4096 is 1.0) held in 16 bits.
It saturates at 256 and 65535, so it covers -24 dB to +24 dB.

* ``zI[i] = sat12(floor((y3I[i] G_i + 2048) / 4096))``, and likewise for Q.
* ``sat12`` clips to -2048 and 2047.

``G_i`` is the value of G after edge ``16i + 51``, which is the edge at which
``y3[i]`` is registered. Both rails of a sample use the same G.

Noncoherent AGC
---------------

The AGC works on the output samples in windows of 256. A sample is counted
when ``frontend_chain_bb.valid`` is high and the state is not IDLE in the same
cycle. Its magnitude is ``a = |zI| + |zQ|`` (0 to 4096). The window level is
the floor of the mean, ``L = floor((a_0 + ... + a_255) / 256)``, taken over 256
counted samples. Windows follow one another from the first counted sample
after reset or IDLE.

When a window ends, the AGC updates G, then the VGA word, then the settle
counter. Let V be the edge that set the valid of the window's last sample.
The update samples ``agc_ref`` and ``agc_shift`` at edge ``V + 2`` and
``vga_freeze`` and ``settle_len`` at edge ``V + 6``.

#. ``e = agc_ref - L`` and ``h = floor(agc_ref / 2)``.
#. ``e_c = min(max(e, -h), h)``.
#. ``r`` is the bit index of the leading one of ``agc_ref`` (0 if it is zero).
#. ``d = floor(G e_c / 2^(r + agc_shift))``, an arithmetic shift of the signed
   product.
#. ``G' = min(max(G + d, 256), 65535)``.
#. If ``vga_freeze`` is 0, the VGA word steps up by one when ``G'`` is at least
   4339 and the word is below 255. It steps down by one when ``G'`` is at most
   3867 and the word is above 0.
#. The window is in tolerance when ``|e|`` is at most ``floor(agc_ref / 8)`` and
   the VGA word did not change in step 6.
#. The good-sample count K becomes ``min(K + 256, 65535)`` for a window in
   tolerance and 0 otherwise. ``frontend_supervisor_settled`` becomes
   ``K >= settle_len`` after a window in tolerance and 0 after any other
   window.

The new G is registered at edge ``V + 5``. The VGA word, K and the settled
flag follow at edge ``V + 6``. The next sample leaves HB2 at edge ``V + 13``
and therefore uses the new G.

The gain loop is multiplicative. Near the target the level moves by a
fraction ``mu = agc_ref / 2^(r + agc_shift)`` of its error per window, which
lies in ``[2^-agc_shift, 2^(1-agc_shift))``. The clamp limits every update
to a factor of ``1 +/- 0.5 mu``, so a large error cannot drive G negative. The
VGA thresholds sit at G of +0.5 dB and -0.5 dB, two VGA steps either side of
1.0, to avoid hunting between the two loops. The VGA loop thereby keeps G near
1.0, and at one step per window of 12.3 us it covers 20 dB in about 1 ms.
From the far end of the VGA range it needs up to 128 windows (1.6 ms) before
the settle count can start, so the AGC_SETTLE timeout should allow at least
2 ms at the default ``settle_len``.

In any cycle in which the state is IDLE, the next edge sets G to 4096, the VGA
word to ``vga_init``, and the window sum, sample count, level, K and settled
flag to zero. A window update in progress is dropped. The AGC therefore holds
in IDLE and starts afresh on entry to AGC_SETTLE. The VGA word is 128 during
reset. The AGC keeps running in every later state, so it also follows fades.

Output level
------------

With G at 1.0 the chain from ADC to output has a DC gain of 4 for a complex
tone (2047/512 from the table and mixer, 1/2 from mixing, 2 from the CIC). For
white noise at the ADC the rms per output rail is 1.302 times the ADC rms. A
noise-dominated input at 60 dB-Hz and below (in-band SNR about -12.5 dB) with
``agc_ref = 640`` therefore settles at an rms of 401 LSB per rail, and the
ADC sits at about 308 LSB rms (clipping probability 3e-11). The output clips
at 5.1 sigma (probability 3e-7 per rail). With the harness default of 256 LSB
rms at 0 dB the VGA settles near word 134.

Above an ``agc_ref`` of about 1000 the output clips noise often enough to
compress the level. The VGA then pushes the ADC into clipping to make up for
it. Below 16 the tolerance of ``agc_ref`` / 8 is under 2 LSB and the AGC may
never settle. An ``agc_shift`` of 0 gives a loop step of one to two times the
error, which rings. The host interface therefore refuses an apply with
``agc_ref`` outside 16 to 1000 or ``agc_shift`` of 0 (interface.rst, section
Field limits).

Since settled needs a window in tolerance, a ``settle_len`` of 0 to 256 means
one clean window.

Frequency response
------------------

The figures below are computed from the integer coefficients of the whole
chain, relative to the DC gain.

============ ===========
Frequency    Response
============ ===========
1.0 MHz      -0.005 dB
2.5 MHz      -0.045 dB
5.0 MHz      -0.19 dB
7.0 MHz      -0.70 dB
8.99 MHz     -3.0 dB
10.16 MHz    -6.0 dB
12.0 MHz     -14.5 dB
15.83 MHz    -73.3 dB
============ ===========

* Everything that aliases into +/-5 MHz at the output is attenuated by at
  least 70.8 dB. That includes the mixer image at -160 MHz.
* A BPSK spectrum keeps 96.1% of its power at 3.08 Mchip/s and 93.7% at
  5 Mchip/s.
* Noise between 10.4 and 15.8 MHz lies in the HB2 transition band and folds
  onto 5 to 10.4 MHz on the other side. It never reaches the main lobe at
  either chip rate.

Fixed-point formats
-------------------

================= ========== ===================== =============================
Quantity          Format     Range                 Overflow
================= ========== ===================== =============================
NCO phase P       U32        full                  wraps by design
NCO increment W   32 bits    full                  modulo 2^32
S, C              S12        -2047 to 2047         none
mI, mQ            S14        -8188 to 8188         cannot overflow
CIC registers     22 bits    full                  wrap by design
y1                S16        -16376 to 16376       cannot overflow
HB accumulator    S30        below 2^28            cannot overflow
y2, y3            S16        27835 in magnitude    cannot overflow
G                 U4.12      256 to 65535          saturates
AGC error e_c     S18        +/- agc_ref / 2       clamped
AGC product       S36        below 2^32            cannot overflow
zI, zQ            S12        -2048 to 2047         saturates
window sum        U21        0 to 2^20             cannot overflow
L                 U13        0 to 4096             cannot overflow
K                 U16        0 to 65535            saturates
VGA word          U8         0 to 255              saturates
================= ========== ===================== =============================

Quantization noise budget
-------------------------

We compare every rounding with the thermal noise at the output, for white ADC
noise of 308 LSB rms and G at 1.0, which gives 401 LSB rms per rail. Each
rounding adds 1/12 LSB^2 at its own rate, scaled by the sum of squares of the
filter that follows it.

================== ============ ===============
Source             Variance     vs. thermal
================== ============ ===============
ADC quantization   0.141        -60.6 dB
NCO spurs          n/a          -68.3 dBc worst
Mixer rounding     0.018        -69.6 dB
CIC output         0.019        -69.4 dB
HB1 output         0.037        -66.3 dB
HB2 output         0.083        -62.9 dB
Digital gain       0.083        -62.9 dB
Total              0.38         -56.2 dB
================== ============ ===============

The total degrades the SNR by less than 0.001 dB at any C/N0 the receiver
must work at. The AGC level itself fluctuates by about 3.3% rms per window on
noise, and the gain loop at ``agc_shift = 2`` filters that to about 1.4% rms
in G. The tolerance of 12.5% and the VGA dead zone of +/-5.9% are several
times wider.

Implementation
--------------

Every add and multiply on the full-rate path has a register after it. The CIC
combs, the halfbands and the gain work on slower strobes and share hardware.

* The table is one generated quarter-wave ROM, instanced twice (sine and
  cosine). It is split into four ROMs of 256 words so that synthesis maps it
  to logic.
* Each halfband splits its delay line into eight odd and four even samples
  per rail, because only odd samples meet the outer taps. The odd line shifts
  once per output, so the eight pair sums (four pairs on two rails) are read
  from it one per cycle and go through one 17 x 12 multiplier. HB1 uses that
  multiplier in every cycle.
* Both rails of the digital gain and the AGC update share one 18 x 18
  multiplier. The update uses it three cycles after a window closes, which is
  clear of the sample products.

Synthesis in the ASAP7 flow (slow corner, before placement) gives about
19,800 cells for the flattened unit. With the hierarchy kept, the AGC takes
4,500, the halfbands 4,200 each, the CIC 3,600, the mixer 2,200 and the two
table copies 1,200 each. The worst register-to-register path is the shared
gain multiplier with its operand select, at about 1.5 ns against the 3.0 ns
clock. Placement and routing have not been run on the unit.

Checks
------

The bound checker ``apd_frontend_checker`` in
``dv/checkers/apd_frontend_checker.sv`` asserts these properties.

* After reset the first valid comes at edge 54 and every later one 16 cycles
  after the one before. The outputs are never X.
* The NCO phase advances by the registered increment every cycle, and the
  increment is the sum of the inputs of the previous cycle.
* The phase equals a copy accumulated in the checker from reset, so a load or
  a lost add at a frequency write or a sweep reversal is reported in every
  later cycle. The cycle after each change of the increment is also checked on
  its own. A planted fault that clears the phase at a change of the increment
  fires both assertions in ``frontend.frequency_write``.
* G stays within 256 to 65535, the level within 0 to 4096, and the halfband
  outputs within their bounds.
* The VGA word moves by at most one step, only at a window update, and equals
  ``vga_init`` after an IDLE cycle.

The directed testbench ``dv/tb/frontend_smoke`` checks the chain end to end
against the response above, without a bit-true model.

* Four tone cases (+1 MHz, -4 MHz, a Doppler word with a step in the middle,
  and -1.5 MHz with a reset in mid-run) must come out at the expected
  frequency within 50 Hz and at ``4 A |H(f)|`` within 1%, with less than
  -50 dBc of residual.
* Four AGC cases on white noise through a modelled VGA start at words 128, 40,
  200 and 60 (the last with a short IDLE during a window update). Each must
  settle with the level within 12.5% of ``agc_ref``, G inside the VGA dead zone
  and the VGA word within 3 of the value predicted from the chain gain. IDLE
  must then reset the loop.

Every case runs with the bound checker in place, so the valid cadence is
checked again after the reset in mid-run.

Lint (Verilator ``-Wall``) and Yosys elaboration of the unit are clean. The
only lint waiver is ``rtl/frontend/frontend_lint.vlt``, which hides unused
parameters of the shared package in a unit-only lint. The bit-true comparison
with an independent model belongs to the unit testbench ``dv/tb/frontend``.
That testbench also runs ``frontend.settle_zero``, where ``settle_len`` is 0
and the VGA starts 24 words from its final value. Settled must stay low until
the first window in tolerance and then follow the model.
