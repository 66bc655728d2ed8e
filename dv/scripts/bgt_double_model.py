#!/usr/bin/env python3
# Bourget-DSP double-precision receiver model

import argparse
import sys

import numpy as np

import bgt_lms_model as lms_model

PAIRS = 4
PHASES = 128
SYMBOL_POWER = 2.0

# Architecture, as in the shared package
FFE_TAPS = 16
FFE_CURSOR = 4
EC_TAPS = 128
NEXT_TAPS = 48
NEXT_FILTERS = 3
DFE_TAPS = 12
WINDOW_START = 4
DESKEW_MAX = 8

# Coefficient formats: fraction bits of the used word, drop and stored range
FFE_FRAC = 12
FFE_DROP = 6
FFE_MAX = 524255
GAIN_FRAC = 12
GAIN_DROP = 4
GAIN_MAX = 1048567
CANCEL_FRAC = 11
CANCEL_DROP = 10
CANCEL_MAX = 8388095
CANCEL_SHIFT_MIN = -4
CANCEL_SHIFT_MAX = 3
DFE_FRAC = 11
DFE_DROP = 6
DFE_MAX = 524255
USED_MAX = 8191
SOFT_SCALE = 256.0

# Largest SNR change between the last two eighths of a settled LMS run, in
# standard deviations of that change measured in the run itself
LMS_DRIFT_SIGMAS = 3.0

# Cancellation stimulus with the FFE at reset: main cursor taken as 0.75 of
# the level at AFE gain code 32
CANCEL_ONLY_CURSOR = 0.75
CANCEL_ONLY_GAIN_CODE = 32

# Largest FFE tap after scaling, leaving room below the used range
FFE_TARGET = 7600.0 / 4096.0

# Source lags covered by the regressor model
LAG_FIRST = -8
LAG_COUNT = 300

REGRESSOR_COUNT = FFE_TAPS + EC_TAPS + NEXT_FILTERS * NEXT_TAPS + DFE_TAPS
ECHO_BASE = FFE_TAPS
NEXT_BASE = ECHO_BASE + EC_TAPS
DFE_BASE = NEXT_BASE + NEXT_FILTERS * NEXT_TAPS


def rnd(value, shift):
    return (int(value) + (1 << (shift - 1))) >> shift


def clamp(value, low, high):
    return max(low, min(high, value))


def db(value):
    return 10.0 * np.log10(max(value, 1e-300))


class Channel:
    def __init__(self, path):
        self.header = {}
        self.paths = {}
        with open(path) as source:
            tokens = source.read().split()
        position = 0
        while position < len(tokens):
            key, first, second, value = tokens[position:position + 4]
            position += 4
            if key == "end":
                break
            if key in ("il", "echo", "next", "fext"):
                taps = int(float(value))
                count = PHASES * taps
                table = np.array(tokens[position:position + count], dtype=float)
                position += count
                self.paths[(key, int(first), int(second))] = table.reshape(PHASES, taps)
            else:
                self.header[(key, int(first))] = float(value)
        self.echo_latency = int(self.header[("echo_latency", 0)])
        self.noise_rms = self.header[("noise_rms", 0)]

    def response(self, kind, rx, source, position):
        # Symbol-spaced taps at an interpolator position that may lie outside one UI
        table = self.paths[(kind, rx, source)]
        offset, phase = divmod(position, PHASES)
        taps = table.shape[1]
        out = np.zeros(taps + 1)
        for tap in range(taps):
            index = tap + offset
            if 0 <= index < taps:
                out[tap] = table[phase, index]
        return out


def position_from_phase(phase):
    # The interpolator starts at 0 and takes the shorter way, forward on a tie
    return phase if phase <= PHASES // 2 else phase - PHASES


