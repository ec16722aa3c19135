.. ============================================================================
.. interface.rst : ports, timing, behaviour and registers of Brookside-VRC
.. ============================================================================

=====================================
Brookside-VRC Interface Specification
=====================================

1. Overview
===========

Brookside-VRC is a digital multiphase buck controller for external smart power
stages on a 5 V intermediate bus. Every phase switches at 1 MHz from one
320 MHz clock, so one switching period is 320 clock cycles. Each gate edge
carries a 5-bit fine code that the external calibrated delay line adds to the
edge, which gives a tick of 3.125 ns / 32 = 97.66 ps. Duty and dead time are
counted in ticks, and one period is 10,240 ticks.

Two builds ship from one source. The six-phase build (``bvr_vrc_6p``) regulates
one rail with phases 0 to 5. The 4+2 build (``bvr_vrc_4p2``) regulates rail A
with phases 0 to 3 and rail B with phases 4 and 5. Both wrap ``bvr_top`` with
its ``RAILS`` parameter set to 1 or 2. Per-rail port vectors hold rail 0
(rail A) in their least significant element.

The fixed quantities of the time base are listed below.

=============================  ==============================================
Quantity                       Value
=============================  ==============================================
Clock                          320 MHz, one domain
Tick                           97.66 ps (clock period / 32)
Switching period               320 cycles, 10,240 ticks
Duty command                   14-bit tick count
Dead-time code                 8-bit tick count, 0 to 205
Hard dead-time floor           10 ticks
Power-on dead time             205 ticks (20 ns)
Phase slots per period         N_full of the rail (6, or 4 and 2)
=============================  ==============================================

2. Ports
========

2.1 Port list
-------------

All inputs except the ones marked asynchronous are synchronous to ``clk``.
Vector ports hold phase or rail 0 in their least significant bits. The ports
of ``bvr_top`` are listed below, with ``R`` the number of rails.

=====================  ======  ========  =====================================
Port                   Dir     Width     Description
=====================  ======  ========  =====================================
clk                    in      1         320 MHz clock
rst_n                  in      1         Active-low reset, asynchronous assert
bvr_err_req_o          out     R         Error ADC conversion request, per rail
bvr_err_vld_i          in      R         Error ADC result valid
bvr_err_data_i         in      8R        Error code, signed, 2 mV, output minus set point
bvr_vset_code_o        out     10R       Set-point DAC code in mV
bvr_rail_en_i          in      R         Rail enable pin, asynchronous
bvr_iph_req_o          out     6         Phase-current conversion request
bvr_iph_vld_i          in      6         Phase-current result valid
bvr_iph_data_i         in      60        Phase current, signed 10 bit, 100 mA
bvr_vin_req_o          out     1         Input-voltage conversion request
bvr_vin_vld_i          in      1         Input-voltage result valid
bvr_vin_data_i         in      12        Input voltage, unsigned, 2 mV
bvr_iin_req_o          out     1         Input-current conversion request
bvr_iin_vld_i          in      1         Input-current result valid
bvr_iin_data_i         in      12        Input current, unsigned, 5 mA
bvr_stage_fault_i      in      6         Power-stage fault flag, asynchronous
bvr_shoot_i            in      6         Shoot-through flag, asynchronous
bvr_gate_hs_o          out     6         High-side gate command, 1 = on
bvr_gate_ls_o          out     6         Low-side gate command, 1 = on
bvr_fine_hs_o          out     30        High-side fine code, 5 bits per phase
bvr_fine_ls_o          out     30        Low-side fine code, 5 bits per phase
bvr_psel_i             in      1         APB4 select
bvr_penable_i          in      1         APB4 enable
bvr_pwrite_i           in      1         APB4 write
bvr_paddr_i            in      12        APB4 byte address
bvr_pwdata_i           in      32        APB4 write data
bvr_pstrb_i            in      4         APB4 write strobes
bvr_pprot_i            in      3         APB4 protection, ignored
bvr_prdata_o           out     32        APB4 read data
bvr_pready_o           out     1         APB4 ready
bvr_pslverr_o          out     1         APB4 error
bvr_irq_o              out     1         Interrupt, active high level
=====================  ======  ========  =====================================

2.2 Gate outputs and the delay line
-----------------------------------

Every gate output and its fine code are registered together. When a gate output
changes at a clock edge, the power stage sees the change ``fine`` ticks later,
where ``fine`` is the code presented with the new level. The absolute time of an
edge in ticks is therefore 32 times the index of the clock edge plus its fine
code, and every dead time and offset in this document is measured on that
scale. A gate output changes at most once per clock cycle, and a fine code
changes only together with its gate. A gate turned off by all-off or by a cut
carries fine code 0.

The scale holds at the pins only if the pins of one phase switch together. The
timing budget of the gate and fine-code outputs is given in the table below.
Every output pin of the block is timed with the load given there.

=========================================================  ===========
Parameter                                                  Value
=========================================================  ===========
Load on every output pin                                   5 fF
Gate and fine-code pin change after the clock edge         100 to 800 ps
Spread between the pins of one phase, WC and BC each       under 97.66 ps
=========================================================  ===========

The spread is taken over the two gate pins and the ten fine-code pins of a
phase, from the earliest to the latest change at one corner.

2.3 ADC channels
----------------

Every ADC channel uses the same request and valid protocol. The block pulses a
request for one cycle. The converter returns exactly one valid pulse with its
data some cycles later. A valid pulse that arrives with no conversion
outstanding is ignored. A valid in the same cycle as a new request answers the
old conversion. A request that finds the previous conversion of its channel
still outstanding ends the old one as stale. The input-voltage and
input-current requests are always issued in the same cycle.

The table below gives the request schedule of each channel, with ``cnt`` the
period counter (section 3) and ``C`` the coarse part (offset >> 5) of a phase's
start.

+-----------------+------------------------------------------------------------+
| Channel         | Requests                                                   |
+=================+============================================================+
| Error, per rail | One per slot of the rail's full phase count, with          |
|                 | ``ERR_ADV`` steady at                                      |
|                 | ``cnt = (floor(slot offset / 32) - ERR_ADV) mod 320``.     |
|                 | Slot cycles are 0, 53, 106, 160, 213 and 266 in the        |
|                 | six-phase build, and 0, 80, 160, 240 (rail A) and          |
|                 | 40, 200 (rail B) in the 4+2 build.                         |
+-----------------+------------------------------------------------------------+
| Phase current,  | One per start, with ``IPH_LEAD`` and ``C`` steady at       |
| pre-start       | ``cnt = (C - IPH_LEAD) mod 320``, for a phase that is      |
|                 | switching, with no all-off or crowbar in the cycle         |
|                 | before, and not at its first start after OFF               |
+-----------------+------------------------------------------------------------+
| Phase current,  | The cycle that holds tick ``t0 + DT_LH + floor(D/2)``      |
| mid-pulse       | of the actual start, dropped when the pulse was cut        |
|                 | earlier. A mid-pulse request that meets a pre-start        |
|                 | request is merged into one request.                        |
+-----------------+------------------------------------------------------------+
| Input V and I   | ``cnt = w`` and ``cnt = w + 160`` with                     |
|                 | ``w = floor(5p / 3)`` (six-phase) or ``w = floor(5p / 4)`` |
|                 | (4+2), where ``p`` counts periods since reset modulo 32.   |
|                 | The request due in the cycle reset is released is not      |
|                 | issued.                                                    |
+-----------------+------------------------------------------------------------+

Each rail requests its error slots in order. A slot is requested in the first
cycle in which its start is at most ``ERR_ADV`` cycles ahead, with ``ERR_ADV``
as it stood in the cycle before, and at least 40 cycles after the rail's
previous error request. After ``ERR_ADV`` is lowered, a slot already requested
is not requested again. After it is raised, a slot whose request point has
passed is requested late, but never after the slot's start. The first request
after reset is for the first slot that starts more than 48 cycles (the reset
``ERR_ADV``) after the boundary.

A phase's pre-start request is made in the first cycle in which its next start
is at most ``IPH_LEAD`` cycles ahead, with ``IPH_LEAD`` and ``C`` as they stood
in the cycle before, and once per start. ``C`` follows a change of the phase
enables one cycle later. After ``IPH_LEAD`` is lowered, or ``C`` moves later
when phases are shed, a start already requested is not requested again. After
``IPH_LEAD`` is raised, or ``C`` moves earlier when phases are added, a start
whose request point has passed is requested at once, at the latest in its
start cycle.

The verification environment assumes converters that answer within 16 cycles.
The stale timeout (``STALE`` field of the channel's ``FE_CHAN`` register) must
be longer than the converter's latency.

The input V and I sensors are assumed to sit upstream of the input capacitors
behind a first-order anti-alias filter with a 20 kHz corner, well below the
switching frequency.

3. Time Base and Phase Placement
================================

One counter runs from 0 to 319. The cycle in which it reads 0 is the period
boundary. The counter reads 0 in the cycle before ``PREADY`` first goes high
after reset. A request or gate edge given at a count appears on its port in
the cycle in which the counter reads that count. Every configuration change,
dead-time change, phase-count change and load-band change takes effect at a
period boundary.

The active phases of a rail are ranked in index order, and the phase of rank
``r`` out of ``N`` active phases starts its cycle at the offset

``t0 = round(r * 10240 / N) + S``  (ticks after the period boundary)

where ``S`` is 0 for rail A and 1,280 for rail B of the 4+2 build. The phases
that stay active are always the lowest-numbered phases of the rail. The phase of
rank 0 on rail A starts exactly on the period boundary with fine code 0.

After a change of the active count ``N`` at a period boundary, each phase
applies its new offset at its own next start. A start that arrives before the
low-side minimum on-time of the previous cycle has elapsed is delayed by whole
cycles, keeping its fine code, to the first cycle in which its tick is at least
the previous LS-on tick plus ``32 + MIN_PULSE``. The phase's later starts
follow the new offset. When the start after a delayed one also arrives before
the low-side minimum on-time has elapsed, it is skipped, with LS left on and no
start or HS pulse in that period, and the next start follows the new offset.
Every active phase therefore starts on its new offset within 971 cycles of a
change of its rail's phase set, unless a fault response, an overcurrent cut or
a further change comes first. The skipped cycle also serves an overcurrent skip
(section 4.3) that is waiting or requested in the same cycle. A shed phase
drops LS at its next start and stays OFF with no HS pulse. An added phase
leaves OFF at its first start.

4. Switching Cycle
==================

4.1 Edges
---------

A phase cycle runs through the gate states LS_ON, DEAD_LH, HS_ON, DEAD_HL and
back to LS_ON. OFF holds both gates low. The four edges of a cycle are placed
in ticks from its start ``t0`` as listed below.

=========  ========================================
Edge       Time
=========  ========================================
LS off     t0
HS on      t0 + DT_LH
HS off     t0 + DT_LH + D
LS on      t0 + DT_LH + D + DT_HL
=========  ========================================

``DT_LH`` and ``DT_HL`` are the effective dead times of the phase, each
``max(command, floor register, hard floor)`` and at most 205. ``D`` is the
rail's duty command plus the phase's sharing trim, clamped to ``[Dmin, Dmax]``
with

``Dmin = 32 + MIN_PULSE`` and ``Dmax = 10240 - DT_LH - DT_HL - (32 + MIN_PULSE)``.

The high-side on-time therefore equals ``D`` whatever the dead times.

4.2 Latching
------------

All inputs of a cycle (rail duty command, phase trim, dead-time commands,
floors and offset) are sampled together ``L_LATCH = 5`` cycles before the
cycle's nominal start (``bvr_dpwm_latch`` is high at ``cnt = (C - 5) mod 320``
and ``bvr_dpwm_start`` at ``cnt = C``), and the edges are computed from that
snapshot in a pipeline of three more register stages. A write, an optimizer
move or a floor raise that arrives after the latch takes effect from the
following cycle, and a dead interval in progress is never shortened. A change
of ``bvr_seq_phase_on`` reaches the latch decision 3 cycles later.

4.3 Interruptions
-----------------

The table below gives the effect of every interruption on a phase. Turning a
gate off is always allowed at once. Turning a gate on requires the other gate
to have been off for at least the effective dead time.

