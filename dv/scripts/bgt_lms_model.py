#!/usr/bin/env python3
# Bourget-DSP double-precision LMS receiver model

import math
from collections import deque
from operator import mul

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view
from scipy.signal import oaconvolve

PAIRS = 4
FFE_TAPS = 16
FFE_CURSOR = 4
EC_TAPS = 128
NEXT_TAPS = 48
NEXT_FILTERS = 3
DFE_TAPS = 12
WINDOW_START = 4

# Saturation of the FFE output and the canceller sum, in levels
FFE_OUT_LIMIT = 128.0
SUM_LOW = -8.0
SUM_HIGH = 2047.0 / 256.0

# Stored coefficient ranges in real units
FFE_LIMIT = 524255.0 / 2.0 ** 18
GAIN_LIMIT = 1048567.0 / 2.0 ** 16
DFE_LIMIT = 524255.0 / 2.0 ** 17
CANCEL_LIMIT = 8388095.0

# Error to coefficient delay in symbol pairs: the pair that first reads an update
FFE_DELAY = 7
GAIN_DELAY = 5
CANCEL_DELAY = 6
DFE_EARLY_DELAY = 3
DFE_LATE_DELAY = 2
RING = 8
UPDATE_CYCLE = 9

# Reset schedule as STEP_CTRL and STEP_SHIFT words, and SCHED_START
RESET_SCHEDULE = [
    (0x0010_0020, 0x0000_0000),
    (0x0020_021C, 0x0084_1400),
    (0x0000_241C, 0x0094_9C00),
    (0x0008_0E60, 0x0000_0000),
    (0x0008_0F03, 0x0000_00E7),
    (0x0008_0F03, 0x0000_0108),
    (0x0020_0C1F, 0x0094_9D08),
    (0x0000_241F, 0x00A5_214A),
    (0x0010_0020, 0x0000_0000),
    (0x0020_0103, 0x0000_00E7),
    (0x0010_1103, 0x0000_0108),
    (0x0008_0163, 0x0000_0108),
    (0x0020_011B, 0x0084_1508),
    (0x0020_001F, 0x0094_9D29),
    (0x0000_201F, 0x00A5_214A),
    (0x0000_241F, 0x00A5_214A),
]
RESET_SCHED_START = 0x0F8F_0F30

# Sequencer registers at their reset values
MINWAIT_CYCLES = 0x0004 * 256
MAXWAIT_CYCLES = 0x0400 * 256
OK_HOLD = 0x0800
FAIL_HOLD = 0x0800
FAR_END_HOLD = 0x0400
RUN_MAX = 2 ** 16 - 1
MSE_SHIFT = 10
SIGNAL_SHIFT = 8
RESIDUAL_SHIFT = 8
AVERAGE_LSB = 2.0 ** -24
MSE_OK = {"pam5": 0x0008_2000 * AVERAGE_LSB, "training": 0x0010_3000 * AVERAGE_LSB}
MSE_FAIL = {"pam5": 0x0010_3000 * AVERAGE_LSB, "training": 0x0033_3000 * AVERAGE_LSB}
SIGNAL_LEVEL = {"pam5": 0x0080_0000 * AVERAGE_LSB, "training": 0x0080_0000 * AVERAGE_LSB}
FAR_END_LEVEL = 0x0019_0000 * AVERAGE_LSB
AVERAGE_MAX = (2.0 ** 31 - 1) * AVERAGE_LSB

SILENT = 1
TRAINING = 2
DATA = 3
SOFTWARE = 1 << 31

# Symbol sources, numbered as the testbench modes
TX_ZERO = 0
TX_PAM5 = 1
TX_TRAINING = 2
PARTNER_SILENT = 0
PARTNER_PAM5 = 1
PARTNER_TRAINING = 2

BLOCK_CYCLES = 512
BLOCK_PAIRS = 4
PAD = 256

# Sub-windows of the last half of DATA for the spread of the settling check
SPREAD_WINDOWS = 16


