Acquisition engine
==================

The acquisition engine ``apd_acq`` tests 4096 code-phase hypotheses per dwell
with 256 time-shared correlators. It stores each coherent segment of M
baseband samples and replays it 16 times while the next segment arrives. In
pass s correlator j tests hypothesis k = 16j + s, and at the end of each pass
the 256 coherent sums are squared and added into a noncoherent accumulator of
4096 cells held in sixteen register-file macros. The last segment of a dwell
finds the largest cell, counts the threshold crossings and sums all cells, so
no search over the RAM is needed. From code pull-in on, the engine measures the
energy of the tracking prompt instead and reports PN lock.

Hypothesis k means that the received code is delayed by k half-chips against
the prompt replica. A detection at k is acted on by delaying the replica by k
half-chips.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock, asynchronous active-low reset
   * - ``codegen_acq_replica``
     - in
     - ``replica_t``
     - baseband sample with its prompt chip, ``step`` and ``slewing`` flags
   * - ``carrier_acq_prompt``
     - in
     - ``prompt_t``
     - despread prompt, used for hold-in
   * - ``hostif_acq_cfg``
     - in
     - ``acq_cfg_t``
     - configuration (see below)
   * - ``supervisor_acq_ctrl``
     - in
     - ``sup_ctrl_t``
     - receive state, entry strobe and ``fast_reacq``
   * - ``supervisor_acq_reacq``
     - in
     - ``reacq_t``
     - fast reacquisition window (only ``window`` is used)
   * - ``codegen_acq_slew_busy``
     - in
     - logic
     - code generator is busy with a slew
   * - ``codegen_chain_coast_rate``
     - in
     - signed 36 bits
     - smoothed total applied code rate, the rate in use of a fast pass
   * - ``acq_codegen_slew``
     - out
     - ``slew_t``
     - slew request, a delay except for a verify recentre (see Verify)
   * - ``acq_codegen_bin``
     - out
     - signed 36 bits
     - code-rate bin offset, 2^-48 half-chip per sample, zero from the cycle
       after the handover until the next PN_SEARCH
   * - ``acq_supervisor_detect``
     - out
     - pulse
     - a search dwell crossed the threshold
   * - ``acq_supervisor_verified``
     - out
     - pulse
     - verify passed and the slew is done
   * - ``acq_supervisor_verify_fail``
     - out
     - pulse
     - verify failed
   * - ``acq_supervisor_search_wrap``
     - out
     - pulse
     - every bin and code block was searched without a detection
   * - ``acq_supervisor_pn_lock``
     - out
     - level
     - hold-in lock
   * - ``acq_supervisor_pn_miss``
     - out
     - pulse
     - a hold-in dwell missed its threshold
   * - ``acq_dll_handover``
     - out
     - ``code_rate_t``
     - closed code rate, valid with ``acq_supervisor_verified``
   * - ``acq_hostif_status``
     - out
     - ``acq_status_t``
     - status (see below)

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Use
   * - ``AcqCorrelators``
     - 256
     - correlator count, 32, 64 or 128 for a reduced layout build (see Reduced
       size)

Configuration
-------------

M, N, both shifts and ``thresh_mult`` are taken at a dwell start, and the
other fields when the step that uses them comes (the floor update, a bin
change, a verify decision, a hold-in dwell start). The supervisor and the host
interface keep the structural fields (M, dwell length, verify A and B, code
blocks) constant outside IDLE.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``seg_len``
     - 7
     - M, samples per coherent segment, 32 to 64 (other values are clamped)
   * - ``dwell_len``
     - 16
     - N, segments per dwell (0 is taken as 1)
   * - ``energy_shift``
     - 5
     - right shift of each segment energy
   * - ``input_shift``
     - 4
     - right shift of the baseband sample before requantization
   * - ``thresh_mult``
     - 24
     - detection threshold over the noise floor, unsigned Q8.16
   * - ``floor_shift``
     - 4
     - noise-floor recursion gain 2^-floor_shift
   * - ``verify_a``, ``verify_b``
     - 4, 4
     - verify passes on A crossings out of B dwells
   * - ``holdin_misses``
     - 8
     - consecutive missed hold-in dwells that drop PN lock (0 is taken as 1)
   * - ``bin_step``
     - 36
     - signed code-rate bin spacing, 2^-48 half-chip per sample
   * - ``bin_count``
     - 6
     - code-rate bins per search (0 is taken as 1)
   * - ``code_blocks``
     - 10
     - 4096-half-chip blocks per code period, 512 for a 20-stage code (0 is
       taken as 1)
   * - ``holdin_shift``
     - 4
     - right shift of the prompt before requantization
   * - ``holdin_mult``
     - 16
     - hold-in threshold over the noise floor, unsigned Q8.8

Some values are accepted by the engine but leave it outside the operation
described here. The host must keep to these rules:

- ``input_shift`` must bring the noise to 2 to 4 LSB rms per rail after the
  shift. With the front end holding 0.627 ``agc_ref`` LSB rms, that is
  2 <= 0.627 ``agc_ref`` / 2^input_shift <= 4 (7 at the reset ``agc_ref`` of
  640). Values of 12 and above leave only 0 and -1 of a 12-bit sample.
- ``energy_shift`` must stay at 4 or below. A larger shift breaks the rounding
  budget (see Quantization noise budget) at M = 32, and above about 18 every
  segment energy is 0, so F and T are 0.

M and the symbol rate
~~~~~~~~~~~~~~~~~~~~~

M must differ from the half-symbol length in samples by at least 0.05 sample,
so that the data-transition offset inside a segment keeps cycling. Otherwise
segments can stay centred on a transition and lose 6 dB. The engine does not
see the symbol rate, so the rule is the host's. With the half-symbol rate word
r of ``apd_symsync`` (2^-32 half-symbol per sample) the rule is::

    20 |M r - 2^32| >= r

which needs no divide. The bound checker ``apd_acq_rule_checker`` (bound to
``apd_top``) asserts it in PN_SEARCH and PN_VERIFY, with M clamped as the
engine clamps it, so every top-level test checks it. At the design point M =
48 and the half-symbol is 48.225 samples.

Sample path
-----------

Requantization
~~~~~~~~~~~~~~

Every replica word with ``valid`` set and ``slewing`` clear is a stored
sample. Its I and Q parts (12-bit signed) are requantized to 4-bit signed
values with a symmetric range, with round half up::

    r    = (input_shift > 0) ? 2^(input_shift-1) : 0
    q(x) = clamp((x + r) >>> input_shift, -7, +7)

``>>>`` is an arithmetic shift (floor division by a power of two). The code
-8 is never produced. We set ``input_shift`` so that the noise rms of the
shifted baseband lies between 2 and 4 LSB. The loss against an unquantized
correlator is then between 0.06 dB and 0.11 dB, from the correlation of a
Gaussian input with its 15-level quantized copy.

Segments
~~~~~~~~

Stored samples are numbered from reset, and segment q is the stored samples
qM to qM + M - 1. M is taken from ``seg_len`` at the first sample of each
segment. Samples flagged ``slewing`` are not stored and do not count, so a
slew only delays the segment it falls in. That segment is never part of a
dwell, because a dwell starts only at a segment that begins after the slew is
complete.

Each stored sample keeps its requantized I and Q, its ``prompt`` bit and its
``step`` flag in a ping-pong segment buffer of two 64 x 10 one-port RAMs.
Segment q is written into bank q mod 2 while segment q - 1 is replayed from the
other bank, so the write bank never equals the read bank. Each bank is a
single one-port macro, which cannot read and write in the same cycle, so this
rule is also what lets a bank be read in every cycle of a pass.

Even passes read a segment from its first sample to its last, and odd passes
from its last sample to its first. A coherent sum does not depend on the order
of its terms, so the cells are the same as for a forward replay. The reverse
order serves the code line (see below).

Code line
~~~~~~~~~

Let c_0, c_1, c_2, ... be the ``prompt`` bits of the stored samples whose
``step`` flag is set, in order from reset, and let h(n) be the number of such
samples up to and including stored sample n. The code bit of hypothesis k for
stored sample n is::

    b(n, k) = c[h(n) - 1 - k]   if h(n) - 1 - k >= 0
    b(n, k) = 0                 otherwise

A code bit of 0 stands for +1 and 1 for -1. Hypothesis 0 is therefore the
prompt chip of the sample itself, and hypothesis k is the prompt half-chip
that was current k steps earlier. This assumes that ``prompt`` carries the
value after the step of the same sample, and that the code generator does not
step the half-chip register while it delays the replica.

In hardware the line is a shift register of 4174 positions that moves in
both directions, and each correlator reads one fixed position. While pass s
replays a sample with step count h, position p holds c[h + 14 - s - p].
Correlator j reads position 16j + 15, which holds c[h - 1 - 16j - s], the
code bit of hypothesis 16j + s. Because odd passes run backwards, the line
moves by at most one position per sample:

- In a forward pass a sample with ``step`` set shifts the line up by one, and
  its ``prompt`` bit enters at position 15 - s.
- In a backward pass the line shifts down by one when the sample replayed
  before had ``step`` set.
- The first sample of every pass after pass 0 shifts the line down by one,
  since the tap offset s grows by one.

Positions below 15 - s hold nothing that a correlator reads. Between the end of
pass 0 and the end of pass 15 the line moves down by up to M + 14 positions,
so the 78 positions above the last tap keep the chips that would otherwise be
lost. After pass 0 the line holds every step of the segment at the tap offset
of pass 0. A snapshot register takes it in the next cycle, and the first
sample of the next segment reloads the line from the snapshot, shifted up by
one when that sample has ``step`` set. When the line has not moved since the
end of pass 0 (the segment ran pass 0 only), the first sample shifts the line
itself instead, so a reload never reads a snapshot that is still being
written. The line is kept up to date for every segment, used or not, and a
segment that is not part of a dwell runs pass 0 only.

An advance skips half-chips that never enter the line, so tap t is correct
only for t below the number of steps stored since the advance. The only
advance is a verify recentre (see Verify), and its window lies below tap 67.

Correlation
-----------

Coherent sums
~~~~~~~~~~~~~

For segment q and hypothesis k the coherent sum is::

    C_I(q, k) = sum over n in segment q of  (1 - 2 b(n, k)) * q(I_n)
    C_Q(q, k) = sum over n in segment q of  (1 - 2 b(n, k)) * q(Q_n)

Each part is held in 10 bits signed. The largest sum is 64 x 7 = 448, so the
sum cannot overflow and is exact. The accumulators carry no saturation logic.

In hardware each term is taken in offset binary, the sample plus 8 with its
sign bit inverted, so the add is four bits wide with an increment above it. The
sum restarts at -8M at the first sample of a pass, which removes the offset.
The running sum wraps modulo 2^10 by design, and the value at the end of the
pass is the exact C.

Segment energy
~~~~~~~~~~~~~~

::

    P(q, k) = C_I^2 + C_Q^2                         (at most 401,408, 19 bits)
    E(q, k) = (P + re) >> energy_shift,  re = (energy_shift > 0) ? 2^(energy_shift-1) : 0

