DPC verification
================

We verify the droop-response and power-capping controller against the DPC interface specification
alone. Every expected value comes from a Python reference model written from that specification
without the RTL, from a quantity that the testbench rebuilds from the ports, or from a hand
calculation. A closed-loop SystemVerilog testbench places ``nvr_dpc_top`` between a power-delivery
model, per-domain workloads, droop sensors, a telemetry source and an APB master, and runs both
builds. The clock unit, where single cycles are the product, also has a testbench of its own.

Reference model
---------------

``dv/dpc/model/dpc_model.py`` holds ``DpcModel``, the state of ``nvr_dpc_top`` in one cycle.
Each call of ``step()`` takes the inputs of the current cycle and moves the state across one
edge. Its rules follow the specification one by one and in the specification's cycle terms,
which makes the model bit-exact and cycle-exact. From the port inputs alone it predicts, in every
cycle:

* the enable ``E(k)`` and effective ratio ``R(k)`` of each domain, and the ratio trace strobes,
* the window estimate, measured energy and cap ratio on the window trace, with the averages,
  margins and integrator behind them,
* ``o_irq`` and ``o_droop_alert``,
* the response to every APB transfer (``o_prdata`` and ``o_pslverr``), which covers every
  register, status bit and counter that a test reads.

The exponential average and the cap controller step are plain functions (``average_step`` and
``pi_step``). The gain design script imports them and designs the gains on the arithmetic that
the hardware must match.

Trace and comparison
~~~~~~~~~~~~~~~~~~~~

Every top-level run writes a text trace of the ports (``+TRACE=<file>``, written by
``nvr_dpc_tb_trace.sv``), one record per line. The first word names the record and the second is
the cycle ``k`` as the specification counts it. Inputs are written in the first cycle and then
whenever they change, which is enough for the model to rebuild every cycle.

==========  ==============================  ====================================================
Record      Fields after the cycle          Written
==========  ==============================  ====================================================
build       domains, sensors per domain,    first line, no cycle
            events, rails
reset       ``i_rst_n``                     first cycle and on change
sensor      sensor, valid, code             first cycle and on a change of the strobe or code
event       ``i_event`` in hex              first cycle and on change
telem       rail, voltage, current          every ``i_telem_valid`` cycle
throttle    ``i_throttle_n``                first cycle and on change
apb         write, address, data, strobes   first access cycle of each transfer, not in reset
enable      domain, ``E(k)``                first cycle and on change, from whether the domain
                                            clock rose at edge ``k + 1``
ratio       domain, ratio                   every ``o_trace_ratio_valid`` cycle
window      estimate, measured, cap ratio   every ``o_trace_window_valid`` cycle
irq         ``o_irq``                       first cycle and on change
alert       ``o_droop_alert``               first cycle and on change
resp        read data in hex, error         every cycle with ``o_pready`` high
end         last cycle                      at the end of the run
==========  ==============================  ====================================================

``dv/dpc/model/dpc_compare.py <trace>`` replays the input records into a fresh model of the build
in the header and collects its outputs from the cycle after the first reset edge. Enables,
``o_irq`` and ``o_droop_alert`` are compared as lists of changes, and ratio, window and response
records cycle by cycle. A record on either side without its match on the other is a mismatch. The
script prints the first 20 mismatches (``--limit``) and ``N passed, N failed``, and exits nonzero
on any mismatch. A trace that does not parse, lacks an input in its first cycle, has no reset edge
or has nothing to compare fails as well. The runner calls the script for every test marked
``model=True`` and fails the test when it fails or is missing.

Model self-checks
~~~~~~~~~~~~~~~~~

``dv/dpc/model/test_dpc_model.py`` drives the model with quiet sensors and checks it against hand
calculations from the specification. The groups cover the specification's skip example, the floor
and the gap across a skip, edge spacing at nine ratios, the ramp and its clipping, a ramp below the
emergency ratio after an entry (review P1), the cost of a forced skip, restart after disabling,
the sensor-lost ceiling, telemetry while disabled, measured energy, saturation, exact convergence
of the average against a second formula, PI steps at both clamps and at the widest product (P2,
P10, P11), capping turned off (P3), a ``WINDOW`` rewritten with its own value, peak hold edges
(P12), events at a window end, commit timing with a second ``COMMIT`` in the last cycle (P6), the
disabling edge, ``LOWEST``, the 64-bit pair capture and the reset rules.

Top-level testbench
-------------------