+----------------------------+---------------------------------------------------+
| Event                      | Effect                                            |
+============================+===================================================+
| Cycle-by-cycle overcurrent | In DEAD_LH the phase returns to LS_ON once        |
| (``oc_cut``)               | DT_HL has passed since HS last turned off, and    |
|                            | until then it waits in DEAD_LH with HS off. In    |
|                            | HS_ON the high side turns off at once and LS on   |
|                            | follows one DT_HL later. In LS_ON after the       |
|                            | cycle's LS-on edge, or in the cycle of the start  |
|                            | decision (the cycle before the LS-off edge), the  |
|                            | next cycle of the phase is skipped (LS stays on   |
|                            | through it, no start pulse).                      |
+----------------------------+---------------------------------------------------+
| All-off (rail fault)       | Both gates of every phase of the rail go low at   |
|                            | the clock edge after the one at which its cause   |
|                            | latches in ``FAULTr``, and stay low. All-off wins |
|                            | over the crowbar.                                 |
+----------------------------+---------------------------------------------------+
| OV crowbar (rail fault)    | HS_ON ends through DEAD_HL into LS_ON, DEAD_LH    |
|                            | returns to LS_ON as on an overcurrent cut, and LS |
|                            | stays on with no latch and no new start until the |
|                            | fault is cleared.                                 |
+----------------------------+---------------------------------------------------+
| Reset                      | Both gates of every phase go low asynchronously.  |
+----------------------------+---------------------------------------------------+

The pre-start phase-current sample answers a request ``IPH_LEAD`` cycles before
the start. When it is above ``OC_LIMIT`` it arrives while the phase waits in
LS_ON, so the next pulse is skipped. This holds the current near the limit in
every cycle even when the output is shorted at high duty.

5. Sample Front End
===================

5.1 Checks
----------

Each channel applies, in order, a stuck check, a range check and an optional
median-of-three to the raw code. Every channel has its own range, median
enable, stuck run length and stale timeout (``FE_RANGE`` and ``FE_CHAN``,
numbered as in section 5.4). A sample is rejected when it is out of range
(below ``MIN`` or above ``MAX``, signed for error and phase current, unsigned
for input V and I) or stuck. A sample is stuck when it completes or continues a
run of ``STUCK`` identical answered codes, with ``STUCK`` = 0 disabling the
check and runs saturating at 255. A conversion that does not return in cycles
R+1 to R+STALE after its request R is stale in cycle R+STALE (``STALE`` = 0
acts as 1), and a stale sample neither breaks nor extends a run. A rejected or
stale sample is replaced by the channel's last good output, and the channel
delivers one output sample for every request. With the median enabled, the
output is the median of the last three accepted codes, and the newest code
passes unfiltered until two earlier codes have been accepted. A sample is
checked with the settings live in the cycle after its port valid, so a sample
whose valid comes in a boundary cycle sees the settings that go live there.

A full-scale error code is valid data and is rejected only by the range
registers. The stuck check is enabled by default on the phase-current and
input-current channels only.

5.2 Error scaling
-----------------

The error of rail ``r`` is scaled by ``K`` from a constant table, which keeps the
loop crossover when phases are shed. ``K`` is ``round(16 * N_full / N_active)``
except with one phase switching, where it is held to a third of that value.
A single phase updates its duty once per period, and at the full-count
crossover that hold makes the loop unstable. The scaled error is a 16-bit
signed value with 4 fractional bits, so ``K = 16`` at full phase count. ``K`` is
16 when ``N_active`` is 0 or above ``N_full``. The table below gives ``K``.

=========  ===  ===  ===  ===  ===  ===
N_full     N=1  N=2  N=3  N=4  N=5  N=6
=========  ===  ===  ===  ===  ===  ===
6          32   48   32   24   19   16
4          21   32   21   16
2          11   16
=========  ===  ===  ===  ===  ===  ===

Outside REGULATE the scaled error is further shifted right arithmetically by
``SOFT_SHIFT``. At full gain the loop pumps the output against the minimum-duty
clamp while the set point is only a few millivolts, and the reduced gain
tracks the soft-start ramp without that. A sample taken just before a start is
reduced too, so it cannot kick the derivative term.

5.3 Error-channel supervision
-----------------------------

A stale error conversion while the rail is running (soft start or regulation)
raises the rail fault ERR_STALE.

A converter that freezes but keeps answering is caught by the sequencer. It
averages the duty command over the error samples (``avg += duty - avg / 16``).
While a rail is in REGULATE with its set point at the target, it records the
averaged duty when a nonzero error code first appears. When the same code is
still being answered after the averaged duty has stayed more than ``FROZEN``
ticks away from that reference for 12 consecutive samples, the rail fault
ERR_FROZEN is raised, because a working converter would have seen the output
move. The average and the 12-sample hold keep the loop's swings within one
code from counting, and leave a code below ``UV_THR`` to the undervoltage
check at its reset ``UV_COUNT`` of 8. The reference restarts whenever the
code changes, the code is zero, the active phase count changes or the set point
is moving, since a set-point ramp leaves a steady tracking error while the duty
follows it. ``FROZEN`` = 0
disables the check.

5.4 Outputs and counters
------------------------

The scaled error reaches the compensator 2 cycles after the port valid. The raw
phase-current sample is available 1 cycle after the port valid for the
cycle-by-cycle overcurrent check, and the checked sample 2 cycles after it.
Every channel counts its rejects (stale included) in a saturating 16-bit
counter: channel 0 and 1 are the error channels, 2 to 7 the phase currents,
8 input voltage and 9 input current. A counter clear meeting a reject leaves
the count at 1. The rejects of input V and I are also counted per estimator
window.

6. Compensator
==============

6.1 Filter
----------

The compensator runs once per error sample of a rail. With ``e[n]`` the scaled
error and ``u[n]`` the output in ticks with 8 fractional bits (24-bit signed),

``u[n] = clamp((B0 e[n] + B1 e[n-1] + B2 e[n-2] + A1 u[n-1] + A2 u[n-2] + A3 u[n-3]) >>> SHIFT)``

with 16-bit signed coefficients, full-precision products and sum, an
arithmetic right shift that rounds toward minus infinity, and a clamp to
``[UMIN * 256, UMAX * 256]`` that tests the lower bound first, with ``UMIN`` and
``UMAX`` as live in the cycle before the duty is held. The clamped value
enters the history, which is the anti-windup. The rail's duty command is
``u[n] >> 8``. The error is output minus set point, so a positive error reduces
the duty. Software must keep ``UMIN <= UMAX``.

While a rail is not running, its history is held at zero and its duty command is
zero from the second cycle in which it is not running, and samples of that rail
still in the pipeline are dropped. A rail that starts with a preset begins from
the history of section 6.4.

6.2 Timing
----------

One multiplier is shared by both rails. The fast path computes
``B0 e[n] + P[n]`` as soon as a sample arrives, and the partial sum
``P[n+1]`` is computed in the background once ``u[n]`` is known. The duty
command register holds the new value 5 cycles after the scaled error, which is
7 cycles after the port valid. When both rails present a sample in one cycle,
rail A goes first and rail B takes one cycle more. Samples of one rail must be
at least 24 cycles apart.

6.3 Banks
---------

Each rail has one live bank (six coefficients and ``SHIFT``). Software writes
the shadow bank and sets the rail's bit in ``COMMIT``. At the next period
boundary the commit is armed (a commit completing in a boundary cycle is armed
at the following one), and the live bank is copied from the shadow bank in the
cycle the rail's next duty command is first held, which starts the next
partial-sum computation. One update therefore never mixes two banks. While the
rail is not running, an armed commit is copied at once. The ``COMMIT`` bit reads
1 through the cycle after the copy, and a commit completing in that cycle is
ignored. Shadow writes made while a commit is pending are copied if they land
before the copy, so software should wait for the bit to clear before writing
the bank again.

A commit that arms while the rail is stopped is therefore live before the rail
starts again, and the preset of section 6.4 is formed with the new ``SHIFT``.

Each rail resets to a bank designed for its full phase count in its build. The
rail count and rail index select it, so the six-phase rail, rail A (four
phases) and rail B (two phases) of the 4+2 build each start with their own
bank. The banks are a constant table generated with their design script
(``rtl/include/bvr_coef_gen.py``, run by hand and not by any make target).
The script models the rail as sampled once per phase slot, with 150 nH per
phase, 1.5 mF and 0.1 mOhm of ESR on the output, a 5 V input, a 0.8 V output,
the error scaling of section 5.2 and 330 ns from the error request to the
high-side edge that a duty change moves. Each bank has an integrator and a
complex pole pair on the ``2^-SHIFT`` grid and two real zeros. The script
keeps the banks with at least 50 degrees of phase margin and 6 dB of gain
margin that stay stable at the soft-start gain (section 5.2), follow the
soft-start ramp of 1 mV per period at that gain within 20 error codes, and
hold a load step of 5 A per phase within 24 mV in a time-domain model of the
phases. The six-phase bank must also restart without more than 129 mV of
overshoot from an output 46 mV below a set-point code of 0. The four- and
two-phase banks must restart after an OV crowbar without an OV. In that model
the output starts 150 mV below a code of 0 with no load, which covers the
147 mV measured on rail B after a crowbar from 1.2 V, and the code ramps
towards 0.8 V at the soft-start gain. No error sample may then be taken as OV
under the soft-start rule of section 7.2, so the overshoot must stay inside
the error window. Of these banks it takes the one that moves the duty least
for an error code toggling at the sample rate, and within 10 % of that the one
with the strongest integral term.

The table below gives the reset banks and their figures on that model. The
duty moves are in ticks for one error code at full phase count: the move at
once (B0), the amplitude for a code toggling at the sample rate, and the
integral term's move per sample.

========  ======  =====  ======  ==  ===  ==  =====  =========  ======  =======  ====  ========  ========
Rail      B0      B1     B2      A1  A2   A3  SHIFT  Crossover  Phase   Gain     Move  Toggling  Integral
                                                                margin  margin
========  ======  =====  ======  ==  ===  ==  =====  =========  ======  =======  ====  ========  ========
6 phases  -10804  21105  -10307  9   -7   2   2      124 kHz    50 deg  11.5 dB  169   120       0.38
4 phases  -7143   13910  -6772   9   -7   2   2      85 kHz     50 deg  12.2 dB  112   79        0.31
2 phases  -13572  26108  -12556  17  -13  4   3      55 kHz     53 deg  13.0 dB  106   78        0.42
========  ======  =====  ======  ==  ===  ==  =====  =========  ======  =======  ====  ========  ========

Software can load any other bank through the shadow registers.

6.4 Preset
----------

A rail starts running together with its preset strobe and duty from the
sequencer (section 8.3). In that cycle the duty is clamped to ``[UMIN, UMAX]``,
lower bound first, giving ``U0 = duty * 256``. The history becomes
``u[n-1] = u[n-2] = u[n-3] = U0`` and ``e[n-1] = e[n-2] = 0``, and the pending
partial sum becomes ``U0 * 2^SHIFT`` with ``SHIFT`` of the live bank. The first
update is therefore ``u = clamp((B0 e[n] + U0 * 2^SHIFT) >>> SHIFT)``, and the
updates after it follow section 6.1. For a bank with an integrator
(``A1 + A2 + A3 = 2^SHIFT``) this is the filter's steady state at zero error.
The duty command holds the clamped preset from the next cycle, with no duty
valid pulse. A sample that reaches the compensator in the preset cycle is
applied after the preset. The partial sum is 42 bits wide, so ``SHIFT`` must
not exceed 19 when a preset is used.

7. Balance and Protection
=========================

7.1 Current sharing
-------------------

Once per period, for each switching phase ``k`` of a rail with ``N`` switching
phases, the sharing loop forms ``d_k = N * I_k - sum(I)`` over the rail's
switching phases from the latest filtered mid-pulse samples and integrates it.
The trim is

``trim_k = -clamp((integral_k >>> SHARE_SHIFT) + (d_k >>> SHARE_PSHIFT), TRIM_LIMIT)``

in signed ticks, with the integral held within ``+-(TRIM_LIMIT << SHARE_SHIFT)``
and ``TRIM_LIMIT`` at most 511. The proportional term damps the loop, because
the phase current already integrates its trim. The trims of a rail sum to about
zero. A phase that stops switching, or a rail that is not running, has its
integral and trim cleared one cycle later. New trims are visible 7 cycles after
the period boundary.