class Step:
    def __init__(self, ctrl, shift):
        self.ctrl = ctrl
        self.shift_word = shift
        self.mask = ctrl & 0x1F
        self.residual = (ctrl >> 8) & 1
        self.status_hold = (ctrl >> 11) & 1
        self.exit_far_end = (ctrl >> 12) & 1
        self.last = (ctrl >> 13) & 1
        self.duration = (ctrl >> 16) & 0xFFFF
        self.shifts = [(shift >> (5 * unit)) & 0x1F for unit in range(5)]

    def adapt_ctrl(self):
        # Gain loop and timing loop bits stay clear: fixed gain and ideal timing
        return SOFTWARE | self.mask | (self.residual << 8)


def first_step(start_word, role, phase):
    # SCHED_START: follower in bits 0 to 11, leader from bit 16, 4 bits per phase from SILENT
    base = 16 if role == "leader" else 0
    return (start_word >> (base + 4 * (phase - 1))) & 0xF


def slice_levels(value, training):
    if training:
        return np.where(value >= 1.0, 2.0, np.where(value < -1.0, -2.0, 0.0))
    return np.clip(np.floor(value + 0.5), -2.0, 2.0)


class Link:
    """Line, partner and local transmitter of one port, generated block by block."""

    def __init__(self, problems, total_symbols, rng):
        self.rng = rng
        self.partner_resp = [[problems[p].partner[s] for s in range(PAIRS)] for p in range(PAIRS)]
        self.local_resp = [[problems[p].local[s] for s in range(PAIRS)] for p in range(PAIRS)]
        self.awgn = np.array([np.sqrt(problems[p].x_awgn) for p in range(PAIRS)])
        size = total_symbols + 2 * PAD
        self.partner = np.zeros((PAIRS, size))
        self.tx = np.zeros((PAIRS, size))
        self.x = np.zeros((PAIRS, size))
        self.made = 0

    def symbols(self, mode, count, partner):
        # Training: the partner sends 0 half the time, the local PCS codes are uniform
        if mode == (PARTNER_PAM5 if partner else TX_PAM5):
            return self.rng.integers(-2, 3, (PAIRS, count)).astype(float)
        if mode == (PARTNER_TRAINING if partner else TX_TRAINING):
            if partner:
                pick = self.rng.integers(0, 4, (PAIRS, count))
                return np.where(pick == 0, -2.0, np.where(pick == 3, 2.0, 0.0))
            return 2.0 * self.rng.integers(-1, 2, (PAIRS, count))
        return np.zeros((PAIRS, count))

    def extend(self, count, tx_mode, partner_mode):
        first = self.made + PAD
        last = first + count
        self.partner[:, first:last] = self.symbols(partner_mode, count, True)
        self.tx[:, first:last] = self.symbols(tx_mode, count, False)
        for pair in range(PAIRS):
            total = self.awgn[pair] * self.rng.standard_normal(count)
            # ADC quantization as uniform noise of 1/12 LSB squared, nothing is rounded
            total += self.rng.uniform(-0.5, 0.5, count)
            for source in range(PAIRS):
                for history, response in ((self.partner, self.partner_resp[pair][source]),
                                          (self.tx, self.local_resp[pair][source])):
                    span = len(response)
                    segment = history[source, first - span + 1:last]
                    total += oaconvolve(segment, response, mode="valid")
            self.x[pair, first:last] = total
        self.made += count


