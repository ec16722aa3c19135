# Brookside-VRC

## 1 Design

Brookside-VRC is a digital multiphase buck controller for external smart power
stages on a 5 V intermediate bus. Every phase switches at 1 MHz from one
320 MHz clock, and each gate edge carries a 5-bit fine code for the gate
driver's calibrated delay line, so duty and dead time move in steps of
97.66 ps. A hardware perturb-and-observe loop is built to tune the 12 dead
times against the measured input power, acting only on samples and windows
that have passed their checks. It has been tested at unit level so far (see
the known issues).

Two builds ship from one RTL source. `bvr_vrc_6p` regulates one rail with six
phases. `bvr_vrc_4p2` regulates a four-phase and a two-phase rail and
time-shares the compensator and the optimizer between them. The RTL is
Verilog-2005 and the testbenches are SystemVerilog. Ports, registers and timing
are specified in the Brookside-VRC Interface Specification under `doc/`.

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
- Input power estimator with A-B-B-A windows and a running variance, tested at unit level only
- Perturb-and-observe dead-time optimizer with load-band memory, tested at unit level only
- Shoot-through back-off with floor raise, and a rail fault when the floor is already at 20 ns
- Pre-bias soft start at reduced loop gain, and detection of a frozen error converter
- Soft start, phase shedding and an APB4 register block with an interrupt

## 3 Tools

The flow needs Verilator 5.052, slang, Yosys with the `read_slang` front end,
GNU make and Python 3.11 with SciPy and NumPy. `.ci/run` checks for the tools,
installs the Python packages and then runs `make ci`.

## 4 Build and Test

### 4.1 Make targets

The test command is `make ci`. The targets are listed below. Every product is
written under `build/`.

| Target    | Action                                                                                          | In CI |
|-----------|-------------------------------------------------------------------------------------------------|-------|
| `lint`    | Verilator `-Wall` with `lint/verilator_waivers.vlt`, and slang, on both builds. Any warning fails. | yes   |
| `elab`    | Yosys elaborates each build and fails on a latch, combinational loop, undriven or multiply driven net, or register initial value. One verdict line per build. | yes   |
| `test`    | Builds `tb_top` for both builds and every unit testbench, then runs every listed test in parallel.  | yes   |
| `mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy of the RTL and runs the row's test.       | yes   |
| `ci`      | Runs `lint`, `elab`, `test` and `mutants` in that order and stops at the first failure.         | yes   |
| `clean`   | Removes `build/`.                                                                               | no    |

The variables below can be set on the make command line.

| Variable       | Default  | Meaning                                   |
|----------------|----------|-------------------------------------------|
| `OUT`          | `build`  | Output folder                             |
| `JOBS`         | `nproc`  | Parallel builds and test runs             |
| `TEST_TIMEOUT` | 900      | Wall-clock limit of one test in seconds   |

### 4.2 Tests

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

The top-level testbench is compiled from `dv/tb/tb_top.sv` with `BVR_RAILS`
defined as 1 or 2. A unit testbench has `tb_<unit>` as top and is compiled
from the file lists (`*.f`) in its own folder or, where there are none, from
every source file there. Packages (`*_pkg.sv`) are compiled first, and any
other module is found by its file name on the include path.

### 4.3 Mutants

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

## 5 Measured Results

The figures below were measured on the six-phase build by `make test` against
the plant model (six 150 nH phases, 1.5 mF with 0.1 mOhm ESR, 5 V input, reset
coefficient bank). Each names the test that measured it.

| Quantity | Target | Measured | Test |
|---|---|---|---|
| Error sample to updated duty command | at most 24 cycles | 7 cycles worst over 6,534 samples | `6p latency` |
| 30 A load step at 0.8 V, all six phases, 20 to 50 A | within 30 mV | 18.1 mV droop | `6p load_step` |
| 30 A load step at 0.8 V, all six phases, 50 to 20 A | within 30 mV | 17.8 mV overshoot | `6p load_step` |
| Same step with three phases (documented check) | none | 20.1 mV droop, 51.6 mV overshoot | `6p shed_step` |
| Steady regulation at 0.6, 0.8 and 1.0 V, 0 to 90 A | +-10 mV | within +-3 mV | `6p regulate_600`, `_800`, `_1000` |
| Peak phase current, output shorted in soft start | near the 40 A limit | 42.3 A | `6p short_soft_start` |
| Output at shutdown, error ADC frozen at -3 at 0.6 V | shut down | 0.727 V peak | `6p fault_err_frozen` |
| Compensator fixed point against SciPy lfilter | bound 9.4 ticks | 2.3 ticks worst | `dv/models/comp_lfilter.py` (run by `make test`) |

The figures below were measured on the 4+2 build against the same plant with
one 1.5 mF output per rail. The load steps use the testbench's per-rail
reference banks and put 5 A per phase on the stepped rail, as the six-phase
step does. No target is set for the 4+2 steps, so they are documented checks.

| Quantity | Target | Measured | Test |
|---|---|---|---|
| Error sample to updated duty command, each rail | at most 24 cycles | 7 cycles, 8 on rail B when both rails sample in one cycle | `4p2 latency_two` |
| Rail A step, four phases, 10 to 30 A at 0.8 V | none | 18.1 mV droop, 18.1 mV overshoot | `4p2 load_step_a` |
| Rail B step, two phases, 5 to 15 A at 0.8 V | none | 15.8 mV droop, 15.3 mV overshoot | `4p2 load_step_b` |
| Steady rail during the other rail's step | +-10 mV | within 1.5 mV | `4p2 load_step_a`, `_b` |
| Phase-current requests answered, rail A at 0.6 V on three phases, rail B at 1.0 V | every one, none stale | 600 of 600 per switching phase in 300 periods, no reject | `4p2 regulate_two` |
| Scaled error with one phase, rail A and rail B | K = 21 and 11 | exact over 2,168 and 1,084 samples | `4p2 scale_one` |

The load step with perturbation running, the input-power convergence targets
and the disturbance targets are not measured yet, because the optimizer has
not been run at the top level.

## 6 Known Issues

- The dead-time optimizer and the input power estimator are built and pass
  their unit tests against independent models, but they have not been run in
  closed loop at the top level. The convergence targets (0.2% within 1.5 s at
  20 A and 60 A), the disturbance targets and the load step with perturbation
  running are not yet measured, and `OPT_EN` resets to 0.
- The 4+2 shared optimizer decides on clean windows with the other rail off or
  in fault, but rail A never reports converged at 20 A. Its common-mode groups
  keep a 64-tick step through inconclusive verdicts without a reversal, so
  they never count towards `CONV_R`. Rail B converged in the one full
  two-rail run. The runs to convergence (`4p2 opt_conv_two`,
  `opt_rail_b_off` and `opt_rail_b_fault`) are in `dv/tests/long/list.txt`.
- A rail that restarts into a charged output after a mid-operation reset
  begins its ramp at 0 mV and trips OV (`4p2 reset_restart`).
- Synthesis and timing at 320 MHz on ASAP7 (`make synth`) and layout are not
  yet set up, so no cell count, flop count or slack is reported.
- The register block lacks a test that programs the block through the C
  header, and not every race between software and hardware on one register has
  a directed test yet.
- Coverage and formal targets are not yet set up.
- The reset compensator bank has a weak integral term (its zeros sit close to
  z = 1), so a small error can persist for hundreds of samples at light load.
  The frozen-converter check therefore compares averaged duty movement rather
  than sample counts.
- `rtl/bvr_regs.v` holds about 940 lines and should be split.
- CI (`make ci`) takes longer than the ten minutes it aims at, mostly in
  Verilator builds.
