Neckar-VR interface specification
=================================

Neckar-VR regulates up to two output rails with up to twelve interleaved buck phases on one
600 MHz clock. This document specifies everything seen at the ports of ``nvr_top`` and in its
registers, fully enough to build a reference model and tests from it. The internal structure is
described in the Neckar-VR design description.

Builds
------

Both builds come from the same RTL and differ only in two parameters of ``nvr_top``.

============  =========  ==========  ===================================================
Build         NUM_RAILS  NUM_PHASES  Phase-to-rail map
============  =========  ==========  ===================================================
Large         2          12          any split, written while the affected rails are off
Small         1          4           every phase on rail 0
============  =========  ==========  ===================================================

Register offsets do not depend on the build. Registers of a rail or phase that the build does
not have are unmapped.

Clock and reset
---------------

There is one clock, ``i_clk``, and one synchronous active-low reset, ``i_rst_n``. Every register
and every piece of control state takes its reset value on a clock edge with ``i_rst_n`` low.

While ``i_rst_n`` is low:

* ``o_pwm_high``, ``o_pwm_low`` and ``o_stage_en`` are low for every phase,
* ``o_vadc_start``, ``o_duty_valid`` and ``o_irq`` are low,
* ``o_pready`` is low, so no APB transfer completes, and ``o_pslverr`` is low,
* ADC strobes and stage fault flags are ignored.

The outputs above are registered, so they are low from the first clock edge with reset low.
A transfer whose access phase starts in the first cycle after reset is released completes
normally. Reset ends every transfer, pulse, commit, slew, hiccup and fault record in progress,
and it clears isolations, the fault log and all counters.

Ports
-----

All inputs other than ``i_stage_fault`` are synchronous to ``i_clk``.

=================  =====  ====================  ==================================================
Port               Dir    Width                 Meaning
=================  =====  ====================  ==================================================
i_clk              in     1                     clock, 600 MHz
i_rst_n            in     1                     synchronous reset, active low
i_psel             in     1                     APB4 select
i_penable          in     1                     APB4 enable
i_pwrite           in     1                     APB4 write
i_paddr            in     12                    APB4 byte address
i_pwdata           in     32                    APB4 write data
i_pstrb            in     4                     APB4 byte strobes
i_pprot            in     3                     APB4 protection, ignored
o_pready           out    1                     APB4 ready
o_pslverr          out    1                     APB4 error, the transfer had no effect
o_prdata           out    32                    APB4 read data
o_vadc_start       out    NUM_RAILS             conversion request, one cycle per sample event
i_vadc_valid       in     NUM_RAILS             voltage sample strobe
i_vadc_data        in     NUM_RAILS x 12        voltage code, 0.5 mV per LSB
i_iadc_valid       in     NUM_PHASES            current sample strobe, free running
i_iadc_data        in     NUM_PHASES x 10       current code
o_pwm_high         out    NUM_PHASES            high-side command
o_pwm_low          out    NUM_PHASES            low-side command
o_stage_en         out    NUM_PHASES            power-stage enable
i_stage_fault      in     NUM_PHASES            power-stage fault flag, asynchronous, high = fault
o_irq              out    1                     interrupt, level
o_duty_valid       out    NUM_RAILS             duty trace strobe
o_duty             out    NUM_RAILS x 16        duty trace value
=================  =====  ====================  ==================================================

Multi-bit per-rail and per-phase ports are packed with rail or phase 0 in the least significant
slice, so ``i_vadc_data[11:0]`` is rail 0.

APB4
~~~~

Every transfer takes exactly one wait state. ``o_pready`` is low in the first cycle of the access
phase (``i_psel`` and ``i_penable`` high) and high in the second, together with ``o_prdata`` and
``o_pslverr``. A write takes effect on the clock edge that ends its second access cycle, except
that a ``PHASE_ISO`` clear, a fault clear and an ``OVERFLOW`` clear act in the cycle after that
edge. The read word is taken in the first access cycle, so a read returns the register contents
as they were in that cycle, and a change at the edge that ends it is not seen. A ``FAULT_LOG``
read removes the head in the cycle after it completes, and only if the log held a record in the
first access cycle. Byte strobes apply to writes of read-write fields: a byte with its strobe
low keeps its value. For write-one (command and clear) bits only strobed bytes count.
``i_pstrb`` is ignored on reads and ``i_pprot`` is ignored always.

Refusals are decided from the state in the first access cycle, and the healthy-phase check of
an ``EN`` write uses the phase states of the cycle before. A refused transfer completes with
``o_pslverr`` high and has no effect at all, even on fields of
the same word that would have been legal. A refused read returns zero. The refused accesses are
listed in `Refused accesses`_.

Voltage ADC
~~~~~~~~~~~

``o_vadc_start[r]`` is a one-cycle request issued at every sample event of rail ``r`` (see
`Sample grid`_) while the rail is not off. The ADC answers with a one-cycle ``i_vadc_valid[r]``
and the code on ``i_vadc_data[r]`` in the same cycle. The code is unsigned at 0.5 mV per LSB. Any
conversion latency is allowed, but an answer later than the rail's ADC timeout is a fault.

Every ``i_vadc_valid`` strobe of a rail that is not off is accepted as a sample, requested or
not. Whether the compensator takes it is decided when the trimmed sample is handed over, 4 cycles
after the strobe. Strobes of a rail that is off are ignored. A rail in soft start or run passes each accepted
sample to its compensator, and every such sample produces exactly one duty command (see
`Duty trace`_) unless a third sample replaces it in the hold register (see `Sample hold`_).

Current ADC
~~~~~~~~~~~

Each phase's current ADC runs free and strobes ``i_iadc_valid[p]`` with the code on
``i_iadc_data[p]``. The interval between strobes must be at most 16 cycles. The sample strobed at
cycle ``t`` was taken at cycle ``t - L`` where ``L`` is the conversion latency in ``IADC_CFG``.
The code is unsigned and reads the zero-current point at the phase's programmed zero offset.

A timeout setting of 0 (``IADC_CFG`` or ``VADC_TIMEOUT``) turns that timeout check off.

Power stages
~~~~~~~~~~~~

Each phase drives a three-state PWM and an enable.

============  ===========  =====================================
o_pwm_high    o_pwm_low    Stage state
============  ===========  =====================================
1             0            high side on
0             1            low side on
0             0            off (both FETs off, diode path)
1             1            never driven
============  ===========  =====================================

``o_stage_en[p]`` is registered from the phase state of the cycle before, that is, the state that
a ``PH_STATUS`` read returns when its first access cycle is that cycle. In cycle ``c + 1`` the
first of these rules that applies sets it:

#. low if the phase was isolated in cycle ``c``;
#. unchanged if the phase's rail was in the OV crowbar in cycle ``c`` (see `Output priority`_);
#. high if the phase was waking, active or shedding in cycle ``c`` and its rail was not off;
#. low otherwise.

The PWM outputs are off whenever ``o_stage_en[p]`` is low, and they stop before the enable does.
An isolated phase drives nothing from the cycle after detection, and a shedding phase drives
nothing after the last count of its last period, but its enable stays high until the cycle after
its state reads off. A rail that turns off takes its phases to off one cycle later, and their
enables fall in that same cycle because of the rail condition. ``i_stage_fault[p]`` is
synchronized by two flops, so a fault flag acts at most 4 cycles after it rises (see `Phase
isolation`_).

An isolation and the add that replaces the phase are one update (see `Isolation and limits`_).
Both phases change state in the same cycle, so the isolated phase's enable falls in the same cycle
as the enable of its replacement rises. A rail in soft start or run with protection normal
therefore has at least one enabled phase in every cycle from the third cycle of its soft start on,
as long as it has a healthy assigned phase. For example, with ``PHASE_MAX = 1``, phase 0 active
and phases 1 to 3 unused, a stage fault of phase 0 detected in cycle ``t`` gives:

=========  =============  =============  ===========  =================  =================
Cycle      Phase 0 state  Phase 1 state  Phase 0 PWM  ``o_stage_en[0]``  ``o_stage_en[1]``
=========  =============  =============  ===========  =================  =================
``t``      active         off            modulated    1                  0
``t + 1``  isolated       waking         off          1                  0
``t + 2``  isolated       waking         off          0                  1
=========  =============  =============  ===========  =================  =================

After ``o_stage_en[p]`` rises, ``o_pwm_low[p]`` stays low until ``o_pwm_high[p]`` has been high.
Two cases drive the low side earlier: the OV crowbar, and a sink period without a pulse, from its
first count to its count ``h`` (see `Dead time and timing limits`_). A sink period in which the low
side turns on this way has no pulse.

Duty trace
~~~~~~~~~~

``o_duty_valid[r]`` is high for one cycle with ``o_duty[r]`` when rail ``r`` hands a new duty
command to its modulators. The duty is an unsigned fraction, ``duty / 65536``. The sense-to-duty
latency is counted from the cycle of ``i_vadc_valid[r]`` to the cycle of the matching
``o_duty_valid[r]`` and is never more than 40 cycles. Duties of one rail come out in the order of
their samples.

The duty of a sample is traced 15 cycles after its update starts in one of the rail's own cycles
and 14 cycles after one that starts in another cycle (see `Sample hold`_). A sample that is not
held is therefore traced 18 or 19 cycles after its ``i_vadc_valid``, and a held one at most 34
cycles after it.

Number formats
--------------

==========================  =======================  ===========================================
Quantity                    Format                   Meaning
==========================  =======================  ===========================================
voltage code                unsigned 12              0.5 mV per LSB
voltage offset trim         signed 12                codes subtracted from the raw code
voltage gain trim           unsigned Q2.14           16384 is a gain of 1.0
current code                unsigned 10              raw current ADC code
current zero offset         unsigned 10              code that reads zero current
current gain trim           unsigned Q4.12           4096 is a gain of 1.0
phase current               signed 16                trimmed, one LSB is one current unit
rail current                signed 20                sum of phase currents
slewed target               unsigned 12.16           code with 16 fraction bits
slew rate                   unsigned 0.16            codes per cycle
load line                   unsigned 0.16            codes per current unit
feedforward gain            unsigned Q4.12           0.16 duty per voltage code, times 4096
error                       signed 16                codes
normalized error e', f      signed 16.8              24 bits, codes with eight fraction bits
coefficient                 signed Q3.20             24 bits
accumulator, history y      signed Q1.30             32 bits, duty 1.0 is 2^30
duty average A              unsigned 26              duty times 1024
gain ratio r                unsigned Q4.12           16 bits, 4096 is a ratio of 1.0
duty                        unsigned 0.16            ``duty / 65536``
on-time                     unsigned 11.4            counts with four dither bits, 15 bits
period P                    unsigned 11              counts of ``i_clk``, 300 to 1500
share trim                  signed 8.4               counts with four fraction bits, 12 bits
weight                      unsigned Q2.14           16384 is 1.0
==========================  =======================  ===========================================

The testbench plant programs the current gain trim so that one current unit is 1/16 A.

Voltage path
------------

Sample grid
~~~~~~~~~~~