Noncoherent accumulation
~~~~~~~~~~~~~~~~~~~~~~~~

A dwell is N = ``dwell_len`` consecutive segments. Its first segment writes
the cells and every later segment adds into them::

    A(k) = E(q0, k)                                   first segment q0
    A(k) = min(A(k) + E(q, k), 2^32 - 1)              later segments

Cells are 32-bit unsigned and saturate. A segment that is not part of a dwell
produces no read and no write. Whether a segment loads, adds, or is skipped,
and whether it is the last of its dwell, is fixed at its first stored sample.

Cell mapping
~~~~~~~~~~~~

The cells sit in sixteen ``apd_rf_1r1w`` instances of 128 words by 64 bits,
at ``u_energy.g_lane[g].u_lane.u_cells`` inside ``apd_acq``. Hypothesis k is
held at::

    instance g = k >> 8
    row        = 8 * (k & 15) + ((k >> 5) & 7)
    lane       = (k >> 4) & 1        (lane 0 is bits 31:0, lane 1 is bits 63:32)

Every row holds the two hypotheses of one pass that belong to neighbouring
correlators, so each pass writes whole rows and no write mask is used.

Write timing
~~~~~~~~~~~~

Let t be the cycle in which the last sample of a used segment is present at
``codegen_acq_replica`` (``valid`` set). For pass s (0 to 15) and pair p (0 to
7), every instance g sees, at its own ports:

- a read of row 8s + p at cycle t + (s + 1)M + 9 + 2p (``rd_en`` set), in
  segments that add, and no read in a first segment,
- a write of row 8s + p at cycle t + (s + 1)M + 12 + 2p (``wr_en`` set), with
  lane 0 holding hypothesis 256g + 16(2p) + s and lane 1 hypothesis
  256g + 16(2p + 1) + s.

A used segment therefore writes every row of every instance exactly once, in
pass order, and the last write of a segment comes 16M + 26 cycles after its
last sample. The replay of consecutive used segments is seamless, so the
writes of the next segment start M cycles after the first of these.

Dwell evaluation
----------------

Threshold and noise floor
~~~~~~~~~~~~~~~~~~~~~~~~~

The noise floor F is 32-bit unsigned and is 0 after reset. At the start of each
search or verify dwell the threshold is formed from the floor left by the
previous dwell::

    T = min((thresh_mult * F) >> 16, 2^32 - 1)

During the last segment every written cell value A is compared with T. The
engine keeps, over all 4096 cells:

- the largest A and its hypothesis (the maximum),
- the number of cells with A > T (the crossing count),
- S, the sum of all cells (44 bits, exact).

In verify dwells the maximum is taken only over the five window hypotheses
w(c - 2) to w(c + 2), where c is the centre, the hypothesis that the dwell
verifies (see below). The crossing count and the sum always cover all cells. When several cells share
the largest value, the maximum goes to the one with the smallest instance g,
then the smallest pass s, then the smallest correlator (k >> 4) & 15.

At the end of the dwell::

    mean = S >> 12
    F    = mean                                     training dwell
    F    = F + ((mean - F) >>> floor_shift)         otherwise

The difference is 33-bit signed and the shift is arithmetic, so F never leaves
the range from mean to its old value and needs no saturation. A dwell detects
when it is not a training dwell and its maximum is greater than T.

Threshold multiple
~~~~~~~~~~~~~~~~~~

With noise only, C_I and C_Q of a cell are Gaussian with equal variance, so a
cell of an N-segment dwell is the noise mean times a chi-square variable with
2N degrees of freedom divided by 2N. F estimates that mean, and a cell crosses
T = m F with probability::

    p(m) = Q(N, N m)        (regularized upper incomplete gamma function)

A false alarm is a dwell with at least one crossing, so with D distinct cells
its rate is 1 - (1 - p)^D. D is 4096, or 2P when the code period P (chips) is
shorter than 2048 chips, because hypotheses k and k + 2P then hold the same
cell value. Neighbouring hypotheses share about half their samples, but their
joint crossings are below 10^-3 of the single ones at these tails, so we treat
the cells as independent. The table gives ``thresh_mult`` = round(65536 m) for
D = 4096 and the change of the rate when ``thresh_mult`` grows by one LSB.

.. list-table::
   :header-rows: 1

   * - N
     - 0.1 per dwell
     - 0.01 per dwell
     - 0.001 per dwell
     - rate change per LSB
   * - 128
     - 91661 (1.3986)
     - 95465 (1.4567)
     - 98932 (1.5096)
     - 0.07 %
   * - 256
     - 83450 (1.2734)
     - 85972 (1.3118)
     - 88255 (1.3467)
     - 0.10 %
   * - 1024
     - 74159 (1.1316)
     - 75320 (1.1493)
     - 76363 (1.1652)
     - 0.23 %
   * - 4096
     - 69765 (1.0645)
     - 70321 (1.0730)
     - 70818 (1.0806)
     - 0.48 %
   * - 15000
     - 67725 (1.0334)
     - 68010 (1.0378)
     - 68263 (1.0416)
     - 0.94 %

At N = 15,000 one LSB of the former Q8.8 format moved the rate by about 90 %,
which is why the fraction has 16 bits. The remaining errors of T are:

- The truncation of T to an integer is a relative error below 1/T. At N =
  15,000 the rate changes by about 6 % for a relative error of 10^-4, so F must
  stay above about 10^5 (choose ``energy_shift`` accordingly).
- F itself fluctuates. Every cell of a dwell is formed from the same samples,
  so the mean over the cells averages far less than D independent cells would.
  It is close to the energy of the band-limited segment, which has about 14
  independent complex values per 48 samples at 3.08 Mchip/s. A double-precision
  model of the floor gives a relative spread of 0.0083 per dwell at N = 1,500
  (the floor model of the acq_stats bench alone, ``+model_only`` with the
  ``acq_stats_holdin_noise`` case over 400 dwells, a run outside the test
  list), so about 2.6e-3 at N = 15,000. The recursion
  with ``floor_shift`` = 3 averages about 15 dwells and leaves about 7e-4,
  which moves the rate of a dwell by about 40 % rms and raises its mean by about
  8 % (1.08 % for the 1 % design-point threshold). A training dwell alone leaves
  a spread of several times the rate, which the following dwells average out. A
  larger ``floor_shift`` reduces both, at the cost of a slower floor.

Training dwells
~~~~~~~~~~~~~~~

The next search or verify dwell is a training dwell after a reset, after any
cycle in IDLE, and when ``seg_len``, ``dwell_len``, ``energy_shift`` or
``input_shift`` differs from the value used by the previous dwell. We include
``input_shift`` because it scales every cell as well. A training dwell never
detects and leaves the search position unchanged, so the same bin and block
are searched again. The request for training stays pending until a training
dwell completes.

Control
-------

Dwell timing
~~~~~~~~~~~~

A dwell starts with the first segment that begins after the decision of the
previous dwell, the end of a slew, or the entry into the state. A segment whose
first sample arrives in the cycle of the state entry counts as beginning after
the entry. The code generator restarts its code in IDLE, so after a reset or
any cycle in IDLE 4096 samples with ``step`` set are stored before the first
sample of the first dwell's segment. The line then holds no chip from before
the restart. At 3.08 Mchip/s this takes 0.66 ms.
After an advance the wait is 67 such samples. The decision
comes about 16M + 60 cycles after the last sample of a dwell, so two segments
pass unused between dwells (0.01 % of a dwell at N = 15,000). If the
supervisor leaves the state during a dwell, the dwell is abandoned. Its
segment in collection and the rest of the segment in replay are dropped,
drains already started still write, and no decision is made.

Search
~~~~~~

Search starts on the entry into PN_SEARCH at bin 0 and block 0, unless the
entry follows a failed verify without fast reacquisition, in which case it
resumes at the position after the one that detected. A cycle in IDLE or a
reset forgets that position. At each bin the engine dwells on
``code_blocks`` blocks, and after every search dwell without a detection it
delays the replica by 4096 half-chips when ``code_blocks`` exceeds 1. After the
last block the bin advances. The bin offset of bin n is::

    offset(n) = 0, +step, -step, +2 step, -2 step, ...   (n = 0, 1, 2, 3, 4, ...)

with ``step`` = ``bin_step``, so the sign of ``bin_step`` chooses which side is
searched first. The offset of a new bin n > 0 is formed from n and the
``bin_step`` of the cycle in which the bin advances (the decision, or the entry
of a resumed search), saturated to 36 bits. It reaches ``acq_codegen_bin``
three cycles after the bin index, and no dwell starts before then. Bin 0 takes
offset 0 at once. After the last block of the last bin, and when a search
resumes past it, the engine pulses ``acq_supervisor_search_wrap``, counts the
restart in ``wrap_count`` and starts again at bin 0. A detection pulses
``acq_supervisor_detect``, stores the peak hypothesis as the verify centre,
and holds the engine until the supervisor changes state. The bin is changed
only between search dwells and is held in every other state, verify included.

A search that resumes after a verify with recentres (see below) first delays
the replica by 4096 less their net delay, when that net delay is positive, so
its blocks stay on the same 4096-half-chip grid. A net advance is not taken
back, which searches up to 64 hypotheses twice.

Verify
~~~~~~

Verify starts on the entry into PN_VERIFY with the centre from the last
search detection, or 0 when ``fast_reacq`` is set. It runs
back-to-back dwells without moving the code. After each dwell that crosses
(window maximum above T), the centre moves to that dwell's window peak, since
residual code Doppler can move the peak by up to half a half-chip per
dwell. Verify passes when A of its B dwells have crossed and fails as soon as
the remaining dwells cannot reach A. A training dwell is not one of the B.
``verify_a`` = 0 passes at the entry into PN_VERIFY, and
``verify_b`` < ``verify_a`` fails there. On a pass the engine delays the
replica by the target of Code-rate handover below (no request if it is 0),
waits for the slew to end, and pulses ``acq_supervisor_verified``. On a
failure it pulses ``acq_supervisor_verify_fail``.

After fast reacquisition the centre may not wander far from the stored code
phase. We keep the distance d of the centre from hypothesis 0, counted as the
sum of the window offsets (-2 to +2) of the accepted peaks. A crossing whose
peak would make abs(d) exceed ``supervisor_acq_reacq.window`` counts as a dwell
without a crossing, and the centre stays. A fast verify that fails returns the
next search to bin 0 and block 0. It needs no training dwell unless one of the
triggers under Training dwells has occurred.

The window follows a peak across the edges of the line where the code allows
it. Hypotheses k and k + 2P are the same code phase, so when 2P <= 4096 a
window position that leaves the line continues 2P half-chips inside it::

    w(x) = x           when 0 <= x <= 4095
    w(x) = x + 2P      when x < 0 and 2P <= 4096
    w(x) = x - 2P      when x > 4095 and 2P <= 4096
    no hypothesis      otherwise