class PairProblem:
    """Linear regressor model of one pair: the soft symbol is theta . z."""

    def __init__(self, channel, pair, position, gain, shaper, noise_on=True):
        self.pair = pair
        self.next_sources = [(pair + 1 + j) % PAIRS for j in range(NEXT_FILTERS)]
        self.partner = {}
        self.local = {}

        # Responses at the ADC, per partner symbol and per local TX code
        for source in range(PAIRS):
            kind = "il" if source == pair else "fext"
            self.partner[source] = gain * channel.response(kind, pair, source, position)
            kind = "echo" if source == pair else "next"
            line = channel.response(kind, pair, source, position)
            shaped = shaper[0] * line
            shaped[1:] += shaper[1] * line[:-1]
            self.local[source] = gain * np.concatenate((np.zeros(channel.echo_latency), shaped))

        noise = (gain * channel.noise_rms) ** 2 if noise_on else 0.0
        self.x_noise = noise + 1.0 / 12.0
        self.x_awgn = noise

        self.x_rows = {}
        for source in range(PAIRS):
            self.x_rows[("partner", source)] = self.rows_of(self.partner[source])
            self.x_rows[("local", source)] = self.rows_of(self.local[source])

    @staticmethod
    def rows_of(response):
        # Row k maps source lags to x[m + P - k]
        rows = np.zeros((FFE_TAPS, LAG_COUNT))
        for k in range(FFE_TAPS):
            first = k - FFE_CURSOR - LAG_FIRST
            count = min(len(response), LAG_COUNT - first)
            rows[k, first:first + count] = response[:count]
        return rows

    def unit_rows(self, delay):
        # Regressors that are a delayed source symbol: (index, source, lag)
        rows = []
        for k in range(EC_TAPS):
            rows.append((ECHO_BASE + k, ("local", self.pair), WINDOW_START + k))
        for j, source in enumerate(self.next_sources):
            for k in range(NEXT_TAPS):
                rows.append((NEXT_BASE + j * NEXT_TAPS + k, ("local", source), WINDOW_START + k))
        for k in range(1, DFE_TAPS + 1):
            rows.append((DFE_BASE + k - 1, ("partner", self.pair), delay + k))
        return rows

    def source_maps(self, delay):
        # Full map from regressors to source lags, per source
        maps = {}
        for key, rows in self.x_rows.items():
            block = np.zeros((REGRESSOR_COUNT, LAG_COUNT))
            block[:FFE_TAPS] = rows
            maps[key] = block
        for index, key, lag in self.unit_rows(delay):
            maps[key][index, lag - LAG_FIRST] = 1.0
        return maps

    def solve(self, delay):
        # Every unit regressor is a distinct source lag, so they are white and
        # the FFE solves a 16 x 16 system on the part that they cannot explain.
        units = self.unit_rows(delay)
        coupling = np.zeros((FFE_TAPS, len(units)))
        for column, (_, key, lag) in enumerate(units):
            coupling[:, column] = SYMBOL_POWER * self.x_rows[key][:, lag - LAG_FIRST]
        x_covariance = self.x_noise * np.eye(FFE_TAPS)
        for rows in self.x_rows.values():
            x_covariance += SYMBOL_POWER * rows @ rows.T
        x_cross = SYMBOL_POWER * self.x_rows[("partner", self.pair)][:, delay - LAG_FIRST]
        reduced = x_covariance - coupling @ coupling.T / SYMBOL_POWER
        x_theta = np.linalg.solve(reduced, x_cross)

        theta = np.zeros(REGRESSOR_COUNT)
        theta[:FFE_TAPS] = x_theta
        unit_theta = -coupling.T @ x_theta / SYMBOL_POWER
        for column, (index, _, _) in enumerate(units):
            theta[index] = unit_theta[column]
        mse = SYMBOL_POWER - x_cross @ x_theta

        covariance = np.zeros((REGRESSOR_COUNT, REGRESSOR_COUNT))
        covariance[:FFE_TAPS, :FFE_TAPS] = x_covariance
        for column, (index, _, _) in enumerate(units):
            covariance[:FFE_TAPS, index] = coupling[:, column]
            covariance[index, :FFE_TAPS] = coupling[:, column]
            covariance[index, index] = SYMBOL_POWER
        cross = np.zeros(REGRESSOR_COUNT)
        cross[:FFE_TAPS] = x_cross
        return theta, mse, covariance, cross