``dv/dpc/tb/nvr_dpc_tb.sv`` closes the loop. The workloads draw current at their domains' enabled
edges, the power-delivery model turns that current into a local voltage per domain, and the sensors
turn the voltage into margin codes. A withheld edge therefore lowers the current and lifts the
voltage that the sensors see. One binary is built per build and a test is picked at run time with
``+TEST=<name>``. The clock runs at 600 MHz, and cycle ``k`` begins with rising edge ``k`` as in
the specification. All stimulus changes 1 ps after a rising edge and is sampled by the DUT at the
next one.

Each test starts with ``begin_test``, which seeds every stream from ``+SEED`` (1 by default) and
holds reset for six cycles. It ends with ``finish_test``, which runs 200 more cycles so the model
sees the last publish, prints the per-domain monitor summary, closes the trace and prints
``TEST <name> PASSED`` or ``FAILED``. A watchdog fails a test that is still running after
``+MAX_CYCLES`` cycles.

Power delivery
~~~~~~~~~~~~~~

``nvr_dpc_tb_power.sv`` models one regulator output that feeds every domain through the package
resistance and inductance onto the die capacitance with its ESR, and a local resistance to each
domain. It is real arithmetic, stepped at each falling edge in eight substeps by semi-implicit
Euler. The inductor current is updated first and the capacitor takes the new value, which keeps
the lightly damped LC stable. A test can add a sine of given amplitude and period to the regulator
output to make the supply ring. The values live in ``nvr_dpc_tb_pkg.sv``:

==========================  ==================================  =================================
Quantity                    Value                               Note
==========================  ==================================  =================================
regulator output            0.80 V
package resistance          1.0 mOhm
package inductance          200 pH                              resonates with the die capacitance
                                                                near 11 MHz (about 54 cycles)
die capacitance             1.0 uF
capacitor ESR               1.5 mOhm
local resistance            2.0, 2.4, 1.8, 2.2 mOhm             domains 0 to 3
idle current                1.0 A per domain                    every cycle
edge current                8.0 A times the activity            in a cycle that starts with an
                                                                enabled edge
sensor code                 0 at 0.5 V, 2 mV per code           0.8 V reads 150
telemetry                   0.5 mV and 0.1 A per code
==========================  ==================================  =================================

Workloads
~~~~~~~~~

``nvr_dpc_tb_load.sv`` launches the event bits of each domain from a flop on that domain's gated
clock, so an event changes only after an enabled edge and is held across withheld edges, as a
core would drive it. At each enabled edge every event fires with probability activity times rate,
drawn from the domain's random stream. In paced mode an accumulator per event fires it instead,
which gives the cap tests a known energy per window. Tests set the activity and rates of each
domain at any time, and a load step is one call.

Sensors
~~~~~~~

``nvr_dpc_tb_sensors.sv`` turns the local voltage of the sensor's domain into a code, adds the
sensor's offset and a triangular noise of programmable amplitude, and clamps the result to 0 to
255. Each sensor has two xorshift streams, one for noise and one for dropped strobes at a
programmable rate, seeded from the test seed and the sensor number. Every stream draws once per
cycle whatever its sensor does. Forcing, silencing or replaying one sensor therefore leaves the
noise of the others unchanged. A test can force a code, silence a sensor or set a drop rate.

Recorded stimulus
~~~~~~~~~~~~~~~~~

Domain isolation asks that domain 0's enables do not depend on what domain 1 does. On a shared
power-delivery model domain 1's droop reaches domain 0's sensors, and two runs on live codes would
differ for a reason outside the DPC (review D5). ``isolation_record`` therefore writes domain 0's
sensor codes by cycle and its events by enabled edge to a file in the run folder (``+RECORD``).
``isolation_busy`` and ``isolation_idle`` read it back (``+REPLAY``) and drive domain 0 from it
while domain 1 droop-cycles or idles. Events are replayed by the count of domain 0's enabled edges,
as a core on that clock would produce them. Capping stays off, because the cap ratio is shared.

Telemetry source and throttle pin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``nvr_dpc_tb_telemetry.sv`` samples each rail every ``interval`` cycles and puts the sample on the
port ``delay`` cycles later, one strobe per cycle, with samples that fall due together sent back to
back. Rail 0 reports the die voltage and package current of the power model, and rail 1 a fixed
1.1 V and 5 A. A test can switch a rail off to make it stale, add samples with the out-of-range
rail index ``NUM_RAILS``, fix the codes of a rail, or inject one sample in a chosen cycle. The
throttle pin is driven 1 ps after each rising edge from a level that the test sets.

