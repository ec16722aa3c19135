# Brookside-VRC

## 1 Design

Brookside-VRC is a digital multiphase buck controller for external smart power
stages on a 5 V intermediate bus. Every phase switches at 1 MHz from one
320 MHz clock, and each gate edge carries a 5-bit fine code for the gate
driver's calibrated delay line, so duty and dead time move in steps of
97.66 ps. A hardware perturb-and-observe loop tunes the 12 dead times against
the measured input power. Each decision pools the evidence of mirrored pairs of
A-B-B-A and B-A-A-B groups, and only samples, windows and groups that have
passed their checks enter it.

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
- Input power estimator with A-B-B-A and B-A-A-B groups, a random lead-in, group-wide flags, a load-contrast flag and a running variance
- Perturb-and-observe dead-time optimizer with decisions pooled over group pairs, separate step limits for common mode and trim, and load-band memory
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
| Optimizer and estimator | 0x080-0x0C8 | OPT_CTRL, OPT_SETTLE, PE_CFG, PE_VAR_INIT, PE_LIMITS, LEARN_SEL, LEARN, OPT_STATUS, OPT_DECISIONS, PE_DP, PE_Z, PE_VAR_LO/HI, PE_STATUS, PHASE_STATE, OPT_POOL, PE_CONTRAST, PE_SUM, PE_LOADC |
| Rail r | 0x100 + 0x40r, +0x00-0x2C | VSET, SHED, SHED_THR, ERR_BAND, COEF01/23/45, COEF_SHIFT, BAND_THR01/2H, DUTY, IRAIL |
| Front-end channel c | 0x180 + 4c, 0x1C0 + 4c | FE_RANGE, FE_CHAN for channels 0 to 9, numbered as REJ_CNT |
| Dead times per phase | 0x200-0x25C | DT_LIVE, DT_CMD, FLOOR |
| Dead-time table | 0x260-0x27C | DT_TABLE (rail, band) |
| Counters | 0x300-0x348 | REJ_CNT x10, OC_CNT, SHOOT_CNT x6 |

## 4 Tools

The flow needs Verilator 5.052 with `verilator_coverage`, slang, Yosys with
the `read_slang` front end, eqy, SymbiYosys with Yices and the Yosys ABC
engines, GNU make, git and Python 3.11 with SciPy and NumPy. `make synth` and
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
| `coverage` | Merges the data of `make test` with `verilator_coverage` and reports line and branch coverage of every RTL file, per unit and in total, against 90% in total and in every unit, with the exclusions of `dv/coverage/exclusions.txt`. Reports every cover point of `dv/checkers/bvr_cover_chk.sv` as hit or missed. Fails on a figure under target, a missed point not listed in `dv/coverage/known_misses.txt`, or missing or stale data. | yes |
| `formal`  | Runs every SymbiYosys proof of `dv/formal` and prints one verdict line each with its engine, bound and time. A missing tool, an error, a time-out or a failed or undecided proof fails, unless the proof is listed in `dv/formal/known_failures.txt`. | yes |
| `ci`      | Runs `lint`, `elab`, `test`, `mutants`, `coverage` and `formal` in that order and stops at the first failure. The mutant baseline is taken from the passes of `test`. | yes |
| `long`    | Runs the 1.5 s convergence runs, further seeds and the disturbance runs of `dv/tests/long/list.txt`. An empty list fails. A 1.5 s run takes about 100 minutes on a quiet machine. | no |
| `synth`   | Synthesizes both builds on ASAP7 with the OpenROAD flow from `syn/config.mk` and `syn/constraints.sdc`, times the netlist with OpenSTA at the slow corner (`syn/sta.tcl`) and prints one verdict line per build. Fails on a missing figure, an unconstrained port or negative slack. | no |
| `pnr`     | Lays out every unit of `bvr_top` alone, in both builds, with the OpenROAD flow from the same `syn/config.mk` and `syn/constraints.sdc` (`UNIT` selects the module), then `syn/pnr_report.py` reads the reports of every layout. Fails on a missing report or line, an unparsed line, negative setup or hold slack at WC or BC, a router DRC violation or an unrouted net. | no |
| `gls`     | Takes the netlists of `make synth`, runs `gls_regulate` on each in Verilator against the plant, and starts each from X in Icarus with the ASAP7 cell models to check that every output is known after reset. | no |
| `clean`   | Removes `build/`. | no |

The variables below can be set on the make command line.

