#!/usr/bin/env python3
# Bourget-DSP double-precision LMS receiver model

import argparse
import math
import multiprocessing
import sys
import time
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
FFE_STORED_LIMIT = 524255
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
    (0x0020_4C1F, 0x0094_9D08),
    (0x0000_641F, 0x00A5_214A),
    (0x0010_0020, 0x0000_0000),
    (0x0020_0103, 0x0000_00E7),
    (0x0010_1103, 0x0000_014A),
    (0x0040_0173, 0x0080_0108),
    (0x0020_011B, 0x0084_154A),
    (0x0020_001F, 0x0094_9D29),
    (0x0000_A01F, 0x00A5_214A),
    (0x0000_241F, 0x00A5_214A),
]
RESET_SCHED_START = 0x0F8F_0F30

# Sequencer registers
# These are the reset values except OK_HOLD and the training MSE_OK, which
# are 0x0800 and 0x0010_3000 here against 0x2000 and 0x0008_2000 in the block.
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


def ffe_init_tap(word):
    # Stored FFE start as an init register holds it: 20 bits, two's complement, clamped
    value = word & 0xFFFFF
    if value >= 1 << 19:
        value -= 1 << 20
    return max(-FFE_STORED_LIMIT, min(FFE_STORED_LIMIT, value)) / 2.0 ** 18


def first_step(start_word, role, phase):
    # SCHED_START: follower in bits 0 to 11, leader from bit 16, 4 bits per phase from SILENT
    base = 16 if role == "leader" else 0
    return (start_word >> (base + 4 * (phase - 1))) & 0xF


def slice_levels(value, training):
    if training:
        return np.where(value >= 1.0, 2.0, np.where(value < -1.0, -2.0, 0.0))
    return np.clip(np.floor(value + 0.5), -2.0, 2.0)


def canceller_map():
    """Echo and NEXT as one canceller of 272 taps per pair: source pair, lag and update turn per tap."""
    taps = EC_TAPS + NEXT_FILTERS * NEXT_TAPS
    source = np.zeros((PAIRS, taps), dtype=np.int64)
    lag = np.zeros((PAIRS, taps), dtype=np.int64)
    turn = np.zeros(taps, dtype=np.int64)
    for pair in range(PAIRS):
        source[pair, :EC_TAPS] = pair
        lag[pair, :EC_TAPS] = WINDOW_START + np.arange(EC_TAPS)
        turn[:EC_TAPS] = np.arange(EC_TAPS) % 4
        for j in range(NEXT_FILTERS):
            span = slice(EC_TAPS + j * NEXT_TAPS, EC_TAPS + (j + 1) * NEXT_TAPS)
            source[pair, span] = (pair + 1 + j) % PAIRS
            lag[pair, span] = WINDOW_START + np.arange(NEXT_TAPS)
            turn[span] = np.arange(NEXT_TAPS) % 4
    return taps, source, lag, np.array([turn == k for k in range(4)], dtype=float)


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
        taps, self.cancel_source, self.cancel_lag, self.cancel_turn = canceller_map()
        self.cancel_scale = np.zeros((PAIRS, taps))
        self.cancel_scale[:, :EC_TAPS] = echo_scale[:, None]
        self.cancel_scale[:, EC_TAPS:] = next_scale[:, None]
        self.cancel_limit = CANCEL_LIMIT * self.cancel_scale * 2.0 ** -18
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


# Cycle model of the whole port
#
# The batch axis holds independent start-ups (channel, role, phase, offset,
# level), so the Python cost of a cycle is paid once for all of them.

PHASES = 128
AFE_COMMAND_DELAY = 3
GAIN_COMP_DELAY = 9
DAC_SHIFT = 8
PARTNER_TAPS = 64
PARTNER_LOOKAHEAD = 4
SAMPLE_RING = 64
RAIL_RING = 32
HOLDOFF_FIRST = 7
HOLDOFF_LAST = 21
DETECTOR_DEPTH = 2
TX_PAD = 256
SILENT_ALLOWANCE = 32768
DATA_SYMBOLS = 16000
SETTLED_CYCLES = 4096
STARTUP_TARGET_CYCLES = 150000
POOL_BLOCK = 4096

HOLD = 0
ACQUIRE = 1
TRACK = 2
COAST = 3

IDLE = 0
IDLE_STEP = 16
IDLE_CYCLES = 64

# Windup restart of the follower's frequency in SILENT, at 7/8 of 256 * FREQ_LIMIT
WINDUP_HOLD = 4096
WINDUP_FRACTION = 224

# Register reset values used by the cycle model
RESET_REGISTERS = {
    "ffe_main_init": 0x0004_0000,
    # Start of FFE tap P-1 for the start-up study only, the block has no such register
    "ffe_pre_init": 0,
    # Second FFE start of a leader's pair, taps P-1, P-2 and P+1 (0.75, 0 and -0.25)
    "alt_pre_init": 0x0003_0000,
    "alt_pre2_init": 0,
    "alt_post_init": 0x000F_0000,

    # Start choice at the end of select_step when 256 * A_pre > select_ratio * A_pol, off at 0.
    # The trim is scaled by alt_gain_scale / 256.
    "select_step": 0,
    "select_ratio": 0,
    "alt_gain_scale": 256,
    "precursor_shift": 8,

    # Collapse restart, off with both holds at 0. A pair
    # failing (collapse_rule 0) or not good (1) for collapse_hold cycles, or not good for
    # collapse_slow_hold cycles, in a step of the collapse_steps mask starts from its other FFE
    # start, and the schedule goes back to collapse_jump (16 keeps the step). A nonzero
    # collapse_gain restarts the trim at the lowest trim of the other pairs times
    # collapse_gain / 256 instead of GAIN_INIT.
    "collapse_hold": 0x2000,
    "collapse_slow_hold": 0x8000,
    "collapse_steps": 0x4000,
    "collapse_rule": 0,
    "collapse_jump": 12,
    "collapse_gain": 0,
    "gain_init": 0x0003_0000,
    "afe_phase": 0,
    "afe_gain": 32,
    "timing_gain": 0x0005_9CA4,
    "timing_scale": (16, 16),
    "timing_target": (0, 0),
    "freq_limit": 0x1000,
    "agc_window": 8,
    "rail_limit": 16,
    "agc_low": 160,
    "agc_high": 320,
    "minwait": 0x0004,
    "maxwait": 0x0400,
    "ok_hold": 0x2000,
    "fail_hold": 0x0800,
    "far_end_hold": 0x0400,
    "mse_shift": 10,
    "signal_shift": 8,
    "residual_shift": 8,
    "status_pairs": 0xF,
    "timing_pairs": 0xF,
    "mse_ok": (0x0008_2000, 0x0008_2000),
    "mse_fail": (0x0010_3000, 0x0033_3000),
    "signal": (0x0080_0000, 0x0080_0000),
    "far_end_level": 0x0019_0000,
    "mse_gate": 0x0020_4D5C,
    # Blind error of the study only, for the steps with STEP_CTRL[7] set: kind, units (FFE 4, DFE 8,
    # gain trim 16) and the reliability limit in levels times 256
    "blind_kind": 0,
    "blind_units": 0x0C,
    "blind_limit": 128,
    "sato_level": 512,
    "cma_radius": 1024,
    # Feed the DFE with the two-level decision sgn(y) in those steps (1) instead of the training decision (0)
    "blind_decide": 0,
    "schedule": RESET_SCHEDULE,
    "sched_start": RESET_SCHED_START,
}

# Blind error kinds of the study
BLIND_SATO = 0
BLIND_CMA = 1
BLIND_STOP_AND_GO = 2
BLIND_RELIABLE = 3


def blind_error(y, e, regs):
    """Error of the FFE, DFE and gain trim in a blind step, from the slicer input and error.
    The training set gives E[a**2] / E[|a|] = 2 for the Sato level (sato_level 512) and
    E[a**4] / E[a**2] = 4 for the constant modulus (cma_radius 1024), both in 1/256 units."""
    kind = regs["blind_kind"]
    level = regs["sato_level"] / 256.0
    sato = y - np.where(y >= 0.0, level, -level)
    if kind == BLIND_SATO:
        return sato
    if kind == BLIND_CMA:
        # Divide by 4 so that the slope at the training levels is 2 with R = 4, and clamp to the error range
        radius = regs["cma_radius"] / 256.0
        return np.clip(y * (y * y - radius) / 4.0, SUM_LOW, SUM_HIGH)
    if kind == BLIND_STOP_AND_GO:
        return np.where(np.sign(sato) == np.sign(e), e, 0.0)
    return np.where(np.abs(e) < regs["blind_limit"] / 256.0, e, 0.0)

# Cycles into the leader's first step 14 at which the pair SNR is noted
CHECKPOINTS = (0, 8192, 16384, 32768, 49152, 65536)

# Near full scale the echo and NEXT are 12 dB down and the gain loop aims near the rails
FULL_SCALE_ECHO = 0.25
FULL_SCALE_BAND = (384, 480)

GAIN_UP_FACTOR = 62757.0 / 65536.0
GAIN_DOWN_FACTOR = 68438.0 / 65536.0