APB master and register mirror
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tests reach the registers through ``reg_write``, ``reg_read`` and variants that place a transfer's
first or second access cycle in a chosen cycle. One process drives the bus. Reads carry random
``i_pwdata`` and ``i_pstrb``, and every transfer a random ``i_pprot``, because the DPC must ignore
them. For every transfer the master checks that ``o_pready`` is low in the first access cycle and
high in the second, that a write returns ``o_prdata`` 0, and that ``o_pslverr`` follows the
refusal rules as decided from the mirror in the first access cycle. It checks read data for
settings, ``IRQ_MASK``, ``ID``, ``CONFIG``, ``COMMIT`` and refused reads, and leaves the other
reads to the model.

The mirror keeps the shadow and active copy of every setting from the accepted writes. A window
tracker applies a commit at once while the DPC is disabled, and at the window end that the
specification gives while it is enabled. The monitors take the active settings of each cycle from
the mirror, and ``commit_and_wait`` waits for the commit to move and then checks that
``STATUS.COMMIT_PENDING`` is clear.

Monitors
~~~~~~~~

The monitors in ``nvr_dpc_tb_monitors.svh`` run in every test. They look only at the ports, the
mirror and the testbench models. From the sensor ports and the active settings they rebuild each
domain's emergency level, entry, skip arm and emergency hold, and from the event, enable and
telemetry ports each window's energies.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Checks
   * - ``a_reset_outputs``
     - in every cycle that follows an edge with reset low, ``o_pready``, ``o_pslverr``,
       ``o_irq``, ``o_droop_alert`` and both trace strobes are low
   * - ``a_gate_open``
     - every domain edge is enabled in reset
   * - ``a_prdata_idle``
     - ``o_prdata`` is 0 while ``o_pready`` is low
   * - ``a_gate_rise``, ``a_gate_fall``
     - a domain clock rises and falls only with the root clock, which shows the gates are free
       of glitches
   * - ``a_event_edge``
     - workload events change only after an enabled edge of their domain (a check of the
       testbench itself)
   * - ``a_droop_response``
     - a code that raises the rebuilt level while the skip is armed withholds the edge three
       cycles after it was at the port
   * - ``a_floor``
     - at most 64 cycles between enabled edges, or 128 across a forced skip
   * - ``a_ratio_range``
     - every traced ratio lies between 1024 and 65536
   * - ``a_recovery``
     - a traced rise is at most ``max(RAMP_STEP, 1)`` and comes at least
       ``max(RAMP_INTERVAL, 1)`` cycles after the last change, with the settings of the cycle
       before
   * - ``a_spacing``
     - at a constant traced ratio while enabled, the enabled edges in any stretch of ``L`` cycles
       stay within one edge of ``L * R / 65536``, plus two for each forced skip in the stretch
   * - ``a_alert``
     - ``o_droop_alert`` equals the OR of the rebuilt emergency holds
   * - ``a_publish``
     - window results appear on the trace in cycle ``w + 129`` of every enabled window end ``w``
       and in no other cycle
   * - ``a_estimate``
     - each published estimate and measured energy equal the sums rebuilt from the ports with the
       active weights, leakage and ``TELEM_SCALE``

The summary at the end of a test gives per domain the droop responses checked, the longest gap
between enabled edges with and without a skip, the ratio rises checked and the worst spread at a
constant ratio.

Clock unit testbench
--------------------

``dv/dpc/unit/nvr_dpc_clock_tb.sv`` drives ``nvr_dpc_clock`` directly and compares it in every
cycle with a behavioral reference of the rules in the specification's sections Edge gating and
Ceilings and the effective ratio. Its inputs are the ceilings, holds, entries and settings that
the other units would give. In every cycle and domain it checks:

* ``E``, ``R``, the 64-bit edge count and the ratio trace against the reference,
* that the gated clock passes the edges enabled in the cycle before and no others,
* that ``R`` lies between 1024 and 65536 and at or below the target of the cycle before,
* the gap bounds of ``a_floor``,
* the rise limit of ``a_recovery``.

