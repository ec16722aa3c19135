.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

=====================================
Brookside-VRC Design Review Findings
=====================================

1. Findings
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second review of the plan added two cases.
Each finding below is a concrete case that broke the plan, with the fix the
design now carries and the test or run that covers it. Tests are named as
``<build> <test>`` from the test lists. A finding whose test belongs to a part
not yet built or not yet run says so.

The table below lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 6 32 7 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A steady bus or regulated output repeats one code, the stuck detector
       rejects every sample and the optimizer never decides.
     - High
     - Stuck threshold per channel, zero disables it, enabled by default on
       phase and input current only. Only input V and I rejects count toward
       the window limit.
     - ``6p dr01_no_reject``
   * - DR-02
     - In the 4+2 build two phases start on one tick, their current requests
       collide on a shared port and one sample goes stale every period.
     - High
     - One current channel per phase. Rail B offsets shifted by 1,280 ticks.
     - ``4p2 regulate_two`` (rail A at 0.6 V on three phases, rail B at
       1.0 V, every phase-current request answered, no reject counted),
       ``unit-dpwm dpwm_basic``
   * - DR-03
     - In the 4+2 build rail B off or in fault flags every window and rail A's
       optimizer freezes.
     - High
     - Only a rail state change or soft start flags a window. A rail off or in
       fault for the whole window adds no flag through its error, state or set
       point, and gets no optimizer turn. A change of its phase count or band
       still flags the window.
     - ``4p2 opt_rail_b_off`` and ``4p2 opt_rail_b_fault`` (rail A converges
       with no flagged window and rail B gets no turn),
       ``unit-pwrest pwrest_rails``, ``unit-dtopt dtopt_rails``
   * - DR-04
     - An APB read in the first cycle after reset release falls inside the
       synchronized internal reset and returns zero.
     - High
     - PREADY low until the internal reset is released, read data reloaded
       while PREADY is low.
     - ``6p reset_first_access``, ``4p2 reset_first_access``,
       ``6p reset_during_apb``, ``6p reset_mid_reg``, ``unit-regs
       reset_access``, ``unit-regs reset_traffic``
   * - DR-05
     - A back-off near 205 ticks or a floor write of 230 empties the clamp
       range, so the DPWM drives below the floor or above 20 ns.
     - High
     - Floors saturate at 205. Shoot-through with the floor at 205 latches a
       rail fault. Flags count after 2 consecutive cycles.
     - ``6p floor_saturate``, ``6p shoot_at_205``, ``6p shoot_near_205``
       (floors at 200 saturate at 205 with no fault, the next flag faults),
       ``6p flag_glitch``, ``unit-seqopt dtopt_ceiling``
   * - DR-06
     - One median filter over a shared phase-current port never passes a
       single high phase, so sharing and overcurrent miss it.
     - High
     - Per-phase channels with their own history. Cycle-by-cycle overcurrent
       uses the raw sample.
     - ``6p dr06_share``
   * - DR-07
     - Input V and I sampled at fixed counter values land on switching edges,
       so the A-B-B-A difference measures sample timing.
     - High
     - Sensors upstream of the input capacitors behind an anti-alias filter.
       Sample instants walk across one phase slot over 32 periods.
     - ``6p dr07_walk``, ``unit-dpwm dpwm_vi_walk``, and ``6p opt_conv_20a``
       and ``6p opt_conv_60a``, which compare the input power held after
       convergence with the plant's minimum over the dead-time grid.
   * - DR-08
     - A coefficient commit between the partial sum and the next fast path
       mixes two banks in one update.
     - Medium
     - The live bank is loaded at the start of the next partial-sum
       computation, and commit copies.
     - ``unit-comp comp_commit``, ``6p comp_commit``
   * - DR-09
     - The OV crowbar finds a phase in DEAD_LH, which could only go on to
       HS_ON.
     - Medium
     - DEAD_LH may return to LS_ON on a crowbar.
     - ``6p fault_ov_states``, ``unit-dpwm dpwm_crowbar``
   * - DR-10
     - The four edge times cannot be computed in the latch cycle at 320 MHz.
     - High
     - Inputs latched 5 cycles ahead and edges computed in a pipeline.
     - ``6p edge_model``, ``unit-dpwm dpwm_clamp``, and ``make synth``
       (both builds meet 320 MHz at the slow corner before placement).
   * - DR-11
     - Loop gain scales with the active phase count, so a step with phases
       shed droops far beyond 30 mV.
     - High
     - Error scaled by N_full / N_active, held to a third of that with one
       phase. The step target is measured with all phases, and a shed-state
       step is a documented check.
     - ``6p load_step``, ``6p shed_step``, ``6p shed_single``,
       ``4p2 scale_one``, ``4p2 load_step_a``, ``4p2 load_step_b``
   * - DR-12
     - A small start step near 205 ticks gives only inconclusive verdicts and
       the dead times never leave the power-on setting.
     - Medium
     - Inconclusive verdicts double the step until the first reversal
       (DR-27). R counts from the first reversal.
     - ``unit-dtopt dtopt_double``, ``6p opt_conv_20a`` (seed 61 in CI, 63,
       65, 67 and 69 under ``make long``)
   * - DR-13
     - Short CI windows change the statistics, and 1.5 s runs do not fit CI.
     - Medium
     - CI runs convergence at the production window until convergence plus a
       20 ms hold. The full runs have their own target.
     - ``6p opt_conv_20a`` and ``6p opt_conv_60a`` run in CI at W = 256 and
       G = 8 until convergence plus 20 ms. ``make long`` runs the 1.5 s
       versions (``6p opt_conv_20a_full``, ``_60a_full``) and the
       disturbance runs (``6p dist_long_*``).
   * - DR-14
     - The error ADC freezes at a nonzero code but keeps answering. The
       compensator integrates the frozen error, the duty climbs and OV never
       trips because it reads the same frozen code.
     - High
     - The sequencer raises ERR_FROZEN when one nonzero code persists while
       the averaged duty moves more than ``FROZEN`` ticks, enabled by default.
     - ``6p fault_err_frozen`` (shutdown before the output is 0.2 V above
       target), ``unit-seqopt seq_frozen``
   * - DR-15
     - The output is shorted in soft start at high duty. A mid-pulse current
       sample cuts each pulse only after 0.45 us, so the current climbs 15 A
       per period although every pulse is limited.
     - High
     - A pre-start current sample is requested ahead of every phase start, and
       an overcurrent reading then skips that cycle's high-side pulse.
     - ``6p short_soft_start`` (peak phase current within 20% of the limit),
       ``unit-dpwm dpwm_oc_cut``

