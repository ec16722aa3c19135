#!/usr/bin/env python3
# =============================================================================
# pwrest_model.py : power estimator reference model and unit-test cases
# =============================================================================

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))
CASE_DIR = os.path.join(ROOT, "dv", "tests", "cases")

# -----------------------------------------------------------------------------
# Number formats and testbench timing
# -----------------------------------------------------------------------------
TRUNC_SHIFT = 8
TRUNC_MAX = (1 << 23) - 1
K_FRAC = 4
PERIOD_CYCLES = 320
SAMPLE_SPACING = 160
EVENT_CYCLE = 100
COMMAND_CYCLE = 150

RAIL_OFF = 0
RAIL_SOFT_START = 1
RAIL_REGULATE = 2
RAIL_FAULT = 3

EV_NONE = 0
EV_ERR = 1
EV_REJ = 2
EV_NACT = 3
EV_BAND = 4
EV_SHOOT = 5
EV_DT_WR = 6
EV_FLOOR_WR = 7
EV_STATE = 8

CMD_NONE = 0
CMD_START = 1
CMD_ABORT = 2
CMD_VAR_LOAD = 3

VERDICT_NONE = 0
VERDICT_B = 1
VERDICT_A = 2


def truncate(value):
    return max(-TRUNC_MAX, min(TRUNC_MAX, value >> TRUNC_SHIFT))


def to_signed8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


# -----------------------------------------------------------------------------
# Case description
# -----------------------------------------------------------------------------
class Case:
    def __init__(self, name, rails=1, win_blk=0, settle=2, var_shift=2, k=0x30,
                 var_init=1 << 20, rej_limit=4, load_delta=5, bands=(10, 10),
                 states=(RAIL_REGULATE, RAIL_REGULATE), nactive=(6, 2), load_band=(1, 1)):
        self.name = name
        self.rails = rails
        self.win_blk = win_blk
        self.settle = settle
        self.var_shift = var_shift
        self.k = k
        self.var_init = var_init
        self.rej_limit = rej_limit
        self.load_delta = load_delta
        self.bands = list(bands)
        self.states = list(states)
        self.nactive = list(nactive)
        self.load_band = list(load_band)
        self.periods = []

    @property
    def win(self):
        return 32 * (self.win_blk + 1)

    @property
    def group_periods(self):
        return 4 * (self.win + self.settle) + 1

    def period(self, vin=(2000, 2000), iin=(1000, 1000), irail=(300, 100), vcyc=40,
               ev=EV_NONE, arg=0, cmd=CMD_NONE, count=1):
        self.periods.append(dict(count=count, vcyc=vcyc, vin=tuple(vin), iin=tuple(iin),
                                 irail=tuple(irail), ev=ev, arg=arg, cmd=cmd))

    def window_start(self, start_period, window):
        """First accumulated period of a window of the group started in start_period."""
        return start_period + 1 + window * (self.win + self.settle) + self.settle

    def expand(self):
        for record in self.periods:
            for _ in range(record["count"]):
                yield record


# -----------------------------------------------------------------------------
# Reference model, period by period
# -----------------------------------------------------------------------------
IDLE, MON, SETTLE, ACC = range(4)


