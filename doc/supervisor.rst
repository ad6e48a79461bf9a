Supervisor
==========

The supervisor (``apd_supervisor``) owns the receive state. The units report their events on
``chain_supervisor_events``, and the supervisor broadcasts the state on
``supervisor_chain_ctrl``. Each unit decodes its mode from that state. The supervisor also
watches the three lock indications for dropouts and times out the waiting states, so the
receiver recovers without help from software.

The block is small and runs every cycle. Its outputs come from flops, apart from
``supervisor_chain_reacq.coast``, which is decoded from two of them, and
``supervisor_chain_reacq.window``, which passes the configuration through. A change of an input
in cycle n is seen at the outputs in cycle n + 1.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 6 22 42

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - Clock and chain reset (held during a soft reset)
   * - ``hostif_supervisor_ctrl``
     - in
     - ``host_ctrl_t``
     - ``enable`` from ``CTRL.ENABLE``
   * - ``hostif_supervisor_cfg``
     - in
     - ``supervisor_cfg_t``
     - Timeouts and dropout settings
   * - ``hostif_supervisor_reacq_cfg``
     - in
     - ``reacq_cfg_t``
     - Fast reacquisition enable, window and timeout
   * - ``chain_supervisor_events``
     - in
     - ``events_t``
     - Unit events, pulses and levels
   * - ``symsync_supervisor_hsym``
     - in
     - ``hsym_t``
     - Half-symbol strobe, counts the evaluation intervals
   * - ``carrier_supervisor_doppler``
     - in
     - signed [31:0]
     - Averaged carrier Doppler word (``doppler_avg``), stored for fast reacquisition
   * - ``supervisor_chain_ctrl``
     - out
     - ``sup_ctrl_t``
     - State, ``entry``, ``dttl_restart``, ``fast_reacq``, ``locks_held``
   * - ``supervisor_chain_reacq``
     - out
     - ``reacq_t``
     - ``coast``, verify ``window`` and stored ``doppler`` for a fast pass
   * - ``supervisor_hostif_status``
     - out
     - ``supervisor_status_t``
     - State, dropout and timeout pulses, sticky no-transition flag

States
------

.. list-table::
   :header-rows: 1
   :widths: 6 20 22 16 36

   * - Code
     - State
     - Lock watched for dropouts
     - Timeout field
     - Waits for
   * - 0
     - IDLE
     - none
     - none
     - ``enable``
   * - 1
     - AGC_SETTLE
     - none
     - ``timeout_agc``
     - ``agc_settled``
   * - 2
     - PN_SEARCH
     - none
     - none
     - ``acq_detect``
   * - 3
     - PN_VERIFY
     - none
     - ``timeout_reacq`` in a fast pass, otherwise none
     - ``acq_verified`` or ``acq_verify_fail``
   * - 4
     - CODE_PULLIN
     - PN
     - ``timeout_pullin``
     - ``code_settled`` and half-symbol timing
   * - 5
     - CARRIER_SWEEP
     - PN
     - ``timeout_sweep`` (``timeout_reacq`` in a fast pass)
     - ``carrier_prelock``
   * - 6
     - CARRIER_VERIFY
     - PN
     - ``timeout_cverify``
     - ``carrier_lock``
   * - 7
     - CARRIER_TRACK
     - PN, carrier
     - ``timeout_ctrack``
     - ``carrier_settled``
   * - 8
     - SYMBOL_SYNC
     - PN, carrier
     - ``timeout_symsync``
     - ``symbol_lock`` and ``ambiguity_resolved``
   * - 9
     - DATA_VALID
     - PN, carrier, symbol
     - none
     - nothing, it holds until a dropout or a disable

``entry`` is high in the first cycle of each state, including a state entered again by its
timeout, and in the first cycle after reset. The one exception is the SYMBOL_SYNC timeout
described below. ``fast_reacq`` marks a fast reacquisition pass (see Fast reacquisition). It
changes only together with ``entry``. ``locks_held`` is described under Lock hold.

Transitions
-----------

The next state is decided each cycle from the current state and the inputs of that cycle, in the
order of the table. The first row that applies wins. A clear ``enable`` comes first in all
states.