def error_power(theta, covariance, cross):
    return theta @ covariance @ theta - 2.0 * theta @ cross + SYMBOL_POWER


class Quantized:
    """Coefficients of one pair in the stored formats, and their real values."""

    def __init__(self, theta, lowest_shift=0):
        x_part = theta[:FFE_TAPS] * SOFT_SCALE
        largest = np.max(np.abs(x_part))
        taps = x_part / largest * FFE_TARGET
        gain = largest / FFE_TARGET
        if gain * (1 << GAIN_FRAC) > 65535:
            raise ValueError(f"gain trim {gain:.3f} out of range")

        self.ffe = [clamp(int(round(c * (1 << (FFE_FRAC + FFE_DROP)))), -FFE_MAX, FFE_MAX) for c in taps]
        self.gain = clamp(int(round(gain * (1 << (GAIN_FRAC + GAIN_DROP)))), 0, GAIN_MAX)

        echo = -theta[ECHO_BASE:NEXT_BASE]
        self.echo_shift = shift_for(np.max(np.abs(echo)), lowest_shift)
        self.echo = [cancel_word(w, self.echo_shift) for w in echo]

        nxt = -theta[NEXT_BASE:DFE_BASE]
        self.next_shift = shift_for(np.max(np.abs(nxt)), lowest_shift)
        self.next = [cancel_word(v, self.next_shift) for v in nxt]

        dfe = -theta[DFE_BASE:]
        self.dfe = [clamp(int(round(d * (1 << (DFE_FRAC + DFE_DROP)))), -DFE_MAX, DFE_MAX) for d in dfe]

    def theta(self):
        used_gain = rnd(self.gain, GAIN_DROP) / (1 << GAIN_FRAC)
        out = np.zeros(REGRESSOR_COUNT)
        for k, word in enumerate(self.ffe):
            out[k] = used_gain * rnd(word, FFE_DROP) / (1 << FFE_FRAC) / SOFT_SCALE
        for k, word in enumerate(self.echo):
            out[ECHO_BASE + k] = -rnd(word, CANCEL_DROP) * 2.0 ** (self.echo_shift - CANCEL_FRAC)
        for k, word in enumerate(self.next):
            out[NEXT_BASE + k] = -rnd(word, CANCEL_DROP) * 2.0 ** (self.next_shift - CANCEL_FRAC)
        for k, word in enumerate(self.dfe):
            out[DFE_BASE + k] = -rnd(word, DFE_DROP) / (1 << DFE_FRAC)
        return out


def shift_for(largest, lowest=0):
    for shift in range(lowest, CANCEL_SHIFT_MAX + 1):
        if largest * 2.0 ** (CANCEL_FRAC - shift) <= USED_MAX - 1:
            return shift
    return CANCEL_SHIFT_MAX


def cancel_word(value, shift):
    return clamp(int(round(value * 2.0 ** (CANCEL_FRAC - shift + CANCEL_DROP))), -CANCEL_MAX, CANCEL_MAX)


def adc_power(channel, gain, shaper, position):
    # Total power at the ADC of the busiest pair, in ADC LSB squared
    worst = 0.0
    for pair in range(PAIRS):
        problem = PairProblem(channel, pair, position, gain, shaper)
        power = problem.x_awgn
        for source in range(PAIRS):
            power += SYMBOL_POWER * np.sum(problem.partner[source] ** 2)
            power += SYMBOL_POWER * np.sum(problem.local[source] ** 2)
        worst = max(worst, power)
    return worst


