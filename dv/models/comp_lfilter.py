#!/usr/bin/env python3
# =============================================================================
# comp_lfilter.py : bit-exact compensator model and unit-test cases
# =============================================================================

import os
import re
import sys

import numpy as np
from scipy.signal import lfilter

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))
CASE_DIR = os.path.join(ROOT, "dv", "tests", "cases")
RESET_VH = os.path.join(ROOT, "rtl", "include", "bvr_coef_reset.vh")

# -----------------------------------------------------------------------------
# Fixed-point format and timing constants
# -----------------------------------------------------------------------------
COEF_W = 16
ERR_W = 16
U_W = 24
U_FRAC = 8
DUTY_W = 14
LATENCY = 5          # bvr_fe_err_vld_i to duty register, no wait
MIN_GAP = 24         # cycles between two samples of one rail

OP_SAMPLE = 0
OP_RUN = 1
OP_ARM = 2
OP_CLAMP = 3
OP_BANK = 4
OP_END = 5
OP_CONFIG = 6
OP_PRESET = 7


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def reset_bank(name="6P"):
    """Reset bank of one rail kind (6P, 4P or 2P) as generated into the
    include file, in the order B0, B1, B2, A1, A2, A3, SHIFT."""
    text = open(RESET_VH).read()
    match = re.search(r"BVR_RST_BANK_%s\s*=\s*\{([^}]*)\}" % name, text)
    values = []
    for item in re.finditer(r"(-?)(\d+)'(s?)d(\d+)", match.group(1)):
        neg, width, _, digits = item.groups()
        value = -int(digits) if neg else int(digits)
        values.append(to_signed(value, int(width)) if int(width) == COEF_W else value)
    shift, coefs = values[0], values[1:][::-1]
    return tuple(coefs) + (shift,)