.. list-table::
   :header-rows: 1
   :widths: 18 44 18 20

   * - From
     - Condition, in priority order
     - To
     - Status
   * - any but IDLE
     - ``enable`` clear
     - IDLE
     -
   * - IDLE
     - ``enable`` set
     - AGC_SETTLE
     -
   * - AGC_SETTLE
     - ``agc_settled``
     - PN_SEARCH
     -
   * -
     - timeout
     - AGC_SETTLE again
     - timeout
   * - PN_SEARCH
     - ``acq_detect``
     - PN_VERIFY
     -
   * - PN_VERIFY
     - ``acq_verified``
     - CODE_PULLIN
     -
   * -
     - ``acq_verify_fail``
     - PN_SEARCH
     -
   * -
     - timeout (fast pass only)
     - PN_SEARCH
     - timeout
   * - CODE_PULLIN
     - PN dropout
     - PN_SEARCH
     - dropout
   * -
     - ``code_settled`` and (``timing_settled`` or ``timing_no_transition``)
     - CARRIER_SWEEP
     -
   * -
     - timeout
     - timeout target
     - timeout
   * - CARRIER_SWEEP
     - PN dropout
     - PN_SEARCH
     - dropout
   * -
     - ``carrier_prelock``, except in the entry cycle
     - CARRIER_VERIFY
     -
   * -
     - timeout
     - timeout target
     - timeout
   * - CARRIER_VERIFY
     - PN dropout
     - PN_SEARCH
     - dropout
   * -
     - ``carrier_lock``
     - CARRIER_TRACK
     -
   * -
     - ``carrier_prelock`` clear
     - CARRIER_SWEEP
     -
   * -
     - timeout
     - timeout target
     - timeout
   * - CARRIER_TRACK
     - PN dropout
     - PN_VERIFY if fast reacquisition is allowed, else PN_SEARCH
     - dropout
   * -
     - carrier dropout
     - CARRIER_SWEEP
     - dropout
   * -
     - ``carrier_settled``
     - SYMBOL_SYNC
     -
   * -
     - timeout
     - timeout target
     - timeout
   * - SYMBOL_SYNC
     - PN dropout
     - PN_VERIFY if fast reacquisition is allowed, else PN_SEARCH
     - dropout
   * -
     - carrier dropout
     - CARRIER_SWEEP
     - dropout
   * -
     - ``symbol_lock`` and ``ambiguity_resolved``
     - DATA_VALID
     -
   * -
     - timeout
     - timeout target
     - timeout
   * - DATA_VALID
     - PN dropout
     - PN_VERIFY if fast reacquisition is allowed, else PN_SEARCH
     - dropout
   * -
     - carrier dropout
     - CARRIER_SWEEP
     - dropout
   * -
     - symbol dropout, or ``ambiguity_resolved`` clear
     - SYMBOL_SYNC
     - dropout

A forward move is always a single step, and each backward move lands on IDLE, PN_SEARCH,
CARRIER_SWEEP or SYMBOL_SYNC, or on PN_VERIFY at the start of a fast pass. The ``dropout`` and ``timeout`` status bits are one-cycle pulses
in the first cycle of the new state. A dropout or timeout that loses against a clear ``enable``
is not reported.

CODE_PULLIN leaves on ``timing_no_transition`` as well as on ``timing_settled``. A PN-spread
carrier without data has no transitions, and the half-symbol timing loop cannot settle. The
sweep then runs with free-running windows. Such a carrier keeps PN and carrier lock, times out
in SYMBOL_SYNC again and again, and never reaches DATA_VALID.

The resolver filters its decision itself. A clear ``ambiguity_resolved`` in DATA_VALID therefore
acts at once and is reported as a dropout.

Timeouts
--------

The timeout fields count units of 2\ :sup:`16` cycles (196.6 µs). A prescaler restarts with each
entry. With a field value L the timeout fires in the last cycle of the first L x 2\ :sup:`16`
cycles of the state, and the new state starts L x 2\ :sup:`16` cycles after the entry. A value
of 0 disables the timeout of that state. A field changed by an apply in mid-state takes effect
at once, and a limit that is already passed fires at the next prescaler wrap.

A timeout returns to the first state whose own lock is missing and never goes back past a lock
that still holds. The target is found in this order:

1. PN_SEARCH, if the state is PN_VERIFY, or if it is CODE_PULLIN or later and ``pn_lock`` is
   clear.
2. CARRIER_SWEEP, if the state is CARRIER_TRACK or later and ``carrier_lock`` is clear.
3. CARRIER_SWEEP, if the state is CARRIER_VERIFY.
4. Otherwise the same state, entered again with ``entry`` high.