A run starts with directed cases: the edge counter near the carries between its 16-bit segments
and at the 64-bit wrap, the skip example of the specification, the floor at a software ratio of
0, and every ceiling above 65536. The counter is preloaded through hierarchical references to
bring the carries within a few cycles. Then follow 300,000 cycles of random segments, each 50 to
3,000 cycles long, in one of three modes: an emulated droop unit with holds, entries and holds
toggled independently, or quiet. Ratio settings are drawn with a bias toward the floor, the top
and values above 65536, and the ramp step and interval include 0. The enable toggles rarely, as a
commit would, and a reset comes now and then in mid-traffic.

``dv/dpc/unit/run_clock.sh`` builds and runs the testbench in four configurations, each from
random initial register values, and fails on a mismatch or a failed assertion:

==================  =======  ===========================================================
Configuration       Domains  Clock gate
==================  =======  ===========================================================
``clock_d4``        4        latch and AND gate, as in every other simulation
``clock_d1``        1        latch and AND gate
``clock_asap7_d4``  4        ``ICGx1_ASAP7_75t_R`` with ``SE`` tied to 0
``clock_asap7_d1``  1        ``ICGx1_ASAP7_75t_R`` with ``SE`` tied to 0
==================  =======  ===========================================================

The ASAP7 configurations define ``NVR_ASAP7_ICG`` as the layout flow does, so
``nvr_dpc_clock_gate`` instantiates the integrated clock-gate cell. No other simulation compiles
that branch. A wrong tie of the test enable would pass every other test, while on the chip the
domain clocks would never stop. Mutant M11 ties ``SE`` to 1, and the gated-edge check catches it.

The PDK's own Verilog model lies outside the repository, so we do not compile it.
``dv/dpc/unit/ICGx1_ASAP7_75t_R.sv`` models the function of the cell's Liberty statetable
instead. An internal latch takes ``ENA`` or ``SE`` while ``CLK`` is low and holds while it is
high, and ``GCLK`` is ``CLK`` and the latch. Like the registers, the latch has no reset and starts
from a random value.

Default PI gains
----------------

``dv/dpc/model/design_gains.py`` picks the default gains of the cap controller and writes them to
``dv/dpc/tests/cases/pi_gains.txt``. The workload is the one the cap tests run: four domains,
eight events weighted 40, 32, 24, 16, 12, 8, 6 and 4, a leakage of 2,000 per domain and
``WINDOW`` 4096. At full load every event fires at every enabled edge, which is 1.5 times
``PL1``, and at low load at 339 of 1,024 edges, which is 0.5 times ``PL1``.

For every candidate the script computes the phase and gain margins of each limit loop from a
linear model. The model has the PI controller, the full-load energy per ratio step, the
exponential average with its ``2^-K``, and a delay of one window plus the 131 cycles by which a new
cap reaches the edges, taken at ``WINDOW`` 1024. It also checks that the closed-loop poles lie
inside the unit circle. A candidate with both loops in margin is then simulated window by window
with the model's own average and PI functions and the ramp limit: 20 windows at low load, 200 at
full load and 160 back at low load. The search runs over ``PI_SHIFT`` 0 to 2, ``KP`` 500 to 32,500
in steps of 500 and ``KI`` 10 to 5,120 in doublings. It needs a phase margin of at least 45
degrees and a gain margin of at least 6 dB on both loops, and the power-cap figures of the
targets below. It takes the smallest ``K2`` from 1 to 3 that leaves a candidate, and the candidate
with the most headroom on its tightest figure.

These figures come from ``python3 dv/dpc/model/design_gains.py --out <scratch folder>``, whose
file was identical to the committed one:

==================================  ==========================================================
Result                              Value
==================================  ==========================================================
gains                               ``KP`` 16500, ``KI`` 1280, ``PI_SHIFT`` 0
                                    (``PI_GAIN`` 0x05004074)
time constants                      ``TAU`` 0x304 (``K1`` 4, ``K2`` 3)
``K2`` 1 and 2                      rejected, the lowest overshoot with both loops in margin was
                                    10.87% and 6.03%
PL1 loop (``K`` 4)                  phase margin 67.8 degrees, gain margin 13.0 dB
PL2 loop (``K`` 3)                  phase margin 50.3 degrees, gain margin 6.7 dB
step to 150% of ``PL1``             ``A1`` overshoot 4.40%, worst error 0.001% from window 160 on
fall to 50%                         cap ratio back at 65536 after 1 window
==================================  ==========================================================

The testbench reads ``KP``, ``KI``, ``PI_SHIFT`` and ``TAU`` from the file (``+PI_GAINS``), and
the cap tests and the busy traffic of the reset and random tests program them. The cap tests
scale the weights and leakage with the build and window length, which keeps the energy per window
of this workload in every run. cap_settle_release counts ten time constants as ``10 * 2^K1``
windows.