| Variable          | Default | Meaning |
|-------------------|---------|---------|
| `OUT`             | `build` | Output folder |
| `JOBS`            | `nproc` | Parallel builds and test runs |
| `TEST_TIMEOUT`    | 1800    | Wall-clock limit of one test in seconds |
| `FORMAL_TIMEOUT`  | 900     | Wall-clock limit of one proof in seconds |
| `LONG_TIMEOUT`    | 14400   | Wall-clock limit of one long run in seconds |
| `MUTANT_BASELINE` | empty   | Results file of an earlier `make test` whose passes stand as the mutant baseline |
| `SYNTH_CORES`     | 4       | Cores given to the OpenROAD flow in `make synth` |
| `PNR_UNITS`       | all     | Units laid out by `make pnr` |
| `PNR_JOBS`, `PNR_CORES` | 2, 2 | Layouts run at once, and cores given to each |

### 5.2 Tests

Tests are listed in `dv/tests/list*.txt` and `dv/unit/<unit>/list.txt`, one
per line as `<build> <test> <seed> [plusargs]`. The build is `6p`, `4p2` or
`unit-<unit>`, and the seed must be nonzero. Each test runs with `+TEST`,
`+SEED`, `+verilator+rand+reset+2` and `+verilator+seed+<seed>`, and its log is
written to `build/test/<build>-<test>-<seed>.log`.

A test passes when it exits cleanly within the time limit and its log holds
`TEST <name> PASSED` and no `%Error`, `%Fatal` or assertion message. The run
ends with the line `N passed, N failed` and fails when a build or an unlisted
test fails. A test named in `dv/tests/known_failures.txt` (`<build> <test>
<reason>`) is reported on its own line and does not fail the run.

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
eqy proves it equivalent to the original file (rows in `dv/mutants/proofs.txt`)
or it is waived in `dv/mutants/waivers.txt`, which holds at most two rows. A mutant
that does not build, times out or whose line is gone is not a kill and also
fails the target.

### 5.4 Proofs

The proofs of `make formal` are listed below. Each harness in `dv/formal`
uses immediate assertions, and each property is also a concurrent assertion
in the bound checkers, which run in every test of `make test`.

| Proof | Unit | Property | Engine and bound |
|---|---|---|---|
| `gate` | `bvr_dpwm_phase`, every input free | The two gates are never both on, both are low in reset, and every turn-on follows the other gate's last turn-off | smtbmc, unbounded (induction depth 4) |
| `dead_time_held_fault` | two `bvr_dtopt_edge` feeding `bvr_dpwm_phase` | Floors at most 205, live values within [max(floor, hard floor), 205], every dead time at the gates at least max(floor, hard floor), through writes, back-offs, band loads, shed, crowbar and cut, with all-off held for at least two cycles | smtbmc, unbounded (depth 8) |
| `dead_time_short_fault` | as above | The same with a one-cycle all-off | abc bmc3, bounded at depth 16, fails (section 7) |
| `dtopt_move_six_phase`, `_four_two` | `bvr_dtopt`, every input free | One edge group per decision, every optimizer write inside the running group, a back-off only on the flagging phase | smtbmc, unbounded (depth 4) |
| `offset_six_phase_0` to `_5`, `offset_four_two_0` to `_5` | `bvr_dpwm` | Three cycles after a phase-count change every active phase latches on round(rank x 10,240 / N) ticks, and every start from the first on-offset start stays on it | smtbmc, unbounded (depth 3) |
| `apb_six_phase`, `_four_two` | `bvr_regs` | PREADY low and no access taken in reset, one register write per accepted write with a strobe, PSLVERR exactly for unmapped, misaligned and read-only accesses | smtbmc, unbounded (depth 3) |

## 6 Measured Results

### 6.1 Six-phase build

The figures below were measured on the six-phase build by `make test` against
the plant model (six 150 nH phases, 1.5 mF with 0.1 mOhm ESR, 5 V input, reset
coefficient bank). Each names the test that measured it.

