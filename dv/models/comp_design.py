#!/usr/bin/env python3
# =============================================================================
# comp_design.py : compensator reset bank for the six-phase plant
# =============================================================================

import os
import sys

import numpy as np
from scipy.linalg import expm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from comp_lfilter import RailModel  # noqa: E402

# -----------------------------------------------------------------------------
# Plant and time base
# -----------------------------------------------------------------------------
VIN         = 5.0
VOUT        = 0.8
PHASES      = 6
L_PHASE     = 150e-9
L_EFF       = L_PHASE / PHASES
C_OUT       = 1.5e-3
ESR         = 0.1e-3
T_CLK       = 1.0 / 320e6
PERIOD_CYC  = 320
TICKS       = 10240
T_SAMPLE    = T_CLK * PERIOD_CYC / PHASES
DT_TICKS    = 205
ERR_ADV     = 48
ADC_CYC     = 16
FE_CYC      = 2
COMP_CYC    = 5
LATCH_CYC   = 4
MIN_PULSE   = 32
ERR_LSB     = 2e-3
ERR_SCALE   = 16
UMIN        = 64
UMAX        = 8192

# Sample to volt-second delay: the request leads the phase start by ERR_ADV,
# then LS off, DT_LH, and a duty change moves the trailing HS-off edge.
DUTY_SS     = VOUT / VIN
DELAY       = (ERR_ADV + DT_TICKS / 32.0 + DUTY_SS * PERIOD_CYC) * T_CLK

# u counts 1/256 tick, e counts 2 mV / 16
U_PER_TICK  = 256.0
E_PER_VOLT  = ERR_SCALE / ERR_LSB
AREA_TICK   = VIN / TICKS * T_SAMPLE