When 2P divides 4096 this is the wrap modulo 4096. The engine measures 2P
itself as the ``phase`` of the last stored step before a stored step with
``phase`` = 0, and forgets it at reset and in IDLE. After the line fill such
a code has wrapped at least once.

A code of more than 2048 chips has no alias in the line, because the neighbour
of k = 4095 lies in the next 4096-half-chip block. Before every verify dwell of
such a code, a centre c within 8 half-chips of an edge is moved 64 half-chips
inside it:

- c > 4087: the replica is delayed by c - 4031 and the centre becomes 4031,
- c < 8: the replica is advanced by 64 - c and the centre becomes 64.

The slew is kept short because the peak keeps drifting while it runs. The
window is therefore never cut while a verify follows a peak, whatever block
the peak lies in. The advance leaves stale chips in the line beyond the new
ones, and the next dwell waits for 67 stored steps (see Dwell timing).

Code-rate handover
~~~~~~~~~~~~~~~~~~

The rules at the nets are in doc/interface.rst (Acquisition handover). The
module ``apd_acq_handover`` implements them beside the control sequence, which
passes it the outcome of every decided dwell. This landing builds part of that
specification:

- Positions are whole hypotheses. The fraction from the neighbouring cells is
  not formed, since it needs a read port of the cell register files between
  dwells.
- Verify runs at the rate of the detecting bin throughout. The retune by the
  coarse drift and the centring on the predicted position with the
  25-hypothesis window are not built. The window stays at five hypotheses and
  follows the latest peak.
- When no residual is formed (fewer than two positions at least NM apart)
  the final slew goes to the latest peak, which is the latest position except
  when that dwell's maximum lay on a window edge. A residual of 0 slews to the
  latest position.
- Every other rule is built. Positions are taken from verify dwells that
  cross with the maximum off the window edges, carry the net delay of the
  recentre slews, and are unwrapped modulo 2P for a code of at most 2048
  chips. The residual comes from the first and last of them when they lie at
  least NM samples apart, and the closed rate saturates. The rate in use is
  the bin offset, or the coasting rate in a fast pass, and the bin reads zero
  from the cycle after the handover until the next PN_SEARCH.

Each position starts a short sequence. One cycle forms the change and the
elapsed samples, one unwraps the change and compares the span with NM, and
then the shift-subtract divider ``apd_acq_divider`` forms
(magnitude x 2^48) / samples over 64 cycles. On a pass the engine then
multiplies the residual by the samples from the middle of the last position's
dwell (shift and add over 24 cycles), rounds the drift to the nearest
half-chip, adds it to that position in the present hypothesis frame and
reduces the sum modulo 2P (or clamps it to the line for a longer code). A pass
waits in the verify check until all of this has finished, which delays the
slew request or the verified pulse by about 100 cycles. The decision of a
dwell that does not pass is not delayed, so the dwell timing above holds.

With whole positions the residual is off by up to one half-chip over the span
of the positions, which at the design point (N = 15,000, two verify dwells
about 35 ms apart) is up to 14 chip/s. The fraction is what brings this down.

Slew handshake
~~~~~~~~~~~~~~

A request holds ``acq_codegen_slew.valid`` with constant ``count`` until a
cycle with ``codegen_acq_slew_busy`` low, in which it is accepted. The engine
then waits for a cycle at least two cycles later with busy low and treats the
slew as complete. Busy must therefore rise within one cycle of the acceptance
and stay high while slewing samples are produced.

A slew in flight is tracked apart from the search and verify sequence. If the
supervisor changes state while the code generator slews, or in the cycle in
which a request is accepted, no dwell starts and no new request is raised
until that slew is complete. No ``acq_supervisor_verified`` pulse is given for
a slew that the supervisor has left. In IDLE the code generator drops the slew
and busy falls, which also ends the wait.

Hold-in
~~~~~~~

Hold-in runs in every state from CODE_PULLIN to DATA_VALID. On the entry into
CODE_PULLIN, or into a later state from outside this range,
``acq_supervisor_pn_lock`` is set and the miss count is cleared. Pieces start
with the first prompt after that entry and follow each other without a gap, as
do the hold-in dwells. Every missed dwell pulses ``acq_supervisor_pn_miss`` in
the cycle in which the miss count takes it.
Each prompt with ``valid`` set is requantized like a sample, with
``holdin_shift`` in place of ``input_shift``. The prompt is cut into coherent
pieces of L samples and the piece energies are summed::

    L = M            when M <= 48
    L = M >> 1       when M > 48
    pieces per hold-in dwell = N (M <= 48) or 2N (M > 48)

    H = sum over pieces of  (C_I^2 + C_Q^2 + re) >> energy_shift   (32 bits, saturating)
    T_h = min((holdin_mult * F) >> 8, 2^32 - 1)

Pieces of at most 48 samples keep the residual carrier of the sweep (up to 120
kHz) from nulling the prompt at low symbol rates, where a half-symbol is much
longer than a segment. The same number of samples per dwell as in search keeps
the noise mean of H equal to the noise floor F, which is frozen during
hold-in. The shift-add multiplier of the threshold forms T_h again every 25
cycles from the present F and ``holdin_mult``, and a dwell compares H with the
value of the cycle before its end. The first dwell after an entry therefore
uses the floor of the last verify dwell, even when the entry follows that
update by only a few cycles. A dwell with H > T_h clears the miss count and sets PN lock. A dwell
with H <= T_h counts a miss, and ``holdin_misses`` consecutive misses clear PN
lock. PN lock is clear in every other state.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``peak_index``
     - 12
     - maximum hypothesis of the last search or verify dwell
   * - ``peak_energy``
     - 32
     - its cell value
   * - ``noise_floor``
     - 32
     - F
   * - ``threshold``
     - 32
     - T in use
   * - ``cross_count``
     - 13
     - cells above T in the last dwell
   * - ``dwell_count``
     - 16
     - completed search and verify dwells, saturating
   * - ``detect_count``
     - 16
     - search detections, saturating
   * - ``bin``
     - 6
     - current bin index n
   * - ``wrap_count``
     - 16
     - search restarts after every bin and block, saturating

Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Overflow
   * - requantized sample and prompt
     - 4-bit signed, -7 to +7
     - clamps
   * - coherent sum I, Q (also hold-in pieces)
     - 10-bit signed integer
     - cannot overflow (at most +-448), running sum wraps by design
   * - segment energy E
     - 19-bit unsigned
     - cannot overflow
   * - cell A, hold-in energy H
     - 32-bit unsigned
     - saturates at 2^32 - 1
   * - cell sum S
     - 44-bit unsigned
     - cannot overflow
   * - noise floor F, thresholds T and T_h
     - 32-bit unsigned, same units as A
     - F cannot overflow, T saturates

Quantization noise budget
~~~~~~~~~~~~~~~~~~~~~~~~~

- The 4-bit requantization costs 0.06 to 0.11 dB for a noise rms of 2 to 4 LSB.
  The signal is far below the noise at every C/N0 of interest, so this is the
  whole loss.
- Coherent sums and cells are exact integer sums up to saturation.
- The energy shift adds a rounding error of variance 2^(2 energy_shift) / 12
  per segment. With ``energy_shift`` = 0 there is none, and any shift with
  2^energy_shift below a tenth of the noise mean per segment costs less than
  0.01 dB.
- The mean truncation and the floor recursion leave F low by at most
  2^floor_shift LSB. At the design point this is below 10^-3 of F.
- Q8.16 sets T in steps of F/65536, which moves the false-alarm rate by less
  than 1 % per step up to N = 15,000 (see the threshold table).

Settings at the design point
----------------------------

The acquisition design point is 48.3 dB-Hz with 216 ksym/s Bi-phase-L data at
3.08 Mchip/s, a 1023-chip Gold code, and up to 60 kHz of carrier Doppler and
500 Hz/s at a carrier near 2.1 GHz. The second column gives faster settings
for a strong signal, as in the 60 dB-Hz top-level tests.

.. list-table::
   :header-rows: 1

   * - Field
     - 48.3 dB-Hz
     - Strong signal
   * - ``seg_len``
     - 48
     - 48
   * - ``dwell_len``
     - 15000
     - 256
   * - ``energy_shift``
     - 0
     - 0
   * - ``input_shift``
     - 7
     - 7
   * - ``thresh_mult``
     - 67929 (1.0365)
     - 85250 (1.3008)
   * - ``floor_shift``
     - 3
     - 3
   * - ``verify_a``, ``verify_b``
     - 2, 3
     - 2, 3
   * - ``holdin_misses``
     - 2
     - 4
   * - ``bin_step``
     - 378302369
     - 0
   * - ``bin_count``
     - 13
     - 1
   * - ``code_blocks``
     - 1
     - 1
   * - ``holdin_shift``
     - 10
     - 10
   * - ``holdin_mult``
     - 254 (0.992)
     - 320 (1.25)

We chose these values as follows.

- A half-symbol is 20.833 MS/s / 432 kHz = 48.225 samples. M = 48 is the
  largest length below it and differs from it by 0.225 sample, so the
  transition offset cycles through the segment every 214 half-symbols.
- The segment SNR at 48.3 dB-Hz is -8.1 dB before losses. The average losses
  of the architecture (0.3 dB Doppler, 1.1 dB straddle, 0.2 dB band-limiting,
  3 dB data transitions) and 0.1 dB of requantization leave -12.8 dB. With
  N = 15,000 (34.6 ms) and the threshold for 1 % false alarms per dwell over
  the 2046 distinct cells of the code, that alone would give a detection
  probability per dwell of about 0.97. The signal also raises the floor by
  about 1.45 %, and the straddle changes from dwell to dwell, so the
  double-precision model detects in only about 0.80 of the dwells at this N
  (see Detection at the design point, which also gives the dwell length and
  bin count that restore 0.97).
- ``thresh_mult`` for both columns is the 1 % entry of the analytic table for
  2046 cells that ``dv/tb/acq_stats`` computes (``+analytic``). That table is
  known to be high for short dwells, so the strong-signal rate at N = 256 is
  1 % or less.
- ``input_shift`` = 7 with ``agc_ref`` = 640 puts the noise at 3.1 LSB rms per
  rail after the shift. The noise mean per segment is then about 920, so F is
  about 1.4e7 at N = 15,000, far above the 10^5 that the threshold resolution
  needs, and no cell comes near 2^32. No energy shift is needed.
- Verify (2 of 3) passes with a probability of about 0.90 at 0.8 per dwell.
  A noise peak passes verify with a probability near 10^-9, because the five window
  cells cross at about 5e-6 per dwell each.
- Two missed hold-in dwells (69 ms) drop PN lock. A dropout of a few
  milliseconds removes less than 10 % of the signal energy of one hold-in
  dwell, which keeps it above the threshold.
- At 60 kHz the code Doppler is 88 chip/s. A quarter-chip slip per 34.6 ms
  dwell allows 7.2 chip/s of residual, so the bins are 14 chip/s apart
  (``bin_step`` = 2 x 14 / 20.833e6 x 2^48). Thirteen bins cover
  +-91 chip/s, which includes the 0.3 chip/s that 500 Hz/s adds during a full
  search of 0.45 s. The same word serves at 5 Mchip/s, where +-143 chip/s needs
  21 bins.
