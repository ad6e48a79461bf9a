Interface
=========

Apeldoorn-DSSS takes 12-bit IF samples from an ADC, drives the VGA gain word, and delivers
6-bit soft symbols on an AXI4-Stream master. Software configures and watches the receiver
through an APB4 slave and one level interrupt. Everything runs on one clock, and all ports
except ``rst_n`` and ``tick`` are synchronous to it.

This document gives the numbers at the ports and registers. The fixed-point formats of the
configuration fields are given in the unit documents, and the register tables below name the
section for each field.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock and ADC sample clock, 333.33 MHz (3.0 ns)
   * - ``rst_n``
     - in
     - 1
     - Hardware reset, active low, asynchronous assertion. Release is synchronized inside.
   * - ``adc_sample``
     - in
     - 12
     - Signed IF sample, one per cycle
   * - ``vga_gain``
     - out
     - 8
     - VGA gain word, gain in dB is 0.25 (word - 128)
   * - ``apb_paddr``
     - in
     - 12
     - APB4 byte address. Bits 1:0 are ignored.
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pstrb``
     - in
     - 4
     - Write byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - Accepted and ignored. Every access has the same rights.
   * - ``apb_prdata``
     - out
     - 32
     - Read data
   * - ``apb_pready``
     - out
     - 1
     - High only in the access phase
   * - ``apb_pslverr``
     - out
     - 1
     - Error response, high only together with ``apb_pready``
   * - ``axis_tvalid``
     - out
     - 1
     - Soft symbol on offer
   * - ``axis_tready``
     - in
     - 1
     - Sink accepts
   * - ``axis_tdata``
     - out
     - 8
     - Soft symbol, two's complement 6-bit value sign-extended to 8 bits
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled cause is pending
   * - ``tick``
     - in
     - 1
     - Asynchronous time tick. Its rising edge latches the unit status snapshot.

Clocking
--------

There is a single clock domain. ``tick`` passes a two-flop synchronizer and must stay high and
low for at least two ``clk`` cycles each. Its rising edge takes effect three cycles after it
reaches the pin. The other inputs are sampled on the rising edge of ``clk``, and the outputs
change only after it.

The port timing of ``apd_top`` at 333.33 MHz is given in the next table, relative to the rising
edge of ``clk`` at the pin. The same budget applies at every unit boundary inside the block, so
the hold margins of the two sides add up. ``tick`` and ``rst_n`` are not timed.

====================================== ==============================================
Port timing at ``apd_top``             Value
====================================== ==============================================
Input valid after the edge             at most 900 ps (input delay, maximum)
Input held after the edge              at least 30 ps (input delay, minimum)
Output valid before the next edge      at least 900 ps (output delay, maximum)
Output held after the edge             at least 30 ps (output delay minimum +20 ps, as STA adds the uncertainty)
Clock uncertainty, setup and hold      50 ps
====================================== ==============================================

Resets
------

The hardware reset ``rst_n`` resets everything. The soft reset (``CTRL.SOFT_RESET``) resets the
receive chain only, that is the front end, code generator, acquisition engine, code loop,
carrier recovery, symbol synchronizer and supervisor. The host interface keeps all its registers
through a soft reset.

A write of 1 to ``CTRL.SOFT_RESET`` raises the soft reset in the cycle after the write, for 16
cycles. The chain reset asserts at once and releases two cycles after the soft reset drops,
through the chain reset synchronizer. The chain is therefore held for 18 cycles.
``CTRL.SOFT_RESET`` reads 1 from the cycle after the write until the cycle after the chain
leaves reset. A write of 1 while it reads 1 has no effect. When the chain leaves reset with ``CTRL.ENABLE`` set, the
supervisor goes from IDLE to AGC_SETTLE and acquisition restarts from the beginning.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Port
     - ``rst_n`` low
     - Soft reset
   * - ``adc_sample``
     - Ignored
     - Ignored while the chain is held
   * - ``vga_gain``
     - Front-end reset value
     - Front-end reset value while the chain is held
   * - APB
     - ``apb_pready`` and ``apb_pslverr`` low, ``apb_prdata`` zero. A transfer in progress is
       abandoned. Registers return to their reset values.
     - Served normally. ``RX_STATE`` and ``RX_EVENTS`` read the chain reset values, and a
       snapshot taken then holds the reset status of the units.
   * - AXI4-Stream
     - ``axis_tvalid`` low, ``axis_tdata`` zero, FIFO empty
     - A beat on offer stays on offer, unchanged, until ``axis_tready``. Every other FIFO entry
       is discarded, and no symbol enters until the supervisor reaches DATA_VALID again.
   * - ``irq``
     - Low, every cause and enable cleared
     - Unchanged. Lock changes caused by the soft reset set no cause.
   * - ``tick``
     - Ignored. A ``tick`` that is high when ``rst_n`` is released counts as a rising edge after
       the release, so it sets ``TICK`` and takes a snapshot.
     - Takes effect as usual

