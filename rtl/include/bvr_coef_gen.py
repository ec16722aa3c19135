#!/usr/bin/env python3
# =============================================================================
# bvr_coef_gen.py : designs and writes the compensator reset banks
# =============================================================================
# Usage: python3 rtl/include/bvr_coef_gen.py > rtl/include/bvr_coef_reset.vh
# The design report goes to standard error.

import sys

import numpy as np
from scipy.linalg import expm

# -----------------------------------------------------------------------------
# Plant and time base
# -----------------------------------------------------------------------------
VIN         = 5.0
VOUT        = 0.8
L_PHASE     = 150e-9
C_OUT       = 1.5e-3
ESR         = 0.1e-3
T_CLK       = 1.0 / 320e6
PERIOD_CYC  = 320
TICKS       = 10240
DT_TICKS    = 205
ERR_ADV     = 48
ADC_CYC     = 16
FE_CYC      = 2
COMP_CYC    = 5
LATCH_CYC   = 5
MIN_PULSE   = 32
ERR_LSB     = 2e-3
ERR_SCALE   = 16
UMIN        = 64
UMAX        = 8192
U_PER_TICK  = 256.0
COEF_MAX    = 32767
SHIFT_MAX   = 5

# Design targets. Soft start runs the bank at an eighth of its gain, so the
# loop must also be stable 18 dB below its design gain, and its integrator
# must follow the 1 mV per period ramp within RAMP_LAG_MAX error codes.
PM_MIN       = 50.0
GM_MIN       = 6.0
GR_MIN       = 24.0
STEP_MAX     = 24e-3
QUIET_SPAN   = 1.1
SOFT_GAIN    = 1.0 / 8.0
RAMP_TICKS   = TICKS / VIN * 1e-3
RAMP_LAG_MAX = 20.0

# Restart after an OV crowbar and discharge: the output starts RESTART_DIP
# below a set-point code of 0 with no load. The six-phase build tests it, and
# its bank may overshoot the set point by at most RESTART_OVER_MAX on the
# phase model, which the earlier single bank (129 mV there) passed with.
RESTART_DIP      = 46e-3
RESTART_OVER_MAX = 129e-3
RESTART_PERIODS  = 120

# Restart after an OV crowbar: when the gates turn off, the current that the
# crowbar built returns through the body diodes and leaves the output below
# 0 V (147 mV on the two-phase rail of the 4+2 build after an OV from 1.2 V).
# Soft start then ramps from a code of 0, which cannot follow the output below
# ground. On a rising ramp OV needs the output above the target or a full-scale
# error, so the overshoot must stay inside the error window above the code.
CROWBAR_DIP     = 150e-3
OV_THR_CODES    = 50
ERR_FULL        = 127
CROWBAR_PERIODS = 120

# Candidate grid: pole radius, and zero frequencies as fractions of crossover
POLE_RADIUS  = (0.3, 0.9)
ZERO_LOW     = (0.08, 0.12, 0.16, 0.2, 0.25, 0.3, 0.4)
ZERO_HIGH    = (0.16, 0.2, 0.25, 0.3, 0.4, 0.5, 0.7, 1.0, 1.4)

# Rails: name, full phase count, crossover candidates, load step, and the
# restart checks applied in the selection. The six-phase bank was chosen on the
# earlier restart check and is reported against the crowbar restart.
RAILS = (
    ("6P", 6, (110e3, 125e3, 140e3), (20.0, 50.0), True, False),
    ("4P", 4, (70e3, 85e3, 100e3, 115e3), (10.0, 30.0), False, True),
    ("2P", 2, (40e3, 55e3, 70e3), (5.0, 15.0), False, True),
)

FIELDS = ("B0", "B1", "B2", "A1", "A2", "A3", "SHIFT")


