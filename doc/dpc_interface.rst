DPC interface specification
===========================

The droop-response and power-capping controller (DPC) sits beside the clock root of a processor.
It gates the root clock of each clock domain, a group of cores with its own droop sensors and
activity events. It withholds clock edges within three cycles when a droop sensor reports an
emergency, and it keeps the processor's average power under two software limits by lowering the
fraction of edges that reach the domains. This document specifies everything seen at the ports
and registers of ``nvr_dpc_top``, fully enough to build a reference model and tests from it. The
internal structure is described in the DPC design description.

The DPC is usable alone. It shares no port, package or register with the regulator controller.

Builds
------

Both builds come from one RTL and differ in the parameters of ``nvr_dpc_top``.

======  ===========  ==================  ==========  =========
Build   NUM_DOMAINS  SENSORS_PER_DOMAIN  NUM_EVENTS  NUM_RAILS
======  ===========  ==================  ==========  =========
Large   4            4                   8           2
Small   1            2                   8           1
======  ===========  ==================  ==========  =========

``NUM_SENSORS`` is ``NUM_DOMAINS * SENSORS_PER_DOMAIN``. Sensor ``s`` belongs to domain
``s / SENSORS_PER_DOMAIN``. Register offsets do not depend on the build, and registers of a
domain, sensor, event or rail that the build does not have are unmapped.

Cycles
------

There is one clock, ``i_clk``. Cycle ``k`` is the clock period that begins with rising edge ``k``.
A register "in cycle ``k``" holds the value it took at edge ``k``, and an input "in cycle ``k``" is
sampled by edge ``k + 1``. Every rule below is written in these terms, for example
``x(k + 1) = f(y(k))`` for a register ``x`` loaded at edge ``k + 1`` from ``y`` in cycle ``k``.

Clock and reset
---------------

``i_rst_n`` is a synchronous active-low reset. Every register and all control state take their
reset values on an edge with ``i_rst_n`` low. The enables are registers too, so the gates open
from the edge after the first edge with ``i_rst_n`` low. From that first edge and while reset
stays low:

* every domain clock gate is open from the next edge on, so the domains see every edge of
  ``i_clk`` and the cores can be reset through their own clocks,
* ``o_pready``, ``o_pslverr``, ``o_irq``, ``o_droop_alert`` and every trace strobe are low,
* no input is acted on.

A transfer whose access phase starts in the first cycle after reset is released completes
normally, and an access phase that was waiting when reset ended takes that first cycle as its
first access cycle. Reset ends every transfer, commit, hold, ramp, window and computation in progress and
clears every counter. The DPC has one clock domain and one reset, so there is no partial reset.

Ports
-----

================================  =====  =================================  ===================================================
Port                              Dir    Width                              Meaning
================================  =====  =================================  ===================================================
i_clk                             in     1                                  root clock of the domains, 600 MHz
i_rst_n                           in     1                                  synchronous reset, active low
i_psel                            in     1                                  APB4 select
i_penable                         in     1                                  APB4 enable
i_pwrite                          in     1                                  APB4 write
i_paddr                           in     12                                 APB4 byte address
i_pwdata                          in     32                                 APB4 write data
i_pstrb                           in     4                                  APB4 byte strobes
i_pprot                           in     3                                  APB4 protection, ignored
o_pready                          out    1                                  APB4 ready
o_pslverr                         out    1                                  APB4 error, the transfer had no effect
o_prdata                          out    32                                 APB4 read data
o_domain_clk                      out    NUM_DOMAINS                        gated clock of each domain
i_sensor_valid                    in     NUM_SENSORS                        sensor code strobe, normally every cycle
i_sensor_code                     in     NUM_SENSORS x 8                    timing-margin code, larger is more margin
i_event                           in     NUM_DOMAINS x NUM_EVENTS           activity events, domain ``d`` event ``e`` at bit ``d * NUM_EVENTS + e``
i_telem_valid                     in     1                                  telemetry sample strobe
i_telem_rail                      in     2                                  rail index of the sample
i_telem_voltage                   in     12                                 rail voltage, 0.5 mV per LSB
i_telem_current                   in     12                                 rail current, unsigned, software-defined scale
i_throttle_n                      in     1                                  throttle request, asynchronous, active low
o_droop_alert                     out    1                                  some domain holds its emergency ceiling
o_irq                             out    1                                  interrupt, level
o_trace_ratio_valid               out    NUM_DOMAINS                        effective ratio changed
o_trace_ratio                     out    NUM_DOMAINS x 17                   effective ratio
o_trace_window_valid              out    1                                  window results published
o_trace_window_estimate           out    32                                 estimated energy of the window
o_trace_window_measured           out    32                                 measured energy of the window
o_trace_window_cap                out    17                                 cap ratio after the window
================================  =====  =================================  ===================================================