A SYMBOL_SYNC timeout always pulses ``dttl_restart`` for one cycle and sets the sticky
no-transition flag (``supervisor_hostif_status.notrans_flag``). When the target is SYMBOL_SYNC
itself, the state is kept with ``entry`` low. The DTTL restarts and the other units carry on
undisturbed. The flag is cleared on the entry into IDLE or DATA_VALID.

In a fast pass, PN_VERIFY and CARRIER_SWEEP time out after ``timeout_reacq`` instead of their
own field (PN_VERIFY has none otherwise). Every timeout ends a fast pass, so a CARRIER_SWEEP
timeout in a fast pass enters CARRIER_SWEEP again with ``fast_reacq`` clear and the sweep runs.

Dropouts
--------

Preliminary lock is ignored in the entry cycle of CARRIER_SWEEP. A timeout out of
CARRIER_VERIFY can enter CARRIER_SWEEP while the flag is still set, and carrier recovery clears
it one edge after it sees the new state, so without this the state would bounce back to
CARRIER_VERIFY for a cycle.

A lock indication is checked at each half-symbol strobe in the states that watch it (see the
state table). PN lock is watched from the cycle after the entry into CODE_PULLIN, because
acquisition raises it in that cycle. Evaluation intervals of ``eval_len`` strobes start with the
first strobe in a watching state and run on across a state change while the lock stays watched.
They start again after any cycle in which the lock is not watched. An interval counts as missing
when the lock was clear at all strobes in it, and ``dropout_count`` missing intervals in a row
make a dropout. A dropout is declared at the strobe that ends the last of those intervals, and
the state changes in the next cycle. When several locks drop together, the earliest state wins
(PN before carrier before symbol).

A lock that is clear from one strobe on is therefore lost after at least ``dropout_count`` x
``eval_len`` and at most (``dropout_count`` + 1) x ``eval_len`` - 1 strobes. A value of 0 in
either field behaves as 1. An interval ends at the first strobe at which it holds ``eval_len``
strobes, so a shorter ``eval_len`` ends an interval that is already that long at the next strobe.

Lock hold
---------

``locks_held`` tells the code generator and carrier recovery when their smoothed code rate and
averaged Doppler word may follow the signal. It is set only while every lock that the state
watches (see the state table) held at its latest evaluation, and it freezes those averages at
the first sign that the signal has gone, two hold-in dwells and a dropout interval before the
dropout itself is declared.

``locks_held`` is a flop that resets to clear. In each cycle the first rule that applies decides
its next value:

1. Clear, if the state is outside CODE_PULLIN to DATA_VALID, if the state changes or is entered
   again in this cycle, if ``entry`` is high, or if ``pn_miss`` is high.
2. Clear, at a half-symbol strobe at which a watched lock (``pn_lock``, ``carrier_lock`` or
   ``symbol_lock``) is clear.
3. Set, at a half-symbol strobe at which every watched lock is asserted, if no miss hold-off is
   running.
4. Otherwise it keeps its value.

A pulse on ``pn_miss`` starts a miss hold-off of 2\ :sup:`26` cycles (201.3 ms). Acquisition
reports a missed hold-in dwell but not a passed one, so the hold-off must outlast the longest
hold-in dwell (65535 segments of 64 samples, 201.3 ms) to be sure that the next dwell has ended.
If that dwell misses too, PN lock falls and rule 2 keeps the flag clear. The hold-off ends
early on a state change or re-entry.

Note that ``locks_held`` is clear in the first half-symbol of every state, because the new state
may watch a lock that has not yet been evaluated there.

Fast reacquisition
------------------

A dropout out of tracking usually comes from a short fade or an antenna switch, after which the
code phase and Doppler are close to where they were. With ``reacq_enable`` set, the supervisor
then skips the search and the sweep.

- The supervisor stores the averaged Doppler word at each half-symbol strobe in CARRIER_TRACK or
  later, outside a fast pass, at which ``locks_held`` is set, every watched lock is asserted and
  ``pn_miss`` is low. The store is valid from the first
  such strobe and is forgotten while the state is IDLE or PN_SEARCH.
- The age of the store counts cycles from the last store and saturates. Fast reacquisition is
  allowed when ``reacq_enable`` is set, the store is valid and its age is below
  ``timeout_reacq`` x 2\ :sup:`16` cycles (201 ms at the reset value). A PN dropout out of
  CARRIER_TRACK, SYMBOL_SYNC or DATA_VALID then enters PN_VERIFY, and a carrier dropout enters
  CARRIER_SWEEP, both with ``fast_reacq`` set.