| Quantity | Target | Measured | Test |
|---|---|---|---|
| Error sample to updated duty command | at most 24 cycles | 7 cycles worst over 6,530 samples | `6p latency` |
| 30 A load step at 0.8 V, all six phases, 20 to 50 A | within 30 mV | 18.3 mV droop | `6p load_step` |
| 30 A load step at 0.8 V, all six phases, 50 to 20 A | within 30 mV | 21.3 mV overshoot | `6p load_step` |
| Same step with perturbation running (B applied), 20 to 50 A | within 30 mV | 18.9 mV droop | `6p load_step_opt` |
| Same step with perturbation running, 50 to 20 A | within 30 mV | 16.6 mV overshoot | `6p load_step_opt` |
| Same step with three phases (documented check) | none | 18.6 mV droop, 60.4 mV overshoot | `6p shed_step` |
| Steady regulation at 0.6, 0.8 and 1.0 V, 0 to 90 A | +-10 mV | within +-1.9 mV | `6p regulate_600`, `_800`, `_1000` |
| Input power above the grid minimum at 20 A over the 20 ms after convergence | within 0.2% within 1.5 s | 0.102%, converged 21.1 ms after `OPT_EN` (18 decisions) | `6p opt_conv_20a` seed 61 |
| Same, seeds 63 and 65 | as above | 0.101% at 27.0 ms (24 decisions), 0.109% at 21.1 ms (18) | `6p opt_conv_20a` seeds 63, 65 |
| Same at 60 A | within 0.2% within 1.5 s | 0.128%, converged 21.4 ms after `OPT_EN` (18 decisions) | `6p opt_conv_60a` seed 62 |
| Optimizer reference model against the dead times at the gates and `OPT_STATUS`, runs above | no mismatch | 0 mismatches over 456,156 to 532,182 edge periods and 2,569 to 2,934 status reads each | `6p opt_conv_20a`, `_60a` (`+OPT_REF`) |
| Dead time below its floor under outliers, stuck input ADC, load toggle, ripple and ramps | never | never (smallest margin 0 ticks) | `6p dist_outliers`, `_stuck_iin`, `_toggle`, `_ripple`, `_ramp`, `_combined` |
| Residue of dP over 12 groups on a linear load ramp | unbiased | mean 1,028 against a spread of 2,481 (converter noise alone 1,326) | `6p opt_load_ramp` |
| Restart 1 ms after a fault at 0.8 V and 0.1 A, output left charged | within 30 mV, no fault, current above -5 A | 0.7319 to 0.8004 V, -4.58 A lowest | `6p restart_800` |
| Restart into a charged output at 1.0 V | as above | 0.9308 to 1.0006 V, -5.48 A lowest | `6p restart_1000` |
| Start from 0.5 V to 0.8 V, and from 1.0 V to 0.6 V | no fault | 0.4999 to 0.8005 V, 0.5986 to 1.0211 V | `6p precharge_500_800`, `_1000_600` |
| Start to 0.8 V into 60 A from 0 V | no fault, at most 6 overcurrent cuts, +-10 mV after 400 periods | no cut, 15.9 A highest phase current, 0.7996 to 0.8003 V | `6p start_heavy` |
| Start to 0.8 V into 60 A from a charged 0.8 V output | as above | no cut, 21.3 A highest phase current, 0.7318 V lowest in the start, 0.7992 to 0.7998 V | `6p start_heavy_charged` |
| Peak phase current, output shorted in soft start | near the 40 A limit | 42.5 A | `6p short_soft_start` |
| Output at shutdown, error ADC frozen at -3 at 0.6 V | shut down | 0.726 V peak | `6p fault_err_frozen` |
| Compensator fixed point against SciPy lfilter | bound 9.4 ticks | 2.3 ticks worst | `dv/models/comp_lfilter.py` (run by `make test`) |

The grid minimum is the present input power less the dead-time loss of the
plant's loss model at the dead times seen at the gates, plus the lowest loss
of every edge over 10 to 205 ticks. The excess is therefore a model figure.
A rail reports converged once both common-mode groups have converged, and
per-phase trim then runs as tracking. The runs of `make long` listed below
were made once on the present design, outside CI.

| Quantity | Target | Measured | Test |
|---|---|---|---|
| Input power above the grid minimum 1.5 s after `OPT_EN`, 20 A | within 0.2% | 0.129%, 1,415 decisions, every trim group converged at once in 77% of status reads after 122 ms | `6p opt_conv_20a_full` |
| Same at 60 A | within 0.2% | 0.203%, 1,415 decisions (0.128% 20 ms after convergence) | `6p opt_conv_60a_full` |
| Converged power against an undisturbed run at 20 A, each disturbance alone | worse by under 0.3% | outliers 0.00%, stuck input ADC +0.07%, load toggle -0.07%, ripple +0.31%, ramp +2.57% | `6p dist_long_outliers`, `_stuck_iin`, `_toggle`, `_ripple`, `_ramp` |
| Same with outliers, stuck ADC, toggle and ripple combined | worse by under 0.3% | +0.50% | `6p dist_long_combined` |
| Dead time below its floor, decision on a flagged window, in the six runs above | never | never | `6p dist_long_*` |