Multi-bit per-domain and per-sensor ports are packed with index 0 in the least significant slice,
so ``i_sensor_code[7:0]`` is sensor 0. All inputs other than ``i_throttle_n`` are synchronous to
``i_clk``.

Number formats
--------------

========================  =====================  ===========================================
Quantity                  Format                 Meaning
========================  =====================  ===========================================
ratio                     unsigned Q1.16         fraction of root edges, 65536 is every edge
sensor code, level        unsigned 8             timing margin, larger is more margin
sensor offset             signed 8               added to the code
event count               unsigned 16            events in one window
weight                    unsigned 16            energy per event, software's unit
energy                    unsigned 32            one window, software's unit
average                   unsigned 32.16         48 bits, register shows the integer part
margin                    signed 32              limit minus average
PI gain                   signed 16              applied with a right shift
integrator                signed 48, 16 frac     ratio with 16 fraction bits
========================  =====================  ===========================================

``sat32(x)`` saturates to 0 to 2^32 - 1, ``sats32(x)`` to the signed 32-bit range, ``>>>`` is an
arithmetic shift and ``clamp(x, lo, hi) = min(max(x, lo), hi)``. Ratio registers hold 17 bits, and
a value above 65536 has the effect of 65536.

APB4
----

Every transfer takes exactly one wait state. ``o_pready`` is low in the first cycle of the access
phase (``i_psel`` and ``i_penable`` high) and high in the second, together with ``o_prdata`` and
``o_pslverr``. A write takes effect at the edge that ends its second access cycle. The read word is
taken in the first access cycle, so a read returns the contents as they were in that cycle.
``o_prdata`` is 0 whenever ``o_pready`` is low and in the response to a write. Byte strobes apply to writes of read-write fields, and a byte with its strobe low keeps its
value. For write-one-to-clear and command bits only strobed bytes count. ``i_pstrb`` is ignored on
reads and ``i_pprot`` always.

The DPC samples ``i_paddr``, ``i_pwrite``, ``i_pwdata`` and ``i_pstrb`` in the cycle before the
first access cycle, which is the setup phase or the last cycle of a reset that the access phase
waited through. APB4 holds them stable from the setup phase, so this is not seen at the port.
Refusals are decided from the state in the first access cycle. A refused transfer completes with
``o_pslverr`` high and has no effect at all. A refused read returns zero. These are refused:

* an unmapped address, including a domain, sensor, event or rail the build does not have, and an
  address that is not word aligned,
* a write to a read-only or read-to-clear register,
* a write to a shadowed register while a commit is pending,
* a ``WINDOW`` write whose field [15:0], after the byte strobes, is below 1024.

Settings and commit
-------------------

Every register marked S in the register map has a shadow copy, written and read by software, and
an active copy that the logic uses. A write of 1 to ``COMMIT.GO`` in cycle ``c`` (the write's
second access cycle) starts a commit:

* while the DPC is disabled (active ``CTRL.EN`` is 0), every active copy takes its shadow at edge
  ``c + 1``, so the new settings act from cycle ``c + 1``,
* while the DPC is enabled, ``STATUS.COMMIT_PENDING`` is set from cycle ``c + 1``, and every
  active copy takes its shadow at the edge that ends the last cycle of the first window that ends
  after cycle ``c`` (see `Windows`_). ``COMMIT_PENDING`` clears at that same edge.

A commit write whose second access cycle is the last cycle of a window therefore waits for the
next window end. While a commit is pending, shadow writes are refused. A ``COMMIT`` write whose
second access cycle finds a commit pending is accepted and has no effect, even when the pending
commit moves at the edge that ends that cycle. Reads of a shadowed register return the shadow. Every active
copy moves at the same edge, so the logic never sees a mix of old and new settings.

Disabling is a commit like any other, so it takes effect at a window end. Active ``EN`` in cycle
``k`` selects the update rules at edge ``k + 1``. The edge that turns the DPC off therefore still
updates as enabled, and the first update as disabled is at the edge that ends the first disabled
cycle. While active ``EN`` is 0 the DPC is transparent:

* every domain sees every edge, the edge generators rest at a ratio of 65536,
* no emergency, warn, sensor timeout, peak or window is acted on, the holds and the peak ceiling
  are cleared, the window timer, the event counters, the telemetry miss counts and the stale
  flags are held at 0, and the computation of the window that ended at the disabling commit is
  abandoned,
* the cap integrator is held at 65536 × 2^16 and the cap ratio at 65536,
* sensor codes are still registered and tracked in ``LOWEST``, telemetry samples are still taken
  as the latest of their rail and dropped samples counted, and the throttle pin is still counted.