Each rail has a master counter that runs from 0 to ``P - 1`` while the rail is not off and is
held at 0 while it is off. The cycle in which it is 0 after counting is the rail's period
boundary. A cycle in which the rail is off is not a boundary. Let ``S`` be the number of phases
assigned to the rail and ``step(N) = (P * recip(N)) >> 16`` with the constant table
``recip(N) = floor(65536 / N)`` for ``N`` from 1 to 12. The rail's sample events are the cycles
in which the master counter equals ``k * step(S)`` for ``k`` from 0 to ``S - 1``, and
``o_vadc_start`` pulses in the cycle after each. ``S`` cannot change while the rail is on.
Shedding, adding and isolating phases leave the grid alone.

Voltage trim
~~~~~~~~~~~~

An accepted raw code ``c`` of rail ``r`` becomes the trimmed sample

``v = clamp(((c - VOFFSET) * VGAIN + 8192) >>> 14, 0, 4095)``

with ``VOFFSET`` and ``VGAIN`` from the rail's active ``VTRIM`` in the cycle of the strobe. Every comparison with OV, UV and
release codes, the compensator and the telemetry use ``v``.

Compensator arithmetic
~~~~~~~~~~~~~~~~~~~~~~

The reference model must reproduce the following bit for bit. ``sat16``, ``sat24`` and ``sat32``
saturate to the signed 16, 24 and 32-bit ranges, ``>>>`` is an arithmetic shift and
``round20(x) = sat32((x + 2^19) >>> 20)``. ``DMIN`` and ``DMAX`` come from ``DUTY_LIMIT``, we write
``lo = DMIN << 14`` and ``hi = DMAX << 14``, and the limits are crossed when ``DMIN`` is above
``DMAX``.

1. Error: ``e[n] = sat16(T - D - v[n])``. ``T`` is the integer part of the slewed target and
   ``D`` the droop, both taken in the cycle the trimmed sample is handed to the compensator (4
   cycles after ``i_vadc_valid``) and held with it. The filter sees the normalized error
   ``e'[n] = sat24((e[n] * G(Nd) + 8) >>> 4)``, which has eight fraction bits. ``Nd`` is the rail's
   driving count (its phases in the active or shedding state) in the hand-over cycle, held with the
   sample, and ``G`` is the table below. ``Nd = 0`` counts as 1, so ``Nd = 0`` and ``Nd = 1`` have
   the same gain. Output ``n`` is at a change of gain when ``G(Nd)`` of its sample differs from
   that of the output before it (the last update that started, a sample replaced in the hold being
   no output). The first output after the rail begins to accept samples is never at a change, and
   its gain is the one the next output compares with. At a change the output error is
   ``f[n] = sat24((e[n] * G_prev + 8) >>> 4)``, with ``G_prev`` the gain of the output before, and
   otherwise ``f[n] = e'[n]``.
2. Droop: ``D = min((R_LL * max(I_rail, 0)) >> 16, 4095)`` with ``I_rail`` the rail current of a
   boundary and ``R_LL`` the ``DROOP`` active when that current arrives. Each rail current arrives
   with its valley flag ``V`` (see `Captures`_). A sample handed over 8 or more cycles after a
   boundary takes the ``D`` and ``V`` of that boundary, an earlier one those of the boundary
   before. From the first cycle of a soft start ``D`` and ``V`` are 0 until a sample takes them
   from a boundary after that cycle.
3. Products: each coefficient ``c`` multiplies a 32-bit operand. Error terms use ``e' << 8``,
   which for a whole number of codes is the error shifted left by 16, and output terms use the
   history value ``y``. A product is ``round20(c * operand)``.
4. Partial sum: ``p[n] = 0`` and then, saturating after every addition, add the products of
   ``b1 e'[n-1]``, ``b2 e'[n-2]``, ``b3 e'[n-3]``, ``a2 y[n-2]``, ``a3 y[n-3]`` and
   ``a1 y[n-1]`` in that order, each term as the history holds it after steps 6 and 7. The first
   output of a soft start is the exception, with ``p[0] = Y0`` (see `Soft-start preset`_).
5. Output: ``u[n] = sat32(p[n] + round20(b0 * (f[n] << 8)))``. At a change of gain the output
   is thus formed wholly at the old gain, the one its partial sum was built with.
6. History: the first of the following rules that applies gives the output ``y[n]`` and the error
   that enter the history.

   * With crossed limits ``y[n] = hi``, and ``e'[n]`` enters.
   * An output is pinned when ``u[n] > hi`` and ``f[n] > 0``, and either its sample was handed
     over in soft start or the rail is pinning. Then ``y[n] = hi``, and ``e'[n]`` enters.
   * An output is frozen when ``u[n] < lo`` and ``f[n] < 0``, or ``u[n] > hi`` and ``f[n] > 0``.
     Then ``y[n] = p[n]``, and 0 enters in place of ``e'[n]``.
   * Otherwise ``y[n] = u[n]`` without a clamp, and ``e'[n]`` enters.

   The rail starts pinning at a pinned output, or at an output with crossed limits and
   ``f[n] > 0``, and stops at the next output with ``f[n] <= 0`` and ``u[n] <= hi``, in soft start
   and in run. Outputs in between that are not pinned take the other rules. The rail is not
   pinning whenever it does not accept samples.

