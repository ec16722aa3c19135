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
POOL_MAX = 31
SUM_BITS = 29
CONTRAST_BITS = 32
VAR_BITS = 46
OFFS_BITS = 16
OFFS_FRAC = 8
DELTA_BITS = 12
PAIRS_MAX_LOOK = 15
LFSR_SEED = 0xACE1
PERIOD_CYCLES = 320
SAMPLE_SPACING = 160
EVENT_CYCLE = 100
COMMAND_CYCLE = 150
VERDICT_LATENCY = 72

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
EV_VSET = 9

TYPE_LH = 0
TYPE_HL = 1

# Command field: low two bits the command, bit 2 the order, bit 3 the first
# mark. Bit 4 moves the command from cycle 150 to the cycle in bits 5 and up.
CMD_NONE = 0
CMD_START = 1
CMD_ABORT = 2
CMD_VAR_LOAD = 3
CMD_ORDER = 4
CMD_FIRST = 8
CMD_TIMED = 16
CMD_CYCLE_SHIFT = 5

VERDICT_NONE = 0
VERDICT_B = 1
VERDICT_A = 2

# -----------------------------------------------------------------------------
# Pair constants of the specification
# -----------------------------------------------------------------------------
# Reading-offset reset coefficients per edge type, 0.1 mW per tick of summed
# B - A with 8 fractional bits, the same on both rails
OFFS_RESET = {TYPE_LH: -268, TYPE_HL: 490}

# Look factors for looks beyond PAIRS, 4 fractional bits, entry 0 is 1.0
LOOK_FRAC = 4
LOOK = [16] + [23] * 15


def truncate(value):
    return max(-TRUNC_MAX, min(TRUNC_MAX, value >> TRUNC_SHIFT))


def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def to_signed8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


def bit_length(value):
    return abs(value).bit_length()


def sign_of(value):
    return (value > 0) - (value < 0)


def start_cmd(order=0, first=True):
    return CMD_START | (CMD_ORDER if order else 0) | (CMD_FIRST if first else 0)


def timed_cmd(cmd, cycle):
    return cmd | CMD_TIMED | (cycle << CMD_CYCLE_SHIFT)


# -----------------------------------------------------------------------------
# Lead-in generator, a 16-bit Fibonacci LFSR stepped 16 times per start
# -----------------------------------------------------------------------------
class Lfsr:
    def __init__(self):
        self.state = LFSR_SEED

    def draw(self, span):
        state = self.state
        for _ in range(16):
            bit = (state ^ (state >> 2) ^ (state >> 3) ^ (state >> 5)) & 1
            state = (state >> 1) | (bit << 15)
        self.state = state
        mask = (1 << (span.bit_length() - 1)) - 1
        return state & mask


# -----------------------------------------------------------------------------
# Case description
# -----------------------------------------------------------------------------
class Case:
    def __init__(self, name, rails=1, win_blk=0, settle=2, var_shift=2, k=0x30,
                 var_init=1 << 20, rej_limit=4, load_delta=5, bands=(10, 10),
                 states=(RAIL_REGULATE, RAIL_REGULATE), nactive=(6, 2), load_band=(1, 1),
                 vset=(800, 1000), contrast=0xFFFF, pair_limit=0xFFFF, offs_shift=2,
                 pairs=2):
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
        self.vset = list(vset)
        self.contrast = contrast
        self.pair_limit = pair_limit
        self.offs_shift = offs_shift
        self.pairs = pairs
        self.periods = []
        self.lfsr = Lfsr()

    @property
    def win(self):
        return 32 * (self.win_blk + 1)

    @property
    def body_periods(self):
        return 4 * (self.win + self.settle)

    def period(self, vin=(2000, 2000), iin=(1000, 1000), irail=(300, 100), vcyc=40,
               ev=EV_NONE, arg=0, cmd=CMD_NONE, count=1, side=(0, 0, 0)):
        self.periods.append(dict(count=count, vcyc=vcyc, vin=tuple(vin), iin=tuple(iin),
                                 irail=tuple(irail), ev=ev, arg=arg, cmd=cmd,
                                 side=tuple(side)))

    def expand(self):
        for record in self.periods:
            for _ in range(record["count"]):
                yield record


# -----------------------------------------------------------------------------
# Reference model, period by period
# -----------------------------------------------------------------------------
IDLE, MON, SETTLE, ACC = range(4)


def b_window(order, window):
    return window in ((0, 3) if order else (1, 2))


def offset_step(error, x, win_blk, shift):
    """Normalized sign step of one coefficient. The shift grows with the bit
    lengths of |x| - 1 (at least 8) and of WIN, so one step never removes
    more than 2^-shift of the coefficient's error."""
    if x == 0:
        return 0
    h = shift + max(bit_length(abs(x) - 1), 8) + bit_length(win_blk) - 2
    return sign_of(x) * (error >> h)


def reading_offset(coef, x, win_blk):
    return (coef * x * (win_blk + 1)) >> 2


def look_factor(pairs_done, pairs):
    """K multiplier of one look, 4 fractional bits."""
    base = max(pairs, 1)
    if pairs_done <= base:
        return LOOK[0]
    return LOOK[min(pairs_done - base, PAIRS_MAX_LOOK)]


def pooled_test(pool_sum, pool_n, k, look, vmax):
    """5 S^2 256 > n (K T)^2 Vmax / 256, kept in integers."""
    return 5 * pool_sum * pool_sum * (1 << (2 * K_FRAC)) * (1 << (2 * LOOK_FRAC)) > \
        pool_n * (k * look) ** 2 * vmax