Running the tests
-----------------

========================  ======================================================================
Command                   What it runs
========================  ======================================================================
``make test-dpc-model``   the model self-checks
``make test-dpc-units``   the clock unit testbench at four domains and one, each with the
                          simulation gate and with the ASAP7 cell model, into
                          ``build/dpc_unit``
``make test-dpc-top``     every top-level test on both builds, into ``build/dpc``, with
                          ``TEST_JOBS`` runs in parallel
``make test-dpc``         the three above, and part of ``make test``
``make mutants-dpc``      every row of ``dv/dpc/mutants.tsv`` (part of ``make ci``), or the
                          rows ``MUTANT_ROWS`` selects (``--only M03,M17``), each against its
                          named test or, for ``equiv:<module>``, proved equivalent by eqy at
                          both builds. A ``ci=no`` row fails the run. The last two lines count
                          the rows killed, equivalent, waived, survived and other, and give
                          ``N passed, N failed``
``make formal-dpc``       the DPC's proofs in ``dv/dpc/formal``, one task per job
========================  ======================================================================

``dv/dpc/run_dpc.py <build folder> [--build large|small] [pattern ...]`` builds the testbench once
per build with Verilator, with assertions on and every register that has no reset starting from a
random value, then runs the selected tests in parallel, longest first by the times of the last
call. It adds the recording run when a replay is selected, and starts a replay only after its
recording. The runs go to ``runs/`` in the build folder as ``<test>.<build>.trace``, ``.log`` and
``.model.log``. ``--list`` prints the selection, and ``--design`` takes another folder or file
list in place of ``rtl/``, which the mutant runs use. The script prints ``N passed, N failed``.

To design the gains again, run ``python3 dv/dpc/model/design_gains.py``. It takes about 20 s and
rewrites ``pi_gains.txt`` with the figures above. A single trace can be checked with
``python3 dv/dpc/model/dpc_compare.py <trace>``.

Tests
-----

The list is the ``TESTS`` table of ``dv/dpc/run_dpc.py``. Every simulated test runs the monitors
and compares its trace with the model. ``isolation_bit_exact`` is no simulation of its own but a
comparison of two traces in the runner. The last column names the target or the design review row
that the test covers.