The rail current (``IRAIL``) is the sum of the latest filtered mid-pulse samples
of the rail's switching phases, in 100 mA, updated 3 cycles after each period
boundary. The sum is taken in the boundary cycle. It holds the phases whose
``bvr_seq_phase_on`` is high in that cycle and, for each, the latest mid-pulse
sample whose port valid came at least 3 cycles before it, so a sample that
arrives in the last two cycles of a period counts from the next boundary. The
sharing loop of a boundary runs over the same phases and samples as ``IRAIL`` of
that boundary, and a phase with no mid-pulse sample since reset counts as 0.

7.2 Faults
----------

The table below gives the detection and response for every fault. Faults latch
per rail in the ``FAULTr`` register and are cleared by writing one. Once every
cause bit of a rail is clear, the rail returns to OFF and restarts from soft
start if it is enabled. Stage-fault and shoot-through flags count only after
they have been seen high on 2 consecutive cycles after the synchronizer.

=======================  ============================================  ================================
Event                    Detection                                     Response
=======================  ============================================  ================================
Overcurrent, cycle       Raw phase-current sample above ``OC_LIMIT``,  ``oc_cut`` for that phase
                         before median and range                       (section 4.3), counted
Overcurrent, persistent  Filtered sample above ``OC_LIMIT`` in         Rail fault OC, all off
                         ``OC_PERSIST`` consecutive periods
Overvoltage              Error above ``OV_THR`` on 2 consecutive       Rail fault OV, crowbar
                         samples
Undervoltage             Error below ``UV_THR`` on ``UV_COUNT``        Rail fault UV, all off
                         consecutive samples, in REGULATE
Stage fault              Qualified flag of any phase of the rail       Rail fault STAGE, all off
Error ADC stale          Section 5.3                                   Rail fault ERR_STALE, all off
Error ADC frozen         Section 5.3                                   Rail fault ERR_FROZEN, all off
Shoot-through            Qualified flag, one event per rising edge     Back-off and floor raise
                                                                       (section 9), counted, IRQ
Shoot-through at 205     Every edge to be backed off already has its   Rail fault SHOOT, all off
                         floor at 205 (section 9)
=======================  ============================================  ================================

Every cause latches in SOFT_START and REGULATE. A stage fault also latches in
OFF and FAULT. The other causes are ignored in OFF and FAULT, so an undervoltage
behind an OV crowbar cannot turn the crowbar into all-off. A rail in FAULT is
all-off unless OV is its only cause, in which case it is crowbarred.
``OC_PERSIST`` = 0 and ``UV_COUNT`` = 0 act as 1.

The OV check compares each error with the code it was taken against. On a
rising soft-start ramp, that is in SOFT_START with the code below ``TARGET``,
an OV latches only if the latest error sample of the rail also shows the
output above ``TARGET`` (an error above ``(TARGET - code) / 2`` codes) or reads
full scale (+127). In soft start the OV level is therefore the higher of the
code plus ``OV_THR`` and ``TARGET``, but never more than 254 mV above the code,
the top of the error window. It is never above the level in REGULATE, so a
real overvoltage in soft start is still crowbarred. The table below gives the
OV level for each case.

+-----------------------------------+---------------------------------------------+
| Rail and code                     | OV when the output is above                 |
+===================================+=============================================+
| REGULATE, or code at or above     | code + ``OV_THR``                           |
| ``TARGET`` in SOFT_START          |                                             |
+-----------------------------------+---------------------------------------------+
| SOFT_START, code below ``TARGET`` | max(code + ``OV_THR``, ``TARGET``), at most |
|                                   | code + 254 mV                               |
+-----------------------------------+---------------------------------------------+

The rule allows a restart from below 0 V. When the gates of a crowbarred rail
turn off, the current that the crowbar built returns through the high-side
body diodes and draws the output down, 112 mV below ground on rail A from
1.0 V and 147 mV on rail B from 1.2 V. The code cannot follow the output below
0, so the compensator starts on a large negative error and lifts the output
with tens of amperes, which near 0 V the phases shed only at ``Vout / L``. The
output then overshoots a code of a few mV by more than ``OV_THR`` while it is
still far below ``TARGET``. The reset banks of section 6.3 keep that overshoot
inside the error window.

8. Sequencer
============

8.1 Rail states
---------------

Each rail has the states OFF, SOFT_START, REGULATE and FAULT. A rail is enabled
when its pin and its ``CTRL.RAIL_EN`` bit are both high. The pin passes a
two-flop synchronizer, so a change of the pin is seen 2 cycles later. Enabling
an idle rail starts soft start, in which the set-point code moves by 1 mV every
``SLEW`` periods towards ``TARGET`` with all of the rail's phases switching
(``SLEW`` = 0 acts as 1). Soft start begins at the output voltage (section 8.2),
so an output charged above the target is brought down to it at the same slew.
After a fault has been cleared the rail stays in OFF for 16 periods before it
may restart, because an OV crowbar leaves the output filter ringing with large
inductor currents, and with every gate off the body diodes end that within a few
periods. Soft start runs at reduced error gain (section 5.2), and the step to
full gain kicks the derivative term by the error at that moment. The rail
therefore waits at the target for a small error. Only error samples that arrive
after a period boundary closing a whole period in which the code was at the
target and the rail's phases were switching are counted. That whole period is
the one that begins at the boundary at which the code steps to ``TARGET``, or at
the first boundary of SOFT_START when the code starts there. A sample counts
when it reaches the sequencer (2 cycles after its port valid) after that
period's closing boundary cycle. The rail enters REGULATE on the first counted
sample that reads -1, 0 or +1, or 255 periods after that boundary if none does.
A sample taken before switching began never counts, because a loaded output
falls while the rail is off (60 A takes 40 mV from 1.5 mF in 1 us), and a zero
read before the first pulse says nothing about the output once the phases start.
A change of ``TARGET`` in soft start restarts the wait at the boundary at which
it goes live. In REGULATE the code follows later changes of ``TARGET`` at the
same slew. A written ``TARGET`` goes live at a period boundary (section 12), and
the sequencer acts on it at the following boundary, so the code takes its first
step ``320 x SLEW + 1`` cycles after the value went live, and later steps
``SLEW`` periods apart. Disabling a rail returns it to OFF in the cycle after
the disable is seen. A cycle latched in that first cycle of OFF runs with the
last duty command and trim, and one latched later has a high-side pulse of Dmin.
Its phases run the cycles that they latch before the next boundary, at which
``N`` becomes 0, and then stop at their next starts as shed phases do
(section 3).

8.2 Set point while stopped
---------------------------

The output can still be charged when a rail starts. A 1.5 mF output at light
load holds most of its voltage for milliseconds after a fault. While a rail is
in OFF, and in FAULT while it is all-off, every checked error sample ``e`` (2 mV
codes) moves the rail's code to ``clamp(code + 2 e, 0, 1023)`` in the next
cycle. The code therefore follows the output up to the DAC's full scale of
1023 mV. A crowbarred rail holds its code. The error window is only 256 mV
wide, so a full-scale code (127 or -128) moves the code by 254 or 256 mV
without showing where the output is.

A rail in OFF moves to SOFT_START only when all of the following hold:

- the rail is enabled and the 16-period hold after a fault has passed;
- an error sample has been taken while stopped since reset, and the latest one
  was below full scale;
- an error sample has been taken while stopped and enabled since the latest
  enable, with the rail enabled (after the pin synchronizer) in the cycle the
  sample reaches the sequencer, 2 cycles after its port valid, so that the code
  and the falling flag of section 8.3 are fresh;
- an input-voltage sample has been taken since reset;
- the code, the input-voltage reciprocal, the falling flag and ``DT_LH``
  (section 8.3) have held their values for at least 5 cycles, the current one
  included.

The input-voltage reciprocal changes 5 cycles after the later of the two
conversions of its input V and I request ends (its port valid or stale cycle).
The error converter must answer, and the set-point DAC settle, before the next
error request, so that every sample reflects the code set by the one before.

8.3 Compensator preset
----------------------

In the first cycle of SOFT_START the sequencer pulses the rail's preset strobe
with the duty for the starting code. The duty is formed without a divide from
the latest input-voltage sample ``v`` (2 mV codes). With ``L`` the position of
the leading one of ``v`` and ``i`` the seven bits that follow it (zero-filled
below bit 0), the table entry is
``R_i = round(2^27 / (2048 + 16 i + 8))`` and the preset is

``D = min((5 * code * R_i) >> (6 + L), 16383)``

with ``D = 0`` for a code of 0 and ``D = 16383`` for ``v = 0`` and a nonzero
code. ``D`` approximates ``code * 5120 / v``, the duty of a lossless buck in
ticks, within 0.4 % plus 2 ticks.

The dead time before the high-side pulse adds to the time the switch node is
high only when the inductor current is negative as the low side turns off,
because only then does the high-side body diode pull the node up through
DEAD_LH. That holds at light load, where the ripple reaches below zero. At heavy
load the valley current is positive and the node follows the gate. The preset
is therefore chosen as listed below, with ``DT_LH`` the live value of the
rail's first phase (phase 0, or phase 4 for rail B) in the cycle that decides
the start (the last cycle of OFF).

=============================================  ===========================
Output while the rail was stopped              Preset
=============================================  ===========================
Falling                                        ``D``
Holding its charge                             ``max(D - DT_LH, 0)``
=============================================  ===========================

The output is taken as falling when the latest error sample taken while stopped
reads -2 or less and the sample before it was below full scale. That sample is
then the output's fall over one slot, which is the rail's load current times
the slot time over the output capacitance. Two codes (4 mV) are about 6 A per
phase on a 1.5 mF output, above the 2.2 A per phase at which the valley current
of a 150 nH phase turns positive at 0.8 V, so a rail started between the two
begins up to ``DT_LH`` ticks low. A load that comes on within the last slot
before the start is seen only in part.

The preset does not follow the rail current of section 7.1. That current is the
sum of the phase currents, which are zero at every start because every phase
has been off, and it reaches the load current only once the inductor currents
have caught up, after the compensator has taken over the duty. The compensator
takes the preset as described in section 6.4.

8.4 Active phase count
----------------------

The active count ``N`` changes only at period boundaries. It becomes 0 at the
first boundary in OFF or FAULT and is ``N_full`` in SOFT_START. In REGULATE a
nonzero ``FORCE_N`` forces it (clamped to ``[1, N_full]``) from the first
boundary in REGULATE. Otherwise, with ``AUTO`` set, the filtered rail current
``acc >>> 4`` sets it, where ``acc += IRAIL - (acc >>> 4)`` at every ``IRAIL``
update. The filter runs from reset in every rail state. One phase is added when
the filtered current exceeds ``N * ADD_THR``, and one phase is shed after it has
stayed below ``(N - 1) * SHED_THR`` for ``DWELL`` periods. All phases are added
at once when the error leaves ``+-ERR_BAND`` (a sample counts at the first
boundary cycle at or after its arrival at the sequencer, 2 cycles after its port
valid). With ``AUTO`` clear and ``FORCE_N`` zero, all phases switch. A written
``FORCE_N`` is used from the boundary after the one at which it went live.

9. Dead-Time Store
==================

The store holds the 12 live dead times and the 12 floor registers. Every value
it hands the DPWM is clamped to ``[max(floor, hard floor), 205]``. The floor in
use saturates at 205 whether written or raised, and ``FLOOR`` reads back the
written value (saturated at 205), not a raised one. Hardware only raises
floors, and software can lower them. Live values and floors change only at
period boundaries. The stored live value is clamped to its floor at every
boundary, so a floor later lowered does not bring back an older value.

Each rail has four load bands, selected at each boundary by ``IRAIL`` as it
stands in that boundary cycle, with thresholds ``THR1 < THR2 < THR3`` and
hysteresis ``HYST``. The band moves up past ``THRk`` when the current exceeds
``THRk + HYST`` and down when it falls below ``THRk - HYST``, so one large step
can cross several bands at once. On a band change every edge of the rail loads
its learned optimum for the new band when one is valid, and otherwise the table
entry of the band and edge type, clamped to its floors. A dead-time write from
software (``DT_CMD``) loads that phase's two edges at the next period boundary,
whether or not ``OPT_EN`` is set. The optimizer takes A from the live values
when it starts a decision, so after ``DT_CMD`` has been written with the
optimizer disabled, its first decision starts from the written values and not
from 205 ticks.