def adc_quantile(channel, shaper, position, probability, count=40000):
    # Magnitude at the ADC, at nominal gain, that a share 1 - probability of samples stays below
    rng = np.random.default_rng(7)
    quantiles = []
    for pair in range(PAIRS):
        problem = PairProblem(channel, pair, position, 1.0, shaper)
        total = rng.normal(0.0, np.sqrt(problem.x_awgn), count)
        for source in range(PAIRS):
            for response in (problem.partner[source], problem.local[source]):
                symbols = rng.integers(-2, 3, count + len(response))
                total += np.convolve(symbols, response, mode="valid")[:count]
        quantiles.append(np.quantile(np.abs(total), 1.0 - probability))
    return max(quantiles)


def choose_gain_code(channel, shaper, position, full_scale):
    if full_scale:
        # Let about one sample in 5000 reach a rail
        level = adc_quantile(channel, shaper, position, 2e-4)
        code = int(np.ceil(32 + 16.0 * np.log2(511.0 / level)))
    else:
        # Place four standard deviations at 70 % of full scale
        rms = np.sqrt(adc_power(channel, 1.0, shaper, position))
        code = int(np.floor(32 + 16.0 * np.log2(0.7 * 511.0 / (4.0 * rms))))
    return clamp(code, 0, 63)


def best_delay(problem, centre):
    # Take the shortest delay within 0.2 dB of the best
    results = []
    for delay in range(max(0, centre - 1), centre + 4):
        theta, mse, covariance, cross = problem.solve(delay)
        results.append((delay, mse, theta, covariance, cross))
    lowest = min(result[1] for result in results)
    for result in results:
        if result[1] <= lowest * 10.0 ** 0.02:
            return result
    return results[0]


def design_pair(channel, pair, position, gain, shaper, lowest_shift=0):
    problem = PairProblem(channel, pair, position, gain, shaper)
    centre = int(np.argmax(np.abs(problem.partner[pair])))
    delay, mse, theta, covariance, cross = best_delay(problem, centre)

    # Remove the MMSE bias so that the slicer sees unit level spacing
    bias = 1.0 - mse / SYMBOL_POWER
    theta = theta / bias
    snr = SYMBOL_POWER / mse - 1.0

    quantized = Quantized(theta, lowest_shift)
    theta_q = quantized.theta()
    snr_q = SYMBOL_POWER / error_power(theta_q, covariance, cross)
    return {
        "problem": problem,
        "delay": delay,
        "theta": theta,
        "theta_q": theta_q,
        "maps": problem.source_maps(delay),
        "quantized": quantized,
        "snr": db(snr),
        "snr_q": db(snr_q),
    }


def cancel_metrics(design):
    # Partner silent, noise off: echo plus NEXT at the canceller input and after it
    maps = design["maps"]
    results = {}
    for label, theta in (("double", design["theta"]), ("quant", design["theta_q"])):
        x_part = np.zeros(REGRESSOR_COUNT)
        x_part[:FFE_TAPS] = theta[:FFE_TAPS]
        cancel = theta.copy()
        cancel[DFE_BASE:] = 0.0
        power_in = 0.0
        power_out = 0.0
        for (kind, _), block in maps.items():
            if kind != "local":
                continue
            power_in += SYMBOL_POWER * np.sum((x_part @ block) ** 2)
            power_out += SYMBOL_POWER * np.sum((cancel @ block) ** 2)
        results[label] = (power_in, power_out)
    adc_quant = np.sum(design["theta_q"][:FFE_TAPS] ** 2) / 12.0
    rounding = 2.0 / 12.0 / SOFT_SCALE ** 2
    power_in = results["quant"][0]
    window = results["double"][1]
    coef_quant = max(results["quant"][1] - window, 0.0)
    total = results["quant"][1] + adc_quant + rounding
    echo_only = results["quant"][1] + rounding
    return {
        "echo_in_db": db(power_in),
        "residual_window_db": db(window),
        "residual_coef_quant_db": db(coef_quant),
        "residual_adc_quant_db": db(adc_quant),
        "residual_total_db": db(total),
        "cancel_ratio_double_db": db(results["double"][0] / window),
        "cancel_ratio_db": db(power_in / total),
        "cancel_ratio_no_adc_db": db(power_in / echo_only),
        "coef_quant_share_pct": 100.0 * coef_quant / total,
    }