.. list-table::
   :header-rows: 1
   :widths: 24 10 48 18

   * - Test
     - Builds
     - Checks
     - Covers
   * - register_reset_values
     - both
     - reset value of every word of the 4 KiB map and refusal of every unmapped one, then
       unaligned reads
     - register map
   * - register_access_types
     - both
     - random data and strobes to every setting and ``IRQ_MASK`` read back, read-only writes
       refused without effect, ``STATUS`` clear by strobed bytes only, throttle counted while
       disabled, ``COMMIT.GO`` without its strobe, ``COMMIT`` reads 0, a commit while disabled,
       ``ALL_MASKED``
     - P15
   * - refused_accesses
     - both
     - gaps of the map and blocks the build lacks, an unaligned write, read-only writes,
       ``WINDOW`` below 1024 after the strobes, shadow writes while a commit is pending, a
       ``COMMIT`` while pending accepted, all without effect
     - error cases, P8, P15
   * - reset_alone
     - both
     - a reset with nothing else going on after busy traffic, then every reset value
     - reset, P9
   * - reset_mid_traffic
     - both
     - a reset during reads, supply ringing, the throttle pin and a pending commit, then a clean
       ``STATUS`` and settings and busy traffic again
     - reset, P9
   * - access_after_reset
     - both
     - a setup phase in the last reset cycle, an access phase that waits through reset and a
       transfer in the first cycle after it
     - reset, P15
   * - short_reset_enabled, _mid_window, _emergency_hold, _commit_pending, _window_end
     - both
     - a reset of one cycle of an enabled block 100 cycles after enable, mid-window, in an
       emergency hold, with a commit pending and around a window end, an access in the first
       cycle after it, every word read against its reset value and a restart against the model
     - reset
   * - droop_response
     - both
     - emergencies in every domain: one code, a long one, an entry during the ramp, a re-entry
       with the skip disarmed, all sensors at once, offset trim, a masked sensor, level 0 and
       ``DROOP_EN`` clear, with every forced skip checked and ``EMERG_EVENTS`` counted
     - droop response, D2, P14
   * - emergency_full_ratio
     - both
     - the specification's example in every domain, ``E(t)`` to ``E(t + 31)`` and the ratio at
       ``t + 3``, then one withheld edge at ``EMERG_RATIO`` 65536
     - droop response, D2
   * - ringing_at_floor
     - both
     - ``EMERG_RATIO`` at the floor with the supply ringing every 43 cycles, then forced codes at
       every phase of the accumulator, more than 100 forced skips per domain and a gap beyond 64
       across a skip
     - edge spacing, D1
   * - load_step_droop
     - both
     - a load step on domain 0 with the droop response off (no edge withheld) and on (entries,
       withheld edges, at least 5 mV less droop at domain 0)
     - directed case
   * - warn_deglitch
     - both
     - three codes are a glitch, the fourth gives the warn ratio at ``t + 9``, missing strobes do
       not break a run, a code at the level ends it, ``WARN_COUNT`` 0 and 15, ``WARN_LEVEL`` 0
     - directed case
   * - recovery_rate
     - both
     - the ramp after a droop at five step and interval settings, including 0 and a step above
       65536, every rise and its spacing checked
     - recovery, P13
   * - edge_spacing
     - both
     - 14 software ratios per domain (0, 3 and 131071 among them) for 3,000 cycles each, the
       ``EDGES`` pair against the edges counted at the port
     - edge spacing, P7
   * - throttle_during_ramp
     - both
     - the pin during a ramp stops it at ``THROTTLE_RATIO``, the ratio five cycles after the pin
       falls, an emergency during the throttle, ``THROTTLE_COUNT`` and ``STATUS.THROTTLE``
     - directed case, P15
   * - emergencies_all_domains
     - large
     - one sensor in every domain below the level in the same cycle, six times, each domain with
       six forced skips
     - directed case
   * - sensor_lost_masked
     - both
     - with ``SENSOR_TIMEOUT`` 40, a sensor silent after cycle ``t`` is not lost at ``t + 41``
       and lost at ``t + 42``, the ``SAFE_RATIO`` ceiling, a clear while silent has no effect, a
       clear after strobing ends the ceiling, a masked sensor is not lost, a domain with all
       sensors masked has no droop response
     - directed case, error cases, P15
   * - emergency_held_without_strobe
     - both
     - an emergency code and then no strobe from its sensor for 20 cycles, for ``SENSOR_TIMEOUT - 1``
       with the whole domain silent, and for 30 before a second emergency code, with codes above the
       level on the port meanwhile. One entry and one forced skip each, and the alert, ``H_e``,
       ``RATIO`` and every enable held until the code at the level plus ``HOLD``. Codes below the
       level without a strobe are ignored
     - droop response
   * - lowest_margin
     - both
     - ``LOWEST`` sees a code at ``t + 2`` and not at ``t + 1``, keeps the read-cycle code, clamps
       the trim, ignores masked sensors, refuses writes
     - lowest margin, P15
   * - isolation_record
     - large
     - records domain 0's stimulus with domain 1 idle
     - domain isolation, D5
   * - isolation_busy
     - large
     - domain 0 from the recording, domain 1 with at least five emergency entries
     - domain isolation, D5
   * - isolation_idle
     - large
     - domain 0 from the recording, domain 1 idle
     - domain isolation, D5
   * - isolation_bit_exact
     - large
     - domain 0's enable and ratio records of the two runs are identical up to the shorter trace
     - domain isolation, D5
   * - cap_settle_release
     - both
     - the designed gains at ``WINDOW`` 4096, a step from 50% to 150% of ``PL1`` and back, with
       the figures of the power-cap target
     - power cap, P2
   * - pl1_step
     - both
     - full load at ``WINDOW`` 1024, no cap with the limit off, ``PL1`` stepped to two thirds of
       the load caps by the fourth window and holds ``AVG1`` within 5% after 100, and the cap
       releases when ``PL1`` rises again
     - directed case, P2
   * - pl2_step
     - both
     - the same on ``PL2``, at the designed ``K2``
     - directed case
   * - cap_hold_at_top
     - both
     - the integrator below its clamp holds with ``I + p`` at 2^32 and at 2^32 + 65535 and takes
       ``I + q`` at 2^32 - 1, each told apart by the cap ratio of the next window under a negative
       margin
     - power cap
   * - telem_stale_fallback
     - both
     - ``AVG1`` follows ``WINDOW_MEAS`` while fresh and ``WINDOW_EST`` while a rail is stale, the
       status and interrupt, fresh again, ``TELEM_TIMEOUT`` 0, dropped samples counted
     - directed case, error cases, P5
   * - peak_current
     - both
     - a sample at ``ICC_MAX`` does nothing and one above it gives ``PEAK_RATIO`` in every domain,
       the hold ends at the third window end, a trigger at a window end reloads, the energy
       trigger, nothing while disabled
     - directed case, P12, P15
   * - commit_at_window_end
     - both
     - a commit pending in the last cycle moves at its end, one written in the last cycle waits a
       window, a disabling commit opens the gates at the window end
     - directed case, P15
   * - window_change_up
     - both
     - ``WINDOW`` 1024 to 4096 under a capped load with the limits, leakage and ``PI_SHIFT``
       moved in one commit, the window at the change keeps ``AVG1`` and the cap, the next one
       restarts, ``A1`` within 5% of the new ``PL1`` after
     - D3
   * - window_change_down
     - both
     - the same from 4096 to 1024
     - D3
   * - counter_wrap_pairs
     - both
     - 40 windows with an estimate at 2^32 - 1 and full-scale telemetry, the 64-bit totals and
       window count read as pairs, ``_LO`` reads in ``w + 128`` and ``w + 129``, no
       ``STATUS.SATURATED`` while the estimate just fits and the bit set once events push it past
     - D4, P15
   * - window_accuracy
     - both
     - random weights, leakage, ``WINDOW``, scale, time constants, limits and telemetry timing,
       with dropped samples, 30 windows with every publish rebuilt by ``a_estimate``
     - accuracy, P4, P5
   * - random_registers_seed1, random_registers_seed2, random_registers_seed3
     - both
     - 600 random transfers (reads, strobed writes, commits, clears, random addresses) while the
       DPC is busy
     - P3
   * - random_workloads_seed1, random_workloads_seed2, random_workloads_seed3
     - both
     - 50 random changes of activity, supply ringing, telemetry timing, dropped and silent
       sensors, noise, ratios and limits, and throttle pulses
     - accuracy