2. Findings After Integration
=============================

The cases below were found after the units were integrated, most of them in
closed-loop runs against the plant and the rest in proofs, directed tests and
a check of the pin constraints. Each changed the design or its constraints and
is covered as listed in the table that follows.

.. list-table::
   :header-rows: 1
   :widths: 6 32 7 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-16
     - With the reset coefficient bank, soft start from 0 mV pumps the output
       against the minimum-duty clamp and trips OV within a few periods.
     - High
     - Outside regulation the scaled error is shifted right by ``SOFT_SHIFT``
       (reset 3). Soft start ends only when the error is within one code, so
       the step to full gain does not kick the derivative term.
     - ``6p regulate_600``, ``6p regulate_800``, ``6p regulate_1000``
   * - DR-17
     - With one phase switching the duty updates once per period, and the
       full-count crossover makes the loop unstable (OV at 8 A).
     - High
     - The error scale with one phase is held to a third of N_full / 1.
     - ``6p shed_single``, ``4p2 scale_one``
   * - DR-18
     - A purely integrating sharing loop drives a phase current that itself
       integrates the trim, so the trims ring for hundreds of periods.
     - Medium
     - A proportional term (``SHARE_PSHIFT``) is added to the integral.
     - ``6p dr06_share``, ``unit-feprot feprot_smoke``
   * - DR-19
     - A restart after a fault begins at a 0 mV set point into a charged
       output, and the first error samples kick the compensator into OV. After
       an OV crowbar the output filter is still ringing with large inductor
       currents.
     - High
     - Soft start begins at the output voltage read while the rail is off,
       and a rail restarts only 16 periods after a fault is cleared.
     - ``6p fault_ov``, ``6p fault_uv``, ``6p fault_stage``,
       ``6p fault_oc_persist``, ``unit-seqopt seq_fault``
   * - DR-24
     - A common-mode group with B below the shoot-through threshold of several
       phases. Phases 1 to 4 flag in the period and discard the group. Phase 0
       (latched 5 cycles before the boundary) and phase 5 (its HL edge falls
       just after the boundary) flag one period later, find no group running
       and back off both edges from A, so both floors rise to A plus the
       back-off (85 ticks at 60 A) and converged power misses its target.
     - High
     - A shoot-through event is charged to the cycle that produced it. A flag
       from a cycle latched while B was live backs off only the edges that B
       moved shorter, and their floors rise to that cycle's B value plus the
       back-off, whether or not the group still runs.
     - ``unit-dtopt dtopt_shoot_late``, ``6p opt_conv_60a`` (phase 5 ends
       with its floors at 18 to 21 ticks), ``6p dist_ripple``
   * - DR-25
     - The converged status needed every switching edge's trim group
       converged at once. Near the optimum a trim move of one edge changes
       input power by a sixth of a common-mode move, so at 20 A its verdicts
       sit at the noise and one false accept resets a group's count. Both
       CI convergence runs took 130 decisions (140 ms) without the status,
       while input power was already within 0.13% of the grid minimum.
     - Medium
     - A rail reports converged from the decision that converges its second
       common-mode group and moves it to trim, and the bit holds through
       tracking until the group state resets. A separate status bit shows
       every trim group converged at once.
     - ``unit-dtopt dtopt_converge``, ``6p opt_conv_20a``,
       ``6p opt_conv_60a``
   * - DR-27
     - With convergence taken from common mode, ``6p opt_conv_20a`` at seeds
       63 and 67 converged the LH group at 189 and 173 ticks (best 11 to 14),
       0.54% above the grid minimum. The group accepted one 16-tick move,
       the next 16-tick verdict was inconclusive because the LH loss at
       20 A is only diode conduction, and that verdict counted as a
       reversal, so the step halved to 1 and the count ran out.
     - High
     - An inconclusive verdict doubles the step until the group's first
       reversal, not its first accept.
     - ``6p opt_conv_20a`` at seeds 61, 63, 65 and 67, ``unit-dtopt
       dtopt_accept_inconclusive``
   * - DR-26
     - A group on a loss that is flat over more than ``MAX_STEP`` (the LH
       edges at light load, where the valley current is negative) gets only
       inconclusive verdicts. Its step doubles to ``MAX_STEP`` and its B
       setting then repeats until noise gives an accept or a reversal, so a
       flat common-mode group never converges and at 20 A a trim group on
       LH3 was carried from 21 to 85 ticks by one false accept.
     - Medium
     - An inconclusive verdict with the step already at ``MAX_STEP`` is a
       reversal, like one after the group's first reversal.
     - ``unit-dtopt dtopt_flat_max`` (loss flat over the whole range,
       steps 16, 32, 64, 32, the rail converges at 205 ticks),
       ``unit-dtopt dtopt_double``
   * - DR-33
     - One reset bank served every rail. Its zeros sat close to z = 1 and
       its derivative term moved the duty by 516 ticks for one error code,
       so at light load the high-side pulse moved by 18 to 48 cycles from
       slot to slot and ``6p restart_1000`` reached -5.48 A. A bank that
       fixed that left the 4+2 build's two-phase rail with 23 degrees of
       phase margin.
     - High
     - Each rail resets to a bank designed for its full phase count in its
       build (six, four and two phases), selected by the rail count and
       rail index. The banks come from a design script beside their include
       file, which keeps 50 degrees of phase margin, stability at the
       soft-start gain and a soft-start ramp lag of at most 20 codes, checks
       the six-phase bank against the restart after an OV crowbar, and takes
       the quietest bank that holds a 5 A per phase step within 24 mV
       (Interface Specification, section 6.3). The new banks keep
       most of a one-code kick, so the averaged frozen-converter check
       stays, and its hold grew to 12 samples so that a code below
       ``UV_THR`` reaches the undervoltage check first.
     - ``6p restart_1000``, ``6p duty_steady``, ``4p2 duty_steady_a``,
       ``4p2 duty_steady_b``, ``6p load_step``, ``6p load_step_opt``,
       ``4p2 fault_one_rail``, ``6p fault_ov``, ``6p fault_uv``,
       ``6p fault_err_frozen``,
       ``unit-seqopt seq_frozen``, ``6p reg_reset``, ``4p2 reg_reset``,
       ``unit-regs header_map``
   * - DR-34
     - Started into 60 A from a charged 0.8 V output, the rail entered
       REGULATE in the cycle after the start, on an error sample read before
       its phases had switched, and its preset took DT_LH off as at light
       load. The output fell to 0.7318 V at full gain while the inductor
       currents rose from zero.
     - High
     - Soft start counts only error samples that follow a period boundary
       closing a whole period of switching at the target, and enters
       REGULATE on the first of them within one code. A rail starts only
       after an error sample taken while it is enabled. When that sample
       shows the output falling by two codes or more over one slot, the
       preset is the full duty without the DT_LH correction. The rail
       current is zero at every start, so it cannot set the preset. With
       the six-phase reset bank the output stays within 30 mV from REGULATE
       on. Soft start runs at reduced gain, so the output still falls to
       0.668 V before REGULATE, and that remains open.
     - ``6p start_heavy_charged``, ``4p2 start_heavy_charged_a`` and ``_b``
       (within 30 mV from REGULATE, no cut),
       ``unit-seqopt seq_exit``, ``unit-seqopt seq_track``,
       and the light-load starts ``6p restart_800``,
       ``6p precharge_500_800``, ``6p precharge_1000_600``,
       ``6p start_heavy``, ``4p2 reset_restart``, ``4p2 fault_restart``
   * - DR-40
     - A flag in a group's lead-in sets the optimizer's hold, which is still
       standing at the group's first B boundary, because the next window
       report comes 3 cycles after it. The optimizer withholds B, all four
       windows are clean, and the group was reported clean, so an A-A-A-A
       group entered the pooled sum. A short run took a B-better decision
       on such groups. The same case made ``6p dist_long_combined`` see a
       result 264 periods after what its watch took for the group's start.
     - High
     - The estimator rebuilds the hold from its own window reports and flags
       a group whose B boundary finds it standing (Interface Specification,
       section 10.4). The disturbance watch places groups at the
       estimator's group begin.
     - ``6p opt_lead_hold`` (model), ``4p2 opt_settle_rail_b`` (model),
       ``unit-pwrest pwrest_flags``, ``pwrest_rails``, ``pwrest_vset``
       (model)
   * - DR-41
     - After a phase-set change at a duty above Dmax - 32k, a start delayed
       by the low-side minimum on-time delays the next start again, so the
       phase never returns to its new offset while the duty stays high
       (phase set 000011 to 000111 at Dmax: phase 1 starts at count 160 in
       every period instead of 106). Found by the offset proof.
     - High
     - The start after a delayed one is skipped, with LS left on, when it
       also cannot go on time, so every phase starts on its new offset
       within 971 cycles of the change (Interface Specification,
       section 3). The bound is proved for every phase of both builds, with
       no all-off, crowbar, overcurrent cut, shed or further change between
       the phase-set change and the start. With the skip removed the proof
       no longer closes.
     - ``unit-dpwm dpwm_offset_late`` (six transitions at high duty, both
       builds), ``unit-dpwm dpwm_shed``, the offset checker's
       ``first_start_on_offset`` in every top-level test, proofs ``gate``,
       ``dead_time_*``, ``offset_*`` and ``offset_bound_*`` (all unbounded)
   * - DR-42
     - Rail B restarted after its OV crowbar latched OV again in soft start.
       The crowbar leaves negative current in the inductors, the output
       rings to -0.147 V, the set-point code stops at 0, and the loop's
       first updates overshoot to 0.141 V at a 15 mV code, 100 mV above
       the code on two samples. The old four- and two-phase banks would
       reach about 0.57 V from -150 mV.
     - High
     - On a rising soft-start ramp OV latches only when the sample also
       shows the output above the target, or reads full scale, so OV
       protects at the larger of code + ``OV_THR`` and the target
       (Interface Specification, section 7.2). The four- and two-phase
       banks were redesigned against a restart from -150 mV.
     - ``4p2 cover_faults_b``, ``4p2 ov_restart_a_discharged``,
       ``_b_discharged``, ``_a_charged``, ``_b_charged``,
       ``4p2 ov_soft_start_b`` (a real overvoltage in soft start is still
       crowbarred), ``unit-seqopt seq_ov_ramp``

   * - DR-43
     - An OV fault cleared at the bottom of the crowbar ring leaves the
       output at -0.93 V (six-phase) or -1.11 V (rail B). Every error sample
       reads full scale at a code of 0, the start condition never holds, and
       the rail stays off with no fault and no status showing why.
     - High
     - Open. Candidates: end the crowbar at the output's zero crossing, or
       allow a start from a full-scale sample at a code of 0.
     - ``6p ov_ring_deep_clear``, ``4p2 ov_ring_deep_clear_b`` (both fail,
       listed as known failures)
   * - DR-44
     - A load-band change aborts the running group in the cycle after the
       boundary, and the estimator cleared the current window's flag as its
       sequence went idle, so the band event was lost and the optimizer
       started a group 325 cycles later with no clean window in between. A
       window that closed at that boundary lost its report to the abort, so
       a window flagged only by its load test never set the hold.
     - High
     - The aborted window, with its flag, stays the current window until
       the monitor window that starts at the next boundary, and a window
       closed before an abort is still reported (Interface Specification,
       section 10.5).
     - ``6p abort_hold``, ``4p2 abort_hold_a``, ``unit-pwrest
       pwrest_abort_hold`` (model)
   * - DR-45
     - An ``ERR_ADV`` change while a rail runs moved a slot's request
       across the boundary, so the slot was requested twice (61 to 49 on
       six phases, requests 12 cycles apart, the first ended as stale and
       ``ERR_STALE`` faulted the rail) or not at all (49 to 61).
     - High
     - Each rail requests its slots in order and keeps the next slot and
       the cycles to its start. A passed request point is requested late,
       at least 40 cycles after the previous request (Interface
       Specification, section 2.3).
     - ``6p err_adv_steps``, ``err_adv_steps_fast``, ``err_adv_random``,
       ``4p2 err_adv_steps_two``, ``err_adv_steps_two_fast``,
       ``err_adv_random_two``, ``unit-dpwm dpwm_err_adv``,
       ``dpwm_err_adv_random``, the DPWM checker's request assertions in
       every test
   * - DR-46
     - Every gate and fine-code pin had an output window of 0 to 1,250 ps
       and no load, so a layout could switch a phase's HS pin 1,875 ps after
       its LS pin. At the 10-tick hard floor (977 ps) the gates would overlap
       by 0.9 ns, and one tick of spread costs the 98 ps resolution.
     - High
     - A 5 fF load on every output pin, a 100 to 800 ps window for the gate
       and fine-code pins, pin-to-pin checks of 85 ps inside each phase, one
       pin group per phase, and a spread budget under one tick at WC and BC
       (Interface Specification, section 2.2), reported per phase by
       ``make synth`` and ``make pnr``. The pin groups are needed, because a
       six-phase DPWM layout without them spread 98.9 ps at WC. Every gate
       and fine-code flop drives its pin alone, because a gate flop that
       also fed the edge scheduler spread 95.3 ps at WC.
     - ``make synth`` of both builds, with an ideal clock, and ``make pnr``
       of ``bvr_dpwm`` in both builds, each failing on a phase that spreads
       one tick or more
   * - DR-47
     - A group's begin drops the monitor window without a report, and the
       estimator started the new window's flag from that cycle's events
       only. A reject count that first crossed ``REJ_LIMIT`` in the begin
       cycle therefore set no flag and no hold, and the group measured B
       while the inputs were being rejected.
     - Medium
     - Such a crossing flags W1. A reject is counted 3 cycles after its
       sample's port valid or stale cycle, and one counted in the boundary
       cycle that ends a window belongs to that window (Interface
       Specification, section 10.4).
     - ``6p rej_group_begin``, ``4p2 rej_group_begin_two`` (a stale
       input-current conversion counted in the begin cycle)
   * - DR-48
     - The pre-start phase-current request compared the period counter with
       ``C - IPH_LEAD`` from the live settings, so an ``IPH_LEAD`` change or
       a moved offset at a boundary requested one start twice (the second
       request ended the first conversion as stale and counted a reject) or
       not at all (the pulse ran without its overcurrent sample).
     - Medium
     - Each phase requests its next start once, in the first cycle in which
       the start is at most ``IPH_LEAD`` cycles ahead (Interface
       Specification, section 2.3).
     - ``6p iph_lead_steps``, ``4p2 iph_lead_steps_two``, ``unit-dpwm
       dpwm_iph_lead``, ``dpwm_iph_random``