class CancelOnly:
    """Ideal echo and NEXT of one pair with the FFE at reset and the partner's levels at 256 and 512."""

    def __init__(self, channel, pair, shaper, lowest_shift):
        problem = PairProblem(channel, pair, 0, 1.0, shaper, noise_on=False)
        level_lsb = channel.header[("level_lsb", 0)]
        self.gain = clamp(int(round(SOFT_SCALE / (CANCEL_ONLY_CURSOR * level_lsb) * (1 << (GAIN_FRAC + GAIN_DROP)))),
                          0, GAIN_MAX)
        used_gain = rnd(self.gain, GAIN_DROP) / (1 << GAIN_FRAC)
        self.ffe = [0] * FFE_TAPS
        self.ffe[FFE_CURSOR] = 1 << (FFE_FRAC + FFE_DROP)
        self.dfe = [0] * DFE_TAPS

        # Echo and NEXT in levels at the FFE output, by lag of the TX code
        responses = {source: used_gain * problem.local[source] / SOFT_SCALE for source in range(PAIRS)}
        echo = window(responses[pair], EC_TAPS)
        nxt = np.concatenate([window(responses[source], NEXT_TAPS) for source in problem.next_sources])
        self.echo_shift = shift_for(np.max(np.abs(echo)), lowest_shift)
        self.next_shift = shift_for(np.max(np.abs(nxt)), lowest_shift)
        self.echo = [used_word(w, self.echo_shift) for w in echo]
        self.next = [used_word(v, self.next_shift) for v in nxt]

        # Residual: coefficient rounding, lags outside the windows, and the
        # rounding of f and y, each a uniform error of one soft LSB
        self.power_in = SYMBOL_POWER * sum(np.sum(response ** 2) for response in responses.values())
        loaded = np.concatenate((np.array(self.echo), np.array(self.next)))
        used = np.array([rnd(word, CANCEL_DROP) for word in loaded], dtype=float)
        scale = np.concatenate((np.full(EC_TAPS, 2.0 ** (self.echo_shift - CANCEL_FRAC)),
                                np.full(NEXT_FILTERS * NEXT_TAPS, 2.0 ** (self.next_shift - CANCEL_FRAC))))
        self.coef_error = SYMBOL_POWER * np.sum((np.concatenate((echo, nxt)) - used * scale) ** 2)
        covered = np.sum(echo ** 2) + np.sum(nxt ** 2)
        self.uncovered = self.power_in - SYMBOL_POWER * covered
        self.rounding = 2.0 / 12.0 / SOFT_SCALE ** 2
        for shift in (self.echo_shift, self.next_shift):
            if shift < 0:
                self.rounding += 2.0 ** (-2 * CANCEL_FRAC) / 12.0

    def metrics(self):
        residual = self.coef_error + max(self.uncovered, 0.0) + self.rounding
        return {
            "echo_in_db": db(self.power_in),
            "echo_next_rms": float(np.sqrt(self.power_in)),
            "residual_coef_quant_db": db(self.coef_error),
            "residual_total_db": db(residual),
            "cancel_ratio_no_adc_db": db(self.power_in / residual),
            "coef_quant_share_pct": 100.0 * self.coef_error / residual,
        }


def window(response, taps):
    out = np.zeros(taps)
    available = response[WINDOW_START:WINDOW_START + taps]
    out[:len(available)] = available
    return out


def used_word(value, shift):
    used = clamp(int(round(value * 2.0 ** (CANCEL_FRAC - shift))), -USED_MAX, USED_MAX)
    return used << CANCEL_DROP