- 2046 half-chips fit in one block.
- ``holdin_shift`` = 10 gives the despread prompt (sample times the shaped chip
  over 8) the same requantized noise level as the samples. The shaped replica
  passes only the in-band part of the noise that the plain search replica
  collects, so the noise mean of H is below F. From the front-end impulse
  response and the replica rule of ``rtl/codegen/gen_shaped.py`` with white
  ADC noise and random chips we computed 0.969 F. With a perfect prompt the
  signal adds about 7.1 % of F at 48.3 dB-Hz, and the standard deviation of
  H over one dwell is 0.8 % of F for independent pieces.
- ``holdin_mult`` = 254 puts T_h at 0.992 F. The first value, 257 (1.004),
  assumed a perfect prompt. We traced two top-level runs of the 2 kHz
  design-point signal with a print added to a copy of the hold-in block (no
  make target gives these figures). With the signal removed on
  the entry into CODE_PULLIN, three dwells gave H = 0.956 F each, 1.3 % below
  the computed ratio. With the signal present, two dwells gave 1.015 F and
  1.018 F, because the code loop in pull-in leaves the prompt about 1.8 dB
  below the ideal. At 0.992 F the threshold sits about 4.5 standard
  deviations above the noise and 3 below that signal level.
- The acq_stats hold-in runs measure these ratios on the engine with a
  floor trained on the same signal (``acq_stats.holdin_noise`` and
  ``holdin_signal_000``, ``_010``, ``_020`` at N = 1,500, and the release runs
  ``holdin_noise_design_point`` and ``holdin_signal_design_point`` at
  N = 15,000). Noise alone gives 0.970 F (model 0.969). The signal also
  raises F itself by about 1.5 %, because the floor is trained with it
  present, so a perfect prompt gives 1.026 F at N = 15,000 (model 1.025)
  and not the 1.07 F above. This also explains the traced 0.956 F, whose
  floor was formed with the signal present. The dwell-to-dwell spread is the
  independent-piece figure (0.022 to 0.028 at N = 1,500), so the small spread
  of the traced runs came from outside the engine.
- The hold-in margin at the design point is therefore small. From the model
  with a Gaussian spread, a dwell at 0.992 F misses with a probability of
  3e-5 with a perfect prompt and 0.14 with 1.8 dB of prompt loss, and two
  misses in a row (the reset ``holdin_misses``) come with 1e-9 and 0.019.
  A larger margin needs a lower ``holdin_mult`` or longer hold-in dwells.
  From the same model, hold-in dwells of 2N pieces (half the spread) with
  T_h = 0.980 F (``holdin_mult`` = 251) give 2e-5 false holds per dwell, a
  miss probability of 2e-4 at 1.8 dB of prompt loss (3e-8 for two in a row)
  and 0.044 at 3 dB, at the cost of 138 ms from a lost signal to PN loss.
  Neither change is built, and more misses alone did not hold PN lock in the
  traced top-level runs, where the prompt stayed low for over 100 ms.
- The strong-signal column keeps the settings with which the first top-level
  runs acquired at 60 dB-Hz. There the peak cell stood about 1.6 times above
  the floor, and 1.25 for hold-in gives 3e-5 false holds per dwell with noise
  only at N = 256.

False alarms and detection
--------------------------

Model
~~~~~

The expected false-alarm and detection rates come from a double-precision
model of the engine, ``dv/models/acq_float``. It takes the stored samples as
they reach the engine (12-bit I and Q, with no requantization), correlates
each segment with the ±1 code line at all 4096 hypotheses, adds
C_I^2 + C_Q^2 over the dwell, and keeps the floor recursion, the training
dwell and the dwell timing of this note. A dwell detects when its largest
cell is above m F, where m = ``thresh_mult`` / 65536. Nothing in the model is
rounded or saturated.

The testbench ``dv/tb/acq_stats`` runs the model beside the engine on the same
samples, or alone with ``+model_only`` for long Monte Carlo runs. Beside the
engine it starts each dwell after the decision of the engine, not after its
own estimate of it, so that both use the same segments. The stimulus
comes from a baseband generator in the front-end output format, which gives
12-bit I and Q at 20.833 MS/s with white Gaussian noise of 401 LSB rms per
rail (the level that ``agc_ref`` = 640 holds) or 284 LSB (3 dB lower). For
detection it adds the Bi-phase-L, PN-spread carrier at the set C/N0.
Front-end band-limiting is left out, so the detection figures carry no
band-limiting loss. Engine and model see identical samples, so their
comparison is not affected. A stand-in
for the code generator supplies the prompt replica with the code held, and a
stand-in for the supervisor sets the receive state. After a detection it
passes through AGC_SETTLE for four cycles and enters PN_SEARCH again, so no
verify dwells are run.

Cell correlation
~~~~~~~~~~~~~~~~

The independent-cell formula of the threshold multiple section fails for
short dwells. All 4096 coherent sums of a segment are formed from the sums of
the samples that share a code-line position, and a segment holds only about
2 M Rc / 20.833 MHz + 1 positions (10 at M = 32 and 15 at M = 48 at
3.08 Mchip/s). Over N segments the 2046 distinct cells of a 1023-chip code
therefore depend on about 10 N to 15 N complex values. At N = 4 that is far
fewer than the cells, the largest cell spreads less than the formula
assumes, and the formula sets the threshold much too high (m = 3.81 against
3.12 from the model for 30 % per dwell at M = 32). We take the multiples for
short dwells from the model by Monte Carlo and use the formula only where N
times the positions per segment is far above the number of cells.

Threshold table
~~~~~~~~~~~~~~~

Each Monte Carlo run follows the test procedure. Every enable starts with a
training dwell and is followed by 200 decision dwells (500 at M = 32), and the
noise level alternates between 401 and 284 LSB from one enable to the next.
For a rate p the multiple is the (1 - p) quantile of the largest cell over
the floor, taken over all decision dwells. With 200,000 dwells the rate at
that multiple is known to about ±1.3 % of p at 10 % and ±4 % at 1 % (95 %).
The analytic rows use the formula with 2046 independent cells and an exact
floor. At N = 256 they agree with the model within its Monte Carlo spread,
so we use them for the long dwells. Entries are ``thresh_mult`` with m in
parentheses, for a 1023-chip Gold code at 3.08 Mchip/s and ``floor_shift`` =
3.

.. list-table::
   :header-rows: 1

   * - M, N, method (dwells)
     - 30 % per dwell
     - 10 % per dwell
     - 3 % per dwell
     - 1 % per dwell
   * - 48, 4, model (200,000)
     - 220589 (3.3659)
     - 255635 (3.9007)
     - 287671 (4.3895)
     - 313685 (4.7865)
   * - 32, 4, model (200,000)
     - 204248 (3.1166)
     - 241533 (3.6855)
     - 275813 (4.2086)
     - 304307 (4.6434)
   * - 48, 256, model (10,000)
     - 80652 (1.2307)
     - 82513 (1.2591)
     - 84029 (1.2822)
     - 85314 (1.3018)
   * - any M, 256, analytic
     - 81199 (1.2390)
     - 82657 (1.2612)
     - 84058 (1.2826)
     - 85250 (1.3008)
   * - any M, 8000, analytic
     - 68189 (1.0405)
     - 68420 (1.0440)
     - 68640 (1.0474)
     - 68826 (1.0502)
   * - any M, 15000, analytic
     - 67467 (1.0295)
     - 67635 (1.0320)
     - 67794 (1.0345)
     - 67929 (1.0365)

The rows were made with these commands after ``make tb TB=acq_stats``::

    build/acq_stats/Vtb +case=dv/tests/cases/acq_stats_false_alarm_30.txt +model_only \
        +thresh_mult=206000 +enables=1000 +seed=9301 +table=0.3,0.1,0.03,0.01
    build/acq_stats/Vtb +case=dv/tests/cases/acq_stats_false_alarm_10.txt +model_only \
        +thresh_mult=247000 +enables=400 +seed=9302 +table=0.3,0.1,0.03,0.01
    build/acq_stats/Vtb +case=dv/tests/cases/acq_stats_false_alarm_30.txt +model_only \
        +seg_len=48 +dwell_len=256 +thresh_mult=82000 +enables=50 +dwells_per_enable=200 \
        +seed=9303 +table=0.3,0.1,0.03,0.01
    build/acq_stats/Vtb +case=dv/tests/cases/acq_stats_detect.txt +analytic=256,8000,15000

Detection model
~~~~~~~~~~~~~~~

The detection case is 48.3 dB-Hz with M = 50 and N = 8000 (19.2 ms per
dwell), where the probability is near one half. The symbol rate is
208.021 ksym/s, so a half-symbol is 50.075 samples, 0.075 sample longer than
M, and the transition offset takes 667 segments to move through a segment.
The carrier is 60 kHz off, and the code runs 6.96 chip/s faster than the
replica (half of a ``bin_step`` of 3.76e8). ``thresh_mult`` = 68826
is the analytic value for 1 % false alarms per dwell. Over 1000 decision
dwells the model detects in 446 of them, which is 0.446 (95 % interval 0.416
to 0.477)::

    build/acq_stats/Vtb +case=dv/tests/cases/acq_stats_detect.txt +model_only \
        +enables=20 +dwells_per_enable=50 +seed=9401

The same command with ``+enables=10 +seed=9402`` gave 224 of 500 (0.448),
so the two runs together give 0.447 over 1500 dwells (0.421 to 0.472). The
tests use 0.446.

Detection at the design point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the design point (``acq_stats_design_point``: M = 48, N = 15,000, 48.3
dB-Hz, 60 kHz of carrier and a quarter bin of code Doppler) the model detects
in 160 of 200 dwells, 0.800 (0.739 to 0.850). We ran the model twice on the
same noise, once with the signal and once without it (``+no_signal``), and
compared the two runs dwell by dwell. A third run kept the signal and left
out the noise (``+signal_only``), which gives the signal energy of every cell
directly. Energies below are relative to the noise mean of a cell.

.. list-table::
   :header-rows: 1

   * - Quantity (200 decision dwells, seed 9701)
     - With the signal
     - Noise only
   * - floor F before the dwell
     - +1.446 % (sd 0.020 % over the dwells)
     - reference
   * - mean of the cells more than four half-chips from the signal
     - +1.438 %
     - reference
   * - signal energy of the best cell, noiseless run (40 dwells)
     - 0.0606 (0.047 to 0.073)
     - 0
   * - dwells with the largest cell above the threshold
     - 160 (0.800)
     - 198 (0.990) with the threshold of the noise-only floor

