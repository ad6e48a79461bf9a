Layout
======

The receiver is laid out unit by unit in the stock OpenROAD flow on ASAP7, at
the 3.0 ns clock and at both the slow (WC) and fast (BC) corners. The whole
design is too large to route flat on our machines (about 320,000 cells after
synthesis, and a 60,000-cell ASAP7 block already needs about 18 GB to route),
so every unit is a block of its own, and the acquisition engine is closed at a
reduced correlator count.

How make pnr works
------------------

``make pnr UNIT=<unit>`` runs the flow from synthesis to the final report in
``PNR_DIR`` (by default ``build/pnr/<unit>``, which can be any folder outside
the source tree), then times the routed block and checks it. The flow uses the
same ``syn/config.mk`` and ``syn/constraints.sdc`` as ``make synth``. The unit
selects the top module and the macros, and everything else is shared:

- synthesis through slang with ``-noabc``, flat for a unit
- corners WC and BC from the platform's NLDM libraries plus the macro libraries
- the register-file and RAM macros only for ``acq``, with a 2 um halo
- ``CORE_UTILIZATION`` 40 % and ``PLACE_DENSITY`` 0.55, both overridable on
  the command line
- ``NUM_CORES`` from ``JOBS``, which defaults to ``nproc``

=========== ===================== ==================================================
Unit        Top module            Contents
=========== ===================== ==================================================
frontend    ``apd_frontend``      NCO, mixer, CIC, halfbands, AGC
codegen     ``apd_codegen``       LFSRs, code NCO, E/P/L, shaped prompt
dll         ``apd_dll``           early and late correlators, discriminator, loop
carrier     ``apd_carrier``       despreader, arms, Costas loop, sweep, lock detector
symsync     ``apd_symsync``       timing NCO, timing loop, DTTL, ambiguity resolver
suphost     ``apd_suphost``       supervisor, telemetry and host interface
acq         ``apd_acq``           acquisition engine, reduced by ``PNR_PARAMS``
=========== ===================== ==================================================

``apd_suphost`` (``syn/apd_suphost.sv``) is a layout-only wrapper. It wires
``apd_supervisor``, ``apd_supervisor_telemetry`` and ``apd_hostif`` exactly as
``apd_top`` does and is not part of any RTL file list.

The reduced acquisition engine is built with
``make pnr UNIT=acq PNR_PARAMS="AcqCorrelators 32"``. The parameter keeps the
per-group structure (one lane, line slice and register file per group of 16
correlators) and takes 32, 64, 128 or 256.

After the flow, ``syn/pnr_sta.tcl`` loads the final database with its
extracted parasitics and reports, at each corner, the worst setup and hold
slack, their total negative slack and the clock skew, plus the cell count and
area. ``syn/pnr_report.py`` reads that report, the routing logs and the DRC
report, prints the figures and fails on a missing report, an unknown line in
the timing sections or any missed target. The targets are:

- no negative setup or hold slack at WC or BC, including recovery and removal
- no global routing overflow and no violation left by the detailed router

Constraints
-----------

Every port except the clock has a maximum delay of 900 ps (30 % of the
period), for inputs and outputs alike, and the clock uncertainty is 50 ps for
setup and hold. At a unit boundary the neighbours are flops on the same clock,
so these delays are a budget for the wiring between units.

In a unit layout the port delays count from the clock at a register clock
pin of the unit (``-reference_pin``), because in the assembled design the
neighbour's flops sit at the same insertion delay once the top-level clock tree
balances the units. Delays counted from the clock pin of the unit would make the
receiving unit absorb its whole insertion delay (about 160 ps at WC) on every
input, which in ``suphost`` needs more hold buffers than the flow may insert
(RSZ-0060). The whole design (``make synth``) counts from the clock pin.

The minimum delays split one hold path between the two units that it joins.
Every input has a minimum delay of 30 ps, so a unit must meet hold when its
inputs change 30 ps after the edge. STA adds the 50 ps uncertainty to every
hold check, so every output has a minimum delay of 50 - 30 = +20 ps, which
requires the unit to hold its outputs until 30 ps after the edge. A path that
crosses a boundary is then checked in full, half in each unit, with the
uncertainty counted once and no margin assumed for the wiring. 30 ps lies below
the fastest clock-to-output of an ASAP7 flop at BC (33.8 ps for ``DFFHQNx1`` at
its lightest load). The same figures are the port timing of ``apd_top``
(doc/interface.rst, Clocking).

``syn/pnr_sta.tcl`` times the routed block against the repository's
``syn/constraints.sdc``, not against the copy that the flow carried through its
steps, and ``make pnr_sta UNIT=<unit> PNR_DIR=<folder>`` repeats only that step
on a routed unit.