class Receiver:
    """Every filter of the four pairs in real units, with the update timing of the block."""

    def __init__(self, link, echo_shift, next_shift, gain_init):
        self.link = link

        # Echo and NEXT as one canceller of 272 taps per pair, with the scale of each tap
        echo_scale = 2.0 ** (np.array(echo_shift, dtype=float) - 3.0)
        next_scale = 2.0 ** (np.array(next_shift, dtype=float) - 3.0)
        taps = EC_TAPS + NEXT_FILTERS * NEXT_TAPS
        self.cancel_scale = np.zeros((PAIRS, taps))
        self.cancel_source = np.zeros((PAIRS, taps), dtype=int)
        self.cancel_lag = np.zeros((PAIRS, taps), dtype=int)
        turn = np.zeros(taps, dtype=int)
        for pair in range(PAIRS):
            self.cancel_scale[pair, :EC_TAPS] = echo_scale[pair]
            self.cancel_scale[pair, EC_TAPS:] = next_scale[pair]
            self.cancel_source[pair, :EC_TAPS] = pair
            self.cancel_lag[pair, :EC_TAPS] = WINDOW_START + np.arange(EC_TAPS)
            turn[:EC_TAPS] = np.arange(EC_TAPS) % 4
            for j in range(NEXT_FILTERS):
                span = slice(EC_TAPS + j * NEXT_TAPS, EC_TAPS + (j + 1) * NEXT_TAPS)
                self.cancel_source[pair, span] = (pair + 1 + j) % PAIRS
                self.cancel_lag[pair, span] = WINDOW_START + np.arange(NEXT_TAPS)
                turn[span] = np.arange(NEXT_TAPS) % 4
        self.cancel_limit = CANCEL_LIMIT * self.cancel_scale * 2.0 ** -18
        self.cancel_turn = np.array([turn == k for k in range(4)], dtype=float)
        self.cancel_mask = np.zeros((2, taps))
        self.cancel_mask[0, :EC_TAPS] = 1.0
        self.cancel_mask[1, EC_TAPS:] = 1.0

        self.taps = taps
        self.gain_init = gain_init
        self.not_main = np.ones(FFE_TAPS)
        self.not_main[FFE_CURSOR] = 0.0
        self.x_window = sliding_window_view(link.x, FFE_TAPS, axis=1)[:, :, ::-1]
        self.history = [deque([0.0] * DFE_TAPS, maxlen=DFE_TAPS) for _ in range(PAIRS)]
        self.reinitialize()

    def reinitialize(self):
        # Set the FFE main tap to 1.0, the gain trim to its start and everything else to zero
        self.ffe = np.zeros((PAIRS, FFE_TAPS))
        self.ffe[:, FFE_CURSOR] = 1.0
        self.gain = np.full(PAIRS, self.gain_init)
        self.cancel = np.zeros((PAIRS, self.taps))
        self.ffe_ring = np.repeat(self.ffe[None], RING, axis=0)
        self.gain_ring = np.repeat(self.gain[None], RING, axis=0)
        self.cancel_ring = np.repeat(self.cancel[None], RING, axis=0)

        # Keep the DFE as plain lists, because it runs symbol by symbol
        self.dfe = [[0.0] * DFE_TAPS for _ in range(PAIRS)]
        self.dfe_ring = [[pair_taps for pair_taps in self.dfe] for _ in range(RING)]

    def linear(self, first_pair):
        """f - E - N of the symbols of BLOCK_PAIRS pairs. Every coefficient that they read was
        written before the first of them, because every such delay is at least BLOCK_PAIRS."""
        pairs = first_pair + np.arange(BLOCK_PAIRS)
        symbols = np.repeat(pairs, 2) * 2 + np.tile([0, 1], BLOCK_PAIRS)
        index = symbols + PAD
        x_taps = self.x_window[:, index + FFE_CURSOR - FFE_TAPS + 1]
        cancel_taps = self.link.tx[self.cancel_source[:, None, :], index[None, :, None] - self.cancel_lag[:, None, :]]

        ffe = np.repeat(self.ffe_ring[(pairs - FFE_DELAY) % RING], 2, axis=0)
        gain = np.repeat(self.gain_ring[(pairs - GAIN_DELAY) % RING], 2, axis=0)
        cancel = np.repeat(self.cancel_ring[(pairs - CANCEL_DELAY) % RING], 2, axis=0)
        s = np.einsum("spk,psk->ps", ffe, x_taps)
        f = np.clip(gain.T * s / 256.0, -FFE_OUT_LIMIT, FFE_OUT_LIMIT - 1.0 / 256.0)
        total = f - np.einsum("spk,psk->ps", cancel, cancel_taps)
        return total, x_taps, cancel_taps, symbols

    def decide(self, first_pair, total, training, dfe_mu):
        """DFE and slicer, symbol by symbol, with the DFE updated as it goes."""
        count = 2 * BLOCK_PAIRS
        rows = total.tolist()
        y = []
        a = []
        for pair in range(PAIRS):
            row = rows[pair]
            history = self.history[pair]
            taps = self.dfe[pair]
            soft = []
            level_row = []
            for position in range(count):
                n = first_pair + (position >> 1)
                if position & 1 == 0:
                    early = self.dfe_ring[(n - DFE_EARLY_DELAY) % RING][pair]
                    late = self.dfe_ring[(n - DFE_LATE_DELAY) % RING][pair]
                    used = late[:2] + early[2:]
                else:
                    used = late[:3] + early[3:]
                value = row[position] - sum(map(mul, used, history))
                value = SUM_LOW if value < SUM_LOW else (SUM_HIGH if value > SUM_HIGH else value)
                if training:
                    level = 2.0 if value >= 1.0 else (-2.0 if value < -1.0 else 0.0)
                else:
                    level = float(min(2, max(-2, math.floor(value + 0.5))))
                mu = dfe_mu[position]
                if mu:
                    step = mu * (value - level)
                    taps = [tap + step * past for tap, past in zip(taps, history)]
                    if max(taps) > DFE_LIMIT or min(taps) < -DFE_LIMIT:
                        taps = [min(DFE_LIMIT, max(-DFE_LIMIT, tap)) for tap in taps]
                history.appendleft(level)
                soft.append(value)
                level_row.append(level)
                if position & 1:
                    self.dfe_ring[n % RING][pair] = taps
            self.dfe[pair] = taps
            y.append(soft)
            a.append(level_row)
        return np.array(y), np.array(a)

    def update(self, first_pair, steps, x_taps, cancel_taps, symbols, a, e, r):
        """FFE, gain trim, echo and NEXT updates of the block's symbols, then the snapshots.
        The updates are summed before the clamp, which differs from a clamp after every update
        only for a coefficient at its limit."""
        mu = np.zeros((5, 2 * BLOCK_PAIRS))
        residual = np.zeros(2 * BLOCK_PAIRS, dtype=bool)
        for position in range(2 * BLOCK_PAIRS):
            step = steps[position // 2]
            residual[position] = step.residual
            for unit in range(5):
                if step.mask >> unit & 1:
                    mu[unit, position] = 2.0 ** -step.shifts[unit]
        cancel_error = np.where(residual[None, :], r, e)
        pair_end = np.arange(1, 2 * BLOCK_PAIRS, 2)

        ffe_delta = np.cumsum(mu[2][None, :, None] * e[:, :, None] * x_taps, axis=1)
        ffe = self.ffe[:, None, :] - (2.0 ** -10) * ffe_delta[:, pair_end] * self.not_main
        gain = self.gain[:, None] - 4.0 * np.cumsum(mu[4][None, :] * e * a, axis=1)[:, pair_end]
        cancel_mu = mu[0][:, None] * self.cancel_mask[0] + mu[1][:, None] * self.cancel_mask[1]
        cancel_mu = cancel_mu * self.cancel_turn[symbols % 4]
        cancel_step = (cancel_error[:, :, None] * cancel_mu[None]) * cancel_taps
        cancel = self.cancel[:, None, :] + self.cancel_scale[:, None, :] * np.cumsum(cancel_step, axis=1)[:, pair_end]

        np.clip(ffe, -FFE_LIMIT, FFE_LIMIT, out=ffe)
        np.clip(gain, 0.0, GAIN_LIMIT, out=gain)
        np.clip(cancel, -self.cancel_limit[:, None, :], self.cancel_limit[:, None, :], out=cancel)
        slots = (first_pair + np.arange(BLOCK_PAIRS)) % RING
        self.ffe_ring[slots] = ffe.transpose(1, 0, 2)
        self.gain_ring[slots] = gain.T
        self.cancel_ring[slots] = cancel.transpose(1, 0, 2)
        self.ffe = ffe[:, -1].copy()
        self.gain = gain[:, -1].copy()
        self.cancel = cancel[:, -1].copy()


# Weights that take an average over the symbols of BLOCK_PAIRS pairs in one product
def average_weights(shift):
    alpha = 2.0 ** -shift
    count = 2 * BLOCK_PAIRS
    keep = (1.0 - alpha) ** np.arange(1, count + 1)
    weights = np.zeros((count, count))
    for k in range(count):
        for i in range(k + 1):
            weights[i, k] = alpha * (1.0 - alpha) ** (k - i)
    return keep, weights


AVERAGE_WEIGHTS = {}


def exponential(values, state, shift):
    # Average of every symbol in order: state += (value - state) / 2**shift
    if shift not in AVERAGE_WEIGHTS:
        AVERAGE_WEIGHTS[shift] = average_weights(shift)
    keep, weights = AVERAGE_WEIGHTS[shift]
    return state[:, None] * keep[None, :] + values @ weights


class Sequencer:
    """Schedule steps, averages, far-end flag, timers and Loc_rcvr_status, in double precision."""

    def __init__(self, role, schedule, start_word):
        self.role = role
        self.schedule = schedule
        self.start_word = start_word
        self.phase = None
        self.index = 0
        self.step = None
        self.timer = 0
        self.minwait = 0
        self.maxwait = 0
        self.expired = False
        self.mse = np.full(PAIRS, AVERAGE_MAX)
        self.signal = np.zeros(PAIRS)
        self.residual = np.zeros(PAIRS)
        self.far_end = False
        self.far_run = 0
        self.status = False
        self.good_run = np.zeros(PAIRS, dtype=int)
        self.fail_run = np.zeros(PAIRS, dtype=int)
        self.events = []

    def restart(self, cycle, phase, expiry=False):
        """Schedule restart at a phase change or a maxwait expiry."""
        entering = phase != self.phase
        self.phase = phase
        self.index = first_step(self.start_word, self.role, phase)
        self.step = self.schedule[self.index]
        self.timer = 0
        self.far_end = False
        self.far_run = 0
        self.good_run[:] = 0
        self.fail_run[:] = 0
        self.expired = False
        if entering:
            self.maxwait = 0

        # Restart the averages in SILENT and TRAINING only, so DATA keeps those of TRAINING
        if phase != DATA:
            self.mse[:] = AVERAGE_MAX
            self.signal[:] = 0.0
            self.residual[:] = 0.0

        # Force NOT_OK at an expiry and when the follower enters TRAINING
        if expiry or (entering and self.role == "follower" and phase == TRAINING):
            self.status = False
        self.events.append((cycle, "maxwait" if expiry else "step", self.index))

    def advance(self, cycle, residual):
        """Steps of BLOCK_PAIRS cycles from the residual averages; returns the step of each."""
        residual = exponential(residual, self.residual, RESIDUAL_SHIFT)
        held = np.concatenate((self.residual[:, None], residual[:, 1:-1:2]), axis=1)
        self.residual = residual[:, -1].copy()
        far = np.all(held >= FAR_END_LEVEL, axis=0)
        steps = []
        for offset in range(BLOCK_PAIRS):
            step = self.step
            steps.append(step)
            ends = (not step.last and self.timer >= step.duration * 256
                    and (self.far_end or not step.exit_far_end))

            # Count the far-end run only in steps that can exit on it
            fires = far[offset] and self.far_run + 1 >= FAR_END_HOLD
            if not step.exit_far_end:
                self.far_run = 0
            else:
                self.far_run = self.far_run + 1 if far[offset] else 0
            if fires and not self.far_end:
                self.far_end = True
                self.events.append((cycle + offset, "far_end", 1))

            if ends:
                self.index = (self.index + 1) % len(self.schedule)
                self.step = self.schedule[self.index]
                self.timer = 0
                self.events.append((cycle + offset + 1, "step", self.index))
            else:
                self.timer += 1
        return steps

    def qualify(self, cycle, steps, e, a, symbol_set):
        """Averages of e and a, the maxwait timer, the good and failing runs and the status."""
        mse = exponential(e * e, self.mse, MSE_SHIFT)
        signal = exponential(a * a, self.signal, SIGNAL_SHIFT)
        held_mse = np.concatenate((self.mse[:, None], mse[:, 1:-1:2]), axis=1)
        held_signal = np.concatenate((self.signal[:, None], signal[:, 1:-1:2]), axis=1)
        self.mse = mse[:, -1].copy()
        self.signal = signal[:, -1].copy()
        level = SIGNAL_LEVEL[symbol_set]
        good = (held_signal >= level) & (held_mse < MSE_OK[symbol_set])
        failing = (held_mse > MSE_FAIL[symbol_set]) | (held_signal < level)
        for offset in range(BLOCK_PAIRS):
            minwait_done = self.minwait >= MINWAIT_CYCLES
            self.minwait += 1

            # Maxwait counts while the status held in the cycle is NOT_OK in SILENT or TRAINING
            if self.status or self.phase == DATA:
                self.maxwait = 0
            elif self.maxwait >= MAXWAIT_CYCLES:
                self.maxwait = 0
                self.expired = True
                self.status = False
                self.good_run[:] = 0
                self.fail_run[:] = 0
                continue
            else:
                self.maxwait += 1
            if steps[offset].status_hold:
                continue

            # Going NOT_OK wins over going OK
            goes_ok = np.all(good[:, offset] & (self.good_run + 1 >= OK_HOLD)) and minwait_done
            goes_bad = np.any(failing[:, offset] & (self.fail_run + 1 >= FAIL_HOLD))
            self.good_run = np.where(good[:, offset], np.minimum(self.good_run + 1, RUN_MAX), 0)
            self.fail_run = np.where(failing[:, offset], np.minimum(self.fail_run + 1, RUN_MAX), 0)
            if goes_bad and self.status:
                self.status = False
                self.events.append((cycle + offset, "ok", 0))
            elif goes_ok and not goes_bad and not self.status:
                self.status = True
                self.events.append((cycle + offset, "ok", 1))


def gain_init_for(problems):
    """Stored GAIN_INIT that brings the mean main cursor to one level with the FFE main tap at 1.0.
    This stands in for the gain loop, which sets the level at the ADC in the real start-up."""
    cursors = [np.max(np.abs(problem.partner[pair])) for pair, problem in enumerate(problems)]
    return int(round(256.0 / np.mean(cursors) * 2.0 ** 16))


def phase_modes(role, phase, partner_on):
    # TX codes and partner symbols in each phase
    if phase == DATA:
        return TX_PAM5, PARTNER_PAM5
    if role == "follower":
        return (TX_ZERO if phase == SILENT else TX_TRAINING), PARTNER_TRAINING
    return TX_TRAINING, (PARTNER_TRAINING if partner_on else PARTNER_SILENT)


def run_startup(problems, echo_shift, next_shift, gain_init, role, data_cycles, partner_start, seed,
                schedule=None, start_word=RESET_SCHED_START, limit_cycles=150000, log=None):
    """Start-up from reset in one role, then data_cycles of DATA. Returns the record of the run."""
    schedule = schedule or [Step(ctrl, shift) for ctrl, shift in RESET_SCHEDULE]
    log = log or (lambda text: print(text, flush=True))
    rng = np.random.default_rng(seed)
    total = limit_cycles + data_cycles + 2 * BLOCK_CYCLES
    link = Link(problems, 2 * total, rng)
    receiver = Receiver(link, echo_shift, next_shift, gain_init)
    sequencer = Sequencer(role, schedule, start_word)

    phase = SILENT if role == "follower" else TRAINING
    block_phase = []
    phase_log = []
    ok_cycles = {}
    data_start = None
    end = None
    error_power = np.zeros((total // BLOCK_CYCLES + 1, PAIRS))
    level_power = np.zeros_like(error_power)
    next_pair = 0
    block = 0
    while end is None or block * BLOCK_CYCLES < end:
        # PHY control acts on the status at block boundaries
        cycle = block * BLOCK_CYCLES
        if sequencer.status and phase != DATA:
            ok_cycles[phase] = cycle
            phase = TRAINING if phase == SILENT else DATA
        if end is None and (phase == DATA or cycle >= limit_cycles):
            data_start = cycle
            end = cycle + data_cycles
        partner_on = partner_start is None or cycle >= partner_start
        tx_mode, partner_mode = phase_modes(role, phase, partner_on)
        if not phase_log or phase_log[-1][1:] != (phase, tx_mode, partner_mode):
            phase_log.append((cycle, phase, tx_mode, partner_mode))
        block_phase.append(phase)
        link.extend(2 * BLOCK_CYCLES, tx_mode, partner_mode)

        # Run four pairs behind the line, because the FFE reads two pairs ahead
        last_pair = (block + 1) * BLOCK_CYCLES - BLOCK_PAIRS
        for first in range(next_pair, last_pair, BLOCK_PAIRS):
            pair_phase = block_phase[first // BLOCK_CYCLES]
            if sequencer.phase != pair_phase:
                sequencer.restart(first + UPDATE_CYCLE, pair_phase)

            # Restart the schedule after an expiry, with fresh coefficients in TRAINING
            if sequencer.expired:
                sequencer.restart(first + UPDATE_CYCLE, pair_phase, expiry=True)
                if pair_phase == TRAINING:
                    receiver.reinitialize()

            training = pair_phase != DATA
            total_sum, x_taps, cancel_taps, symbols = receiver.linear(first)
            r = np.clip(total_sum, SUM_LOW, SUM_HIGH)
            steps = sequencer.advance(first + UPDATE_CYCLE, r * r)
            dfe_mu = np.repeat([2.0 ** (1 - s.shifts[3]) if s.mask & 8 else 0.0 for s in steps], 2)
            y, a = receiver.decide(first, total_sum, training, dfe_mu)
            e = y - a
            receiver.update(first, steps, x_taps, cancel_taps, symbols, a, e, r)
            sequencer.qualify(first + UPDATE_CYCLE, steps, e, a, "training" if training else "pam5")
            error_power[first // BLOCK_CYCLES] += np.sum(e * e, axis=1)
            level_power[first // BLOCK_CYCLES] += np.sum(a * a, axis=1)
        next_pair = last_pair
        if block % 16 == 15:
            levels = level_power[block]
            errors = np.maximum(error_power[block], 1e-300)
            snr = " ".join(f"{10.0 * np.log10(level / error):.1f}" if level > 0.0 else "-"
                           for level, error in zip(levels, errors))
            log(f"bgt_lms_model: {role} cycle {(block + 1) * BLOCK_CYCLES}, phase {phase}, "
                f"step {sequencer.index}, SNR {snr} dB")
        block += 1

    return {
        "role": role,
        "events": sequencer.events,
        "phases": phase_log,
        "ok_cycles": ok_cycles,
        "reached_data": phase == DATA,
        "data_start": data_start,
        "end": end,
        "error_power": error_power,
        "level_power": level_power,
        "receiver": receiver,
    }


def window_snr(record, first_cycle, last_cycle):
    first = first_cycle // BLOCK_CYCLES
    last = last_cycle // BLOCK_CYCLES
    errors = record["error_power"][first:last].sum(axis=0)
    levels = record["level_power"][first:last].sum(axis=0)

    # Report -inf where the partner sent nothing
    with np.errstate(divide="ignore"):
        return 10.0 * np.log10(levels / np.maximum(errors, 1e-300))


def drift_spread(record):
    """Standard deviation of the drift of steady_state, from the run's own window-to-window spread.
    Second differences of the sub-window figures leave a steady trend out of the spread."""
    start = record["data_start"]
    length = record["end"] - start
    edges = [start + length // 2 + index * length // (2 * SPREAD_WINDOWS) for index in range(SPREAD_WINDOWS + 1)]
    with np.errstate(invalid="ignore"):
        snr = np.array([window_snr(record, first, last) for first, last in zip(edges[:-1], edges[1:])])
        bends = np.diff(snr, n=2, axis=0)
        window_sigma = np.sqrt(np.mean(bends * bends, axis=0) / 6.0)

    # The drift subtracts two means of a quarter of the sub-windows each
    return window_sigma * np.sqrt(8.0 / SPREAD_WINDOWS)


def steady_state(record):
    """SNR over the last quarter of DATA, and the drift between its two eighths."""
    start = record["data_start"]
    length = record["end"] - start
    quarter = start + 3 * length // 4
    eighth = start + 7 * length // 8
    snr = window_snr(record, quarter, record["end"])
    drift = window_snr(record, eighth, record["end"]) - window_snr(record, quarter, eighth)
    return snr, drift, quarter


def ser_fixed(problems, thetas, delays, symbols, seed):
    """PAM5 decision errors per pair with fixed double-precision coefficients."""
    rng = np.random.default_rng(seed)
    guard = 256
    link = Link(problems, symbols + 2 * guard, rng)
    link.extend(symbols + 2 * guard, TX_PAM5, PARTNER_PAM5)
    errors = np.zeros(PAIRS, dtype=int)
    for pair in range(PAIRS):
        errors[pair] = count_errors(link, pair, thetas[pair], delays[pair], guard, symbols)
        print(f"bgt_lms_model: SER run, pair {pair}: {errors[pair]} errors in {symbols} symbols")
    return errors


def filter_history(history, taps, offset, first, count):
    # out[i] = sum_k taps[k] * history[first + i + offset - k], history padded by PAD
    full = oaconvolve(history, taps)
    return full[PAD + first + offset:PAD + first + offset + count]


def count_errors(link, pair, theta, delay, first, count):
    """Slicer errors of one pair. Decisions are taken as right, and every stretch that starts
    with an error is replayed with the true decision feedback until twelve decisions in a row
    are right again, so error propagation is counted exactly."""
    ffe = theta[:FFE_TAPS]
    echo = theta[FFE_TAPS:FFE_TAPS + EC_TAPS]
    nxt = theta[FFE_TAPS + EC_TAPS:FFE_TAPS + EC_TAPS + NEXT_FILTERS * NEXT_TAPS]
    dfe = theta[FFE_TAPS + EC_TAPS + NEXT_FILTERS * NEXT_TAPS:]

    # Linear part of y, then the DFE fed with the partner symbols
    linear = filter_history(link.x[pair], ffe, FFE_CURSOR, first, count)
    linear += filter_history(link.tx[pair], echo, -WINDOW_START, first, count)
    for j in range(NEXT_FILTERS):
        source = (pair + 1 + j) % PAIRS
        linear += filter_history(link.tx[source], nxt[j * NEXT_TAPS:(j + 1) * NEXT_TAPS],
                                 -WINDOW_START, first, count)
    feedback = np.concatenate(([0.0], dfe))
    sent = link.partner[pair, PAD + first - delay:PAD + first - delay + count]
    ideal = linear + filter_history(link.partner[pair], feedback, -delay, first, count)
    decided = slice_levels(np.clip(ideal, SUM_LOW, SUM_HIGH), False)

    errors = 0
    wrong = np.flatnonzero(decided != sent)
    position = 0
    history = sent.copy()
    for start in wrong:
        if start < position:
            continue
        run = 0
        m = start
        while m < count and run < DFE_TAPS:
            past = history[max(m - DFE_TAPS, 0):m][::-1]
            value = linear[m] + np.dot(dfe[:len(past)], past)
            history[m] = slice_levels(np.clip(value, SUM_LOW, SUM_HIGH), False)
            if history[m] != sent[m]:
                errors += 1
                run = 0
            else:
                run += 1
            m += 1
        position = m
    return errors