The shortfall comes from the floor. Every cell away from the peak correlates
the signal with a code that matches it only by chance. A segment holds about
seven chips, so this partial correlation is a sum of a few runs of equal
samples, and it adds about three quarters of the samples per chip times the
per-sample SNR to every such cell (even shifts leave runs of one chip, odd
shifts runs of half a chip, less the runs cut by the segment edges and by
data transitions). At 3.08 Mchip/s and 48.3 dB-Hz this is 1.49 % by that
count and 1.45 % as measured. The floor and the threshold rise with it, but
the peak cell, whose code matches, does not. The threshold therefore climbs
by 1.5 % of the noise mean towards a peak that stands only about 6 % above
the noise, and the same dwells judged against the noise-only floor detect in
0.99 of the cases. The same rise is the 1.5 % by which the hold-in floor reads
high (Settings at the design point). It scales with the samples per chip, so
it is about 0.6 times as large at 5 Mchip/s.

A smaller part comes from the straddle. The best cell of a dwell holds from
0.047 to 0.073, depending on where the code offset falls between two
hypotheses, and a Gaussian estimate with the average straddle loss overstates
the detection probability of the worst dwells.

The corrected estimate (``+estimate``) raises the threshold by the floor rise,
correlates neighbouring cells by 0.25, and draws the straddle of each dwell.
With the straddle of rectangular chips it gives 0.64 at N = 15,000, which is
low, because the straddled cells of the model hold 0.004 to 0.008 more than a
triangular correlation gives, for a reason we have not found. With the cell
energies of the noiseless run (``+cells_from``) it gives 0.78, against 0.80
from the model. The 0.3 dB of band-limiting and requantization that the model
leaves out lower it further (``+extra_loss_db=0.3``)::

    build/acq_stats/Vtb +case=dv/tests/cases/acq_stats_design_point.txt +model_only \
        +enables=1 +dwells_per_enable=40 +seed=9701 +dwell_report +signal_only > signal_only.log
    build/acq_stats/Vtb +case=dv/tests/cases/acq_stats_design_point.txt \
        +estimate=15000,20000,25000,30000 +cells_from=signal_only.log

.. list-table::
   :header-rows: 1

   * - N
     - ``thresh_mult`` (1 %)
     - Dwell
     - Former estimate, model losses
     - Corrected estimate
     - Corrected, 0.3 dB more loss
     - Model
   * - 15,000
     - 67929
     - 34.6 ms
     - 0.99
     - 0.78
     - 0.70
     - 0.800 (0.739 to 0.850), 200 dwells
   * - 20,000
     - 67605
     - 46.1 ms
     - 1.00
     - 0.91
     - 0.86
     - not run
   * - 25,000
     - 67385
     - 57.6 ms
     - 1.00
     - 0.97
     - 0.94
     - 0.975 (0.929 to 0.992), 120 dwells
   * - 30,000
     - 67222
     - 69.1 ms
     - 1.00
     - 0.99
     - 0.98
     - 1.000 (0.969 to 1.000), 120 dwells

The model runs at N = 25,000 and 30,000 use the cases
``acq_stats_design_point_25000`` and ``_30000`` with ``+model_only +enables=2
+dwells_per_enable=60`` and seeds 975 and 976. Their code Doppler is a quarter
of the bin spacing that each dwell length needs.

To reach the detection probability of about 0.97 per dwell that the design
point was sized for, N must grow to 25,000 segments. The quarter-chip slip per
dwell then allows 4.34 chip/s of residual, so the bins are 8.68 chip/s apart
(``bin_step`` = 234562481), and 21 bins cover ±91 chip/s at 3.08 Mchip/s (33
bins cover ±143 chip/s at 5 Mchip/s). A search over every bin then takes 1.21 s
in place of 0.45 s. With the engine's own losses N = 25,000 gives about 0.94
by the corrected estimate, and N = 30,000 (26 bins of 7.23 chip/s,
``bin_step`` = 195468734) gives 0.98. The register reset values still hold
the N = 15,000 column of Settings at the design point.

False alarms at the design-point dwell
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The floor of one dwell spreads by about 2.6e-3 at N = 15,000 (Threshold
multiple), so the rate of each dwell moves by about 40 % rms and its mean
rises. The model was run with noise only at M = 48 and N = 15,000, counted as
the tests count, from the first dwell after each enable, with the noise level
alternating by 3 dB between enables and 100 decision dwells per enable. The
rates at the analytic multiples for 10 %, 3 % and 1 % per dwell (2046 cells)
come from the peak over the floor of every dwell::

    build/acq_stats/Vtb +case=dv/tests/cases/acq_stats_false_alarm_design_point.txt +model_only \
        +thresh_mult=67929 +enables=30 +dwells_per_enable=100 +seed=9801 +verbose

.. list-table::
   :header-rows: 1

   * - Programmed rate (``thresh_mult``)
     - Limits
     - All 2598 dwells
     - First 15 after training
   * - 10 % (67635)
     - 0.080 to 0.120
     - 266, 0.102 (0.091 to 0.115)
     - 43 of 390, 0.110 (0.083 to 0.145)
   * - 3 % (67794)
     - 0.024 to 0.036
     - 91, 0.035 (0.029 to 0.043)
     - 18 of 390, 0.046 (0.029 to 0.072)
   * - 1 % (67929)
     - 0.008 to 0.012
     - 26, 0.010 (0.007 to 0.015)
     - 6 of 390, 0.015 (0.007 to 0.033)

The run was stopped during its 26th enable, after 2598 decision dwells. Over
all dwells the rate at the 10 % multiple lies inside ±20 % of the programmed
rate, and the 1 % design-point rate is on target but not resolved to ±20 % by
this many dwells. At 3 % the rate is 17 % high and its interval reaches past
the limit. The first 15 dwells after each training dwell run higher at every
rate (by about half at 3 % and 1 %), since the floor then still carries much
of the spread of that single dwell. A larger ``floor_shift`` or a longer
training would lower this excess, and neither has been run.

On the engine the release list holds ``false_alarm_design_point``, which pools
eight shares of two enables of 56 dwells at the 10 % multiple (67635), 896
dwells in all, against ±20 % of 0.1. It takes about 10^10 cycles and has not
been run. The 1 % rate would need about ten times as many dwells.

Handover model
~~~~~~~~~~~~~~

``dv/models/acq_handover`` is a double-precision model of the code-rate
handover, written from doc/interface.rst (Acquisition handover). It forms the
fraction, the coarse drift and the retune, the predicted centre of every
verify dwell with its 25-hypothesis window, the residual over a span of at
least NM samples and the slew to the predicted position at the slew's end.
The acq_stats bench runs it with ``+handover_model`` over many verify
sequences. The signal is built sample by sample as in the detection runs
(rectangular chips, Bi-phase-L data, 60 kHz of carrier, no requantization),
with its code rate offset from the detecting bin by the start error plus a
uniform part of up to half a bin either way. Each dwell correlates the window
and its two neighbours, and 32 cells away from the signal stand in for the
cell mean of the floor. A sequence starts with a detection dwell whose
largest cell near the signal crosses the threshold, so search false alarms
elsewhere are left out. Decisions come M + 4 samples after the last sample of
a dwell and two segments pass between dwells.

The errors are the closed rate less the code rate of the stimulus, and the
code left between the prompt and the received code at the end of the final
slew. The table is for the design-point case
``acq_handover_design_point`` (M = 48, N = 15,000, 2 of 3, bins of 14 chip/s)
with 60 trials per row at 3.08 Mchip/s (seeds 8100 to 8114) and 40 at
5 Mchip/s (seeds 8200 to 8214), so the 99 % column of a row is close to its
largest error. A failed verify is one that the model ends without a pass, and it has
no errors::

    build/acq_stats/Vtb +case=dv/tests/cases/acq_handover_design_point.txt +handover_model \
        +chip_rate=3.08e6 +cn0_dbhz=51.3 +start_bins=4 +trials=60 +seed=8109

.. list-table::
   :header-rows: 1

   * - C/N0, start error
     - Passed (detected)
     - Rate error, mean and sd
     - Rate error, 99 %
     - Code left, sd
     - Code left, 99 %
   * - 3.08 Mchip/s, 48.3 dB-Hz, 0 bins
     - 41 (48)
     - -1.0, 3.4 chip/s
     - 7.4 chip/s
     - 0.16 chip
     - 0.31 chip
   * - 3.08 Mchip/s, 48.3 dB-Hz, 1 bin
     - 34 (46)
     - +0.4, 3.5 chip/s
     - 8.8 chip/s
     - 0.15 chip
     - 0.29 chip
   * - 3.08 Mchip/s, 48.3 dB-Hz, 2 bins
     - 16 (27)
     - -1.0, 3.1 chip/s
     - 5.0 chip/s
     - 0.18 chip
     - 0.28 chip
   * - 3.08 Mchip/s, 48.3 dB-Hz, 3 bins
     - 5 (8)
     - +0.3, 4.4 chip/s
     - 5.9 chip/s
     - 0.05 chip
     - 0.07 chip
   * - 3.08 Mchip/s, 48.3 dB-Hz, 4 bins
     - 0 (3)
     - none
     - none
     - none
     - none
   * - 3.08 Mchip/s, 51.3 dB-Hz, 0 bins
     - 60 (60)
     - -0.6, 2.7 chip/s
     - 4.9 chip/s
     - 0.19 chip
     - 0.33 chip
   * - 3.08 Mchip/s, 51.3 dB-Hz, 1 bin
     - 60 (60)
     - -0.1, 2.5 chip/s
     - 6.1 chip/s
     - 0.13 chip
     - 0.27 chip
   * - 3.08 Mchip/s, 51.3 dB-Hz, 2 bins
     - 60 (60)
     - +0.1, 3.7 chip/s
     - 11.9 chip/s
     - 0.17 chip
     - 0.31 chip
   * - 3.08 Mchip/s, 51.3 dB-Hz, 3 bins
     - 59 (59)
     - -0.1, 6.3 chip/s
     - 14.2 chip/s
     - 0.18 chip
     - 0.48 chip
   * - 3.08 Mchip/s, 51.3 dB-Hz, 4 bins
     - 48 (48)
     - +0.6, 11.8 chip/s
     - 32.8 chip/s
     - 0.27 chip
     - 0.64 chip
   * - 3.08 Mchip/s, 60.0 dB-Hz, 0 bins
     - 60 (60)
     - -0.1, 2.1 chip/s
     - 4.1 chip/s
     - 0.17 chip
     - 0.29 chip
   * - 3.08 Mchip/s, 60.0 dB-Hz, 1 bin
     - 60 (60)
     - -0.2, 1.8 chip/s
     - 4.5 chip/s
     - 0.12 chip
     - 0.25 chip
   * - 3.08 Mchip/s, 60.0 dB-Hz, 2 bins
     - 60 (60)
     - +0.1, 1.0 chip/s
     - 2.5 chip/s
     - 0.16 chip
     - 0.26 chip
   * - 3.08 Mchip/s, 60.0 dB-Hz, 3 bins
     - 60 (60)
     - +0.0, 1.7 chip/s
     - 4.7 chip/s
     - 0.16 chip
     - 0.29 chip
   * - 3.08 Mchip/s, 60.0 dB-Hz, 4 bins
     - 60 (60)
     - -0.2, 4.1 chip/s
     - 9.3 chip/s
     - 0.15 chip
     - 0.33 chip
   * - 5.00 Mchip/s, 48.3 dB-Hz, 0 bins
     - 35 (35)
     - +0.5, 3.3 chip/s
     - 7.0 chip/s
     - 0.15 chip
     - 0.35 chip
   * - 5.00 Mchip/s, 48.3 dB-Hz, 1 bin
     - 30 (33)
     - -0.1, 3.0 chip/s
     - 6.1 chip/s
     - 0.14 chip
     - 0.28 chip
   * - 5.00 Mchip/s, 48.3 dB-Hz, 2 bins
     - 15 (19)
     - +0.5, 3.5 chip/s
     - 7.2 chip/s
     - 0.13 chip
     - 0.24 chip
   * - 5.00 Mchip/s, 48.3 dB-Hz, 3 bins
     - 5 (11)
     - +9.9, 9.6 chip/s
     - 19.0 chip/s
     - 0.22 chip
     - 0.52 chip
   * - 5.00 Mchip/s, 48.3 dB-Hz, 4 bins
     - 0 (4)
     - none
     - none
     - none
     - none
   * - 5.00 Mchip/s, 51.3 dB-Hz, 0 bins
     - 40 (40)
     - +0.1, 2.0 chip/s
     - 4.7 chip/s
     - 0.17 chip
     - 0.34 chip
   * - 5.00 Mchip/s, 51.3 dB-Hz, 1 bin
     - 40 (40)
     - -0.5, 2.3 chip/s
     - 4.8 chip/s
     - 0.14 chip
     - 0.33 chip
   * - 5.00 Mchip/s, 51.3 dB-Hz, 2 bins
     - 40 (40)
     - -0.5, 2.7 chip/s
     - 6.3 chip/s
     - 0.17 chip
     - 0.30 chip
   * - 5.00 Mchip/s, 51.3 dB-Hz, 3 bins
     - 40 (40)
     - -0.7, 6.2 chip/s
     - 13.5 chip/s
     - 0.18 chip
     - 0.40 chip
   * - 5.00 Mchip/s, 51.3 dB-Hz, 4 bins
     - 40 (40)
     - +0.4, 10.1 chip/s
     - 18.6 chip/s
     - 0.23 chip
     - 0.54 chip
   * - 5.00 Mchip/s, 60.0 dB-Hz, 0 bins
     - 40 (40)
     - +0.5, 2.0 chip/s
     - 4.1 chip/s
     - 0.18 chip
     - 0.28 chip
   * - 5.00 Mchip/s, 60.0 dB-Hz, 1 bin
     - 40 (40)
     - +0.1, 1.9 chip/s
     - 4.0 chip/s
     - 0.13 chip
     - 0.26 chip
   * - 5.00 Mchip/s, 60.0 dB-Hz, 2 bins
     - 40 (40)
     - -0.2, 1.1 chip/s
     - 2.6 chip/s
     - 0.16 chip
     - 0.28 chip
   * - 5.00 Mchip/s, 60.0 dB-Hz, 3 bins
     - 40 (40)
     - -0.1, 1.5 chip/s
     - 4.7 chip/s
     - 0.16 chip
     - 0.28 chip
   * - 5.00 Mchip/s, 60.0 dB-Hz, 4 bins
     - 40 (40)
     - -0.9, 3.9 chip/s
     - 11.5 chip/s
     - 0.15 chip
     - 0.35 chip