Targets
-------

The DPC plan sets these targets. The figures that the runs measure belong in the README.

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Target
     - Figure
     - Measured by
   * - droop response
     - first forced-withheld edge three cycles after the emergency code is at the port, in every
       case
     - ``a_droop_response`` in every test, droop_response, emergency_full_ratio
   * - edge spacing
     - at a constant ratio, enabled edges in any ``L`` cycles within 2 of ``L`` times the ratio
       (the specification and ``a_spacing`` ask for less than 1 without a skip), at most 64
       cycles between enabled edges, 128 across one forced skip
     - ``a_spacing`` and ``a_floor``, edge_spacing, ringing_at_floor, the clock unit testbench
   * - recovery
     - the effective ratio rises by at most ``RAMP_STEP`` per ``RAMP_INTERVAL``
     - ``a_recovery``, recovery_rate, the clock unit testbench
   * - domain isolation
     - domain 0's enables bit-identical with domain 1 droop-cycling and idle, capping off
     - isolation_bit_exact
   * - power cap
     - after a step to 150% of ``PL1`` at full ratio, ``A1`` within 2% of ``PL1`` from ten time
       constants on and its overshoot at most 5%, and the cap back at the software ratio within
       ten time constants after a fall to 50%
     - cap_settle_release
   * - accuracy
     - every window energy, average, margin and cap ratio bit-identical to the model
     - the model comparison in every test, window_accuracy

Cover points
------------

Closure needs the cover points below. None is written as a ``cover property`` yet, and the table
names the tests whose stimulus drives each case.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Driven by
   * - software ceiling wins the minimum
     - edge_spacing, commit_at_window_end
   * - cap ceiling wins
     - cap_settle_release, pl1_step, pl2_step, window_change_up, window_change_down
   * - emergency ceiling wins
     - droop_response, emergency_full_ratio
   * - warn ceiling wins
     - warn_deglitch
   * - sensor-lost ceiling wins
     - sensor_lost_masked
   * - throttle ceiling wins
     - throttle_during_ramp
   * - peak ceiling wins
     - peak_current
   * - sensor strobe missing for ``SENSOR_TIMEOUT``
     - sensor_lost_masked
   * - every sensor of a domain masked
     - sensor_lost_masked, register_access_types
   * - telemetry stale
     - telem_stale_fallback
   * - telemetry rail index out of range
     - register_access_types, telem_stale_fallback, window_accuracy
   * - window energy past 32 bits
     - counter_wrap_pairs for the estimate, no top-level test for the measured energy
   * - throttle pin asserted
     - throttle_during_ramp, register_access_types, random_workloads
   * - unmapped address, read-only write
     - register_reset_values, refused_accesses
   * - shadow write while a commit is pending
     - refused_accesses
   * - ``WINDOW`` below 1024
     - refused_accesses
   * - commit at a window end
     - commit_at_window_end
   * - emergencies in all domains in one cycle
     - emergencies_all_domains (large build)
   * - ratio at the floor
     - ringing_at_floor, edge_spacing
   * - forced skip blocked by the one-skip rule
     - droop_response (a re-entry two cycles after a skip) and ringing_at_floor, but no check
       counts it