7. Rescale: at a change of gain the history is rescaled after step 6 with the level ``R`` of
   step 8 and the ratio ``r = r(N'_prev, N'_n)`` from the table below, where ``N' = max(Nd, 1)``
   and ``N'_prev`` is that of the output before. The history errors ``e'[n-1]`` and ``e'[n-2]``
   become ``sat24((e' * r + 2048) >>> 12)``. The history outputs ``y[n]``, ``y[n-1]`` and
   ``y[n-2]`` become ``sat32(R + (((y - R) * r + 2048) >>> 12))``, with ``y - R`` taken in 33 bits
   and the product exact, so the saturation at the end is the only one. Every history value is
   rescaled, including a ``Y0`` that stands for one of them (see `Soft-start preset`_) and the
   ``hi`` that crossed limits enter. The rescaled values replace the old ones, so output
   ``n + 1`` and later outputs use them too. The error that step 6 entered for output ``n`` is
   already at the new gain, or 0, and is not rescaled.
8. Level: when the ``VIN_GAIN`` latched with the sample of output ``n`` is legal (6711 to 29826,
   see `Soft-start preset`_), ``R = ((max(T - D, 0) * VIN_GAIN) >> 12) << 14`` with the ``T`` and
   ``D`` of its error. There is no clamp, and the duty before the shift is at most 29818.
   Otherwise ``R = A << 4``, with ``A`` the duty average after the duty of output ``n - 1``.
   ``A`` is unsigned 26 bits, a duty times 1024. The first output of a soft start loads it with
   ``d0 << 10`` (see `Soft-start preset`_). A duty counts when the limits are not crossed,
   ``lo <= u[n] <= hi`` and ``b[n] = 0``, so that the traced duty is the filter's own output. A
   duty that counts, ``d[0]`` included, updates the average as
   ``A = A + (((d[n] << 10) - A) >>> 8)`` when its ``V`` is 1 or when the rail has no record of
   a load yet. The record is set by a duty that counts from a sample handed over in run with
   ``V = 1`` and ``|e[n]| <= 16``, after its own update of ``A``. Otherwise ``A`` is
   unchanged. Whenever the rail does not accept samples, ``A``, the record of such a duty, the
   gain of the output before, the hold and any update in flight are cleared, so every duty of a
   soft start that counts updates ``A``.
9. Boost: with ``BOOST`` enabled and ``|e[n]| > THR``,
   ``b[n] = sign(e[n]) * ((|e[n]| - THR) << SHIFT)``, otherwise 0. Boost uses the raw error.
10. Duty: ``d[n] = min(max((c[n] >>> 14) + b[n], DMIN), DMAX)`` with the clamped output
    ``c[n] = min(max(u[n], lo), hi)``, which is ``hi`` with crossed limits. This is the traced
    value. It never leaves ``DMIN`` to ``DMAX``, and for a given ``u[n]`` it is the same whatever
    step 6 puts into the history.
11. On-time: ``t[n] = (d[n] * P) >> 12``, 15 bits.

The gain ``G(N) = round(4096 * 12 / N)`` is unsigned with 12 fraction bits.

====  =====  =====  =====  =====  ====  ====  ====  ====  ====  ====  ====  ====
N     1      2      3      4      5     6     7     8     9     10    11    12
G     49152  24576  16384  12288  9830  8192  7022  6144  5461  4915  4468  4096
====  =====  =====  =====  =====  ====  ====  ====  ====  ====  ====  ====  ====

The ratio ``r(N_prev, N_new) = round(4096 * N_prev / N_new)`` lies between 341 and 49152. Rows are
``N_prev`` and columns ``N_new``, and the diagonal is never used.

==  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
\   1      2      3      4      5      6      7      8      9      10     11     12
==  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
1   4096   2048   1365   1024   819    683    585    512    455    410    372    341
2   8192   4096   2731   2048   1638   1365   1170   1024   910    819    745    683
3   12288  6144   4096   3072   2458   2048   1755   1536   1365   1229   1117   1024
4   16384  8192   5461   4096   3277   2731   2341   2048   1820   1638   1489   1365
5   20480  10240  6827   5120   4096   3413   2926   2560   2276   2048   1862   1707
6   24576  12288  8192   6144   4915   4096   3511   3072   2731   2458   2234   2048
7   28672  14336  9557   7168   5734   4779   4096   3584   3186   2867   2607   2389
8   32768  16384  10923  8192   6554   5461   4681   4096   3641   3277   2979   2731
9   36864  18432  12288  9216   7373   6144   5266   4608   4096   3686   3351   3072
10  40960  20480  13653  10240  8192   6827   5851   5120   4551   4096   3724   3413
11  45056  22528  15019  11264  9011   7509   6437   5632   5006   4506   4096   3755
12  49152  24576  16384  12288  9830   8192   7022   6144   5461   4915   4468   4096
==  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

The loop gain from duty to output grows with the number of phases that drive, so we scale the
error down by the same factor. At ``Nd = 12`` the gain is 1.0 and ``e'`` is ``e`` with a zero
fraction, and the coefficients of both builds are designed as for a twelve-phase plant. The
rounding of the scaled error is at most 1/512 of a code. For example, at ``Nd = 5`` an error of
7 codes gives ``e' = (7 * 9830 + 8) >>> 4 = 4301``, which is 16.80 codes.

The normalized error saturates only at one or two driving phases, at ``Nd = 1`` beyond 2730 codes
of error and at ``Nd = 2`` below -5461 codes. For example, at ``Nd = 1`` an error of 2730 codes
gives ``e' = 8386560`` (32760 codes), and one of 2731 saturates at 8388607. A positive error that
large needs a target above 1.365 V. Where the error is that large, ``f[n]`` and ``e'[n]`` of a
change to or from such a count saturate differently (from twelve phases to one, with
``r = 49152``, ``f[n]`` is exact and ``e'[n]`` is not), so the output at the change and the
history it leaves no longer agree. This is a limit of the design.

When ``Nd`` changes, we rescale the history so that the filter carries on as if the new gain had
always been in use. The recursion is linear, so an error history scaled by ``r`` together with an
output history scaled by ``r`` about a level ``R`` still satisfies it when ``a1 + a2 + a3 = 2^20``
(a pole at z = 1). The next partial sum then becomes ``R + r (p - R)`` within rounding, the filter
sees no step of ``e'`` to answer, and the rail's drive (``Nd`` times the duty above ``R``) is the
same before and after the change. Every coefficient set of the project has this sum. It is a
property of the sets, which the controller does not check, and with a set that lacks it every
change of gain leaves a small step. We carry the eight fraction bits in ``e'`` because with whole
codes the rescaled history and the new error could differ by up to half a code per term. The pole
at z = 1 keeps such a difference, so a load that makes the rail shed and add a phase every few
samples would walk the duty.

``R`` is the duty that holds ``T - D`` with no load, the preset formula with ``max(T - D, 0)`` in
place of ``v``. The duty that holds a load on ``Nd`` phases lies above it by the drop across each
phase, and that drop scales with the current per phase, so a rescale about ``R`` moves the history
to where the new count carries the same load. Without a legal ``VIN_GAIN`` the controller has no
input voltage, and ``R`` falls back to an average of the traced duties that count (step 8), with a
time constant of 256 of them. At a steady load that level lies above the no-load duty by the drop
at that load.

Once the rail has a record of a load, the average learns only from counted duties of samples with
``V = 1``. At light load the inductor current turns negative before each rise, so the high side's
body diode conducts in the dead time before the rise and every pulse delivers more than its width.
The loop then settles at a traced duty below the no-load duty, and an average of it would start
added phases too low at a fast add. A valley flag of 1 says that every driving phase pulsed in its
latest period and kept a clearly positive current before its rise, so an average of such samples
keeps the level of the last loaded stretch through light load.
A duty held at ``DMIN`` or ``DMAX`` (a load release frozen at ``DMIN``, say) or raised by boost is
not the filter's answer, so it is left out. The ramp of a soft start draws a charging current that
can set ``V`` with no load at all, and the output can still lag the target for a while after run
begins, so only a run sample whose error is at most 16 codes (8 mV) sets the record. Until then the
average follows every duty that counts. A rail that has not carried a load in run since it started
therefore has no better level than its light-load duty, and a fast add after a start into light
load without a legal ``VIN_GAIN`` still starts its phases low. The margin of a quarter of the
ripple also sets how much load it takes to set ``V``. With the project's 150 nH phases at 0.8 V
from 12 V a phase needs about 1.9 A at 2 MHz, 3.7 A at 1 MHz and 9.3 A at 400 kHz, so at the lower
frequencies a rail whose phases carry less than that keeps following its duty.
The average also weights the duties by sample rather than by the pulse edges that apply them, so
with fewer driving phases than samples per period it differs a little from the applied duty.

The output at a change is formed with ``f[n]``, because its partial sum was built at the old gain.
Its duty is therefore the one the old count would need, and for that one sample it drives the new
count. This is intended. It lasts one sample, and from the next output on the rescaled history
takes over.

For example, one phase carries 40 A at 2 MHz with the samples 30 to 41 codes low, and a fast add
brings in four phases. ``VIN_GAIN`` is 11185 for 12 V and ``T - D`` is 1600 codes, so
``R = (1600 * 11185) >> 12 = 4369`` duty LSB (0.8 V over 12 V), shifted left by 14. At
``G = 49152`` the history holds ``e'[n-2] = 92160`` and ``e'[n-1] = 110592`` (360 and 432 codes).
The sample of the change is 41 codes low with ``Nd = 4``, so output ``n`` is formed with
``f[n] = 125952`` (492 codes) while ``e'[n] = 31488`` (123 codes) enters the history. The ratio
is ``r(1, 4) = 1024``, and the two older errors become 23040 and 27648 (90 and 108 codes), the
values four phases would have given. Say the history outputs are the duties 5300, 5200 and 5100
(``y[n]`` to ``y[n-2]``, each shifted left by 14), which lie 931, 831 and 731 above ``R``. They
become 4601.75, 4576.75 and 4551.75, so each of the four phases carries 232.75, 207.75 and 182.75
above ``R``, a quarter of what the single phase carried. The outputs after the add go on from
there, with no error step for the filter to answer.

At a duty limit the history must neither wind up nor be cut. A clamp breaks the recursion,
because the part of the filter's answer that it cut is missing while the part that follows is
not, and the poles near 1 integrate the difference. In run we therefore freeze an output that
lies beyond a limit in the direction of its error. It enters the history as its partial sum with
an error of 0, which is exactly the history of a filter whose input was 0 at that sample, so the
history holds still until the error turns. An output beyond a limit whose error points back
inside enters unclamped, so the history can lie below ``DMIN`` or above ``DMAX`` for a while. The
traced duty always comes from the clamped output.

For example, two phases carry 60 A with ``DMIN = 0`` and a ``b0`` of 4231252, and the load is
released. A few samples later one reads 1660 against a target of 1600 with droop off, so
``e = -60`` and ``f = e' = -92160`` (-360 codes) at ``G = 24576``. The ``b0`` product is
-95203170 (about -5811 duty LSB), and with, say, ``p[n] = 4600 << 14 = 75366400`` the output is
``u[n] = -19836770``, below ``lo`` with a negative error. The output is frozen, so the traced duty
is 0 with boost off, ``y[n] = 75366400`` and an error of 0 enter the history, and the next partial
sum is the one a zero error would have left. Until the error turns, the duty follows only the
``b0`` term of each new sample and the history stays near the level that held the load. A clamp at
0 would have kept only the part of the answer above 0, and the poles would then have carried the
history up while the output was still high.

A soft start freezes at ``DMIN`` in the same way, a ramp down from a pre-charge included. A clamp
would cut the filter's answer whenever the output overtakes the ramp, and the poles would then
carry the history up while the output is still above the target. A ramp down with the preset off
therefore keeps its history at ``DMIN`` with duty 0 until the output comes down to the target. A
load draws it down, and with no load the sink periods of a descending rail do (see `Dead time and
timing limits`_).

Above ``DMAX`` a soft start pins instead of freezing. The target of a soft start keeps rising, so
a ``DMAX`` that holds the output back is a limit that lasts rather than a transient, and a frozen
history would keep the level of the first sample it held back, far below the duty applied, with
zeros in place of the error. Lifting the limit would then make the filter answer the whole error as
a step from that level. A pinned output keeps ``y = hi`` and the real error in the history. With
the same error ``E`` in every error term the next partial sum is about
``hi + (b1 + b2 + b3) * E`` and the output about ``hi + (b0 + b1 + b2 + b3) * E``, above ``hi`` by
only the integral term, so the history stays at the duty applied. When the limit is lifted, the
filter adds its integral part to ``hi`` rather than answering a step. The rail stays pinning until
the error turns, in run too, because the end of the ramp alone pulls a few outputs below ``hi``
(the filter's answer to the change of slope), and a freeze after them would capture a partial sum
built from the pinned error terms, far below ``DMIN``. For the same reason a single sample read at
the target does not end it while the output still lies above ``DMAX``, and crossed limits, which
enter ``hi`` with the error as a pin does, start it. An excursion above ``DMAX`` that begins in run
while the rail is not pinning freezes, so a load step, which lifts ``u`` above ``hi`` through the
``b0`` term, is not cut.

A pin moves only ``y[n]``. When the older outputs lie above ``hi`` (after a commit that lowers
``DMAX`` while pinning, or a rescale while pinning that spreads the history), the cut reaches the
a-terms, and because ``a1 + a2 + a3 = 2^20`` the history settles lower by about
``1 / (1 + a2 + 2 * a3)`` times the cut, about six times with the project's sets, until the
positive error brings it back. A ``DMAX`` committed in run below the duty of a loaded rail is an
excursion that begins in run, so it freezes, and lifting that limit later makes the filter answer
the whole error as a step from the frozen level. Both are limits of the design.

The limits ``DMIN`` and ``DMAX``, the boost settings, ``Nd``, ``V``, ``VIN_GAIN`` (the active
``FEEDFORWARD`` field in the hand-over cycle) and whether the rail is in soft start are latched
with the sample together with ``T`` and ``D``. A held sample uses all of them as they were at its
hand-over. A ``DUTY_LIMIT`` commit therefore acts from the first sample handed over once it is
active, and it does not move a history that already lies outside the new limits. An update still
in flight when the rail leaves soft start or run, or protection leaves normal, is abandoned and
produces no duty, and the on-time is 0 from the next cycle. A duty due in the first cycle in which
the rail no longer accepts samples is still traced.

With ``e'`` in codes, the filter is ``u = b0 e'[n] + b1 e'[n-1] + b2 e'[n-2] + b3 e'[n-3] + a1 y[n-1] + a2 y[n-2] + a3 y[n-3]``.
For SciPy this is ``b = [b0, b1, b2, b3]`` and ``a = [1, -a1, -a2, -a3]``.

All seven coefficients of one output come from the same bank, the bank that was active when
that output's partial sum started. The partial sum of output ``n`` starts in the cycle sample
``n - 1`` starts its update (the cycle its trimmed sample is handed over, or later if it was
held), so the first sample after a commit still uses the old bank and the one after it the new.
The first output after soft start uses the bank active at the start. Its partial sum and the
history it leaves are set by the preset below.

Soft-start preset
~~~~~~~~~~~~~~~~~

A filter started from zero gives a first duty near 0, far below ``Vout / Vin``, and a loaded
output sags until the integrator winds up. We therefore start the filter at the duty that holds
the measured output. The preset comes from the first sample that the compensator takes in the
soft start, the one handed over in cycle ``h`` (see `Slewing`_). That sample is never held,
because the rail is free when soft start begins. Let ``v`` be its trimmed code, ``VIN_GAIN`` the
active ``FEEDFORWARD`` field in cycle ``h`` (0 when it lies outside 6711 to 29826, see below), and
``DMIN`` and ``DMAX`` the limits latched with the sample. Then

``d0 = min(max((v * VIN_GAIN) >> 12, DMIN), DMAX)`` and ``Y0 = d0 << 14``.

* Output 0 has the partial sum ``p[0] = Y0`` and no a-terms, so
  ``u[0] = sat32(Y0 + round20(b0 * (e'[0] << 8)))``, and steps 6 to 11 follow as usual. The
  model takes ``p[0] = Y0`` as it stands, because the three rounded a-products can add up to one
  LSB less.
* The history starts as ``y[-1] = y[-2] = y[-3] = Y0`` with ``e'[-1] = e'[-2] = e'[-3] = 0``.
  Output 1 therefore adds the products of ``a2 Y0`` and ``a3 Y0`` (the products of the zero errors
  are 0), output 2 adds that of ``a3 Y0``, and from output 3 on every history term is a computed
  output. ``Y0`` in the history is rescaled like any history value, so a change of gain at
  output 1 rescales the ``Y0`` that stands for ``y[-1]``, and output 2 adds the product of ``a3``
  and the rescaled value.

``VIN_GAIN = 0`` turns the preset off, and then ``d0 = DMIN`` (``DMAX`` with crossed limits). With ``VIN_GAIN = 0`` and
``DMIN = 0`` the partial sum and the history start at zero, so the first output is
``round20(b0 * (e'[0] << 8))`` after saturation. With ``DMIN`` above 0
the history and the average start at ``DMIN``, which holds an integrating filter at ``DMIN`` when
the error is zero.

Software writes ``VIN_GAIN = round(134217.728 / Vin)``, with ``Vin`` the power stages' input
voltage in volts, so that ``(v * VIN_GAIN) >> 12`` is ``v * 0.5 mV / Vin`` as a 0.16 duty. The
legal values are 6711 to 29826, an input of 20 V down to 4.5 V. Any other value acts as 0 for the
preset, for the level of a rescale (step 8) and for the low side (see `Soft-start release`_) and
still reads back as written, so a value written in volts (12, say) leaves the start exactly as
with the preset off. The controller does not sense ``Vin``, so the setting is open loop and must
be within 10% of the stage input voltage. A setting that is too high can trip OV. One that is too low pulls a
pre-charge down during soft start, where UV is masked, and nothing detects it.

For example, at 12 V ``VIN_GAIN = 11185``. A first sample of 1440 (0.72 V) gives ``(1440 * 11185) >> 12 = 3932``,
so with ``DMIN = 0`` and the reset ``DMAX`` we get ``d0 = 3932`` and ``Y0 = 64421888``, and with
``e[0] = 0`` and boost off the first traced duty is 3932.

Each rail forms ``v * VIN_GAIN``, and ``(T - D) * VIN_GAIN`` for the level at every later update,
in a multiplier of its own, outside the shared MAC, so a soft start never moves the other rail's
slot and the first duty keeps the latency given in `Duty trace`_.

The preset uses the ``VIN_GAIN`` active in cycle ``h``. A commit is seen in the cycle after its
boundary, so a commit whose boundary is in cycle ``h - 1`` or earlier is used, and one whose
boundary is in cycle ``h`` or later acts at the next soft start.

A first sample above the effective OV code trips OV in its own hand-over cycle, so its update is
abandoned and no preset duty is produced. The preset is cleared with the rest of the history
whenever the rail stops accepting samples, and the next soft start presets from its own first
sample. For example, when a preset that is too high has tripped OV and no load discharges the
output, every hiccup restart trips OV again on its first sample, logs one OV record and drives no
high side.

The floating-point reference (SciPy ``lfilter``, whose state is that of the transposed direct
form II) starts a soft start from ``zi = [Y0, (a2 + a3) * Y0, a3 * Y0]``, in the reference's own
scale. Its output 0 is then ``Y0`` plus the ``b0`` term, and outputs 1 and 2 add ``(a2 + a3) * Y0``
and ``a3 * Y0`` as above, for any coefficient set.

Sample hold
~~~~~~~~~~~

An update starts in the cycle its trimmed sample is handed over (4 cycles after
``i_vadc_valid``) if the rail is free, and otherwise in the first cycle the rail is free again.
Rail ``r`` owns the cycles in which the low bit of ``TIME`` equals ``r``. The rail is busy for the
16 cycles after an update starts in one of its own cycles and for the 15 cycles after one that
starts in another cycle. A sample that arrives while its rail is busy waits in a one-deep hold register
and starts as soon as the rail is free, still within the 40-cycle bound. A sample that arrives
while one is held replaces it. The replaced sample produces no duty and increments the rail's
saturating ``OVERRUN`` counter. A sample handed over in the cycle a held sample starts takes the
hold and counts no overrun.

Period and on-time
~~~~~~~~~~~~~~~~~~

When a commit changes ``P``, the held duty is multiplied by the new ``P`` at the boundary where
it takes effect, so every period that starts with the new length uses an on-time that matches it.

Modulators
----------

Pulse placement
~~~~~~~~~~~~~~~

Each running phase has its own counter ``c`` from 0 to ``L - 1``, where ``L`` is the length of its
present period, normally ``P``. At the start of each period the phase takes its width from the
rail's on-time ``t`` plus its share trim ``s`` (both with four fraction bits):

* ``x = clamp(t + s, 0, 2^15 - 1)``, integer part ``w = x >> 4``, fraction ``f = x & 15``;
* dither: with a per-phase four-bit period index ``k``, ``w`` grows by one when
  ``bitrev4(k) < f``, so exactly ``f`` of every 16 consecutive periods are one count longer.
  ``k`` is 0 in the first period after the phase starts running and steps by one, modulo 16, at
  every later period start;
* skip: if ``w`` is below ``SKIP`` the period has no pulse;
* light load: if ``w`` is at least ``SKIP`` and below ``MIN_ON``, the period has a pulse of
  ``MIN_ON`` counts or none, so that the phase's high time averages ``w`` over many periods. Each
  phase keeps a light-load count ``a``. When phase ``p`` starts running, ``a`` starts at
  ``(bitrev4(p) * MIN_ON) >> 4``, formed with the ``MIN_ON`` of the second cycle before its first
  count (0 when that cycle is a reset cycle), so that phases that start together skip different
  periods. At the start of such a period the phase forms ``a + w``. When that is at least ``MIN_ON``
  the period pulses and ``a`` becomes ``min(a + w - MIN_ON, MIN_ON - 1)``, and otherwise the period
  has no pulse and ``a`` becomes ``a + w``. A period with any other width leaves ``a`` unchanged.
  The ``min`` acts only after a commit has lowered ``MIN_ON`` below a count already reached;
* limits: in a period that pulses, ``w = min(max(w, MIN_ON), L - MIN_OFF, 2 * (h - DEAD - 1))`` with
  ``h = L >> 1``, where the last term lets the low side turn off for the rise inside the period.

For example, take ``MIN_ON = 16`` and ``w = 10`` on phases 0 and 1, which start running together.
Phase 0 starts at ``a = 0``, and its periods go skip, pulse, skip, pulse, pulse, skip, pulse,
pulse, while ``a`` runs 10, 4, 14, 8, 2, 12, 6, 0. Phase 1 starts at ``a = (8 * 16) >> 4 = 8``,
and its periods go pulse, skip, pulse, pulse, skip, pulse, skip, pulse, while ``a`` runs 2, 12, 6,
0, 10, 4, 14, 8. Each phase carries 16 counts in five of every eight periods, an average of 10,
and no period is skipped by both. At light load each pulse still adds the dead time before its
rise through the high side's body diode, but the delivered high time now grows with ``w`` through
the whole band.

With ``h = L >> 1``, the high side turns on when ``c`` reaches ``h - ceil(w / 2)`` and off when ``c``
reaches ``h + floor(w / 2)``, so a pulse is exactly ``w`` counts long. A new duty that arrives
during a period recomputes ``w`` (with the same ``k``) and moves whichever edges are still ahead.
When a wider pulse moves a rise whose low side has not yet turned off to a count already passed,
the low side turns off at once and the rise follows ``DEAD`` cycles later, as long as it stays in
the first half of the period. A fall moved to a count already passed ends the pulse at once.
The share trim, the skip decision and the light-load decision are taken at the period start and
hold for the period. A duty that rises during a skipped period therefore releases no pulse before
the next period start, and a period that started with a pulse keeps it, at least ``MIN_ON`` wide,
when the duty falls into the light-load band or below ``SKIP``. The count follows the decision,
so a pulse that an overcurrent or a fault removes still counts as given. Two cases decide again
in mid-period. A width of 0 (possible only with ``MIN_ON = 0``) skips at once and leaves ``a`` as
it is. A period that takes a new ``P`` decides again in its first two counts, and the period
moved onto a new ``P`` at the boundary (see `Interleaving`_) decides again until the on-time of
the new ``P`` has reached it. Both decisions on a new ``P`` start over from the count ``a`` had at
the period start, so ``a`` moves once per period, by the period's last decision. Each edge happens
at most once per period, so a period has at most one pulse.
Overcurrent cuts at most one pulse per period and counts at most one event per period, and an
overcurrent detected in the last cycle of a period acts on the next one. Each raw
code is compared in its strobe cycle against the phase's state in that cycle.

Dead time and timing limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every change between high and low passes through off for exactly ``DEAD`` cycles. The low side
turns off ``DEAD`` cycles before the rising edge, and turns on ``DEAD`` cycles after the falling
edge. The rising edge, once the low side has turned off for it, is fixed. The high time of a
pulse is never shorter than ``MIN_ON`` unless a fault forces the phase off or low, and the time
from a falling edge to the next rising edge is never shorter than ``MIN_OFF``. Where the
placement rule would give a shorter off-time (after a commit raises ``MIN_OFF``, say), the rise
waits and the width is kept. The one exception is a pulse at the largest width next to a period
whose length differs during re-interleaving, which can come out 1 or 2 counts short so that
``MIN_OFF`` holds.

In a skipped period the phase holds low. When the rail's ``DIODE_EMU`` bit is set it is off
instead, from the second cycle of the period.

A soft start that ramps up must not discharge an output that is already charged, so it turns no low
side on while that charge is there. A period is a soft-start period when its rail is rising (see
`Slewing`_) in the cycle before its first count (``c = 0``). This is the same cycle that decides
whether the period drives at all, so a period never changes mode in its middle, and a period whose
deciding cycle is the first one in which the rail is no longer rising is a normal period. In a
soft-start period the pulse is placed as above, but the phase is off between pulses and through a
skipped period, whatever ``DIODE_EMU`` says. Periods that start in run, in a soft start whose low
side is released (see `Soft-start release`_), or in a soft start that slews the target down after a
pre-charge above it, are normal, so with the preset on the loop sinks current as ``T`` falls. Dead time and
the minimum times hold in every period, and the OV crowbar still drives the low side (see
`Output priority`_).

A rail that is descending (see `Slewing`_) has its output above the target, and at light load its
periods are mostly skipped. A skipped period that holds the low side on for a whole period builds
negative current without bound while the frozen compensator history holds the duty at 0, and a
phase that has not pulsed drives no low side at all, so an unloaded output above its target would
never come down. Such a rail therefore sinks a bounded charge in each skipped period. A period is
a sink period when its rail is descending and not rising in the cycle before its first count. This
is the same cycle that decides a soft-start period, so a period never changes mode in its middle,
and a rail that is rising keeps its soft-start periods whatever the descending level says. A sink
period that pulses is a normal period.

In a sink period without a pulse (skipped below ``SKIP`` or by the light-load count), a phase that
would otherwise be off through the period, because it has not pulsed since it started running or
because ``DIODE_EMU`` is set, drives its low side from the period's first count until count
``h = L >> 1`` and is off from ``h`` to the period end. When a pulse of the previous period ends
in the first counts, the low side turns on ``DEAD`` cycles after its fall instead. A phase that
would hold low through a skipped period holds low as before. Whether a sink period pulses is
taken from the skip and light-load decisions of its deciding cycle. A skipped sink period is not
moved onto a new ``P`` at the boundary (see `Interleaving`_) and does not decide again on one (see
`Pulse placement`_), so it keeps its length and its skip, and ``a`` stays as its deciding cycle set
it. A sink period that pulses keeps a normal low side even when a later decision removes its
pulse.

With a 150 nH inductor, a sink period makes the current of a phase at most
``Vout * h / (600 MHz * 150 nH)`` more negative, which at 0.85 V is about 1.4 A, 2.8 A and 7.1 A
per phase at 2 MHz, 1 MHz and 400 kHz. From count ``h`` the current flows back to the input through
the high side's body diode and reaches zero within about 7% of ``h`` at 12 V, so every sink period
ends with no current and the next one starts from zero.

Interleaving
~~~~~~~~~~~~

The ``N`` active phases of a rail take slots 0 to ``N - 1`` in order of phase index. Slot ``k``
has the offset ``k * step(N)``. A phase is aligned when its counter starts at 0 in the cycle the
master counter equals its offset. At the start of each of its periods, a phase measures how late
its start is against its offset, ``d`` counts taken in ``[-P/2, P/2)``. A late phase (``d > 0``)
shortens that period by ``d`` and an early one lengthens it by ``-d``, limited to ``P >> 2``
either way. For example, with ``P = 600`` a start exactly 300 counts late counts as 300 early and
gives a 750-count period. A phase is therefore aligned again at most two periods after ``N``
changes, with one pulse in every period. The offsets follow a change of ``N`` 5 cycles late, so
a phase whose period starts within 5 cycles of the change still measures against its old offset
and begins to move one period later.

A change of ``P`` committed at a boundary does not end any phase's period early. A phase that is
inside a period with the old ``P`` at the boundary finishes that period with the old length and
the last on-time it had before the boundary, and takes the new ``P`` and the new on-time at its
own next period start. The commit is seen in the cycle after the boundary, so the period that
starts at the boundary itself (slot 0) has not begun its pulse yet and runs with the new ``P`` and
the new on-time. A skipped sink period (see `Dead time and timing limits`_) is the exception,
because its low side has already begun, and it finishes with the old length like the others.
From there each phase moves to its new offset by the rule above. A second commit
that changes ``P`` waits until every phase of the rail has started a period with the present
``P``.

Output priority
~~~~~~~~~~~~~~~

==========  ========================================  ==========================================
Priority    Condition                                 Outputs
==========  ========================================  ==========================================
1           phase isolated                            PWM off, enable low one cycle later
2           rail OV crowbar                           low, for phases whose enable is high
3           rail off, fault or phase not driving      off, enable as the phase state says
4           normal modulation                         high, low and off as above
==========  ========================================  ==========================================

The crowbar never raises a stage enable.

A phase pulses only in periods that started while its rail was in soft start or run with
protection normal. When a rail leaves a fault with its phases still running, their first pulses
therefore come in the next period, and no pulse starts cut short.

Rail sequencing
---------------

================  ==========================================================================
State             Behaviour
================  ==========================================================================
OFF               master counter held, no requests, phases off with enables low
SOFT_START        target waits for the first sample, then slews from it to ``VTARGET``, UV masked
RUN               target slews to each committed ``VTARGET``
FAULT             prot state crowbar, hiccup or latched in the cycle before, compensator
                  history cleared
================  ==========================================================================

Setting ``EN`` moves an off rail to soft start, which enters run once the slewed target, loaded
from the first sample, equals the committed target (see `Slewing`_). Clearing ``EN`` moves the
rail to off at once from any state, and one cycle later the protection state returns to normal
and the hiccup retry count and effective OV/UV window are cleared. A rail fault moves the rail to
FAULT. A hiccup restart or a fault clear of a latched rail with ``EN`` set starts a new soft
start. The rail state changes one cycle after the protection state. In the first cycle of a fault
``STATUS`` shows soft start or run with the new protection state, and in the first cycle after a
hiccup restart or a fault clear it shows fault with protection normal.

Slewing
~~~~~~~

The slewed target ``T`` is 12.16. In each cycle of run it moves toward the committed target by
``SLEW_RATE`` (0.16 codes per cycle) and stops on it exactly. A rate of 0 jumps in one cycle.
``T`` is 0 while the rail is off or in fault. ``STATUS.SLEW_DONE`` is high while ``T`` equals the
committed target, and ``SLEW_VALUE`` shows the integer part of ``T``.

Soft start begins its ramp at the output's present voltage. From the first cycle of soft start
``T`` reads 0 and does not move until the hand-over cycle ``h`` of the first trimmed sample that
the compensator takes in this soft start, that is, the first sample handed over while the rail
is in soft start with protection normal. In cycle ``h`` the target is that sample's trimmed code
``v`` with fraction 0, and the sample's error is formed against it, so
``e[0] = sat16(v - D - v) = -D`` (normally 0, because ``D`` is 0 until the rail current of the
first boundary in the soft start arrives).
From then on ``T`` moves one step per cycle as in run, so in cycle ``h + k`` it is ``v`` moved
``k`` steps toward the committed target, up or down. For example, with ``v = 1000``,
``VTARGET = 1600`` and ``SLEW_RATE = 0x0100``, ``T`` reads 1000 in cycle ``h`` and 1001 in cycle
``h + 256``. A commit of ``VTARGET`` or ``SLEW`` during the wait or the ramp acts as in run.

The rail enters run in the cycle after the first cycle from ``h + 1`` on in which ``T`` equals the
committed target, and never during the wait, so a rail with ``VTARGET = 0`` also waits for its
first sample. A pre-charge above the target therefore slews down in soft start, and one above
the OV code trips OV on the first sample.

The rail is rising in every cycle of soft start before ``h``, and in every cycle of soft start
from ``h`` on in which ``T`` is below the committed target, as long as its low side is not
released and its active ``VIN_GAIN`` acts as 0 (see `Soft-start release`_). The modulators read this level at each period start.

The rail is descending from the hand-over cycle ``h`` of the first sample that the compensator
takes in a soft start, when that sample's trimmed code lies above the active ``VTARGET``, until
the hand-over cycle ``h_e`` of the first later sample taken by the compensator whose trimmed code
is at or below the active ``VTARGET``. Cycle ``h_e`` itself is no longer descending. The level can
last into run. The rail is never descending while it does not accept samples (rail off or in
fault, or protection not normal), so every soft start, a hiccup restart included, decides afresh.
The level does not depend on ``FEEDFORWARD``, ``SLEW``, ``DIODE_EMU`` or the soft-start release.

The modulators see a registered copy of this level. It is high in cycle ``c`` exactly when the rail
was descending in cycle ``c - 1`` and is in soft start or run in cycle ``c``, that is, in cycles
``h + 1`` to ``h_e``, and low from ``h_e + 1``. When the rail stops accepting samples before such a
sample, the copy is low from the cycle after the first cycle without acceptance. In the first cycle
of a rail fault it can still be high, but a period decided in that cycle does not drive (see
`Output priority`_). Like the rising level, it is read in the cycle before each period's first
count.

Every sample is compared with the ``VTARGET`` active in its own hand-over cycle. A commit is seen
in the cycle after its boundary, so a commit whose boundary is in cycle ``h - 1`` or earlier is
used by the first sample, and one whose boundary is in a sample's hand-over cycle or later acts
from the next sample's compare. A commit neither starts nor ends a descent by itself. When it
raises ``VTARGET`` to the output voltage or above, the next sample ends the descent, and when it
lowers ``VTARGET`` the descent lasts until a sample reaches the new value. Without a commit of
``VTARGET`` after cycle ``h``, ``T`` stays at or above ``VTARGET`` during a descent, so the rail is
never rising and descending in the same cycle. Cycle ``h`` is never both in any case, because
rising there needs the first sample below ``VTARGET`` and descending needs it above.

For example, with ``VTARGET = 1200`` and a pre-charge whose first sample reads 1400 (0.7 V) in
cycle ``h``, the copy is high from ``h + 1``. When the output has fallen and the first sample at or
below 1200 is handed over in cycle ``h_e``, the copy is low from ``h_e + 1``, whether the rail is
still in soft start or already in run. A first sample of 1200 or less gives no descent at all.

Soft-start release
~~~~~~~~~~~~~~~~~~

The low side is held off to keep a charge that is on the output. A soft start that begins
discharged has none to keep, so it is released and its phases switch as in run. Every sample that
the compensator takes in soft start is judged in its hand-over cycle ``h_n``. A sample whose
trimmed code is at or below 64 (32 mV) releases the low side from cycle ``h_n + 1`` to the end of
that soft start. The release is clear in every cycle outside soft start, so each soft start, a
hiccup restart included, begins held off. For example, a start from 0 V is released by its first
sample, while a pre-charge of 30% of 0.8 V with no load is never released and drives no low side
before run. The ramp itself is not changed by a release.

With the preset on there is no hold-off at all. A soft start is never rising in a cycle in which its
active ``VIN_GAIN`` is legal (6711 to 29826), so its periods are normal from the first one and each
phase switches synchronously from its first high-side pulse, as in run. No phase drives its low side
before that pulse outside a sink period (see `Power stages`_), and after it a skipped period holds
the phase low, or off with ``DIODE_EMU`` set, as in run. The preset duty matches ``v / Vin``, so a
synchronous phase neither pumps a lightly loaded output up through the body diode nor pulls a
charged output down. A commit that changes ``VIN_GAIN`` during a soft start changes the mode from
the next period start (see `Dead time and timing limits`_), and the preset of that soft start only
as given in `Soft-start preset`_.

With the preset off a pre-charged start keeps the hold-off, and its loop settles at the small
duty that a diode-mode phase needs. At run entry the phases switch synchronously with that duty,
so a no-load pre-charge is pulled down, by a few hundred millivolts at 0.72 V, until the loop
catches up. The preset is therefore the recommended setting for a rail that can start
pre-charged.

Commit
~~~~~~

Shadowed fields are written to shadow copies. Writing 1 to ``CTRL.COMMIT`` requests a commit.
For a rail that is off the shadow copies move to the active copies at the edge that completes the
write, so ``COMMIT_PENDING`` is never seen on an off rail, and ``EN`` and ``COMMIT`` written
together start the soft start with the new settings. For a rail that is on they move at the
rail's next period boundary, and a commit that changes the value of ``P`` also waits until every
phase of the rail that runs periods has started a period with the present ``P``. All fields of
the rail move in the same cycle.
``STATUS.COMMIT_PENDING`` is high from the request to the move. A write to any shadowed
register of the rail while its commit is pending is refused. Writing ``COMMIT`` again while one
is pending has no effect, and a pending commit is judged in the first access cycle of that write,
so a ``COMMIT`` write that completes in the cycle the pending commit moves starts no new one.

Coefficient banks
~~~~~~~~~~~~~~~~~

Each rail has two banks of seven coefficients. ``BANK.SELECT`` is a shadowed field and the bank
it names after a commit is the active bank. A swap takes effect at the first partial sum that
starts after the commit, and the old bank stays in use until the last duty computed from it has
been issued. ``STATUS.SWAP_DONE`` is low from a commit request that changes ``BANK.SELECT`` until no duty in
flight and no partial sum uses the old bank, and it is always low in the cycle after such a
commit. It rises in the cycle after the last duty from the old bank is traced. When the rail
stops accepting samples before that duty, it rises in the cycle after the first cycle in which
the rail no longer accepts samples, and when the rail does not accept samples in the cycle of the
commit (an off rail, say), two cycles after the commit. The active-bank bit changes in the same
cycle that ``COMMIT_PENDING`` falls. Every rise of ``SWAP_DONE`` raises the swap-done interrupt,
including after a bank change on a rail that is off.

Phase management
----------------

Every phase assigned to a rail is in one of the states off, waking, active, shedding or
isolated. The active count ``N`` of a rail counts its waking and active phases, and the driving
count ``Nd`` counts its active and shedding phases. Each rail has one update per cycle, which
decides every phase move of that cycle. The moves show in ``PH_STATUS`` and ``N`` from the next
cycle.

Soft start activates the lowest-indexed healthy assigned phases, ``min(PHASE_MAX, healthy)`` of
them, directly (no wake time). An added phase goes to waking, raises its enable, waits
``WAKE * 16`` cycles, becomes active and starts its first period at its own slot offset. A shed
active phase goes to shedding. It leaves ``N`` at once, completes the period it is in, including
its pulse, and then goes off with its enable low. A shed waking phase goes off at once, because
it has never driven. When the protection state goes to hiccup or latched, every phase of the rail
that is not isolated goes off in the next cycle, a shedding one included.

Adds
~~~~

Every add fills the rail up to a goal count. Healthy unused phases are added first, lowest index
first, and when none is left, shedding phases are taken back, lowest index first, until ``N``
reaches the goal or no candidate is left. A phase that is taken back returns to active if it is
still inside its last period and to waking otherwise. There are three goals:

* restore: whenever ``N`` is below ``PHASE_MIN`` in soft start or run with protection normal
  (after an isolation, say), the goal is ``PHASE_MIN``;
* sized add: the goal ``Nt`` the load calls for, after ``DEBOUNCE`` boundaries above the add
  level (see `Load decisions`_);
* fast add: the goal ``PHASE_MAX``, on a large error (see `Fast add`_).

When several apply in one update the largest goal is used, and no goal exceeds ``PHASE_MAX``.

Load decisions
~~~~~~~~~~~~~~

With ``AUTO`` set, every boundary whose update cycle finds the rail in run with protection normal
has a decision, made in that update cycle 2 cycles after its rail current (6 cycles after the
boundary). The rail current ``I`` is compared
with ``N * ADD_LEVEL``, ``(N - 1) * SHED_LEVEL`` and ``n * ADD_LEVEL`` for ``n`` from 1 to 11,
all strictly and with ``N`` and the levels of the cycle of the rail current. ``PHASE_MIN``,
``PHASE_MAX``, ``DEBOUNCE``, ``AUTO`` and the phase states are those of the update cycle.

* Above the add level for ``DEBOUNCE`` consecutive boundaries, with ``N < PHASE_MAX``, the update
  adds up to ``Nt = min(PHASE_MAX, 1 + #{n in 1..11 : I > n * ADD_LEVEL})``, the smallest count
  ``n`` with ``I <= n * ADD_LEVEL``. For example, with ``ADD_LEVEL = 480`` (30 A) and
  ``I = 2240`` (140 A) on a rail at ``N = 3``, ``Nt = 5`` and two phases are added.
* Below the shed level for ``DEBOUNCE`` consecutive boundaries, with ``N > PHASE_MIN``, one phase
  is shed: the highest-indexed waking phase if the rail has one, otherwise the highest-indexed
  active phase.
* A rail current that is both above the add level and below the shed level counts as above,
  whatever ``N`` is, so at ``PHASE_MAX`` it neither adds nor counts toward a shed.
* Both counts restart at zero after every add or shed, after every fast add, whenever ``AUTO`` is
  clear and outside run. A ``DEBOUNCE`` of 0 acts as 1.
* When ``N`` is above ``PHASE_MAX`` (after a commit lowered it), every boundary decision in run
  sheds one phase by the same choice, with or without ``AUTO``.

Fast add
~~~~~~~~

The compensator reports the error ``e`` of every sample it takes (step 1 of `Compensator
arithmetic`_, before normalization), a sample later replaced in the hold included, in cycle
``h + 1``, one cycle after the hand-over cycle
``h``. In cycle ``h + 1`` the rail requests a fast add when ``AUTO`` is set, the rail is in run,
protection is normal, ``FAST_LEVEL`` is not 0 and ``e > FAST_LEVEL`` (signed compare). The
request is merged into the update of cycle ``h + 2`` if ``AUTO`` is still set, the rail is still
in run and protection is still normal, and is dropped otherwise. That update fills the rail to
``PHASE_MAX`` of cycle ``h + 2``, without debounce, so the added phases are waking and counted in
``N`` from cycle ``h + 3``.

Every fast-add update also starts a shed hold-off:

* the decisions of boundaries whose rail current arrived in cycles ``h + 1`` and ``h + 2`` are
  dropped, and both debounce counts restart at zero;
* the decisions of the next ``FAST_HOLD`` boundaries (0 acts as 1) whose rail current arrives
  after cycle ``h + 2`` shed no phase for load, and the shed count stays at zero through them;
* sized adds and sheds for ``PHASE_MAX`` still happen during the hold-off;
* a new fast-add update restarts the hold-off, and clearing ``AUTO``, leaving run or leaving
  normal protection ends it.

Isolation and limits
~~~~~~~~~~~~~~~~~~~~

An isolation removes the phase at once, in any state, and the restore goal then refills the rail
in the same update, counting the new phases as present while they wake. A shed needs
``N > PHASE_MIN`` after the isolations of the same update, so a shed never removes the last
driving phase. A rail in soft start or run with no waking or active phase has no phase left, which
is a rail fault in the same cycle. ``PHASE_MIN`` or ``PHASE_MAX`` of 0 acts as 1, and a
``PHASE_MIN`` above ``PHASE_MAX`` acts as ``PHASE_MAX``.

Merging
~~~~~~~

Isolation, add and shed requests of one cycle are merged in one update: isolations first, then
adds to the largest goal, then a shed. A fast add cancels a load shed of the same update. An
update uses the settings active in its cycle, which in the cycle a commit makes them visible are
already the new ones, so adds never take ``N`` above the ``PHASE_MAX`` in force after the update.

Driving count
~~~~~~~~~~~~~

``STATUS.Nd`` in cycle ``c`` is the number of the rail's phases that were active or shedding in
cycle ``c - 1``, that is, the phases whose ``PH_STATUS`` state read 2 or 3 in cycle ``c - 1``. The
compensator uses the ``Nd`` of the hand-over cycle, so it counts the phase states of the cycle
before the hand-over. Both registers are read in the first access cycle.

Current path and sharing
------------------------

Captures
~~~~~~~~

A phase's valley capture is the last current sample taken before its rising edge and its peak
capture is the first sample taken after its falling edge, where a sample strobed at cycle ``t``
counts as taken at ``t - L``. In a skipped period both captures are the latest sample. A capture
at code 0 or 1023 is clipped. At the end of each period of a waking, active or shedding phase the
period average is

``i = ((valley + peak - 2 * ZERO) * GAIN + 4096) >>> 13``

in current units, with ``ZERO`` and ``GAIN`` from the phase's ``ITRIM`` in the cycle after the
period ends (the cycle after its peak strobe, or after its phase start for a skipped period),
unless a capture is clipped, in which case the average keeps its previous value and the period is
marked clipped. A phase's average restarts from zero when it starts driving again after being off
or isolated. The rail current is the sum of the latest averages of the rail's active and shedding
phases, taken at each boundary, because a shedding phase still carries current until its last
period ends.

Each period average also gives a valley flag, which is 1 when the period had a pulse, neither
capture is clipped and ``4 * (valley - ZERO) > peak - valley`` in raw codes with the ``ZERO`` of
the period average, so the current before the rise stays above zero by a quarter of the ripple
seen. A phase keeps the flag of its latest period average with that average: a clipped period keeps
both, and a phase whose average restarts from zero has its flag cleared until its next period
average. At each boundary the rail's valley flag ``V`` is taken with the rail current from the same
phases: it is 1 when at least one phase contributes to that rail current and every contributing
phase has its flag set, and 0 otherwise. The rail current and ``V`` of a boundary arrive 4 cycles
after it, and the compensator uses ``V`` only for the duty average of step 8 of `Compensator
arithmetic`_.

A period counts when its phase is waking, active or shedding in the cycle of its falling edge,
or of its phase start for a skipped period. A period is dropped when its phase is isolated before
the peak capture arrives, but a shed phase still reports its last period after it has gone off.
When a newer period ends while an older one still waits for its peak (only a silent ADC can do
this), the older one is dropped.

A capture is strictly before or after its edge: a sample taken in the cycle of the edge itself
counts as neither valley nor peak.

Balance law
~~~~~~~~~~~

With sharing enabled, each unclipped period average of an active phase updates that phase once.
The weighted current is ``w = (i * WEIGHT) >>> 14`` with weighting on, ``i`` otherwise. The rail
mean ``m`` is the sum of the latest weighted currents of the rail's active phases that have
delivered an average since they became active, times ``recip`` of their number, ``>>> 16``. With
``err = m - w``, the integrator ``q`` (8.4 counts with 8 more fraction bits) becomes
``clamp(q + KI * err, -BOUND << 8, BOUND << 8)`` and the trim is
``clamp(((KP * err) >>> 8) + (q >>> 8), -BOUND, BOUND)``. A phase that is added, shed or isolated
has ``q`` and its trim cleared, and with sharing disabled every trim is zero. A ``BOUND`` above
2047 acts as 2047, and a lowered ``BOUND`` clamps ``q`` and the trim at once.

Telemetry is not part of regulation and never changes a duty.

Protection
----------

Phase faults
~~~~~~~~~~~~

=========================  ==================================================  ===================
Fault                      Detection                                           Response
=========================  ==================================================  ===================
overcurrent                raw code above ``OC_LIMIT`` while the high side is  pulse ends, or no
                           on past ``MIN_ON`` blanking, or from the start of   rise, for the rest
                           the phase's period until its rising edge            of this period; count
stage fault                synchronized ``i_stage_fault`` high                 isolate
dead phase                 see below                                           isolate
current ADC timeout        no strobe for ``IADC_TIMEOUT`` cycles while the     isolate
                           phase is waking, active or shedding
=========================  ==================================================  ===================

A phase whose ADC sent no strobe in cycles ``L + 1`` to ``L + IADC_TIMEOUT``, where ``L`` is the
later of its last strobe and the update that made it waking (or active in soft start), is
detected in cycle ``L + IADC_TIMEOUT + 2``, also when its shed ends in that cycle and
``PH_STATUS`` reads off there. A phase whose ADC was silent while it was off is therefore isolated
only after ``IADC_TIMEOUT`` cycles of waking, active or shedding.

Dead-phase detection looks only at the captures of pulsed periods, the periods with a rising
edge. A pulsed period in which the phase was high for at least ``DEAD_MIN_ON`` cycles (and at
least one) and neither capture is clipped is dead when ``peak - valley < DEAD_RIPPLE``. One dead
period isolates the phase.

Clipped samples are judged by a rule of their own. A current sample is clipped low at code 0
and clipped high at code 1023. The peers of phase ``p`` are the other phases of its rail in the
active state (waking and shedding phases are not peers). In cycle ``t`` a peer is on the other
side of a high clip when its latest period was not clipped. It is on the other side of a low
clip when, in addition, its period average is at least 1 current unit. A period ends at its peak
strobe, or at its phase start when it was skipped. It becomes the peer's latest period in the
cycle after its end if the peer is active in that cycle. Its average counts for this rule from
the 21st cycle after the end if the peer stays active through the 20 cycles after the end, and
until then the previous average counts. A peer that leaves the active state loses its latest
period and average, and it is on neither side until a new period has become its latest.

A sample of phase ``p`` strobed in cycle ``t`` is lone clipped when ``p`` is active, the sample
is clipped, ``p`` has at least one peer and every peer is on the other side of that clip, all in
cycle ``t``. Each phase times a run of lone clipped samples:

* A run starts at a lone clipped sample.
* Any later sample of ``p`` that is not lone clipped at the same end breaks the run, and a lone
  clipped sample at the other end starts a new one.
* The run also ends when ``p`` leaves the active state or ``DEAD_RIPPLE`` is 0.
* A lone clipped sample of the run strobed in cycle ``t`` isolates ``p`` with the dead-phase
  cause when ``t - t0 >= P``, where ``t0`` is the cycle in which the first sample of the run
  was strobed and ``P`` is the rail's active ``PERIOD`` in cycle ``t``.

When the deciding sample is strobed in cycle ``t`` (for the ripple rule, the peak), the phase's
PWM is off from cycle ``t + 3`` and its enable is low from cycle ``t + 4``. ``DEAD_RIPPLE = 0`` turns both rules off.

Phase isolation
~~~~~~~~~~~~~~~

An isolated phase has high and low low from the cycle after detection and its enable low from the
cycle after that (see `Power stages`_), whatever else is requested, until software clears it in
``PHASE_ISO``. A ``PHASE_ISO`` clear acts in the cycle after its write completes. A clear while
the cause is still present (stage fault high, or current ADC still silent) has no effect. The
current ADC counts as silent when it has sent no strobe for ``IADC_TIMEOUT`` cycles, whatever the
phase state. A cleared phase is off, healthy and unused. Isolations survive hiccups. The
``PHASE_ISO`` bit and the ``PH_STATUS`` cause change one cycle before the ``PH_STATUS`` state, at
an isolation and at a clear, and the cause reads 0 for a phase that is not isolated.

Rail faults
~~~~~~~~~~~

====================  ==========================================================  ================
Fault                 Detection                                                   Response
====================  ==========================================================  ================
OV                    a trimmed sample above the effective OV code                crowbar
UV                    ``UV_COUNT`` consecutive samples below the effective UV     off
                      code, masked in soft start
voltage ADC timeout   no answer within ``VADC_TIMEOUT`` cycles of the oldest      off
                      unanswered request
no phase left         see `Phase management`_                                     off
====================  ==========================================================  ================

Rail faults are detected only in soft start and run, and a voltage ADC timeout also in the
crowbar. Each ``i_vadc_valid`` strobe answers the oldest outstanding request of its rail, and a
strobe with no request outstanding answers none. A request that has raised its timeout stays
outstanding until a strobe answers it. Requests are tracked in soft start, run and the
crowbar, so a rail enters soft start with nothing outstanding, and each request left unanswered
raises the timeout once. In the crowbar the rail's phases that have their enable high are held
low until a sample at or below ``OV_RELEASE`` arrives, and then they go off at most two cycles
after the cycle that ends the crowbar.

A request issued in cycle ``R`` (``o_vadc_start`` high) that no strobe answers in cycles
``R + 1`` to ``R + VADC_TIMEOUT`` raises the timeout in cycle ``R + VADC_TIMEOUT + 1``. This
holds while at most two requests are outstanding, that is, while the ADC answers within two
sample spacings (50 cycles at the closest grid). A third outstanding request starts its count
only when a strobe answers the oldest one, so its timeout can come late but is never lost.
A timeout
raised while the rail is already in the crowbar ends the crowbar exactly as it would end run.
The phases go off, a voltage ADC timeout record is logged after the OV record, ``FAULT_STATUS``
shows the timeout code and the rail fault interrupt is raised. The rail then takes the timeout's
response (hiccup, or latch-off with ``LATCH_MODE``) under the same retry rules as every other
rail fault. When the timeout meets another request in the same cycle, the outcome is as follows:

* A sample at or below ``OV_RELEASE`` does not change it. The timeout is logged and its response
  taken.
* A fault clear does not end a crowbar, so the timeout's response is taken, with the retry count
  as the clear left it (zero).
* If the rail turns off in that cycle (the cycle after the write that clears ``EN``), the rail
  goes off and the timeout is not logged. A timeout raised one cycle earlier is logged, and the
  rail goes off in the next cycle.
* An OV sample and a timeout in the same cycle of run are both logged and the crowbar starts, as
  for OV meeting any other rail fault. The next strobe then answers the timed-out request, so a
  later request that no strobe answers in time raises a timeout in the crowbar and ends it.

A rail that is off after a fault waits in hiccup for ``HICCUP_TIME * 1024`` cycles (one cycle
when ``HICCUP_TIME`` is 0) and
restarts with a soft start, or latches off when ``LATCH_MODE`` is set. Restarts count as
consecutive until the rail has run in run state (not soft start) with normal protection for
``HICCUP_TIME * 1024`` cycles, or
until a fault clear (in any protection state) or the rail turning off. A hiccup restart in the
same cycle as a fault clear is the first restart of a new series. A hiccup restart that
would exceed a nonzero ``RETRY_LIMIT`` of consecutive restarts, or would find no healthy
assigned phase, latches instead and logs a retry-limit record. Writing ``CTRL.FAULT_CLEAR``
leaves the latched state. A fault clear, like a ``PHASE_ISO`` clear, acts in the cycle after its
write completes, and that is its cycle wherever it meets another event. A retry-limit latch also
raises the rail fault interrupt, so software learns that the rail has given up.

The effective window starts as the active OV and UV codes. In the cycle after a commit is seen,
the window widens to include the new one (the higher OV and the lower UV of the effective and new
codes), so a sample handed over in the cycle the commit is seen is still judged against the
window before it. It narrows to the new window once the slew has ended and a sample lies inside
the new window (samples handed over in the cycle the commit is seen and the cycle after it are
not used for this). ``WINDOW`` shows the effective codes.

For example, a rail runs at target 1800 with OV 1900 and UV 1700, and software commits target
1500 with OV 1600 and UV 1400. From the commit the window is 1400 to 1900, and a sample of 1650
during the slew changes nothing. Once the slewed target has reached 1500, the first sample
between 1400 and 1600 sets the window to 1400 to 1600, and from then on a sample of 1601 trips
OV.

Fault log
~~~~~~~~~

Every fault source (each rail's OV, UV, voltage ADC timeout, no phase left and retry limit, and
each phase's stage fault, dead phase and current ADC timeout) has a pending bit, set by its
event. Pending bits drain into a 16-entry FIFO one record per cycle, rail sources before phase
sources, rail 0 before rail 1, phase 0 first, and lower fault code first within a rail or phase.
The order holds among events pending in the same cycle, and an event one cycle later can be
logged ahead of an earlier one of lower priority. A full log keeps its oldest records and the
rest stay pending. A record that waits for a place is in the log from the third cycle after the
first access cycle of the ``FAULT_LOG`` read that frees one. An event whose own pending bit is
still set sets the sticky ``OVERFLOW`` bit and gets no record. A phase fault event is raised only
for a phase that is not yet isolated. A stage fault isolates a phase in any state, an unused one
included. When several faults of one phase arrive together, its cause is the lowest code and all
are logged. A rail record reaches the head 3 cycles after its event at the earliest, and a phase
record 2 cycles after its detection, the last cycle in which ``PH_STATUS`` shows the phase's old
state. Then one record follows per cycle.

A record is ``{valid, code[3:0], rail, phase[3:0], stamp[15:0]}`` at bits 31, 27:24, 20, 19:16
and 15:0. The stamp is bits 25:10 of ``TIME`` at the time the record is written. Reading
``FAULT_LOG`` returns the head with ``valid`` set and removes it, or returns zero
when the log is empty.

Interrupt
~~~~~~~~~

Each bit of ``IRQ_STATUS`` is set by its event and cleared by writing 1. A bit is set in the
cycle after the register that reports its event first shows it (the new protection state in
``STATUS``, ``COMMIT_PENDING`` low, ``SLEW_DONE`` or ``SWAP_DONE`` high, the record in
``FAULT_LOG_STATUS``, ``OVERFLOW`` turning on, a new ``OVERRUN`` count), except bit 2, which is
set in the cycle ``PH_STATUS`` first shows the phase isolated. A commit on an off rail counts as
shown in the cycle after its write. Bit 4 is set only when ``OVERFLOW`` turns on.
``o_irq`` is high, one cycle later, while any bit is set in both ``IRQ_STATUS`` and
``IRQ_MASK``.

Requests that meet
------------------

=======================================================================================  ======================================================
Meeting                                                                                  Outcome
=======================================================================================  ======================================================
shadow write while commit pending                                                        refused
commit request and boundary in one cycle                                                 the commit waits for the next boundary
coefficient write and bank swap                                                          writes to either bank refused from the request until
                                                                                         swap done
map write with a rail on                                                                 refused if it moves a phase to or from that rail
FAULT_LOG read and new record in one cycle                                               both happen, the read sees the log as it was
IRQ write 1 and new event in one cycle                                                   the event wins, the bit stays set
PHASE_ISO clear and new fault in one cycle                                               the fault wins, the phase stays isolated
sample while the rail is busy                                                            held, a third replaces it and counts an overrun
add, shed and isolation in one cycle                                                     merged in one update, isolation first, then adds,
                                                                                         then shed
fast add and load shed in one update                                                     the shed is cancelled, the add fills to ``PHASE_MAX``
fast add and isolation in one update                                                     the isolation first, then the fill to ``PHASE_MAX``
                                                                                         replaces it
fast add and commit                                                                      the update uses the settings of its cycle, new ones
                                                                                         from the commit cycle on, and is dropped if ``AUTO``
                                                                                         is clear by then
fast add and ``PHASE_MAX`` shed in one update                                            nothing is added, one phase is shed, the hold-off
                                                                                         starts
fast add during a hold-off                                                               the hold-off restarts
first soft-start sample and commit of ``VTARGET``                                        ``T`` is loaded, the steps after it go to the new
                                                                                         target, and the descending level (see `Slewing`_)
                                                                                         compares ``v`` with the ``VTARGET`` active in cycle
                                                                                         ``h``
sample hand-over during a descent and commit of ``VTARGET``                              the sample compares with the ``VTARGET`` active in its
                                                                                         hand-over cycle, so a commit whose boundary is that
                                                                                         cycle acts from the next sample's compare
sample hand-over and commit of ``FEEDFORWARD``                                           the sample takes the ``VIN_GAIN`` active in its
                                                                                         hand-over cycle, so a commit whose boundary is that
                                                                                         cycle acts from the next sample (for the preset, at
                                                                                         the next soft start)
sample hand-over and a change of the driving count in one cycle                          the sample takes the count of that cycle, a phase that
                                                                                         becomes active at the edge ending it is not counted
change of gain and a frozen output on one sample                                         the output is frozen first and its history then
                                                                                         rescaled, so ``p[n]`` is rescaled and 0 enters as
                                                                                         ``e'[n]``
``DUTY_LIMIT`` commit while the history lies outside the new limits                      the history is kept, and each sample uses the limits
                                                                                         latched with it
end of acceptance and an update in flight                                                the clear wins, so the update writes neither the gain
                                                                                         of the output before nor ``A`` nor the record of a
                                                                                         load, even when its duty is still traced in the
                                                                                         first cycle without acceptance
period start decided in the cycle the soft-start condition ends                          the period is normal
OV and another rail fault in one cycle                                                   crowbar, both logged
two rails faulting in one cycle                                                          both logged, rail 0 first
EN cleared during a pending commit                                                       commit completes at once
=======================================================================================  ======================================================

Refused accesses
----------------

A refused access completes with ``o_pslverr`` high and changes nothing.

* Unmapped address, including the blocks of a rail or phase the build does not have.
* Write to a read-only register.
* Write to a shadowed register of a rail whose commit is pending.
* ``PERIOD`` written outside 300 to 1500.
* Coefficient write to the active bank, to a bank still in use, or to either bank while a swap is
  pending.
* ``PHASE_ASSIGN`` or ``PHASE_RAIL`` write that would move a phase to or from a rail that is not
  off. A ``PHASE_RAIL`` change of a phase that is not assigned moves nothing and is accepted.
* ``CTRL`` write that sets ``EN`` (from 0) on a rail with no healthy assigned phase.

Register map
------------

Access types: RW read-write, RO read-only, W1C write 1 to clear, W1 write 1 to act (reads 0).
Shadowed fields (S) go to the active copy at commit and read back the shadow copy.
An address with either of its two low bits set is unmapped. Reserved bits read 0 and ignore writes.

Global block
~~~~~~~~~~~~

======  =================  ======  ======  ============  =================================================
Offset  Register           Bits    Access  Reset         Field
======  =================  ======  ======  ============  =================================================
0x000   ID                 31:0    RO      0x4E565200    identification
0x004   BUILD              7:0     RO      NUM_RAILS     rails in this build
\                          15:8    RO      NUM_PHASES    phases in this build
\                          31:16   RO      0x0100        version
0x008   IRQ_STATUS         11:0    W1C     0             see the interrupt bits below
0x00C   IRQ_MASK           11:0    RW      0             1 enables the bit
0x010   PHASE_ASSIGN       11:0    RW      all ones      phase in use
0x014   PHASE_RAIL         11:0    RW      0             rail of the phase, read-only 0 in the small build
0x018   PHASE_ISO          11:0    W1C     0             phase isolated, write 1 to request a clear
0x01C   IADC_CFG           3:0     RW      0             current ADC conversion latency, cycles
\                          15:8    RW      64            current ADC timeout, cycles
0x020   DEAD_CFG           9:0     RW      0             DEAD_RIPPLE, codes, 0 disables the check
\                          23:16   RW      0             DEAD_MIN_ON, cycles
0x024   FAULT_LOG          31:0    RO      0             head record, reading removes it
0x028   FAULT_LOG_STATUS   4:0     RO      0             records in the log
\                          8       W1C     0             OVERFLOW, sticky
0x02C   TIME               31:0    RO      0             free-running cycle counter
======  =================  ======  ======  ============  =================================================

``PHASE_ASSIGN`` resets to the build's phases, ``(1 << NUM_PHASES) - 1``.

Interrupt bits: 0 and 1 rail fault of rail 0 and 1, 2 phase isolated, 3 log record written, 4 log
overflow, 5 and 6 commit done, 7 and 8 slew done (rising), 9 and 10 swap done (rising), 11
sample overrun.

Per-rail block
~~~~~~~~~~~~~~

Rail ``r`` is at ``0x100 + 0x100 * r``.

======  ============  ======  ======  =========  =====================================================
Offset  Register      Bits    Access  Reset      Field
======  ============  ======  ======  =========  =====================================================
0x00    CTRL          0       RW      0          EN, rail enable
\                     1       RW      0          LATCH_MODE, 1 latches off on a fault
\                     8       W1      0          COMMIT, reads 1 while pending
\                     9       W1      0          FAULT_CLEAR
0x04    STATUS        2:0     RO      0          rail state: 0 off, 1 soft start, 2 run, 3 fault
\                     5:4     RO      0          prot state: 0 normal, 1 crowbar, 2 hiccup, 3 latched
\                     8       RO      0          COMMIT_PENDING
\                     9       RO      1          SLEW_DONE
\                     10      RO      1          SWAP_DONE
\                     11      RO      0          active bank
\                     19:16   RO      0          active count N
\                     23:20   RO      see below  assigned count S
\                     27:24   RO      see below  healthy assigned count
\                     31:28   RO      0          driving count Nd
0x08    PERIOD        10:0    RW S    600        P, counts
0x0C    VTARGET       11:0    RW S    0          target code
0x10    SLEW          15:0    RW S    0          slew rate, 0.16 codes per cycle
0x14    DROOP         15:0    RW S    0          load line R_LL, 0.16 codes per current unit
0x18    DUTY_LIMIT    15:0    RW S    0          DMIN
\                     31:16   RW S    0xE000     DMAX
0x1C    BOOST         11:0    RW S    0          THR, codes
\                     19:16   RW S    0          SHIFT
\                     24      RW S    0          enable
0x20    OV            11:0    RW S    0xFFF      OV code
\                     27:16   RW S    0          OV_RELEASE code
0x24    UV            11:0    RW S    0          UV code
\                     23:16   RW S    0          UV_COUNT, 0 acts as 1
0x28    PWM_TIMING    7:0     RW S    16         MIN_ON, counts
\                     15:8    RW S    16         MIN_OFF, counts
\                     21:16   RW S    8          DEAD, counts
\                     31:24   RW S    4          SKIP, counts
0x2C    PWM_MODE      0       RW S    0          DIODE_EMU
0x30    PHASE_CTRL    3:0     RW S    1          PHASE_MIN
\                     7:4     RW S    12         PHASE_MAX
\                     15:8    RW S    4          DEBOUNCE, boundaries
\                     23:16   RW S    4          WAKE, units of 16 cycles
\                     24      RW S    0          AUTO add and shed
0x34    PHASE_LEVEL   15:0    RW S    0          ADD_LEVEL, current units per phase
\                     31:16   RW S    0          SHED_LEVEL, current units per phase
0x38    SHARE         7:0     RW S    0          KP
\                     15:8    RW S    0          KI
\                     27:16   RW S    0          BOUND, share trim limit, 8.4 counts
\                     28      RW S    0          share enable
\                     29      RW S    0          weight enable
0x3C    BANK          0       RW S    0          SELECT, active bank after commit
0x40    VTRIM         11:0    RW S    0          VOFFSET, signed codes
\                     31:16   RW S    0x4000     VGAIN, Q2.14
0x44    VADC_TIMEOUT  11:0    RW      128        voltage ADC timeout, cycles
0x48    HICCUP        15:0    RW      64         HICCUP_TIME, units of 1024 cycles
\                     19:16   RW      0          RETRY_LIMIT, 0 is unlimited
0x4C    TELEM_CFG     3:0     RW      4          average shift
0x50    TELEM_V       15:0    RO      0          average trimmed voltage, 12.4 codes
0x54    TELEM_I       23:0    RO      0          average rail current, signed 20.4
0x58    SLEW_VALUE    11:0    RO      0          integer part of the slewed target
0x5C    OVERRUN       15:0    RO      0          replaced samples, saturating
0x60    FAULT_STATUS  3:0     RO      0          last rail fault code
\                     11:8    RO      0          consecutive hiccup restarts
0x64    WINDOW        11:0    RO      0xFFF      effective OV code
\                     27:16   RO      0          effective UV code
0x68    FAST_ADD      11:0    RW S    0          FAST_LEVEL, error codes, 0 disables the fast add
\                     23:16   RW S    0          FAST_HOLD, boundaries, 0 acts as 1
0x6C    FEEDFORWARD   15:0    RW S    0          VIN_GAIN, Q4.12, legal 6711 to 29826, else acts as 0
======  ============  ======  ======  =========  =====================================================

The assigned and healthy counts follow the map, so after reset they read ``NUM_PHASES`` for
rail 0 and 0 for rail 1.

The telemetry averages are exponential: ``A += ((x << 4) - A) >>> TELEM_SHIFT`` at each trimmed
sample for ``TELEM_V`` and at each boundary for ``TELEM_I``. ``TELEM_V`` changes 3 cycles after
its trimmed sample is handed over (7 cycles after ``i_vadc_valid``), and ``TELEM_I`` 3 cycles
after the rail current of its boundary arrives (7 cycles after the boundary), each with the
``TELEM_CFG`` shift of the cycle after that hand-over or arrival. A sample that arrives while an
update is in flight is held, and a later one replaces it, so a strobe stream faster than one
every 3 cycles loses updates. They are zero while the rail is off.

Coefficients
~~~~~~~~~~~~

Coefficient ``k`` of bank ``b`` of rail ``r`` is at ``0x400 + 0x80 * r + 0x40 * b + 4 * k``, in
the order b0, b1, b2, b3, a1, a2, a3 (``k`` from 0 to 6). Each is RW, signed Q3.20 in bits 23:0,
read back sign-extended to 32 bits, reset 0. Byte strobes apply.

Per-phase block
~~~~~~~~~~~~~~~

Phase ``p`` is at ``0x800 + 0x20 * p``.

======  ==========  ======  ======  =========  ========================================================
Offset  Register    Bits    Access  Reset      Field
======  ==========  ======  ======  =========  ========================================================
0x00    ITRIM       9:0     RW      0          zero offset, codes
\                   31:16   RW      0x1000     gain, Q4.12
0x04    OC_LIMIT    9:0     RW      0x3FF      overcurrent limit, raw code
0x08    WEIGHT      15:0    RW      0x4000     temperature weight, Q2.14
0x0C    PH_STATUS   2:0     RO      0          state: 0 off, 1 waking, 2 active, 3 shedding, 4 isolated
\                   7:4     RO      0          isolation cause, a fault code
0x10    CURRENT     15:0    RO      0          latest period average, signed current units
0x14    OC_COUNT    15:0    RO      0          overcurrent events, saturating
0x18    TRIM        11:0    RO      0          share trim, signed 8.4 counts
======  ==========  ======  ======  =========  ========================================================

Per-phase registers are not shadowed and act at once.