``rst_n`` reaches the host interface and the chain through two-flop reset synchronizers. After
``rst_n`` rises, ``apb_pready`` stays low up to and including the third rising edge of ``clk``.
An access phase that starts earlier is stretched by wait states and then completes normally, so
an access phase in the first cycle after the release gets three wait states. No port accepts a
transfer while the logic behind it is in reset. The stream master offers nothing new then,
because symbols enter the FIFO only while the chain is out of reset and in DATA_VALID.

APB4 slave
----------

Every access completes with zero wait states, apart from those that start within three cycles of
the release of ``rst_n`` (see Resets). Read data and the error response are taken from the
register state in the setup phase, the cycle before ``apb_penable`` rises. A write takes effect
at the clock edge that ends its access phase, so the next transfer already reads the new value.

``apb_pslverr`` is returned for an address that maps no register (read or write) and for a write
to a read-only register. Such a write changes nothing, and such a read returns zero. Reads of
the write-only ``APPLY`` register return zero with no error.

Byte strobes work per lane. A lane whose strobe is low keeps its old value in a read-write
register, and it counts as zero in a write-one-to-clear or write-one-to-act field. A write with
no strobe set completes without error and changes nothing. Reserved bits read zero and ignore
writes.

Register map
------------

Access types are RO (read-only), RW (read-write), W1C (write one to clear), W1S (write one to
start an action, reads back status) and WO (write-only, reads zero). The class column marks
structural fields (S) and run-time fields (R), which differ under apply. The tables below are
generated from the register table in sw/gen_regs.py, which also writes the C header
sw/include/apd_regs.h.

.. include:: interface_registers.rst

The meaning and format of each status field is given in the unit document named in its row. The
snapshot is taken at the synchronized rising edge of ``tick`` and at a write of 1 to
``CTRL.SNAPSHOT``, and it reads zero until the first one. ``RX_EVENTS``, ``RX_STATE``,
``FIFO_STATUS`` and the counters read live values.

The shadow set lies at 0x100 to 0x290 and is read-write. The active set, which the units use,
reads back at the same address plus 0x400 (0x500 to 0x690) and is read-only. Fields that are
split over two registers (``chip_rate``, ``bin_step``) are applied together, because an apply
copies the whole set.

Both sets reset to the values in the table. These are the settings of the unit documents at
the acquisition design point (48.3 dB-Hz, ±60 kHz of Doppler at the carrier NCO and 500 Hz/s)
for 216 ksym/s, 3.08 Mchip/s with a 1023-chip Gold code and an IF of 80 MHz. Where a unit
lists settings for several signal levels, the reset takes the design-point column. A single
write of ``CTRL.ENABLE`` therefore starts an acquisition over the whole Doppler range that is
sized for 48.3 dB-Hz. Stronger signals acquire faster with the other columns, written before
the enable. Fast reacquisition is off at reset. No test yet runs the whole chain from these
reset values at 48.3 dB-Hz across the Doppler range.

Apply
-----

Writes to the shadow set change nothing in the receiver. A write of 1 to ``APPLY`` bit 0 copies
the whole shadow set to the active set at the clock edge that ends the write's access phase, and
the units see the new values from the next cycle. Each unit takes a run-time field at its own
next boundary (a dwell, a loop update or a half-symbol), as its document describes.

