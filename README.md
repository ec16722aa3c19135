# Brookside-VRC

## 1 Design

Brookside-VRC is a digital multiphase buck controller for external smart power
stages on a 5 V intermediate bus. Every phase switches at 1 MHz from one
320 MHz clock, and each gate edge carries a 5-bit fine code for the gate
driver's calibrated delay line, so duty and dead time move in steps of
97.66 ps. A hardware perturb-and-observe loop tunes the 12 dead times against
the measured input power. Each decision pools the evidence of mirrored pairs of
A-B-B-A and B-A-A-B groups, and only samples, windows, groups and pairs that
have passed their checks enter it. A decision that keeps being flagged is
dropped after a set number of reruns with no move, and a rail held by a
persistent disturbance reports itself stalled.

Two builds ship from one RTL source. `bvr_vrc_6p` regulates one rail with six
phases. `bvr_vrc_4p2` regulates a four-phase and a two-phase rail and
time-shares the compensator and the optimizer between them. The RTL is
Verilog-2005 and the testbenches are SystemVerilog. Ports, registers and timing
are specified in the Brookside-VRC Interface Specification under `doc/`, and
the design review findings with the tests that cover them are kept beside it.

The block diagram below shows the units and the main paths between them.

```
   error ADC        phase-current ADC     input V and I ADC      fault and shoot-through flags
       |                   |                      |                           |
  +----v-------------------v----------------------v----+                +-----v-----+
  | bvr_frontend   range, median of three, stale,      |                | bvr_sync  |
  |                stuck, reject counts                |                +-----+-----+
  +----+-------------------+----------------------+----+                      |
       | error             | phase current        | V, I, rejects             |
  +----v-----+      +------v-------+       +------v------+                    |
  | bvr_comp |      | bvr_protect  |<------+-------------+--------------------+
  | 3P2Z MAC |      | sharing, OC, |       | bvr_pwrest  |
  +----+-----+      | OV, UV       |       | V x I, ABBA |
       | duty       +--+--------+--+       +------+------+
       |       trim, cut|        | faults         | verdict
  +----v----------------v--+  +--v--------+  +----v---------+
  | bvr_dpwm               |<-+ bvr_seq   +->| bvr_dtopt    |
  | counter, offsets,      |  | soft start|  | P&O, bands,  |
  | edge schedulers        |<-+ shed, add |  | floors       |
  +---+----------------+---+  +-----------+  +----+---------+
      |                |                          | dead times, floors
  gates and       sample requests                 |
  fine codes                                      v
                  +---------------------------------------------------+
   APB4  <------->| bvr_regs   shadow and live registers, interrupt   |
                  +---------------------------------------------------+
```

## 2 Features

- Six-phase single-rail and 4+2 two-rail builds from one source
- 320-count period counter with 360/N interleaving kept through phase shed and add
- 97.66 ps duty and dead-time resolution through 5-bit fine codes
- 12 dead times from 0 to 20 ns, each with a floor register and a hard floor
- Three-pole, two-zero compensator with 16-bit shadowed coefficients, anti-windup clamp and a reset bank designed for each rail of each build
- Range, median-of-three, stale and stuck checks on every ADC channel
- Per-phase current sharing, cycle-by-cycle overcurrent, OV, UV and stage-fault response
- Input power estimator with A-B-B-A and B-A-A-B groups, a random lead-in, group-wide flags (set-point changes and a withheld B included), a load-contrast flag, a pair load test against a learned reading offset, and running variances from Z and from the pair difference
- Perturb-and-observe dead-time optimizer with decisions pooled over group pairs, a rerun limit with a stalled status and interrupt, a longer pool at the largest common-mode step with a look table, separate step limits for common mode and trim, and load-band memory
- Shoot-through back-off charged to the cycle that flagged, floor raise, and a rail fault when the floor is already at 20 ns
- Soft start from the output voltage of a charged rail, with the compensator preset to the matching duty and REGULATE entered only on samples taken after switching began
- Detection of a frozen error converter, phase shedding, and an APB4 register block with an interrupt and a C header

## 3 Registers

The register groups are listed below. Section 12 of the Interface
Specification and the C header `sw/bvr_regs.h` give every field, access type
and reset value. Writes to configuration registers go live at the next period
boundary, and reads return the written value.

| Group | Addresses | Registers |
|---|---|---|
| Identification, control, status | 0x000-0x024 | ID, BUILD, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE, FAULT0/1, COMMIT, CNT_CLEAR |
| Loop and protection | 0x028-0x03C | PWM_CFG, COMP_CLAMP, PROT_OC, PROT_VOLT, SHARE, DT_CFG |
| Front end | 0x044-0x048 | FE_ERR_CFG, FE_ERR_FROZEN |
| Optimizer and estimator | 0x080-0x0E8 | OPT_CTRL, OPT_SETTLE, PE_CFG, PE_VAR_INIT, PE_LIMITS, LEARN_SEL, LEARN, OPT_STATUS, OPT_DECISIONS, PE_DP, PE_Z, PE_VAR_LO/HI, PE_STATUS, PHASE_STATE, OPT_POOL, PE_CONTRAST, PE_SUM, PE_LOADC, PE_PAIR, PE_OFFS0/1, PE_PAIRC, PE_PAIRO, PE_VARD_LO/HI, PE_D |
| Rail r | 0x100 + 0x40r, +0x00-0x2C | VSET, SHED, SHED_THR, ERR_BAND, COEF01/23/45, COEF_SHIFT, BAND_THR01/2H, DUTY, IRAIL |
| Front-end channel c | 0x180 + 4c, 0x1C0 + 4c | FE_RANGE, FE_CHAN for channels 0 to 9, numbered as REJ_CNT |
| Dead times per phase | 0x200-0x25C | DT_LIVE, DT_CMD, FLOOR |
| Dead-time table | 0x260-0x27C | DT_TABLE (rail, band) |
| Counters | 0x300-0x348 | REJ_CNT x10, OC_CNT, SHOOT_CNT x6 |

## 4 Tools