3. Second Review
================

The second review of the plan raised six cases. Two of them, DR-14 and
DR-15, were fixed with the first closed loop and stand in section 1. The
other four were worked through the landed design and are listed below, each
with its state and the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 32 7 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-20
     - A rail faulted at 0.8 V and 0.1 A and cleared 1 ms later still holds
       about 0.8 V. Its ramp started from one error sample read at a DAC code
       of 0, which saturates at 254 mV, so OV tripped and the crowbar
       discharged the output through the low sides. The restart tests
       discharged the output first and did not show it.
     - High
     - While a rail is stopped, each error sample moves the set-point code by
       the whole error, so the code follows the output and soft start ramps
       from there to the target in either direction. The compensator history
       is preset to the duty for that code, formed from the input voltage
       through a reciprocal table and less DT_LH while the output holds its
       charge (DR-34).
     - ``6p restart_800``, ``6p restart_1000``, ``6p precharge_500_800``,
       ``6p precharge_1000_600``, ``6p start_heavy``, ``6p
       start_heavy_charged``, ``4p2 reset_restart``, ``unit-seqopt
       seq_track``, ``unit-comp comp_preset``
   * - DR-21
     - A shoot-through flag on a phase outside the group that is running.
     - Medium
     - Already handled. A phase whose edges the group did not shorten backs
       off both edges and raises both floors, and the group is discarded.
     - ``6p shoot_outside_group`` (flag on phase 4 during a trim group on
       phase 2)
   * - DR-22
     - After a group's first accept, an inconclusive verdict changed neither
       step nor direction. A step that straddles the minimum (A at 93 ticks,
       B at 29, minimum near 60 at 60 A) was repeated until noise ended it,
       and convergence never started counting.
     - High
     - After the group's first accept or reversal, an inconclusive verdict
       halves the step, reverses the direction and counts as a reversal.
     - ``unit-dtopt dtopt_flat`` (loss flat from 25 to 130 ticks, the group
       converges), ``6p opt_conv_60a``
   * - DR-23
     - Phase 0 latches its next cycle before the boundary at which a back-off
       lands, runs once more with the short dead time and flags again, and
       the second flag raises both floors.
     - Medium
     - The boundary that applies a phase's back-off starts a hold. Later flags
       of that phase are counted and flag the window, but cause no back-off,
       floor raise or fault until the phase starts a cycle latched after that
       boundary.
     - ``unit-dtopt dtopt_shoot_hold``, ``6p shoot_hold_p0`` and
       ``6p shoot_hold_mid`` (flag from the plant's loss model on the
       shortened LH edge, one floor rises once), ``unit-seqopt
       dtopt_ceiling``