Two exceptions exist, each with a reason:

- ``tick`` is asynchronous and enters through a two-flop synchronizer, so it
  is a false path.
- ``rst_n`` of the whole design only feeds the reset synchronizers, so it is a
  false path there. A unit receives the synchronized reset from a flop, so in
  a unit layout ``rst_n`` (and ``chain_rst_n`` of ``apd_suphost``) is timed
  with the port delays, which checks recovery and removal.

Results
-------

The figures of the next tables come from ``syn/pnr_report.py`` at the end of
``make pnr`` with ``JOBS=3``, on the RTL and constraints of commit 451b119.
Slack and skew are in picoseconds, and the clock skew is the latency difference
of the worst setup pair less reconvergence pessimism, without the 50 ps
uncertainty. Run time is the sum of the flow steps, and memory is the largest
peak of any step. Run times vary with the load of the shared machine, which ran
three layouts at a time. The ``dll``, ``symsync`` and ``acq`` runs were stopped
in detailed routing to keep the machine within memory and started again from
their last finished step, so their run times leave out the stopped part.

======================= ================ ================ ================ ================
Figure                  frontend         codegen          dll              carrier
======================= ================ ================ ================ ================
Cells after layout      23,643           11,437           13,364           34,462
Area                    2,953 um²        1,405 um²        1,653 um²        4,215 um²
Utilization             45.0 %           46.0 %           44.0 %           44.0 %
Setup WNS / TNS, WC     +625.6 / 0       +376.5 / 0       +134.7 / 0       +391.8 / 0
Hold WNS / TNS, WC      +32.0 / 0        +44.0 / 0        +43.1 / 0        +14.2 / 0
Setup WNS / TNS, BC     +1,391.6 / 0     +1,292.5 / 0     +1,175.5 / 0     +1,278.3 / 0
Hold WNS / TNS, BC      +3.4 / 0         +5.2 / 0         +5.0 / 0         +3.1 / 0
Clock skew, WC / BC     23.9 / 14.8      16.6 / 11.9      23.7 / 12.7      25.6 / 20.5
Router DRC violations   0                0                0                0
Global routing overflow 0                0                0                0
Run time                82 min           45 min           44 min           112 min
Peak memory             6.9 GB           3.8 GB           4.2 GB           9.7 GB
Result                  every target met every target met every target met every target met
======================= ================ ================ ================ ================

======================= ================ ================ =================
Figure                  symsync          suphost          acq (32)
======================= ================ ================ =================
Cells after layout      32,521           31,173           48,941
Area                    4,028 um²        3,897 um²        6,881 um²
Utilization             43.0 %           48.0 %           46.0 %
Setup WNS / TNS, WC     +255.6 / 0       +593.3 / 0       +659.7 / 0
Hold WNS / TNS, WC      +13.8 / 0        +14.9 / 0        +52.9 / 0
Setup WNS / TNS, BC     +950.0 / 0       +1,069.4 / 0     +936.4 / 0
Hold WNS / TNS, BC      +3.2 / 0         +1.1 / 0         -6.6 / -22.4
Clock skew, WC / BC     23.7 / 15.2      32.0 / 21.0      72.2 / 33.8
Router DRC violations   0                0                0
Global routing overflow 0                0                0
Run time                94 min           124 min          149 min
Peak memory             9.2 GB           9.0 GB           13.3 GB
Result                  every target met every target met hold missed at BC
======================= ================ ================ =================

Hold is repaired with a 10 ps margin (``HOLD_SLACK_MARGIN``), because the flow
repairs it on estimated parasitics and the extracted parasitics after detailed
routing move fast-corner hold by a few picoseconds.

The acquisition engine is laid out with 32 correlators (two groups). Its
routing peaked at 13.3 GB, so the 64-correlator build (48,171 cells after
synthesis) would need about twice that and does not fit on our machines, and
the full engine (about 195,000 cells) is out of reach for the same reason.

The 32-correlator engine misses hold at BC by 6.6 ps (TNS -22.4 ps) on a few
paths from the segment-buffer index flops to the address pins of a
``fakeram7_64x21`` macro. The macro's clock pin sits 29 ps later in the clock
tree than the launching flop and the macro asks for 50 ps of hold. Hold repair
had left these paths at the 10 ps margin on estimated parasitics, and the
extracted parasitics of the routed block moved them by about 17 ps.

What was not run
----------------

- The whole design with the units as hard macros (the flow's hierarchical
  block support) was not attempted, because the acquisition engine has not
  closed.
- No KLayout DRC or LVS was run. The figures above are those of the router
  and of OpenSTA with extracted parasitics.