def simulate(case):
    out = []
    seq, win, count = IDLE, 0, 0
    pend = busy = False
    flag = False
    rej = 0
    load = [0, 0]
    load_prev = [0, 0]
    prev_ok = False
    sums = [0, 0, 0, 0]
    window_flags = [False] * 4
    var = None
    states = case.states[:]
    nactive = case.nactive[:]
    band = case.load_band[:]
    rails = case.rails
    limit = case.load_delta * case.win

    def close_window():
        over = any(abs(load[r] - load_prev[r]) > limit for r in range(rails))
        return flag or rej > case.rej_limit or (prev_ok and over)

    def verdict(p):
        nonlocal var
        a1, b1, b2, a2 = sums
        dp = b1 + b2 - a1 - a2
        z = a1 - 3 * b1 + 3 * b2 - a2
        dp_t, z_t = truncate(dp), truncate(z)
        flagged = any(window_flags)
        v_now = case.var_init if var is None else var
        beats = 5 * dp_t * dp_t * (1 << (2 * K_FRAC)) > case.k * case.k * v_now
        code = VERDICT_NONE
        if not flagged and beats and dp_t < 0:
            code = VERDICT_B
        elif not flagged and beats and dp_t > 0:
            code = VERDICT_A
        if not flagged:
            var = v_now + ((z_t * z_t - v_now) >> case.var_shift)
            assert 0 <= var < (1 << 46)
        v_out = case.var_init if var is None else var
        out.append(f"G {a1} {b1} {b2} {a2} {dp} {z}")
        out.append(f"V {p} {code} {int(flagged)} {dp_t} {z_t} {v_out}")
        return dp, z

    results = []
    for p, record in enumerate(case.expand()):
        # Period boundary
        if pend:
            pend = False
            seq, win, count = (ACC if case.settle == 0 else SETTLE), 0, 0
            prev_ok = False
            window_flags = [False] * 4
            sums = [0, 0, 0, 0]
            flag = False
            if seq == ACC:
                out.append(f"S {p}")
                rej, load = 0, [0, 0]
        elif seq == IDLE:
            seq, count, flag = MON, 0, False
            out.append(f"S {p}")
            rej, load = 0, [0, 0]
        elif seq == MON:
            if count >= case.win - 1:
                closed = close_window()
                out.append(f"S {p}")
                out.append(f"W {p} {int(closed)}")
                load_prev, prev_ok = load[:], True
                count, flag, rej, load = 0, False, 0, [0, 0]
            else:
                count += 1
        elif seq == SETTLE:
            if count + 1 >= case.settle:
                seq, count = ACC, 0
                out.append(f"S {p}")
                rej, load = 0, [0, 0]
            else:
                count += 1
        else:
            if count >= case.win - 1:
                closed = close_window()
                window_flags[win] = closed
                load_prev, prev_ok = load[:], True
                count, flag = 0, False
                if win == 3:
                    seq = MON
                    out.append(f"S {p}")
                    out.append(f"W {p} {int(closed)}")
                    results.append(verdict(p))
                    busy = False
                    rej, load = 0, [0, 0]
                else:
                    if win == 0:
                        out.append(f"B {p}")
                    if win == 2:
                        out.append(f"A {p}")
                    win += 1
                    seq = ACC if case.settle == 0 else SETTLE
                    if seq == ACC:
                        out.append(f"S {p}")
                        rej, load = 0, [0, 0]
                    out.append(f"W {p} {int(closed)}")
            else:
                count += 1

        # Samples and rail current
        in_window = seq in (MON, ACC)
        if seq == ACC:
            for n in range(2):
                sums[win] += record["vin"][n] * record["iin"][n]
        if in_window:
            for r in range(rails):
                load[r] += record["irail"][r]

        # Events
        ev, arg = record["ev"], record["arg"]
        event = False
        if ev == EV_ERR:
            rail, verr = arg >> 8, to_signed8(arg)
            event = rail < rails and states[rail] == RAIL_REGULATE and abs(verr) > case.bands[rail]
        elif ev == EV_REJ:
            if in_window:
                rej += arg
        elif ev == EV_NACT:
            rail, value = arg >> 3, arg & 7
            event = rail < rails and nactive[rail] != value
            nactive[rail] = value
        elif ev == EV_BAND:
            rail, value = arg >> 2, arg & 3
            event = rail < rails and band[rail] != value
            band[rail] = value
        elif ev in (EV_SHOOT, EV_DT_WR, EV_FLOOR_WR):
            event = True
        elif ev == EV_STATE:
            rail, value = arg >> 2, arg & 3
            event = rail < rails and states[rail] != value
            states[rail] = value
        soft = any(states[r] == RAIL_SOFT_START for r in range(rails))
        if seq != IDLE and (event or soft):
            flag = True

        # Commands
        cmd = record["cmd"]
        if cmd == CMD_START and not busy:
            pend = busy = True
        elif cmd == CMD_ABORT and busy:
            pend = busy = False
            seq, count, flag, prev_ok = IDLE, 0, False, False
        elif cmd == CMD_VAR_LOAD:
            var = None
    return out, results