def simulate(case):
    out = []
    seq, win, count = IDLE, 0, 0
    pend = busy = False
    lead = 0
    order = 0
    side = (0, 0, 0)
    flag = False
    hold = held = False
    rej = 0
    load = [0, 0]
    load_prev = [0, 0]
    contrast = [0, 0]
    prev_ok = False
    sums = [0, 0, 0, 0]
    window_flags = [False] * 4
    var = None
    var_d = None
    pool_sum = pool_n = 0
    pairs_done = 0
    pending = None
    groups = 0
    offs = [[OFFS_RESET[TYPE_LH], OFFS_RESET[TYPE_HL]] for _ in range(2)]
    if case.rails < 2:
        offs[1] = [0, 0]
    pair_c = pair_o = 0
    last_d = 0
    reg_start = [False, False]
    lfsr = Lfsr()
    states = case.states[:]
    nactive = case.nactive[:]
    band = case.load_band[:]
    vset = case.vset[:]
    rails = case.rails
    limit = case.load_delta * case.win
    two_w = 2 * case.win

    def close_window():
        over = any(abs(load[r] - load_prev[r]) > limit for r in range(rails))
        return flag or rej > case.rej_limit or (prev_ok and over)

    def regulating():
        return [states[r] == RAIL_REGULATE for r in range(rails)]

    def pool(dp_t):
        nonlocal pool_sum, pool_n
        if pool_n < POOL_MAX:
            pool_sum += dp_t
            pool_n += 1

    def variance_step(value, target):
        return value + ((target - value) >> case.var_shift)

    def complete_pair(first, dp_t, z_t, total):
        """Pair load test, offset learning, and for a clean pair the pool, both
        variances and the pooled test. Returns (pair flag, test ran, verdict)."""
        nonlocal var, var_d, pairs_done, pair_c, pair_o, last_d
        rail, kind = side[0], side[1]
        x = first["delta"] + side[2]
        coef = offs[rail][kind]
        offset = reading_offset(coef, x, case.win_blk)
        both = first["contrast"] + total
        pair_c = saturate(both, CONTRAST_BITS)
        pair_o = saturate(offset, CONTRAST_BITS)
        flagged = abs(both - offset) > two_w * case.pair_limit
        offs[rail][kind] = saturate(coef + offset_step(both - offset, x, case.win_blk,
                                                       case.offs_shift), OFFS_BITS)
        if flagged:
            return True, False, VERDICT_NONE

        v_now = case.var_init if var is None else var
        vd_now = case.var_init if var_d is None else var_d
        vmax = max(v_now, vd_now)
        pool(first["dp"])
        pool(dp_t)
        for z in (first["z"], z_t):
            v_now = variance_step(v_now, z * z)
        var = v_now
        last_d = max(-TRUNC_MAX, min(TRUNC_MAX, first["dp"] - dp_t))
        var_d = min((1 << VAR_BITS) - 1, variance_step(vd_now, (5 * last_d * last_d) >> 1))
        assert 0 <= var < (1 << VAR_BITS) and 0 <= var_d < (1 << VAR_BITS)
        pairs_done = min(pairs_done + 1, POOL_MAX)
        look = look_factor(pairs_done, case.pairs)
        code = VERDICT_NONE
        if pooled_test(pool_sum, pool_n, case.k, look, vmax):
            code = VERDICT_B if pool_sum < 0 else VERDICT_A if pool_sum > 0 else VERDICT_NONE
        return False, True, code

    def result(p):
        nonlocal pending
        w1, w2, w3, w4 = sums
        dp = (w1 + w4 - w2 - w3) if order else (w2 + w3 - w1 - w4)
        z = w1 - 3 * w2 + 3 * w3 - w4
        dp_t, z_t = truncate(dp), truncate(z)
        now = regulating()
        lost = any(reg_start[r] and not now[r] for r in range(rails))
        total = sum(contrast[r] * vset[r] for r in range(rails) if now[r])
        over = abs(total) > two_w * case.contrast
        flagged = any(window_flags) or lost or over or held
        code = VERDICT_NONE
        pair = pair_flag = False
        if not flagged and order == 0:
            pending = dict(dp=dp_t, z=z_t, contrast=saturate(total, CONTRAST_BITS), delta=side[2])
        elif not flagged and pending is not None:
            pair_flag, pair, code = complete_pair(pending, dp_t, z_t,
                                                  saturate(total, CONTRAST_BITS))
            pending = None
        assert -(1 << (SUM_BITS - 1)) <= pool_sum < (1 << (SUM_BITS - 1))
        v_out = case.var_init if var is None else var
        vd_out = case.var_init if var_d is None else var_d
        out.append(f"G {w1} {w2} {w3} {w4} {dp} {z}")
        out.append(f"V {p} {code} {int(flagged)} {int(pair)} {dp_t} {z_t} {v_out} "
                   f"{pool_sum} {pool_n} {groups} {saturate(total, CONTRAST_BITS)} "
                   f"{int(pair_flag)} {pair_c} {pair_o} {vd_out} {last_d} "
                   f"{offs[0][0]} {offs[0][1]} {offs[1][0]} {offs[1][1]}")
        return dp, z, code, pair_flag

    def window_start():
        nonlocal rej, load
        out.append(f"S {p}")
        rej, load = 0, [0, 0]

    results = []
    for p, record in enumerate(case.expand()):
        # Period boundary
        soft_before = seq != IDLE and any(states[r] == RAIL_SOFT_START for r in range(rails))
        standing = hold
        report = None
        ended = False
        begin = pend and lead == 0
        if pend and not begin:
            lead -= 1
        if begin:
            pend = False
            out.append(f"N {p} {order}")
            held = False
            if order:
                out.append(f"B {p}")
                held = standing
            seq, win, count = (ACC if case.settle == 0 else SETTLE), 0, 0
            prev_ok = False
            window_flags = [False] * 4
            sums = [0, 0, 0, 0]
            contrast = [0, 0]
            reg_start = regulating()
            flag = False
            if seq == ACC:
                window_start()
        elif seq == IDLE:
            seq, count, flag = MON, 0, False
            window_start()
        elif seq == MON:
            if count >= case.win - 1:
                closed = close_window()
                load_prev, prev_ok = load[:], True
                window_start()
                out.append(f"W {p} {int(closed)}")
                report = closed
                count, flag = 0, False
            else:
                count += 1
        elif seq == SETTLE:
            if count + 1 >= case.settle:
                seq, count = ACC, 0
                window_start()
            else:
                count += 1
        else:
            if count >= case.win - 1:
                closed = close_window()
                window_flags[win] = closed
                load_prev, prev_ok = load[:], True
                count, flag = 0, False
                if order and win == 2 or not order and win == 0:
                    out.append(f"B {p}")
                    held = held or standing
                report = closed
                if order and win in (0, 3) or not order and win == 2:
                    out.append(f"A {p}")
                if win == 3:
                    seq = MON
                    window_start()
                    out.append(f"W {p} {int(closed)}")
                    results.append(result(p))
                    busy = False
                    ended = True
                else:
                    win += 1
                    seq = ACC if case.settle == 0 else SETTLE
                    if seq == ACC:
                        window_start()
                    out.append(f"W {p} {int(closed)}")
            else:
                count += 1

        # Optimizer hold at the window report
        # The report lands 3 cycles into the period, before any event of the
        # period, so only a soft start carried over can hold the new window's flag.
        if report is not None:
            if report:
                hold = True
            elif not soft_before:
                hold = False

        # Samples and rail current
        in_window = seq in (MON, ACC)
        if seq == ACC:
            for n in range(2):
                sums[win] += record["vin"][n] * record["iin"][n]
            sign = 1 if b_window(order, win) else -1
            for r in range(rails):
                contrast[r] += sign * record["irail"][r]
        if in_window:
            for r in range(rails):
                load[r] += record["irail"][r]

        # Events
        ev, arg = record["ev"], record["arg"]
        cmd = record["cmd"] & 3
        cmd_cycle = COMMAND_CYCLE
        if record["cmd"] & CMD_TIMED:
            cmd_cycle = record["cmd"] >> CMD_CYCLE_SHIFT
        event = False
        if ev == EV_ERR:
            rail, verr = arg >> 8, to_signed8(arg)
            event = rail < rails and states[rail] == RAIL_REGULATE and abs(verr) > case.bands[rail]
        elif ev == EV_REJ:
            # One reject a cycle from cycle 100. The window is flagged from
            # the cycle in which the count first exceeds the limit.
            assert arg <= PERIOD_CYCLES - EVENT_CYCLE, "rejects past the period"
            if in_window:
                crossing = EVENT_CYCLE + case.rej_limit + 1 - rej
                if rej <= case.rej_limit < rej + arg:
                    assert crossing < PERIOD_CYCLES, "reject count crossing at a boundary"
                    assert not (cmd == CMD_ABORT and busy and cmd_cycle < crossing), \
                        "reject count crossing after an abort"
                    event = True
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
        elif ev == EV_VSET:
            rail, value = arg >> 10, arg & 0x3FF
            event = rail < rails and states[rail] == RAIL_REGULATE and vset[rail] != value
            vset[rail] = value
        soft = any(states[r] == RAIL_SOFT_START for r in range(rails))
        if seq != IDLE and (event or soft):
            flag = True
        if flag:
            hold = True

        # Commands
        # Events and commands of one period act alike in either order, except
        # an abort ahead of the group result or of a reject count crossing,
        # which the model does not cover.
        if record["cmd"] & CMD_TIMED:
            assert 0 < cmd_cycle < PERIOD_CYCLES, "command cycle outside the period"
            assert not (cmd == CMD_ABORT and ended and cmd_cycle <= VERDICT_LATENCY), \
                "abort ahead of the group result"
        if cmd == CMD_START and not busy:
            pend = busy = True
            order = 1 if record["cmd"] & CMD_ORDER else 0
            lead = lfsr.draw(case.win + case.settle)
            side = record["side"]
            if record["cmd"] & CMD_FIRST:
                groups = 1
                pool_sum = pool_n = pairs_done = 0
                pending = None
            else:
                groups = min(groups + 1, POOL_MAX)
        elif cmd == CMD_ABORT and busy:
            # The aborted window stays current, flag included, up to the next
            # boundary, which starts a monitor window.
            pend = busy = False
            seq, count, prev_ok = IDLE, 0, False
        elif cmd == CMD_VAR_LOAD:
            var = var_d = None
    return out, results


