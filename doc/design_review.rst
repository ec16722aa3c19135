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
       fault for the whole window is masked and gets no optimizer turn.
     - ``4p2 opt_rail_b_off`` and ``4p2 opt_rail_b_fault`` (rail A decides
       on four clean groups and rail B gets no turn), ``unit-pwrest
       pwrest_rails``, ``unit-dtopt dtopt_rails``. The same tests run to
       convergence outside CI and do not yet converge (see the known issues).
   * - DR-04
     - An APB read in the first cycle after reset release falls inside the
       synchronized internal reset and returns zero.
     - High
     - PREADY low until the internal reset is released, read data reloaded
       while PREADY is low.
     - ``6p reset_first_access``, ``4p2 reset_first_access``,
       ``6p reset_during_apb``, ``unit-regs reset_access``
   * - DR-05
     - A back-off near 205 ticks or a floor write of 230 empties the clamp
       range, so the DPWM drives below the floor or above 20 ns.
     - High
     - Floors saturate at 205. Shoot-through with the floor at 205 latches a
       rail fault. Flags count after 2 consecutive cycles.
     - ``6p floor_saturate``, ``6p shoot_at_205``, ``6p flag_glitch``,
       ``unit-seqopt dtopt_ceiling``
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
     - ``6p dr07_walk``, ``unit-dpwm dpwm_vi_walk``. The convergence run
       against the plant's minimum is not yet built.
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
     - ``6p edge_model``, ``unit-dpwm dpwm_clamp``. Synthesis and timing are
       not yet run.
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
     - Inconclusive verdicts double the step until the first accept or
       reversal. R counts from the first reversal.
     - ``unit-dtopt dtopt_double``. The top-level convergence run is not yet
       built.
   * - DR-13
     - Short CI windows change the statistics, and 1.5 s runs do not fit CI.
     - Medium
     - CI runs convergence at the production window until convergence plus a
       20 ms hold. The full runs have their own target.
     - Not yet covered (top-level convergence runs are not yet built)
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

2. Findings From Simulation
===========================

The closed-loop runs against the plant found the cases below after the units
were integrated. Each changed the design and is covered as listed in the table
that follows.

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