def cancel_only(args, channel, shaper):
    designs = []
    metrics = []
    for pair in range(PAIRS):
        quantized = CancelOnly(channel, pair, shaper, args.lowest_shift)
        values = quantized.metrics()
        designs.append({"quantized": quantized, "delay": 0})
        metrics.append(values)
        print(f"bgt_double_model: pair {pair} echo plus NEXT {values['echo_next_rms']:.3f} levels rms "
              f"at the FFE output, shifts {quantized.echo_shift}/{quantized.next_shift}, "
              f"gain trim {quantized.gain}, residual {values['residual_total_db']:.1f} dB, "
              f"cancellation {values['cancel_ratio_no_adc_db']:.2f} dB "
              f"(coefficient rounding {values['coef_quant_share_pct']:.1f} % of the residual)", flush=True)
    write_coefficients(args.out, 0, CANCEL_ONLY_GAIN_CODE, designs, [0] * PAIRS, metrics, [])
    print(f"bgt_double_model: wrote {args.out}", flush=True)
    return 0


def write_coefficients(path, phase, gain_code, designs, deskews, metrics, run_lines):
    with open(path, "w") as out:
        out.write(f"afe_phase 0 0 0 {phase}\n")
        out.write(f"afe_gain 0 0 0 {gain_code}\n")
        for pair, design in enumerate(designs):
            quantized = design["quantized"]
            out.write(f"delay {pair} 0 0 {design['delay']}\n")
            out.write(f"deskew {pair} 0 0 {deskews[pair]}\n")
            out.write(f"echo_shift {pair} 0 0 {quantized.echo_shift}\n")
            out.write(f"next_shift {pair} 0 0 {quantized.next_shift}\n")
            out.write(f"gain {pair} 0 0 {quantized.gain}\n")
            for tap, word in enumerate(quantized.ffe):
                out.write(f"ffe {pair} 0 {tap} {word}\n")
            for tap, word in enumerate(quantized.echo):
                out.write(f"echo {pair} 0 {tap} {word}\n")
            for index, word in enumerate(quantized.next):
                out.write(f"next {pair} {index // NEXT_TAPS} {index % NEXT_TAPS} {word}\n")
            for tap, word in enumerate(quantized.dfe):
                out.write(f"dfe {pair} 0 {tap} {word}\n")
        for pair, values in enumerate(metrics):
            for name, value in values.items():
                out.write(f"m_{name} {pair} 0 0 {value:.4f}\n")
        for name, index, value in run_lines:
            out.write(f"m_{name} {index} 0 0 {value}\n")
        out.write("end 0 0 0 0\n")