4. Third Review
===============

Four optimizer targets were missed, each through one false verdict that moved
a dead time far from its optimum and was never undone. A decisive verdict
confirmed by a repeat of the same group, a short dither, a per-rail load
contrast and a trim step limit were proposed and reviewed against the
requirements, and the review broke them as below. The fixes are in the
Interface Specification, sections 9 to 11. Tests named ``unit-pwrest`` and
``unit-regs`` are in this repository's unit lists. Tests named ``unit-dtopt``
belong to the optimizer's unit testbench, and the top-level tests marked
(model) were written from the specification against the optimizer reference
model.

.. list-table::
   :header-rows: 1
   :widths: 6 32 7 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-28
     - At 20 A one group at an 8-tick step detects the real improvement with
       p = 0.36 (sigma of dP about 8.3 mW against 21.9 mW of signal at
       k = 3). A confirmed repeat needs two detections (p = 0.13), so most
       decisions are inconclusive, and common mode counts as converged about
       24 ticks from its optimum, about 0.37% of input power, with nothing
       that undoes it.
     - High
     - A decision pools the truncated dP of its clean groups over up to
       ``PAIRS`` pairs (``OPT_POOL``, reset 2) of groups on the same A and B
       and tests 5 S\ :sup:`2` > n k\ :sup:`2` V after each pair. Step,
       convergence and ``OPT_DECISIONS`` count decisions.
     - ``unit-pwrest pwrest_pool`` (a loss of 1.8 sigma that every group
       alone and the first pair miss, found after two pairs, then the pool
       cleared by a new decision), ``unit-dtopt dtopt_pairs``,
       ``unit-dtopt dtopt_rerun``, ``6p opt_conv_20a`` and ``6p
       opt_conv_60a`` (model), and the 1.5 s runs of ``make long``
   * - DR-29
     - Events in a settle period belonged to no window. A phase shed in
       B1's settle leaves A1 at N phases and the other windows at N - 1, so
       dP is hundreds of mW, and Z inflates V for many groups. In the 4+2
       build rail B disabled in a settle gives dP of about -11 W with no
       flag.
     - High
     - Every window flag opens at the start of its settle, so the group
       flag spans W1's settle to the end of W4, lead-in excluded. A rail
       in REGULATE when the group begins and not when W4 ends also flags
       the group.
     - ``unit-pwrest pwrest_flags`` (phase count, ``DT_CMD`` write and error
       band in each of the four settles), ``unit-pwrest pwrest_rails`` (rail
       B disabled in W3's settle), ``6p opt_settle_shed``, ``6p
       opt_settle_write`` and ``4p2 opt_settle_rail_b`` (model)
   * - DR-30
     - A group of W + G = 300 periods is three 2.5 kHz ripple cycles long, so
       a repeat sees the ripple at nearly the same phase and a locked bias
       passes both verdicts. The conduction loss of a linear load ramp is
       quadratic in time and biases every A-B-B-A group the same way, with Z
       and the load contrast both zero.
     - Medium
     - The groups of a decision alternate A-B-B-A and B-A-A-B, and the test
       runs only on whole pairs. Each group starts after a lead-in of 0 to
       2\ :sup:`m` - 1 periods from a 16-bit LFSR (x\ :sup:`16` +
       x\ :sup:`14` + x\ :sup:`13` + x\ :sup:`11` + 1, seed 0xACE1).
     - ``unit-pwrest pwrest_lock`` (a quadratic bias gives the two groups of
       a pair equal and opposite dP and no verdict), ``unit-pwrest
       pwrest_mirror``, ``unit-pwrest pwrest_lead``, ``6p opt_load_linear``
       (model), ``6p dist_long_ripple_locked`` and the disturbance runs of
       ``make long``
   * - DR-31
     - In the 4+2 build rail A at 0.6 V and rail B at 1.0 V each sit just
       under a per-rail load-contrast limit with the same sign, and their
       dP bias adds up to twice what the limit was sized for.
     - Medium
     - One load contrast, the sum over regulating rails of set point times
       the B-less-A rail current, against ``PE_CONTRAST`` in 0.1 mW. Its
       reset value, 400 mW, sits above the contrast that a 64-tick step
       itself gives at a steady 20 A (310 mW), because a contrast from the
       group's own B setting would flag every rerun.
     - ``unit-pwrest pwrest_contrast`` (both rails under a per-rail limit
       flagged, one rail under it not, a load turning round flagged, a
       linear ramp not), ``unit-regs reset_values``, ``4p2
       opt_contrast_two``, ``6p opt_load_turn`` and ``6p opt_load_delta``
       (model)
   * - DR-32
     - A shoot-through flag on a phase whose edges the running group has not
       shortened (during an A setting, or on a rail-B phase while a rail-A
       group runs) matched no rule of the plan and backed nothing off.
     - Medium
     - The flag is charged to the cycle that produced it, 4 cycles before
       the qualified event, and backs off both edges of the phase when that
       cycle shortened none, as the design already did.
     - ``6p opt_shoot_a_window``, ``4p2 opt_shoot_rail_b`` and ``6p
       opt_shoot_qualify`` (model), ``unit-dtopt dtopt_shoot_other``,
       ``6p shoot_outside_group``

5. Fourth Review
================

After the pooled decisions, a 5 A load toggling near the window rate left
common-mode LH at 188 ticks against an optimum of 11 to 13, a load ramp that
turns round inside a group left a residue of -5.7 sigma unflagged, and a flag
caused by a group's own B setting could repeat on every rerun. A pair load
test against the difference of the two contrasts, a rerun limit that only
drops and moves on, and a longer pool for every decision at its largest step
were proposed and reviewed, and the review broke them as below. The fixes are
in the Interface Specification, sections 10 and 11.

.. list-table::
   :header-rows: 1
   :widths: 6 32 7 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-35
     - The mid-pulse phase-current reading moves with the dead-time step
       (about 310 mW at a 64-tick step at 20 A), so the group contrast limit
       sits at 400 mW and a turnaround biasing dP by 47 mW passes. A test on
       C1 - C2 cancels the offset but tests the wrong quantity, because the
       pair's bias is (C1 + C2) over the efficiency, so a 0.1 A ripple at
       420 Hz is never flagged.
     - High
     - A loose group limit (``PE_CONTRAST``) stays for gross events. Every
       completed pair is tested on ``|C1 + C2 - O|`` against ``PAIR_LIMIT``,
       with ``O`` a learned coefficient per rail and edge type times the
       pair's summed B - A difference, learned by a normalized sign step from
       every pair that no group flag touched, kept through band changes. A
       flagged pair leaves the pool and runs again as one rerun. Not yet
       effective: the measured offset is far from linear in the dead time
       (it changes sign between neighbouring LH steps at 20 A), so a pair
       limit that a steady load never trips (250 mW) is above the bias of
       the ripple (97 mW seen) and of the turnaround pair (85 mW seen).
       Most of the offset comes from requesting the mid-pulse sample in
       whole cycles. The request lands 0 to 31 ticks before the true
       midpoint, and with the phases' fine offsets the rail reading is a
       saw-tooth of about 13 mW per tick of the midpoint, 60 to 80 mW peak
       to peak per group, that moves with DT_LH, the duty, the load and the
       trims. The diode's share of the waveform adds a small term that is
       linear in the dead time (about 380 in the coefficient's units at
       20 A and at 60 A). A request dithered over 32 periods by the
       bit-reversed walk index leaves under 10 mW on steady pairs in a
       replay of the plant's inductor current, and a prototype with a
       60 mW limit passed ``6p opt_load_ripple``, ``opt_pair_steady_20a``
       and ``_60a``, ``opt_conv_20a`` and ``opt_conv_60a`` and flagged the
       turnaround pair of ``6p opt_load_ramp`` (74 mW). It is not built.
     - ``6p opt_pair_steady_20a`` and ``_60a`` (64-tick steps never
       flagged), ``unit-pwrest pwrest_pair``, ``pwrest_offset`` (learning
       from its reset value and across a band change); ``6p
       opt_load_ripple`` and ``6p opt_load_ramp`` fail and are listed as
       known failures
   * - DR-36
     - A flag caused by the group's own B setting repeats on every rerun, so
       the decision never ends. A limit that only drops and moves on brings
       the same group back with the same flag, and CONVERGED either never
       sets or sets on drops.
     - High
     - At most ``RERUNS`` reruns of flagged groups or pairs (reset 4). The
       next flag drops the decision with no move, halves the step without a
       reversal, leaves the convergence count alone, counts in ``DROPS`` and
       passes the turn. ``CONV_R`` drops in a row set the rail's ``STALLED``
       bit and interrupt, cleared by the next decision with a verdict.
     - ``unit-dtopt dtopt_rerun_limit``, ``dtopt_pair_flag``,
       ``dtopt_stall``, ``6p opt_stalled`` (every pair flagged, STALLED set,
       CONVERGED clear, no dead time moved), proof ``dtopt_move`` (a drop
       at the rerun limit moves no dead time, no move without a verdict)
   * - DR-37
     - The running variance comes from Z, which is blind to a disturbance
       near the window rate (Var Z / Var dP falls from 5 to about 0.26 at 15%
       from it), so ripple or a toggle there passes the test about half of
       the time.
     - High
     - A second running variance ``V_D`` from each clean pair's
       ``D = dP1 - dP2``, scaled by 5/2 to the scale of ``V``, and the test
       uses ``max(V, V_D)``.
     - ``unit-pwrest pwrest_vard`` (model); the off-rate disturbance runs
       ``6p dist_long_toggle_above``, ``_below``, ``dist_long_ripple_above``
       and ``_below`` are on the ``make long`` list and were not run
   * - DR-38
     - A VSET ramp on a regulating rail inside a group moves input power by
       about 2.2 W while the error stays in band and the contrast stays
       flat.
     - Medium
     - A change of a regulating rail's set-point code flags the window, from
       W1's settle to the end of W4.
     - ``6p opt_vset_flag`` (a write in each settle and each window, 8 of 8
       flagged, no verdict, V unchanged, model), ``unit-pwrest
       pwrest_vset``
   * - DR-39
     - A common-mode decision at the largest step ends inconclusive after
       two pairs under a noise-raising disturbance, counts as the first
       reversal, and the group converges next to its power-on setting. A
       longer pool for every decision at its maximum step would also catch
       every first trim decision.
     - Medium
     - Common-mode decisions at ``MAX_STEP`` pool up to ``PAIRS_MAX`` pairs
       (reset 8), trim stops at ``PAIRS``, and looks beyond ``PAIRS`` test
       against ``k`` raised by 23/16 from a constant table
       (``bvr_look_gen.py`` computes the false-verdict rate by numerical
       integration: 0.492% for two looks at k = 3, 0.496% for eight looks
       with the table, 1.27% without it).
     - ``unit-dtopt dtopt_long_pool``, ``dtopt_trim_pool``, ``unit-pwrest
       pwrest_look`` (model), ``6p opt_pair_steady_20a`` (a pool past
       ``PAIRS``); ``6p dist_long_toggle`` logs every LH decision and was
       not run