An apply is refused whole when any structural field differs between the shadow and the active
set and the receive state is not IDLE. A refused apply copies nothing, not even the run-time
fields, and sets ``IRQ_STATUS.APPLY_ERROR``. The shadow set keeps the written values, so
software can clear ``CTRL.ENABLE``, wait for ``RX_STATE.STATE`` to read IDLE, and apply again.
The receive state in the access cycle of the ``APPLY`` write decides. During a soft reset the
supervisor is held in IDLE, and structural changes are accepted then.

An apply is also refused whole, in every state, when a shadow value lies outside the table
Apply limits above, because such a value puts a unit outside its documented operation. The
outcome is the same as for a structural change outside IDLE. The reset values lie inside every
limit.

The fields below accept every value. The unit takes a value outside the usual range as shown,
so no limit is needed at apply.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Field
     - Value
     - Taken as
   * - ``settle_len`` (FE_SETTLE)
     - 0 to 256
     - One front-end AGC window in tolerance, because settled needs such a window
   * - ``lfsr1_len``, ``lfsr2_len`` (CG_CODE)
     - 20 to 31
     - 19, a 20-stage register
   * - ``period`` (CG_PERIOD)
     - 0 to 2
     - 3 chips

Interrupt
---------

Each cause sets its bit in ``IRQ_STATUS``, which stays set until software writes 1 to it.
``irq`` is a register output. It is high when some bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE`` as they read in the same cycle. A cause raised in cycle n is therefore visible in
``IRQ_STATUS`` and on ``irq`` from cycle n + 1. Lock changes, dropouts, timeouts, the
no-transition flag and search wraps are not recorded while the chain is in reset or during the
soft reset pulse.

Soft-symbol stream
------------------

Each soft symbol from the symbol synchronizer enters a 16-entry FIFO if the supervisor state in
the same cycle is DATA_VALID. A symbol that arrives at an empty FIFO in cycle n is offered on
the AXI4-Stream master from cycle n + 1. ``axis_tdata`` carries the 6-bit soft value of
doc/symsync.rst, section Amplitude and soft symbols, sign-extended to 8 bits. Once
``axis_tvalid`` is high, it and ``axis_tdata`` hold until a cycle with ``axis_tready`` high.
``tlast``, ``tkeep`` and ``tuser`` are not provided.

When a symbol arrives and the FIFO holds 16 symbols with none leaving in that cycle, the new
symbol is dropped, ``OVERFLOW_COUNT`` counts it, and ``IRQ_STATUS.OVERFLOW`` is set. The symbols
already in the FIFO are kept.

Telemetry
---------

The telemetry block runs behind the supervisor and keeps four estimates up to date. The
snapshot copies them with the unit status, so they are latched on the synchronized rising edge
of ``tick`` (or by ``CTRL.SNAPSHOT``) and read from ``TLM_RATIO``, ``TLM_DOPPLER`` and
``TLM_CODE_PHASE``. One estimate takes 66 cycles and the next one starts at once, so the latched
ratios and Doppler come from inputs sampled at most 132 cycles before the edge. The code phase is
sampled with every replica sample.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Field
     - Format
     - Value
   * - ``CN0``
     - signed Q8.8, dB-Hz
     - Es/N0 in dB plus 10 log10(Rs), with Rs = ``hsym_rate`` x 20.833 MHz / 2\ :sup:`33`
   * - ``ESN0``
     - signed Q8.8, dB
     - 10 log10(2m / (1 - m)) plus the bias correction below, where m is ``lock_metric`` of
       carrier recovery (C/P of the last long dump)
   * - ``DOPPLER``
     - signed Q28.4, Hz
     - Averaged carrier Doppler word (``doppler_avg``) x 333.33 MHz / 2\ :sup:`32`, rounded and
       saturated
   * - ``PHASE``
     - unsigned, half-chips
     - Prompt half-chip index of the latest replica sample outside a slew (0 to 2 x ``period`` - 1)
   * - ``VALID``
     - 1 bit
     - Carrier lock was asserted and m was above zero when the estimate started

