# Brookside-VRC

## 1 Design

Brookside-VRC is a digital multiphase buck controller for external smart power
stages on a 5 V intermediate bus. Every phase switches at 1 MHz from one
320 MHz clock, and each gate edge carries a 5-bit fine code for the gate
driver's calibrated delay line, so duty and dead time move in steps of
97.66 ps. A hardware perturb-and-observe loop tunes the 12 dead times against
the measured input power, acting only on samples and windows that have passed
their checks.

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
- Three-pole, two-zero compensator with 16-bit shadowed coefficients and anti-windup clamp
- Range, median-of-three, stale and stuck checks on every ADC channel
- Per-phase current sharing, cycle-by-cycle overcurrent, OV, UV and stage-fault response
- Input power estimator with A-B-B-A windows and a running variance
- Perturb-and-observe dead-time optimizer with load-band memory
- Shoot-through back-off charged to the cycle that flagged, floor raise, and a rail fault when the floor is already at 20 ns
- Soft start from the output voltage of a charged rail, with the compensator preset to the matching duty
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
| Optimizer and estimator | 0x080-0x0B8 | OPT_CTRL, OPT_SETTLE, PE_CFG, PE_VAR_INIT, PE_LIMITS, LEARN_SEL, LEARN, OPT_STATUS, OPT_DECISIONS, PE_DP, PE_Z, PE_VAR_LO/HI, PE_STATUS, PHASE_STATE |
| Rail r | 0x100 + 0x40r, +0x00-0x2C | VSET, SHED, SHED_THR, ERR_BAND, COEF01/23/45, COEF_SHIFT, BAND_THR01/2H, DUTY, IRAIL |
| Front-end channel c | 0x180 + 4c, 0x1C0 + 4c | FE_RANGE, FE_CHAN for channels 0 to 9, numbered as REJ_CNT |
| Dead times per phase | 0x200-0x25C | DT_LIVE, DT_CMD, FLOOR |
| Dead-time table | 0x260-0x27C | DT_TABLE (rail, band) |
| Counters | 0x300-0x348 | REJ_CNT x10, OC_CNT, SHOOT_CNT x6 |

## 4 Tools

The flow needs Verilator 5.052, slang, Yosys with the `read_slang` front end,
eqy, GNU make, git and Python 3.11 with SciPy and NumPy. `make synth` also
needs the OpenROAD flow scripts in `$FLOW_HOME` with the ASAP7 platform and
OpenSTA. `.ci/run` checks for the tools, installs make, git and the Python
packages where they are missing and then runs `make ci`.

## 5 Build and Test

### 5.1 Make targets

The test command is `make ci`. The targets are listed below. Every product is
written under `build/`.