# -----------------------------------------------------------------------------
# Case file
# -----------------------------------------------------------------------------
def write_case(case, expected):
    path = os.path.join(CASE_DIR, case.name + ".txt")
    with open(path, "w") as handle:
        handle.write(f"cfg {case.rails} {case.win_blk} {case.settle} {case.var_shift} "
                     f"{case.k} {case.var_init} {case.rej_limit} {case.load_delta} "
                     f"{case.bands[0]} {case.bands[1]} {case.vset[0]} {case.vset[1]} "
                     f"{case.contrast} {case.pair_limit} {case.offs_shift} {case.pairs}\n")
        handle.write(f"init {case.states[0]} {case.states[1]} {case.nactive[0]} "
                     f"{case.nactive[1]} {case.load_band[0]} {case.load_band[1]}\n")
        for rec in case.periods:
            handle.write(f"p {rec['count']} {rec['vcyc']} {rec['vin'][0]} {rec['iin'][0]} "
                         f"{rec['vin'][1]} {rec['iin'][1]} {rec['irail'][0]} "
                         f"{rec['irail'][1]} {rec['ev']} {rec['arg']} {rec['cmd']} "
                         f"{rec['side'][0]} {rec['side'][1]} {rec['side'][2]}\n")
        for line in expected:
            handle.write(f"x {line}\n")
        handle.write("end\n")


# -----------------------------------------------------------------------------
# Stimulus helpers
# -----------------------------------------------------------------------------
def run_groups(case, groups, sample, events=None, lead=40, tail=40, vcyc=None,
               orders=None, firsts=None, irail=None, sides=None):
    """Issue back-to-back groups. Each group's start goes out in one period and
    the group begins after its lead-in, which the stimulus draws from its own
    copy of the LFSR. sample(g, t, n) gives (vin, iin) for sample n of period t
    counted from the group's first settle period (negative in the lead-in).
    events maps (g, window, offset) to (ev, arg), with window -1 giving an
    offset from the start period. irail(g, t) gives the rail currents, and
    sides[g] the (rail, edge type, summed B - A) that goes with the start."""
    events = events or {}
    rng = random.Random(len(case.name))
    case.period(count=lead)
    for g in range(groups):
        order = orders[g] if orders else 0
        first = firsts[g] if firsts else True
        lead_in = case.lfsr.draw(case.win + case.settle)
        span = 1 + lead_in + case.body_periods
        marks = {}
        for (group, window, offset), value in events.items():
            if group == g:
                q = offset if window < 0 else window_period(case, window, offset) + lead_in
                marks[q] = value
        for q in range(span):
            t = q - 1 - lead_in
            ev, arg = marks.get(q, (EV_NONE, 0))
            cmd = start_cmd(order, first) if q == 0 else CMD_NONE
            pairs = [sample(g, t, n) for n in range(2)]
            cycle = vcyc(g, t) if vcyc else rng.randrange(0, SAMPLE_SPACING)
            rails = irail(g, t) if irail else (300, 100)
            side = sides[g] if sides and q == 0 else (0, 0, 0)
            case.period(vin=(pairs[0][0], pairs[1][0]), iin=(pairs[0][1], pairs[1][1]),
                        irail=rails, vcyc=cycle, ev=ev, arg=arg, cmd=cmd, side=side)
    case.period(count=tail)