Droop path
----------

Sensor codes
~~~~~~~~~~~~

A strobe of sensor ``s`` in cycle ``t`` is registered at edge ``t + 1``. In cycle ``t + 1`` the
trimmed code is ``m = clamp(code + OFFSET, 0, 255)`` with the active ``SENSOR_CFG.OFFSET``. A masked
sensor (``SENSOR_CFG.MASK`` = 1) takes no part in any level, warn, timeout or lowest margin.

The sensor's emergency state is 1 from a registered code with ``m < EMERG_LEVEL`` of its domain
until a registered code with ``m >= EMERG_LEVEL``, so it holds across missing strobes. The state of
a cycle with a registered code is that code's compare. ``EMERG_LEVEL = 0`` never compares true. The
domain's emergency level ``L(k)`` is the OR of the emergency states of its unmasked sensors in cycle
``k``, and is 0 while the DPC is disabled or ``CTRL.DROOP_EN`` is 0. A sensor's emergency state
and warn count are cleared at the edge that ends a cycle in which the DPC was disabled or the
sensor masked. A cycle with a registered code still uses that code's compare, so they restart
from the first registered code after that.

Each sensor counts its consecutive registered codes with ``m < WARN_LEVEL``. A registered code in
cycle ``k`` sets the count in cycle ``k + 1`` to ``min(count + 1, 15)`` when it is below
``WARN_LEVEL`` and to 0 otherwise. The sensor warns in cycle ``k`` when its count is at least
``max(WARN_COUNT, 1)``. The domain's warn level ``W(k)`` is the OR over its unmasked sensors, 0
while the DPC is disabled or ``DROOP_EN`` is 0, and ``WARN_LEVEL = 0`` never warns. A warn code
strobed in cycle ``t`` that completes the count therefore gives ``W(t + 2) = 1``.

Edge gating
~~~~~~~~~~~

Each domain has an enable ``E(k)``. The domain's clock has a rising edge at root edge ``k + 1``
exactly when ``E(k) = 1``, and ``E`` takes effect through a latch-based gate that changes only
while ``i_clk`` is low. We say edge ``k + 1`` is enabled when ``E(k) = 1``.

An emergency code at the port in cycle ``t`` that makes the level rise gives this sequence when a
forced skip is armed:

==========  ==================================================================
Cycle       What happens
==========  ==================================================================
``t``       code at ``i_sensor_code``, ``i_sensor_valid`` high
``t + 1``   code registered, ``L(t + 1) = 1``, entry and forced skip
``t + 2``   ``E(t + 2) = 0``, accumulator 0, effective ratio loaded
edge t + 3  the domain's edge is withheld
==========  ==================================================================

So the first forced-withheld edge comes exactly three cycles after the code is at the port, for a
code that makes ``L`` rise while the skip is armed. Edges that the accumulator withholds anyway are
not counted as forced.

Ceilings and the effective ratio
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A domain's ceilings in cycle ``k`` are:

=============  =================================================================================
Ceiling        Value in cycle ``k``
=============  =================================================================================
software       active ``SW_RATIO`` of the domain
cap            the cap ratio (see `Power cap`_), 65536 while capping is off
droop          ``min(EMERG_RATIO if H_e(k), WARN_RATIO if H_w(k), 65536)``
sensor lost    ``SAFE_RATIO`` if the DPC is enabled and an unmasked sensor of the domain has its
               ``SENSOR_LOST`` bit set
throttle       ``THROTTLE_RATIO`` while the synchronized throttle is asserted
peak           ``PEAK_RATIO`` while the peak ceiling is held
=============  =================================================================================

An absent ceiling is 65536. ``C(k)`` is the minimum of the six. ``H_e`` and ``H_w`` are the droop
holds:

* ``H_e(k + 1) = 1`` and its counter is loaded with ``HOLD`` when ``L(k) = 1``. Otherwise
  ``H_e(k + 1) = 1`` with the counter decremented when ``H_e(k) = 1`` and the counter is above 0,
  and ``H_e(k + 1) = 0`` when the counter is 0.
* ``H_w`` follows the same rule on ``W``.

A level present in cycles ``a`` to ``b`` therefore holds its ceiling in cycles ``a + 1`` to
``b + 1 + HOLD``. An emergency during a warn or a ramp lowers the ceiling at once and restarts the
emergency hold. The two holds are independent, and the lower ceiling wins.

Each domain has these registers: the target ``T``, the emergency ratio ``R_e``, the effective ratio
``R``, the accumulator ``A`` (16 bits), the enable ``E``, the override flag ``V``, the arm flag ``M``,
the ramp counter ``Q`` and the previous level ``L_p``. While the DPC is enabled, each edge updates
them from cycle ``k`` as follows, with ``entry(k) = L(k) and not L_p(k)`` and
``skip(k) = entry(k) and M(k)``:

1. ``T(k + 1) = max(1024, C(k))`` and ``R_e(k + 1) = max(1024, min(EMERG_RATIO, C(k)))``.
2. ``L_p(k + 1) = L(k)``.
3. If ``skip(k)``: ``E(k + 1) = 0`` and ``A(k + 1) = 0``. Otherwise ``s = A(k) + R(k)``,
   ``E(k + 1) = (s >= 65536)`` and ``A(k + 1) = s mod 65536``.
4. ``M(k + 1) = 0`` if ``skip(k)``, else ``M(k) or E(k)``. A skip is therefore re-armed only after
   an enabled edge.
5. The effective ratio, by the first rule that applies:

   a. ``entry(k)``: ``R(k + 1) = min(R(k), R_e(k))``, ``V(k + 1) = 1``, ``Q(k + 1) = 0``.
   b. ``V(k)``: ``R(k + 1) = min(R(k), T(k))``, ``Q(k + 1) = 0``.
   c. ``T(k) < R(k)``: ``R(k + 1) = T(k)``, ``Q(k + 1) = 0``.
   d. ``T(k) > R(k)`` and ``Q(k) + 1 >= RAMP_INTERVAL``: ``R(k + 1) = min(T(k), R(k) + step)``
      with ``step = max(RAMP_STEP, 1)``, ``Q(k + 1) = 0``. ``RAMP_INTERVAL`` 0 acts as 1.
   e. ``T(k) > R(k)``: ``Q(k + 1) = Q(k) + 1``.
   f. otherwise ``Q(k + 1) = 0``.

   ``R`` keeps its value wherever a rule does not set it, and ``V`` is 0 unless rule a sets it.

The override ``V`` covers exactly the cycle after an entry, in which ``T`` still comes from the
ceilings of the cycle before the emergency hold started. From the second cycle after the entry
``T`` includes the emergency ceiling, so the ordinary rules hold the ratio at or below it, and a
ratio that was already below it goes on ramping toward the lowest ceiling.

While the DPC is disabled, ``T`` and ``R_e`` still follow rule 1 and every edge loads
``E = 1``, ``A = 0``, ``R = 65536``, ``V = 0``, ``M = 1``, ``Q = 0`` and ``L_p = 0``. Reset loads the
same values and ``T = R_e = 65536``.

The effective ratio falls to the target at once, rises by at most ``max(RAMP_STEP, 1)`` every
``max(RAMP_INTERVAL, 1)`` cycles, and is never below 1024. At a constant ratio ``R`` and with no
forced skip, the enabled edges in any ``L`` consecutive cycles differ from ``L * R / 65536`` by
less than 1. A forced skip costs at most 2 edges against that figure. There are at most 64 cycles
between enabled edges, or 128 across one forced skip.

An emergency entry that finds the skip disarmed withholds no extra edge, but it still lowers the
effective ratio at once (rule 5a). A skip never raises the ratio. For example, a domain at 65536
with ``EMERG_RATIO`` 16384 and a skip in cycle ``t + 1`` has ``E`` equal to 0 in cycles ``t + 2`` to
``t + 5`` and 1 in cycle ``t + 6``, so edges ``t + 3`` to ``t + 6`` are withheld and edge ``t + 7``
is enabled.

Sensor timeout
~~~~~~~~~~~~~~

A sensor is lost when its input register holds no code for ``SENSOR_TIMEOUT`` consecutive cycles in
which the DPC is enabled and the sensor is unmasked. If a sensor strobes in cycle ``t`` and not in
the ``SENSOR_TIMEOUT`` cycles after it, its bit in ``SENSOR_LOST`` is set from cycle
``t + SENSOR_TIMEOUT + 2``. The count restarts at 0 when the DPC is enabled or the sensor is
unmasked. ``SENSOR_TIMEOUT = 0`` turns the check off. The bit is sticky and sets
``STATUS.SENSOR_LOST`` when it turns from 0 to 1. A write of 1 clears it, but the timeout keeps
setting it at the same edge while the sensor stays silent, so such a clear has no effect and
software clears the bit once the sensor strobes again or after masking it. A domain with a lost unmasked sensor takes the ``SAFE_RATIO`` ceiling.

Lowest margin
~~~~~~~~~~~~~

``LOWEST[s]`` holds the minimum trimmed code of the unmasked sensor's registered codes since it
was last read, or 255 when there was none. Its read is the clear. In the first access cycle ``a``
of a ``LOWEST[s]`` read, the word is taken and at edge ``a + 1`` the register restarts from the code
registered in cycle ``a``, if any, so a new minimum that arrives in the read cycle is kept for the
next read. A code strobed in cycle ``t`` is therefore seen by a read whose first access cycle is
``t + 2`` or later and not by one whose first access cycle is ``t + 1`` or earlier. Tracking runs
whether or not the DPC is enabled.