Pooled over the start errors, the 99 % bounds are these.

.. list-table::
   :header-rows: 1

   * - C/N0
     - Rate error, 3.08 Mchip/s
     - Code left, 3.08 Mchip/s
     - Rate error, 5 Mchip/s
     - Code left, 5 Mchip/s
   * - 48.3 dB-Hz
     - 8.8 chip/s (96 passes)
     - 0.31 chip
     - 19 chip/s (85 passes)
     - 0.52 chip
   * - 51.3 dB-Hz
     - 24 chip/s (287)
     - 0.51 chip
     - 17 chip/s (200)
     - 0.44 chip
   * - 60 dB-Hz
     - 7.8 chip/s (300)
     - 0.28 chip
     - 7.0 chip/s (200)
     - 0.28 chip

At 48.3 dB-Hz a start error of three or four bins rarely detects at all. The
largest errors come with a start error of three or four bins (33 chip/s and
0.64 chip at 51.3 dB-Hz and 3.08 Mchip/s). Four rows were repeated with 200
sequences each at 3.08 Mchip/s (seeds 8400 to 8403). At 51.3 dB-Hz the 99 %
bounds are 29.1 chip/s and 0.64 chip with four bins (163 passes) and
23.5 chip/s and 0.49 chip with three (196). At 48.3 dB-Hz they are 9.4 chip/s
and 0.33 chip with no bin error (140 passes of 158 detections) and 7.9 chip/s
and 0.33 chip with one (125 of 150). With 2 of 3 a verify usually passes on the
detection dwell and two verify dwells, so only one position lies at the rate
in use, no residual is formed, and the closed rate rests on the coarse drift
between two peaks smeared over four half-chips. The code loop's proportional
range without the wide start is 6, 12 and 60 chip/s at these C/N0
(doc/dll.rst, Wide start at the design point), so the error lies inside it
only at 60 dB-Hz. With the three wide gears (48 chip/s at 48.3 dB-Hz) it lies
inside at every C/N0.

Handover of the engine
~~~~~~~~~~~~~~~~~~~~~~

The ``handover_*`` tests of acq_stats run the engine with the code generator
model as its replica source, so the bin offset and every slew act on the
replica, and a stimulus whose code rate and delay are known. Each trial goes
from IDLE through a training dwell and search to a verify pass. The closed
rate of ``acq_dll_handover`` is compared with the code rate of the stimulus,
and the code left at ``acq_supervisor_verified`` with zero. Each test first
runs the handover model on the same setting (200 sequences) and requires
every trial to lie inside the model's 99 % bounds. The dwells are 1,000
segments with bins of 217 chip/s (a quarter chip per dwell), and 55.2 dB-Hz
gives the peak the deflection that 48.3 dB-Hz gives at N = 15,000.

.. list-table::
   :header-rows: 1

   * - Test
     - Setting
     - Engine, closed rate less stimulus
     - Engine, code left
     - Model 99 % bounds
   * - ``handover_3m08``
     - 3.08 Mchip/s, 55.2 dB-Hz, 1 bin
     - +74, -56, +246 chip/s
     - 0.42, 0.96, 1.38 chip
     - 116 chip/s, 0.30 chip
   * - ``handover_5m``
     - 5 Mchip/s, 55.2 dB-Hz, 2 bins
     - -360, +383, +423 chip/s
     - 0.26, 0.99, 0.88 chip
     - 196 chip/s, 0.40 chip
   * - ``handover_0m5``
     - 0.5 Mchip/s, 10 ksym/s, 60 dB-Hz, 2 bins
     - -360, -334 chip/s
     - 0.07, -0.07 chip
     - 198 chip/s, 0.47 chip
   * - ``handover_wrap``
     - 1023 chips, peak from hypothesis 2 across 0 to 2045, 3 of 3
     - -434, -434 chip/s
     - -0.09, -0.09 chip
     - 74 chip/s, 0.28 chip
   * - ``handover_long_code``
     - 5000 chips in three blocks, peak across the edge at 4095, 3 of 3
     - +434, +434 chip/s
     - 1.44, 1.44 chip
     - 62 chip/s, 0.30 chip
   * - ``handover_failed_dwell``
     - 4 bins (4 half-chips per dwell), no signal in the second verify dwell
     - no pass in six detections of either trial
     - none
     - 408 chip/s, 0.61 chip, 200 of 200 passed
   * - ``handover_a1``
     - 1 of 2, 2 bins
     - -360, +352 chip/s
     - 0.03, 0.54 chip
     - 153 chip/s, 0.57 chip

Every test fails and is listed as a known failure. The closed rate is the rate
of the detecting bin whenever a verify has fewer than two positions, which
with the five-hypothesis window happened in every trial whose peak moved more
than about one half-chip per dwell, and the residual of whole positions is off by up
to a half-chip over the span (+246 chip/s in the third ``handover_3m08``
trial, where the closed rate is that of the bin). With A = 1 the retune that
the specification applies after the first verify dwell is missing, so the
bin rate is handed over. At four half-chips per dwell the window loses the
peak after the dwell without signal, and verify never passes. The slew to the
latest peak leaves up to 1.44 chip, against 0.30 to 0.61 chip for the slew to
the predicted position.

Measured results
~~~~~~~~~~~~~~~~

False alarms are counted over every decision dwell from the first one after
each enable, and detections over every dwell whose maximum crossed the
threshold. Intervals are 95 % Wilson intervals. Besides its rate, a test
checks that training dwells never detect, that every detection agrees with
the peak and threshold in the status, and that the RTL threshold of the first
dwell after an enable stays within 25 % of the scale, against the model on
the same noise, of the last dwell of that enable. A floor kept across the
3 dB level step between enables would be off by a factor of two. The paired
column counts the dwells in which the engine and the model on the same
samples made the same decision.

A false-alarm test passes when its interval lies within ±20 % of the
programmed rate.

Detection is checked on the difference between the engine and the model
rather than on the engine's rate alone. Both decide on the same samples in
every dwell, so their detection probabilities differ by at most the rate at
which their decisions differ, and a one-sided 95 % Clopper-Pearson bound on
that rate bounds the difference. With no differing decision, 59 dwells are
enough for a bound under 5 points, while the engine's rate alone would need
about 1200 dwells for the same tolerance. ``make test`` runs eight shares of
one training dwell and eight decision dwells each (58 million cycles, about
seven minutes on one core), and ``detect_paired`` pools them. A share
requires a model decision for every dwell and the same peak, within two
half-chips, in every dwell where both detect.

.. list-table::
   :header-rows: 1

   * - Test (``make test``)
     - Setting
     - Dwells
     - Measured (interval)
     - Target
     - Paired
   * - ``acq_stats.false_alarm_30``
     - M 48, N 4, 220589
     - 1600
     - 0.310 (0.288 to 0.333)
     - 0.24 to 0.36
     - 1482 of 1600
   * - ``acq_stats.false_alarm_10``
     - M 32, N 4, 241533
     - 6000
     - 0.101 (0.094 to 0.109)
     - 0.08 to 0.12
     - 5817 of 6000
   * - ``acq_stats.detect_share_1`` to ``_8``
     - 48.3 dB-Hz, M 50, N 8000, 68826
     - 8 each
     - 5, 7, 1, 1, 4, 4, 4 and 4 detections
     - a model decision in every dwell
     - 62 of 64
   * - ``acq_stats.detect_paired``
     - as above
     - 64
     - 0.469 (0.352 to 0.589), model 0.446
     - difference bound under 0.05
     - bound 0.095

In two of the 64 dwells the engine detected and the model did not, so the
estimated difference is +3.1 points but the bound is 9.5 points, and
``detect_paired`` is a known failure. With differing decisions at that rate,
about 300 paired dwells would be needed to show the 5-point target.