class GridPoint:
    """One start-up: channel, role, starting or programmed phase, partner offset and level."""

    def __init__(self, channel, echo_shift, next_shift, design_phase, role, afe_phase=0, ppm=0.0,
                 full_scale=False, partner_delay=4000, seed=1, label=""):
        self.channel = channel
        self.echo_shift = echo_shift
        self.next_shift = next_shift
        self.design_phase = design_phase
        self.role = role
        self.afe_phase = afe_phase
        self.ppm = ppm
        self.full_scale = full_scale
        self.partner_delay = partner_delay
        self.seed = seed
        self.label = label


def design_position(phase):
    return phase if phase <= PHASES // 2 else phase - PHASES


def step_tables(schedule):
    # Decode the 16 steps and the idle step into arrays indexed by step
    count = len(schedule) + 1
    fields = {name: np.zeros(count, dtype=np.int64) for name in
              ("mask", "agc", "agc_down", "residual", "timing", "status_hold", "exit_far_end", "last",
               "duration", "gate", "blind")}
    shifts = np.zeros((count, 5))
    for index, (ctrl, shift) in enumerate(schedule):
        fields["mask"][index] = ctrl & 0x1F
        fields["agc"][index] = (ctrl >> 5) & 1
        fields["agc_down"][index] = (ctrl >> 6) & 1
        fields["residual"][index] = (ctrl >> 8) & 1
        fields["timing"][index] = (ctrl >> 9) & 3
        fields["status_hold"][index] = (ctrl >> 11) & 1
        fields["exit_far_end"][index] = (ctrl >> 12) & 1
        fields["last"][index] = (ctrl >> 13) & 1
        fields["duration"][index] = (ctrl >> 16) & 0xFFFF
        fields["gate"][index] = (ctrl >> 14) & 1
        fields["blind"][index] = (ctrl >> 7) & 1
        shifts[index] = [(shift >> (5 * unit)) & 0x1F for unit in range(5)]
    fields["last"][count - 1] = 1
    fields["mu"] = 2.0 ** -shifts
    return fields