Alert and counts
~~~~~~~~~~~~~~~~

``o_droop_alert`` is high in exactly the cycles in which some domain has ``H_e = 1``. Each domain's
``EMERG_EVENTS`` counts the cycles with ``entry(k)`` and ``WARN_EVENTS`` the cycles with ``W(k)``
rising, each from cycle ``k + 1``, and the same cycles set ``STATUS.EMERGENCY`` and
``STATUS.WARN``. A domain whose sensors are all masked has no droop response and shows
``ALL_MASKED`` in its status and in ``STATUS``.

Throttle
~~~~~~~~

``i_throttle_n`` passes a two-flop synchronizer that resets to deasserted, so a pin held low
through reset counts once after it. When it is low before edge ``k + 1`` and high
before edge ``k``, the throttle ceiling applies from cycle ``k + 2``, and ``THROTTLE_COUNT`` and
``STATUS.THROTTLE`` count the assertion from cycle ``k + 3``. The ceiling ends the same number of
cycles after the pin rises. With the ratio pipeline, the first edge at ``THROTTLE_RATIO`` can be
edge ``k + 6``.

Edge counters
~~~~~~~~~~~~~

``EDGES[d]`` counts the domain's enabled edges at 64 bits: it adds ``E(k)`` from cycle ``k + 1``,
in reset it is 0 and it counts whether or not the DPC is enabled.

Windows
-------

While the DPC is enabled, a window timer counts the cycles of each window from 0 to
``WINDOW - 1``. The first cycle after the DPC is enabled is cycle 0 of a window. The last cycle of
a window is the one in which the timer shows ``WINDOW - 1``, and the edge that ends it is the window
end. A window therefore has exactly ``WINDOW`` cycles, with ``WINDOW`` as it was active in its first
cycle.

Event counts
~~~~~~~~~~~~

Event ``e`` of domain ``d`` is counted in cycle ``k`` when ``i_event[d * NUM_EVENTS + e]`` is 1 in
cycle ``k`` and ``E_d(k) = 1``, so the event is sampled by an enabled edge of its domain. It counts
in the window that contains cycle ``k``. An event held across withheld edges is counted once, and
every event falls in exactly one window. A count can reach at most 65535.

Window computation
~~~~~~~~~~~~~~~~~~

Let cycle ``w`` be the last cycle of window ``n``. Its results are published at edge ``w + 129`` and
seen from cycle ``w + 129``, 128 cycles after the window end, whatever the build. The computation
uses the settings active in cycle ``w + 1``, so a commit at that window end applies to it.

1. Estimate: ``E_est = sat32(sum over d, e of WEIGHT[d][e] * count[d][e] + sum over d of LEAKAGE[d])``.
2. Measured energy: rail ``r``'s power in cycle ``k``, ``P_r(k) = V * I``, comes from its last
   sample accepted at the port in cycle ``k`` or earlier (0 if none since reset). ``U_r`` is the
   sum of ``P_r(k)`` over the cycles of window ``n`` (at most 40 bits), and
   ``E_meas = sat32(sum over r of ((U_r * TELEM_SCALE) >> 20))``. The measured energy therefore
   scales with the window length as the estimate does.
3. Staleness: rail ``r`` had a sample in window ``n`` when a sample of the rail was accepted in one
   of its cycles. Its miss count becomes 0 when it had one, else ``min(miss + 1, 255)``, and the
   rail is stale when ``TELEM_TIMEOUT`` is not 0 and its miss count is at least
   ``TELEM_TIMEOUT``.
4. Source: ``S_i = E_meas`` when ``CTRL.PLi_SRC`` is 1 and no rail is stale, else ``E_est``.
5. Averages, for ``i`` in 1 and 2 with ``K = Ki``: on a restart ``A_i = S_i << 16``. Otherwise
   ``x = (S_i << 16) - A_i`` and ``A_i = A_i + ceil(x / 2^K)`` for ``x >= 0`` and
   ``A_i + floor(x / 2^K)`` for ``x < 0``. A constant input reaches exactly ``S_i << 16``.
6. Margins: ``M_i = sats32(PLi - (A_i >> 16))``.
7. Peak energy: with ``CTRL.PEAK_ENERGY_EN`` and ``E_est > PEAK_ENERGY`` the peak ceiling is
   triggered at the publish edge.
8. Cap: see `Power cap`_.