| Target    | Action | In CI |
|-----------|--------|-------|
| `lint`    | Verilator `-Wall` with `lint/verilator_waivers.vlt`, and slang, on both builds. Any warning fails. | yes |
| `elab`    | Yosys elaborates each build and fails on a latch, combinational loop, undriven or multiply driven net, or register initial value. One verdict line per build. | yes |
| `test`    | Builds `tb_top` for both builds and every unit testbench, then runs every listed test. Builds and runs share the `JOBS` slots, and the work with the longest remaining path starts first, from `dv/tests/durations.txt`. Verdicts are written to `build/test/results.txt`. | yes |
| `mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy of the RTL, rebuilds only the objects the change reached, and runs the row's tests until one fails. | yes |
| `ci`      | Runs `lint`, `elab`, `test` and `mutants` in that order and stops at the first failure. The mutant baseline is taken from the passes of `test`. | yes |
| `long`    | Runs the 1.5 s convergence runs, further seeds and the disturbance runs of `dv/tests/long/list.txt`. An empty list fails. | no |
| `synth`   | Synthesizes both builds on ASAP7 with the OpenROAD flow from `syn/config.mk` and `syn/constraints.sdc`, times the netlist with OpenSTA at the slow corner (`syn/sta.tcl`) and prints one verdict line per build. Fails on a missing figure, an unconstrained port or negative slack. | no |
| `clean`   | Removes `build/`. | no |

The variables below can be set on the make command line.

| Variable          | Default | Meaning |
|-------------------|---------|---------|
| `OUT`             | `build` | Output folder |
| `JOBS`            | `nproc` | Parallel builds and test runs |
| `TEST_TIMEOUT`    | 900     | Wall-clock limit of one test in seconds |
| `LONG_TIMEOUT`    | 14400   | Wall-clock limit of one long run in seconds |
| `MUTANT_BASELINE` | empty   | Results file of an earlier `make test` whose passes stand as the mutant baseline |
| `SYNTH_CORES`     | 4       | Cores given to the OpenROAD flow |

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
model (`dv/models/bvr_opt_ref.sv`) predicts every group's A and B dead times
from the input samples and compares them with the dead times measured at the
gates.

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
| Input power above the grid minimum at 20 A, 140 ms after `OPT_EN` | within 0.2% within 1.5 s | 0.130%, 130 decisions, convergence not reported | `6p opt_conv_20a` |
| Input power above the grid minimum at 60 A, 140 ms after `OPT_EN` | within 0.2% within 1.5 s | 0.124%, 130 decisions, convergence not reported | `6p opt_conv_60a` |
| Optimizer reference model against the dead times at the gates, both runs above | no mismatch | 0 mismatches over 1,647,230 edge periods each | `6p opt_conv_20a`, `_60a` (`+OPT_REF`) |
| Dead time below its floor under outliers, stuck input ADC, load toggle, ripple and ramps | never | never (smallest margin 0 ticks) | `6p dist_outliers`, `_stuck_iin`, `_toggle`, `_ripple`, `_ramp`, `_combined` |
| Residue of dP over 12 groups on a linear load ramp | unbiased | mean 1,028 against a spread of 2,481 (converter noise alone 1,326) | `6p opt_load_ramp` |
| Restart 1 ms after a fault at 0.8 V and 0.1 A, output left charged | within 30 mV, no fault, current above -5 A | 0.7319 to 0.8004 V, -4.58 A lowest | `6p restart_800` |
| Restart into a charged output at 1.0 V | as above | 0.9308 to 1.0006 V, -5.48 A lowest | `6p restart_1000` |
| Start from 0.5 V to 0.8 V, and from 1.0 V to 0.6 V | no fault | 0.4999 to 0.8005 V, 0.5986 to 1.0211 V | `6p precharge_500_800`, `_1000_600` |
| Peak phase current, output shorted in soft start | near the 40 A limit | 42.5 A | `6p short_soft_start` |
| Output at shutdown, error ADC frozen at -3 at 0.6 V | shut down | 0.726 V peak | `6p fault_err_frozen` |
| Compensator fixed point against SciPy lfilter | bound 9.4 ticks | 2.3 ticks worst | `dv/models/comp_lfilter.py` (run by `make test`) |

The grid minimum is the present input power less the dead-time loss of the
plant's loss model at the dead times seen at the gates, plus the lowest loss
of every edge over 10 to 205 ticks. The excess is therefore a model figure.
The 1.5 s runs and the disturbance runs to convergence (`make long`) have not
been run to completion, so the 0.3% disturbance target is not measured.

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

### 6.3 Synthesis

The figures below were measured by `make synth` at the slow corner (WC) on
ASAP7 against a 3.125 ns clock, with an ideal clock and no wire parasitics.
Reset recovery and removal are not timed before placement, because the
synchronized reset net is unbuffered until then. Layout (`make pnr`) is not
set up.

| Build | Cells | Flops | Worst setup slack | Total negative slack |
|---|---|---|---|---|
| `bvr_vrc_6p` | 68,767 | 8,593 | +915.9 ps | 0 ps |
| `bvr_vrc_4p2` | 77,937 | 9,929 | +932.3 ps | 0 ps |

These figures were measured before the dead-time store gained its per-phase
records of the cycle in flight, which charge each shoot-through event to the
cycle that produced it. Those records hold about 336 flops more, and
`make synth` has not been run since.

## 7 Known Issues

The tests named below fail and are listed in `dv/tests/known_failures.txt`,
so that `make test` reports them without failing. Each line gives the reason.

- `6p opt_conv_20a` and `6p opt_conv_60a` fail because neither run reports
  convergence within the CI limit of 120 ms after `OPT_EN`. One decision takes
  1,058 periods, so 120 ms allows about 113 decisions. With the reset values
  (`CONV_R` = 4, start step 16, maximum step 64) a count of the specified
  rules on a noiseless plant, made by a script kept outside the repository,
  gives 66 decisions when every edge shares one optimum and
  126 with the plant's spread of optima, because the rail reports converged
  only when all 12 trim groups have converged at once. A limit that covers the
  noisy runs would take each test past 11 minutes of wall time. The input
  power held over the 20 ms after the run is 0.130% above the grid minimum
  at 20 A and 0.124% at 60 A, inside the 0.2% target, but the target asks
  for settled power and the optimizer has not reported convergence. Edges that reach shoot-through in the plant
  end with their floors at 18 to 21 ticks against a best of 12 to 15. The
  1.5 s runs under `make long` have not been run to completion.
- The Interface Specification leaves some optimizer choices to the design,
  and the top-level optimizer model takes them from what it sees at the
  gates: the trim order, whether a shoot-through abort retries the same group,
  and whether the reject count of a window includes its settle periods. The
  model counts a qualified shoot-through event 3 cycles after the port where
  the specification gives 4, treats an event one cycle after the start that
  ends a hold as held, and does not model the rail fault at 205.
- `6p restart_1000` fails. Restarting into a charged output at 1.0 V and
  0.1 A, the lowest phase current is -5.48 A against a -5 A limit. The dip
  comes about 20 periods into regulation, where one-code errors make the reset
  coefficient bank move the duty by about 400 ticks. A start from 0 V dips to
  -5.46 A in the same window, so the restart path is not the cause.
- The 4+2 optimizer tests in CI (`4p2 opt_conv_two`, `opt_rail_b_off`,
  `opt_rail_b_fault`) stop after 8, 4 and 4 decisions. They show clean
  decisions on rail A with rail B off or in fault (DR-03), but not
  convergence. Their runs to convergence are in `dv/tests/long/list.txt` and
  have not been run on the present design.
- A trim group moves one edge, and its effect on input power is close to the
  estimator's noise. At 60 A trim LH0 was accepted from 21 to 85 ticks,
  longer, although the plant's best value is 13, and at 20 A two longer moves
  of LH0 were accepted. The verdicts agree with the reference model, so this
  is a statistical weakness of single-edge trim at `K` and `W` reset values,
  not a decision fault.
- The reset compensator bank has a weak integral term (its zeros sit close to
  z = 1) and a strong derivative term, so at light load the high-side pulse of
  one phase moves between 18 and 48 cycles from one slot to the next and a
  small error can persist for hundreds of samples. The frozen-converter check
  therefore compares averaged duty movement rather than sample counts.
- A trim group on a loss that is flat over plus or minus `MAX_STEP` doubles
  its step up to `MAX_STEP` and then repeats its B setting until its first
  accept or reversal, and a group whose edges are all held at 205 by their
  floors is only skipped. Neither group ever converges, so the rail then never
  reports converged.
- The soft-start preset takes DT_LH off the duty, which suits the light-load
  start of a charged output. A start into a heavy load begins up to DT_LH
  ticks low, and no test covers it.
- Register races with a test: write-one-to-clear meeting an event, counter
  clear meeting a count, floor write meeting a shoot-through raise, and a
  write in mid-period, at the top level, and commit races at unit level.
  `DT_CMD` or `FLOOR` writes meeting an optimizer move or a band load, and
  the `PE_VAR_INIT` reload meeting a variance update, have their outcome in
  the Interface Specification but no directed test. The split of the register
  block is shown equal by its unchanged tests and mutant kills only, because a
  formal equivalence check timed out.
- The disturbance runs of `make long` compare converged power with and without
  the disturbance. They have not been run to completion, so the 0.3% target
  is not measured. The load toggle (20 to 25 A) never makes the load-delta
  flag certain, so that flag source is not exercised at the top level.
- `make synth` reports 68,767 and 77,937 cells and 8,593 and 9,929 flops,
  above the planning estimate of 30,000 to 40,000 cells and about 6,000 and
  7,000 flops. About 4,800 inverters come from the ASAP7 asynchronous-reset
  flop, which has only an inverted output. Layout (`make pnr`), the fast-corner
  hold check and the gate-level test from X are not set up.
- Coverage and formal targets are not set up.
- CI takes longer than the ten minutes it aims at. The last `.ci/run` on this
  machine took 18 minutes (`make test` 845 s, `make mutants` 207 s). Its
  critical path is the six-phase build followed by the two convergence tests
  of about 9 minutes each.