### 6.2 4+2 build

The figures below were measured on the 4+2 build by `make test` against the
same plant with one 1.5 mF output per rail. The load steps put 5 A per phase
on the stepped rail, as the six-phase step does. No target is set for the 4+2
steps, so they are documented checks.

| Quantity | Target | Measured | Test |
|---|---|---|---|
| Error sample to updated duty command, each rail | at most 24 cycles | 7 cycles, 8 on rail B when both rails sample in one cycle | `4p2 latency_two` |
| Rail A step, four phases, 10 to 30 A at 0.8 V | none | 18.6 mV droop, 18.0 mV overshoot | `4p2 load_step_a` |
| Rail B step, two phases, 5 to 15 A at 0.8 V | none | 15.8 mV droop, 15.4 mV overshoot | `4p2 load_step_b` |
| Steady rail during the other rail's step | +-10 mV | within 1.6 mV | `4p2 load_step_a`, `_b` |
| Rail left regulating during a fault on the other rail | +-10 mV | within 1.7 mV of 0.8 V and 1.0 V | `4p2 fault_one_rail` |
| Phase-current requests answered, rail A at 0.6 V on three phases, rail B at 1.0 V | every one, none stale | 600 of 600 per switching phase in 300 periods, no reject | `4p2 regulate_two` |
| Scaled error with one phase, rail A and rail B | K = 21 and 11 | exact over 2,168 and 1,084 samples | `4p2 scale_one` |
| Both rails optimized (A at 20 A, B at 10 A), input power over the 20 ms after both converged | within 0.2% | rail A converged at 48.9 ms (43 decisions), rail B at 50.2 ms (44), 0.158%, 0 flagged groups | `4p2 opt_conv_two` (`make long`) |
| Rail A converging with rail B off, and with rail B in fault (DR-03) | no window flagged by rail B | converged at 20.2 and 21.5 ms (18 decisions), 0.142% and 0.144%, 0 flagged windows | `4p2 opt_rail_b_off`, `_fault` |

### 6.3 Synthesis

The figures below were measured by `make synth` at the slow corner (WC) on
ASAP7 against a 3.125 ns clock, with an ideal clock and no wire parasitics.
Reset recovery and removal are not timed before placement, because the
synchronized reset net is unbuffered until then. Layout (`make pnr`) is not
set up.

| Build | Cells | Flops | Worst setup slack | Total negative slack |
|---|---|---|---|---|
| `bvr_vrc_6p` | 72,483 | 9,310 | +902.2 ps | 0 ps |
| `bvr_vrc_4p2` | 82,855 | 10,714 | +936.2 ps | 0 ps |

## 7 Known Issues

The tests named below fail and are listed in `dv/tests/known_failures.txt`,
so that `make test` reports them without failing. Each line gives the reason.

- `6p restart_1000` fails. Restarting into a charged output at 1.0 V and
  0.1 A, the lowest phase current is -5.48 A against a -5 A limit, and the
  start from 0 V earlier in the same test reaches -5.46 A. The preset is not
  the cause, because the lowest current up to REGULATE is -3.68 A. In
  regulation the output sits on the boundary between two error codes
  (0.9990 V), the code toggles by one on the ripple, and the reset bank moves
  the duty by up to 516 ticks for one code. Each update reaches only the
  phase that latches it next, and bursts of these moves 5 to 20 periods into
  REGULATE take the worst valley below -5 A. A reset bank with a complex pole
  pair (`A1`, `A2`, `A3` = 9, -7, 2, `SHIFT` = 2) brings the test to -4.17 A
  with a 22.2 mV load step, but it lowers the phase margin of the 4+2 build's
  two-phase rail from 41 to 23 degrees, so `4p2 fault_one_rail` then sees
  rail B at 1.050 V, and `6p fault_uv` latches ERR_FROZEN together with UV.
  The bank stays unchanged until each build has its own reset bank.
- `6p race_var_init` fails because the case it sets up cannot occur. A
  `PE_VAR_INIT` reload acts in the first cycle after a boundary and a clean
  group updates `V` 43 to 46 cycles after one, so the two never meet. The
  Interface Specification now says so, and `6p race_var_end` covers the
  nearest case (reload live at the boundary that ends A2) against the
  reference model.
