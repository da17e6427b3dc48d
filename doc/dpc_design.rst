DPC design description
======================

This note explains how the droop-response and power-capping controller is built, for a colleague
who has read the DPC interface specification. The specification decides every question of
behaviour, and this note only says where that behaviour lives and why it is built that way.

Units
-----

.. code-block:: text

                      APB4                 i_throttle_n
                       |                        |
                  +----v---------------------------v--+  settings, commit, reads
                  |            nvr_dpc_ctrl            |-------------------------+
                  +--^------------^-------------^------+                         |
                     | lowest     | counts      | published results              |
   i_sensor_*  +-----+------+  L, W, lost  +-----------+  ceilings  +-----------v-+
   ----------->| nvr_dpc_   |------------->| nvr_dpc_  |----------->| nvr_dpc_    |--> o_domain_clk
               | sense      |              | droop     |  entry     | clock       |
               +------------+              +-----------+            +------^------+
                                                                    cap,   | E(k)
   i_event     +------------+  estimate, measured  +-----------+  peak  |      |
   ----------->| nvr_dpc_   |--------------------->| nvr_dpc_  |--------+      |
   i_telem_*   | meter      |<---------------------| limit     |               |
   ----------->|            |  E(k) of each domain +-----+-----+               |
               +------------+<-------------------------- | ------------------ -+
                                                   margin|
                                                   +-----v-----+
                                                   | nvr_dpc_  | cap ratio to the clock
                                                   | cap       |
                                                   +-----------+

============  ===============================================================================
Unit          Contents
============  ===============================================================================
nvr_dpc_sense     input registers, trim, emergency states, warn runs, timeouts, lowest margins
nvr_dpc_droop     previous level, emergency and warn holds, sensor-lost ceiling, counts, alert
nvr_dpc_clock     target, emergency ratio, effective ratio, accumulator, enable, gates, edge counts
nvr_dpc_meter     window timer, event counters, estimate multiplier, telemetry power, staleness,
                  energy totals, the publish strobe
nvr_dpc_limit     averages, margins, peak ceiling
nvr_dpc_cap       PI controller and its clamps
nvr_dpc_ctrl      APB4, shadow and active settings, commit, status, interrupt, throttle, reads
nvr_dpc_top       instances and wiring
============  ===============================================================================

Signals between units
---------------------

Cycle numbers follow the specification. A pulse is high for one cycle, and a register it
describes is loaded at the edge that ends that cycle.

====================  ===========  ==============================================================
Signal                From         Meaning and timing
====================  ===========  ==============================================================
emerg_level[d]        sense        ``L(k)``, combinational from the input registers and states
warn_level[d]         sense        ``W(k)``
domain_lost[d]        sense        an unmasked sensor of the domain has its lost bit set
all_masked[d]         sense        every sensor of the domain is masked
lost_bits, lost_set   sense        ``SENSOR_LOST`` bits, pulse in the cycle a bit gets set
lowest[s]             sense        ``LOWEST[s]``
lowest_read[s]        ctrl         pulse in the first access cycle of a ``LOWEST[s]`` read
lost_clear[s]         ctrl         pulse in the second access cycle of an accepted clear
emerg_entry[d]        droop        ``entry(k)``, combinational from ``L(k)`` and ``L_p``
emerg_held[d]         droop        ``H_e``, the clock unit applies ``EMERG_RATIO`` while it is set
warn_held[d]          droop        ``H_w``, the clock unit applies ``WARN_RATIO`` while it is set
safe_ceiling[d]       droop        ``SAFE_RATIO`` while enabled and ``domain_lost``, else 65536
emerg_status          droop        pulse in a cycle with an entry in some domain
warn_status           droop        pulse in a cycle with a warn rise in some domain
edge_enable[d]        clock        ``E(k)``
ratio[d]              clock        ``R(k)``
throttle_active       ctrl         synchronized throttle, from cycle ``k + 2``
window_end            meter        high in the last cycle ``w`` of every window
window_change         ctrl         high in cycle ``w`` when the commit at that end changes WINDOW
result_valid          meter        pulse when estimate, measured energy and staleness of the
                                   window are ready, at cycle ``w + 64`` at the latest
margin_valid          limit        pulse with the controlling margin, at ``w + 96`` at the latest,
                                   absent for a window that skips steps 5 to 8
publish               meter        high in cycle ``w + 128``
sample_valid          meter        accepted telemetry sample, in cycle ``k + 1``
peak_active           limit        the peak ceiling holds
cap_ratio             cap          published cap ratio, the cap ceiling
...status             each         pulse in the cycle whose edge sets the matching STATUS bit
====================  ===========  ==============================================================

Droop path
----------

The droop path is the one place where the cycle count is the product, so it is kept short. Each
sensor code is registered at the port. The trimmed compare is done against levels that the
sense unit adjusts by the offset when the settings move, so the path from the input register to
the enable register is one 8-bit compare per sensor, the OR over the domain, the entry and skip
logic, and the enable register. The gate latch then closes on the next low phase of the clock.

The normal ceiling path (hold, minimum, floor, rise limit) is two register stages deep. The
held droop ratios enter the clock unit's minimum as candidates masked by their hold flags, as the
throttle and peak ratios do, so no compare sits ahead of the minimum. Only the cap ratio is
limited to 65536, which is enough because it is always present, and the floor of 1024 is applied
once after the minimum.
To make the first withheld edge and the edges after it exact, the clock unit keeps ``R_e``, the
ratio an emergency would take, in a register updated every cycle. An entry loads it into the
effective ratio, and the override flag stops the rise logic from undoing it with the stale
target of the cycle before. The arm flag limits forced skips to one per enabled edge, so a
supply ringing across the emergency level cannot stop a domain's clock.

Windows and the computation
---------------------------

Event counters count at the domain's own enabled edges, so an event held across withheld edges
counts once. At the window end each counter's value goes to a snapshot register and the counter
restarts in the same edge, so an event in the last cycle belongs to the old window and one in the
first cycle to the new window.

The estimate walks the snapshot in a fixed order (domain 0 events 0 to 7, domain 1, and so on)
through one 16 by 16 multiplier with registered operands, partial products and sum, into an
accumulator with one guard word that saturates at the end. Leakage terms follow the products.
The large build has 32 products and 4 leakage terms, so the estimate is ready about 40 cycles
after the window end. The telemetry power uses a small multiplier of its own per sample, a 40-bit
sum of the latest power per rail over the window's cycles, and a scale multiply per rail after the
window end. The limit unit then updates the two averages and margins in nine cycles, with each
49-bit add split into two halves and a registered carry, and the cap unit runs its two gain
products and the integrator update.
Every result waits in a staging register until the publish strobe, 128 cycles after the window
end, so the results move together and the window is far shorter than any gap between windows.

The settings move at a window end, which is also where the computation of the finished window
starts, so that computation sees only the new settings. The one case where that is wrong is a
change of the window length. There the computation publishes the energies but leaves the averages,
margins and cap alone, and the next window restarts the averages from its own energy.

Clock gating
------------

Each domain clock leaves through ``nvr_dpc_clock_gate``. In simulation it is a latch that is open
while ``i_clk`` is low and an AND gate. Synthesis maps it to the platform's integrated clock-gate
cell, which is the same circuit with known timing. The enable register resets to 1, so every
gate is open in reset and the cores can be reset through their own clocks. Each gated clock is
declared as a generated clock in the constraints.