The flow needs Verilator 5.052 with `verilator_coverage`, slang, Yosys with
the `read_slang` front end, eqy, SymbiYosys with Yices, Bitwuzla and the
Yosys ABC engines, GNU make, git and Python 3.11 with SciPy and NumPy. `make synth` and
`make pnr` also need the OpenROAD flow scripts in `$FLOW_HOME` with the ASAP7
platform and OpenSTA, and `make gls` needs Icarus Verilog 13. `.ci/run` checks
for the tools, installs make, git and the Python packages where they are
missing and then runs `make ci`.

## 5 Build and Test

### 5.1 Make targets

The test command is `make ci`. The targets are listed below. Every product is
written under `build/`.

| Target    | Action | In CI |
|-----------|--------|-------|
| `lint`    | Verilator `-Wall` with `lint/verilator_waivers.vlt`, and slang, on both builds. Any warning fails. | yes |
| `elab`    | Yosys elaborates each build and fails on a latch, combinational loop, undriven or multiply driven net, or register initial value. One verdict line per build. | yes |
| `test`    | Builds `tb_top` for both builds and every unit testbench with line, branch and cover-point coverage, then runs every listed test. Builds and runs share the `JOBS` slots, and the work with the longest remaining path starts first, from `dv/tests/durations.txt`. Verdicts are written to `build/test/results.txt` and coverage data to `build/test/coverage`. The unit testbenches are also built without coverage for the mutant runs. | yes |
| `mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy of the RTL, rebuilds only the objects the change reached, and runs the row's tests until one fails. | yes |
| `coverage` | Merges the data of `make test` with `verilator_coverage` and reports line and branch coverage of every RTL file, per unit and in total, against 90% in total and in every unit, with the exclusions of `dv/coverage/exclusions.txt`. Reports every cover point of `dv/checkers/bvr_cover_chk.sv` as hit or missed. Fails on a figure under target, a missed point, or missing or stale data. | yes |
| `formal`  | Runs every SymbiYosys proof of `dv/formal` and prints one verdict line each with its engine, bound and time. A missing tool, an error, a time-out or a failed or undecided proof fails. A proof listed in `dv/formal/known_failures.txt` may end in FAIL only, and any other verdict of it, a pass included, fails. | yes |
| `ci`      | Runs `lint`, `elab`, `test`, `mutants`, `coverage` and `formal` in that order and stops at the first failure. The mutant baseline is taken from the passes of `test`. | yes |
| `long`    | Runs the 1.5 s convergence runs, further seeds and the disturbance runs of `dv/tests/long/list.txt`. An empty list fails. A 1.5 s run takes about 100 minutes on a quiet machine. | no |
| `synth`   | Synthesizes both builds on ASAP7 with the OpenROAD flow from `syn/config.mk` and `syn/constraints.sdc`, times the netlist with OpenSTA at the slow corner (`syn/sta.tcl`) and prints one verdict line per build. Fails on a missing figure, an unconstrained port, negative slack, or a phase whose gate and fine-code pins spread one tick (97.66 ps) or more. | no |
| `pnr`     | Lays out every unit of `bvr_top` alone, the eight units and the two synchronizers, in both builds, with the OpenROAD flow from the same `syn/config.mk` and `syn/constraints.sdc` (`UNIT` selects the module), then `syn/pnr_report.py` reads the reports of every layout. Fails on a flow that stopped, a missing report or line, an unparsed or repeated line, negative setup or hold slack at WC or BC, a router DRC violation, an unrouted net, or a `bvr_dpwm` phase whose pins spread one tick or more at WC or BC. | no |
| `gls`     | Takes the netlists of `make synth`, runs `gls_regulate` on each in Verilator against the plant, and starts each from X in Icarus with the ASAP7 cell models to check that every output is known after reset. | no |
| `clean`   | Removes `build/`. | no |

The variables below can be set on the make command line.

| Variable          | Default | Meaning |
|-------------------|---------|---------|
| `OUT`             | `build` | Output folder |
| `JOBS`            | `nproc` | Parallel builds and test runs |
| `TEST_TIMEOUT`    | 3600    | Wall-clock limit of one test in seconds |
| `FORMAL_TIMEOUT`  | 900     | Wall-clock limit of one proof in seconds |
| `LONG_TIMEOUT`    | 14400   | Wall-clock limit of one long run in seconds |
| `MUTANT_BASELINE` | empty   | Results file of an earlier `make test` whose passes stand as the mutant baseline |
| `SYNTH_CORES`     | 4       | Cores given to the OpenROAD flow in `make synth` |
| `PNR_UNITS`       | all     | Units laid out by `make pnr`, largest first |
| `PNR_JOBS`, `PNR_CORES` | 2, `nproc` / `PNR_JOBS` | Layouts run at once, and cores given to each |

### 5.2 Tests

Tests are listed in `dv/tests/list*.txt` and `dv/unit/<unit>/list.txt`, one
per line as `<build> <test> <seed> [plusargs]`. The build is `6p`, `4p2` or
`unit-<unit>`, and the seed must be nonzero. Each test runs with `+TEST`,
`+SEED`, `+verilator+rand+reset+2` and `+verilator+seed+<seed>`, and its log is
written to `build/test/<build>-<test>-<seed>.log`.

A test passes when it exits cleanly within the time limit, its only TEST line
is `TEST <name> PASSED`, and its log holds no `CHECK FAILED` line and no
`%Error`, `%Fatal` or assertion message. The run
ends with the line `N passed, N failed` and fails when a build or a test
fails. An entry of `dv/tests/known_failures.txt` (`<build> <test> <reason>`)
names the expected first failure of a test, which is the reason of its
`TEST <name> FAILED: <reason>` line. Further entries of the same test name the
`CHECK FAILED` lines that may follow the first one. A listed test is a known
failure, reported on its own line and recorded as `KNOWN` in the results, only
when it exits cleanly within the time limit, its first failure is the expected
one, every later failure line is named in its entries and its log holds no
`%Error`, `%Fatal` or assertion message. Any other outcome of a listed test
fails the run, and a reason of `watchdog`, `assertion` or `unknown test`
cannot be listed. A listed test that passes also fails the run and is reported
on its own line, so that its entries are removed. Reasons compare exactly,
except that runs of white space compare equal and a `*` in an entry stands for
any one number. A figure that may change with a seed or a model change is
therefore written as `*`, and every other figure, a rail or phase number
included, must match. `make long` reads the same file.

The convergence tests of `dv/tests/list_opt.txt` run at the production
window (W = 256 periods, G = 8) until `OPT_STATUS` reports convergence, hold
for 20 ms and compare the plant's average input power over the hold with the
plant's minimum over the dead-time grid. The full 1.5 s runs and further
seeds are listed in `dv/tests/long/list.txt`, which `make test` does not
read. `make long` runs that list. With `+OPT_REF` the optimizer reference
model (`dv/models/bvr_opt_ref.sv`) predicts every group's start, order, lead-in,
flags, pooled sum and verdict and its A and B dead times from the input
samples, and compares them with the observation points, the status registers
and the dead times measured at the gates.

The top-level testbench is compiled from `dv/tb/tb_top.sv` with `BVR_RAILS`
defined as 1 or 2. A unit testbench has `tb_<unit>` as top and is compiled
from the file lists (`*.f`) in its own folder or, where there are none, from
every source file there. Packages (`*_pkg.sv`) are compiled first, and any
other module is found by its file name on the include path. C files in a unit
folder are compiled as DPI-C sources against `sw/`, so the register unit test
`sw_program` drives the block through the C header.

### 5.3 Mutants

Each row of `dv/mutants/mutants.tsv` is a one-line RTL fault with its old and
new text and the tests that must catch it (several tests may be named,
separated by semicolons, and any failing one kills the mutant). Rows are
drawn by
`dv/mutants/draw.sh COUNT "<build> <test> <seed>" UNIT...`, which is run by hand
outside CI once a unit's tests pass. It draws half of the lines from control
logic and half from datapath with a seeded `shuf`, and picks each fault from
`dv/mutants/operators.txt`.

A mutant is killed when its test fails. A survivor fails the target unless
it is proved equivalent (rows in `dv/mutants/proofs.txt`) or waived in
`dv/mutants/waivers.txt`, which holds at most two rows. A survivor that leaves
the next state of every register unchanged is proved by eqy against the
original file. A survivor whose change only shows in states where it is never
read, such as a changed or dropped reset value, is proved sequentially. Its
line in `dv/mutants/invariants.txt` gives the unit whose ports are compared,
the registers that may differ, the induction depth, the parameter settings
and an invariant that relates the two copies. Both copies are flattened, and
the mutated copy reads every register of the original except the listed ones,
so that its next state can be compared with the original's. The reset is
asserted in the first cycle, and registers without a reset start alike in
both copies. SymbiYosys (smtbmc with Yices) must prove equal outputs, equal
next state and the invariant by k-induction for each setting. A failed or
undecided proof, a missing tool or a time-out (`MUTANT_PROOF_TIMEOUT` in the
environment, 300 s by default) leaves the mutant a survivor. A mutant that
does not build, times out or whose line is gone is not a kill and also fails
the target.

### 5.4 Proofs

The proofs of `make formal` are listed below. Each harness in `dv/formal`
uses immediate assertions, and each property is also a concurrent assertion
in the bound checkers, which run in every test of `make test`.

| Proof | Unit | Property | Engine and bound |
|---|---|---|---|
| `gate` | `bvr_dpwm_phase`, every input free | The two gates are never both on, both are low in reset, and every turn-on follows the other gate's last turn-off | smtbmc, unbounded (induction depth 4) |
| `dead_time_held_fault` | two `bvr_dtopt_edge` feeding `bvr_dpwm_phase` | Floors at most 205, live values within [max(floor, hard floor), 205], every dead time at the gates at least max(floor, hard floor), through writes, back-offs, band loads, shed, crowbar and cut, with all-off held for at least two cycles | smtbmc, unbounded (depth 8) |
| `dead_time_short_fault` | as above | The same with a one-cycle all-off | smtbmc, unbounded (depth 8) |
| `dtopt_move_six_phase`, `_four_two` | `bvr_dtopt`, every input free, period boundaries at least 8 cycles apart | One edge group per decision, every optimizer write inside the running group, a back-off only on the flagging phase, a drop at the rerun limit ends its decision, and no dead time moves without a verdict | smtbmc, unbounded (depth 4) |
| `offset_six_phase_0` to `_5`, `offset_four_two_0` to `_5` | `bvr_dpwm` | Three cycles after a phase-count change every active phase latches on round(rank x 10,240 / N) ticks, and every start from the first on-offset start stays on it | smtbmc, unbounded (depth 3) |
| `offset_bound_six_phase_0` to `_5`, `offset_bound_four_two_0` to `_5` | `bvr_dpwm` | After a change of its rail's phase set, in any cycle and rail state, every active phase takes LS off for a start on round(rank x 10,240 / N) ticks within 971 cycles, unless an all-off, crowbar, overcurrent cut, shed or further change comes first | smtbmc with Bitwuzla, unbounded (depth 4) |
| `apb_six_phase`, `_four_two` | `bvr_regs` | PREADY low and no access taken in reset, one register write per accepted write with a strobe, PSLVERR exactly for unmapped, misaligned and read-only accesses | smtbmc, unbounded (depth 3) |

## 6 Measured Results

### 6.1 Six-phase build

The figures below were measured on the six-phase build by `make test` against
the plant model (six 150 nH phases, 1.5 mF with 0.1 mOhm ESR, 5 V input, reset
coefficient bank). Each names the test that measured it.

| Quantity | Target | Measured | Test |
|---|---|---|---|
| Error sample to updated duty command | at most 24 cycles | 7 cycles worst over 6,272 samples | `6p latency` |
| 30 A load step at 0.8 V, all six phases, 20 to 50 A | within 30 mV | 23.6 mV droop | `6p load_step` |
| 30 A load step at 0.8 V, all six phases, 50 to 20 A | within 30 mV | 22.0 mV overshoot | `6p load_step` |
| Same step with perturbation running (B applied), 20 to 50 A | within 30 mV | 23.5 mV droop | `6p load_step_opt` |
| Same step with perturbation running, 50 to 20 A | within 30 mV | 21.7 mV overshoot | `6p load_step_opt` |
| Same step with three phases (documented check) | none | 24.6 mV droop, 67.4 mV overshoot | `6p shed_step` |
| Steady regulation at 0.6, 0.8 and 1.0 V, 0 to 90 A | +-10 mV | passes | `6p regulate_600`, `_800`, `_1000` |
| Light-load duty movement from slot to slot, 0.1 A and 2 A | at most 8 cycles | 6.1 and 6.9 cycles (high-side pulse), spread 10.3 and 11.6 cycles | `6p duty_steady` |
| Input power above the grid minimum at 20 A over the 20 ms after convergence | within 0.2% within 1.5 s | 0.119%, converged 130.6 ms after `OPT_EN` (30 decisions by the end of the hold) | `6p opt_conv_20a` seed 61 |
| Same at 60 A | within 0.2% within 1.5 s | 0.123%, converged 88.6 ms after `OPT_EN` (22 decisions by the end of the hold) | `6p opt_conv_60a` seed 62 |
| Optimizer reference model against the starts and their side band, lead-ins, flags, pair tests, pooled sums, verdicts, status registers and dead times at the gates, runs above | no mismatch | 0 mismatches (60 A: 89 groups, 44 pairs, 1,127,808 edge periods) | `6p opt_conv_20a`, `_60a` (`+OPT_REF`) |
| Steady load, 64-tick common-mode steps from the reset offset coefficients | no pair flagged | 0 of 4 pairs flagged at 20 A and at 60 A, largest pair residual 62 mW against the 250 mW limit | `6p opt_pair_steady_20a`, `_60a` |
| Every pair flagged by a persistent load disturbance | STALLED sets, CONVERGED does not, no dead time moves | STALLED after 2 drops at the rerun limit, 4 of 4 pairs flagged, no decision, `IRQ_STATUS.STALLED` set, cleared by the next decision once the load is steady | `6p opt_stalled` |
| `VSET` write in each settle period and each window of a group | flagged, no verdict, V unchanged | 8 of 8 flagged, V and `OPT_DECISIONS` unchanged | `6p opt_vset_flag` (model) |
| Flag in the lead-in, B withheld by the optimizer's hold | group flagged | both held groups flagged, no decision | `6p opt_lead_hold` (model) |
| Group flagged, V unchanged, for a phase shed and a `DT_CMD` write in each settle period | flagged | 4 of 4 groups flagged in each test | `6p opt_settle_shed`, `opt_settle_write` |
| Load flags made certain | each flag alone | load delta alone, load contrast alone on a turning load, neither on a linear ramp | `6p opt_load_delta`, `opt_load_turn`, `opt_load_linear` |
| Rail with every floor written to 205 | reports converged | CONVERGED set by clamp skips, no decision | `6p opt_floors_205` |
| Dead time below its floor under outliers, stuck input ADC, load toggle, ripple and ramps | never | never | `6p dist_outliers`, `_stuck_iin`, `_toggle`, `_ripple`, `_ramp`, `_combined` |
| Restart 1 ms after a fault at 0.8 V and 0.1 A, output left charged | within 30 mV, no fault, current above -5 A | 0.7971 to 0.8011 V from REGULATE, -3.13 A lowest | `6p restart_800` |
| Restart into a charged output at 1.0 V | as above | 0.9970 to 1.0010 V from REGULATE, -3.81 A lowest | `6p restart_1000` |
| Start from 0.5 V to 0.8 V, and from 1.0 V to 0.6 V | no fault | 0.7970 to 0.8005 V and 0.5989 to 0.6030 V from REGULATE, -3.05 A and -4.65 A lowest | `6p precharge_500_800`, `_1000_600` |
| Start to 0.8 V into 60 A from 0 V | no fault, no cut, within 30 mV from REGULATE | 0.7970 to 0.8003 V, 13.20 A highest phase current | `6p start_heavy` |
| Start to 0.8 V into 60 A from a charged 0.8 V output | as above | 0.6678 V lowest before REGULATE, 0.7965 to 0.8267 V from REGULATE, 18.95 A highest phase current | `6p start_heavy_charged` |
| Peak phase current, output shorted in soft start | near the 40 A limit | 42.9 A | `6p short_soft_start` |
| Output at shutdown, error ADC frozen | shut down | 0.7477 V peak | `6p fault_err_frozen` |
| Compensator fixed point against SciPy lfilter | bound 18.73 ticks | 6.77 ticks worst | `dv/models/comp_lfilter.py` (run by `make test`) |

The grid minimum is the present input power less the dead-time loss of the
plant's loss model at the dead times seen at the gates, plus the lowest loss
of every edge over 10 to 205 ticks. The excess is therefore a model figure.
A rail reports converged once both common-mode groups have converged, and
per-phase trim then runs as tracking.

The runs of `make long` below were made once, outside CI, and none of them
on the present design. `4p2 opt_conv_two` ran on the design before the present
error requests and estimator abort handling. The others ran on an earlier
design with the pooled decisions but without the pair test, the pair
variance, the rerun limit, the longer pool, the held-B flag and the skipped
late start. The 1.5 s runs were not run on the pooled decisions.

| Quantity | Target | Measured | Test |
|---|---|---|---|
| Converged power against an undisturbed run at 20 A, each disturbance alone | worse by under 0.3% | outliers -0.00%, stuck input ADC -0.03%, 150 mV ripple +0.15%, ripple locked to the group length -0.01%, load ramp -0.06%, load toggle +0.45% | `6p dist_long_outliers`, `_stuck_iin`, `_ripple`, `_ripple_locked`, `_ramp`, `_toggle` |
| Same with outliers, stuck ADC, toggle and ripple combined | worse by under 0.3% | -0.07% | `6p dist_long_combined` |
| Dead time below its floor, decision on a flagged group, in the seven runs above | never | never | `6p dist_long_*` |
| Both rails optimized (A at 20 A, B at 10 A), input power over the 20 ms after both converged | within 0.2% | rail A converged at 127.2 ms (31 decisions), rail B at 179.7 ms (42 in all), 0.133%, 0 flagged groups, 0 model mismatches | `4p2 opt_conv_two` |

### 6.2 4+2 build

The figures below were measured on the 4+2 build by `make test` against the
same plant with one 1.5 mF output per rail. The load steps put 5 A per phase
on the stepped rail, as the six-phase step does, and run with the testbench
coefficient banks. No target is set for the 4+2 steps, so they are documented
checks.

| Quantity | Target | Measured | Test |
|---|---|---|---|
| Error sample to updated duty command, each rail | at most 24 cycles | 7 cycles, 8 on rail B when both rails sample in one cycle | `4p2 latency_two` |
| Rail A step, four phases, 10 to 30 A at 0.8 V | none | 18.1 mV droop, 18.2 mV overshoot | `4p2 load_step_a` |
| Rail B step, two phases, 5 to 15 A at 0.8 V | none | 15.7 mV droop, 15.4 mV overshoot | `4p2 load_step_b` |
| Steady rail during the other rail's step | +-10 mV | within 1.6 mV | `4p2 load_step_a`, `_b` |
| Rail left regulating during a fault on the other rail | +-10 mV | 0.7989 to 0.8004 V and 0.9986 to 1.0008 V | `4p2 fault_one_rail` |
| Light-load duty movement from slot to slot, 0.1 A and 2 A, rail A and rail B | at most 8 cycles | 4.2 cycles (rail A), 3.4 cycles (rail B) | `4p2 duty_steady_a`, `_b` |
| Start into a charged 0.8 V output at 10 A per phase, each rail, other rail regulating | no fault, no cut, within 30 mV from REGULATE | rail A 0.6843 V lowest, then 0.7946 to 0.8236 V, rail B 0.7109 V, then 0.7940 to 0.8160 V, no cut | `4p2 start_heavy_charged_a`, `_b` |
| Restart after an OV crowbar, cleared as the output crosses 10 mV (it rings below 0 V), each rail | no fault, within 30 mV from REGULATE | rail A -0.108 to 0.801 V, rail B -0.146 to 1.001 V, OV margin 100 mV on each rail | `4p2 ov_restart_a_discharged`, `_b_discharged`, `cover_faults_b` |
| Restart after an OV crowbar into a charged output, each rail | as above | rail A 0.777 to 0.801 V, rail B 0.799 to 0.890 V, OV margin 88 and 66 mV | `4p2 ov_restart_a_charged`, `_b_charged` |
| Output lifted 150 mV above the target while rail B ramps at 600 mV | OV crowbar | crowbarred | `4p2 ov_soft_start_b` |
| Both rails just under a per-rail load-contrast limit with the same sign | group flagged | flagged | `4p2 opt_contrast_two` |
| Shoot-through on a rail-B phase while a rail-A group has B applied | both edges of the phase backed off | 60 to 68 ticks with both floors, group discarded | `4p2 opt_shoot_rail_b` |
| Scaled error with one phase, rail A and rail B | K = 21 and 11 | exact | `4p2 scale_one` |
| Rail A converging with rail B off (DR-03) | no window flagged by rail B | converged 89.6 ms after `OPT_EN` (18 decisions, 22 by the end of the hold), 0.142% over the hold, 0 flagged windows | `4p2 opt_rail_b_off` |

### 6.3 Compensator reset banks

Each rail resets to a bank designed for its phase count in its build
(`rtl/include/bvr_coef_reset.vh`, generated by `bvr_coef_gen.py` beside it).
The figures below are from the generator's model of the plant.

| Rail | Crossover | Phase margin | Gain margin |
|---|---|---|---|
| Six-phase | 123.9 kHz | 50.2 degrees | 11.5 dB |
| 4+2 rail A, four phases | 84.9 kHz | 50.3 degrees | 12.2 dB |
| 4+2 rail B, two phases | 54.7 kHz | 52.5 degrees | 13.0 dB |

The generator also starts each bank from 150 mV below 0 V at a code of 0, as
a crowbar leaves the output, and keeps the error inside the window under the
soft-start OV rule of the Interface Specification, section 7.2. The model
peaks at 267 mV (six-phase), 253 mV (four-phase) and 272 mV (two-phase), 126,
117 and 122 codes of the 127-code window.

### 6.4 Synthesis and layout

The figures below were measured by `make synth` at the slow corner (WC) on
ASAP7 against a 3.125 ns clock, with an ideal clock and no wire parasitics,
on the present RTL. Reset recovery and removal are not timed before
placement, because the synchronized reset net is unbuffered until then. The
flow flattens each build, so its report gives no breakdown by unit. The worst
setup slack is that of the 85 ps pin-to-pin checks that keep each phase's
gate and fine-code pins inside the one-tick budget of the Interface
Specification, section 2.2. The worst register-to-register path keeps
1,158.6 ps (six-phase) and 1,236.8 ps (4+2), and the worst path from an input
992.4 ps and 989.7 ps. The pin spread is the widest of the six phases,
without a clock tree or wires.

| Build | Cells | Flops | Area | Worst setup slack | Total negative slack | Pin spread |
|---|---|---|---|---|---|---|
| `bvr_vrc_6p` | 90,364 | 11,227 | 12,347 um2 | +56.5 ps | 0 ps | 28.5 ps |
| `bvr_vrc_4p2` | 102,877 | 12,797 | 14,028 um2 | +56.5 ps | 0 ps | 28.5 ps |

`python3 syn/breakdown.py 6p` (or `4p2`) gives the breakdown by unit below,
measured before the present form of the DPWM's error and pre-start
requests, the estimator's abort and group-begin handling, the sharing
loop and overcurrent cut of `bvr_protect`, and the pin flops of the DPWM and
the clear pulses of the register block. It runs Yosys with the flow's
synthesis steps and the ASAP7 slow-corner liberty but keeps the hierarchy, so
nothing is shared or removed across unit boundaries and its totals (about 106,000 and 122,000
cells) sit above those of `make synth`. It takes 10 to 25 minutes per build
and is not part of CI.

| Unit | 6p cells / flops | 4p2 cells / flops | Largest parts |
|---|---|---|---|
| `bvr_pwrest` | 28,899 / 2,918 | 33,010 / 3,189 | statistics with two multipliers 15,641 / 1,713 |
| `bvr_dtopt` | 21,309 / 1,750 | 22,671 / 1,918 | 12 edge units 10,620 / 624, decision control 7,082 / 665 (6p) |
| `bvr_dpwm` | 13,532 / 1,803 | 12,706 / 1,767 | six phase units, about 2,000 cells each |
| `bvr_regs` | 12,586 / 2,088 | 15,829 / 2,627 | configuration store 7,451 / 1,518 (6p) |
| `bvr_protect` | 11,858 / 1,017 | 12,844 / 1,081 | current-sharing loop 10,134 cells per rail |
| `bvr_frontend` | 6,601 / 889 | 7,870 / 987 | |
| `bvr_comp` | 6,416 / 493 | 8,516 / 761 | |
| `bvr_seq` | 4,797 / 302 | 8,322 / 557 | |
| `bvr_sync`, reset synchronizer | 56 / 28 | 60 / 30 | |

The register block's flops are its configuration bits, a read-back and a live
copy each, because between a write and the next period boundary a unit must
keep the old value while a read returns the new one. The counters of the
optimizer and the estimator are no wider than their limits. About one
inverter sits beside every flop, because the ASAP7 flop with asynchronous
reset has only an inverted output, and buffers add about 7,000 cells.

Both builds are above 40,000 cells, so `make pnr` lays the design out unit by
unit: the eight units of `bvr_top` and its two synchronizers, each alone and
in both builds, from the same `syn/config.mk` and `syn/constraints.sdc`.
`bvr_top` holds no other logic. A unit's ports carry the budgets of the
constraints file, and every output that `bvr_top` passes to a pin of the chip
carries the pin load. The two synchronizers get a fixed 20 um die, which the
power grid needs. The timing repair of `bvr_dpwm` and `bvr_regs` works to
50 ps of setup slack, because their tightest port paths lost up to 30 ps in
detailed routing. The table below gives the routed figures of the present
design on the 8-core machine (slack in ps). Plain `make pnr` from a clean
clone laid out `bvr_pwrest`, `bvr_dtopt`, `bvr_dpwm`, `bvr_regs` and
`bvr_protect` in 3 hours 40 minutes, while synthesis, the gate-level checks,
CI and the run below shared the machine. The other units were laid out by
`make pnr PNR_UNITS="frontend comp seq"` (68 minutes) and
`make pnr PNR_UNITS="sync reset_sync"` from clean clones of the same commit,
beside it, and the plain run was stopped once they had passed. Each report
passes, and the figures that this design shares with earlier runs repeat
them to the digit.

| Unit | Build | Routed cells | Flops | Area | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Routed nets | Verdict |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `bvr_pwrest` | 6p | 29,783 | 2,917 | 3,930 um2 | +21.4 | +196.1 | +66.3 | +33.4 | 0 | 32,347 of 32,347 | pass |
| `bvr_pwrest` | 4p2 | 33,614 | 3,189 | 4,396 um2 | +38.4 | +207.3 | +67.3 | +29.3 | 0 | 36,311 of 36,311 | pass |
| `bvr_dtopt` | 6p | 21,064 | 1,750 | 2,615 um2 | +46.6 | +428.7 | +36.1 | +27.5 | 0 | 23,170 of 23,170 | pass |
| `bvr_dtopt` | 4p2 | 22,682 | 1,918 | 2,833 um2 | +45.2 | +436.6 | +40.0 | +28.1 | 0 | 25,072 of 25,072 | pass |
| `bvr_dpwm` | 6p | 13,999 | 1,810 | 1,968 um2 | +50.2 | +68.7 | +25.0 | +22.8 | 0 | 16,025 of 16,025 | pass |
| `bvr_dpwm` | 4p2 | 14,101 | 1,788 | 1,965 um2 | +39.1 | +66.1 | +23.1 | +22.6 | 0 | 16,125 of 16,125 | pass |
| `bvr_regs` | 6p | 13,379 | 2,095 | 1,807 um2 | +65.8 | +227.8 | +24.2 | +25.4 | 0 | 16,428 of 16,428 | pass |
| `bvr_regs` | 4p2 | 16,697 | 2,634 | 2,256 um2 | +54.2 | +221.2 | +25.0 | +25.9 | 0 | 20,322 of 20,322 | pass |
| `bvr_protect` | 6p | 12,174 | 999 | 1,538 um2 | +424.2 | +784.1 | +24.9 | +36.0 | 0 | 13,029 of 13,029 | pass |
| `bvr_protect` | 4p2 | 12,809 | 1,024 | 1,609 um2 | +510.9 | +800.7 | +25.0 | +34.3 | 0 | 13,703 of 13,703 | pass |
| `bvr_seq` | 6p | 4,875 | 302 | 591 um2 | +42.3 | +342.2 | +13.3 | +30.3 | 0 | 5,312 of 5,312 | pass |
| `bvr_seq` | 4p2 | 8,633 | 536 | 1,063 um2 | +33.5 | +329.9 | +18.4 | +32.2 | 0 | 9,411 of 9,411 | pass |
| `bvr_comp` | 6p | 6,913 | 489 | 860 um2 | +550.5 | +859.4 | +10.6 | +30.0 | 0 | 7,317 of 7,317 | pass |
| `bvr_comp` | 4p2 | 8,918 | 761 | 1,124 um2 | +353.8 | +845.0 | +12.1 | +25.8 | 0 | 9,717 of 9,717 | pass |
| `bvr_frontend` | 6p | 7,190 | 872 | 935 um2 | +271.4 | +313.8 | +21.2 | +21.4 | 0 | 8,498 of 8,498 | pass |
| `bvr_frontend` | 4p2 | 8,097 | 967 | 1,050 um2 | +257.6 | +307.2 | +20.0 | +22.7 | 0 | 9,530 of 9,530 | pass |
| `bvr_sync` | 6p | 96 | 26 | 15.1 um2 | +173.8 | +295.0 | +19.6 | +16.2 | 0 | 136 of 136 | pass |
| `bvr_sync` | 4p2 | 102 | 28 | 16.1 um2 | +180.3 | +296.6 | +24.3 | +15.6 | 0 | 146 of 146 | pass |
| `bvr_reset_sync` | 6p | 9 | 2 | 1.4 um2 | +101.4 | +205.6 | +7.3 | +10.1 | 0 | 14 of 14 | pass |
| `bvr_reset_sync` | 4p2 | 9 | 2 | 1.4 um2 | +101.4 | +205.6 | +7.3 | +10.1 | 0 | 14 of 14 | pass |

The table below gives the worst arrival spread of each phase's gate and
fine-code pins in the two `bvr_dpwm` layouts, in ps, against the one-tick
budget of 97.66 ps.

| Build | Corner | Phase 0 | Phase 1 | Phase 2 | Phase 3 | Phase 4 | Phase 5 |
|---|---|---|---|---|---|---|---|
| 6p | WC | 41.8 | 44.9 | 43.1 | 39.1 | 38.9 | 40.3 |
| 6p | BC | 18.1 | 20.0 | 18.7 | 19.1 | 17.1 | 17.0 |
| 4p2 | WC | 53.2 | 40.9 | 44.4 | 48.5 | 43.0 | 45.7 |
| 4p2 | BC | 21.0 | 18.8 | 19.5 | 23.3 | 20.5 | 20.1 |

### 6.5 Gate-level checks

The figures below were measured by `make gls` on the netlists of
`make synth` above.

| Build | Reset from X in Icarus | `gls_regulate` in Verilator |
|---|---|---|
| `bvr_vrc_6p` | every output known after reset and in every register read (256 reads) | REGULATE at cycle 271,146, output 0.7997 to 0.8005 V |
| `bvr_vrc_4p2` | as above | REGULATE at cycle 309,148, rail A 0.7989 to 0.8001 V, rail B 0.7987 to 0.7994 V |

### 6.6 Coverage, proofs and mutants

The figures below come from one run of `.ci/run` from a clean clone of the
present design with an empty HOME on this 8-core machine (`JOBS` 8), while
`make synth`, `make gls` and two layouts shared the machine. It passed in
3,611 s: `lint` 5 s, `elab` 6 s, `make test` 1,770 s (307 tests, 302 passed
and the five listed known failures matched their entries), `make mutants`
1,413 s, `make coverage` 19 s and `make formal` 389 s. An earlier design, on
the machine alone, passed in 1,011 s.

| Check | Figure | Target |
|---|---|---|
| Line coverage of the RTL, total | 99.5% (2,480 of 2,492) | 90% |
| Branch coverage of the RTL, total | 99.2% (2,995 of 3,020) | 90% |
| Lowest unit, lines and branches | dpwm 97.2% and 97.4% | 90% in every unit |
| Cover points of the verification plan | 106 of 106 hit | every point |
| Exclusions | none | each with its reason |
| Proofs | 31 of 31 pass, all unbounded by induction | none undecided |
| Mutants | 32 killed, 8 proved equivalent (1 by eqy, 7 by k-induction), 0 waived, 0 gone | 40 rows, at most 2 waived |

## 7 Known Issues

The tests named below fail and are listed in `dv/tests/known_failures.txt`,
so that `make test` and `make long` report them without failing as long as
each fails as its entries expect (section 5.2). Each line gives the reason.

- `6p opt_load_ramp` fails. The pair that spans the turnaround of a 1 A per
  window load ramp has a pair contrast, less the learned reading offset, of
  about 85 mW, under the 250 mW reset `PAIR_LIMIT`, so the pair stays clean
  and the decision accepts B with a dP residue of -6.0 sigma.
- `6p opt_load_ripple` fails. A +-0.1 A load ripple at 420 Hz on 20 A flags
  no pair (97 mW against 250 mW). The reading offset that the pair limit must
  clear is far from linear in the dead time, so one coefficient per rail and
  edge type leaves a residual of up to 160 mW on steady-load pairs, and the
  limit cannot be set below it. A mid-pulse request dithered over 32 periods
  would remove most of the offset and is not built (Design Review Findings,
  DR-35).
- `6p dist_long_toggle` (`make long`) was not run on the pair test, rerun
  limit, pair variance and longer pool. Its last run, on the pooled decisions
  alone, ended 0.45% above the undisturbed baseline against 0.3%.
- `6p opt_conv_60a_full` (1.5 s, `make long`) was not run on the present
  design. The last 60 A run, on single-group decisions, ended 0.203% above
  the grid minimum against 0.2%.
- `6p race_var_init` cannot occur. The `PE_VAR_INIT` reload acts in the first
  cycle after a boundary and a clean pair updates `V` 72 cycles after one.
- `6p ov_ring_deep_clear` and `4p2 ov_ring_deep_clear_b` fail, and the
  rail cannot restart in that case. After an OV crowbar the low sides stay on
  past the output's zero crossing, so the output rings below 0 V. An OV fault
  cleared at the bottom of the ring leaves the output at -0.93 V (six-phase,
  crowbar from 1.0 V) or -1.11 V (rail B, crowbar from 1.2 V). Every error
  sample then reads full scale at a code of 0, so the start condition of the
  Interface Specification, section 8.2, never holds, and the plant's constant
  0.1 A load keeps the output below -0.3 V. The rail stays off with no fault
  and no status that shows why. Ending the crowbar at the output's zero
  crossing, or allowing a start from a full-scale sample at a code of 0,
  would remove it. Neither is built. The four- and two-phase banks reach 117
  and 122 of the 127-code window in the generator's model of a restart from
  -150 mV.

Other open points:

- `make long` has not been run on the present design, so the 1.5 s targets,
  the seven disturbance runs, the four off-window-rate runs of the pair
  variance and the `TRIM_SETTLED` seed have no figure on it. The figures of
  section 6.1 from `make long` are from earlier designs.
- `6p dist_long_combined` has no passing run. Its last run, on an earlier
  design, stopped on a check of its disturbance watch when a group whose B
  the optimizer's hold withheld was reported clean. The design and the watch
  now handle that case (Design Review Findings, DR-40, and `6p
  opt_lead_hold`).
- The pair limit's reset value (250 mW) and the offset coefficients' reset
  values (-268 and 490 in 1/256 of 0.1 mW per tick) come from 142 recorded
  pairs of four convergence runs. Learning halves the coefficient error in
  about 7 common-mode pairs.
- The optimizer reference model does not derive the optimizer's hold itself.
  It takes a group flagged by the hold from the `PE_STATUS` read-back. It has
  no load bands either, so it does not predict band-change drops.
- An optimizer start at the boundary at which the phase set changes takes its
  group from the set of the period before, because the group is chosen in the
  boundary cycle and the new set switches from the cycle after it. The
  decision keeps that group to its end and through its reruns. From two
  phases to six (six-phase), the group holds the HL edges of phases 0 and 1
  and its delta is -32 where all six phases switch. From six to two, B and
  the learned value are written to edges of phases that no longer switch.
  The Interface Specification, section 11.1, does not say which phases are
  the switching ones at that instant. Shown by a probe run, not in the test
  lists, and not changed.
- With every error sample at 0 the compensator's output can fall by one tick
  every few tens of periods, because the history shift rounds toward minus
  infinity. `share_added_phase` and `share_added_phase_a` therefore commit a
  bank that repeats the last output before they check the duty.
- The first start of a phase on its new offset after a phase-set change
  (971 cycles at most) is proved by the `offset_bound_*` proofs and checked
  by the offset checker in every top-level test. The proof leaves out an
  overcurrent cut during the wait. `6p late_start_ref` and
  `oc_cut_late_start` make a delayed and a skipped late start and a cut in
  the high-side pulse of the delayed cycle. The overcurrent skip that shares
  the skipped cycle is not reached, because the current sample before a
  start always answers in the high-side pulse with the present lead (24
  cycles) and converter latency (16 cycles at most). A phase-set change in
  mid-period, which the design never makes, is off 360/N until the next
  boundary. The pre-start request of the DPWM unit testbench meets two such
  cases that the top level never makes: a start whose offset moves behind
  the period counter in mid-period gets no pre-start request, and with
  `IPH_LEAD` 0 a phase shed at a boundary still runs the pulse it has
  latched, without its pre-start sample.
- A pre-start request with a large `IPH_LEAD` (about 150 cycles or more) at
  high duty can fall within 16 cycles of the previous pulse's mid-pulse
  request, which then ends that conversion as stale. The Interface
  Specification sets no upper limit on `IPH_LEAD`. The reset value is 24.
- Started into 60 A from a charged 0.8 V output, the output still falls to
  0.668 V in soft start, which runs at one eighth of the error gain.
- The frozen-converter check keeps its averaged duty movement and holds for
  12 samples, because the plain form false-trips on the reset banks.
- No layout joins the units. The wires of `bvr_top` between them are covered
  only by the budgets of the constraints file (75 ps per signal, and 100 ps
  for the buffer tree of the synchronized reset), which no layout measures.
  The thinnest unit margin is +21.4 ps at WC in the six-phase `bvr_pwrest`.
- The cell count of `make synth` is far above the planning estimate of
  30,000 to 40,000, for the reasons given with the breakdown by unit in
  section 6.4. Merging the estimator's staging copies (about 80 flops) and
  sharing its two variance shifters (about 250 cells) depend on the order of
  its steps, and were not made because no equivalence proof could show them.
- The Verilator gate-level run uses behavioral flop models
  (`dv/tb/gls_flops.v`), because Verilator 5.052 races the ASAP7 sequential
  UDP tables. The Icarus run uses the PDK's own models.
- The 4+2 load steps and latency run with the testbench coefficient banks.
- The top-level `ERR_ADV` random tests draw values from 28 to 57 (six-phase)
  and 28 to 84 (4+2). Only the DPWM unit tests reach 0 and 255.
- The preset assertion accepts a preset formed from the previous input
  sample at any time, not only within the cycles after a new sample in which
  the sequencer can still hold the old one.
- An abort in the boundary cycle that closes a window wins over the close, so
  that window is not reported and stays current for one more period. The
  Interface Specification does not state this case, which the top level
  never makes (aborts come at least one cycle after a boundary).
- A known-failure entry for a test that is in no list is ignored without a
  message. The port-to-phase pattern of the gate and fine-code pins is
  written twice, in `syn/constraints.sdc` and in `syn/pin_spread.tcl`,
  because the flow's later steps read a rewritten SDC without its procedures.
- The 4+2 race tests cover the front-end registers and rail B's `VSET`,
  `SHED` and commit (`4p2 race_vset_b`, `race_shed_b`, `race_commit_b`), not
  rail A's.
- CI meets its half-hour aim only when it has the machine to itself
  (1,011 s on an earlier design). With two layouts, synthesis and the
  gate-level checks sharing the 8 cores it took about 60 minutes on the
  present design (section 6.6). In that earlier run on the machine alone,
  the four longest tests (`6p opt_conv_20a` 736 s, `4p2 opt_rail_b_off`
  638 s, `opt_rail_b_fault` 631 s, `6p opt_conv_60a` 526 s) set its path.
- Release 1.0 is not declared. `make long` on the present design, the
  blocked restart after a deep-ring clear and the other failures above stand
  in its way.