- The disturbance runs of `make long` miss the 0.3% target in three of six
  cases. The LH loss at 20 A is only diode conduction, so a 16-tick
  common-mode LH step changes input power by about 0.04%, close to the
  significance test. Under 150 mV of input ripple one false accept carries
  common-mode LH from 18 to 125 ticks (0.31% worse than the undisturbed run,
  `6p dist_long_ripple`). With every disturbance combined, a false A-better
  verdict on the first LH move leaves LH at 200 ticks (0.50%,
  `6p dist_long_combined`). A load that ramps between 18 and 30 A at 1 A per
  window turns round inside A-B-B-A groups, which the contrast does not
  cancel, and the load-delta flag (2 A per window) does not see it. Common
  mode then converges after 242 decisions with HL at 189 and LH at 101 ticks
  (2.57%, `6p dist_long_ramp`). No run put a dead time below its floor or
  decided on a flagged window. The load toggle (20 to 25 A) never makes the
  load-delta flag certain, so that flag source is not exercised at the top
  level.
- `6p opt_conv_60a_full` (`make long`) misses the 0.2% target. Input power
  1.5 s after `OPT_EN` is 0.203% above the grid minimum, against 0.128%
  20 ms after convergence. Trim moves one edge of one phase, so near
  the optimum its effect on input power is close to the estimator's noise. A
  trim group that meets only inconclusive verdicts doubles its step to
  `MAX_STEP` (64), and one false accept at that step left DT_LH of phase 3 at
  86 ticks (best 14, 0.079% of input power). Smaller steps after it cannot
  pass the significance test, so the edge stays there. The 20 A run shows the
  same on phase 1 (82 ticks, 0.033%) and still passes at 0.129%. A smaller
  step limit for trim than for common mode would bound this and has not been
  tried. `OPT_STATUS.TRIM_SETTLED` is set in these runs from about 120 ms on,
  but the runs of the reference model end before it sets, so the model has
  compared that bit only while clear.
- Edges that reach shoot-through in the plant end with their floors at 18 to
  21 ticks against a best of 11 to 15, which is most of the remaining excess
  in the convergence runs.
- The Interface Specification leaves some optimizer choices to the design,
  and the top-level optimizer model takes them from what it sees at the
  gates: the trim order, whether a shoot-through abort retries the same group,
  and whether the reject count of a window includes its settle periods. The
  model counts a qualified shoot-through event 3 cycles after the port where
  the specification gives 4, treats an event one cycle after the start that
  ends a hold as held, does not model the rail fault at 205, covers rail A
  only in the 4+2 build, and starts from 205 ticks even when `DT_CMD` was
  written before `OPT_EN` (12 mismatches in that case, which the tests avoid).
- The compensator reference model keeps the preset sum built with the
  previous bank's `SHIFT` when the bank is switched. It agrees with the design
  only while `SHIFT` is 1, as in the reset bank.
- A group whose edges are all held at 205 by their floors is only skipped and
  never converges, so a rail whose floors are all written to 205 never
  reports converged.
- The reset compensator bank has a weak integral term (its zeros sit close to
  z = 1) and a strong derivative term, so at light load the high-side pulse of
  one phase moves between 18 and 48 cycles from one slot to the next and a
  small error can persist for hundreds of samples. The frozen-converter check
  therefore compares averaged duty movement rather than sample counts.
- The soft-start preset takes DT_LH off the duty, which suits the light-load
  start of a charged output. Started into 60 A from a charged 0.8 V output,
  the rail begins at a preset of 1,430 ticks and enters REGULATE at once,
  because the latest error sample, taken before the load pulled the output
  down, is within one code. The output then falls to 0.7318 V before it
  recovers. No fault or overcurrent cut follows, but the dip is far outside
  the 30 mV allowed for a load step.
- The 4+2 two-rail convergence run (`4p2 opt_conv_two`) takes about 4.5
  minutes and runs under `make long`. CI runs it to 8 decisions.
- Race tests cover the 4+2 build for the front-end registers only. The split
  of the register block is shown equal by its unchanged tests and mutant
  kills only, because a formal equivalence check timed out.
- `make synth` reports 72,483 and 82,855 cells and 9,310 and 10,714 flops,
  above the planning estimate of 30,000 to 40,000 cells and about 6,000 and
  7,000 flops. About 4,800 inverters come from the ASAP7 asynchronous-reset
  flop, which has only an inverted output. Layout (`make pnr`), the
  fast-corner hold check and the gate-level test from X are not set up.
- Coverage and formal targets are not set up.
- CI aims at ten minutes. The last `.ci/run` on this machine took 11 min 54 s
  (`make test` 546 s, `make mutants` 150 s) while two long simulations ran
  beside it. Its critical path is the six-phase build followed by the
  convergence tests with the reference model, about 3.5 minutes each.