def window_period(case, window, offset):
    """Period index within a group, counted from its start period with no
    lead-in, of the given accumulated period of a window. Negative offsets
    reach its settle."""
    return 1 + window * (case.win + case.settle) + case.settle + offset


def window_of(case, t):
    return min(max(t, 0) // (case.win + case.settle), 3)


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def case_const():
    case = Case("pwrest_const", win_blk=0, settle=2, var_shift=2)
    edges = {0: 0, 1: SAMPLE_SPACING - 1}
    run_groups(case, 4, lambda g, t, n: (2500 + g, 1800 + 3 * g),
               vcyc=lambda g, t: edges.get(t % 3, 77))
    return case


def case_ramp():
    case = Case("pwrest_ramp", win_blk=1, settle=3, var_shift=1, var_init=12345)
    run_groups(case, 4, lambda g, t, n: (2400, 400 + 11 * max(t + 1, 0) + 5 * n + g),
               orders=[0, 1, 0, 1], firsts=[True, False, True, False])
    return case


def case_quad():
    case = Case("pwrest_quad", win_blk=0, settle=0, var_shift=3, var_init=500000)
    run_groups(case, 4,
               lambda g, t, n: (1500 + 4 * max(t + 1, 0), 1000 + 10 * max(t + 1, 0) + g),
               orders=[0, 1, 1, 0])
    return case


def case_noise():
    case = Case("pwrest_noise", win_blk=0, settle=2, var_shift=2, k=0x28, var_init=1 << 21)
    rng = random.Random(7)
    steps = [-3, -3, 2, 0, -3, 3, -1, 4, -3, 0]
    orders = [g % 2 for g in range(len(steps))]
    cache = {}

    def sample(g, t, n):
        if (g, t, n) not in cache:
            level = 2100 + (steps[g] if b_window(orders[g], window_of(case, t)) else 0)
            drift = (t * 7) // 64
            cache[(g, t, n)] = (2500 + rng.randint(-1, 1),
                                level + drift + round(rng.gauss(0.0, 3.0)))
        return cache[(g, t, n)]

    run_groups(case, len(steps), sample, orders=orders,
               firsts=[g % 2 == 0 for g in range(len(steps))])
    return case


def case_step():
    case = Case("pwrest_step", win_blk=1, settle=1, var_shift=0, k=0x10, var_init=1000)
    levels = [(3000, 2900, 2900, 3000), (2900, 3000, 3000, 2900), (4095, 0, 0, 4095),
              (0, 4095, 4095, 0), (0, 0, 4095, 0), (4095, 4095, 0, 4095),
              (1000, 1000, 1000, 1000), (1200, 1100, 1100, 1200)]

    def sample(g, t, n):
        return (4095, levels[g][window_of(case, t)])

    run_groups(case, len(levels), sample, orders=[g % 2 for g in range(len(levels))])
    return case


def case_mirror():
    """B-A-A-B order alone: B applied at the group start and again at W4, dP of
    the B windows W1 and W4, and a second pair after a flagged group."""
    case = Case("pwrest_mirror", win_blk=0, settle=3, var_shift=2, k=0x20, var_init=1 << 12)

    def sample(g, t, n):
        window = window_of(case, t)
        return (2000, 1500 - (6 if b_window(1, window) else 0) + window)

    events = {(2, 1, 4): (EV_SHOOT, 2)}
    run_groups(case, 4, sample, events=events, orders=[1, 1, 1, 1],
               firsts=[True, False, False, False])
    return case


def case_pool():
    """A shallow loss that one pair of groups misses and two pairs find, then
    a new decision that starts its pool again."""
    # Noise of 4.5 codes gives dP a sigma of 576 against a loss of 1024, so
    # every group alone misses and so does the first pair. V starts at 5 sigma^2.
    case = Case("pwrest_pool", win_blk=0, settle=2, var_shift=4, k=0x30, var_init=1658880)
    rng = random.Random(30)
    orders = [0, 1, 0, 1, 0, 1]
    firsts = [True, False, False, False, True, False]
    cache = {}

    def sample(g, t, n):
        if (g, t, n) not in cache:
            step = -1 if b_window(orders[g], window_of(case, t)) else 0
            cache[(g, t, n)] = (2048, 1400 + step + round(rng.gauss(0.0, 4.5)))
        return cache[(g, t, n)]

    run_groups(case, len(orders), sample, orders=orders, firsts=firsts)
    return case


def case_lock():
    """A bias locked to the window positions (a quadratic ramp and a level that
    follows the window index) biases each group of a pair the opposite way and
    cancels in the pooled sum."""
    case = Case("pwrest_lock", win_blk=0, settle=0, var_shift=2, k=0x30, var_init=1 << 10)
    orders = [0, 1, 0, 1]
    firsts = [True, False, True, False]

    def sample(g, t, n):
        u = max(t + 1, 0)
        return (2048, 1000 + (u * u) // 64)

    run_groups(case, len(orders), sample, orders=orders, firsts=firsts)
    return case


def case_lead():
    """Lead-in lengths drawn from the LFSR with a 6-bit mask, and an abort in
    the lead-in. The other cases draw with 5-, 6- and 10-bit masks."""
    case = Case("pwrest_lead", win_blk=0, settle=40, var_shift=1, var_init=4096)
    run_groups(case, 6, lambda g, t, n: (2000, 1000 + g), orders=[g % 2 for g in range(6)])
    # Abort while the lead-in runs, then one more group
    case.period(cmd=start_cmd(0, True))
    case.lfsr.draw(case.win + case.settle)
    case.period(cmd=CMD_ABORT)
    case.period(count=3)
    run_groups(case, 1, lambda g, t, n: (2000, 1100), lead=2)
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
        (EV_NACT, 5, 0, -2),
        (EV_NACT, 5, 1, -1),
        (EV_NACT, 5, 2, -2),
        (EV_NACT, 5, 3, -1),
        (EV_DT_WR, 2, 0, -1),
        (EV_DT_WR, 3, 1, -2),
        (EV_DT_WR, 4, 2, -1),
        (EV_DT_WR, 5, 3, -2),
        (EV_ERR, 12, 3, -1),
    ]
    quiet = [
        (EV_ERR, 10, 0, 3),
        (EV_ERR, -10 & 0xFF, 1, 3),
        (EV_REJ, 4, 2, 3),
        (EV_NACT, 6, 3, 3),
        (EV_REJ, 9, 1, -1),
    ]
    events = {}
    restore = {}
    g = 0
    for ev, arg, window, offset in sources:
        events[(g, window, offset)] = (ev, arg)
        if ev == EV_NACT and arg != 6:
            restore[g] = (EV_NACT, 6)
        if ev == EV_BAND:
            restore[g] = (EV_BAND, 1)
        if ev == EV_STATE:
            restore[g] = (EV_STATE, RAIL_REGULATE)
        g += 1
    # Put back what the group changed in the start period of the next group
    for group, value in restore.items():
        events[(group + 1, -1, 0)] = value

    # The last source leaves the optimizer's hold standing into the next
    # group, so a spacer group with no event runs ahead of the quiet ones.
    case.spacers = [g]
    g += 1
    for ev, arg, window, offset in quiet:
        events[(g, window, offset)] = (ev, arg)
        g += 1
    case.quiet = list(range(g - len(quiet), g))

    # Rail held in soft start through one group, then regulating again
    events[(g, 0, -2)] = (EV_STATE, RAIL_SOFT_START)
    events[(g + 1, -1, 0)] = (EV_STATE, RAIL_REGULATE)
    case.spacers.append(g + 1)
    g += 2

    # Load step between W2 and W3, exactly the limit and just above it
    load_groups = {g: 5, g + 1: 6}
    case.load_groups = [g, g + 1]
    g += 2

    def irail(grp, t):
        step = load_groups.get(grp, 0) if window_of(case, t) >= 2 and t >= 0 else 0
        return (300 + step, 100)

    run_groups(case, g, lambda grp, t, n: (2400 + n, 1500 + (grp % 5)), events=events,
               irail=irail)
    return case


def case_contrast():
    """Load contrast against its limit: a load that turns round inside the
    group, a linear ramp that cancels, both rails just under a per-rail limit
    with the same sign, one rail over it, and one rail under it."""
    case = Case("pwrest_contrast", rails=2, win_blk=0, settle=2, var_shift=2, load_delta=40,
                vset=(600, 1000), contrast=1050)
    span = case.win + case.settle
    shapes = ["turn", "ramp", "flat", "both_under", "one_over", "one_under"]

    # A step of one code on a rail gives a contrast of VSET per period, 600
    # and 1000 against a limit of 1050: each rail alone is under it.
    def irail(g, t):
        shape = shapes[g]
        u = max(t, 0)
        bump = 1 if t >= 0 and b_window(g % 2, window_of(case, t)) else 0
        if shape == "turn":
            return (300 + (u if u < 2 * span else 4 * span - u) // 8, 100)
        if shape == "ramp":
            return (300 + u // 8, 100)
        if shape == "both_under":
            return (300 + bump, 100 + bump)
        if shape == "one_over":
            return (300 + 2 * bump, 100)
        if shape == "one_under":
            return (300, 100 + bump)
        return (300, 100)

    run_groups(case, len(shapes), lambda g, t, n: (2000, 1200), irail=irail,
               orders=[g % 2 for g in range(len(shapes))])
    return case


def case_rails():
    case = Case("pwrest_rails", rails=2, win_blk=0, settle=1, var_shift=2,
                states=(RAIL_REGULATE, RAIL_OFF), bands=(10, 6))
    events = {}
    # Rail 1 off: an out-of-band error there adds no flag
    events[(0, 1, 4)] = (EV_ERR, (1 << 8) | 40)
    # Rail 1 enabled into soft start, then regulating: both groups flagged
    events[(1, 2, 2)] = (EV_STATE, 4 + RAIL_SOFT_START)
    events[(2, -1, 0)] = (EV_STATE, 4 + RAIL_REGULATE)
    # Rail 1 regulating: its own band applies
    events[(3, 0, 6)] = (EV_ERR, (1 << 8) | 6)
    events[(4, 3, 6)] = (EV_ERR, (1 << 8) | 7)
    events[(5, 1, 2)] = (EV_NACT, (1 << 3) | 1)
    events[(6, 2, 2)] = (EV_BAND, (1 << 2) | 3)
    # Rail 1 disabled in a settle period: flagged by the state change and by
    # the rail that regulated at the start and not at the end
    events[(7, 2, -1)] = (EV_STATE, 4 + RAIL_OFF)
    events[(8, -1, 0)] = (EV_STATE, 4 + RAIL_REGULATE)
    run_groups(case, 10, lambda g, t, n: (2000, 1700 + g), events=events)
    return case


def case_abort():
    case = Case("pwrest_abort", win_blk=0, settle=3, var_shift=1, var_init=4096)
    aborts = [
        (0, -3),            # W1 settle
        (0, 10),            # W1
        (1, -1),            # W2 settle
        (1, 0),             # W2
        (2, 31),            # W3, last period
        (3, 20),            # W4
    ]

    def sample(g, t, n):
        return (3000, 1200 - (4 if window_of(case, t) in (1, 2) else 0) + n)

    case.period(count=20)
    rng = random.Random(11)
    for g in range(9):
        lead_in = case.lfsr.draw(case.win + case.settle)
        span = 1 + lead_in + case.body_periods
        stop = span
        marks = {}
        if g < len(aborts):
            q = window_period(case, *aborts[g]) + lead_in
            marks[q] = CMD_ABORT
            stop = q + 1
        if g == 6:
            # A start while busy is ignored and draws no lead-in
            marks[window_period(case, 1, 5) + lead_in] = start_cmd(0, False)
        if g == 7:
            marks[window_period(case, 2, 5) + lead_in] = CMD_VAR_LOAD
        for q in range(stop):
            t = q - 1 - lead_in
            cmd = start_cmd(g % 2, g != 8) if q == 0 else marks.get(q, CMD_NONE)
            pair = [sample(g, t, n) for n in range(2)]
            case.period(vin=(pair[0][0], pair[1][0]), iin=(pair[0][1], pair[1][1]),
                        vcyc=rng.randrange(0, SAMPLE_SPACING), cmd=cmd)
    case.period(count=40)
    return case


def case_abort_hold():
    """Hold across an abort. An event in the abort cycle, or between the
    abort and the next boundary, flags the aborted window, and a window
    report in flight at the abort is still made. A reject count that crosses
    the limit ahead of the abort sets the hold although the aborted window is
    never reported. Each time the order-1 group started after the abort finds
    the hold standing at its first boundary and is flagged with four clean
    windows. A plain abort, with no event, leaves no hold."""
    case = Case("pwrest_abort_hold", win_blk=0, settle=2, var_shift=1, var_init=4096)
    # Abort point, abort cycle, event at cycle 100, and the load step of W2
    scenarios = [
        ((1, 10), COMMAND_CYCLE, EV_NONE, 0, 0),
        ((1, 10), EVENT_CYCLE, EV_BAND, 2, 0),
        ((2, 5), EVENT_CYCLE - 40, EV_SHOOT, 3, 0),
        ((2, -case.settle), 1, EV_NONE, 0, 6),
        ((2, -case.settle), 2, EV_NONE, 0, 6),
        ((1, 10), COMMAND_CYCLE, EV_REJ, case.rej_limit + 1, 0),
    ]
    rng = random.Random(23)

    def group(order, stop=None, cycle=COMMAND_CYCLE, ev=EV_NONE, arg=0, step=0):
        lead_in = case.lfsr.draw(case.win + case.settle)
        span = 1 + lead_in + case.body_periods
        if stop is not None:
            span = window_period(case, *stop) + lead_in + 1
        for q in range(span):
            t = q - 1 - lead_in
            cmd, event = CMD_NONE, (EV_NONE, 0)
            if q == 0:
                cmd = start_cmd(order, True)
            elif stop is not None and q == span - 1:
                cmd, event = timed_cmd(CMD_ABORT, cycle), (ev, arg)
            load = 300 + (step if t >= 0 and window_of(case, t) == 1 else 0)
            case.period(vin=(3000, 3000), iin=(1200, 1201), irail=(load, 100),
                        vcyc=rng.randrange(0, SAMPLE_SPACING), ev=event[0], arg=event[1],
                        cmd=cmd)

    case.period(count=40)
    for stop, cycle, ev, arg, step in scenarios:
        group(0, stop, cycle, ev, arg, step)
        group(1)
        case.period(count=40)
    return case


def case_long():
    case = Case("pwrest_long", win_blk=31, settle=0, var_shift=4, k=0x30,
                var_init=0xFFFFFFFF, load_delta=0)
    case.period(count=8)
    case.period(cmd=start_cmd(1, True))
    lead_in = case.lfsr.draw(case.win + case.settle)
    case.period(count=lead_in)
    levels = [(4095, 4090), (4095, 4095), (4095, 4095), (4095, 4090)]
    for window in range(4):
        vin, iin = levels[window]
        case.period(vin=(vin, vin), iin=(iin, iin), vcyc=0, count=case.win // 2)
        case.period(vin=(vin, vin), iin=(iin, iin), vcyc=SAMPLE_SPACING - 1,
                    count=case.win // 2)
    case.period(count=1100)
    return case


def b_position(case, order, t):
    """Index of period t among the accumulated B periods of a group, or -1."""
    slot = case.win + case.settle
    window, u = t // slot, t % slot - case.settle
    if t < 0 or window > 3 or u < 0 or not b_window(order, window):
        return -1
    return (0 if window == min(w for w in range(4) if b_window(order, w)) else case.win) + u


def b_share(case, order, t, total):
    """Part of a rail-current contrast of total codes carried by period t, so
    that the B periods of the group add up to it exactly."""
    index = b_position(case, order, t)
    if index < 0:
        return 0
    return total // (2 * case.win) + (1 if index < total % (2 * case.win) else 0)


def case_pair():
    """Pair load test on C1 + C2 with no reading offset: a clean pair, a pair
    whose groups each pass the group limit and together fail the pair limit,
    its rerun, a toggle that cancels, a flagged group inside a pair, the
    limit exactly and one code above it, a negative sum, and an order-1
    group with no order-0 group before it."""
    case = Case("pwrest_pair", win_blk=0, settle=2, var_shift=2, k=0x30, var_init=1 << 16,
                load_delta=1023, contrast=3000, pair_limit=1000)
    plan = [
        (1, True, 0), (0, False, 0), (1, False, 0),
        (0, True, 64), (1, False, 64), (0, False, 0), (1, False, 0),
        (0, False, 64), (1, False, -64),
        (0, True, 40), (1, False, 0), (1, False, 40),
        (0, True, 41), (1, False, 40),
        (0, False, -120), (1, False, -120),
        (0, False, 250), (0, False, 0), (1, False, 0),
    ]
    orders = [order for order, _, _ in plan]
    firsts = [first for _, first, _ in plan]
    rng = random.Random(41)
    cache = {}

    def sample(g, t, n):
        if (g, t, n) not in cache:
            step = -2 if b_window(orders[g], window_of(case, t)) else 0
            cache[(g, t, n)] = (2048, 1400 + step + round(rng.gauss(0.0, 2.0)))
        return cache[(g, t, n)]

    def irail(g, t):
        return (300 + b_share(case, orders[g], t, plan[g][2]), 100)

    events = {(10, 1, 5): (EV_SHOOT, 1)}
    run_groups(case, len(plan), sample, events=events, orders=orders, firsts=firsts,
               irail=irail)
    return case


# Reading offsets of the offset case, 0.1 mW per tick with 8 fractional bits,
# placed away from the reset coefficients on either side and of either sign
OFFSET_TRUE = {(0, TYPE_LH): OFFS_RESET[TYPE_LH] - 600, (0, TYPE_HL): OFFS_RESET[TYPE_HL] + 900,
               (1, TYPE_LH): OFFS_RESET[TYPE_LH] + 500, (1, TYPE_HL): -OFFS_RESET[TYPE_HL] // 4}
OFFSET_BAND = OFFS_RESET[TYPE_LH] // 2


def case_offset():
    """Reading-offset learning from the reset coefficients on both rails and
    edge types: the first pairs fail the pair limit and still teach, later
    ones pass. A band change flags one group, so its pair teaches nothing,
    and learning then goes on from the kept coefficient towards the offset of
    the new band. A flagged second group is rerun and the pair learns from
    the rerun."""
    case = Case("pwrest_offset", rails=2, win_blk=0, settle=2, var_shift=2, k=0x30,
                var_init=1 << 18, load_delta=1023, nactive=(4, 2), pair_limit=300,
                offs_shift=1)
    two_w = 2 * case.win
    plan = []
    for delta in (-128, -128, 128, -256, -64, 256, -128, 64):
        plan.append((0, TYPE_LH, delta, OFFSET_TRUE[(0, TYPE_LH)]))
    for delta in (-128, 256, -256, 128):
        plan.append((0, TYPE_HL, delta, OFFSET_TRUE[(0, TYPE_HL)]))
    for delta in (-64, 128, -128, 64):
        plan.append((1, TYPE_LH, delta, OFFSET_TRUE[(1, TYPE_LH)]))
    for delta in (64, -128, 128, -64):
        plan.append((1, TYPE_HL, delta, OFFSET_TRUE[(1, TYPE_HL)]))
    band_pair = len(plan)
    for delta in (-128, -128, 256, -256, 128, -128):
        plan.append((0, TYPE_LH, delta, OFFSET_BAND))
    rerun_pair = len(plan) - 2

    sides, orders, firsts, codes = [], [], [], []
    for number, (rail, kind, delta, coef) in enumerate(plan):
        total = round(two_w * coef * delta / (256 * case.vset[rail]))
        repeats = (0, 1, 1) if number == rerun_pair else (0, 1)
        for position, order in enumerate(repeats):
            sides.append((rail, kind, delta))
            orders.append(order)
            firsts.append(position == 0)
            codes.append((rail, total))

    def irail(g, t):
        rail, total = codes[g]
        share = b_share(case, orders[g], t, total)
        return (300 + share, 100) if rail == 0 else (300, 100 + share)

    events = {(2 * band_pair, 2, 3): (EV_BAND, 2),
              (2 * rerun_pair + 1, 1, 6): (EV_DT_WR, 3)}
    run_groups(case, len(orders), lambda g, t, n: (2000, 1300 + g % 3), events=events,
               orders=orders, firsts=firsts, irail=irail, sides=sides)
    case.band_group = 2 * band_pair
    return case


def case_vard():
    """Pair variance V_D from D = dP1 - dP2: a pair whose groups disagree
    raises V_D and holds back the test of the next pair that V alone would
    pass, a PE_VAR_INIT reload resets both variances, and a pair of opposite
    full-scale groups saturates D."""
    case = Case("pwrest_vard", win_blk=1, settle=1, var_shift=1, k=0x30, var_init=1 << 20)
    steps = [(-1, -1), (-3, 1), (-1, -1), (-1, -1), (None, None), (-1, -1)]
    orders, levels = [], []
    for pair in steps:
        for order, step in enumerate(pair):
            orders.append(order)
            levels.append(step)

    def sample(g, t, n):
        in_b = b_window(orders[g], window_of(case, t))
        if levels[g] is None:
            high = in_b != (orders[g] == 1)
            return (4095, 4095 if high else 0)
        return (2000, 1000 + (levels[g] if in_b else 0))

    firsts = [order == 0 for order in orders]
    run_groups(case, 6, sample, orders=orders[:6], firsts=firsts[:6])
    case.period(cmd=CMD_VAR_LOAD)
    case.period(count=3)
    run_groups(case, 6, lambda g, t, n: sample(g + 6, t, n), orders=orders[6:],
               firsts=firsts[6:], lead=2)
    return case


def case_look():
    """Looks beyond PAIRS in one decision: a steady shallow step that plain K
    would pass at the third pair is held back by the look factor."""
    case = Case("pwrest_look", win_blk=0, settle=0, var_shift=15, k=0x30, pairs=2)
    # dP of each group is vin / 2 for a one-code step, so set V so that X^2
    # lies between the plain and the raised threshold of the third look
    dp = 1000
    raised = min(1.5, LOOK[1] * LOOK[1] / 256.0)
    ratio = 0.3 * (1.0 + raised) / 2.0
    case.var_init = int(dp * dp / ratio)
    orders = [g % 2 for g in range(16)]
    run_groups(case, 16, lambda g, t, n: (2000, 1000 - (1 if b_window(orders[g],
                                                                      window_of(case, t)) else 0)),
               orders=orders, firsts=[g == 0 for g in range(16)])
    return case


def case_vset():
    """Set-point changes: a change of a regulating rail's code flags the group
    in W1's settle, in the last period of W4 and in a later settle. A rewrite
    of the same code and a change on a rail that is off flag nothing. A change
    in the lead-in, like one in the last period of the previous group's W4,
    flags no window but leaves the optimizer's hold standing at the group's B
    boundary, so the group is flagged. The contrast takes the codes of the
    boundary that ends W4."""
    case = Case("pwrest_vset", rails=2, win_blk=0, settle=2, var_shift=2,
                states=(RAIL_REGULATE, RAIL_OFF), load_delta=1023)
    events = {
        (0, 0, -2): (EV_VSET, 810),
        (1, 3, 31): (EV_VSET, 800),
        (8, 1, 4): (EV_VSET, 800),
        (3, 1, 4): (EV_VSET, (1 << 10) | 900),
        (4, -1, 0): (EV_VSET, 790),
        (5, 1, -1): (EV_VSET, 800),
        (6, -1, 0): (EV_STATE, 4 + RAIL_REGULATE),
        (7, 2, 9): (EV_VSET, (1 << 10) | 950),
        (9, 3, 20): (EV_VSET, (1 << 10) | 960),
    }
    orders = [g % 2 for g in range(10)]

    def irail(g, t):
        share = b_share(case, orders[g], t, 8)
        return (300 + share, 100 + share)

    run_groups(case, 10, lambda g, t, n: (2000, 1500 + g), events=events, orders=orders,
               irail=irail)
    return case


CASES = [case_const, case_ramp, case_quad, case_noise, case_step, case_mirror, case_pool,
         case_lock, case_lead, case_flags, case_contrast, case_rails, case_abort, case_long,
         case_pair, case_offset, case_vard, case_look, case_vset, case_abort_hold]


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def group_windows(expected):
    """Window reports of every group, in group order."""
    groups, current = [], None
    for line in expected:
        field = line.split()
        if field[0] == "N":
            current = []
        elif field[0] == "W" and current is not None:
            current.append(field[2])
        elif field[0] == "V":
            groups.append(current)
            current = None
    return groups


def check_case(case, results, expected):
    verdicts = [line.split() for line in expected if line.startswith("V ")]
    windows = group_windows(expected)
    if case.name == "pwrest_ramp":
        assert results and all(dp == 0 for dp, _, _, _ in results), "ramp: dP not zero"
    if case.name == "pwrest_quad":
        assert results and all(z == 0 for _, z, _, _ in results), "quadratic: Z not zero"
    if case.name == "pwrest_lock":
        dps = [dp for dp, _, _, _ in results]
        assert all(dp != 0 for dp in dps), "lock: no bias"
        assert dps[0] == -dps[1] and dps[2] == -dps[3], "lock: bias does not cancel"
        assert all(v[2] == "0" for v in verdicts), "lock: a verdict on a locked bias"
    if case.name == "pwrest_pool":
        codes = [int(v[2]) for v in verdicts]
        single = [5 * int(v[5]) ** 2 * 256 > case.k * case.k * int(v[7]) for v in verdicts[:4]]
        assert not any(single), "pool: a single group would pass"
        assert codes[1] == VERDICT_NONE and codes[3] == VERDICT_B, "pool: not shallow"
        assert verdicts[4][8:10] == ["0", "0"] and verdicts[4][10] == "1", "pool: not cleared"
        assert int(verdicts[5][8]) == int(verdicts[4][5]) + int(verdicts[5][5]), \
            "pool: pair not summed"
    if case.name == "pwrest_flags":
        flags = [v[3] for v in verdicts]
        for g in case.spacers:
            assert flags[g] == "1" and windows[g] == ["0"] * 4, f"flags: spacer {g} not held"
        for g in case.quiet:
            assert flags[g] == "0", f"flags: quiet group {g} flagged"
        assert [flags[g] for g in case.load_groups] == ["0", "1"], "flags: load limit"
    if case.name == "pwrest_contrast":
        flags = [v[3] for v in verdicts]
        assert flags == ["1", "0", "0", "1", "1", "0"], f"contrast: flags {flags}"
    if case.name == "pwrest_pair":
        pair_flags = [i for i, v in enumerate(verdicts) if v[12] == "1"]
        tests = [i for i, v in enumerate(verdicts) if v[4] == "1"]
        group_flags = [i for i, v in enumerate(verdicts) if v[3] == "1"]
        assert pair_flags == [4, 13, 15], f"pair: pair flags {pair_flags}"
        assert tests == [2, 6, 8, 11, 18], f"pair: tests {tests}"
        assert group_flags == [10, 16], f"pair: group flags {group_flags}"
        for i in pair_flags:
            assert verdicts[i][7:10] == verdicts[i - 1][7:10], "pair: flagged pair changed S, n or V"
    if case.name == "pwrest_offset":
        first = [int(v[17]) for v in verdicts[:16]]
        flags = [v[12] for v in verdicts[:16] if v[12] == "1"]
        assert flags and first[-1] != OFFS_RESET[TYPE_LH], "offset: no learning from reset"
        assert abs(first[-1] - OFFSET_TRUE[(0, TYPE_LH)]) < \
            abs(OFFS_RESET[TYPE_LH] - OFFSET_TRUE[(0, TYPE_LH)]), "offset: not converging"
        assert verdicts[case.band_group + 1][17] == verdicts[case.band_group - 1][17], \
            "offset: a flagged group taught"
    if case.name == "pwrest_vard":
        codes = [int(v[2]) for v in verdicts]
        assert codes[1] == VERDICT_B and codes[5] == VERDICT_NONE and codes[7] == VERDICT_B, \
            f"vard: verdicts {codes}"
        plain = pooled_test(int(verdicts[5][8]), 2, case.k, LOOK[0], int(verdicts[3][7]))
        assert plain, "vard: V alone would hold the pair back too"
    if case.name == "pwrest_look":
        codes = [int(v[2]) for v in verdicts if v[4] == "1"]
        third = verdicts[5]
        plain = pooled_test(int(third[8]), int(third[9]), case.k, LOOK[0], int(verdicts[3][7]))
        assert codes[:3] == [VERDICT_NONE] * 3 and plain, f"look: verdicts {codes}"
    if case.name == "pwrest_vset":
        flags = [v[3] for v in verdicts]
        assert flags == ["1", "1", "1", "0", "1", "1", "1", "1", "0", "1"], f"vset: flags {flags}"
        for g in (2, 4, 6):
            assert windows[g] == ["0"] * 4, f"vset: group {g} flagged by a window"
    if case.name == "pwrest_abort_hold":
        flags = [v[3] for v in verdicts]
        reports = [line.split()[2] for line in expected if line.startswith("W ")]
        assert flags == ["0", "1", "1", "1", "1", "1"], f"abort hold: flags {flags}"
        assert all(w == ["0"] * 4 for w in windows), "abort hold: a group flagged by a window"
        assert reports.count("1") == 2, "abort hold: reports in flight not flagged"


def main():
    os.makedirs(CASE_DIR, exist_ok=True)
    for build in CASES:
        case = build()
        expected, results = simulate(case)
        check_case(case, results, expected)
        write_case(case, expected)
        verdicts = sum(1 for line in expected if line.startswith("V "))
        print(f"{case.name}: {sum(r['count'] for r in case.periods)} periods, "
              f"{verdicts} group results")
    return 0


if __name__ == "__main__":
    sys.exit(main())