The release list (``make release``) has not been run as a whole. Its
``false_alarm_3`` case was run once on its own (M 32, N 4, ``thresh_mult``
275813) and gave 883 false alarms in 30,000 dwells, 0.0294 (0.0276 to
0.0314) against limits of 0.024 to 0.036, with 29,650 paired dwells in
agreement. Its ``false_alarm_1`` case (``thresh_mult`` 304307) gave 556 in
60,000 dwells, 0.0093 (0.0085 to 0.0101) against 0.008 to 0.012, with 59,765
in agreement. Both passed. The eight detection runs and their pooled check
have not been run.

Memories
--------

The RAM wrappers are in ``rtl/common``. Both have a registered read: data of
a read issued in cycle t is valid in cycle t + 1 and holds until the next read.
The ASAP7 macros time ``rd_out`` and ``rdata_out`` from the rising clock edge
(0.218 ns), so the macro read is the registered read itself.
``apd_ram_1p`` always maps to one-port macros, which have no write mask and
cannot read in a cycle in which they write (the read data then holds). In
``apd_rf_1r1w`` a read and a write of the same word in the same cycle return
the old data. Its arrays of up to 4096 bits are built from flops inside the
wrapper, and larger ones map to macros.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Ports
     - Macro
   * - ``apd_ram_1p``
     - ``en``, ``we``, ``addr``, ``wdata``, ``rdata``
     - ``fakeram7_64x21`` up to depth 64, ``fakeram7_256x32`` up to depth 256,
       tiled in width (one port, no mask)
   * - ``apd_rf_1r1w``
     - ``rd_en``, ``rd_addr``, ``rd_data``, ``wr_en``, ``wr_addr``,
       ``wr_data``
     - ``fakeregfile_128x64`` tiled in width, depth up to 128, mask tied high

The engine uses two 64 x 10 ``apd_ram_1p`` (one ``fakeram7_64x21`` each) for
the segment buffer and sixteen 128 x 64 ``apd_rf_1r1w`` (one
``fakeregfile_128x64`` each) for the cells. The simulation models of the
macros in ``rtl/macro_models`` are written from the Liberty and LEF views.
Their contents start unknown, and the engine reads only words that it has
written.

Checks
------

The bound checker ``apd_acq_checker`` asserts:

- the segment buffer is never written in the bank that the replay reads,
- a complete segment starts its replay in the cycle the replayer is free, and
  a pass or segment never leaves a gap in the replay,
- the lanes finish their drain before the next pass ends,
- a segment energy stays within its bound for the energy shift, and a cell
  that is added to equals the old cell plus the energy or saturates,
- a slew request holds its payload until accepted, is never raised while a
  slew is in progress, is never for zero half-chips, and advances by at most
  64 half-chips,
- no slew is accepted and the code-rate bin does not change while a dwell
  collects its segments, so a dwell never mixes two code alignments,
- a detection is above the threshold in use,
- no detection is reported from a training dwell,
- the handover pulses exactly with ``acq_supervisor_verified``, and the bin
  reads zero after it and changes outside PN_SEARCH only to zero,
- a hold-in miss pulse lasts one cycle and follows a cycle in a hold-in
  state.

The bound checker ``apd_acq_codeline_checker`` asserts that the code line is
never reloaded from the snapshot in the cycle that writes the snapshot.

At the top level ``apd_acq_rule_checker`` asserts the rule on M and the
symbol rate (see M and the symbol rate).

The replay checks above cover the boundaries between passes, between
segments and between dwells, because the replay runs the same way whether a
segment belongs to a dwell or not. A dwell abandoned by a state change drops
its segments as described under Dwell timing. Slews and bin changes happen
only between dwells.

Verification status
-------------------

The smoke testbench ``dv/tb/acq_smoke`` drives the engine with a stand-in code
generator (3.08 Mchip/s, random 1023-chip or 3000-chip code) and a known code
delay. It checks every register-file read and write against a model written
from this note, cell for cell and at the stated cycles, and checks the peak,
threshold, floor and crossing count of every dwell. All tests run with the
bound checker and from random initial state.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``search_verify_m48``, ``_m32``, ``_m64``
     - a delay of 1500, 37 or 4000 half-chips is found, verified 2 of 3,
       slewed out exactly, held, and PN lock drops two hold-in dwells after
       the signal is removed
   * - ``noise_search_bins_blocks``
     - noise only with 3 bins and 2 code blocks: no detection, the bin order,
       one 4096-half-chip slew per dwell, and one search wrap
   * - ``verify_fail_resumes_search``
     - the signal is removed after a detection: verify fails after two dwells
       without a slew, and search resumes at the next position
   * - ``abort_in_dwell``
     - IDLE in mid-dwell: no decision, then a training dwell and a detection
   * - ``reset_in_dwell``
     - reset in mid-dwell with a sample in the first cycle after it: outputs
       cleared, then a search from scratch
   * - ``training_on_dwell_change``
     - a new dwell length makes the next dwell a training dwell
   * - ``verify_wrap_high``
     - 2048-chip code, search peak at 4095, then the signal moves one
       half-chip later: verify follows it to hypothesis 0 and needs no slew
   * - ``verify_wrap_low``
     - 1500-chip code, search peak at 0, then the signal moves one half-chip
       earlier: verify follows it to hypothesis 2999 and slews by it
   * - ``slew_idle_and_restart``
     - IDLE in the middle of a block slew drops it without a new request, and
       a search restart in the cycle of the next acceptance waits for that
       slew, with no second request and no segment from before its end
   * - ``verify_slew_to_search``, ``verify_slew_race``
     - the supervisor leaves verify during the final slew, or in the cycle of
       its acceptance: no verified pulse, one slew, the next search dwells
       only after the slew and finds the remaining delay

The unit testbench ``dv/tb/acq`` drives the engine with the code generator
model (``dv/models/codegen_model``) as its replica source and a signal whose
code position is kept apart from the replica slews, so every slew can be
checked against the known stimulus delay. The bit-true model
``dv/models/acq_model`` computes every cell, and the bench checks each
register-file write cell for cell, each read before an add, and the peak,
threshold, floor, crossing count, bin and restart count of every dwell. It
also predicts every event pulse and slew request. All tests run with the bound
checker and from random initial state.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``detect``, ``detect_far``, ``m32``, ``m64_clamped``
     - search, verify and the slew onto delays of 700, 3001, 4094 and 1
       half-chips, with residual carrier, M of 32 and a clamped 100, energy
       shift and input clamping
   * - ``noise_only``
     - false alarms that fail verify, and search resuming four times
   * - ``bins``, ``code_blocks``
     - the bin order and offsets, 4096-half-chip block slews, and the search
       restart with its pulse and ``wrap_count``
   * - ``bins_restart``
     - false alarms in bins other than 0: verify holds the bin, search resumes
       at the next position, and a search after IDLE starts at bin 0
   * - ``restart``, ``reset_mid_dwell``, ``training_triggers``
     - a training dwell after an enable, after a reset in mid-dwell, and after
       each change of M, dwell length, energy shift and input shift, and none
       after a change of the threshold multiple or floor gain (six in all)
   * - ``doppler_60khz_m64``
     - detection, verify and slew with 60 kHz of residual carrier at M = 64
   * - ``code_doppler``, ``window_wrap``, ``window_wrap_2047``
     - verify following a drifting peak, across the low edge of a 2048-chip
       code and across the high edge of a 2047-chip code (hypothesis 4096
       read as 2)
   * - ``verify_max_drift``
     - a code drift of half a half-chip per dwell, the most the bins leave,
       followed through five verify dwells
   * - ``long_code_high_edge``, ``long_code_low_edge``
     - a 5000-chip code in three blocks with the peak two half-chips inside an
       edge of a block and drifting across it during a five-dwell verify: the
       recentre slew (a delay or an advance), five crossings, and a final slew
       within one half-chip of the stimulus delay at its acceptance
   * - ``holdin``, ``holdin_margin``
     - hold-in at two prompt levels and PN loss after a fade
   * - ``fast_reacq_inside``, ``fast_reacq_outside``
     - fast reacquisition after PN loss with the code moved by 1 or 2
       half-chips and a window of 2 or 1: a pass with no training dwell, or
       crossings outside the window rejected and a failed verify
   * - ``random_1`` to ``random_6``
     - settings, code, delay, rate offset and signal level drawn from the seed
   * - ``abort_first_sample``, ``abort_replay_start``
     - IDLE in the cycle that stores the first sample of a dwell, or that
       starts the replay of its first segment: no cell is written, no
       decision is made, and the next dwell starts at the right segment
   * - ``verify_entry_in_slew``
     - PN_VERIFY entered while a block slew runs: no slew request until it
       ends
   * - ``bin_step_change``, ``bin_step_sign_change``,
       ``bin_step_change_late``
     - a ``bin_step`` change in mid-dwell (500000 to 300000 in bin 1 of
       four, +500000 to -500000 in bin 1 of five, and changes in bin 3 and
       then bin 2 of six): each later bin lies at offset(n) with the step
       present at its bin change
   * - ``bin_step_change_in_verify``
     - a ``bin_step`` change in a verify dwell started from bin 1: verify
       holds the old offset, and the search that resumes after the failure
       takes the new step for bin 2
   * - ``training_abandon_energy_shift``, ``training_abandon_input_shift``,
       ``training_abandon_seg_len``, ``training_abandon_dwell_len``
     - a setting changed at the PN loss makes the first dwell of the fast
       verify a training dwell, and a timeout abandons it: the next search
       dwell is a training dwell, loads the floor with its cell mean and does
       not detect, although its peak lies above the threshold

The bench also checks the handover in every test. It keeps the verify
positions from the dwell results of the model and the slews it sees, forms the
residual itself, and compares ``acq_dll_handover`` with it at every verified
pulse, as well as the zero bin after it. A final slew after a residual is
checked against the position that the bench predicts from the same residual,
within half a half-chip plus the drift over 8 samples. It expects one
``acq_supervisor_pn_miss`` pulse within 12 cycles of every hold-in dwell that
misses in its hold-in model. It requires ``acq_codegen_bin`` to hold the
offset of the last bin change while a dwell collects its segments. The
handover tests below also compare the closed rate with the rate offset of the
stimulus. They allow 1.5 half-chips over the
span of the positions, since whole positions can each be half a half-chip off.
Their dwells are 100 segments of 48 samples, and the received code drifts
about half a half-chip per dwell (1,100 chip/s, near the 1,270 chip/s that the
36-bit rate holds).

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
     - Closed rate error
     - Delay left
   * - ``handover_closed_rate``
     - 10 of 10 at 5 Mchip/s, -1,100 chip/s
     - -72 chip/s (allowed 354)
     - 1 (0.28 slew drift)
   * - ``handover_failed_dwell``
     - 5 of 6 with the signal removed in the second verify dwell
     - -161 chip/s, residual saturated (allowed 638)
     - 1 (0.28)
   * - ``handover_a1``
     - A = 1: no residual, the rate in use is handed over
     - not added
     - 1 (0.27)
   * - ``handover_wrap``
     - 2048-chip code, the peak crosses from 0 to 4095 during verify
     - +72 chip/s (allowed 354)
     - -1 (-0.91)
   * - ``handover_long_code``
     - 5000-chip code, a recentre slew across the block edge inside the span
     - -101 chip/s (allowed 454)
     - 1 (0.90)
   * - ``handover_0m5``
     - 0.5 Mchip/s, 4 of 8
     - +46 chip/s (allowed 532)
     - 3 (2.03)
   * - ``handover_fast_coast``
     - fast reacquisition: the coasting rate is the rate in use, and the bin
       stays zero from the first handover on
     - exact
     - 0