- ``fast_reacq`` stays set across the forward steps PN_VERIFY to CODE_PULLIN, CODE_PULLIN to
  CARRIER_SWEEP and CARRIER_SWEEP to CARRIER_VERIFY. Every other state change or re-entry clears
  it. Entering CARRIER_TRACK completes the pass, and a verify failure, a timeout or a second
  dropout falls back to the full sequence from the state that the table gives.

The units see the pass on ``supervisor_chain_reacq``, which is valid while ``fast_reacq`` is set.

The longest dropout for which a fast pass is tried is ``timeout_reacq`` x 2\ :sup:`16` cycles
(201 ms at the reset value), counted from the last half-symbol with every lock held to the
dropout. PN_VERIFY and CARRIER_SWEEP of the pass time out after the same time, so a signal that
stays away longer is found again by the full sequence. Within this age the coasting code rate and
the stored Doppler stay well inside the verify window and the pull-in range of the carrier loop,
even at 500 Hz/s of Doppler rate (about 0.02 chip and 100 Hz).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Use
   * - ``coast``
     - High in PN_VERIFY of a fast pass. The code generator keeps its last bin, and the code loop
       drives its integrator with the last aiding term folded in, so the replica runs at the
       smoothed code rate and stays near the signal. CODE_PULLIN continues from that integrator.
   * - ``window``
     - ``reacq_window``. The acquisition engine verifies only the hypotheses within this many
       half-chips of the coasting replica, with the usual A-of-B rule, and reports
       ``acq_verified`` after the slew or ``acq_verify_fail``.
   * - ``doppler``
     - The stored Doppler word. Carrier recovery holds it as its output in PN_VERIFY and
       CODE_PULLIN and, on entry into CARRIER_SWEEP of a fast pass, loads it into the sweep
       register with the loop frequency cleared and leaves the sweep stopped, so the pull-in loop
       starts at the stored Doppler (doc/carrier.rst, Fast reacquisition).

The supervisor, the acquisition engine, the code generator, the code loop and carrier recovery
act on the fast pass. ``reacq_enable`` resets to clear, and the README gives the measured times
with and without it.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Field
     - Bits
     - Design point
     - Reason
   * - ``timeout_agc``
     - 16
     - 64
     - 12.6 ms, far above the 98 µs settle window of the front end
   * - ``timeout_pullin``
     - 16
     - 2543
     - 0.5 s, over four times the 113 ms that half-symbol timing takes to settle at 48.7 dB-Hz
   * - ``timeout_sweep``
     - 16
     - 15259
     - 3.0 s, longer than a full triangle of 2 s at 120 kHz/s over 120 kHz
   * - ``timeout_cverify``
     - 16
     - 256
     - 50 ms, above the 2.4 ms short and 19 ms long dumps
   * - ``timeout_ctrack``
     - 16
     - 512
     - 101 ms, above the 9.5 ms settle time of the narrow carrier loop
   * - ``timeout_symsync``
     - 16
     - 1024
     - 201 ms for DTTL lock and ambiguity resolution
   * - ``eval_len``
     - 16
     - 432
     - One evaluation interval is 1 ms at 216 ksym/s
   * - ``dropout_count``
     - 8
     - 4
     - A lock missing for 4 to 5 ms is a dropout
   * - ``reacq_enable``
     - 1
     - 0
     - Off until the fast pass is measured faster than the full sequence with the code rate and
       Doppler averages that follow ``locks_held``
   * - ``reacq_window``
     - 8
     - 4
     - Half-chips either side of the coasting replica
   * - ``timeout_reacq``
     - 16
     - 1024
     - 201 ms, above three verify dwells of 34.6 ms and the pull-in from the stored Doppler, and
       the longest store age for a fast pass

Telemetry
---------

The telemetry block (``apd_supervisor_telemetry``) sits beside the supervisor and shares its
reset. It estimates C/N0 and Es/N0 from the carrier lock metric, converts the Doppler word to
hertz and follows the prompt code phase. A sequential base-2 logarithm
(``apd_supervisor_log2``) takes one leading-one search and twelve squarings per value, so the
block needs no divider and one 16 x 16 multiplier. The formats and accuracy are given in
doc/interface.rst, section Telemetry.

Verification notes
------------------

The bound checker ``dv/checkers/apd_supervisor_checker.sv`` holds the concurrent properties:

- IDLE is left only with ``enable``, and a clear ``enable`` reaches IDLE in one cycle.
- Forward moves are single steps. Backward moves land only on the targets above.
- DATA_VALID is entered only with symbol lock and a resolved ambiguity, and left only on a
  dropout or a disable.