# -----------------------------------------------------------------------------
# Integer formula
# -----------------------------------------------------------------------------
class RailModel:
    """History of one rail and the update u[n] of the interface specification."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.err = np.zeros(2, dtype=np.int64)     # e[n-1], e[n-2]
        self.u = np.zeros(3, dtype=np.int64)       # u[n-1], u[n-2], u[n-3]
        self.preset_sum = None

    def preset(self, bank, duty, umin, umax):
        """Start of running: the clamped duty fills the output history and the
        first partial sum is that value times 2^SHIFT."""
        if duty < umin:
            duty = umin
        elif duty > umax:
            duty = umax
        u = np.int64(duty) * 256
        self.err = np.zeros(2, dtype=np.int64)
        self.u = np.array([u, u, u], dtype=np.int64)
        self.preset_sum = u << np.int64(bank[6])
        return duty

    def unclamped(self, bank, e):
        b = np.array(bank[0:3], dtype=np.int64)
        a = np.array(bank[3:6], dtype=np.int64)
        if self.preset_sum is not None:
            total = np.int64(b[0] * e + self.preset_sum)
        else:
            x = np.array([e, self.err[0], self.err[1]], dtype=np.int64)
            total = np.int64(np.sum(b * x) + np.sum(a * self.u))
        return total >> np.int64(bank[6])

    def update(self, bank, e, umin, umax):
        shifted = self.unclamped(bank, e)
        if umin is None:
            u = shifted
        elif shifted < np.int64(umin) * 256:
            u = np.int64(umin) * 256
        elif shifted > np.int64(umax) * 256:
            u = np.int64(umax) * 256
        else:
            u = shifted
        self.err = np.array([e, self.err[0]], dtype=np.int64)
        self.u = np.array([u, self.u[0], self.u[1]], dtype=np.int64)
        self.preset_sum = None
        return int(u)


def duty_of(u):
    return (int(u) >> U_FRAC) & ((1 << DUTY_W) - 1)


# -----------------------------------------------------------------------------
# Cycle schedule of the unit
# -----------------------------------------------------------------------------
class Schedule:
    """Timed stimulus for bvr_comp and the expected response."""

    def __init__(self, rails, seed):
        self.rails = rails
        self.rng = np.random.default_rng(seed)
        self.banks = [reset_bank()]
        self.samples = []        # (cycle, rail, e)
        self.runs = []           # (cycle, rail, level)
        self.presets = []        # (cycle, rail, duty), at a run start
        self.arms = []           # (cycle, rail, bank id)
        self.clamps = [(0, 64, 8192)]
        self.end = 0

    def load_first(self):
        """Bank 0 made live on every rail while stopped, because the one-rail
        and two-rail devices reset rail 0 to different banks."""
        self.arms += [(2, rail, 0) for rail in range(self.rails)]

    def add_bank(self, bank):
        self.banks.append(tuple(int(v) for v in bank))
        return len(self.banks) - 1

    def clamp_at(self, cycle):
        value = self.clamps[0]
        for entry in self.clamps:
            if entry[0] <= cycle:
                value = entry
        return value[1], value[2]

    def simulate(self):
        """Run the timeline cycle by cycle and return expected events."""
        rails = self.rails
        run = [0] * rails
        armed = [0] * rails
        shadow = [0] * rails
        done_q = [0] * rails
        live = [reset_bank("6P")] if rails == 1 else [reset_bank("4P"), reset_bank("2P")]
        hist = [RailModel() for _ in range(rails)]
        inflight = []            # dicts: rail, issue, vld, e, value
        pending = []
        expect_sample = {}
        expect_done = {}
        vld_at = {}
        run_events = {}
        for cycle, rail, level in self.runs:
            run_events.setdefault(cycle, []).append((rail, level))
        arm_events = {}
        for index, (cycle, rail, bank_id) in enumerate(self.arms):
            arm_events.setdefault(cycle, []).append((rail, bank_id, index))
        arm_index = [None] * rails
        preset_events = {}
        for index, (cycle, rail, duty) in enumerate(self.presets):
            preset_events.setdefault(cycle, []).append((rail, duty, index))
        expect_preset = {}
        sample_events = {}
        for index, (cycle, rail, e) in enumerate(self.samples):
            sample_events.setdefault(cycle, []).append((rail, e, index))
        last = self.end
        duties = [0] * rails
        for cycle in range(last + 1):
            for rail, level in run_events.get(cycle, []):
                run[rail] = level
            for rail, bank_id, index in arm_events.get(cycle, []):
                armed[rail] = 1
                shadow[rail] = bank_id
                arm_index[rail] = index

            # kill and clear on a stopped rail
            for rail in range(rails):
                if not run[rail]:
                    hist[rail].clear()
                    for op in inflight:
                        if op["rail"] == rail and op["vld"] > cycle:
                            op["killed"] = True
                    pending = [p for p in pending if p[0] != rail]
                    duties[rail] = 0

            # preset on a rail that starts running in this cycle
            for rail, duty, index in preset_events.get(cycle, []):
                assert run[rail], "preset on a stopped rail"
                umin, umax = self.clamp_at(cycle)
                expect_preset[index] = (hist[rail].preset(live[rail], duty, umin, umax), cycle + 1)

            # duty register written at the end of vld - 1
            vld_now = [0] * rails
            for op in inflight:
                if op["vld"] == cycle and not op["killed"]:
                    vld_now[op["rail"]] = 1
            # commit copy
            for rail in range(rails):
                copy = armed[rail] and not done_q[rail] and (vld_now[rail] or not run[rail])
                if done_q[rail]:
                    armed[rail] = 0
                    done_q[rail] = 0
                if copy:
                    live[rail] = self.banks[shadow[rail]]
                    done_q[rail] = 1
                    expect_done[arm_index[rail]] = cycle + 1

            # fast-path arbitration, waiting sample first
            requests = list(pending)
            for rail, e, index in sample_events.get(cycle, []):
                if run[rail]:
                    requests.append((rail, e, index))
            requests.sort(key=lambda item: item[0])
            pending = []
            for position, (rail, e, index) in enumerate(requests):
                if position == 0:
                    clamp = self.clamp_at(cycle + LATENCY - 1)
                    value = hist[rail].update(live[rail], e, clamp[0], clamp[1])
                    inflight.append({"rail": rail, "issue": cycle, "vld": cycle + LATENCY,
                                     "value": value, "index": index, "killed": False})
                else:
                    pending.append((rail, e, index))

            for op in inflight:
                if op["vld"] == cycle and not op["killed"]:
                    expect_sample[op["index"]] = (duty_of(op["value"]), cycle, op["value"])
            inflight = [op for op in inflight if op["vld"] > cycle]
        self.expect_preset = expect_preset
        return expect_sample, expect_done

    def write(self, name):
        expect_sample, expect_done = self.simulate()
        lines = []
        lines.append((0, -3, "0 %d 0 %d 0 0 0 0 0 0 0" % (OP_CONFIG, self.rails)))
        for bank_id, bank in enumerate(self.banks):
            lines.append((0, -2, "0 %d 0 %d %s" % (OP_BANK, bank_id, " ".join(str(v) for v in bank))))
        for cycle, umin, umax in self.clamps:
            lines.append((cycle, 0, "%d %d 0 %d %d 0 0 0 0 0 0" % (cycle, OP_CLAMP, umin, umax)))
        for cycle, rail, level in self.runs:
            lines.append((cycle, 1, "%d %d %d %d 0 0 0 0 0 0 0" % (cycle, OP_RUN, rail, level)))
        for index, (cycle, rail, duty) in enumerate(self.presets):
            held, at = self.expect_preset[index]
            lines.append((cycle, 1, "%d %d %d %d %d %d 0 0 0 0 0" % (cycle, OP_PRESET, rail, duty, held, at)))
        for index, (cycle, rail, bank_id) in enumerate(self.arms):
            done = expect_done.get(index, -1)
            lines.append((cycle, 2, "%d %d %d %d %d 0 0 0 0 0 0" % (cycle, OP_ARM, rail, bank_id, done)))
        outputs = 0
        for index, (cycle, rail, e) in enumerate(self.samples):
            if index in expect_sample:
                duty, vld, _ = expect_sample[index]
                lines.append((cycle, 3, "%d %d %d %d 1 %d %d 0 0 0 0" % (cycle, OP_SAMPLE, rail, e, duty, vld)))
                outputs += 1
            else:
                lines.append((cycle, 3, "%d %d %d %d 0 0 0 0 0 0 0" % (cycle, OP_SAMPLE, rail, e)))
        lines.append((self.end, 9, "%d %d 0 0 0 0 0 0 0 0 0" % (self.end, OP_END)))
        lines.sort(key=lambda item: (item[0], item[1]))
        os.makedirs(CASE_DIR, exist_ok=True)
        with open(os.path.join(CASE_DIR, name + ".txt"), "w") as handle:
            handle.write("\n".join(text for _, _, text in lines) + "\n")
        print("%-14s %6d cycles %5d samples %5d checked duties %3d commits"
              % (name, self.end, len(self.samples), outputs, len(self.arms)))
        return expect_sample, expect_done


# -----------------------------------------------------------------------------
# Stimulus helpers
# -----------------------------------------------------------------------------
SCALES = (16, 19, 21, 24, 32, 48, 64, 96)


def bank_variants():
    """Distinct stable banks: the reset bank rescaled over SHIFT, plus a slow one."""
    b0, b1, b2, a1, a2, a3, shift = reset_bank()
    return [
        (b0 // 2, b1 // 2, b2 // 2, a1 * 2, a2 * 2, a3 * 2, shift + 2),
        (b0, b1, b2, a1 * 8, a2 * 8, a3 * 8, shift + 3),
        (-3000, 5800, -2790, 20 * 512 // 10, -(10 * 512 // 10), 0, 10),
        (b0 // 4, b1 // 4, b2 // 4, a1 * 16, a2 * 16, a3 * 16, shift + 4),
    ]


def smooth_error(rng, n, amplitude=3.0, period=97.0):
    codes = np.round(amplitude * np.sin(2 * np.pi * np.arange(n) / period)
                     + rng.normal(0.0, 1.0, n)).astype(int)
    return codes


def scaled(rng, code):
    value = int(code) * int(rng.choice(SCALES))
    return int(np.clip(value, -32768, 32767))


def periodic(start, count, gaps):
    cycles = []
    cycle = start
    for n in range(count):
        cycles.append(cycle)
        cycle += gaps[n % len(gaps)]
    return cycles


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def case_basic():
    sched = Schedule(rails=1, seed=11)
    sched.load_first()
    rng = sched.rng
    times = periodic(40, 700, (53, 53, 54))
    codes = smooth_error(rng, len(times))
    for n, cycle in enumerate(times):
        if n % 50 == 25:
            e = int(rng.choice((32767, -32768, 127 * 96, -128 * 96)))
        elif 300 <= n < 340:
            e = scaled(rng, rng.integers(-128, 128))
        else:
            e = scaled(rng, codes[n])
        sched.samples.append((cycle, 0, e))
    sched.runs.append((20, 0, 1))

    # stops: long, one cycle, and in flight at every pipeline stage
    sched.runs += [(times[100] + 30, 0, 0), (times[104] + 30, 0, 1)]
    sched.runs += [(times[150] + 40, 0, 0), (times[150] + 41, 0, 1)]
    for stage in range(0, LATENCY + 1):
        n = 200 + 10 * stage
        sched.runs += [(times[n] + stage, 0, 0), (times[n] + stage + 1, 0, 1)]
    sched.runs += [(times[600] - 3, 0, 0), (times[600] + 200, 0, 1)]

    sched.clamps += [(times[60], 0, 16383), (times[120], 1000, 3000),
                     (times[180] + 2, 5000, 5000), (times[260], 0, 100),
                     (times[320] + 4, 64, 8192), (times[400], 16383, 16383),
                     (times[450], 0, 16383)]
    sched.end = times[-1] + 40
    return sched


def case_commit():
    sched = Schedule(rails=1, seed=12)
    sched.load_first()
    rng = sched.rng
    ids = [sched.add_bank(bank) for bank in bank_variants()] + [0]
    times = periodic(40, 4 * 72 + 40, (53,))
    codes = smooth_error(rng, len(times), amplitude=2.0)
    for n, cycle in enumerate(times):
        sched.samples.append((cycle, 0, scaled(rng, codes[n])))
    sched.runs.append((10, 0, 1))
    sched.clamps = [(0, 0, 16383)]

    # one commit every four samples, sweeping the arming cycle across the gap
    for step, offset in enumerate(range(-4, 53)):
        n = 4 + 4 * step
        sched.arms.append((times[n] + offset, 0, ids[step % len(ids)]))

    # commits while stopped
    n = 4 + 4 * 57 + 4
    sched.runs += [(times[n] + 20, 0, 0), (times[n + 6] + 20, 0, 1)]
    sched.arms.append((times[n + 2], 0, ids[1]))
    sched.arms.append((times[n + 6] + 19, 0, ids[2]))
    sched.end = times[-1] + 40
    return sched


def case_dual():
    sched = Schedule(rails=2, seed=13)
    sched.load_first()
    rng = sched.rng
    ids = [sched.add_bank(bank) for bank in bank_variants()] + [0]
    times_a = periodic(40, 500, (80,))
    # rail B meets rail A in the same cycle, and a few cycles off
    skew = (0, 0, 0, 1, -1, 2, -2, 0, 3, 0)
    times_b = [times_a[2 * n] + skew[n % len(skew)] for n in range(len(times_a) // 2)]
    codes_a = smooth_error(rng, len(times_a))
    codes_b = smooth_error(rng, len(times_b), period=53.0)
    for n, cycle in enumerate(times_a):
        sched.samples.append((cycle, 0, scaled(rng, codes_a[n])))
    for n, cycle in enumerate(times_b):
        sched.samples.append((cycle, 1, scaled(rng, codes_b[n])))
    sched.runs += [(10, 0, 1), (12, 1, 1)]
    sched.clamps = [(0, 0, 16383)]

    # commits on both rails, arming swept around the waiting sample of rail B
    for step, offset in enumerate(range(-4, 14)):
        n = 4 + 4 * step
        sched.arms.append((times_b[n] + offset, 1, ids[step % len(ids)]))
        sched.arms.append((times_a[2 * n + 4] + offset, 0, ids[(step + 2) % len(ids)]))

    # rail B stops and restarts while rail A runs, once in flight
    n = 100
    sched.runs += [(times_b[n] + 30, 1, 0), (times_b[n + 3] + 30, 1, 1)]
    sched.runs += [(times_b[n + 10] + 3, 1, 0), (times_b[n + 10] + 4, 1, 1)]
    sched.runs += [(times_a[240] + 5, 0, 0), (times_a[240] + 6, 0, 1)]
    sched.clamps += [(times_a[300], 2000, 2500), (times_a[360], 0, 16383)]
    sched.end = max(times_a[-1], times_b[-1]) + 40
    return sched


def case_restart():
    """Long unclamped runs after each stop, so a history residue reaches the duty."""
    sched = Schedule(rails=1, seed=14)
    rng = sched.rng
    # The reset bank's poles (1 and 0.5) with a small proportional gain, so the
    # output wanders mid-range instead of sitting on a clamp
    integrator = sched.add_bank((101, 0, 0, 3, -1, 0, 1))
    sched.arms.append((2, 0, integrator))
    sched.clamps = [(0, 0, 16383)]
    times = periodic(40, 6 * 2200, (53,))
    for n, cycle in enumerate(times):
        lap = n % 2200
        e = 10 if lap < 100 else int(rng.integers(-3, 4))
        sched.samples.append((cycle, 0, e))
    sched.runs.append((20, 0, 1))
    for lap in range(1, 6):
        stop = times[2200 * lap] - 30
        sched.runs += [(stop, 0, 0), (stop + 5, 0, 1)]
    sched.end = times[-1] + 40
    return sched


def case_preset():
    """Runs that start from a preset duty, some outside the clamps, on two rails
    with different output shifts, one start meeting a sample."""
    sched = Schedule(rails=2, seed=21)
    rng = sched.rng
    shift1 = sched.add_bank((101, 0, 0, 3, -1, 0, 1))
    shift4 = sched.add_bank((808, 0, 0, 24, -8, 0, 4))
    sched.arms += [(2, 0, shift1), (2, 1, shift4)]
    sched.clamps = [(0, 100, 12000)]
    laps = 8
    lap_len = 1200
    times_a = periodic(40, laps * lap_len // 53, (53,))
    times_b = periodic(67, laps * lap_len // 80, (80,))
    for cycle in times_a:
        sched.samples.append((cycle, 0, int(rng.integers(-40, 41))))
    for cycle in times_b:
        sched.samples.append((cycle, 1, int(rng.integers(-40, 41))))
    duties = [0, 50, 16383, 12500] + [int(v) for v in rng.integers(100, 12000, laps * 2)]
    for lap in range(laps):
        for rail, times in ((0, times_a), (1, times_b)):
            start = 20 + lap * lap_len + 7 * rail
            if lap == 3:
                start = next(t for t in times if t > start)
            if lap > 0:
                sched.runs.append((start - 6, rail, 0))
            sched.runs.append((start, rail, 1))
            sched.presets.append((start, rail, duties[2 * lap + rail]))
    sched.end = max(times_a[-1], times_b[-1]) + 40
    return sched


def case_switch():
    """Banks with different SHIFT committed while running, and while stopped
    just before a start with a preset, on both rails."""
    sched = Schedule(rails=2, seed=22)
    sched.load_first()
    rng = sched.rng
    ids = []
    for name in ("4P", "2P"):
        b0, b1, b2, a1, a2, a3, shift = reset_bank(name)
        for extra in (0, 1, 2, 3):
            ids.append(sched.add_bank((b0, b1, b2, a1 << extra, a2 << extra, a3 << extra,
                                       shift + extra)))
    sched.clamps = [(0, 100, 12000)]
    laps = 12
    lap_len = 2400
    times_a = periodic(40, laps * lap_len // 80, (80,))
    times_b = periodic(80, laps * lap_len // 160, (160,))
    for cycle in times_a:
        sched.samples.append((cycle, 0, int(rng.integers(-24, 25))))
    for cycle in times_b:
        sched.samples.append((cycle, 1, int(rng.integers(-24, 25))))
    for lap in range(laps):
        for rail, times in ((0, times_a), (1, times_b)):
            start = 30 + lap * lap_len + 11 * rail
            bank = ids[int(rng.integers(0, len(ids)))]
            if lap > 0:
                sched.runs.append((start - 20, rail, 0))
            # commit armed while stopped, a few cycles before the start, in
            # its cycle, or in the cycle after it
            arm = start - (3 + lap % 4) if lap % 3 != 2 else start + (lap % 2)
            if lap > 0:
                sched.arms.append((arm, rail, bank))
            sched.runs.append((start, rail, 1))
            sched.presets.append((start, rail, int(rng.integers(500, 9000))))
            # and one while running, swept across the sample gap
            mid = next(t for t in times if t > start + lap_len // 2)
            sched.arms.append((mid + (lap * 7) % 80 - 4, rail, ids[(lap + rail) % len(ids)]))
    sched.end = max(times_a[-1], times_b[-1]) + 40
    return sched


def case_lfilter():
    """Unclamped run against floating point; returns the schedule."""
    sched = Schedule(rails=1, seed=14)
    sched.load_first()
    rng = sched.rng
    bank = reset_bank()
    count = 1200
    target = 4000
    rail = RailModel()
    errors = []
    for n in range(count):
        duty = int(rail.u[0]) >> U_FRAC
        if n < 60:
            code = -n
        else:
            code = int(np.clip(np.round((duty - target) / 50.0 + rng.normal(0.0, 0.7)), -60, 60))
            code = int(np.clip(code, errors[-1] // 16 - 2, errors[-1] // 16 + 2))
        e = code * 16
        errors.append(e)
        rail.update(bank, e, None, None)
    errors = np.array(errors, dtype=np.int64)

    # integer model without clamp against lfilter on the same coefficients
    rail = RailModel()
    fixed = np.array([rail.update(bank, int(e), None, None) for e in errors], dtype=np.int64)
    assert fixed.min() >= 0 and fixed.max() < 16383 * 256, "stimulus reaches the clamp"
    scale = 2.0 ** bank[6]
    b = np.array(bank[0:3], dtype=float) / scale
    a = np.concatenate(([1.0], -np.array(bank[3:6], dtype=float) / scale))
    floating = lfilter(b, a, errors.astype(float))

    # Each floor adds an error in (-1, 0] LSB that passes through 1/A(z), so
    # the bound is the running sum of |h| for the impulse response h of 1/A.
    impulse = np.zeros(count)
    impulse[0] = 1.0
    h = lfilter([1.0], a, impulse)
    bound = np.cumsum(np.abs(h))
    deviation = fixed - floating
    worst = np.max(np.abs(deviation) - bound)
    print("lfilter: %d samples, max |fixed - float| %.1f LSB (%.3f ticks), bound %.1f LSB (%.3f ticks)"
          % (count, np.max(np.abs(deviation)), np.max(np.abs(deviation)) / 256,
             bound[-1], bound[-1] / 256))
    assert worst <= 1e-6, "fixed-point error exceeds the bound"

    times = periodic(40, count, (53, 54))
    for n, cycle in enumerate(times):
        sched.samples.append((cycle, 0, int(errors[n])))
    sched.runs.append((20, 0, 1))
    sched.clamps = [(0, 0, 16383)]
    sched.end = times[-1] + 40
    expect, _ = sched.simulate()
    model = [expect[n][2] for n in range(count)]
    assert model == fixed.tolist(), "cycle schedule and formula disagree"
    return sched


def main():
    case_basic().write("comp_basic")
    case_commit().write("comp_commit")
    case_dual().write("comp_dual")
    case_restart().write("comp_restart")
    case_preset().write("comp_preset")
    case_switch().write("comp_switch")
    case_lfilter().write("comp_lfilter")


if __name__ == "__main__":
    sys.exit(main())