The delay left is the code delay in half-chips at the verified pulse, with
the part that the code drifted while the final slew ran in parentheses. The
final slew goes to the latest peak, so the rest is the drift over half a dwell
and the rounding of the peak. These are the start phase errors of this
landing. The rate and phase errors at the design point have not been
measured.

Both long-code cases were also run on the design before the recentre, with
the bench and model of that design. Verify failed in both, as the window lost
the peak at the block edge.

The top-level tests program the strong-signal column (N = 256,
``thresh_mult`` = 87585), and ``top_chain_60dbhz`` reaches DATA_VALID with it.
The false-alarm and detection statistics are in the section on false alarms
and detection above.

Design point at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The release list of ``dv/tb/top`` runs the whole chain on the register reset
values with only ``CTRL.ENABLE`` written (``make release``). None of these runs
fits the test budget of ``make test``, because four dwells of 34.6 ms
(training, search and two verify dwells) come before CODE_PULLIN, which is
46 million cycles or about 6.5 minutes at 118,000 cycles/s.

.. list-table::
   :header-rows: 1

   * - Test
     - Signal at 48.3 dB-Hz, 500 Hz/s
     - Result
   * - ``top_design_point_48dbhz`` (xfail)
     - 40 kHz (58.7 chip/s), detected in bin +3 (17 chip/s left)
     - before the wide start of the code loop, PN lock lost at 455 ms; not
       run with it
   * - ``top_design_point_13khz``
     - 13 kHz, detected in bin 0 (19 chip/s left)
     - DATA_VALID at 488 ms, 981 errors in 4,001 symbols
   * - ``top_design_point_13khz_seed2`` (xfail)
     - the same signal on a second seed, detected in bin 0
     - PN lock lost 74 ms after CODE_PULLIN
   * - ``top_design_point_2khz`` (xfail)
     - 2 kHz, detected in bin 0 (2.9 chip/s left)
     - PN lock lost 74 ms after CODE_PULLIN; it reached DATA_VALID at 359 ms
       before the wide start

A search can detect the signal in the bin next to the right one, because a
slip of 0.66 chip per dwell still crosses the threshold at 48.3 dB-Hz. The
code loop then starts up to about 20 chip/s off, which its wide start takes up
(doc/dll.rst). The hold-in margin is small at this C/N0 (Settings at the
design point), and the two failing runs lose PN lock two hold-in dwells into
CODE_PULLIN.

Lint with Verilator ``-Wall`` and slang is clean for the unit, and Yosys
elaborates it with no latch, loop or undriven net. False alarms at the
design-point dwell length are measured on the model only (False alarms at the
design-point dwell). Not yet run: those false alarms on the engine, and a fast
reacquisition at the top level that passes with the carrier and code loop
sides built.

Simulation speed
~~~~~~~~~~~~~~~~

The shadow chain shifts in every cycle, and the coherent sums update only while
a used pass runs. We first built the sums without an enable, since a sum holds
by adding zero outside a used pass, but Verilator then evaluates them in every
cycle and the top-level test ran about a third slower. The enable was put back
for that reason and because it lets the flow gate the clock of idle
correlators. The figures below are cycles per second on one core of the build
machine, measured with ``+test=speed +no_model`` of the smoke testbench and
with the top-level test while other jobs shared the machine, before the enable
was restored.

.. list-table::
   :header-rows: 1

   * - Run
     - Before the area work
     - Now
   * - engine alone, back-to-back dwells
     - 97,000
     - 109,000
   * - engine alone, no dwell
     - 239,000
     - 128,000
   * - ``top_chain_60dbhz``
     - 128,000
     - 84,000

Area
----

The unit was synthesized alone in the ASAP7 flow (slang front end,
``SYNTH_ARGS`` = -noabc, hierarchical, before placement). The cells went
mostly to wide adders and comparators, which the flow builds as Kogge-Stone
trees, and to enable multiplexers, because the library has no enable flop.
We changed the following, with the same cycle timing at every register-file
port and the same cell values:

- The coherent sums use offset-binary terms (see Coherent sums), so each
  correlator has a 4-bit adder and a 6-bit increment per part, no saturation
  and no negation. The group forms the negated sample once.
- The sixteen shadows of a group form a shift chain towards member 0, which
  replaces the 16-way shadow select of each lane and the shadow enables.
- One drain sequencer in ``apd_acq_energy`` drives the controls and the
  register-file addresses of all sixteen lanes, since every group ends its
  pass in the same cycle.
- A lane forms C_I^2 + C_Q^2 plus the rounding term as one carry-save sum of
  the partial products on and above the diagonal of each square, with the
  magnitudes in ones' complement and one correction row each.
- A lane evaluates one cell per cycle (one comparison with the maximum, one
  with T and one add) in place of a pair per two cycles.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells before
     - Cells after
   * - ``apd_acq_correlators``
     - 111,012
     - 63,454
   * - ``apd_acq_codeline``
     - 59,944
     - 61,500
   * - ``apd_acq_lane`` (16)
     - 81,378
     - 47,118
   * - ``apd_acq_segment``
     - 8,245
     - 7,856
   * - ``apd_acq_ctrl``
     - 4,689
     - 5,494
   * - ``apd_acq_energy``
     - 4,429
     - 4,841
   * - ``apd_acq_holdin``
     - 3,948
     - 3,719
   * - ``apd_rf_1r1w`` (16, macro only)
     - 32
     - 32
   * - total
     - 273,677
     - 194,014

We then moved the segment buffer into macros and rebuilt the code line, again
with the same cycle timing at every register-file port and the same cell
values:

- Each segment buffer bank is one ``fakeram7_64x21`` (see Memories), in
  place of 640 flops with their write decoders and read multiplexers.
- The code line reads fixed positions and odd passes replay backwards (see
  Code line). This removes the 16-way tap multiplexers and the per-pass
  reload, and the snapshot is a plain enabled copy of the line. The line grew
  by 78 positions.

The figures below come from one flow setup, used for every column: a copy of
``syn/config.mk`` with ``DESIGN_NAME`` = apd_acq, both macros in
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` and the file lists
``rtl/common/common.f`` and ``rtl/acq/acq.f``, the flow target ``synth``, the
clock and port delays of ``syn/constraints.sdc`` on the engine ports, and the
per-module cell counts of ``synth_stat.txt``. A module whose RTL did not change
moves by up to about 5 % from one run to the next, which is the noise of the flow.

.. list-table::
   :header-rows: 1

   * - Module
     - Before
     - Segment buffer in macros
     - Code line rebuilt
   * - ``apd_acq_codeline``
     - 61,974
     - 61,974
     - 51,025
   * - ``apd_acq_correlators``
     - 66,129
     - 66,129
     - 64,422
   * - ``apd_acq_lane`` (16)
     - 47,482
     - 47,683
     - 48,893
   * - ``apd_acq_segment``
     - 7,856
     - 1,560
     - 1,636
   * - ``apd_acq_ctrl``
     - 6,106
     - 6,170
     - 5,876
   * - ``apd_acq_energy``
     - 4,891
     - 4,891
     - 4,811
   * - ``apd_acq_holdin``
     - 3,886
     - 3,886
     - 3,675
   * - ``apd_rf_1r1w`` (16, macro only)
     - 32
     - 32
     - 32
   * - total
     - 198,356
     - 192,325
     - 180,370
   * - worst setup slack, slow corner
     - +1.131 ns
     - +1.175 ns
     - +1.155 ns

The segment count includes its two macros. In every run the worst path
starts at an input port with its 0.9 ns input delay and ends in
``apd_acq_ctrl``. In the last run the worst register-to-register path in the
code line has +2.47 ns, the worst path into a segment buffer macro (sample to
``wd_in``) has +1.21 ns, the replay address (``addr_in``, with the backward
count) +2.40 ns and the macro read data to the code line +2.54 ns.

The code line still costs about five logic cells per position of its line
and snapshot (4174 each) besides their flops. A variant that took the step of a segment's
first sample into the snapshot while that sample was in stage 1, which leaves
the line a four-way select, came out 1,753 cells larger and was dropped. The
total is still more than twice the 75,000 to 85,000 cells that the
architecture expects.

Reduced size
------------

The parameter ``AcqCorrelators`` of ``apd_acq`` sets the correlator count. It
defaults to the package value of 256, which is the product. A layout build
may set it to 32, 64 or 128. Every group of 16 correlators keeps its own line
slice of 256 positions, its energy lane and its ``fakeregfile_128x64``, so a
reduced build is the full design with groups left out. The segment buffer,
the control and the hold-in are the same at every size.

A reduced build holds the cells of hypotheses 0 to 16 ``AcqCorrelators`` - 1
of each 4096-half-chip block. The control still counts 4096 hypotheses, so a
search steps the replica by 4096 half-chips between blocks and never tests the
hypotheses above the held ones, and a verify window has no cell there. The
lane reduction shifts the cell sum left by log2(256 / ``AcqCorrelators``), so
the floor is the mean over the held cells and ``thresh_mult`` keeps its
meaning. A reduced build is meant for layout and timing and is not a product
configuration.

The testbenches build the full size only. The bench model and the checks of
``dv/tb/acq`` assume sixteen register files and 4096 cells per dwell, so a
reduced build would need a reduced model before it could be checked against
it, which we have not written. The sizes 32, 64 and 128 pass slang and the
Yosys elaboration checks of ``make elab`` with the engine as top, and
Verilator ``-Wall`` reports only the unused upper bits of the verify-window
lane mask and package constants that the engine does not use.

With 64 correlators and the flow setup of the Area section (the parameter set
through ``VERILOG_TOP_PARAMS``), the engine has 54,726 cells, four
``fakeregfile_128x64`` and two ``fakeram7_64x21``, and a worst setup slack of
+1.155 ns.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells at 64 correlators
   * - ``apd_acq_codeline``
     - 13,392
   * - ``apd_acq_correlators``
     - 16,196
   * - ``apd_acq_lane`` (4)
     - 11,774
   * - ``apd_acq_segment``
     - 1,636
   * - ``apd_acq_ctrl``
     - 5,876
   * - ``apd_acq_energy``
     - 2,169
   * - ``apd_acq_holdin``
     - 3,675
   * - ``apd_rf_1r1w`` (4, macro only)
     - 8
   * - total
     - 54,726