A qualified shoot-through event on phase ``i`` is charged to the cycle of that
phase that produced it. This is the last cycle whose ``bvr_dpwm_start`` came in
or before the clock cycle in which the flag was first high at ``bvr_shoot_i``.
The qualified event (``bvr_prot_shoot``) is high exactly 4 cycles after that
clock cycle (two synchronizer stages and two of qualification), so in terms of
the event it is the last cycle that started at least 4 cycles earlier. A flag
first high in the cycle of a ``bvr_dpwm_start`` is charged to the cycle that
starts there, and one first high in the cycle before it to the previous cycle. When the power stage raises its flag in
the clock cycle of the offending edge, this is the cycle that owned the edge,
because the LS-on edge of a cycle lies at least ``32 + MIN_PULSE`` ticks before
the next start and the HS-on edge never precedes its own start.

A cycle is charged with the dead times it was latched with (``bvr_dpwm_latch``)
and with the edges of its phase that the optimizer group held at a B setting
shorter than A at that latch. The edges an event backs off follow from that
cycle alone, as the table below shows. A cycle latched with no group running,
with the group at its A setting, or with a group on other edges or on the other
rail shortened neither edge of phase ``i``, so the event backs off both.

====================================================  ====================
Cycle latched with                                    Edges backed off
====================================================  ====================
B live, shorter than A on one or both edges           The shortened edges
No B live, or B shortening neither edge of phase i    Both edges
====================================================  ====================

The rule holds whether or not the group is still running when the event
arrives, so a late flag from a B cycle backs off only the edges that B
shortened, even after another phase's event has discarded the group. At the
next period boundary the floor of each backed-off edge is raised to the value
its cycle ran with plus ``BACKOFF``, saturated at 205. The live value of the
edge, after the loads of the same boundary, moves up by ``BACKOFF``
(saturating at 205) and is clamped to the new floor. When every edge to be
backed off already has its floor at 205, after any software floor write of the
same boundary, a rail fault is raised instead. Events of one phase that arrive
before the boundary, including in the boundary cycle itself, are applied
together, with the union of their edges and, on each edge, the largest raise.
A phase that has started no cycle since reset is charged with 205 ticks on
both edges and no B setting.

The boundary at which an event of phase ``i`` is applied starts a hold on that
phase, because the phase may already have latched its next cycle with the old
dead times and flag once more. A held phase's events are still counted and
still flag the estimator window, but they cause no back-off, floor raise, rail
fault or group abort. The hold ends with the first ``bvr_dpwm_start`` of the
phase whose ``bvr_dpwm_latch`` came in a cycle after the boundary cycle. An
event (``bvr_prot_shoot``) in the cycle of that start is still ignored, and one
in the following cycle acts. A latch in the boundary cycle
itself sees the old values and does not end the hold. Reset clears every hold.

An event acts in the same way whatever the state of its phase's rail. It is
counted, raises the interrupt, flags the estimator window, drops a running
decision and backs off its edges with a floor raise. Only the rail fault
SHOOT is ignored in OFF and FAULT (section 7.2).

Where events meet at one period boundary on one edge, they are applied in the
order optimizer move, band load, software ``DT_CMD`` write, software ``FLOOR``
write, shoot-through back-off and floor raise. A load is clamped to the floor
that stands after the software floor write of the same boundary, so one update
can lower a floor and write a value below the old one. A raise always survives
a software floor write in the same period.

10. Input Power Estimator
=========================

10.1 Groups and windows
-----------------------

The estimator measures input power over a group of four windows, named W1 to
W4 in time order. Each window is ``W = 32 (WIN + 1)`` periods long and is
preceded by ``SETTLE`` periods that are not accumulated. Every window holds
``2W`` products of 12 x 12 bits in a 35-bit sum. The V and I sample instants
walk across one phase slot over 32 periods, so the remaining ripple averages
out over every window. While no group runs, the estimator runs back-to-back
monitor windows of ``W`` periods with the same window flags, so the optimizer
can see a clean window pass. The first monitor window starts at the first
boundary after reset, and a monitor window closes at the first boundary at
which it has run ``W`` periods, with ``W`` as live there.

The optimizer starts a group with a one-cycle pulse (``bvr_opt_group_start``)
that carries the group's order (``bvr_opt_group_order``), a mark for the
first group of a decision (``bvr_opt_group_first``), the group's rail
(``bvr_opt_group_rail``), its edge type (``bvr_opt_group_type``, 0 for LH and
1 for HL edges) and its dead-time difference ``delta``
(``bvr_opt_group_delta``, 12 bits signed), the sum over the group's edges of B
less A in ticks. The estimator accepts the start when it is not busy and
ignores it otherwise, and it keeps the values of the accepted start for the
group's result. It is busy
(``bvr_pe_busy``) from the cycle after the accept through the cycle of the
group result (section 10.5) or of an abort. A group runs in one of the two
orders below, and the estimator tells the optimizer at which period boundaries
to apply B and to return to A (``bvr_pe_apply_b``, ``bvr_pe_apply_a``, high in
the boundary cycle).

=====  ========  ========================  ===================================
Order  Windows   Apply B at the start of   Return to A at
=====  ========  ========================  ===================================
0      A-B-B-A   W2's settle               W4's settle
1      B-A-A-B   W1's settle and W4's      W2's settle and the boundary that
                 settle                    ends W4
=====  ========  ========================  ===================================

With ``SETTLE`` = 0 a window's settle starts at the boundary that starts the
window.

10.2 Lead-in
------------

The group begins, with the start of W1's settle, after a lead-in of ``L``
whole periods drawn at the accept. ``L`` runs from 0 to ``2^m - 1``, with
``2^m`` the largest power of two not above ``W + SETTLE`` (``WIN`` and
``SETTLE`` as live in the accept cycle), so ``m`` is 8 with the reset values.
The lead-in puts a periodic disturbance at a random phase against the windows
of each group.

``L`` comes from a 16-bit Fibonacci LFSR with the polynomial
``x^16 + x^14 + x^13 + x^11 + 1`` and the reset seed ``0xACE1``. One step
forms ``b = s[0] ^ s[2] ^ s[3] ^ s[5]`` and shifts it in from the top
(``s <= {b, s[15:1]}``). Every accepted start advances the LFSR by exactly 16
steps, so the state from the next cycle on is 16 new sequence bits, and
``L`` is its low ``m`` bits. An abort does not rewind the LFSR, and only reset
reseeds it. The first state drawn after reset is therefore the seed advanced
by 16 steps.

The lead-in ends, and the group begins, at the ``(L + 1)``-th period boundary
after the accept cycle (``bvr_pe_group_begin``). A boundary in the accept cycle
itself does not count, so ``L = 0`` begins the group at the first boundary
after the accept. The lead-in periods belong to no group. The monitor windows
go on through them, closing and reporting as usual, and the monitor window
still open when the group begins is dropped without a report.

10.3 Statistics
---------------

From the window sums, the contrasts below are formed exactly, shifted right
arithmetically by 8 and saturated to ``+-(2^23 - 1)``. Every rule below uses
these truncated values.

=====  =============================  =============================
Order  dP (B windows less A windows)  Z
=====  =============================  =============================
0      ``W2 + W3 - W1 - W4``          ``W1 - 3 W2 + 3 W3 - W4``
1      ``W1 + W4 - W2 - W3``          ``W1 - 3 W2 + 3 W3 - W4``
=====  =============================  =============================

``Z`` is free of the level, of the A-to-B step and of linear and quadratic
drift, and its variance is five times that of ``dP``.

The statistics advance by pairs. A pair is a clean group of order 0 followed
by a clean group of order 1 of the same decision. A flagged group of either
order changes none of the values of this section, so the rerun of a flagged
group continues the pair it belongs to. A clean group of order 0 is held
pending with its ``dP``, ``Z``, ``C`` and ``delta``, and it replaces any group
already pending. The pending group is dropped at the accept of a start marked
first and when a pair completes. A clean group of order 1 completes a pair
with the pending group, and the pair load test of section 10.4 then decides
whether the pair is clean or flagged. A clean group of order 1 that finds no
group pending completes no pair and changes nothing.

For the current decision the estimator keeps the pooled sum ``S`` of the
``dP`` of the groups of its clean pairs, their count ``n`` and the number
``j`` of its clean pairs. All three, and the pending group, are cleared at the
accept of a start marked first. ``S`` is a 29-bit signed value, and ``n`` and
``j`` saturate at 31. The running variances ``V`` and ``V_D`` are 46-bit
values. Both read ``VAR_INIT`` after reset and after a write to
``PE_VAR_INIT`` goes live, until the next clean pair.

A clean pair, with ``dP1`` and ``Z1`` from its order-0 group and ``dP2`` and
``Z2`` from its order-1 group, updates the values in the steps below. Each
update uses the values as they stand after the one above it, and a flagged
pair makes none of them.

====  ========================================================================
Step  Update
====  ========================================================================
1     For ``dP1`` and then ``dP2``: when ``n < 31``, ``S <- S + dP`` and
      ``n <- n + 1``, and otherwise neither changes
2     ``V <- V + floor((Z1^2 - V) / 2^VAR_SHIFT)``, and then
      ``V <- V + floor((Z2^2 - V) / 2^VAR_SHIFT)``
3     ``D = dP1 - dP2`` saturated to ``+-(2^23 - 1)``, and
      ``V_D <- min(2^46 - 1, V_D + floor((floor(5 D^2 / 2) - V_D) / 2^VAR_SHIFT))``
4     ``j <- j + 1``, saturating at 31
====  ========================================================================

``D`` is free of the level, of the A-to-B step and of linear drift. With the
random lead-in its variance is twice that of ``dP`` for a disturbance that the
lead-in decorrelates, so ``5 D^2 / 2`` is on the scale of ``Z^2``, and ``V_D``
sees a disturbance near the window rate that ``Z`` misses.

After the updates the pooled test runs on ``S`` and ``n`` with
``Vmax = max(V, V_D)`` taken before step 2, and with ``K`` scaled by the look
factor ``T``. ``T`` is entry ``min(max(j - P, 0), 15)`` of the look table
``BVR_LOOK_K`` (section 11.1), with ``j`` after step 4 and ``P = PAIRS``
(``OPT_POOL``, 0 acting as 1). Entry 0 is 1.0, so the first ``P`` pairs of a
decision test against ``K`` itself. ``K`` and ``T`` each carry 4 fractional
bits, and in integers the test holds when

``5 * S^2 * 2^16 > n * (K * T)^2 * Vmax``

The verdict is "B better" when ``S < 0`` and the test holds, "A better" when
``S > 0`` and the test holds, and inconclusive otherwise. A flagged pair runs
no test.

10.4 Flags
----------

A window is flagged by any of the events below inside its settle or
accumulated periods, or by its reject or load test. A rail that stays OFF or in
FAULT for the whole window adds no flag through its error, state or set point,
but a change of its phase count or band still flags the window. A window's
span runs from the boundary cycle that starts its settle up to, and not
including, the boundary cycle that ends it, and a monitor window's from its
start boundary.

=========================  ===================================================
Source                     Condition
=========================  ===================================================
Error band                 Error sample of a rail in REGULATE with
                           ``|error| > ERR_BAND``, counted in the cycle it
                           reaches the compensator (2 cycles after its port
                           valid)
Rail state                 Any state change, or any rail in SOFT_START
Phase count, load band     Any change. A change is seen in the cycle after
                           its boundary, so it does not freeze that
                           boundary's start or B.
Set point                  A cycle in which a rail is in REGULATE and its
                           set-point code (``bvr_vset_code_o``) differs from
                           the code of the cycle before
Shoot-through and writes   Any event (``bvr_prot_shoot``), or a ``DT_CMD`` or
                           ``FLOOR`` write. A write flags the window in the
                           boundary cycle that loads it, after that
                           boundary's B or A.
Rejects                    Input V and I rejects of the window's accumulated
                           periods above ``REJ_LIMIT``, from the reject that
                           takes the count above it
Load                       Window rail-current sum differs from the previous
                           window's by more than ``LOAD_DELTA x W``, on any
                           rail
=========================  ===================================================

A rail's window current sum is the sum of the ``IRAIL`` values published
during the window's accumulated periods (one per period). W1, and the first
monitor window after reset or an abort, have no previous window for the load
test. A reject is counted 3 cycles after its sample's port valid or stale
cycle. A reject counted in the boundary cycle that ends a window belongs to
that window, and one counted in a settle period enters no window, because
held samples there are not accumulated. A set-point ramp on a regulating rail moves input power
by watts while the error stays in band and the rail current, and so ``C``,
stays flat, which is why the set point is a source of its own.