def lms_run(args, designs, metrics):
    """Start-up and DATA with LMS in double precision; returns the run lines of the file."""
    schedule = [lms_model.Step(ctrl, shift) for ctrl, shift in lms_model.RESET_SCHEDULE]
    for entry in args.step:
        index, ctrl, shift = (int(field, 0) for field in entry.split(":"))
        schedule[index] = lms_model.Step(ctrl, shift)
    echo_shifts = [design["quantized"].echo_shift for design in designs]
    next_shifts = [design["quantized"].next_shift for design in designs]
    partner_start = args.partner_start if args.lms == "leader" else None
    problems = [design["problem"] for design in designs]
    gain_init = args.gain_init if args.gain_init > 0 else lms_model.gain_init_for(problems)
    print(f"bgt_double_model: LMS {args.lms}: GAIN_INIT {gain_init} ({gain_init / 65536.0:.3f})", flush=True)
    record = lms_model.run_startup(problems, echo_shifts, next_shifts, gain_init / 65536.0, args.lms,
                                   args.data_cycles, partner_start, args.lms_seed, schedule)

    # Convergence trace and start-up events
    for cycle, kind, value in record["events"]:
        print(f"bgt_double_model: LMS {args.lms}: cycle {cycle} {kind} {value}", flush=True)
    for cycle, phase, tx_mode, partner_mode in record["phases"]:
        print(f"bgt_double_model: LMS {args.lms}: cycle {cycle} phase {phase} TX mode {tx_mode} "
              f"partner mode {partner_mode}", flush=True)
    trace = 8 * lms_model.BLOCK_CYCLES
    for first in range(0, record["end"] - trace + 1, trace):
        snr = lms_model.window_snr(record, first, first + trace)
        print(f"bgt_double_model: LMS {args.lms}: cycles {first} to {first + trace}, SNR "
              f"{' '.join(f'{value:.2f}' for value in snr)} dB", flush=True)

    snr, drift, window_start = lms_model.steady_state(record)
    drift_limit = LMS_DRIFT_SIGMAS * lms_model.drift_spread(record)
    settled = record["reached_data"] and bool(np.all(np.abs(drift) < drift_limit))
    for pair, design in enumerate(designs):
        metrics[pair]["snr_lms_db"] = snr[pair]
        metrics[pair]["snr_lms_drift_db"] = drift[pair]
        metrics[pair]["snr_lms_drift_limit_db"] = drift_limit[pair]
        print(f"bgt_double_model: LMS {args.lms}: pair {pair} steady-state SNR {snr[pair]:.2f} dB, "
              f"MMSE {design['snr']:.2f} dB, difference {snr[pair] - design['snr']:.2f} dB, "
              f"drift {drift[pair]:.3f} dB (limit {drift_limit[pair]:.3f} dB)", flush=True)
    ok_cycle = record["ok_cycles"].get(lms_model.TRAINING, -1)
    if not record["reached_data"]:
        print(f"bgt_double_model: LMS {args.lms}: no DATA phase within the cycle limit", flush=True)
    print(f"bgt_double_model: LMS {args.lms}: status OK in TRAINING at cycle {ok_cycle} "
          f"({2 * ok_cycle} symbols), DATA from cycle {record['data_start']}, "
          f"{'settled' if settled else 'NOT settled'}", flush=True)

    # Schedule as the testbench replays it: every change of phase, source or step
    changes = [(cycle, 0, ("phase", phase, tx_mode, partner_mode))
               for cycle, phase, tx_mode, partner_mode in record["phases"]]
    changes += [(cycle, 1, ("step", value)) for cycle, kind, value in record["events"]
                if kind in ("step", "maxwait")]
    lines = []
    state = {"phase": 0, "tx": 0, "partner": 0, "step": 0}
    for number, (cycle, _, change) in enumerate(sorted(changes)):
        if change[0] == "phase":
            state.update(phase=change[1], tx=change[2], partner=change[3])
        else:
            state["step"] = change[1]
        step = schedule[state["step"]]
        lines += [("lms_event_cycle", number, cycle), ("lms_event_phase", number, state["phase"]),
                  ("lms_event_tx", number, state["tx"]), ("lms_event_partner", number, state["partner"]),
                  ("lms_event_ctrl", number, step.adapt_ctrl()), ("lms_event_step", number, step.shift_word)]
    lines += [("lms_gain_init", 0, gain_init), ("lms_events", 0, len(changes)), ("lms_window_start", 0, window_start),
              ("lms_run_end", 0, record["end"]), ("lms_ok_cycle", 0, ok_cycle),
              ("lms_data_start", 0, record["data_start"] if record["reached_data"] else -1),
              ("lms_partner_start", 0, -1 if partner_start is None else partner_start),
              ("lms_settled", 0, int(settled))]
    return lines