When m is zero or negative, or ``hsym_rate`` is zero, ``CN0`` and ``ESN0`` read 0x8000 and
``VALID`` is clear. The Doppler and code phase are still given. The block is part of the
receive chain, so a hardware or soft reset sets ``CN0`` and ``ESN0`` to 0x8000 and the Doppler,
code phase and ``VALID`` to zero until the first estimate, 66 cycles after the chain leaves
reset.

The ratios are formed in the log domain, so no divider is used. With C = Σ(I² - Q²) and
P = Σ(I² + Q²) over a dump, C estimates the coherent energy and P - C twice the noise energy, so
2C/(P - C) is the symbol energy over N0. The block therefore takes log2(m) - log2(1 - m) + 1,
adds the bias correction, and adds log2(Rs) for C/N0. Each base-2 logarithm comes from a
leading-one search and twelve squarings of the normalized mantissa, and one constant multiply
converts to dB.

The raw ratio reads low. Carrier phase jitter scales C by E[cos 2φ], and the band-limiting
loss of the shaped prompt lowers the signal ahead of the arms. The correction is a constant
table of 64 entries, written by ``rtl/supervisor/gen_esn0_table.py``. For each true Es/N0 the
generator forms the expected raw value from these terms and from the second-order term of the
logarithm over one dump, and it tabulates the difference against the raw value. The terms are
taken at the design settings:

- 216 ksym/s, so C/N0 = Es/N0 x 216 kHz in the jitter term
- BL = 500 Hz, with the phase variance of a Costas loop on half-symbol arms and E[cos 2φ] of the
  Tikhonov density (I1/I0 of the inverse 2φ variance)
- a band-limiting loss of 0.143 dB (3.08 Mchip/s)
- ``verify_len`` = 8192

The raw log2(Es/N0) selects entry floor((raw + 4) x 8), clamped to 0 to 63, and the entry, in
units of 2\ :sup:`-12` of log2, is added. The correction is 0.53 dB at a raw -5.8 dB and
falls to 0.16 dB above a raw 6 dB. At other symbol rates, loop bandwidths or chip rates the
jitter and band-limiting terms differ, and so does the residual bias.

Accuracy:

- Arithmetic. For a given m, ``ESN0`` and ``CN0`` are within 0.02 dB of the raw value plus the
  table entry, and ``DOPPLER`` is within 0.07 Hz of ``doppler_avg`` times 0.0776102 Hz.
- Bias. At 216 ksym/s and 3.08 Mchip/s with the design-point carrier settings, the mean of
  ``CN0`` and ``ESN0`` over many estimates must lie within 0.5 dB of the true value at every
  C/N0 from 48.3 to 60 dB-Hz.
- Spread. m comes from a dump of ``verify_len`` half-symbols, so its spread with noise
  dominating is about 1/sqrt(``verify_len``). The spread of one Es/N0 estimate is then about
  4.34 / (m (1 - m) sqrt(``verify_len``)) dB, which is 0.8 dB at 48.3 dB-Hz, 216 ksym/s and
  2048 half-symbols, and 0.4 dB at the reset value of 8192.
- ``DOPPLER`` follows ``doppler_avg``, which carrier recovery updates only while
  ``locks_held`` is set, so it holds its last value through a dropout.
- ``CN0`` assumes that ``hsym_rate`` is the true half-symbol rate.

Acquisition handover
--------------------

Verify closes the code rate before the code loop takes over. The acquisition engine measures the
peak position of the detection dwell and of every verify dwell to a fraction of a half-chip,
retunes the code NCO once by the coarse drift, and hands the closed rate to the code loop in the
cycle of ``acq_supervisor_verified``. The nets below pass between units inside the block.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Net
     - Type
     - Meaning
   * - ``acq_dll_handover``
     - ``code_rate_t``
     - ``valid`` pulses in the cycle of ``acq_supervisor_verified`` and never at another time.
       ``rate`` is the closed code-rate offset, signed, 2\ :sup:`-48` half-chip per sample (the
       units of ``acq_codegen_bin``), saturated to 36 bits.
   * - ``codegen_chain_coast_rate``
     - signed 36 bits
     - Smoothed total applied code rate (bin, loop and aiding terms) from the code generator, same
       units. The engine uses it only in a fast pass.
   * - ``acq_supervisor_pn_miss``
     - pulse
     - One cycle at the end of every hold-in dwell that missed its threshold, in the cycle in which
       the miss is counted (the cycle in which ``acq_supervisor_pn_lock`` falls for the last miss).