A group is flagged when any of its four windows is flagged, so every event of
the table counts from the boundary that starts W1's settle to the boundary
that ends W4, settle periods included and lead-in excluded. It is also flagged
when a rail was in REGULATE in the boundary cycle that begins the group and is
not in REGULATE in the boundary cycle that ends W4, and when its load contrast
exceeds the limit below. A group is also flagged when a boundary that applies B
finds the optimizer's hold standing (section 11.2), because the optimizer
withholds B there, so such a group can have four clean windows and still
measure nothing but A. Each window is reported 3 cycles after the boundary
cycle that closes it, flagged or clean, and the monitor window dropped at a
group's begin is not reported. When that window's flag is not up and its
reject count first exceeds ``REJ_LIMIT`` in the boundary cycle that begins the
group, W1 is flagged instead, so the rejects still set the hold. The hold is
set in the cycle after any cycle in which the current window's flag is up (an
event of the table above has been seen since the window's span began) and in
the cycle after a flagged report.
It is cleared in the cycle after a clean report, unless the current window's
flag is up in the report cycle. A boundary that applies B finds the hold
standing when the hold is set or the current window's flag is up in that
boundary cycle. Reset clears the hold.

The load contrast is

``C = sum over rails r of VSET_r * (IB_r - IA_r)``

over the rails in REGULATE in the boundary cycle that ends W4. ``VSET_r`` is
the rail's set-point code in mV (``bvr_vset_code_o``) in that cycle, and
``IB_r`` and ``IA_r`` are the sums of the rail's window current sums over its B
windows and over its A windows. ``C`` is in units of 0.1 mW x period, and
``C / 2W`` is the mean output power of the B windows less that of the A
windows. The group is flagged when ``|C| > 2W x LIMIT``, with ``LIMIT``
(``PE_CONTRAST``) in 0.1 mW.

The reset value of ``LIMIT`` is 4,000 (400 mW), a loose limit for gross load
events. The phase currents are sampled in the high-side pulse, and a
dead-time step moves the measured rail current (section 10.6), by up to about
310 mW at a 64-tick common-mode step at 20 A. A contrast that comes from the
group's own B setting flags every rerun of the group, so the group limit must
stay above it. The check catches a load that toggles or turns round sharply
inside a group (a 5 A toggle at the window rate gives up to 2 W, and a ramp of
1 A per window that turns round in mid-group about 800 mW). A linear ramp
gives a contrast near zero, and the bias of a smooth turn is close to
quadratic, which the mirrored orders of a decision cancel (section 11.1).

A load disturbance biases the pooled sum of a pair by about
``(C1 + C2) / 2W`` over the stage efficiency, because ``dP`` and ``C`` are
both B less A in either order. Every completed pair therefore runs a pair load
test, against the reading offset ``O`` that the pair's own dead-time
difference predicts. With ``x = delta1 + delta2`` and ``a`` the offset
coefficient (section 10.6) of the rail and edge type of the order-1 group,
before this pair's learning step,

``O = floor(a * x * (WIN + 1) / 4)``

which is ``a / 256`` per tick of ``x`` times ``2W``, in the units of ``C``. The
pair is flagged when ``|C1 + C2 - O| > 2W x PAIR_LIMIT``, with ``PAIR_LIMIT``
(``PE_PAIR``) in 0.1 mW and ``WIN`` as live when the pair completes. ``C1``
and ``C2`` are the groups' contrasts as reported. They never saturate in a
clean group, because ``2W x LIMIT`` is below ``2^27``. A flagged pair leaves
the pool, and the optimizer runs the whole pair again.

10.5 Group result
-----------------

The estimator reports every group that ends without an abort exactly 72 cycles
after the boundary cycle that ends W4 (``bvr_pe_verdict_vld``). The flags and
the verdict of that cycle are listed below for each kind of group.

=================================  ==========  =========  =========  ===========
Group                              group_flag  pair_flag  pair_done  verdict
=================================  ==========  =========  =========  ===========
Flagged, either order              1           0          0          0
Clean, order 0 (held pending)      0           0          0          0
Clean, order 1, no group pending   0           0          0          0
Clean, order 1, pair flagged       0           1          0          0
Clean, order 1, pair clean         0           0          1          test result
=================================  ==========  =========  =========  ===========

The signals are ``bvr_pe_group_flag``, ``bvr_pe_pair_flag``,
``bvr_pe_pair_done`` and ``bvr_pe_verdict`` (1 B better, 2 A better, 0 when no
test ran). ``dP``, ``Z`` and ``C`` of the reported group are shown from the
same cycle, and so is every value the result changes. A clean pair changes
``S``, ``n``, ``V``, ``V_D`` and ``D`` (``bvr_pe_d``, the last clean pair's
``D``). Every completed pair, flagged or clean, changes ``C1 + C2`` and ``O``
(``bvr_pe_pair_c`` and ``bvr_pe_pair_o``, each saturated to 32 bits) and its
offset coefficient (``bvr_pe_offs``). All of these read 0 after reset, except
``V`` and ``V_D``, which read ``VAR_INIT``, and the coefficients, which read
their reset values.

An abort (``bvr_opt_group_abort``) acts while the estimator is busy, in the
lead-in, the windows or the 72 cycles after W4. It ends the group with no
result and no change to the values of section 10.3 or to the offset
coefficients, and the estimator starts a new monitor window at the next
boundary. Until then the aborted window, with its flag, stays the current
window. A reject count that first exceeds ``REJ_LIMIT`` after the abort cycle
does not flag it, because no sample is accumulated after the abort. An abort
does not stop the report of a window that closed before it, which is made 3
cycles after its closing boundary and sets or clears the hold as usual. A
group held pending stays pending, and the start that follows a drop is marked
first, which clears it.

10.6 Reading offset
-------------------

The phase currents are sampled in the middle of the high-side pulse, and a
dead-time step changes the inductor current around that instant, so the
measured rail current, and with it ``C``, moves with B less A even at a steady
load. The
estimator learns this offset as one coefficient ``a`` per rail and edge type,
signed 16 bits with 8 fractional bits, in 0.1 mW of ``C / 2W`` per tick of
``x``. ``bvr_pe_offs`` holds the four coefficients as {rail 1 HL, rail 1 LH,
rail 0 HL, rail 0 LH} from bit 63 down, and the rail-1 half reads 0 in the
six-phase build.

Every completed pair, flagged or clean, takes one learning step on the
coefficient it was tested with, after its test. With ``E = C1 + C2 - O`` and
``x`` as in section 10.4, a pair with ``x = 0`` changes nothing. Otherwise the
step is

``h = OFFS_SHIFT + max(bitlen(|x| - 1), 8) + bitlen(WIN) - 2``

``a <- a + sign(x) * floor(E / 2^h)``, saturated to ``[-32768, 32767]``

where ``bitlen(v)`` is the number of bits of ``v`` without leading zeros
(``bitlen(0) = 0``), and ``floor`` rounds toward minus infinity. The
coefficients are kept through band changes, aborts and drops, and only reset
returns them to their reset values.

Without noise ``E`` is ``(a_true - a) * x * 2W / 256``, so one step removes the
fraction ``g = |x| * 2W / 2^(h + 8)`` of the coefficient's error. Because
``2^(bitlen(WIN) + 6)`` is at least ``2W`` and ``2^max(bitlen(|x| - 1), 8)``
is at least ``|x|``, ``g`` never exceeds ``2^-OFFS_SHIFT``, and the learning
is stable for every ``x`` and window length. For ``|x|`` from 129 to 256,
from 257 to 512 and so on, and a ``W`` that is a power of two, ``g`` lies
between ``2^-(OFFS_SHIFT + 1)`` and ``2^-OFFS_SHIFT``. Below 256 ticks of
``x`` the step shrinks in proportion to ``|x|``, because such a pair (a trim
edge moves ``x`` by 2 ticks per tick of step) tells little about the
coefficient, and its noise would otherwise move ``O`` of the next
common-mode pair by many times the pair limit.

The reset values below were derived from the six-phase convergence tests at
20 A (seeds 61 and 63) and 60 A (seeds 62 and 64) against the plant model
(0.8 V, ``W`` = 256, ``G`` = 8, 3 LSB rms noise on the input current, from the
power-on dead times), with ``C`` and ``delta`` recorded for every group. The
runs gave 142 pairs, 65 of them common-mode pairs (``|x|`` of 192 ticks or
more). The 20 A run of seed 63 reached its wall-clock limit after 81 groups,
and its pairs up to there are included.

=========================  ==============  ==================================
Value                      Reset           Meaning
=========================  ==============  ==================================
LH coefficient, each rail  -268 (0xFEF4)   -0.105 mW per tick of ``x``
HL coefficient, each rail  490 (0x01EA)    0.191 mW per tick of ``x``
``OFFS_SHIFT``             3               Learning step of 3/32 at the reset
                                           window and every common-mode step
``PAIR_LIMIT``             2,500           250 mW of ``(C1 + C2) / 2W``
=========================  ==============  ==================================

At 20 A the offset has opposite signs on the two edge types. The first
common-mode pairs, which shorten every edge by 16 ticks from 205, raise
``(C1 + C2) / 2W`` by 83 to 128 mW on LH and lower it by 66 to 83 mW on HL.
The offset is far from linear in the dead time. Per tick it changes by
several times from one step to the next and on LH it changes sign between
some neighbouring steps, and at 60 A it is mostly below the noise. One
coefficient per edge type therefore has to follow the dead times as the
decisions move them, and its reset value only has to start it near the offset
at both loads. Each reset value is the mean, with the two loads weighted
equally, of the coefficients measured on the common-mode pairs of its edge
type: LH -413 at 20 A (21 pairs) and -123 at 60 A (16 pairs), HL 599 (12
pairs) and 380 (16 pairs).

At a steady load ``C`` carries the noise of the phase-current readings. Over
the trim pairs of the same runs, whose reading offset is small,
``(C1 + C2) / 2W`` has a standard deviation of 20 mW at 20 A (34 pairs) and
32 mW at 60 A (32 pairs). Replaying the recorded pairs of each run through
the learning rule from the reset values gives the largest
``|C1 + C2 - O| / 2W`` below.

==============  ========  ========  ========  ========
``OFFS_SHIFT``  20 A, 61  20 A, 63  60 A, 62  60 A, 64
==============  ========  ========  ========  ========
1               145 mW    239 mW    113 mW    152 mW
2               152 mW    189 mW    98 mW     141 mW
3               154 mW    160 mW    95 mW     147 mW
==============  ========  ========  ========  ========

With ``OFFS_SHIFT`` = 3 the root mean square is 44 to 59 mW. The largest
residuals come from pairs whose dead times have moved far since the
coefficient last learned, and a larger shift averages the step-to-step
scatter of the offset better than it loses by following it more slowly.
``PAIR_LIMIT`` lies 1.5 times above the largest replayed pair, so a
common-mode step of up to 64 ticks at a steady load does not trip it, and
well under the contrast of a load that turns round inside a group (about
800 mW) or toggles near the window rate (up to 2 W).

With ``OFFS_SHIFT`` = 3 and ``W`` = 256, one learning step removes 3/32 of
the coefficient's error at the common-mode steps of 16, 32 and 64 ticks
(``x`` of 192, 384 and 768), so the error halves in 7 pairs. The first
common-mode pairs start from the reset values about 90 mW (LH) and 38 mW
(HL) from the offset measured there at 20 A, and about 75 mW (LH) and 14 mW
(HL) at 60 A, all under the pair limit. At a steady operating point the error
falls below 10 mW, half the steady-load noise of a pair at 20 A, after about
23 LH and 14 HL pairs at 20 A and 21 LH and 4 HL pairs at 60 A.

11. Dead-Time Optimizer
=======================

11.1 Decisions
--------------

The optimizer serves a rail that has been in REGULATE for ``OPT_SETTLE``
periods, with ``OPT_EN`` set. A decision perturbs exactly one edge group, and
no dead time moves before the decision ends. The rail first runs common mode,
alternating between the group of all HL edges and the group of all LH edges of
its switching phases, starting with HL. Once both edge types are converged, it
runs per-phase trim, with each switching edge as its own group in turn, and
trim then keeps running as tracking. Trim takes the rail's switching edges in
the order of their number (``2p`` for LH and ``2p + 1`` for HL of phase ``p``),
starting from the lowest after the rail's group state is reset, and after each
decision, clamp skip or drop at the rerun limit (section 11.2) it goes on to
the next switching edge of the rail, wrapping. In the 4+2 build the regulating
rails take turns, one decision, clamp skip or drop at the rerun limit each,
and a rail that is OFF or in FAULT gets no turn. A decision taken in the other
rail's turn and dropped by an event (section 11.2) leaves the turn with the
rail whose turn it was.