def main():
    parser = argparse.ArgumentParser(description="Design ideal coefficients for one channel")
    parser.add_argument("--channel", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--shaper-main", type=int, default=96)
    parser.add_argument("--shaper-post", type=int, default=32)
    parser.add_argument("--phase", type=int, default=-1, help="AFE phase code, -1 to search")
    parser.add_argument("--full-scale", action="store_true", help="drive the ADC near its rails")
    parser.add_argument("--lms", choices=("follower", "leader"),
                        help="also run the LMS model through the start-up schedule in this role")
    parser.add_argument("--data-cycles", type=int, default=32768, help="cycles of DATA after start-up")
    parser.add_argument("--partner-start", type=int, default=16384,
                        help="cycle at which the partner of a leader starts to send")
    parser.add_argument("--lms-seed", type=int, default=3)
    parser.add_argument("--gain-init", type=int, default=0,
                        help="stored initial gain trim of the LMS run, 0 to bring the main cursor to one level")
    parser.add_argument("--step", action="append", default=[], metavar="INDEX:CTRL:SHIFT",
                        help="replace one schedule entry by its STEP_CTRL and STEP_SHIFT words")
    parser.add_argument("--ser-symbols", type=int, default=0,
                        help="count PAM5 decision errors over this many symbols per pair")
    parser.add_argument("--lowest-shift", type=int, default=0, choices=range(CANCEL_SHIFT_MIN, 1),
                        help="lowest echo and NEXT output shift that the shift rule may choose")
    parser.add_argument("--cancel-only", action="store_true",
                        help="no MMSE design: FFE at reset, gain trim for a cursor of 0.75 level, and the "
                             "echo and NEXT responses rounded to the used coefficients")
    args = parser.parse_args()

    channel = Channel(args.channel)
    shaper = (args.shaper_main / 128.0, args.shaper_post / 128.0)
    print(f"bgt_double_model: {args.channel}", flush=True)
    if args.cancel_only:
        return cancel_only(args, channel, shaper)

    # Pick the sampling phase with the best worst-pair SNR
    phases = range(0, PHASES, 8) if args.phase < 0 else [args.phase]
    best = None
    for phase in phases:
        position = position_from_phase(phase)
        code = choose_gain_code(channel, shaper, position, args.full_scale)
        gain = 2.0 ** ((code - 32) / 16.0)
        worst = min(design_pair(channel, pair, position, gain, shaper)["snr"] for pair in range(PAIRS))
        if best is None or worst > best[0]:
            best = (worst, phase, code)
    _, phase, code = best
    position = position_from_phase(phase)
    gain = 2.0 ** ((code - 32) / 16.0)
    print(f"bgt_double_model: AFE phase {phase}, gain code {code}", flush=True)

    designs = [design_pair(channel, pair, position, gain, shaper, args.lowest_shift) for pair in range(PAIRS)]
    latest = max(design["delay"] for design in designs)
    deskews = [latest - design["delay"] for design in designs]
    if max(deskews) > DESKEW_MAX:
        print(f"bgt_double_model: skew of {max(deskews)} symbols exceeds the deskew range", flush=True)
        return 1

    metrics = []
    for pair, design in enumerate(designs):
        values = {"snr_double_db": design["snr"], "snr_quant_db": design["snr_q"]}
        values.update(cancel_metrics(design))
        metrics.append(values)
        quantized = design["quantized"]
        print(f"bgt_double_model: pair {pair} delay {design['delay']} deskew {deskews[pair]} "
              f"shifts {quantized.echo_shift}/{quantized.next_shift} "
              f"SNR {design['snr']:.2f} dB (quantized {design['snr_q']:.2f} dB), "
              f"echo+NEXT cancellation {values['cancel_ratio_no_adc_db']:.1f} dB, "
              f"{values['cancel_ratio_db']:.1f} dB with ADC quantization "
              f"(window only {values['cancel_ratio_double_db']:.1f} dB, "
              f"coefficient quantization {values['coef_quant_share_pct']:.1f} % of the residual)",
              flush=True)

    run_lines = []
    if args.lms:
        run_lines += lms_run(args, designs, metrics)
    if args.ser_symbols:
        errors = lms_model.ser_fixed([design["problem"] for design in designs],
                                     [design["theta"] for design in designs],
                                     [design["delay"] for design in designs],
                                     args.ser_symbols, args.lms_seed)
        for pair, count in enumerate(errors):
            metrics[pair]["ser_errors"] = float(count)
            metrics[pair]["ser_symbols"] = float(args.ser_symbols)
        print(f"bgt_double_model: PAM5 decision errors with fixed double-precision coefficients, "
              f"{args.ser_symbols} symbols per pair: {' '.join(str(count) for count in errors)} "
              f"(SER {errors.sum() / (PAIRS * args.ser_symbols):.2e})", flush=True)

    write_coefficients(args.out, phase, code, designs, deskews, metrics, run_lines)
    print(f"bgt_double_model: wrote {args.out}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