# -----------------------------------------------------------------------------
# Case file
# -----------------------------------------------------------------------------
def write_case(case, expected):
    path = os.path.join(CASE_DIR, case.name + ".txt")
    with open(path, "w") as handle:
        handle.write(f"cfg {case.rails} {case.win_blk} {case.settle} {case.var_shift} "
                     f"{case.k} {case.var_init} {case.rej_limit} {case.load_delta} "
                     f"{case.bands[0]} {case.bands[1]}\n")
        handle.write(f"init {case.states[0]} {case.states[1]} {case.nactive[0]} "
                     f"{case.nactive[1]} {case.load_band[0]} {case.load_band[1]}\n")
        for rec in case.periods:
            handle.write(f"p {rec['count']} {rec['vcyc']} {rec['vin'][0]} {rec['iin'][0]} "
                         f"{rec['vin'][1]} {rec['iin'][1]} {rec['irail'][0]} "
                         f"{rec['irail'][1]} {rec['ev']} {rec['arg']} {rec['cmd']}\n")
        for line in expected:
            handle.write(f"x {line}\n")
        handle.write("end\n")


# -----------------------------------------------------------------------------
# Stimulus helpers
# -----------------------------------------------------------------------------
def run_groups(case, groups, sample, events=None, lead=40, tail=40, vcyc=None):
    """Issue back-to-back groups. sample(g, q, n) gives (vin, iin) for sample n of
    period q counted from the group's first period. events maps (g, q) to
    (ev, arg, cmd)."""
    events = events or {}
    rng = random.Random(len(case.name))
    case.period(count=lead)
    for g in range(groups):
        span = case.group_periods
        for q in range(span):
            if q == 0:
                ev, arg, cmd = events.get((g, q), (EV_NONE, 0, CMD_START))
            else:
                ev, arg, cmd = events.get((g, q), (EV_NONE, 0, CMD_NONE))
            pairs = [sample(g, q - 1, n) for n in range(2)]
            cycle = vcyc(g, q) if vcyc else rng.randrange(0, SAMPLE_SPACING)
            case.period(vin=(pairs[0][0], pairs[1][0]), iin=(pairs[0][1], pairs[1][1]),
                        vcyc=cycle, ev=ev, arg=arg, cmd=cmd)
    case.period(count=tail)


def window_period(case, window, offset):
    """Period index within a group (counted from its start period) of the
    given accumulated period of a window; negative offsets reach its settle."""
    return 1 + window * (case.win + case.settle) + case.settle + offset


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def case_const():
    case = Case("pwrest_const", win_blk=0, settle=2, var_shift=2)
    edges = {0: 0, 1: SAMPLE_SPACING - 1}
    run_groups(case, 4, lambda g, q, n: (2500 + g, 1800 + 3 * g),
               vcyc=lambda g, q: edges.get(q % 3, 77))
    return case


def case_ramp():
    case = Case("pwrest_ramp", win_blk=1, settle=3, var_shift=1, var_init=12345)
    run_groups(case, 3, lambda g, q, n: (2400, 400 + 11 * max(q, 0) + 5 * n + g))
    return case


def case_quad():
    case = Case("pwrest_quad", win_blk=0, settle=0, var_shift=3, var_init=500000)
    run_groups(case, 3, lambda g, q, n: (1500 + 4 * max(q, 0), 1000 + 10 * max(q, 0) + g))
    return case


def case_noise():
    case = Case("pwrest_noise", win_blk=0, settle=2, var_shift=2, k=0x28, var_init=1 << 21)
    rng = random.Random(7)
    steps = [-3, -3, 2, 0, -3, 3, -1, 4, -3, 0]
    cache = {}

    def sample(g, q, n):
        if (g, q, n) not in cache:
            window = max(q, 0) // (case.win + case.settle)
            b_side = window in (1, 2)
            level = 2100 + (steps[g] if b_side else 0)
            drift = (q * 7) // 64
            cache[(g, q, n)] = (2500 + rng.randint(-1, 1),
                                level + drift + round(rng.gauss(0.0, 3.0)))
        return cache[(g, q, n)]

    run_groups(case, len(steps), sample)
    return case