Mutants
-------

``dv/dpc/mutants.tsv`` holds the DPC's 30 deliberate test bugs, one-line faults drawn once with
``shuf`` across its units, fifteen in control logic. ``scripts/mutants.py`` applies each to a copy
of the RTL, exactly as for the regulator's table (Neckar-VR verification, section Mutants), and
every row runs in CI. Twenty rows are killed by the tests they were drawn with. The other ten
survived those tests and stayed out of CI until each got a new test or an eqy proof:

=============  ===============================================  =======================================
Rows           Fault                                            Outcome
=============  ===============================================  =======================================
M03            a sensor's emergency state is dropped in a       killed by
               cycle without a strobe                           ``emergency_held_without_strobe``
M11            the test enable of the ASAP7 clock-gate cell is  killed by the ASAP7 configurations of
               tied to 1                                        the clock unit testbench
M25            the cap integrator's hold at the top clamp       killed by ``cap_hold_at_top``
               tests ``u > 65536``
M07, M21, M30  a loop runs one pass past the end of an array    equivalent by eqy
M10, M13       a generate loop or condition reaches one index   equivalent by eqy, reading the copy
               past the end of an array                         with slang's out-of-range error as a
                                                                warning
M14            the elaboration check of the estimate deadline   equivalent by eqy
               compares with ``>=``
M24            the cap's output clamp compares with ``<=``      equivalent by eqy, with ``floor_r``
                                                                kept inside one partition
=============  ===============================================  =======================================

None of the seven proved rows can change a value at the shipped builds. A write past the end of
an array does nothing and the extra pass of M07, M21 and M30 writes only there. The copies of M10
and M13 do not elaborate as written, because slang rejects a constant index past the end, so their
proofs demote that one error and eqy shows that the extra driver is dropped. M14 would differ only
where ``NUM_DOMAINS * (NUM_EVENTS + 1)`` is 58, which the package limits rule out. M24 differs only
when the output equals a floor above 65536, and ``floor_r`` is clamped to 1024 to 65536 in every
cycle. eqy loses that clamp when it cuts the design at ``floor_r``, so the row keeps ``floor_r``,
``whole_floor`` and ``integrator_low`` inside the partition of ``ratio_next_r``.

Note that Verilator does not follow the language rule here. It folds a constant index past the end
onto element 0, so at the small build the M07 copy simulates differently from the product although
synthesis and eqy see the same logic. We therefore prove these rows instead of running them.

No row has been redrawn, rewritten or removed since the draw, and none had left the table, so none
came back. Only the ``test`` and ``ci`` columns of the ten rows changed. M07, M21 and M23 now give
the lines where their drawn statements sit after later edits. M21's text also matches an earlier
loop of ``nvr_dpc_limit``, and the runner had been applying it there.

Not yet covered
---------------

* The DPC's proofs (``make formal-dpc``, 17 tasks, all unbounded) pass but do not run in
  ``make formal`` or CI yet.
* The DPC has no cover points. ``make test-dpc-units`` and ``make test-dpc-top`` take no coverage
  flag, and ``make coverage`` measures no DPC lines or branches.
* No test declares a sensor lost while its emergency state is held. The specification does not
  say whether the loss clears that state, and the model keeps it.
* The trace has no record for the averages and margins. The model checks them only where a test
  reads ``AVG1``, ``AVG2``, ``MARGIN1`` or ``MARGIN2``, not in every window.
* No top-level test writes a second ``COMMIT`` in the last cycle of a window while one is
  pending (review row P6). Only the model self-checks do.
* No top-level test saturates the measured energy. Only the model self-checks do.