At the start of a decision the group's A is its live values, and its B setting
is A moved by one step in the current direction (the first direction is
shorter), clamped to the edge's effective floor and 205. When the clamp leaves
B equal to A on every edge of the group, the group is skipped and its
direction reverses, with no estimator group. When the clamp would also leave B
equal to A in the other direction, so that the group is held at its floors and
at 205, the group is marked converged. A clamp skip is not a decision.

A decision runs pairs of estimator groups on the same A and B. The first group
of each pair has order 0 (A-B-B-A) and the second order 1 (B-A-A-B). Only the
first start of a decision is marked first, so a rerun (section 11.2) is not
marked and counts in ``GROUPS``. When a pair completes (section 10.3), a
passing test ends the decision with its verdict, and an inconclusive test ends
it as inconclusive once the decision's pool limit of pairs has completed.
Otherwise the next pair starts. The optimizer issues each start 5 cycles after
a period boundary at which it is idle and not frozen (section 11.2) and the
estimator is not busy, so the next group of a decision follows the previous
result at the first such boundary. It takes at most one start or clamp skip
per boundary, and it is not idle at a boundary at which an event drops its
decision. An accepted move lands at the first boundary after the result that
ends the decision.

The pool limit is set by the decision as below. ``PAIRS``, ``PAIRS_MAX`` and
``MAX_STEP`` are taken as live in the result cycle that completes the pair,
``PAIRS`` and ``MAX_STEP`` with 0 acting as 1, and the step is the decision's
own (``bvr_opt_step``). A ``PAIRS_MAX`` below ``PAIRS`` acts as ``PAIRS``.

+----------------------------------------------------+-------------------------+
| Decision                                           | Pool limit in pairs     |
+====================================================+=========================+
| Common mode with its step at or above ``MAX_STEP`` | The larger of ``PAIRS`` |
|                                                    | and ``PAIRS_MAX``       |
+----------------------------------------------------+-------------------------+
| Common mode below ``MAX_STEP``, and every trim     | ``PAIRS``               |
| decision                                           |                         |
+----------------------------------------------------+-------------------------+

A step can lie above ``MAX_STEP`` only after ``MAX_STEP`` has been lowered.
In a clean run a common-mode step at the maximum moves input power by several
times the noise of one pair, so the first pair decides and the longer pool
costs nothing. Under a disturbance that raises the noise, the longer pool
keeps an inconclusive verdict at the largest step, which counts as a reversal,
from being taken on too little evidence. Trim starts at its maximum step and
its moves are small, so a longer pool there would only slow tracking.

Every start carries the group's rail, edge type and summed dead-time
difference on the side-band signals below. They are valid in the start cycle
and keep their values through the group's result or abort.

=========================  =====  =============================================
Signal                     Bits   Meaning
=========================  =====  =============================================
``bvr_opt_group_rail``     1      Rail of the group, 0 in the six-phase build
``bvr_opt_group_type``     1      0 for LH edges, 1 for HL edges
``bvr_opt_group_delta``    12     Sum over the group's edges of ``B - A`` in
                                  ticks, two's complement
=========================  =====  =============================================

A common-mode group has the type of its edges, and a trim group that of its
one edge (HL for an odd edge number). The delta is formed from the decision's
A and B after the clamp, so for edges ``e`` of the group it is the sum of
``B_e - A_e``, and every group of a decision carries the same value. It is
negative for a shorter step. For example, a common-mode HL group of six
phases at 205 ticks with a step of 16 towards shorter has ``B = 189`` on every
edge and a delta of -96, and with every HL floor at 200 the clamp gives
``B = 200`` and a delta of -30. Live values lie in [10, 205], so the magnitude
is at most 6 x 195 = 1,170.

The step, the direction and convergence follow the decisions, by the rules
below. Common-mode groups step up to ``MAX_STEP`` and trim groups up to
``TRIM_MAX_STEP`` (0 acting as 1 in both), and a trim group's first step is
the smaller of ``START_STEP`` and ``TRIM_MAX_STEP``.