- The sweep state is entered only from CODE_PULLIN or later, and ``entry`` marks each state
  change.
- Only waiting states time out. A timeout with PN lock held in CODE_PULLIN or later stays in
  CODE_PULLIN or later, and one with both locks held in CARRIER_TRACK or later keeps the state.
- ``fast_reacq`` is set only in PN_VERIFY to CARRIER_VERIFY, starts only with a dropout out of
  CARRIER_TRACK or later while ``reacq_enable`` is set, and changes only with ``entry``.
  ``coast`` is high exactly in PN_VERIFY of a fast pass.
- For each lock the checker follows the evaluation intervals and counts the strobes in a row at
  which the lock has been missing in a watching state. At the first of them, and again at every
  change of ``eval_len`` or ``dropout_count``, it sets a deadline: the strobes left in the
  interval in progress (at least one), then ``dropout_count`` whole intervals, or one fewer when
  the interval in progress has been missing throughout. The state must stop watching the lock
  by the deadline. Without an apply the deadline is the strobe at which the dropout is declared.
- ``locks_held`` is set only in CODE_PULLIN to DATA_VALID outside the entry cycle, rises only
  after a strobe at which every watched lock was asserted, and is clear after a strobe with a
  watched lock missing and after a ``pn_miss`` pulse.

The top-level tests ``top_link.link_dropout_apply_symbol``, ``_carrier`` and ``_pn`` fade the
signal at 70 dB-Hz and apply shorter dropout settings while the named lock is the only watched
lock that is missing. Each checks that the dropout of that lock follows within
(``dropout_count`` + 1) x ``eval_len`` strobes of the apply, counted with the applied values,
and enters the state that the transition table gives.

The formal harness ``dv/formal/apd_supervisor_formal.sv`` states the same properties as single
clocked expressions for SymbiYosys (``dv/formal/apd_supervisor.sby``). It shortens the timeout
unit to 4 cycles through the ``PrescaleLog2`` parameter, limits ``eval_len`` and
``dropout_count`` to 1 to 3 and the timeouts to 0 to 2, and holds them constant after reset.
``reacq_enable``, ``pn_miss`` and the Doppler input are free in every cycle, and the miss
hold-off is 2\ :sup:`12` cycles. The ``prove`` task (abc pdr)
proves all properties unbounded (``make formal``). The ``bmc`` task checks them to depth 24, and
the ``cover`` task reaches DATA_VALID, a dropout out of DATA_VALID, a SYMBOL_SYNC timeout, a
sweep opened without data transitions, a completed fast pass, a fast pass that falls back to
PN_SEARCH and ``locks_held`` in DATA_VALID.

The ``supervisor`` testbench runs the supervisor and the telemetry block with the real timeout
unit of 2\ :sup:`16` cycles. A cycle model written from this document
(``dv/tb/supervisor/supervisor_model.cpp``) predicts every output in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``timeout_reentry``
     - Three AGC_SETTLE timeouts into the same state, each after exactly ``timeout_agc`` x
       2\ :sup:`16` cycles with ``entry`` high, then SYMBOL_SYNC timeouts that keep the state
       with ``dttl_restart`` and no ``entry``, and one that drops to CARRIER_SWEEP with ``entry``
   * - ``fast_reacq``
     - A completed fast pass, a verify failure, a fast verify timeout, a carrier-dropout pass
       whose timeout re-enters a full sweep, and the disabled case
   * - ``random_*``
     - Six million cycles of random lock regimes, pulses, strobes and disables per seed against
       the model, with random timeouts, dropout settings and fast reacquisition settings
   * - ``telemetry``
     - 400 sets of metric, rate, lock and Doppler against a double-precision model, which forms
       the bias correction from the terms of doc/interface.rst on its own, the update latency and
       the code phase
   * - ``locks_held``
     - The first strobe in CODE_PULLIN, a missed hold-in dwell and its whole hold-off of
       2\ :sup:`26` cycles, missed carrier and symbol lock evaluations, and a PN dropout with a
       store older and younger than ``timeout_reacq``
   * - ``timeout_carrier_verify``, ``timeout_carrier_track``
     - The CARRIER_VERIFY and CARRIER_TRACK timeouts, each after exactly its limit x
       2\ :sup:`16` cycles, into the state the table above gives
   * - ``dropout_count_max``
     - ``dropout_count`` = 255 for the PN, carrier and symbol locks, with the dropout at
       exactly the 255th missed evaluation
