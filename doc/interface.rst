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
its ``RAILS`` parameter set to 1 or 2. Per-rail port vectors hold rail 0 in
their least significant element.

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
changes only together with its gate.

2.3 ADC channels
----------------

Every ADC channel uses the same request and valid protocol. The block pulses a
request for one cycle. The converter returns exactly one valid pulse with its
data some cycles later. A valid pulse that arrives with no conversion
outstanding is ignored. A request that finds the previous conversion of its
channel still outstanding ends the old one as stale. The input-voltage and
input-current requests are always issued in the same cycle.

The table below gives the request schedule of each channel.

=====================  ====================================================
Channel                Requests
=====================  ====================================================
Error, per rail        One per phase slot of the rail's full phase count,
                       ``ERR_ADV`` cycles ahead of the slot start
Phase current          Two per period for each switching phase: a pre-start
                       sample ``IPH_LEAD`` cycles ahead of the phase start and
                       a mid-pulse sample at the middle of the high-side pulse
Input V and I          Two per period, 160 cycles apart, at instants that walk
                       across one phase slot over 32 periods
=====================  ====================================================

The verification environment assumes converters that answer within 16 cycles.
The stale timeout (``STALE`` field of the channel's configuration register) must
be longer than the converter's latency.

The input V and I sensors are assumed to sit upstream of the input capacitors
behind a first-order anti-alias filter with a 20 kHz corner, well below the
switching frequency.

3. Time Base and Phase Placement
================================

One counter runs from 0 to 319. The cycle in which it reads 0 is the period
boundary. Every configuration change, dead-time change, phase-count change and
load-band change takes effect at a period boundary.

The active phases of a rail are ranked in index order, and the phase of rank
``r`` out of ``N`` active phases starts its cycle at the offset

``t0 = round(r * 10240 / N) + S``  (ticks after the period boundary)

where ``S`` is 0 for rail A and 1,280 for rail B of the 4+2 build. The phases
that stay active are always the lowest-numbered phases of the rail. The phase of
rank 0 on rail A starts exactly on the period boundary with fine code 0.

After a change of the active count ``N`` at a period boundary, each phase
applies its new offset at its own next start. A start that arrives before the
low-side minimum on-time of the previous cycle has elapsed is delayed until it
has, and the phase's later starts follow the new offset. A shed phase ends its
current cycle with LS on and goes to OFF at its next start. An added phase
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
``max(command, floor register, hard floor)``. ``D`` is the rail's duty command
plus the phase's sharing trim, clamped to ``[Dmin, Dmax]`` with

``Dmin = 32 + MIN_PULSE`` and ``Dmax = 10240 - DT_LH - DT_HL - (32 + MIN_PULSE)``.

The high-side on-time therefore equals ``D`` whatever the dead times.

4.2 Latching
------------

All inputs of a cycle (rail duty command, phase trim, dead-time commands,
floors and offset) are sampled together ``L_LATCH`` cycles before the cycle's
nominal start, and the edges are computed from that snapshot in a pipeline.
``L_LATCH`` is a fixed constant of the design given in section 12. A write, an
optimizer move or a floor raise that arrives after the latch takes effect from
the following cycle, and a dead interval in progress is never shortened.

4.3 Interruptions
-----------------

The table below gives the effect of every interruption on a phase. Turning a
gate off is always allowed at once. Turning a gate on requires the other gate
to have been off for at least the effective dead time.

==========================  =================================================
Event                       Effect
==========================  =================================================
Cycle-by-cycle overcurrent  In DEAD_LH the phase returns to LS_ON at once. In
(``oc_cut``)                HS_ON the high side turns off at once and LS on
                            follows one DT_HL later. In LS_ON after the
                            cycle's LS on edge, the next cycle of the phase is
                            skipped (LS stays on through it).
All-off (rail fault)        Both gates of every phase of the rail go low at
                            the next clock edge and stay low.
OV crowbar (rail fault)     HS_ON ends through DEAD_HL into LS_ON, DEAD_LH
                            returns to LS_ON at once, and LS stays on with no
                            new start until the fault is cleared.
Reset                       Both gates of every phase go low asynchronously.
==========================  =================================================

5. Sample Front End
===================

5.1 Checks
----------

Each channel applies, in order, a stuck check, a range check and an optional
median-of-three to the raw code. A sample is rejected when it is out of range
(below ``MIN`` or above ``MAX``, signed for error and phase current, unsigned
for input V and I) or stuck (it completes a run of ``STUCK`` identical raw codes
or continues one, with ``STUCK`` = 0 disabling the check). A conversion that does
not return within ``STALE`` cycles of its request is also a reject. A rejected
sample is replaced by the channel's last good output, and the channel still
delivers one output sample for every request. When the median is enabled, the
output is the median of the last three accepted codes.

A full-scale error code is valid data and is rejected only by the range
registers. The stuck check is enabled by default on the phase-current and
input-current channels only.

5.2 Error scaling
-----------------

The error of rail ``r`` is scaled by ``K = round(16 * N_full / N_active)`` from a
constant table, which keeps the loop crossover when phases are shed. The scaled
error is a 16-bit signed value with 4 fractional bits, so ``K = 16`` at full
phase count. The table below gives ``K``.

=========  ===  ===  ===  ===  ===  ===
N_full     N=1  N=2  N=3  N=4  N=5  N=6
=========  ===  ===  ===  ===  ===  ===
6          96   48   32   24   19   16
4          64   32   21   16
2          32   16
=========  ===  ===  ===  ===  ===  ===

5.3 Error-channel supervision
-----------------------------

While a rail is running (soft start or regulation), two conditions on its error
channel latch a rail fault. A stale error conversion latches ERR_STALE. A
nonzero error code that repeats unchanged on more than ``FROZEN`` consecutive
samples latches ERR_FROZEN, because a real loop cannot hold a constant nonzero
error for longer than its settling time. ``FROZEN`` = 0 disables the check.

5.4 Counters
------------

Every channel counts its rejects in a saturating 16-bit counter (channel 0 and 1
error, 2 to 7 phase current, 8 input voltage, 9 input current). The rejects of
input V and I are also counted per estimator window for the window flags.

6. Compensator
==============

The compensator runs once per error sample of a rail. With ``e[n]`` the scaled
error and ``u[n]`` the output in ticks with 8 fractional bits (24-bit signed),

``u[n] = clamp((B0 e[n] + B1 e[n-1] + B2 e[n-2] + A1 u[n-1] + A2 u[n-2] + A3 u[n-3]) >>> SHIFT)``

with 16-bit signed coefficients, full-precision products and sum, an
arithmetic right shift that rounds toward minus infinity, and a clamp to
``[UMIN * 256, UMAX * 256]``. The clamped value enters the history, which is the
anti-windup. The rail's duty command is ``u[n] >> 8``. The error is output minus
set point, so a positive error must reduce the duty.

While a rail is not running, its history is held at zero and its duty command
is zero.

Each rail has one live bank (six coefficients and ``SHIFT``). Software writes
the shadow bank and sets the rail's bit in ``COMMIT``. At the next period
boundary the commit is armed, and the live bank is copied from the shadow bank
at the next start of the rail's partial-sum computation, so one update never
mixes two banks. The ``COMMIT`` bit reads 1 until the copy has happened.
Shadow writes made while a commit is pending are copied if they land before the
copy. Software should wait for the bit to clear before writing the bank again.

The latency from the cycle in which ``bvr_err_vld_i`` is high to the cycle in
which the rail's duty command register holds the new value is given in
section 12. The requirement is at most 24 cycles.

7. Balance and Protection
=========================

7.1 Current sharing
-------------------

Once per period, for each switching phase ``k`` of rail ``r`` with ``N`` active
phases, the sharing loop integrates ``N * I_k - sum(I)`` over the rail's active
phases, using the latest filtered mid-pulse samples. The trim is the integral
shifted right by ``SHARE_SHIFT``, negated and clamped to ``+-TRIM_LIMIT`` ticks,
and the integral is held within the range that gives that limit. The trims of a
rail sum to about zero. A shed phase has its trim cleared.

7.2 Faults
----------

The table below gives the detection and response for every fault. Faults latch
per rail in the ``FAULTr`` register and are cleared by writing one. Once every
cause bit of a rail is clear, the rail restarts from soft start if it is
enabled. Stage-fault and shoot-through flags count only after they have been
seen high on 2 consecutive cycles after the synchronizer.

=======================  ======================================  ==========================
Event                    Detection                               Response
=======================  ======================================  ==========================
Overcurrent, cycle       Raw phase-current sample above          ``oc_cut`` for that phase
                         ``OC_LIMIT``, before median and range   (section 4.3), counted
Overcurrent, persistent  Filtered sample above ``OC_LIMIT`` in    Rail fault OC, all off
                         ``OC_PERSIST`` consecutive periods
Overvoltage              Error above ``OV_THR`` on 2 consecutive  Rail fault OV, crowbar
                         samples
Undervoltage             Error below ``UV_THR`` on ``UV_COUNT``   Rail fault UV, all off
                         consecutive samples, in regulation
Stage fault              Qualified flag of any phase of the rail  Rail fault STAGE, all off
Error ADC stale          Section 5.3                             Rail fault ERR_STALE, all off
Error ADC frozen         Section 5.3                             Rail fault ERR_FROZEN, all off
Shoot-through            Qualified flag, one event per rising     Back-off and floor raise
                         edge                                    (section 9), counted, IRQ
Shoot-through at 205     Every edge to be backed off already     Rail fault SHOOT, all off
                         has its floor at 205
=======================  ======================================  ==========================

8. Sequencer
============

Each rail has the states OFF, SOFT_START, REGULATE and FAULT. A rail is enabled
when its pin and its ``CTRL.RAIL_EN`` bit are both high. Enabling an idle rail
starts soft start, in which the set-point code rises from 0 by 1 mV every
``SLEW`` periods to ``TARGET`` with all of the rail's phases switching, and the
rail enters REGULATE when the code reaches the target. In REGULATE the code
follows later changes of ``TARGET`` at the same slew. Disabling a rail returns it
to OFF, and its phases stop at their next starts.

In REGULATE the active count ``N`` is chosen at each period boundary. A nonzero
``FORCE_N`` forces it (clamped to ``[1, N_full]``). Otherwise, with ``AUTO`` set,
the rail current filtered over 16 periods sets it. One phase is added when the
filtered current exceeds ``N * ADD_THR``, and one phase is shed after the
filtered current has stayed below ``(N - 1) * SHED_THR`` for ``DWELL`` periods.
All phases are added at once when the error leaves ``+-ERR_BAND``. With ``AUTO``
clear and ``FORCE_N`` zero, all phases switch.

9. Dead-Time Store
==================

The store holds the 12 live dead times and the 12 floor registers. Every value
it hands the DPWM is clamped to ``[max(floor, hard floor), 205]``. Floors
saturate at 205 whether written or raised. Hardware only raises floors, and
software can lower them.

Each rail has four load bands selected by its per-period rail current with
thresholds ``THR1 < THR2 < THR3`` and hysteresis ``HYST``. The band rises from
``b`` to ``b + 1`` when the current exceeds ``THR(b+1) + HYST`` and falls when it
drops below ``THR(b) - HYST``. On a band change, every edge of the rail loads
the table entry of its band and edge type, clamped to its floors. A dead-time
write from software (``DT_CMD``) loads that phase's two edges at the next period
boundary.

A qualified shoot-through event on phase ``i`` backs off both edges of phase
``i`` by ``BACKOFF`` ticks at the next period boundary (saturating at 205) and
raises each edge's floor to its live value at the flag plus ``BACKOFF``,
saturated at 205.

Where events meet at one period boundary on one edge, they are applied in the
order band load, software ``DT_CMD`` write, software ``FLOOR`` write,
shoot-through back-off and floor raise. A raise therefore always survives a
software floor write in the same period.

10. Registers
=============

10.1 Access
-----------

The register block is an APB4 slave with zero wait states in normal running.
``PREADY`` is low while the block is in reset, including the cycles in which
the reset synchronizer still holds the internal reset after ``rst_n`` is
released, and the read data reloads on every access cycle with ``PREADY`` low.
An access to an unmapped address or a write to a read-only register completes
with ``PSLVERR`` and has no effect. Write strobes are honoured byte by byte.

Writes to configuration registers land in shadow copies and move to the live
copies at the next period boundary. Reads return the shadow value, and
``STATUS.UPDATE_PENDING`` is set from a shadow write until that boundary.
``IRQ_ENABLE``, the write-one-to-clear registers, ``COMMIT`` and ``CNT_CLEAR``
act at once.

Where a software clear and a hardware set of one status bit meet in one cycle,
the set wins.

10.2 Map
--------

The registers are listed below. Rail registers sit at ``0x100 + 0x40 r`` plus
the offset given. Phase registers sit at their base plus ``4 p``.

==========  ================  ======  ===========  ==============================================
Address     Name              Access  Reset        Fields
==========  ================  ======  ===========  ==============================================
0x000       ID                RO      0x42565243   Block identifier
0x004       BUILD             RO      build        [3:0] phases, [7:4] rails, [11:8] rail A phases,
                                                   [15:12] rail B phases
0x008       CTRL              RW      0x3          [1:0] RAIL_EN per rail
0x00C       STATUS            RO      0            [1:0] rail 0 state, [3:2] rail 1 state,
                                                   [6:4] rail 0 N, [10:8] rail 1 N,
                                                   [16] UPDATE_PENDING, [17] commit pending 0,
                                                   [18] commit pending 1
0x010       IRQ_STATUS        W1C     0            [0] FAULT0, [1] FAULT1, [2] SHOOT, [3] OC_CUT,
                                                   [4] REJECT
0x014       IRQ_ENABLE        RW      0            Same bits as IRQ_STATUS
0x018       FAULT0            W1C     0            Rail 0 causes: [0] OC, [1] OV, [2] UV,
                                                   [3] STAGE, [4] ERR_STALE, [5] ERR_FROZEN,
                                                   [6] SHOOT
0x01C       FAULT1            W1C     0            Rail 1 causes, as FAULT0
0x020       COMMIT            W1S     0            [1:0] coefficient commit per rail
0x024       CNT_CLEAR         W1P     0            [0] clears every counter
0x028       PWM_CFG           RW      0x00183020   [7:0] MIN_PULSE ticks, [15:8] ERR_ADV cycles,
                                                   [23:16] IPH_LEAD cycles
0x02C       COMP_CLAMP        RW      0x20000040   [13:0] UMIN ticks, [29:16] UMAX ticks
0x030       PROT_OC           RW      0x00080190   [9:0] OC_LIMIT, [19:16] OC_PERSIST
0x034       PROT_VOLT         RW      0x0008CE32   [7:0] OV_THR, [15:8] UV_THR (signed codes),
                                                   [23:16] UV_COUNT
0x038       SHARE             RW      0x01000006   [3:0] SHARE_SHIFT, [25:16] TRIM_LIMIT
0x03C       DT_CFG            RW      0x08         [7:0] BACKOFF ticks
0x040       FE_ERR_RANGE      RW      0x7F80       [7:0] MIN, [15:8] MAX (signed)
0x044       FE_ERR_CFG        RW      0x400000     [0] MEDIAN, [15:8] STUCK, [23:16] STALE
0x048       FE_ERR_FROZEN     RW      0x0400       [15:0] FROZEN samples
0x04C       FE_IPH_RANGE      RW      0x01FF0200   [9:0] MIN, [25:16] MAX (signed)
0x050       FE_IPH_CFG        RW      0x404001     [0] MEDIAN, [15:8] STUCK, [23:16] STALE
0x054       FE_VIN_RANGE      RW      0x0FFF0000   [11:0] MIN, [27:16] MAX
0x058       FE_VIN_CFG        RW      0x400001     [0] MEDIAN, [15:8] STUCK, [23:16] STALE
0x05C       FE_IIN_RANGE      RW      0x0FFF0000   [11:0] MIN, [27:16] MAX
0x060       FE_IIN_CFG        RW      0x404001     [0] MEDIAN, [15:8] STUCK, [23:16] STALE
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
+0x2C       IRAIL             RO      0            [12:0] rail current, last period (signed)
0x200 + 4p  DT_LIVE           RO      0x0000CDCD   [7:0] DT_LH, [15:8] DT_HL live,
                                                   [23:16] LH floor, [31:24] HL floor
0x220 + 4p  DT_CMD            RW      0xCDCD       [7:0] DT_LH, [15:8] DT_HL command
0x240 + 4p  FLOOR             RW      0            [7:0] LH floor, [15:8] HL floor, saturate at 205
0x260 + 4i  DT_TABLE          RW      0xCDCD       i = 4 r + band: [7:0] LH, [15:8] HL
0x300 + 4c  REJ_CNT           RO      0            [15:0] rejects of channel c (section 5.4)
0x330       OC_CNT            RO      0            [15:0] cycle-by-cycle cuts
0x334 + 4p  SHOOT_CNT         RO      0            [15:0] shoot-through events of phase p
==========  ================  ======  ===========  ==============================================

11. Reset
=========

There is one clock domain and one reset. ``rst_n`` asserts the internal reset
asynchronously and releases it through a two-flop synchronizer. Reset drives
every gate low at once, clears every state machine, counter, history and latched
fault, and loads every register with its reset value. The APB port accepts no
transfer while the internal reset is held (``PREADY`` low).

12. Timing Constants
====================

The constants below are fixed by the design and are used by the reference model.

=========================  =========  =========================================
Constant                   Value      Meaning
=========================  =========  =========================================
L_LATCH                    tbd        Cycles from latch to nominal phase start
Front-end latency          2          Port valid to scaled error valid
Error-to-duty latency      tbd        Port valid to duty command register
=========================  =========  =========================================

13. Observation Points
======================

The nets of ``bvr_top`` listed below carry values that the ports do not show
directly. Bound checkers and the reference model may read them. Their names and
meanings are part of this specification.

=========================  ========  ==========================================
Net                        Width     Meaning
=========================  ========  ==========================================
bvr_dpwm_period            1         High in the period-boundary cycle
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
=========================  ========  ==========================================