+---------------------------------------------+----------------------------------+
| Decision                                    | Step and setting                 |
+=============================================+==================================+
| B better, same direction as the last accept | B becomes A, step doubles (up to |
|                                             | the group's maximum)             |
+---------------------------------------------+----------------------------------+
| B better, otherwise                         | B becomes A                      |
+---------------------------------------------+----------------------------------+
| A better                                    | Direction reverses, step halves  |
|                                             | (down to 1)                      |
+---------------------------------------------+----------------------------------+
| Inconclusive, before the group's first      | Step doubles (up to the group's  |
| reversal, step below the group's maximum    | maximum)                         |
+---------------------------------------------+----------------------------------+
| Inconclusive, after the first reversal or   | Direction reverses, step halves  |
| at the group's maximum                      | (down to 1)                      |
+---------------------------------------------+----------------------------------+

An inconclusive decision after the group's first reversal, or with the step
already at the group's maximum, is a reversal in every respect, like A better.
A step that straddles the minimum with equal loss at A and B is therefore
halved rather than repeated, and a group on a flat loss starts counting toward
convergence instead of repeating its largest step. Before the first reversal
an inconclusive decision doubles the step even after accepts, because a small
step on a shallow loss (the LH edges at 20 A) can fall below the significance
test while the loss still falls. A reversal clears the group's last accept, so
the step doubles on an accept only when the group's last accept was in the same
direction with no reversal since. A clamp skip is not a reversal.

Every accepted value is also written to the rail's current band as a learned
optimum and marked valid. A group is converged after ``CONV_R`` decisions in a
row with no accept, counting from (and including) its first reversal, or after
a clamp skip in both directions. Its converged mark then follows its next
decision. ``OPT_DECISIONS`` counts decisions that end, with any verdict, and
not groups, clamp skips or dropped decisions.

A rail reports converged (``OPT_STATUS.CONVERGED``) from the decision or clamp
skip that converges its second common-mode group, which also moves it to trim,
so a rail whose floors are all written to 205 reports converged. The bit stays
set through tracking and clears only when the rail's group state is reset
(section 11.2). Trim moves one edge of one phase, so near the optimum its
signal is a sixth of a common-mode move and its verdicts sit close to the
noise. ``OPT_STATUS.TRIM_SETTLED`` shows the rail in trim with every switching
edge's group converged at once, and it can drop again during tracking.

Each pooled test after a pair is one more look at the same data, so tests
beyond the ``PAIRS``-th pair of a decision use a raised ``k``. The test after
the ``j``-th clean pair uses ``K`` for ``j <= PAIRS`` and ``K x T / 16``
beyond, with ``T`` the entry ``j - PAIRS`` of the constant table below,
``PAIRS`` with 0 acting as 1 (section 10.3 applies it). Entries run from 0 to 15, and looks beyond entry 15 use
entry 15. The table is ``BVR_LOOK_K`` in ``rtl/include/bvr_look.vh``, written
by ``rtl/include/bvr_look_gen.py``.

=========  =====  ========
Entry      T      Factor
=========  =====  ========
0          16     1.0
1 to 15    23     1.4375
=========  =====  ========

The table keeps the false-verdict rate of an eight-pair decision close to that
of a two-pair one at the reset values (``PAIRS`` = 2, ``K`` = 48, so
``k`` = 3). Under the null hypothesis every clean pair adds an independent
normal term of variance ``2 sigma^2`` to ``S``, and ``max(V, V_D)`` is taken
at its expectation ``5 sigma^2``. The test after pair ``j`` then holds when a
random walk with unit normal steps lies beyond ``k_j sqrt(j)``. The generator
computes the probability that any look holds by recursive numerical
integration of the walk's density over the region in which no earlier look
has held, with no sampling. Two looks at ``k`` = 3 give 0.492%, and eight looks
at a fixed ``k`` = 3 give 1.27%. The first two looks already spend the whole
two-look rate, so every finite factor adds a little and exact equality is out
of reach. The generator takes one factor for every look beyond ``PAIRS``, the
smallest on the grid of 1/16 that keeps the eight-look rate within 1% of the
two-look rate, and 23/16 gives 0.496%.

11.2 Freeze, rerun and drop
---------------------------

While the estimator's current window is flagged, the optimizer holds A and
starts no new group until one window has closed clean. B is not applied while
frozen, and a B already applied is replaced by A at the first boundary after
the cycle of the event that flagged the window. The group is then flagged and
run again as a rerun of the same decision.

A flagged result is run again within its decision, and the decision keeps the
clean pairs it has. A result with ``bvr_pe_group_flag`` set reruns that group
in its own order. A result with ``bvr_pe_pair_flag`` set (the pair test of
section 10.3 flagged the pair) reruns the whole pair, starting again from its
order-0 group, and adds no pair to the decision. Either counts as one rerun.
The rerun count of a decision starts at 0 with its first start. A flagged
result that finds the count below ``RERUNS`` (as live in the result cycle)
adds one to it and is run again. A flagged result that finds it at ``RERUNS``
drops the decision at the rerun limit, so a decision runs at most ``RERUNS``
reruns, and with ``RERUNS`` = 0 its first flagged result drops it. A flag
caused by the group's own B setting would otherwise repeat on every rerun and
the decision would never end.

The table below gives what a drop at the rerun limit does to the rail, next to
a decision that ends with a verdict.

================  ==============================  ==============================
Item              Drop at the rerun limit         Decision with a verdict
================  ==============================  ==============================
Dead times        A stays live, nothing learned   Per the table of section 11.1
Step              Halves, down to 1               Per the table of section 11.1
Direction         Unchanged                       Per the table of section 11.1
Convergence       ``CONV_R`` count, first         Per section 11.1
                  reversal, last accept and
                  converged mark unchanged
Turn              Passes, as after a decision     Passes
Counters          ``DROPS`` + 1                   ``OPT_DECISIONS`` + 1
Stall count       + 1                             Cleared, with ``STALLED``
================  ==============================  ==============================

A group whose first decision is dropped keeps the direction shorter and takes
half its first step at its next decision. The next start after a drop is a new
decision and is marked first. ``DROPS`` (``bvr_opt_drops``, read in
``OPT_DECISIONS``) counts drops at the rerun limit from reset and saturates at
65,535, and ``CNT_CLEAR`` leaves it unchanged.

Each rail keeps a count of its drops at the rerun limit in a row, 8 bits wide
and saturating at 255. A drop adds one to the count of its rail and sets the
rail's ``STALLED`` bit (``bvr_opt_stalled``, ``OPT_STATUS.STALLED``) when the
count it leaves is ``CONV_R`` or more, with ``CONV_R`` as live at the drop.
A decision of the rail that ends with a verdict (B better, A better or
inconclusive) clears the count and the bit, and so does a reset of the rail's
group state (table below). Clamp skips and the drops of the table below leave
both unchanged. ``STALLED`` does not stop the rail: the optimizer goes on
trying, at A between groups, and no dead time moves without a verdict. A rise
of any ``STALLED`` bit sets ``IRQ_STATUS.STALLED`` (section 12).
``OPT_DECISIONS``, ``DROPS`` and the ``STALLED`` bits take the values of a
decision or a drop in the second cycle after its result cycle
(``bvr_pe_verdict_vld``). A reset of the group state clears the count and the
bit in the cycle after its boundary, and wins over a drop that ends in the
same cycle.

A decision is also dropped, with no verdict and no move, by the events below.
A group that is running (from its accepted start to its result) is aborted
(``bvr_opt_group_abort``) and A restored at the boundary of the event. A drop
between two groups of a decision gives no abort pulse, and the next start is
marked first. ``OPT_EN`` goes live at a boundary and is seen from the next
cycle, so clearing it aborts the running group in the cycle after that
boundary and restores A at the following boundary, while a B already live
stays for that one period. The following boundary also resets the group state
of each rail. A start decided at the boundary at which the clear goes live is
still issued 5 cycles later and aborted in the next cycle.

+---------------------------------------------------+----------------------------+
| Event                                             | Group state of the rail    |
+===================================================+============================+
| ``OPT_EN`` cleared, rail leaving REGULATE, or a   | Reset (start step,         |
| band change of the rail                           | direction shorter, common  |
|                                                   | mode from HL, stall count  |
|                                                   | and ``STALLED`` cleared)   |
+---------------------------------------------------+----------------------------+
| Shoot-through event that is not held (section 9), | Kept, so the next decision |
| on any phase                                      | runs the same group        |
+---------------------------------------------------+----------------------------+
| ``DT_CMD`` or ``FLOOR`` write to a phase with an  | Kept, so the next decision |
| edge in the group, loaded at a boundary           | runs the same group        |
+---------------------------------------------------+----------------------------+

A decision dropped by one of these events leaves the turn unchanged
(section 11.1), adds nothing to ``DROPS`` and leaves the stall count unchanged.
Its next decision starts from the live values as they stand after the event,
with the estimator's pooled sum cleared by the first mark. A write to a phase
outside the group only flags the running group, which is then run again as a
rerun.

12. Registers
=============

12.1 Access
-----------

The register block is an APB4 slave with zero wait states in normal running.
The address is decoded and read data is taken in the setup cycle. So are the
write data and strobes of ``FAULT0``, ``FAULT1`` and ``CNT_CLEAR``, which APB4
holds stable into the access cycle. ``PREADY`` is low while the block is in
reset, including the cycles in which the reset synchronizer still holds the
internal reset after ``rst_n`` is released, and it goes high in the cycle after
the internal reset releases. The read data reloads
on every access cycle with ``PREADY`` low, so a transfer held across the release
completes one cycle later with reset data. An access to an unmapped or
misaligned address or a write to a read-only register completes with
``PSLVERR`` and has no effect. Write strobes are honoured byte by byte on every
writable register, and a write with no strobe set has no effect.

Writes to configuration registers land in shadow copies and move to the live
copies in the period-boundary cycle, visible from the next cycle. A write that
completes in the boundary cycle goes live at the following boundary. Reads
return the shadow value, and ``STATUS.UPDATE_PENDING`` is set from a shadow
write until it goes live. Coefficient writes do not set it, because they have
their own commit. ``IRQ_ENABLE``, ``LEARN_SEL``, the write-one-to-clear
registers, ``COMMIT`` and ``CNT_CLEAR`` act at once. A read returns a status
or counter value as it stood in its setup cycle, except ``LEARN`` (below).

The interrupt output comes from a flop. It is high in the cycle after the event
that sets an enabled ``IRQ_STATUS`` bit and falls in the cycle after the last
enabled bit clears. ``IRQ_STATUS.STALLED`` sets in the cycle a ``STALLED`` bit
of ``OPT_STATUS`` rises, on either rail. A bit that stays set does not set it
again after a clear.

``CNT_CLEAR`` clears ``REJ_CNT``, ``OC_CNT`` and ``SHOOT_CNT``. Both fields of
``OPT_DECISIONS`` (decisions and dropped decisions) count from reset and
saturate, and ``CNT_CLEAR`` leaves them unchanged. Every counter saturates at
65,535.

``LEARN`` follows a ``LEARN_SEL`` write without a wait state, so a read right
after the write returns the newly selected entry. ``PE_STATUS`` latches the
verdict, the group flag and the pair mark at every group result, so its
verdict reads 0 after a group that completed no pair, and its pair flag is set
only after a result whose pair test flagged the pair. It shows busy, the
current window flag, the lead-in, the order of the group running or last run,
``n`` and the group count of the decision live. The group count counts the
starts accepted since, and including, the last start marked first, reruns
included, and saturates at 31. ``PE_SUM``, ``PE_LOADC``, ``PE_PAIRC``,
``PE_PAIRO``, ``PE_D`` and the offset coefficients of ``PE_OFFS0`` and
``PE_OFFS1`` change at group results only. ``PE_VAR_LO`` and ``PE_VAR_HI``, and
likewise ``PE_VARD_LO`` and ``PE_VARD_HI``, are plain views of a 46-bit value
that changes at most once per group, so software reads HI, LO and HI again and
retries when HI moved. A write to ``PE_VAR_INIT`` reloads ``V`` and ``V_D`` in
the first cycle after the boundary at which it goes live.

12.2 Requests meeting on one register
-------------------------------------

The table below gives the outcome wherever a software access and a hardware
update, or two software requests, meet on one register or one boundary.

+----------------------------------+---------------------------------------------------------------+
| Meeting                          | Outcome                                                       |
+==================================+===============================================================+
| ``IRQ_STATUS`` clear and set     | A write of one and a new event of the same bit in one cycle   |
|                                  | leave the bit set.                                            |
+----------------------------------+---------------------------------------------------------------+
| ``STALLED`` held and a clear     | A clear of ``IRQ_STATUS.STALLED`` while a rail stays stalled  |
|                                  | leaves the bit clear until a ``STALLED`` bit rises again.     |
+----------------------------------+---------------------------------------------------------------+
| ``FAULTr`` clear and set         | As for ``IRQ_STATUS``, the set wins.                          |
+----------------------------------+---------------------------------------------------------------+
| ``CNT_CLEAR`` and a count        | A clear and a counted event in one cycle leave the counter    |
|                                  | at 1. ``OPT_DECISIONS`` is never cleared, so a decision or    |
|                                  | a drop in that cycle is counted.                              |
+----------------------------------+---------------------------------------------------------------+
| Two shadow writes                | The later of two writes in one period goes live.              |
+----------------------------------+---------------------------------------------------------------+
| Write in the boundary cycle      | The write goes live at the following boundary, and            |
|                                  | ``UPDATE_PENDING`` stays set until then.                      |
+----------------------------------+---------------------------------------------------------------+
| ``DT_CMD`` across a boundary     | A value written before a boundary is loaded there, and a      |
|                                  | second value completing in the boundary cycle is loaded at    |
|                                  | the next boundary.                                            |
+----------------------------------+---------------------------------------------------------------+
| ``COMMIT`` while pending         | A second commit before the boundary is absorbed, and one      |
|                                  | copy is armed at the boundary.                                |
+----------------------------------+---------------------------------------------------------------+
| ``COMMIT`` while arming or armed | A commit completing in the cycle that arms a pending commit,  |
|                                  | or later up to the copy, is ignored. Section 6.3 gives the    |
|                                  | cycle after the copy. The copy takes the shadow bank as it    |
|                                  | stands at the copy.                                           |
+----------------------------------+---------------------------------------------------------------+
| Coefficient write and commit     | A coefficient written while a commit is pending or armed is   |
|                                  | copied if it lands before the copy (section 6.3).             |
+----------------------------------+---------------------------------------------------------------+
| ``IRQ_ENABLE`` write and a set   | An enable written in the cycle its status bit is set raises   |
|                                  | the interrupt output in the next cycle.                       |
+----------------------------------+---------------------------------------------------------------+
| Store loads at one boundary      | ``DT_CMD`` and ``FLOOR`` writes meeting an optimizer move or  |
|                                  | a band load follow the order of section 9.                    |
+----------------------------------+---------------------------------------------------------------+
| ``FLOOR`` write and raise        | The floor of each backed-off edge becomes the larger of the   |
|                                  | written value (saturated at 205) and the value its flagged    |
|                                  | cycle ran with plus ``BACKOFF`` (section 9). The live value   |
|                                  | is clamped to the written floor, backed off by ``BACKOFF``    |
|                                  | and clamped to the new floor.                                 |
+----------------------------------+---------------------------------------------------------------+
| ``PE_VAR_INIT``, ``V`` and       | The two never fall in one cycle. The reload acts in the first |
| ``V_D``                          | cycle after a boundary, and a clean group updates ``V``, and  |
|                                  | a clean pair ``V_D``, at its group result (section 14). A     |
|                                  | reload that goes live at the boundary that ends W4 is the     |
|                                  | old value of the update.                                      |
+----------------------------------+---------------------------------------------------------------+
| ``DT_CMD`` or ``FLOOR`` and a    | A write loaded at a boundary while a decision runs drops the  |
| decision                         | decision when its phase has an edge in the group, and the     |
|                                  | write wins over the restore of A at that boundary (section    |
|                                  | 9 order). A write to another phase flags the running group,   |
|                                  | which is run again.                                           |
+----------------------------------+---------------------------------------------------------------+
| ``OPT_EN`` and a group result    | ``OPT_EN`` cleared at the boundary that ends W4 aborts the    |
|                                  | group in the next cycle, and no result follows.               |
+----------------------------------+---------------------------------------------------------------+
| ``OPT_POOL`` and a decision      | ``PAIRS`` and ``PAIRS_MAX`` are read in the result cycle      |
|                                  | that completes a pair, so a value lowered below the pairs     |
|                                  | already run ends the decision at its next pair. ``RERUNS``    |
|                                  | is read in each flagged result cycle, so a value lowered to   |
|                                  | the reruns already run drops the decision at its next flag.   |
|                                  | ``TRIM_MAX_STEP`` is read when a decision ends and at the     |
|                                  | first step of a trim group.                                   |
+----------------------------------+---------------------------------------------------------------+
| ``PE_CONTRAST`` and a group      | A value that goes live at or before the boundary that ends W4 |
|                                  | applies to that group.                                        |
+----------------------------------+---------------------------------------------------------------+
| ``PE_PAIR`` and a pair           | ``PAIR_LIMIT`` and ``OFFS_SHIFT`` are read in the result      |
|                                  | cycle of the pair's order-1 group, so a value that goes live  |
|                                  | at or before the boundary that ends its W4 applies to the     |
|                                  | pair test and the learning step of that pair.                 |
+----------------------------------+---------------------------------------------------------------+
| Start marked first and ``S``     | The accept clears ``S`` and ``n`` in the cycle after it, so a |
|                                  | ``PE_SUM`` read with that cycle as setup cycle returns 0.     |
+----------------------------------+---------------------------------------------------------------+

12.3 Map
--------

The registers are listed below. Rail registers sit at ``0x100 + 0x40 r`` plus the
offset given. Phase registers sit at their base plus ``4 p``. In the six-phase
build every rail-1 register (``FAULT1``, ``PE_OFFS1``, the rail-1 block, the
rail-1 table entries and the ``FE_RANGE``, ``FE_CHAN`` and ``REJ_CNT`` registers
of channel 1) is unmapped, and rail-1 bits of shared
registers read 0. The C register header ``sw/bvr_regs.h`` gives the same map,
fields and reset values for software.

==========  ================  ======  ===========  ==============================================
Address     Name              Access  Reset        Fields
==========  ================  ======  ===========  ==============================================
0x000       ID                RO      0x42565243   Block identifier
0x004       BUILD             RO      build        [3:0] phases, [7:4] rails, [11:8] rail A phases,
                                                   [15:12] rail B phases
0x008       CTRL              RW      0x1 or 0x3   [1:0] RAIL_EN, one bit per rail
0x00C       STATUS            RO      0            [1:0] rail 0 state, [3:2] rail 1 state,
                                                   [6:4] rail 0 N, [10:8] rail 1 N,
                                                   [16] UPDATE_PENDING, [17] commit pending 0,
                                                   [18] commit pending 1
0x010       IRQ_STATUS        W1C     0            [0] FAULT0, [1] FAULT1, [2] SHOOT, [3] OC_CUT,
                                                   [4] REJECT, [5] STALLED
0x014       IRQ_ENABLE        RW      0            Same bits as IRQ_STATUS
0x018       FAULT0            W1C     0            Rail 0 causes: [0] OC, [1] OV, [2] UV,
                                                   [3] STAGE, [4] ERR_STALE, [5] ERR_FROZEN,
                                                   [6] SHOOT
0x01C       FAULT1            W1C     0            Rail 1 causes, as FAULT0
0x020       COMMIT            W1S     0            [1:0] coefficient commit per rail
0x024       CNT_CLEAR         W1P     0            [0] clears REJ_CNT, OC_CNT and SHOOT_CNT,
                                                   reads 0
0x028       PWM_CFG           RW      0x00183020   [7:0] MIN_PULSE ticks, [15:8] ERR_ADV cycles,
                                                   [23:16] IPH_LEAD cycles
0x02C       COMP_CLAMP        RW      0x20000040   [13:0] UMIN ticks, [29:16] UMAX ticks
0x030       PROT_OC           RW      0x00080190   [9:0] OC_LIMIT, [19:16] OC_PERSIST
0x034       PROT_VOLT         RW      0x0008CE32   [7:0] OV_THR, [15:8] UV_THR (signed codes),
                                                   [23:16] UV_COUNT
0x038       SHARE             RW      0x01000016   [3:0] SHARE_SHIFT, [7:4] SHARE_PSHIFT,
                                                   [25:16] TRIM_LIMIT
0x03C       DT_CFG            RW      0x08         [7:0] BACKOFF ticks
0x044       FE_ERR_CFG        RW      0x03000000   [26:24] SOFT_SHIFT
0x048       FE_ERR_FROZEN     RW      0x0100       [15:0] FROZEN duty movement in ticks
0x080       OPT_CTRL          RW      0x40100400   [0] OPT_EN, [15:8] CONV_R, [23:16] START_STEP,
                                                   [31:24] MAX_STEP
0x084       OPT_SETTLE        RW      0x100        [15:0] periods in REGULATE before optimizing
0x088       PE_CFG            RW      0x30040807   [4:0] WIN, [15:8] SETTLE, [19:16] VAR_SHIFT,
                                                   [31:24] K (4 fractional bits)
0x08C       PE_VAR_INIT       RW      0x01000000   [31:0] variance reset value
0x090       PE_LIMITS         RW      0x00140008   [15:0] REJ_LIMIT, [25:16] LOAD_DELTA (100 mA)
0x094       LEARN_SEL         RW      0            [4:0] {band, phase} select for LEARN, a
                                                   phase of 6 or 7 reads 0
0x098       LEARN             RO      0x0000CDCD   [7:0] LH, [15:8] HL, [16] LH valid, [17] HL valid
0x09C       OPT_STATUS        RO      0            [1:0] CONVERGED per rail, [3:2] TRIM_SETTLED
                                                   per rail, [5:4] STALLED per rail,
                                                   [12:8] group, [23:16] step
0x0A0       OPT_DECISIONS     RO      0            [15:0] decisions taken, [31:16] DROPS,
                                                   decisions dropped at the rerun limit
0x0A4       PE_DP             RO      0            dP of the last group, signed
0x0A8       PE_Z              RO      0            Z of the last group, signed
0x0AC       PE_VAR_LO         RO      VAR_INIT     V bits 31:0
0x0B0       PE_VAR_HI         RO      0            [13:0] V bits 45:32
0x0B4       PE_STATUS         RO      0            [1:0] last verdict (1 B better, 2 A better),
                                                   [2] last group flagged, [3] busy,
                                                   [4] current window flagged, [5] ORDER,
                                                   [6] LEAD, [7] last group completed a pair,
                                                   [12:8] POOL_N (n), [20:16] GROUPS,
                                                   [21] last result was a flagged pair
0x0B8       PHASE_STATE       RO      0            [17:0] gate state, 3 bits per phase
0x0BC       OPT_POOL          RW      0x00041082   [3:0] PAIRS, [7:4] PAIRS_MAX,
                                                   [15:8] TRIM_MAX_STEP ticks, [19:16] RERUNS
0x0C0       PE_CONTRAST       RW      0x00000FA0   [15:0] LIMIT, load contrast in 0.1 mW
0x0C4       PE_SUM            RO      0            Pooled sum S, signed, 29 bits sign-extended
0x0C8       PE_LOADC          RO      0            Load contrast C of the last group, signed,
                                                   saturated to 32 bits
0x0CC       PE_PAIR           RW      0x000309C4   [15:0] PAIR_LIMIT, pair load limit in
                                                   0.1 mW, [19:16] OFFS_SHIFT
0x0D0       PE_OFFS0          RO      0x01EAFEF4   Rail 0 offset coefficients, signed, 8
                                                   fractional bits: [15:0] LH, [31:16] HL
0x0D4       PE_OFFS1          RO      0x01EAFEF4   Rail 1, as PE_OFFS0
0x0D8       PE_PAIRC          RO      0            C1 + C2 of the last completed pair, signed
0x0DC       PE_PAIRO          RO      0            O of the last completed pair, signed
0x0E0       PE_VARD_LO        RO      VAR_INIT     V_D bits 31:0
0x0E4       PE_VARD_HI        RO      0            [13:0] V_D bits 45:32
0x0E8       PE_D              RO      0            D of the last clean pair, signed, 24 bits
                                                   sign-extended
+0x00       VSET              RW      0x00010320   [9:0] TARGET mV, [23:16] SLEW periods per mV
+0x04       SHED              RW      0x400000     [2:0] FORCE_N, [8] AUTO, [23:16] DWELL periods
+0x08       SHED_THR          RW      0x00640096   [9:0] ADD_THR, [25:16] SHED_THR (100 mA)
+0x0C       ERR_BAND          RW      0x0A         [7:0] error band in codes
+0x10       COEF01            RW      bank         [15:0] B0, [31:16] B1
+0x14       COEF23            RW      bank         [15:0] B2, [31:16] A1
+0x18       COEF45            RW      bank         [15:0] A2, [31:16] A3
+0x1C       COEF_SHIFT        RW      bank         [4:0] SHIFT
+0x20       BAND_THR01        RW      0x015E0096   [12:0] THR1, [28:16] THR2 (100 mA)
+0x24       BAND_THR2H        RW      0x00140258   [12:0] THR3, [28:16] HYST
+0x28       DUTY              RO      0            [13:0] duty command, [17:16] load band
+0x2C       IRAIL             RO      0            [12:0] rail current, last period
0x180 + 4c  FE_RANGE          RW      channel      Channel c (section 5.4): MIN from bit 0 and
                                                   MAX from bit 16, each as wide as the
                                                   channel's code (signed for error and phase
                                                   current). Reset 0x007F0080 (error),
                                                   0x01FF0200 (phase current), 0x0FFF0000
                                                   (input V and I)
