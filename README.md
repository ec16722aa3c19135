# Brookside-VRC

## 1 Design

Brookside-VRC is a digital multiphase buck controller for external smart power
stages on a 5 V intermediate bus. Every phase switches at 1 MHz from one
320 MHz clock, and each gate edge carries a 5-bit fine code for the gate
driver's calibrated delay line, so duty and dead time move in steps of
97.66 ps. A hardware perturb-and-observe loop tunes the 12 dead times against
the measured input power, and it acts only on samples and windows that have
passed their checks.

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
- Input power estimator with A-B-B-A windows and a running variance
- Perturb-and-observe dead-time optimizer with load-band memory and shoot-through back-off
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
new text and the test that must catch it. Rows are drawn by
`dv/mutants/draw.sh COUNT "<build> <test> <seed>" UNIT...`, which is run by hand
outside CI once a unit's tests pass. It draws half of the lines from control
logic and half from datapath with a seeded `shuf`, and picks each fault from
`dv/mutants/operators.txt`.

A mutant is killed when its test fails. A survivor fails the target unless it
is waived in `dv/mutants/waivers.txt`, which holds at most two rows. A mutant
that does not build, times out or whose line is gone is not a kill and also
fails the target.

## 5 Measured Results

## 6 Known Issues