def case_step():
    case = Case("pwrest_step", win_blk=1, settle=1, var_shift=0, k=0x10, var_init=1000)
    levels = [(3000, 2900, 2900, 3000), (2900, 3000, 3000, 2900), (4095, 0, 0, 4095),
              (0, 4095, 4095, 0), (0, 0, 4095, 0), (4095, 4095, 0, 4095),
              (1000, 1000, 1000, 1000), (1200, 1100, 1100, 1200)]

    def sample(g, q, n):
        window = min(max(q, 0) // (case.win + case.settle), 3)
        return (4095, levels[g][window])

    run_groups(case, len(levels), sample)
    return case


def case_flags():
    case = Case("pwrest_flags", rails=1, win_blk=0, settle=2, var_shift=1,
                var_init=777777, rej_limit=4, load_delta=5, bands=(10, 10))
    # Flag sources as (event, argument, window, accumulated period), where a
    # negative period lands in the window's settle
    sources = [
        (EV_ERR, 11, 0, 0),
        (EV_ERR, -11 & 0xFF, 1, 31),
        (EV_REJ, 5, 2, 7),
        (EV_NACT, 5, 3, 12),
        (EV_BAND, 2, 1, -2),
        (EV_SHOOT, 3, 2, -1),
        (EV_DT_WR, 1, 3, 0),
        (EV_FLOOR_WR, 4, 0, 20),
        (EV_STATE, RAIL_FAULT, 0, -1),
    ]
    quiet = [
        (EV_ERR, 10, 0, 3),
        (EV_ERR, -10 & 0xFF, 1, 3),
        (EV_REJ, 4, 2, 3),
        (EV_NACT, 6, 3, 3),
        (EV_REJ, 9, 1, -1),
    ]
    events = {}
    g = 0
    for ev, arg, window, offset in sources + quiet:
        events[(g, window_period(case, window, offset))] = (ev, arg, CMD_NONE)
        g += 1
    # Restore the phase count, band and state changed above once the group is over
    restore = {3: (EV_NACT, 6), 4: (EV_BAND, 1), 8: (EV_STATE, RAIL_REGULATE)}
    for group, ev in restore.items():
        events[(group, case.group_periods - 1)] = (ev[0], ev[1], CMD_NONE)

    # Rail held in soft start through one group, then regulating again
    soft = g
    events[(soft, 0)] = (EV_STATE, RAIL_SOFT_START, CMD_START)
    events[(soft, case.group_periods - 1)] = (EV_STATE, RAIL_REGULATE, CMD_NONE)
    g += 1

    # Load step between B1 and B2, exactly the limit and just above it
    load_groups = {g: 5, g + 1: 6}
    g += 2

    loads = {}
    for group, delta in load_groups.items():
        for q in range(case.group_periods):
            window = (q - 1) // (case.win + case.settle)
            loads[(group, q)] = 300 + (delta if window >= 2 and q >= 1 else 0)

    def sample(grp, q, n):
        return (2400 + n, 1500 + (grp % 5))

    rng = random.Random(3)
    case.period(count=40)
    for grp in range(g):
        for q in range(case.group_periods):
            ev, arg, cmd = events.get((grp, q), (EV_NONE, 0, CMD_START if q == 0 else CMD_NONE))
            pair = [sample(grp, q, n) for n in range(2)]
            case.period(vin=(pair[0][0], pair[1][0]), iin=(pair[0][1], pair[1][1]),
                        irail=(loads.get((grp, q), 300), 100),
                        vcyc=rng.randrange(0, SAMPLE_SPACING), ev=ev, arg=arg, cmd=cmd)
    case.period(count=40)
    return case


def case_rails():
    case = Case("pwrest_rails", rails=2, win_blk=0, settle=1, var_shift=2,
                states=(RAIL_REGULATE, RAIL_OFF), bands=(10, 6))
    events = {}
    # Rail 1 off: an out-of-band error there adds no flag
    events[(0, window_period(case, 1, 4))] = (EV_ERR, (1 << 8) | 40, CMD_NONE)
    # Rail 1 enabled into soft start, then regulating: both groups flagged
    events[(1, window_period(case, 2, 2))] = (EV_STATE, 4 + RAIL_SOFT_START, CMD_NONE)
    events[(2, 0)] = (EV_STATE, 4 + RAIL_REGULATE, CMD_START)
    # Rail 1 regulating: its own band applies
    events[(3, window_period(case, 0, 6))] = (EV_ERR, (1 << 8) | 6, CMD_NONE)
    events[(4, window_period(case, 3, 6))] = (EV_ERR, (1 << 8) | 7, CMD_NONE)
    events[(5, window_period(case, 1, 2))] = (EV_NACT, (1 << 3) | 1, CMD_NONE)
    events[(6, window_period(case, 2, 2))] = (EV_BAND, (1 << 2) | 3, CMD_NONE)
    run_groups(case, 8, lambda g, q, n: (2000, 1700 + g), events=events)
    return case


def case_abort():
    case = Case("pwrest_abort", win_blk=0, settle=3, var_shift=1, var_init=4096)
    events = {}
    aborts = [
        1,                                  # A1 settle
        window_period(case, 0, 10),         # A1
        window_period(case, 1, -1),         # B1 settle
        window_period(case, 1, 0),          # B1
        window_period(case, 2, 31),         # B2, last period
        window_period(case, 3, 20),         # A2
    ]
    for g, q in enumerate(aborts):
        events[(g, q)] = (EV_NONE, 0, CMD_ABORT)
    # Start while busy is ignored, then a clean group and a variance reload
    events[(6, window_period(case, 1, 5))] = (EV_NONE, 0, CMD_START)
    events[(7, window_period(case, 2, 5))] = (EV_NONE, 0, CMD_VAR_LOAD)

    def sample(g, q, n):
        window = max(q, 0) // (case.win + case.settle)
        return (3000, 1200 - (4 if window in (1, 2) else 0) + n)

    case.period(count=20)
    rng = random.Random(11)
    for g in range(9):
        span = case.group_periods
        stop = aborts[g] + 1 if g < len(aborts) else span
        for q in range(stop):
            ev, arg, cmd = events.get((g, q), (EV_NONE, 0, CMD_START if q == 0 else CMD_NONE))
            pair = [sample(g, q - 1, n) for n in range(2)]
            case.period(vin=(pair[0][0], pair[1][0]), iin=(pair[0][1], pair[1][1]),
                        vcyc=rng.randrange(0, SAMPLE_SPACING), ev=ev, arg=arg, cmd=cmd)
    case.period(count=40)
    return case


def case_long():
    case = Case("pwrest_long", win_blk=31, settle=0, var_shift=4, k=0x30,
                var_init=0xFFFFFFFF, load_delta=0)
    case.period(count=8)
    case.period(cmd=CMD_START)
    levels = [(4095, 4095), (4095, 4090), (4095, 4090), (4095, 4095)]
    for window in range(4):
        vin, iin = levels[window]
        case.period(vin=(vin, vin), iin=(iin, iin), vcyc=0, count=case.win // 2)
        case.period(vin=(vin, vin), iin=(iin, iin), vcyc=SAMPLE_SPACING - 1,
                    count=case.win // 2)
    case.period(count=1100)
    return case


CASES = [case_const, case_ramp, case_quad, case_noise, case_step, case_flags,
         case_rails, case_abort, case_long]


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    os.makedirs(CASE_DIR, exist_ok=True)
    for build in CASES:
        case = build()
        expected, results = simulate(case)
        if case.name == "pwrest_ramp":
            assert results and all(dp == 0 for dp, _ in results), "ramp: dP not zero"
        if case.name == "pwrest_quad":
            assert results and all(z == 0 for _, z in results), "quadratic: Z not zero"
        write_case(case, expected)
        verdicts = sum(1 for line in expected if line.startswith("V "))
        print(f"{case.name}: {sum(r['count'] for r in case.periods)} periods, "
              f"{verdicts} verdicts")
    return 0


if __name__ == "__main__":
    sys.exit(main())