# -----------------------------------------------------------------------------
# Pulse transfer function of the plant
# -----------------------------------------------------------------------------
A_C = np.array([[-ESR / L_EFF, -1.0 / L_EFF], [1.0 / C_OUT, 0.0]])
B_C = np.array([1.0 / L_EFF, 0.0])
C_C = np.array([ESR, 1.0])
PHI = expm(A_C * T_SAMPLE)
M_DELAY = int(DELAY // T_SAMPLE)
F_DELAY = DELAY - M_DELAY * T_SAMPLE
B_D = expm(A_C * (T_SAMPLE - F_DELAY)) @ B_C


def plant(omega):
    """Output samples per unit volt-second impulse, modified z-transform."""
    result = np.empty(len(omega), dtype=complex)
    for k, w in enumerate(omega):
        z = np.exp(1j * w)
        state = np.linalg.solve(np.eye(2) - PHI / z, B_D)
        result[k] = z ** (-(M_DELAY + 1)) * (C_C @ state)
    return result * AREA_TICK / U_PER_TICK * E_PER_VOLT


def controller(b, a, omega):
    zi = np.exp(-1j * omega)
    return ((b[0] + b[1] * zi + b[2] * zi ** 2)
            / (1.0 - a[0] * zi - a[1] * zi ** 2 - a[2] * zi ** 3))


FREQ = np.logspace(2.5, np.log10(2.99e6), 4000)
OMEGA = 2 * np.pi * FREQ * T_SAMPLE
PLANT = plant(OMEGA)


def margins(bank):
    """Crossover, phase margin, upper gain margin and lower gain-reduction margin."""
    scale = 2.0 ** bank[6]
    b = -np.array(bank[0:3], dtype=float) / scale
    a = np.array(bank[3:6], dtype=float) / scale
    loop = controller(b, a, OMEGA) * PLANT
    mag = np.abs(loop)
    phase = np.unwrap(np.angle(loop))
    phase -= 2 * np.pi * np.round((phase[0] + np.pi / 2) / (2 * np.pi))
    cross = np.where((mag[:-1] >= 1) & (mag[1:] < 1))[0]
    if len(cross) != 1:
        return None
    i = cross[0]
    fc = FREQ[i]
    pm = 180 + np.degrees(phase[i])
    upper = np.where((phase[:-1] > -np.pi) & (phase[1:] <= -np.pi) & (np.arange(len(phase) - 1) > i))[0]
    lower = np.where((phase[:-1] > -np.pi) & (phase[1:] <= -np.pi) & (np.arange(len(phase) - 1) < i))[0]
    lower_up = np.where((phase[:-1] <= -np.pi) & (phase[1:] > -np.pi) & (np.arange(len(phase) - 1) < i))[0]
    gm = -20 * np.log10(mag[upper[0]]) if len(upper) else np.inf
    lower_points = list(lower) + list(lower_up)
    gr = 20 * np.log10(min(mag[j] for j in lower_points)) if lower_points else np.inf
    return fc, pm, gm, gr


# -----------------------------------------------------------------------------
# Candidate banks
# -----------------------------------------------------------------------------
def candidates():
    """Integrator plus two poles on the 2^-SHIFT grid, two real zeros, int16 range."""
    found = []
    for shift in range(0, 4):
        q = 2 ** shift
        for si in range(-2 * q, 2 * q + 1):
            for ri in range(-q + 1, q):
                s, r = si / q, ri / q
                if np.max(np.abs(np.roots([1, -s, r]))) > 0.9:
                    continue
                a = np.array([1 + s, -(s + r), r])
                a_int = np.round(a * q).astype(int)
                if np.max(np.abs(a_int)) > 32767:
                    continue
                for fz1 in (10e3, 15e3, 20e3, 25e3, 30e3):
                    for fz2 in (15e3, 20e3, 30e3, 40e3, 60e3):
                        if fz2 < fz1:
                            continue
                        z1 = np.exp(-2 * np.pi * fz1 * T_SAMPLE)
                        z2 = np.exp(-2 * np.pi * fz2 * T_SAMPLE)
                        shape = np.array([1.0, -(z1 + z2), z1 * z2])
                        for fc in (150e3, 175e3, 200e3, 225e3, 250e3):
                            wc = np.array([2 * np.pi * fc * T_SAMPLE])
                            gain = 1.0 / abs(controller(shape, a, wc)[0] * plant(wc)[0])
                            b_int = -np.round(shape * gain * q).astype(int)
                            if np.max(np.abs(b_int)) > 32767:
                                continue
                            bank = (*b_int.tolist(), *a_int.tolist(), shift)
                            result = margins(bank)
                            if result is None:
                                continue
                            found.append((bank, result))
    return found


# -----------------------------------------------------------------------------
# Load step, phases averaged over each clock cycle
# -----------------------------------------------------------------------------
def load_step(bank, i_low=20.0, i_high=50.0, t_up=60e-6, t_down=160e-6, t_end=260e-6):
    cycles = int(round(t_end / T_CLK))
    up, down = int(round(t_up / T_CLK)), int(round(t_down / T_CLK))
    offsets = [int(round(k * TICKS / PHASES)) for k in range(PHASES)]
    starts = [offset // 32 for offset in offsets]
    slot_of_request = {}
    for k, start in enumerate(starts):
        slot_of_request[(start - ERR_ADV) % PERIOD_CYC] = k
    ready = ADC_CYC + FE_CYC + COMP_CYC
    dmax = TICKS - 2 * DT_TICKS - (32 + MIN_PULSE)

    rail = RailModel()
    u_ss = int(round(DUTY_SS * TICKS * U_PER_TICK))
    rail.u[:] = u_ss
    duty = u_ss >> 8
    current = [i_low / PHASES] * PHASES
    v_cap = VOUT
    hs_begin = [None] * PHASES
    hs_end = [None] * PHASES
    queue = []
    trace = np.empty(cycles)
    for c in range(cycles):
        load = i_high if up <= c < down else i_low
        v_out = v_cap + ESR * (sum(current) - load)
        trace[c] = v_out

        # error sample and its result
        phase_slot = slot_of_request.get(c % PERIOD_CYC)
        if phase_slot is not None:
            code = int(np.clip(np.round((v_out - VOUT) / ERR_LSB), -128, 127))
            queue.append((c + ready, code * ERR_SCALE))
        while queue and queue[0][0] == c:
            u = rail.update(bank, queue.pop(0)[1], UMIN, UMAX)
            duty = u >> 8

        # latch and schedule each phase
        for k in range(PHASES):
            if (c + LATCH_CYC - starts[k]) % PERIOD_CYC == 0:
                d = min(max(duty, 32 + MIN_PULSE), dmax)
                begin = (c + LATCH_CYC) * 32 + offsets[k] % 32 + DT_TICKS
                hs_begin[k], hs_end[k] = begin, begin + d

        # inductors and capacitor
        tick0 = 32 * c
        for k in range(PHASES):
            on = 0
            if hs_begin[k] is not None:
                on = max(0, min(hs_end[k], tick0 + 32) - max(hs_begin[k], tick0))
            v_sw = VIN * on / 32.0
            current[k] += (v_sw - v_out) / L_PHASE * T_CLK
        v_cap += (sum(current) - load) / C_OUT * T_CLK
    settle = slice(int(40e-6 / T_CLK), up)
    after = slice(up, cycles)
    ripple = np.max(np.abs(trace[settle] - VOUT))
    droop = np.max(np.abs(trace[after] - VOUT))
    return droop, ripple, trace


# -----------------------------------------------------------------------------
# Selection and report
# -----------------------------------------------------------------------------
def main():
    found = candidates()
    usable = [(bank, m) for bank, m in found
              if 150e3 <= m[0] <= 250e3 and m[1] >= 50 and m[2] >= 6 and m[3] >= 6]
    usable.sort(key=lambda item: (-round(item[1][0], -4), -item[1][1]))
    print("candidates %d, within targets %d" % (len(found), len(usable)))
    best = None
    for bank, m in usable[:8]:
        droop, ripple, _ = load_step(bank)
        print("  %-44s fc %6.1f kHz  PM %5.1f deg  GM %5.1f dB  GR %5.1f dB  step %5.1f mV"
              % (bank, m[0] / 1e3, m[1], m[2], m[3], droop * 1e3))
        if best is None or droop < best[2]:
            best = (bank, m, droop, ripple)
    if best is None:
        sys.exit("no bank meets the margin targets")
    bank, m, droop, ripple = best
    print()
    print("Delay from sample to trailing edge  %6.1f ns (%.2f samples)" % (DELAY * 1e9, DELAY / T_SAMPLE))
    print("Crossover                           %6.1f kHz" % (m[0] / 1e3))
    print("Phase margin                        %6.1f deg" % m[1])
    print("Gain margin                         %6.1f dB" % m[2])
    print("Gain-reduction margin               %6.1f dB" % m[3])
    print("Steady ripple before the step       %6.1f mV" % (ripple * 1e3))
    print("30 A step, worst deviation          %6.1f mV" % (droop * 1e3))
    assert 150e3 <= m[0] <= 250e3 and m[1] >= 45, "margin target missed"
    assert droop <= 30e-3, "load-step requirement missed"
    print()
    for name, value in zip(("B0", "B1", "B2", "A1", "A2", "A3", "SHIFT"), bank):
        print("BVR_RST_%-6s = %d" % (name, value))


if __name__ == "__main__":
    main()