class PortBatch:
    """Every pair of a batch of ports, cycle by cycle, with the outside world of the testbench."""

    def __init__(self, points, registers=None, limit_cycles=150000, data_cycles=16384, seed=1, gate_coast=False,
                 windup_restart=True):
        self.points = points
        self.gate_coast = gate_coast
        self.windup_restart = windup_restart
        self.regs = dict(RESET_REGISTERS)
        self.regs.update(registers or {})
        self.limit_cycles = limit_cycles
        self.data_cycles = data_cycles
        batch = len(points)
        self.batch = batch
        self.rng = np.random.default_rng(seed)
        self.pools = {}
        self.pool_index = {}
        self.steps = step_tables(self.regs["schedule"])
        self.first_steps = np.full((2, 4), IDLE_STEP, dtype=np.int64)
        for leader, role in enumerate(("follower", "leader")):
            for phase in (SILENT, TRAINING, DATA):
                self.first_steps[leader, phase] = first_step(self.regs["sched_start"], role, phase)
        self.levels = {name: np.array(self.regs[name], dtype=float) * AVERAGE_LSB
                       for name in ("signal", "mse_ok", "mse_fail")}
        self.counted = ((self.regs["status_pairs"] >> np.arange(PAIRS)) & 1).astype(bool)[None, :]
        self.timing_pairs = ((self.regs["timing_pairs"] >> np.arange(PAIRS)) & 1).astype(float)[None, :]
        self.load_channels()
        self.build_canceller_maps()
        self.lane_rows = np.tile(np.arange(batch), 2)
        self.source_index = np.arange(PAIRS)[None, :, None]
        self.tap_index = np.arange(PARTNER_TAPS)[None, None, :]

        # Line and symbol histories
        self.total_cycles = limit_cycles + data_cycles + SILENT_ALLOWANCE
        length = 2 * self.total_cycles + 4 * TX_PAD
        self.symbol_count = length
        self.tx = np.zeros((batch, PAIRS, length), dtype=np.int8)
        self.partner = np.zeros((batch, PAIRS, length + 4096), dtype=np.int8)
        self.partner_next = np.zeros(batch, dtype=np.int64)
        self.x_ring = np.zeros((batch, PAIRS, SAMPLE_RING))
        self.time_ring = np.zeros((batch, SAMPLE_RING))
        self.rail_ring = np.zeros((batch, PAIRS, RAIL_RING), dtype=bool)
        self.reset_state()

    def load_channels(self):
        batch = self.batch
        self.far_table = np.zeros((batch, PAIRS, PAIRS, PHASES + 1, PARTNER_TAPS))
        echo_length = 176 + DAC_SHIFT + 2
        self.echo_filter = np.zeros((batch, PAIRS, PAIRS, echo_length))
        self.echo_lag = np.zeros(batch, dtype=np.int64)
        self.noise_rms = np.zeros(batch)
        self.adc_noise_rms = np.zeros(batch)
        self.echo_scale = np.ones(batch)
        self.arrival = np.zeros(batch)
        self.ratio = np.ones(batch)
        self.cancel_shift = np.zeros((batch, PAIRS, 2))
        for b, point in enumerate(self.points):
            channel = point.channel
            position = design_position(point.design_phase)
            for rx in range(PAIRS):
                for source in range(PAIRS):
                    kind = "il" if source == rx else "fext"
                    table = channel.paths[(kind, rx, source)]
                    # Line channels hold fewer taps than the cable's
                    taps = min(table.shape[1], PARTNER_TAPS)
                    self.far_table[b, rx, source, :PHASES, :taps] = table[:, :taps]
                    self.far_table[b, rx, source, PHASES, 1:taps + 1] = table[0, :min(taps, PARTNER_TAPS - 1)]

                    # Echo and NEXT through the shaper, taken at the fixed loop-timed position
                    kind = "echo" if source == rx else "next"
                    line = channel.paths[(kind, rx, source)][position % PHASES]
                    shaped = np.convolve(line, [0.75, 0.25])
                    start = DAC_SHIFT - (position >> 7)
                    self.echo_filter[b, rx, source, start:start + len(shaped)] = shaped
            self.noise_rms[b] = channel.noise_rms
            self.adc_noise_rms[b] = channel.header.get(("adc_noise_rms", 0), 0.0)
            self.echo_scale[b] = FULL_SCALE_ECHO if point.full_scale else 1.0
            self.arrival[b] = position / PHASES
            self.ratio[b] = 1.0 / (1.0 + point.ppm * 1e-6) if point.role == "follower" else 1.0
            self.cancel_shift[b, :, 0] = point.echo_shift
            self.cancel_shift[b, :, 1] = point.next_shift
        self.echo_length = echo_length

    def build_canceller_maps(self):
        taps, self.cancel_source, self.cancel_lag, self.cancel_turn = canceller_map()
        self.cancel_is_next = np.zeros(taps, dtype=bool)
        self.cancel_is_next[EC_TAPS:] = True
        scale = 2.0 ** (np.where(self.cancel_is_next[None, None, :], self.cancel_shift[:, :, 1:2],
                                 self.cancel_shift[:, :, 0:1]) - 3.0)
        self.cancel_scale = scale
        self.cancel_limit = CANCEL_LIMIT * scale * 2.0 ** -18
        self.taps = taps
        self.not_main = np.ones(FFE_TAPS)
        self.not_main[FFE_CURSOR] = 0.0

    def reset_state(self):
        batch = self.batch
        regs = self.regs
        self.ffe_main = regs["ffe_main_init"] / 2.0 ** 18
        self.ffe_pre = ffe_init_tap(regs["ffe_pre_init"])
        self.alt_pre = ffe_init_tap(regs["alt_pre_init"])
        self.alt_pre2 = ffe_init_tap(regs["alt_pre2_init"])
        self.alt_post = ffe_init_tap(regs["alt_post_init"])
        self.gain_start = regs["gain_init"] / 2.0 ** 16
        self.ffe = np.zeros((batch, PAIRS, FFE_TAPS))
        self.ffe[:, :, FFE_CURSOR] = self.ffe_main
        self.ffe[:, :, FFE_CURSOR - 1] = self.ffe_pre
        self.gain = np.full((batch, PAIRS), self.gain_start)
        self.cancel = np.zeros((batch, PAIRS, self.taps))
        self.dfe = np.zeros((batch, PAIRS, DFE_TAPS))
        self.ffe_ring = np.repeat(self.ffe[None], RING, axis=0)
        self.gain_ring = np.repeat(self.gain[None], RING, axis=0)
        self.cancel_ring = np.repeat(self.cancel[None], RING, axis=0)
        self.dfe_ring = np.repeat(self.dfe[None], RING, axis=0)
        self.history = np.zeros((batch, PAIRS, DFE_TAPS))
        self.last_r = np.zeros((batch, PAIRS))
        self.last_a = np.zeros((batch, PAIRS))

        # Timing loop, phase command and AFE
        start = np.array([point.afe_phase for point in self.points], dtype=float)
        self.phi = start.copy()
        self.freq = np.zeros(batch)
        self.detector = np.zeros((DETECTOR_DEPTH, batch))
        self.holdoff_delay = np.zeros((DETECTOR_DEPTH, batch), dtype=bool)
        self.command = start.astype(np.int64)
        self.port_phase = [self.command.copy() for _ in range(AFE_COMMAND_DELAY + 2)]
        self.position = np.array([design_position(point.afe_phase) for point in self.points], dtype=np.int64)
        self.slips = np.zeros((batch, 2), dtype=np.int64)
        self.freq_clamps = np.zeros(batch, dtype=np.int64)
        self.gate_coasts = np.zeros(batch, dtype=np.int64)

        # Gain loop
        self.gain_code = np.full(batch, regs["afe_gain"], dtype=np.int64)
        self.agc_low = np.array([FULL_SCALE_BAND[0] if point.full_scale else regs["agc_low"] for point in self.points])
        self.agc_high = np.array([FULL_SCALE_BAND[1] if point.full_scale else regs["agc_high"]
                                  for point in self.points])
        self.code_history = [self.gain_code.copy() for _ in range(AFE_COMMAND_DELAY + 2)]
        self.window_peak = np.zeros(batch)
        self.window_rails = np.zeros(batch, dtype=np.int64)
        self.rail_windows = np.zeros(batch, dtype=np.int64)
        self.compensation = np.zeros((GAIN_COMP_DELAY + 1, batch))
        self.rail_steps = np.zeros(batch, dtype=np.int64)

        # Sequencer
        self.phase = np.zeros(batch, dtype=np.int64)
        self.last_phase = np.zeros(batch, dtype=np.int64)
        self.role_leader = np.array([point.role == "leader" for point in self.points])
        self.step = np.full(batch, IDLE_STEP, dtype=np.int64)
        self.step_timer = np.zeros(batch, dtype=np.int64)
        self.far_end = np.zeros(batch, dtype=bool)
        self.far_run = np.zeros(batch, dtype=np.int64)
        self.mse = np.full((batch, PAIRS), AVERAGE_MAX)
        self.signal = np.zeros((batch, PAIRS))
        self.residual = np.zeros((batch, PAIRS))
        self.polarity = np.zeros((batch, PAIRS))
        self.precursor = np.zeros((batch, PAIRS))
        self.alt_start = np.zeros((batch, PAIRS), dtype=bool)
        self.collapse_run = np.zeros((batch, PAIRS), dtype=np.int64)
        self.slow_run = np.zeros((batch, PAIRS), dtype=np.int64)
        self.collapse_restarts = np.zeros((batch, PAIRS), dtype=np.int64)
        self.ratio_probe = np.full((batch, 2, PAIRS), np.nan)
        self.checkpoints = np.full((batch, len(CHECKPOINTS), PAIRS), np.nan)
        self.collapse_jumps = np.zeros(batch, dtype=np.int64)
        self.status = np.zeros(batch, dtype=bool)
        self.good_run = np.zeros((batch, PAIRS), dtype=np.int64)
        self.fail_run = np.zeros((batch, PAIRS), dtype=np.int64)
        self.negated_run = np.zeros((batch, PAIRS), dtype=np.int64)
        self.negated_restarts = np.zeros(batch, dtype=np.int64)
        self.minwait = np.zeros(batch, dtype=np.int64)
        self.maxwait = np.zeros(batch, dtype=np.int64)
        self.maxwait_expiries = np.zeros(batch, dtype=np.int64)
        self.windup_run = np.zeros(batch, dtype=np.int64)
        self.windup_restarts = np.zeros(batch, dtype=np.int64)
        self.windup_first = np.full(batch, -1, dtype=np.int64)

        # PHY control of both ends, which leave IDLE after IDLE_CYCLES
        self.dut_state = np.full(batch, IDLE, dtype=np.int64)
        self.dut_state_held = self.dut_state.copy()
        self.partner_state = np.full(batch, IDLE, dtype=np.int64)
        self.state_start = np.zeros(batch, dtype=np.int64)
        self.partner_start = np.zeros(batch, dtype=np.int64)
        self.signal_start = np.full(batch, -1, dtype=np.int64)
        self.partner_ok = np.zeros(batch, dtype=bool)
        self.partner_delay = np.array([point.partner_delay for point in self.points], dtype=np.int64)
        self.port_status = np.zeros(batch, dtype=bool)

        # Records
        self.training_entry = np.full(batch, -1, dtype=np.int64)
        self.data_entry = np.full(batch, -1, dtype=np.int64)
        self.ok_cycle = np.full(batch, -1, dtype=np.int64)
        self.ok_snr = np.full((batch, PAIRS), np.nan)
        self.ok_polarity = np.full(batch, np.nan)
        self.negative_qualified = np.zeros(batch, dtype=bool)
        self.drops = np.zeros(batch, dtype=np.int64)
        self.error_power = np.zeros((batch, PAIRS))
        self.level_power = np.zeros((batch, PAIRS))
        self.data_decisions = np.zeros((batch, PAIRS, DATA_SYMBOLS), dtype=np.int8)
        self.data_reference = np.zeros((batch, DATA_SYMBOLS), dtype=np.int64)
        self.data_count = np.zeros(batch, dtype=np.int64)
        self.data_phase0 = np.zeros(batch)

    # Outside world of one cycle

    def phy_control(self, cycle):
        """Both ends of PHY control on the status of the previous cycle, as the testbench runs them."""
        status = self.port_status
        if cycle == IDLE_CYCLES:
            self.dut_state = np.where(self.role_leader, TRAINING, SILENT)
            self.partner_state = np.where(self.role_leader, SILENT, TRAINING)
            self.training_entry = np.where(self.role_leader, cycle, -1)
            self.state_start[:] = cycle
            self.partner_start[:] = cycle
        dwell = cycle - self.state_start >= 64
        starts_signal = (self.signal_start < 0) & ((self.dut_state == TRAINING) | (self.dut_state == DATA))
        self.signal_start = np.where(starts_signal, cycle, self.signal_start)
        self.partner_ok |= (self.signal_start >= 0) & (cycle - self.signal_start >= self.partner_delay)

        to_training = (self.dut_state == SILENT) & status & dwell
        to_data = (self.dut_state == TRAINING) & status & self.partner_ok & dwell
        dropped = (self.dut_state == DATA) & ~status
        self.training_entry = np.where(to_training, cycle, self.training_entry)
        self.data_entry = np.where(to_data, cycle, self.data_entry)
        self.drops += dropped
        self.dut_state = np.where(to_training, TRAINING, np.where(to_data, DATA, self.dut_state))
        self.state_start = np.where(to_training | to_data, cycle, self.state_start)

        # A drop in DATA ends the measurement of that point, so the port stays in DATA here
        partner_dwell = cycle - self.partner_start >= 64
        partner_training = (self.partner_state == SILENT) & self.partner_ok & partner_dwell
        partner_data = (self.partner_state == TRAINING) & self.partner_ok & status & partner_dwell
        self.partner_state = np.where(partner_training, TRAINING,
                                      np.where(partner_data, DATA, self.partner_state))
        self.partner_start = np.where(partner_training | partner_data, cycle, self.partner_start)

    def draw(self, kind):
        # Take symbols and noise from blocks drawn ahead, so the generator runs once per block
        pool = self.pools.get(kind)
        if pool is None or self.pool_index[kind] >= len(pool):
            if kind in ("noise", "adc_noise"):
                pool = self.rng.standard_normal((POOL_BLOCK, self.batch, PAIRS))
            else:
                pool = self.rng.integers(0, 20, (POOL_BLOCK, self.batch, PAIRS))
            self.pools[kind] = pool
            self.pool_index[kind] = 0
        value = pool[self.pool_index[kind]]
        self.pool_index[kind] += 1
        return value

    def symbols(self, state):
        # One draw gives a PAM5 level (value mod 5) and an independent training pick (value mod 4)
        value = self.draw("symbols")
        pick = value % 4
        training = np.where(pick == 0, -2, np.where(pick == 3, 2, 0))
        return np.where(state == DATA, value % 5 - 2, np.where(state == TRAINING, training, 0))

    def partner_symbols(self, newest):
        # Draw every partner symbol up to newest in the mode of the partner's state
        batch_index = np.arange(self.batch)
        while True:
            need = self.partner_next <= newest
            if not need.any():
                return
            symbol = self.symbols(self.partner_state[:, None])
            rows = batch_index[need]
            self.partner[rows, :, self.partner_next[need]] = symbol[need]
            self.partner_next[need] += 1

    def sample(self, cycle):
        """AFE step and the ADC samples of both lanes."""
        target = self.port_phase[0]
        distance = (target - self.position) % PHASES
        self.position += np.where(distance == 0, 0, np.where(distance <= PHASES // 2, 1, -1))
        afe_gain = 2.0 ** ((self.code_history[0] - 32) / 16.0)

        # Partner time of both samples, and every partner symbol that they reach
        index = 2 * cycle + np.arange(2)[:, None]
        partner_time = (index + self.position[None, :] / PHASES) * self.ratio + self.arrival
        newest = np.floor(partner_time).astype(np.int64)
        self.partner_symbols(int(newest.max()) + 1 + PARTNER_LOOKAHEAD)
        self.tx[:, :, 2 * cycle + TX_PAD] = self.symbols(self.dut_state[:, None])
        self.tx[:, :, 2 * cycle + 1 + TX_PAD] = self.symbols(self.dut_state[:, None])

        # Far end between two phase codes, as the testbench interpolates it
        code = (partner_time - newest) * PHASES
        row = np.floor(code).astype(np.int64).ravel()
        weight = (code.ravel() - row)[:, None, None, None]
        rows = self.lane_rows
        table = (1.0 - weight) * self.far_table[rows, :, :, row] + weight * self.far_table[rows, :, :, row + 1]
        window = self.partner[rows[:, None, None], self.source_index, newest.ravel()[:, None, None] - self.tap_index]
        value = np.einsum("brst,bst->br", table, window.astype(float)).reshape(2, self.batch, PAIRS)

        # Echo and NEXT from the local transmitter
        last = 2 * cycle + 1 + TX_PAD
        local = self.tx[:, :, last - self.echo_length:last + 1][:, :, ::-1].astype(float)
        echo = np.stack((np.einsum("brst,bst->br", self.echo_filter, local[:, :, 1:]),
                         np.einsum("brst,bst->br", self.echo_filter, local[:, :, :-1])))
        value += self.echo_scale[:, None] * echo
        value += self.noise_rms[:, None] * np.stack((self.draw("noise"), self.draw("noise")))

        gained = value * afe_gain[:, None]

        # Add the ADC noise of a line channel after the gain, drawn only when a point has it
        if self.adc_noise_rms.any():
            gained += self.adc_noise_rms[:, None] * np.stack((self.draw("adc_noise"), self.draw("adc_noise")))
        sample = np.clip(np.floor(gained + 0.5), -512.0, 511.0)
        rail = (sample >= 511.0) | (sample <= -512.0)
        self.window_rails += rail.sum(axis=(0, 2))
        self.window_peak = np.maximum(self.window_peak, np.abs(sample).max(axis=(0, 2)))
        self.x_ring[:, :, (2 * cycle) % SAMPLE_RING] = sample[0]
        self.x_ring[:, :, (2 * cycle + 1) % SAMPLE_RING] = sample[1]
        self.time_ring[:, (2 * cycle) % SAMPLE_RING] = partner_time[0]
        self.time_ring[:, (2 * cycle + 1) % SAMPLE_RING] = partner_time[1]
        self.rail_ring[:, :, cycle % RAIL_RING] = rail.any(axis=0)

    # Receiver of one cycle

    def holdoff(self, cycle):
        # Rail samples of cycles c - 21 to c - 7 hold the pair off
        slots = (cycle - np.arange(HOLDOFF_FIRST, HOLDOFF_LAST + 1)) % RAIL_RING
        return self.rail_ring[:, :, slots].any(axis=2)

    def receive(self, cycle, held_off, training, two_level=None):
        """Symbols 2n and 2n + 1 with n = cycle - 9, whose updates are computed in this cycle."""
        n = cycle - UPDATE_CYCLE
        ffe_used = self.ffe_ring[(n + 2) % RING]
        cancel_used = self.cancel_ring[(n + 3) % RING]
        gain_used = self.gain_ring[(n + 4) % RING]
        early = self.dfe_ring[(n + 6) % RING]
        late = self.dfe_ring[(n + 7) % RING]
        lanes = []
        for lane in range(2):
            m = 2 * n + lane
            x_taps = self.x_ring[:, :, (m + FFE_CURSOR - np.arange(FFE_TAPS)) % SAMPLE_RING]
            cancel_taps = self.tx[:, self.cancel_source, m + TX_PAD - self.cancel_lag].astype(float)
            s = np.einsum("bpk,bpk->bp", ffe_used, x_taps)
            f = np.clip(gain_used * s / 256.0, -FFE_OUT_LIMIT, FFE_OUT_LIMIT - 1.0 / 256.0)
            total = f - np.einsum("bpk,bpk->bp", cancel_used, cancel_taps)
            r = np.clip(total, SUM_LOW, SUM_HIGH)
            used = early.copy()
            used[:, :, :2 + lane] = late[:, :, :2 + lane]
            y = np.clip(total - np.einsum("bpk,bpk->bp", used, self.history), SUM_LOW, SUM_HIGH)
            a = np.where(training[:, None], np.where(y >= 1.0, 2.0, np.where(y < -1.0, -2.0, 0.0)),
                         np.clip(np.floor(y + 0.5), -2.0, 2.0))
            lanes.append((x_taps, cancel_taps, self.history.copy(), a, y - a, r, m))

            # Feed the DFE with the sign of y in a blind step of the study, if asked
            fed = a if two_level is None else np.where(two_level[:, None], np.where(y >= 0.0, 2.0, -2.0), a)
            self.history = np.concatenate((fed[:, :, None], self.history[:, :, :-1]), axis=2)
        return lanes

    def gated(self, step):
        # FFE, DFE and gain trim of a pair wait while its MSE is at or above MSE_GATE in a gated step
        level = self.regs["mse_gate"] * AVERAGE_LSB
        return self.steps["gate"][step].astype(bool)[:, None] & (self.mse >= level)

    def adapt(self, cycle, lanes, held_off, mask, mu, residual, gated, blind=None):
        """LMS updates of the cycle, then the gain compensation, which wins over the gain update."""
        regs = self.regs
        free = ~held_off
        if blind is None:
            blind = np.zeros(self.batch, dtype=bool)
        blind_unit = [blind[:, None] & bool(regs["blind_units"] >> unit & 1) for unit in range(5)]
        rate = [mu[:, unit, None] * (((mask[:, None] >> unit) & 1).astype(bool) & free & (~gated if unit >= 2 else True))
                for unit in range(5)]
        gain_before = self.gain.copy()
        cancel_rate = self.cancel_scale * (rate[0][:, :, None] * ~self.cancel_is_next
                                           + rate[1][:, :, None] * self.cancel_is_next)
        ffe_step = 0.0
        gain_step = 0.0
        cancel_step = 0.0
        dfe_step = 0.0
        for x_taps, cancel_taps, history, a, e, r, m in lanes:
            # Swap in the blind error for the chosen units of a blind step
            eb = blind_error(e + a, e, regs) if blind.any() else e
            ffe_step = ffe_step + (rate[2] * np.where(blind_unit[2], eb, e))[:, :, None] * x_taps
            gain_step = gain_step + rate[4] * np.where(blind_unit[4], eb, e) * a
            error = np.where(residual[:, None], r, e)
            cancel_step = cancel_step + (error[:, :, None] * self.cancel_turn[m % 4]) * cancel_taps
            dfe_step = dfe_step + (rate[3] * np.where(blind_unit[3], eb, e))[:, :, None] * history
        self.ffe -= (2.0 ** -10 * self.not_main) * ffe_step
        self.gain -= 4.0 * gain_step
        self.cancel += cancel_rate * cancel_step
        self.dfe += 2.0 * dfe_step
        np.clip(self.ffe, -FFE_LIMIT, FFE_LIMIT, out=self.ffe)
        np.clip(self.gain, 0.0, GAIN_LIMIT, out=self.gain)
        np.clip(self.cancel, -self.cancel_limit, self.cancel_limit, out=self.cancel)
        np.clip(self.dfe, -DFE_LIMIT, DFE_LIMIT, out=self.dfe)

        factor = self.compensation[cycle % (GAIN_COMP_DELAY + 1)]
        compensate = factor != 0.0
        if compensate.any():
            self.gain = np.where(compensate[:, None], np.clip(gain_before * factor[:, None], 0.0, GAIN_LIMIT),
                                 self.gain)
        self.compensation[cycle % (GAIN_COMP_DELAY + 1)] = 0.0

    def reinitialize(self, rows, keep_equalizer):
        # The follower keeps its FFE, DFE and gain trim over a TRAINING restart
        fresh = rows & ~keep_equalizer
        self.reinitialize_equalizer(np.repeat(fresh[:, None], PAIRS, axis=1))
        self.cancel[rows] = 0.0

    def reinitialize_equalizer(self, pairs):
        # FFE, DFE and gain trim of the chosen pairs, a batch-by-pair mask, each from its own start
        first = pairs & ~self.alt_start
        second = pairs & self.alt_start
        self.ffe[pairs] = 0.0
        self.ffe[pairs, FFE_CURSOR] = self.ffe_main
        self.ffe[first, FFE_CURSOR - 1] = self.ffe_pre
        self.ffe[second, FFE_CURSOR - 1] = self.alt_pre
        self.ffe[second, FFE_CURSOR - 2] = self.alt_pre2
        self.ffe[second, FFE_CURSOR + 1] = self.alt_post
        self.gain[pairs] = self.gain_start
        self.dfe[pairs] = 0.0

    def take_second_start(self, pairs):
        # FFE of the chosen pairs to the second start, DFE cleared, gain trim scaled
        self.alt_start |= pairs
        self.ffe[pairs] = 0.0
        self.ffe[pairs, FFE_CURSOR] = self.ffe_main
        self.ffe[pairs, FFE_CURSOR - 1] = self.alt_pre
        self.ffe[pairs, FFE_CURSOR - 2] = self.alt_pre2
        self.ffe[pairs, FFE_CURSOR + 1] = self.alt_post
        self.gain[pairs] = self.gain[pairs] * self.regs["alt_gain_scale"] / 256.0
        self.dfe[pairs] = 0.0

    # Sequencer, timing loop and gain loop of one cycle

    def sequence(self, cycle, lanes, held_off, training):
        """Averages, status, far-end flag, timers and schedule; returns the failing pairs."""
        regs = self.regs
        steps = self.steps
        step = self.step
        active = self.phase != IDLE
        symbol_set = training.astype(int)
        signal_level = self.levels["signal"][symbol_set][:, None]
        ok_level = self.levels["mse_ok"][symbol_set][:, None]
        fail_level = self.levels["mse_fail"][symbol_set][:, None]
        counted = self.counted
        status_held = self.status.copy()

        # Status rules on the averages held in this cycle. The good run also pauses while a
        # counted pair is held off, because its averages are frozen then.
        qualified = (self.signal >= signal_level) & (self.mse < ok_level)
        good = qualified & (self.polarity > 0.0)
        failing = (self.mse > fail_level) | (self.signal < signal_level) | (self.polarity < 0.0)
        self.negative_qualified |= np.any(counted & qualified & (self.polarity < 0.0), axis=1) & active
        hold = steps["status_hold"][step].astype(bool) | ~active
        paused = hold | np.any(counted & held_off, axis=1)
        minwait_done = self.minwait >= regs["minwait"] * 256
        goes_ok = np.all(~counted | (good & (self.good_run + 1 >= max(regs["ok_hold"], 1))), axis=1)
        goes_ok &= minwait_done & ~paused
        goes_bad = np.any(counted & failing & (self.fail_run + 1 >= max(regs["fail_hold"], 1)), axis=1) & ~hold
        self.good_run = np.where(paused[:, None], self.good_run,
                                 np.where(good, np.minimum(self.good_run + 1, RUN_MAX), 0))
        self.fail_run = np.where(hold[:, None], self.fail_run,
                                 np.where(failing, np.minimum(self.fail_run + 1, RUN_MAX), 0))

        # Negated pairs, with a run counter per pair beside the failing one
        negative = self.polarity < 0.0
        negated = negative & (self.negated_run + 1 >= max(regs["fail_hold"], 1)) & ~hold[:, None]
        self.negated_run = np.where(hold[:, None], self.negated_run,
                                    np.where(negative & ~negated, np.minimum(self.negated_run + 1, RUN_MAX), 0))
        rises = goes_ok & ~goes_bad & ~self.status
        self.status = np.where(goes_bad, False, np.where(goes_ok, True, self.status))

        # Far-end flag on the residual average
        far = np.all(~counted | (self.residual >= regs["far_end_level"] * AVERAGE_LSB), axis=1)
        exit_far = steps["exit_far_end"][step].astype(bool)
        fires = far & (self.far_run + 1 >= regs["far_end_hold"]) & exit_far
        self.far_run = np.where(exit_far, np.where(far, self.far_run + 1, 0), 0)
        step_ends = (~steps["last"][step].astype(bool) & (self.step_timer >= steps["duration"][step] * 256)
                     & (self.far_end | ~exit_far))
        self.far_end |= fires

        # Averages of both symbols, held while the pair is held off
        keep = held_off | ~active[:, None]
        for x_taps, cancel_taps, history, a, e, r, m in lanes:
            self.mse = np.where(keep, self.mse, self.mse + (e * e - self.mse) * 2.0 ** -regs["mse_shift"])
            self.signal = np.where(keep, self.signal, self.signal + (a * a - self.signal) * 2.0 ** -regs["signal_shift"])
            self.residual = np.where(keep, self.residual,
                                     self.residual + (r * r - self.residual) * 2.0 ** -regs["residual_shift"])

            # Average the polarity in ADC LSB times level, which is POLARITY / 256 of the block
            v = a * (x_taps[:, :, FFE_CURSOR] + x_taps[:, :, FFE_CURSOR - 1])
            self.polarity = np.where(keep, self.polarity, self.polarity + (v - self.polarity) * 2.0 ** -8)

            # Decision times the sample before the main tap's, the regressor of tap P+1
            v = a * x_taps[:, :, FFE_CURSOR + 1]
            self.precursor = np.where(keep, self.precursor,
                                      self.precursor + (v - self.precursor) * 2.0 ** -regs["precursor_shift"])

        # The negated-pair rule wins over this cycle's updates, and a restart of every average over it
        if negated.any():
            self.reinitialize_equalizer(negated)
            self.mse = np.where(negated, AVERAGE_MAX, self.mse)
            self.polarity = np.where(negated, 0.0, self.polarity)
            self.negated_restarts += np.sum(negated, axis=1)

        # Note A_pre / A_pol at the ends of the leader's steps 11 and 12
        leader_training = self.role_leader & (self.phase == TRAINING)
        for index, probe in enumerate((11, 12)):
            seen = leader_training & step_ends & (step == probe)
            if seen.any():
                with np.errstate(divide="ignore", invalid="ignore"):
                    self.ratio_probe[:, index] = np.where(seen[:, None], self.precursor / self.polarity,
                                                          self.ratio_probe[:, index])

        # Choose the start of every pair at the end of the selection step
        if regs["select_ratio"]:
            choose = leader_training & step_ends & (step == regs["select_step"])
            if choose.any():
                second = choose[:, None] & (256.0 * self.precursor > regs["select_ratio"] * self.polarity)
                self.take_second_start(second)

        # Collapse restart of the leader's pairs
        collapsed = np.zeros((self.batch, PAIRS), dtype=bool)
        if regs["collapse_hold"] or regs["collapse_slow_hold"]:
            acts = (leader_training[:, None] & (((regs["collapse_steps"] >> step) & 1).astype(bool))[:, None]
                    & counted & ~status_held[:, None])
            condition = ~good if regs["collapse_rule"] else failing
            if regs["collapse_hold"]:
                collapsed = acts & condition & (self.collapse_run + 1 >= regs["collapse_hold"])
                self.collapse_run = np.where(acts & condition & ~collapsed,
                                             np.minimum(self.collapse_run + 1, RUN_MAX), 0)

            # Take a pair that is not good over the longer hold as well
            if regs["collapse_slow_hold"]:
                slow = acts & ~good & (self.slow_run + 1 >= regs["collapse_slow_hold"])
                self.slow_run = np.where(acts & ~good & ~slow, np.minimum(self.slow_run + 1, RUN_MAX), 0)
                collapsed |= slow
                self.collapse_run = np.where(collapsed, 0, self.collapse_run)
                self.slow_run = np.where(collapsed, 0, self.slow_run)
            if collapsed.any():
                self.alt_start ^= collapsed
                trims = self.gain.copy()
                self.reinitialize_equalizer(collapsed)

                # Restart the trim at the lowest trim of the pairs that stay, scaled
                if regs["collapse_gain"]:
                    others = np.where(collapsed, np.inf, trims).min(axis=1)
                    others = np.where(np.isfinite(others), others, self.gain_start)
                    self.gain = np.where(collapsed, others[:, None] * regs["collapse_gain"] / 256.0, self.gain)
                self.mse = np.where(collapsed, AVERAGE_MAX, self.mse)
                self.signal = np.where(collapsed, 0.0, self.signal)
                self.polarity = np.where(collapsed, 0.0, self.polarity)
                self.precursor = np.where(collapsed, 0.0, self.precursor)
                self.good_run = np.where(collapsed, 0, self.good_run)
                self.negated_run = np.where(collapsed, 0, self.negated_run)
                self.collapse_restarts += collapsed

        # Timers
        self.minwait = np.where(active, self.minwait + 1, 0)
        searching = (self.phase == SILENT) | (self.phase == TRAINING)
        reset_maxwait = (self.phase != self.last_phase) | ~searching | self.status
        expires = ~reset_maxwait & (regs["maxwait"] > 0) & (self.maxwait >= regs["maxwait"] * 256)
        self.maxwait = np.where(reset_maxwait | expires, 0, self.maxwait + 1)
        self.maxwait_expiries += expires

        # Windup rule on the frequency held in this cycle, for the follower in SILENT
        # Without the restart the rule only notes the first cycle in which it would fire.
        windup_acts = ~self.role_leader & (self.phase == SILENT)
        wound = np.abs(self.freq) > WINDUP_FRACTION * regs["freq_limit"]
        windup = windup_acts & wound & (self.windup_run + 1 >= WINDUP_HOLD)
        self.windup_first = np.where(windup & (self.windup_first < 0), cycle, self.windup_first)
        if not self.windup_restart:
            windup[:] = False
        self.windup_restarts += windup

        # Schedule: a phase change, an expiry or a windup restarts it, otherwise a step may end
        changed = self.phase != self.last_phase
        restart = changed | expires | windup
        self.windup_run = np.where(~windup_acts | restart, 0,
                                   np.where(wound, np.minimum(self.windup_run + 1, RUN_MAX), 0))
        first = self.first_steps[self.role_leader.astype(int), self.phase]
        self.step = np.where(restart, first, np.where(step_ends, (step + 1) % 16, step))
        self.step_timer = np.where(restart | step_ends, 0, np.minimum(self.step_timer + 1, 2 ** 16 - 1))

        # A collapse restart takes the schedule back to the jump step
        if regs["collapse_jump"] < 16:
            jump = collapsed.any(axis=1) & ~restart
            self.step = np.where(jump, regs["collapse_jump"], self.step)
            self.step_timer = np.where(jump, 0, self.step_timer)
            self.collapse_run = np.where(jump[:, None], 0, self.collapse_run)
            self.slow_run = np.where(jump[:, None], 0, self.slow_run)
            self.collapse_jumps += jump

        # Note the pair SNR at fixed times into the first step 14
        first_pass = leader_training & (step == 14) & (self.collapse_jumps == 0)
        for index, offset in enumerate(CHECKPOINTS):
            seen = first_pass & (self.step_timer == offset + 1)
            if seen.any():
                self.checkpoints[:, index] = np.where(seen[:, None], 10.0 * np.log10(2.0 / self.mse),
                                                      self.checkpoints[:, index])
        self.far_end &= ~restart
        self.far_run = np.where(restart, 0, self.far_run)
        self.good_run = np.where(restart[:, None], 0, self.good_run)
        self.fail_run = np.where(restart[:, None], 0, self.fail_run)
        self.negated_run = np.where(restart[:, None], 0, self.negated_run)
        fresh = (changed & searching) | expires | windup
        self.mse = np.where(fresh[:, None], AVERAGE_MAX, self.mse)
        self.signal = np.where(fresh[:, None], 0.0, self.signal)
        self.residual = np.where(fresh[:, None], 0.0, self.residual)
        self.polarity = np.where(fresh[:, None], 0.0, self.polarity)
        self.precursor = np.where(fresh[:, None], 0.0, self.precursor)
        self.alt_start &= ~fresh[:, None]
        self.collapse_run = np.where(restart[:, None], 0, self.collapse_run)
        self.slow_run = np.where(restart[:, None], 0, self.slow_run)
        forced = expires | windup | (changed & ~self.role_leader & (self.phase == TRAINING))
        self.status &= ~forced
        rises &= ~forced
        reinit = expires & (self.phase == TRAINING)
        if reinit.any():
            self.reinitialize(reinit, ~self.role_leader)

        # A windup restart starts the equalizer of every pair afresh and keeps the cancellers
        if windup.any():
            self.reinitialize_equalizer(np.repeat(windup[:, None], PAIRS, axis=1))
        self.last_phase = self.phase.copy()
        return failing, rises, windup

    def timing(self, cycle, step, lanes, held_off, failing, gated, training, taps_before, windup):
        """Detector, two pipeline registers, second-order loop and the slewed phase command."""
        regs = self.regs
        pairs = self.timing_pairs
        counted = self.counted
        (_, _, _, a0, _, r0, _), (_, _, _, a1, _, r1, _) = lanes
        z = r0 * self.last_a - self.last_r * a0 + r1 * a0 - r0 * a1
        weight = self.last_a ** 2 + a0 ** 2
        self.last_r = r1
        self.last_a = a1
        z_sum = 256.0 * np.sum(pairs * z, axis=1)
        q_sum = np.sum(pairs * taps_before * weight, axis=1)
        symbol_set = np.where(training, 1, 0)
        scale = np.array(regs["timing_scale"], dtype=float)[symbol_set]
        target = np.array(regs["timing_target"], dtype=float)[symbol_set]
        detector_now = (8.0 * z_sum - q_sum) * scale / 128.0 - target
        detector = self.detector[1].copy()
        self.detector[1] = self.detector[0]
        self.detector[0] = detector_now

        # Timing mode of the held step
        mode = self.steps["timing"][step].copy()
        moving = (mode == ACQUIRE) | (mode == TRACK)
        # Coast on the hold-off of two cycles ago, whose sums the update uses
        held_coast = self.holdoff_delay[1].copy()
        self.holdoff_delay[1] = self.holdoff_delay[0]
        self.holdoff_delay[0] = np.any(held_off & (pairs > 0), axis=1)
        mode = np.where(moving & held_coast, COAST, mode)
        both = counted & (pairs > 0)
        lost = np.any(both, axis=1) & np.all(~both | failing, axis=1) & (self.phase != IDLE)

        # Count the cycles that a gated pair turns into a coast, then apply it if asked
        # The model has no software mode, so the gated pairs count in every step with GATE set.
        gate_lost = np.any(both, axis=1) & np.all(~both | failing | gated, axis=1) & (self.phase != IDLE)
        self.gate_coasts += (mode == TRACK) & gate_lost & ~lost & ~self.role_leader
        if self.gate_coast:
            lost = gate_lost
        mode = np.where((mode == TRACK) & lost, COAST, mode)
        mode = np.where(self.role_leader, HOLD, mode)

        gains = regs["timing_gain"]
        kp = np.where(mode == ACQUIRE, gains & 0x1F, (gains >> 10) & 0x1F)
        ki = np.where(mode == ACQUIRE, (gains >> 5) & 0x1F, (gains >> 15) & 0x1F)
        limit = 256.0 * regs["freq_limit"]
        moving = (mode == ACQUIRE) | (mode == TRACK)
        unclamped = self.freq + detector * 256.0 * 2.0 ** -ki
        new_freq = np.clip(unclamped, -limit, limit)
        self.freq_clamps += moving & (new_freq != unclamped)
        phase_step = np.where(moving, self.freq * 2.0 ** -24 + detector * 256.0 * 2.0 ** -(kp + 16),
                              np.where(mode == COAST, self.freq * 2.0 ** -24, 0.0))
        held_phi = self.phi
        self.freq = np.where(moving, new_freq, self.freq)
        self.phi = (self.phi + phase_step) % PHASES

        # Clear the frequency and both detector registers at a windup restart, after the clamp count
        self.freq = np.where(windup, 0.0, self.freq)
        self.detector[:, windup] = 0.0

        # Command slews one code toward the integer phase held in this cycle
        distance = (np.floor(held_phi).astype(np.int64) - self.command) % PHASES
        forward = (distance >= 1) & (distance <= 64)
        backward = distance > 64
        self.slips[:, 0] += forward & (self.command == PHASES - 1)
        self.slips[:, 1] += backward & (self.command == 0)
        self.command = (self.command + forward - backward) % PHASES
        self.port_phase = self.port_phase[1:] + [self.command.copy()]

    def gain_loop(self, cycle, step):
        regs = self.regs
        window = max(regs["agc_window"], 4)
        if cycle & ((1 << window) - 1) != (1 << window) - 1:
            self.code_history = self.code_history[1:] + [self.gain_code.copy()]
            return
        on = self.steps["agc"][step].astype(bool)
        down_only = on & self.steps["agc_down"][step].astype(bool)
        enough = (regs["rail_limit"] > 0) & (self.window_rails >= regs["rail_limit"])
        self.rail_windows = np.where(enough, self.rail_windows + 1, 0)
        rail_step = self.rail_windows >= 3
        self.rail_windows = np.where(rail_step, 0, self.rail_windows)
        self.rail_steps += rail_step
        down = rail_step | (on & (self.window_peak > self.agc_high))
        up = ~down & on & ~down_only & (self.window_peak < self.agc_low)
        down &= self.gain_code > 0
        up &= self.gain_code < 63
        self.gain_code = self.gain_code - down + up
        slot = (cycle + GAIN_COMP_DELAY) % (GAIN_COMP_DELAY + 1)
        self.compensation[slot] = np.where(down, GAIN_DOWN_FACTOR, np.where(up, GAIN_UP_FACTOR, 0.0))
        self.window_peak[:] = 0.0
        self.window_rails[:] = 0
        self.code_history = self.code_history[1:] + [self.gain_code.copy()]

    # Records and the run

    def record(self, cycle, lanes, rises):
        # Start-up time at the leader's first OK and the follower's second OK
        counts = self.ok_cycle < 0
        after_entry = self.role_leader | ((self.training_entry >= 0) & (cycle > self.training_entry + 2))
        new_ok = rises & counts & after_entry
        if new_ok.any():
            self.ok_cycle = np.where(new_ok, cycle, self.ok_cycle)
            self.ok_snr = np.where(new_ok[:, None], 10.0 * np.log10(2.0 / self.mse), self.ok_snr)
            # Keep the lowest A_pol of the counted pairs at that OK
            lowest = np.min(np.where(self.counted, self.polarity, np.inf), axis=1)
            self.ok_polarity = np.where(new_ok, lowest, self.ok_polarity)

        # Decisions of the first DATA symbols, with the partner time of their samples
        n = cycle - UPDATE_CYCLE
        collect = (self.data_entry >= 0) & (n >= self.data_entry) & (self.data_count < DATA_SYMBOLS)
        if collect.any():
            starting = collect & (self.data_count == 0)
            for x_taps, cancel_taps, history, a, e, r, m in lanes:
                times = self.time_ring[:, m % SAMPLE_RING]
                self.data_phase0 = np.where(starting, times - np.floor(times), self.data_phase0)
                rows = np.flatnonzero(collect & (self.data_count < DATA_SYMBOLS))
                slot = self.data_count[rows]
                self.data_decisions[rows, :, slot] = a[rows]
                self.data_reference[rows, slot] = np.floor(times[rows] - self.data_phase0[rows] + 0.5)
                self.data_count[rows] += 1

        settled = (self.data_entry >= 0) & (n >= self.data_entry + self.data_cycles - SETTLED_CYCLES) \
            & (n < self.data_entry + self.data_cycles)
        if settled.any():
            for x_taps, cancel_taps, history, a, e, r, m in lanes:
                self.error_power += settled[:, None] * e * e
                self.level_power += settled[:, None] * a * a

    def finished(self, cycle):
        silent = self.training_entry < 0
        waiting = (self.data_entry < 0) & np.where(silent, cycle < SILENT_ALLOWANCE,
                                                   cycle < self.training_entry + self.limit_cycles)
        in_data = (self.data_entry >= 0) & (cycle < self.data_entry + self.data_cycles + UPDATE_CYCLE + 1)
        return not np.any(waiting | in_data) or cycle >= self.total_cycles - 1

    def run(self, log=None, trace_every=8192):
        log = log or (lambda text: print(text, flush=True))
        cycle = 0
        while True:
            self.phase = self.dut_state_held
            self.phy_control(cycle)
            self.dut_state_held = self.dut_state.copy()
            self.sample(cycle)
            held_off = self.holdoff(cycle)
            training = (self.phase == SILENT) | (self.phase == TRAINING)
            rises = np.zeros(self.batch, dtype=bool)
            step = self.step.copy()
            if cycle >= UPDATE_CYCLE:
                two_level = self.steps["blind"][step].astype(bool) if self.regs["blind_decide"] else None
                lanes = self.receive(cycle, held_off, training, two_level)
                taps_before = 2048.0 * self.dfe[:, :, 0] + 4096.0 * (self.ffe[:, :, FFE_CURSOR + 1]
                                                                   - self.ffe[:, :, FFE_CURSOR - 1])
                gated = self.gated(step)
                self.adapt(cycle, lanes, held_off, self.steps["mask"][step], self.steps["mu"][step],
                           self.steps["residual"][step].astype(bool), gated,
                           self.steps["blind"][step].astype(bool))
                failing, rises, windup = self.sequence(cycle, lanes, held_off, training)
                self.timing(cycle, step, lanes, held_off, failing, gated, training, taps_before, windup)
                self.record(cycle, lanes, rises)
            else:
                self.last_phase = self.phase.copy()
                self.port_phase = self.port_phase[1:] + [self.command.copy()]
            self.gain_loop(cycle, step)
            slot = cycle % RING
            self.ffe_ring[slot] = self.ffe
            self.gain_ring[slot] = self.gain
            self.cancel_ring[slot] = self.cancel
            self.dfe_ring[slot] = self.dfe
            self.port_status = self.status.copy()

            if trace_every and cycle % trace_every == trace_every - 1:
                self.trace_line(cycle, log)
            if self.finished(cycle):
                return cycle
            cycle += 1

    def trace_line(self, cycle, log):
        with np.errstate(divide="ignore"):
            snr = 10.0 * np.log10(2.0 / self.mse)
        ok = int(np.sum(self.ok_cycle >= 0))
        data = int(np.sum(self.data_entry >= 0))
        log(f"bgt_lms_model: cycle {cycle + 1}, {ok} of {self.batch} points OK, {data} in DATA, "
            f"lowest pair SNR from MSE {np.min(snr):.1f} dB")
        if self.batch <= 4:
            for b in range(self.batch):
                log(f"bgt_lms_model:   {self.points[b].label}: state {self.dut_state[b]} step {self.step[b]} "
                    f"status {int(self.status[b])} command {self.command[b]} freq {self.freq[b] * 2.0 ** -24:.4f} "
                    f"gain code {self.gain_code[b]} trim {' '.join(f'{g:.2f}' for g in self.gain[b])} "
                    f"SNR {' '.join(f'{v:.1f}' for v in snr[b])} dB")
                # Show the taps beside the main tap and the first DFE tap of every pair
                taps = " ".join(f"{self.ffe[b, p, FFE_CURSOR - 1]:+.2f}/{self.ffe[b, p, FFE_CURSOR + 1]:+.2f}/"
                                f"{self.dfe[b, p, 0]:+.2f}" for p in range(PAIRS))
                log(f"bgt_lms_model:   {self.points[b].label}: FFE P-1/P+1 and DFE 1 {taps}")

    def results(self):
        """Start-up time, SNR at OK and settled, and decision errors of every point."""
        out = []
        for b, point in enumerate(self.points):
            count = int(self.data_count[b])
            errors = np.full(PAIRS, -1)
            if count >= DATA_SYMBOLS:
                for pair in range(PAIRS):
                    decided = self.data_decisions[b, pair]
                    best = None
                    for delay in range(24):
                        sent = self.partner[b, pair, self.data_reference[b] - delay]
                        wrong = int(np.sum(decided != sent))
                        best = wrong if best is None else min(best, wrong)
                    errors[pair] = best
            with np.errstate(divide="ignore", invalid="ignore"):
                settled = 10.0 * np.log10(self.level_power[b] / self.error_power[b])
            start = self.ok_cycle[b] - self.training_entry[b]
            out.append({
                "point": point,
                "ok_symbols": 2 * int(start) if self.ok_cycle[b] >= 0 else -1,
                "ok_snr": self.ok_snr[b],
                "settled_snr": settled if self.level_power[b].min() > 0 else np.full(PAIRS, np.nan),
                "errors": errors,
                "drops": int(self.drops[b]),
                "final_snr": 10.0 * np.log10(2.0 / self.mse[b]),
                "final_state": (int(self.dut_state[b]), int(self.step[b]), float(self.freq[b]) * 2.0 ** -24),
                "data": bool(self.data_entry[b] >= 0),
                "gate_coasts": int(self.gate_coasts[b]),
                "negative_qualified": bool(self.negative_qualified[b]),
                "negated_restarts": int(self.negated_restarts[b]),
                "windup_restarts": int(self.windup_restarts[b]),
                "windup_first": int(self.windup_first[b]),
                "freq_clamps": int(self.freq_clamps[b]),
                "maxwait_expiries": int(self.maxwait_expiries[b]),
                "training_entry": int(self.training_entry[b]),
                "ok_polarity": float(self.ok_polarity[b]),
                "second_start": self.alt_start[b].astype(int),
                "collapse_restarts": self.collapse_restarts[b].copy(),
                "ratio_probe": self.ratio_probe[b].copy(),
                "final_gain": self.gain[b].copy(),
                "checkpoints": self.checkpoints[b].copy(),
                "collapse_jumps": int(self.collapse_jumps[b]),
            })
        return out


# Start-up study over a grid of points

# Cycles that the leader's partner stays silent, as in the start-up tests
LEADER_PARTNER_DELAY = {0: 2000, 50: 12000, 100: 30000}
FOLLOWER_PARTNER_DELAY = 4000


def read_design(path):
    design = {"echo_shift": [0] * PAIRS, "next_shift": [0] * PAIRS}
    with open(path) as source:
        for line in source:
            fields = line.split()
            if fields[0] == "afe_phase":
                design["afe_phase"] = int(fields[4])
            elif fields[0] in ("echo_shift", "next_shift"):
                design[fields[0]][int(fields[1])] = int(fields[4])
    return design


def study_specs(args):
    if args.points:
        specs = []
        for entry in args.points.split(","):
            fields = entry.split(":")
            role, length, level, ppm, seed, phase = fields[:6]
            spec = {"role": role, "length": int(length), "level": level, "ppm": float(ppm),
                    "seed": int(seed), "phase": int(phase)}
            if len(fields) > 6:
                spec["partner_delay"] = int(fields[6])
            specs.append(spec)
        return specs
    specs = []
    for role in args.roles.split(","):
        for length in (int(value) for value in args.lengths.split(",")):
            for level in args.levels.split(","):
                offsets = [0.0] if role == "leader" else [float(value) for value in args.ppm.split(",")]
                for ppm in offsets:
                    for seed in (int(value) for value in args.seeds.split(",")):
                        for phase in range(0, PHASES, PHASES // args.phases):
                            specs.append({"role": role, "length": length, "level": level, "ppm": ppm,
                                          "seed": seed, "phase": phase})
    return specs


def spec_label(spec):
    offset = "" if spec["role"] == "leader" else f" {spec['ppm']:+.0f} ppm"
    return (f"{spec['role']} {spec['length']} m {spec['level']}{offset} seed {spec['seed']} "
            f"phase {spec['phase']}")


def run_specs(job):
    """One batch of grid points in one process; returns plain records."""
    specs, args, registers, number = job
    import bgt_double_model
    channels = {}
    points = []
    for spec in specs:
        key = (spec["length"], spec["seed"])
        if key not in channels:
            stem = f"{args.channel_dir}/{{}}_{spec['length']}m_s{spec['seed']}.txt"
            channels[key] = (bgt_double_model.Channel(stem.format("channel")), read_design(stem.format("coef")))
        channel, design = channels[key]
        leader = spec["role"] == "leader"
        points.append(GridPoint(channel, design["echo_shift"], design["next_shift"], design["afe_phase"],
                                spec["role"], afe_phase=spec["phase"], ppm=spec["ppm"],
                                full_scale=spec["level"] == "full",
                                partner_delay=spec.get("partner_delay") or
                                ((args.leader_partner_delay or LEADER_PARTNER_DELAY[spec["length"]]) if leader
                                 else FOLLOWER_PARTNER_DELAY),
                                label=spec_label(spec)))
    port = PortBatch(points, registers, limit_cycles=args.limit_cycles, data_cycles=args.data_cycles,
                     seed=args.seed + number, gate_coast=args.gate_coast,
                     windup_restart=not args.no_windup_restart)

    def log(text):
        print(f"batch {number}: {text}", flush=True)

    start = time.time()
    cycles = port.run(log=log, trace_every=args.trace)
    elapsed = time.time() - start
    log(f"{len(specs)} points, {cycles + 1} cycles in {elapsed:.0f} s "
        f"({1e3 * elapsed / (cycles + 1):.2f} ms per cycle)")
    records = []
    for spec, result in zip(specs, port.results()):
        record = dict(spec)
        record.update({key: value for key, value in result.items() if key != "point"})
        records.append(record)
    return records


def passes(record, limit_symbols):
    if record["ok_symbols"] < 0 or record["ok_symbols"] > limit_symbols or not record["data"]:
        return False
    if record["drops"] or np.any(record["errors"] < 0):
        return False
    return record["length"] >= 100 or int(np.sum(record["errors"])) == 0


def figures(values):
    return " ".join("-" if np.isnan(value) else f"{value:.1f}" for value in values)


def print_table(records, limit_symbols):
    print(f"{'point':<46} {'OK symbols':>10}  {'SNR at OK, dB':<20} {'settled SNR, dB':<20} {'errors':<16} result")
    for record in records:
        ok = record["ok_symbols"]
        errors = " ".join(str(value) if value >= 0 else "-" for value in record["errors"])
        print(f"{spec_label(record):<46} {ok if ok >= 0 else '-':>10}  {figures(record['ok_snr']):<20} "
              f"{figures(record['settled_snr']):<20} {errors:<16} "
              f"{'pass' if passes(record, limit_symbols) else 'FAIL'}", flush=True)


def summary_rows(records, limit_symbols):
    """One row per role, length, level and offset, over the phases and seeds."""
    groups = {}
    for record in records:
        key = (record["role"], record["length"], record["level"], record["ppm"])
        groups.setdefault(key, []).append(record)
    rows = []
    for key, group in groups.items():
        reached = [record["ok_symbols"] for record in group if record["ok_symbols"] >= 0]
        ok_snr = np.array([np.nanmin(record["ok_snr"]) if record["ok_symbols"] >= 0 else np.nan for record in group])
        settled = np.array([np.nanmin(record["settled_snr"]) if record["data"] else np.nan for record in group])
        errors = [int(np.sum(record["errors"])) for record in group if np.all(record["errors"] >= 0)]
        rows.append({
            "key": key,
            "points": len(group),
            "passed": sum(passes(record, limit_symbols) for record in group),
            "ok_range": (min(reached), max(reached)) if reached else None,
            "ok_count": len(reached),
            "ok_snr": np.nanmin(ok_snr) if np.any(~np.isnan(ok_snr)) else np.nan,
            "settled": np.nanmin(settled) if np.any(~np.isnan(settled)) else np.nan,
            "errors": (sum(errors), max(errors)) if errors else None,
        })
    return rows


def print_summary(records, limit_symbols):
    print(f"{'role':<9} {'length':>6} {'level':<8} {'ppm':>5} {'pass':>7} {'OK symbols':>17} "
          f"{'lowest SNR at OK':>16} {'lowest settled':>14} {'errors':>12}")
    for row in summary_rows(records, limit_symbols):
        role, length, level, ppm = row["key"]
        span = f"{row['ok_range'][0]}..{row['ok_range'][1]}" if row["ok_range"] else "-"
        errors = f"{row['errors'][0]} (max {row['errors'][1]})" if row["errors"] else "-"
        print(f"{role:<9} {length:>6} {level:<8} {ppm:>+5.0f} {row['passed']:>3}/{row['points']:<3} {span:>17} "
              f"{row['ok_snr']:>16.1f} {row['settled']:>14.1f} {errors:>12}", flush=True)


def main():
    parser = argparse.ArgumentParser(description="Start-up study of the port in the double-precision cycle model")
    parser.add_argument("--channel-dir", required=True, help="folder with channel_<L>m_s<S>.txt and coef files")
    parser.add_argument("--roles", default="leader,follower")
    parser.add_argument("--lengths", default="0,50,100")
    parser.add_argument("--levels", default="nominal,full")
    parser.add_argument("--ppm", default="150,-150", help="partner offsets of the follower")
    parser.add_argument("--seeds", default="1,2,3", help="channel seeds")
    parser.add_argument("--phases", type=int, default=8, help="phase points across the UI")
    parser.add_argument("--batch", type=int, default=24, help="points per process")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--limit-cycles", type=int, default=150000, help="cycles from training start")
    parser.add_argument("--data-cycles", type=int, default=16384)
    parser.add_argument("--seed", type=int, default=1, help="stimulus seed")
    parser.add_argument("--trace", type=int, default=16384, help="cycles between progress lines")
    parser.add_argument("--register", action="append", default=[], metavar="NAME=VALUE",
                        help="register value of the study, e.g. mse_ok=0x20000,0x20000")
    parser.add_argument("--step", action="append", default=[], metavar="INDEX:CTRL:SHIFT",
                        help="replace one schedule entry by its STEP_CTRL and STEP_SHIFT words")
    parser.add_argument("--gate-coast", action="store_true",
                        help="in a step with GATE set, also coast TRACK while every counted timing pair is failing "
                             "or has its MSE at or above MSE_GATE")
    parser.add_argument("--no-windup-restart", action="store_true",
                        help="leave out the windup restart, to compare a grid with and without it")
    parser.add_argument("--leader-partner-delay", type=int, default=0,
                        help="cycles from the leader's TRAINING to the partner's, instead of the study's per length")
    parser.add_argument("--points", help="explicit points ROLE:LENGTH:LEVEL:PPM:SEED:PHASE[:PARTNER_DELAY], comma separated")
    parser.add_argument("--add-points", help="points in the same form, run after the grid")
    parser.add_argument("--out", help="also write the records to this file")
    args = parser.parse_args()

    registers = {}
    for entry in args.register:
        name, value = entry.split("=")
        values = tuple(int(field, 0) for field in value.split(","))
        registers[name] = values[0] if len(values) == 1 else values
    if args.step:
        schedule = list(RESET_SCHEDULE)
        for entry in args.step:
            index, ctrl, shift = (int(field, 0) for field in entry.split(":"))
            schedule[index] = (ctrl, shift)
        registers["schedule"] = schedule

    specs = study_specs(args)
    if args.add_points:
        specs += study_specs(argparse.Namespace(points=args.add_points))
    jobs = [(specs[first:first + args.batch], args, registers, number)
            for number, first in enumerate(range(0, len(specs), args.batch))]
    print(f"bgt_lms_model: {len(specs)} points in {len(jobs)} batches on {args.jobs} processes", flush=True)
    start = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        records = [record for batch in pool.imap(run_specs, jobs) for record in batch]
    print(f"bgt_lms_model: study took {time.time() - start:.0f} s", flush=True)

    limit_symbols = 2 * STARTUP_TARGET_CYCLES
    print_table(records, limit_symbols)
    print_summary(records, limit_symbols)
    if args.out:
        with open(args.out, "w") as out:
            for record in records:
                out.write(repr({key: (value.tolist() if isinstance(value, np.ndarray) else value)
                                for key, value in record.items()}) + "\n")
    negative = [record for record in records if record["negative_qualified"]]
    print(f"bgt_lms_model: {len(negative)} of {len(records)} points had a pair meet the MSE and signal "
          f"thresholds with A_pol below zero", flush=True)
    for record in negative:
        print(f"bgt_lms_model:   {spec_label(record)}", flush=True)
    wound = [record for record in records if record["windup_first"] >= 0]
    print(f"bgt_lms_model: {len(wound)} of {len(records)} points met the windup rule in SILENT", flush=True)
    for record in wound:
        print(f"bgt_lms_model:   {spec_label(record)}: first at cycle {record['windup_first']}, "
              f"{record['windup_restarts']} restarts", flush=True)
    failed = sum(not passes(record, limit_symbols) for record in records)
    print(f"bgt_lms_model: {len(records) - failed} of {len(records)} points pass", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