Window ``n`` is a restart when it is the first window after the DPC was enabled or the first
window after a commit that changed ``WINDOW`` to a different value. When the window end of ``n``
is the edge at which a commit changes ``WINDOW`` to a different value, window ``n`` was measured at the old length but would be judged
against the new limits, so steps 5 to 8 are skipped for it: ``A1``, ``A2``, the margins, the
integrator and the cap ratio keep their values and no peak energy is checked. Its estimate,
measured energy and staleness are published as usual.

Every energy is counted per window, so a new ``WINDOW`` scales them all. Software that changes
``WINDOW`` by a factor therefore scales ``PL1``, ``PL2``, ``PEAK_ENERGY`` and ``LEAKAGE`` with it
in the same commit, and keeps the cap loop's gain by moving ``PI_SHIFT`` by the base-2 logarithm
of the factor (up by 2 when ``WINDOW`` grows four times) or by scaling ``KP`` and ``KI``.

At the publish edge these take their new values together: ``WINDOW_EST``, ``WINDOW_MEAS``, the
stale flags, ``AVG1``, ``AVG2``, ``MARGIN1``, ``MARGIN2``, ``CAP_RATIO`` and the cap ceiling. The
64-bit ``ENERGY_EST`` adds ``E_est``, ``ENERGY_MEAS`` adds ``E_meas`` and ``WINDOW_COUNT`` adds 1,
each wrapping. ``STATUS.WINDOW_DONE`` is set, ``STATUS.SATURATED`` when ``E_est`` or ``E_meas``
saturated, ``STATUS.TELEM_STALE`` when a rail turned stale, and ``STATUS.CAP_ACTIVE`` when the
published cap ratio, new or kept, is below 65536. A margin saturates without a status bit,
because the reset limits of 0xFFFFFFFF saturate it in every window. A ``_LO`` read whose first
access cycle is ``w + 128`` returns the low word before the publish, and its holding register
gets the matching high word. In cycle ``w + 129`` ``o_trace_window_valid`` is high with
``E_est``, ``E_meas`` and the cap ratio on the trace outputs.

Telemetry
---------

A strobe of ``i_telem_valid`` in cycle ``k`` is accepted when ``i_telem_rail < NUM_RAILS``, and its
voltage and current become the rail's latest sample. Otherwise it is dropped, and
``TELEM_DROPPED`` and ``STATUS.TELEM_DROPPED`` count it from cycle ``k + 2``. An accepted sample
with ``i_telem_current > ICC_MAX[rail]`` triggers the peak ceiling from cycle ``k + 2`` when the
DPC is enabled and ``CTRL.PEAK_CURRENT_EN`` is 1 in cycle ``k + 1``, compared with ``ICC_MAX`` of
that cycle. The trigger's edge is ``k + 2``.

Peak ceiling
~~~~~~~~~~~~

A trigger holds the peak ceiling and loads its counter with ``PEAK_HOLD``. At each window end
without a trigger in the same cycle, the ceiling ends if the counter is 0 and the counter is
decremented otherwise. The ceiling therefore holds from the trigger to the ``PEAK_HOLD + 1``-th
window end after it, so with ``PEAK_HOLD = 0`` it holds only for the rest of the trigger's
window. A trigger sets ``STATUS.PEAK``. When a trigger's edge is also a window end (a current
sample at the port in cycle ``w - 1``), the counter reloads. An energy trigger is at edge
``w + 129`` and never meets a window end.

Power cap
---------

The cap runs in step 8 of each window computation when ``CTRL.CAP_EN`` is 1 and ``PL1_EN`` or
``PL2_EN`` is 1. In every cycle ``k`` in which ``CAP_EN`` is 0, both ``PL1_EN`` and ``PL2_EN`` are
0, or the DPC is disabled, the integrator ``I`` and the cap ratio (the ``CAP_RATIO`` register and
the cap ceiling) are loaded at edge ``k + 1`` with 65536 × 2^16 and 65536. This takes precedence
over a skipped window and needs no publish. With ``m`` the smaller margin of the enabled limits
and ``N = clamp(RATIO_MIN, 1024, 65536)``:

1. ``p = (KP * m) >>> PI_SHIFT`` and ``q = (KI * m) >>> PI_SHIFT``, from 48-bit signed products.
2. ``u = (I + p) >>> 16``, with ``I + p`` at 49 bits. The integrator holds when ``u >= 65536`` and
   ``q > 0``, or when ``u <= N`` and ``q < 0``. Otherwise it takes ``I + q``.
3. ``I = clamp(I, N × 2^16, 65536 × 2^16)``.
4. The cap ratio is ``clamp((I + p) >>> 16, N, 65536)`` with the updated ``I``.

The integrator never leaves the range of the cap ratio and never moves further past a clamp that
the output already sits on, so releasing a droop or raising a limit finds it ready. ``STATUS.CAP_LIMITING`` shows a cap ratio below 65536.