0x1C0 + 4c  FE_CHAN           RW      channel      Channel c: [0] MEDIAN, [15:8] STUCK,
                                                   [23:16] STALE. Reset 0x400000 (error),
                                                   0x404001 (phase current), 0x400001 (input
                                                   V), 0x404001 (input I)
0x200 + 4p  DT_LIVE           RO      0x0000CDCD   [7:0] DT_LH, [15:8] DT_HL live,
                                                   [23:16] LH floor, [31:24] HL floor
0x220 + 4p  DT_CMD            RW      0xCDCD       [7:0] DT_LH, [15:8] DT_HL command
0x240 + 4p  FLOOR             RW      0            [7:0] LH floor, [15:8] HL floor, written value
                                                   saturated at 205, without raises
0x260 + 4i  DT_TABLE          RW      0xCDCD       i = 4 r + band: [7:0] LH, [15:8] HL
0x300 + 4c  REJ_CNT           RO      0            [15:0] rejects of channel c (section 5.4)
0x330       OC_CNT            RO      0            [15:0] cycle-by-cycle cuts
0x334 + 4p  SHOOT_CNT         RO      0            [15:0] shoot-through events of phase p
==========  ================  ======  ===========  ==============================================

The coefficient registers of each rail reset to the bank of section 6.3 for
the rail's full phase count, with the words listed below.

==========================  ==========  ==========  ==========  ==========
Rail                        COEF01      COEF23      COEF45      COEF_SHIFT
==========================  ==========  ==========  ==========  ==========
Six-phase build             0x5271D5CC  0x0009D7BD  0x0002FFF9  0x2
4+2 build, rail A           0x3656E419  0x0009E58C  0x0002FFF9  0x2
4+2 build, rail B           0x65FCCAFC  0x0011CEF4  0x0004FFF3  0x3
==========================  ==========  ==========  ==========  ==========

13. Reset
=========

There is one clock domain and one reset. ``rst_n`` asserts the internal reset
asynchronously and releases it through a two-flop synchronizer. Reset drives
every gate low at once, clears every state machine, counter, history, learned
optimum and latched fault, and loads every register with its reset value. The
APB port accepts no transfer while the internal reset is held (``PREADY`` low).

14. Timing Constants
====================

The constants below are fixed by the design and are used by the reference model.

===============================  =========  ===================================
Constant                         Value      Meaning
===============================  =========  ===================================
L_LATCH                          5          Cycles from latch to nominal start
Front-end latency                2          Port valid to scaled error valid
Compensator latency              5          Scaled error valid to duty register
Error-to-duty latency            7          Port valid to duty register (8 for
                                            rail B when both rails sample in
                                            one cycle)
Overcurrent cut                  2          Port valid to ``oc_cut``
Rail current                     3          Period boundary to ``IRAIL`` valid
Trim                             7          Period boundary to new trims
Shoot-through qualification      4          Port to ``bvr_prot_shoot``
Group start                      5          Period boundary to
                                            ``bvr_opt_group_start``
Lead-in                          0 to       Periods from the first boundary
                                 2^m - 1    after the accept to the group
                                            begin (section 10.2)
Group result                     72         Boundary that ends W4 to
                                            ``bvr_pe_verdict_vld``
===============================  =========  ===================================

15. Observation Points
======================

The nets of ``bvr_top`` listed below carry values that the ports do not show
directly. Bound checkers and the reference model may read them. Their names and
meanings are part of this specification.

=========================  ========  ==========================================
Net                        Width     Meaning
=========================  ========  ==========================================
bvr_dpwm_period            1         High in the period-boundary cycle
bvr_dpwm_cnt               9         Period counter
bvr_dpwm_latch             6         High in the cycle a phase latches its inputs
bvr_dpwm_start             6         High in the cycle of a phase's LS-off edge
bvr_comp_duty              14R       Duty command register per rail
bvr_comp_duty_vld          R         High in the cycle a new duty command is held
bvr_prot_trim              60        Sharing trim per phase, signed ticks
bvr_opt_dt_lh, _hl         48 each   Live dead-time commands, clamped
bvr_opt_floor_lh, _hl      48 each   Live floor registers
bvr_seq_state              2R        Rail state (section 8)
bvr_seq_phase_on           6         Phase switching enables
bvr_seq_nactive            3R        Active phase count per rail
bvr_seq_preset             R         High in the first cycle of SOFT_START
bvr_seq_preset_duty        14R       Preset duty per rail (section 8.3)
bvr_prot_shoot             6         Qualified shoot-through event per phase
bvr_opt_group_start        1         Group start request (section 10.1)
bvr_opt_group_order        1         Order of the requested group, 1 = B-A-A-B
bvr_opt_group_first        1         Requested group is the first of a decision
bvr_opt_group_abort        1         Group abort
bvr_pe_busy                1         Estimator busy (section 10.1)
bvr_pe_lead                1         High from the cycle after an accept to the
                                     boundary cycle that begins the group
bvr_pe_group_begin         1         High in the boundary cycle that begins a
                                     group (start of W1's settle)
bvr_pe_order               1         Order of the group running or last run
bvr_pe_apply_b, _apply_a   1 each    Apply B, return to A, in boundary cycles
bvr_pe_verdict_vld         1         High in the cycle a group result is ready
bvr_pe_group_flag          1         With the result, the group was flagged
bvr_pe_pair_done           1         With the result, the pooled test ran
bvr_pe_verdict             2         Verdict code, 0 when no test ran
bvr_pe_sum                 29        Pooled sum ``S``
bvr_pe_pool_n              5         Clean groups ``n`` in ``S``
bvr_pe_contrast            32        Load contrast ``C`` of the last group
bvr_pe_var                 46        Running variance ``V``
bvr_opt_group_rail         1         With a start, the group's rail (0 in the
                                     six-phase build)
bvr_opt_group_type         1         With a start, the group's edge type,
                                     0 LH, 1 HL
bvr_opt_group_delta        12        With a start, sum over the group's edges
                                     of B - A in ticks, signed
bvr_pe_pair_flag           1         With the result, the pair test flagged
                                     the pair
bvr_pe_offs                64        Offset coefficients {rail 1 HL, rail 1
                                     LH, rail 0 HL, rail 0 LH}
bvr_pe_pair_c              32        ``C1 + C2`` of the last completed pair
bvr_pe_pair_o              32        ``O`` of the last completed pair
bvr_pe_var_d               46        Running pair variance ``V_D``
bvr_pe_d                   24        ``D`` of the last clean pair, signed
bvr_opt_stalled            R         ``STALLED`` per rail
bvr_opt_drops              16        Decisions dropped at the rerun limit
bvr_regs_opt_pairs         4         Live ``PAIRS``
bvr_regs_opt_pairs_max     4         Live ``PAIRS_MAX``
bvr_regs_opt_reruns        4         Live ``RERUNS``
bvr_regs_pe_pair_limit     16        Live ``PAIR_LIMIT``
bvr_regs_pe_offs_shift     4         Live ``OFFS_SHIFT``
=========================  ========  ==========================================