The rate in use is the rate offset applied to the code NCO during the verify dwells. It is the
bin offset of the detecting search position, changed by the retune below, or
``codegen_chain_coast_rate`` as sampled at the entry into PN_VERIFY in a fast pass. From the
cycle after the ``valid`` pulse until the entry into PN_SEARCH, ``acq_codegen_bin`` reads zero,
since the code loop holds the handed-over rate in its integrator from that cycle. The total code
rate therefore has no step at the handover.

Peak position
~~~~~~~~~~~~~

A search dwell that detects and every verify dwell that crosses give a position unless the
maximum lies at an edge. Its cell value A\ :sub:`0` at hypothesis k and the cells A\ :sub:`-` and
A\ :sub:`+` at k - 1 and k + 1 (with the alias rule of the verify window) are read from the
accumulator RAM after the dwell. The fraction is::

    f = (A+ - A-) / (2 (2 A0 - A- - A+))     half-chips, f = 0 when the divisor is 0

It is truncated towards zero to 2\ :sup:`-8` half-chip and clamped to ±1/2. A maximum at the first
or last hypothesis of the verify window, or next to a line edge where the code has no alias, gives
no position. Such a dwell still counts as a crossing for A of B.

Each position is time-stamped at the middle of its dwell. Time t counts baseband samples (every
``valid`` of the replica, including those discarded in a slew), and only differences of t are
used. A dwell whose first sample has index t\ :sub:`s` has its middle at t\ :sub:`s` + NM/2.

Positions are kept in one frame across the whole verify. A position is k + f plus the net delay
of every slew accepted since the detection dwell (delays count positive, advances negative). The
difference between a position and its prediction is reduced modulo 2P into [-P, P) when the code
period 2P in half-chips is at most 4096. A longer code needs no reduction, since the recentre
slews are already in the frame.

Drift, retune and window
~~~~~~~~~~~~~~~~~~~~~~~~

The first two positions at the search rate give the coarse drift
D\ :sub:`c` = (p\ :sub:`2` - p\ :sub:`1`) / (t\ :sub:`2` - t\ :sub:`1`) in half-chips per sample.
Normally these are the detection dwell and the first verify dwell that crosses. At the decision
of the dwell that gave p\ :sub:`2`, the rate in use falls by D\ :sub:`c` x 2\ :sup:`48`
(saturated), through ``acq_codegen_bin``. A positive drift means that the replica runs ahead of
the received code. The retune happens once per verify, and never in a fast pass, where the code
NCO coasts and the rate in use stays the coast rate.

The predicted position at time t is p(t) = p\ :sub:`r` + D (t - t\ :sub:`r`). Before the retune,
p\ :sub:`r` and t\ :sub:`r` are the latest position and its time, and D is D\ :sub:`c` once known
and 0 before. At the retune the reference moves to the predicted position at the first sample at
the new rate, and D becomes 0. Once the residual R below is formed, D = -R / 2\ :sup:`48` and the
reference is the latest position. Only positions at the rate in use enter R.

Every verify dwell is centred on p(t) at its middle, rounded half up to a hypothesis with the
alias rule. The window holds the 25 hypotheses from 12 below the centre to 12 above it. A peak
inside the window has a neighbour on each side when the drift since the last position stays
within 11 half-chips, so the host must keep (B - A + 1) d\ :sub:`max` <= 11, where d\ :sub:`max` is
the largest drift per dwell that the search bins leave. At the design point of doc/acq.rst a
detection four bins off (55 chip/s) drifts 3.8 half-chips per dwell, which allows
B - A + 1 <= 2 and includes the reset values (2 of 3). The long-code recentre of doc/acq.rst moves
a centre that lies within 16 half-chips of a line edge to 64 inside it.

Closed rate
~~~~~~~~~~~

Let p\ :sub:`a` and p\ :sub:`b` be the first and last positions at the rate in use among the
verify dwells that crossed (the detection dwell is not one of them). The residual is::

    R = -(p_b - p_a) / (t_b - t_a) x 2^48     when t_b - t_a >= N M
    R = 0                                     otherwise (one position, or A = 1)