Interrupt
---------

``o_irq(k + 1)`` is the OR over the ``STATUS`` sticky bits, each ANDed with its ``IRQ_MASK`` bit,
in cycle ``k``. A sticky bit
set at the edge that also ends a write of 1 to it stays set, so an event is never lost.

Register map
------------

Type S is a shadowed read-write setting, RW a direct read-write register, RO read only, W1C
write one to clear, RC cleared by its read and W a command, which reads 0. Fields not listed read 0 and ignore
writes.

Global registers
~~~~~~~~~~~~~~~~

======  ================  ====  ==============================  ================================================
Offset  Name              Type  Reset                           Fields
======  ================  ====  ==============================  ================================================
0x000   ID                RO    0x44500100                      identification
0x004   CONFIG            RO    build                           [3:0] NUM_DOMAINS, [7:4] SENSORS_PER_DOMAIN,
                                                                [15:8] NUM_EVENTS, [19:16] NUM_RAILS
0x008   CTRL              S     0x00000002                      [0] EN, [1] DROOP_EN, [2] CAP_EN, [3] PL1_EN,
                                                                [4] PL2_EN, [5] PL1_SRC, [6] PL2_SRC,
                                                                [7] PEAK_CURRENT_EN, [8] PEAK_ENERGY_EN
0x00C   COMMIT            W     0                               [0] GO
0x010   STATUS            W1C   0                               sticky [9:0], live RO [31:16], see below
0x014   IRQ_MASK          RW    0                               [9:0], one per sticky bit
0x018   WINDOW            S     4096                            [15:0] cycles, 1024 to 65535
0x01C   RAMP_STEP         S     1024                            [16:0] ratio step
0x020   RAMP_INTERVAL     S     64                              [15:0] cycles
0x024   THROTTLE_RATIO    S     32768                           [16:0]
0x028   PEAK_RATIO        S     32768                           [16:0]
0x02C   SAFE_RATIO        S     16384                           [16:0]
0x030   RATIO_MIN         S     1024                            [16:0] lower clamp of the cap ratio
0x034   PL1               S     0xFFFFFFFF                      energy per window
0x038   PL2               S     0xFFFFFFFF                      energy per window
0x03C   TAU               S     0x00000208                      [3:0] K1, [11:8] K2
0x040   PI_GAIN           S     0                               [15:0] KP, [31:16] KI, signed
0x044   PI_SHIFT          S     16                              [4:0]
0x048   PEAK_ENERGY       S     0xFFFFFFFF                      energy per window
0x04C   PEAK_HOLD         S     4                               [15:0] windows
0x050   TELEM_SCALE       S     256                             [15:0]
0x054   TELEM_TIMEOUT     S     4                               [7:0] windows, 0 is off
0x058   SENSOR_TIMEOUT    S     64                              [15:0] cycles, 0 is off
0x060   ICC_MAX[r]        S     0xFFF                           [11:0], at 0x060 + 4r
0x070   SENSOR_LOST       W1C   0                               [NUM_SENSORS-1:0], one per sensor
0x080   THROTTLE_COUNT    RO    0                               assertions of the throttle pin
0x084   TELEM_DROPPED     RO    0                               dropped telemetry samples
0x088   ENERGY_EST_LO     RO    0                               estimate total, low word
0x08C   ENERGY_EST_HI     RO    0                               high word captured by the low read
0x090   ENERGY_MEAS_LO    RO    0                               measured total, low word
0x094   ENERGY_MEAS_HI    RO    0                               high word captured by the low read
0x098   WINDOW_COUNT_LO   RO    0                               windows published, low word
0x09C   WINDOW_COUNT_HI   RO    0                               high word captured by the low read
0x0A0   CAP_RATIO         RO    65536                           [16:0]
0x0A4   AVG1              RO    0                               integer part of A1
0x0A8   AVG2              RO    0                               integer part of A2
0x0AC   MARGIN1           RO    0                               signed
0x0B0   MARGIN2           RO    0                               signed
0x0B4   WINDOW_EST        RO    0                               last published estimate
0x0B8   WINDOW_MEAS       RO    0                               last published measured energy
======  ================  ====  ==============================  ================================================

``STATUS`` sticky bits, each also an ``IRQ_MASK`` bit: [0] EMERGENCY, [1] WARN, [2] SENSOR_LOST,
[3] TELEM_STALE, [4] TELEM_DROPPED, [5] SATURATED, [6] THROTTLE, [7] PEAK, [8] WINDOW_DONE,
[9] CAP_ACTIVE. Live bits: [16] COMMIT_PENDING, [17] CAP_LIMITING, [18] STALE_NOW (a rail is
stale), [19] PEAK_NOW (the peak ceiling holds), [20] THROTTLE_NOW (the synchronized throttle is
asserted), [24 + d] ALL_MASKED of domain ``d``.