# -----------------------------------------------------------------------------
# Loop model of one rail
# -----------------------------------------------------------------------------
class Rail:
    """Sampled loop of a rail with one error sample per phase slot.

    A duty change moves the trailing high-side edge of the phase that latches
    it next, so the plant sees one volt-second impulse per sample, delayed
    from the request by the sample advance, DT_LH and the pulse itself.
    """

    def __init__(self, phases):
        self.phases = phases
        self.t_sample = T_CLK * PERIOD_CYC / phases
        self.delay = (ERR_ADV + DT_TICKS / 32.0 + VOUT / VIN * PERIOD_CYC) * T_CLK
        l_eff = L_PHASE / phases
        a_c = np.array([[-ESR / l_eff, -1.0 / l_eff], [1.0 / C_OUT, 0.0]])
        b_c = np.array([1.0 / l_eff, 0.0])
        self.c_c = np.array([ESR, 1.0])
        self.phi = expm(a_c * self.t_sample)
        self.m_delay = int(self.delay // self.t_sample)
        f_delay = self.delay - self.m_delay * self.t_sample
        self.b_d = expm(a_c * (self.t_sample - f_delay)) @ b_c
        nyquist = 0.5 / self.t_sample
        self.freq = np.logspace(3.0, np.log10(0.999 * nyquist), 800)
        self.omega = 2 * np.pi * self.freq * self.t_sample
        self.zinv = np.exp(-1j * self.omega)
        self.plant = self.plant_at(self.omega)

    def plant_at(self, omega):
        """Error units per u unit, modified z-transform of the impulse."""
        area = VIN / TICKS * self.t_sample
        result = np.empty(len(omega), dtype=complex)
        for k, w in enumerate(omega):
            z = np.exp(1j * w)
            state = np.linalg.solve(np.eye(2) - self.phi / z, self.b_d)
            result[k] = z ** (-(self.m_delay + 1)) * (self.c_c @ state)
        return result * area / U_PER_TICK * (ERR_SCALE / ERR_LSB)

    def margins(self, bank):
        """Crossover, phase margin, gain margin and gain-reduction margin."""
        b, a = float_bank(bank)
        loop = controller(b, a, self.zinv) * self.plant
        mag = np.abs(loop)
        phase = np.unwrap(np.angle(loop))
        phase -= 2 * np.pi * np.round((phase[0] + np.pi / 2) / (2 * np.pi))
        cross = np.where((mag[:-1] >= 1) & (mag[1:] < 1))[0]
        if len(cross) != 1:
            return None
        i = cross[0]
        index = np.arange(len(phase) - 1)
        down = (phase[:-1] > -np.pi) & (phase[1:] <= -np.pi)
        up = (phase[:-1] <= -np.pi) & (phase[1:] > -np.pi)
        above = np.where(down & (index > i))[0]
        below = np.where((down | up) & (index < i))[0]
        gm = -20 * np.log10(mag[above[0]] if len(above) else mag[-1])
        gr = 20 * np.log10(mag[below].min()) if len(below) else np.inf
        return self.freq[i], 180 + np.degrees(phase[i]), gm, gr


def float_bank(bank):
    scale = 2.0 ** bank[6]
    return -np.array(bank[0:3], dtype=float) / scale, np.array(bank[3:6], dtype=float) / scale


def controller(b, a, zinv):
    return (b[0] + b[1] * zinv + b[2] * zinv ** 2) / (1.0 - a[0] * zinv - a[1] * zinv ** 2
                                                       - a[2] * zinv ** 3)


def ticks_per_code(bank):
    """Duty move for one error code: at once, at the Nyquist rate, and per
    sample from the integrator."""
    b, a = float_bank(bank)
    unit = ERR_SCALE / U_PER_TICK
    nyquist = abs(controller(b, a, np.array([-1.0]))[0])
    integral = abs(b.sum()) / abs(1.0 - (a[0] - 1.0) + a[2])
    return abs(b[0]) * unit, nyquist * unit, integral * unit


def ramp_lag(phases, bank):
    """Error codes left behind the soft-start ramp at the soft-start gain."""
    return RAMP_TICKS / (phases * SOFT_GAIN * ticks_per_code(bank)[2])


# -----------------------------------------------------------------------------
# Candidate banks
# -----------------------------------------------------------------------------
def candidates(rail, crossovers):
    """Integrator times a pole pair on the 2^-SHIFT grid, two real zeros."""
    found = []
    for shift in range(1, SHIFT_MAX + 1):
        q = 2 ** shift
        for si in range(-2 * q, 2 * q + 1):
            for ri in range(-q + 1, q):
                s, r = si / q, ri / q
                radius = np.max(np.abs(np.roots([1, -s, r])))
                if not POLE_RADIUS[0] <= radius <= POLE_RADIUS[1]:
                    continue
                a = np.array([1 + s, -(s + r), r])
                a_int = np.round(a * q).astype(int)
                for fc in crossovers:
                    wc = np.array([2 * np.pi * fc * rail.t_sample])
                    plant_c = rail.plant_at(wc)[0]
                    for low in ZERO_LOW:
                        for high in ZERO_HIGH:
                            if high < low:
                                continue
                            z1 = np.exp(-2 * np.pi * low * fc * rail.t_sample)
                            z2 = np.exp(-2 * np.pi * high * fc * rail.t_sample)
                            shape = np.array([1.0, -(z1 + z2), z1 * z2])
                            gain = 1.0 / abs(controller(shape, a, np.exp(-1j * wc))[0] * plant_c)
                            b_int = -np.round(shape * gain * q).astype(int)
                            if np.max(np.abs(b_int)) > COEF_MAX:
                                continue
                            bank = (*b_int.tolist(), *a_int.tolist(), shift)
                            result = rail.margins(bank)
                            if result is None:
                                continue
                            if result[1] < PM_MIN or result[2] < GM_MIN or result[3] < GR_MIN:
                                continue
                            found.append((bank, result))
    return found


# -----------------------------------------------------------------------------
# Switched rail, phases averaged over each clock cycle
# -----------------------------------------------------------------------------
def rail_timing(phases):
    offsets = [int(round(k * TICKS / phases)) for k in range(phases)]
    starts = [offset // 32 for offset in offsets]
    slot_of_request = {(start - ERR_ADV) % PERIOD_CYC: k for k, start in enumerate(starts)}
    return offsets, starts, slot_of_request


READY_CYC = ADC_CYC + FE_CYC + COMP_CYC
DUTY_MAX = TICKS - 2 * DT_TICKS - (32 + MIN_PULSE)


def comp_update(coef, shift, e, errors, outputs):
    total = int(coef[0] * e + coef[1] * errors[0] + coef[2] * errors[1]
                + coef[3] * outputs[0] + coef[4] * outputs[1] + coef[5] * outputs[2])
    return min(max(total >> shift, UMIN * 256), UMAX * 256)


def switch_phases(c, duty, offsets, starts, hs_begin, hs_end, current, v_out):
    """Latches each phase's pulse and steps its inductor over clock cycle c."""
    for k in range(len(current)):
        if (c + LATCH_CYC - starts[k]) % PERIOD_CYC == 0:
            d = min(max(duty, 32 + MIN_PULSE), DUTY_MAX)
            begin = (c + LATCH_CYC) * 32 + offsets[k] % 32 + DT_TICKS
            hs_begin[k], hs_end[k] = begin, begin + d
    tick0 = 32 * c
    for k in range(len(current)):
        on = 0
        if hs_begin[k] is not None:
            on = max(0, min(hs_end[k], tick0 + 32) - max(hs_begin[k], tick0))
        current[k] += (VIN * on / 32.0 - v_out) / L_PHASE * T_CLK


# -----------------------------------------------------------------------------
# Load step
# -----------------------------------------------------------------------------
def load_step(rail, bank, loads, t_up=60e-6, t_down=160e-6, t_end=260e-6):
    phases = rail.phases
    i_low, i_high = loads
    cycles = int(round(t_end / T_CLK))
    up, down = int(round(t_up / T_CLK)), int(round(t_down / T_CLK))
    offsets, starts, slot_of_request = rail_timing(phases)

    coef = np.array(bank[0:6], dtype=np.int64)
    u_ss = int(round(VOUT / VIN * TICKS * U_PER_TICK))
    errors = [0, 0]
    outputs = [u_ss, u_ss, u_ss]
    duty = u_ss >> 8
    current = [i_low / phases] * phases
    v_cap = VOUT
    hs_begin = [None] * phases
    hs_end = [None] * phases
    queue = []
    trace = np.empty(cycles)
    for c in range(cycles):
        load = i_high if up <= c < down else i_low
        v_out = v_cap + ESR * (sum(current) - load)
        trace[c] = v_out

        # error sample and its update
        if (c % PERIOD_CYC) in slot_of_request:
            code = int(np.clip(np.round((v_out - VOUT) / ERR_LSB), -128, 127))
            queue.append((c + READY_CYC, code * ERR_SCALE))
        while queue and queue[0][0] == c:
            e = queue.pop(0)[1]
            u = comp_update(coef, bank[6], e, errors, outputs)
            errors = [e, errors[0]]
            outputs = [u, outputs[0], outputs[1]]
            duty = u >> 8

        # phases, inductors and capacitor
        switch_phases(c, duty, offsets, starts, hs_begin, hs_end, current, v_out)
        v_cap += (sum(current) - load) / C_OUT * T_CLK
    return np.max(np.abs(trace[up:] - VOUT))


def soft_start(rail, bank, dip, periods, target, sample):
    """Soft start with no load from dip below a code of 0, the code rising by
    1 mV per period up to target (None for no limit), at the soft-start gain
    and UMIN. Calls sample(code, err) at every error sample and returns the
    highest output less its code and the highest output."""
    phases = rail.phases
    offsets, starts, slot_of_request = rail_timing(phases)
    soft_shift = int(round(np.log2(1.0 / SOFT_GAIN)))

    coef = np.array(bank[0:6], dtype=np.int64)
    u_preset = UMIN * int(U_PER_TICK)
    errors = [0, 0]
    outputs = [u_preset] * 3
    first = True
    duty = UMIN
    current = [0.0] * phases
    v_cap = -dip
    code = 0
    hs_begin = [None] * phases
    hs_end = [None] * phases
    queue = []
    worst, v_high = -np.inf, -np.inf
    for c in range(periods * PERIOD_CYC):
        if c % PERIOD_CYC == 0 and c > 0 and (target is None or code < target):
            code += 1
        v_out = v_cap + ESR * sum(current)
        worst = max(worst, v_out - code * 1e-3)
        v_high = max(v_high, v_out)

        # error sample at the soft-start gain, first update from the preset
        if (c % PERIOD_CYC) in slot_of_request:
            err = int(np.clip(np.round((v_out - code * 1e-3) / ERR_LSB), -ERR_FULL - 1, ERR_FULL))
            sample(code, err)
            queue.append((c + READY_CYC, (err * ERR_SCALE) >> soft_shift))
        while queue and queue[0][0] == c:
            e = queue.pop(0)[1]
            if first:
                # Preset history: the first update is B0 e on top of the preset
                total = int(coef[0] * e + (u_preset << bank[6]))
                u = min(max(total >> bank[6], UMIN * 256), UMAX * 256)
                first = False
            else:
                u = comp_update(coef, bank[6], e, errors, outputs)
            errors = [e, errors[0]]
            outputs = [u, outputs[0], outputs[1]]
            duty = u >> 8

        switch_phases(c, duty, offsets, starts, hs_begin, hs_end, current, v_out)
        v_cap += sum(current) / C_OUT * T_CLK
    return worst, v_high


def restart_overshoot(rail, bank):
    """Largest output above the soft-start set point after a start from
    RESTART_DIP below it."""
    return soft_start(rail, bank, RESTART_DIP, RESTART_PERIODS, None, lambda *args: None)[0]


def crowbar_restart(rail, bank):
    """Soft start from CROWBAR_DIP below a code of 0 towards VOUT. Returns the
    highest output, the highest error code, the highest error code that the
    OV check of a rising ramp would take, and whether OV trips."""
    target = int(round(VOUT * 1e3))
    seen = {"err_high": -ERR_FULL - 1, "taken_high": -ERR_FULL - 1, "over_before": False,
            "tripped": False}

    def sample(code, err):
        seen["err_high"] = max(seen["err_high"], err)
        taken = code >= target or 2 * err > target - code or err == ERR_FULL
        if taken:
            seen["taken_high"] = max(seen["taken_high"], err)
        over = err > OV_THR_CODES
        seen["tripped"] = seen["tripped"] or (over and seen["over_before"] and taken)
        seen["over_before"] = over

    v_high = soft_start(rail, bank, CROWBAR_DIP, CROWBAR_PERIODS, target, sample)[1]
    return v_high, seen["err_high"], seen["taken_high"], seen["tripped"]


# -----------------------------------------------------------------------------
# Selection
# -----------------------------------------------------------------------------
def design(name, phases, crossovers, loads, restart, crowbar):
    """Among the banks that meet the margins, the load step and the restart
    checks, and whose duty move at the Nyquist rate is within QUIET_SPAN of the
    quietest one, the bank with the strongest integral term."""
    rail = Rail(phases)
    found = candidates(rail, crossovers)
    found.sort(key=lambda item: (ticks_per_code(item[0])[1], -item[1][1]))
    quiet = None
    chosen = None
    for bank, result in found:
        kick, nyquist, integral = ticks_per_code(bank)
        if ramp_lag(phases, bank) > RAMP_LAG_MAX:
            continue
        if quiet is not None and nyquist > QUIET_SPAN * quiet:
            break
        step = load_step(rail, bank, loads)
        if step > STEP_MAX:
            continue
        if restart and restart_overshoot(rail, bank) > RESTART_OVER_MAX:
            continue
        if crowbar and crowbar_restart(rail, bank)[3]:
            continue
        if quiet is None:
            quiet = nyquist
        if chosen is None or integral > chosen[0]:
            chosen = (integral, bank, result, step)
    if chosen is None:
        sys.exit("%s: no bank meets the margin and load-step targets" % name)
    return rail, chosen[1], chosen[2], chosen[3]


def report(name, rail, bank, result, step, loads):
    fc, pm, gm, gr = result
    kick, nyquist, integral = ticks_per_code(bank)
    crowbar = crowbar_restart(rail, bank)
    lines = [
        "%s bank %s" % (name, ", ".join("%s %d" % item for item in zip(FIELDS, bank))),
        "  sample period %.3f us, delay %.1f ns" % (rail.t_sample * 1e6, rail.delay * 1e9),
        "  crossover %.1f kHz, phase margin %.1f deg, gain margin %.1f dB, "
        "gain-reduction margin %s" % (fc / 1e3, pm, gm,
                                      "none" if np.isinf(gr) else "%.1f dB" % gr),
        "  one code moves the duty by %.1f ticks at once, %.1f ticks at the Nyquist rate, "
        "%.2f ticks per sample through the integrator" % (kick, nyquist, integral),
        "  soft-start ramp followed %.1f codes behind" % ramp_lag(rail.phases, bank),
        "  %.0f to %.0f A step, worst deviation %.1f mV" % (loads[0], loads[1], step * 1e3),
        "  restart %.0f mV below the set point, overshoot %.1f mV"
        % (RESTART_DIP * 1e3, restart_overshoot(rail, bank) * 1e3),
        "  restart after a crowbar from %.0f mV below 0 V: output up to %.1f mV, error up to %d "
        "codes, %s" % (CROWBAR_DIP * 1e3, crowbar[0] * 1e3, crowbar[1],
                       "OV trips" if crowbar[3] else "no OV"),
    ]
    sys.stderr.write("\n".join(lines) + "\n")


def verilog_value(value, width):
    return ("-%d'sd%d" % (width, -value)) if value < 0 else ("%d'sd%d" % (width, value))


def main():
    banks = []
    for name, phases, crossovers, loads, restart, crowbar in RAILS:
        rail, bank, result, step = design(name, phases, crossovers, loads, restart, crowbar)
        report(name, rail, bank, result, step, loads)
        banks.append((name, phases, bank, result))

    print("// " + "=" * 77)
    print("// bvr_coef_reset.vh : compensator reset banks")
    print("// " + "=" * 77)
    print("// Generated by rtl/include/bvr_coef_gen.py, do not edit.")
    print("// Included inside a module body. Each bank holds B0, B1, B2, A1, A2, A3")
    print("// (16 bits each) from bit 0 and SHIFT in bits 100:96.")
    print()
    print("localparam integer BVR_RST_BANK_W = 101;")
    print()
    for name, phases, bank, result in banks:
        fc, pm, gm, _ = result
        print("// %d phases: %.0f kHz crossover, %.0f degrees phase margin, %.1f dB gain margin"
              % (phases, fc / 1e3, pm, gm))
        values = [verilog_value(v, 16) for v in bank[0:6]][::-1]
        print("localparam [BVR_RST_BANK_W-1:0] BVR_RST_BANK_%s = {" % name)
        print("  5'd%d, %s" % (bank[6], ", ".join(values)))
        print("};")
        print()


if __name__ == "__main__":
    main()