with the quotient truncated towards zero and saturated to ±(2\ :sup:`35` - 1), and
``acq_dll_handover.rate`` = rate in use + R, saturated to 36 bits. The minimum span of one dwell
length means that two distinct verify dwells at the rate in use are needed, so A = 1 never
divides by a zero span. A verify pass waits for the division of its last position to end before
it raises the slew request or the verified pulse.

Slew target
~~~~~~~~~~~

On a pass the replica is delayed by c, the predicted position p(t\ :sub:`q`) at the time
t\ :sub:`q` at which the pass is decided, less the net delay of the slews already made, rounded
to the nearest half-chip. c is reduced modulo 2P
for a code of at most 2048 chips and clamped to 0 to 4095 for a longer one. No request is raised
for c = 0. The code also drifts while the slew runs, by less than 0.11 half-chip (a 4095
half-chip delay at 0.5 Mchip/s with 14 chip/s left), and that part is left out. The prompt then
starts within a quarter chip of the code plus the error of p and that drift.

Divider and formats
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 32 40

   * - Quantity
     - Format
     - Overflow
   * - position p
     - signed, half-chips, 8 fraction bits, 24 bits
     - cannot overflow inside one verify
   * - time t
     - unsigned, samples, 32 bits
     - wraps by design, only differences are used
   * - position change p\ :sub:`b` - p\ :sub:`a`
     - magnitude, half-chips, 8 fraction bits, 24 bits
     - saturates
   * - D\ :sub:`c`, R, closed rate
     - signed, 2\ :sup:`-48` half-chip per sample, 36 bits
     - saturate

Every quotient comes from one sequential shift-subtract divider with a 64-bit dividend and a
32-bit divisor. It works on magnitudes, gives one quotient bit per cycle, and applies the sign at
the end. The fraction and the drift take one division after each dwell, and the next verify dwell
starts with the first segment after the last one ends.

Accuracy
~~~~~~~~

The rate error and the start phase error at 48.3, 51.3 and 60 dB-Hz with start errors of up to
four bins have not been measured. The figures measured on the unit bench at a high signal level
are in doc/acq.rst (Verification status). The code loop pull-in range at its pull-in gains is in
doc/dll.rst.

Hold-in at 48.3 dB-Hz
~~~~~~~~~~~~~~~~~~~~~

With the reset values (N = 15,000, T\ :sub:`h` = 0.992 F, two misses) the hold-in energy H
over one dwell has the means below, in units of the floor F. The floor is trained with the
signal present, which raises it by about 1.5 %, so the noise-only case is taken against that
floor too. The spread of H over one dwell is 0.0085 F, and the probabilities assume a Gaussian H
with the model mean.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 19 19

   * - Case
     - H / F, engine
     - H / F, model
     - Per dwell
     - PN loss (two in a row)
   * - Noise only, false hold
     - 0.957
     - 0.955
     - 1e-5 above T\ :sub:`h`
     -
   * - Perfect prompt, false drop
     - 1.026
     - 1.025
     - 3e-5 miss
     - 1e-9
   * - Prompt 1.8 dB down (pull-in), false drop
     - not measured
     - 1.001, from the signal share
     - 0.14 miss
     - 0.019

The engine figures come from ``acq_stats.holdin_noise_design_point`` and
``holdin_signal_design_point``, with the noise case scaled by the 1.5 % rise of the floor. A
dwell with the prompt loss of a normal pull-in misses far more often than noise holds, so the
margin at the reset values is too small on that side (doc/acq.rst, Settings at the design
point).

Tracking
--------

The figures below hold with the register reset values. The unit documents (doc/dll.rst,
doc/codegen.rst, doc/carrier.rst) give the arithmetic behind them and the measurements.