A read of a ``_LO`` word copies the matching high word, as it is in the first access cycle, into a
holding register that the ``_HI`` read returns, so a low read followed by a high read gives one
consistent 64-bit value. Each pair has its own holding register, reset to 0. Every 32-bit
counter wraps.

Domain registers
~~~~~~~~~~~~~~~~

At ``0x100 + 0x40 * d`` for ``d`` below ``NUM_DOMAINS``:

======  ============  ====  =========  ===========================================================
Offset  Name          Type  Reset      Fields
======  ============  ====  =========  ===========================================================
0x00    SW_RATIO      S     65536      [16:0]
0x04    LEVELS        S     0x40000    [7:0] EMERG_LEVEL, [15:8] WARN_LEVEL, [19:16] WARN_COUNT
0x08    EMERG_RATIO   S     16384      [16:0]
0x0C    WARN_RATIO    S     49152      [16:0]
0x10    HOLD          S     256        [15:0] cycles
0x14    LEAKAGE       S     0          energy per window
0x18    RATIO         RO    65536      [16:0] effective ratio ``R``
0x1C    DSTATUS       RO    0          [0] ``H_e``, [1] ``H_w``, [2] sensor-lost ceiling, [3] ALL_MASKED
0x20    EMERG_EVENTS  RO    0          emergency entries
0x24    WARN_EVENTS   RO    0          warn entries
0x28    EDGES_LO      RO    0          enabled edges, low word
0x2C    EDGES_HI      RO    0          high word captured by the low read
======  ============  ====  =========  ===========================================================

Sensor and event registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ==============  ====  =====  =========================================
Offset                 Name            Type  Reset  Fields
=====================  ==============  ====  =====  =========================================
0x200 + 4s             SENSOR_CFG[s]   S     0      [7:0] OFFSET signed, [8] MASK
0x280 + 4s             LOWEST[s]       RC    255    [7:0] lowest trimmed code since the last read
0x300 + 4(d * 8 + e)   WEIGHT[d][e]    S     0      [15:0] energy per event
=====================  ==============  ====  =====  =========================================

Register reads and the trace
----------------------------

``RATIO`` and ``DSTATUS`` show the state of the read's first access cycle. The ratio trace keeps
its own copy ``P`` of each domain's ratio, 65536 in reset. In cycle ``k + 1``
``o_trace_ratio_valid[d]`` is ``R(k) != P(k)`` with ``o_trace_ratio`` showing ``R(k)``, and
``P(k + 1) = R(k)``. The trace outputs are for bring-up and for the testbench, and
they are low in reset.

Error cases
-----------

==============================================  ==============================================================
Case                                            Response
==============================================  ==============================================================
sensor strobe missing for ``SENSOR_TIMEOUT``    sensor lost: ``SAFE_RATIO`` ceiling, sticky bit and status, cleared by software
every sensor of a domain masked                 allowed, no droop response, ``ALL_MASKED`` shown
telemetry stale                                 status and interrupt, limits on the measured source use the estimate
telemetry rail index out of range               sample dropped and counted
window energy past 32 bits                      saturates, ``STATUS.SATURATED``
throttle pin asserted                           ``THROTTLE_RATIO`` ceiling from the third cycle, counted
unmapped address, read-only write               ``o_pslverr``, no effect
shadow write while a commit is pending          ``o_pslverr``, no effect
``WINDOW`` below 1024                           ``o_pslverr``, no effect
==============================================  ==============================================================

Where requests meet
-------------------

* A commit and a window end: a commit pending in the last cycle of a window moves at its end. One
  written in that last cycle waits for the next window end.
* An emergency during a ramp or a warn: the effective ratio falls at once (rule 5a) and the
  emergency hold restarts. A ratio below the emergency ratio keeps ramping toward the lowest
  ceiling from the second cycle after the entry.
* An emergency entry with the skip disarmed: no edge is withheld beyond the accumulator's, the
  ratio still falls.
* Emergencies in every domain in one cycle: each domain handles its own, there is no shared
  resource in the droop path.
* Throttle and peak together: both ceilings apply and the lower wins, each ends on its own rule.
* A read of ``LOWEST[s]`` as a new minimum arrives: the code registered in the read's first access
  cycle is kept for the next read and is not in this one.
* A ``SENSOR_LOST`` or ``STATUS`` clear meeting a new set: the set wins.
* A peak trigger at a window end: the counter reloads.
* A read of ``_LO`` whose first access cycle is the publish cycle ``w + 128``: the read returns
  the low word before the publish and the holding register the matching high word.
* A commit that disables the DPC and a window end: the window that ends there is not published.