Code loop pull-in. The pull-in gains hold a rate error with their proportional term alone,
within half a half-chip of code error, up to 0.5 K1 / N half-chip per sample, and the
normalized discriminator makes that range follow the signal level. Every pull-in starts with
the three wide gears of ``DLL_GAIN.pull_wide``, whose first gear has eight times K1.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Pull-in range of the code loop
     - 48.3 dB-Hz
     - 51.3 dB-Hz
     - 60 dB-Hz
   * - Pull gains (``pull_kp_shift`` 29, ``pull_ki_shift`` 15)
     - 6 chip/s
     - 12 chip/s
     - 60 chip/s
   * - First wide gear (kp 32, ki 20)
     - 48 chip/s
     - 96 chip/s
     - 480 chip/s

Pull-in starts from the rate that verify closed (the handover), with the prompt within a
quarter chip. The code rate has no step at the handover, since the loop output rises by the
amount that the bin falls, in the same cycle.

Coast rate. A fast pass coasts at the mean of the total applied code rate (bin, loop and aiding
terms) over the samples taken while the supervisor reports every lock held. The mean weighs a
new sample by 2^-k after 2^k samples, down to 2^-20 (50 ms), and is restarted in IDLE and
PN_SEARCH. Every replica sample taken during the coast, the first one included, runs at exactly
that rate.

Averaged Doppler word. Carrier recovery reports a mean of its Doppler word (status
``doppler_avg``), updated only while every lock is held, with a weight of 2^-k after 2^k loop
updates down to 2^-12 (9.5 ms at 216 ksym/s), and restarted below PN_VERIFY.

Carrier loop steps. The Costas error is bounded to ±1024 before the loop filter, so one loop
update moves the Doppler word through the proportional term by at most 9.40 kHz with the pull-in
gains and 3.60 kHz with the track gains, whatever the arm gain. In CARRIER_SWEEP and
CARRIER_VERIFY the word therefore stays within 19.57 kHz of the sweep register or the stored
word of a fast pass.

Level steps. After a drop of the signal level in CARRIER_TRACK, the coherent arm AGC brings
the carrier loop gain, and with it BL, back within 10 % of its final value in 46 ms after a
4 dB drop, 58 ms after 6 dB and 71 ms after 8.7 dB at 216 ksym/s. These times follow from the
mean response of the AGC with its slow shift. The third-order loop needs at least 0.38 of its
loop gain to be stable, so after a drop of more than 4.2 dB it is unstable for a while (10.6 ms
after 6 dB, 24 ms after 8.7 dB). The step changes no other state of the unit.

Carrier verification. A preliminary lock is verified by at most two long dumps (38 ms at the
reset values). The second dump is taken only when the first failed the ratio test while passing
half of it (512 C > f P), with the loop running on. A failed false-lock check is never taken
again.

Meeting requests
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - Shadow write and apply
     - The APB carries one transfer at a time, so they never share a cycle. An apply copies
       all shadow writes completed before it.
   * - Apply and a change of the receive state
     - The state in the apply's access cycle decides.
   * - W1C of a cause and a new occurrence of it in the same cycle
     - The bit stays set.
   * - ``IRQ_ENABLE`` write and a new cause in the same cycle
     - Both take effect, and ``irq`` follows from the next cycle.
   * - Soft reset while a beat is on offer
     - The beat stays on offer unchanged until accepted. The rest of the FIFO is discarded.
   * - Symbol arrival while the FIFO is full and the head is accepted
     - The symbol is written, with no overflow.
   * - Counter clear and a counted event in the same cycle
     - The clear wins and the event is not counted.
   * - ``CTRL.SNAPSHOT`` write and a ``tick`` edge in the same cycle
     - One snapshot is taken, and ``IRQ_STATUS.TICK`` is set.
   * - ``CTRL`` write with ``ENABLE`` 0 and ``SOFT_RESET`` 1
     - Both act. The chain restarts in IDLE and stays there.
   * - Access in the first cycle after ``rst_n`` is released
     - Three wait states, then normal completion.
   * - Access while the soft reset runs
     - Normal completion.
   * - Verify pass and a change of the receive state in the same cycle
     - The state change wins. No ``acq_supervisor_verified`` and no ``acq_dll_handover`` pulse is
       given, and ``acq_codegen_bin`` follows the search position again.
   * - Handover pulse and the entry into PN_SEARCH in the next cycle
     - ``acq_codegen_bin`` leaves zero on the entry, whatever the code loop holds.

