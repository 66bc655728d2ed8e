#!/usr/bin/env python3
# Bourget-DSP cable channel generator

import argparse
import sys

import numpy as np
from scipy import signal

PAIRS = 4
PHASES = 128
SYMBOL_PERIOD = 8e-9
FINE_STEP = SYMBOL_PERIOD / PHASES
FFT_SIZE = 1 << 16

# Category 5e horizontal cable insertion loss per 100 m, f in MHz, from
# ANSI/TIA/EIA-568-B.2, Balanced Twisted-Pair Cabling Components, section
# "Horizontal cable insertion loss": 1.967 sqrt(f) + 0.023 f + 0.050 / sqrt(f)
IL_SQRT = 1.967
IL_LINEAR = 0.023
IL_INVERSE_SQRT = 0.050

# Crosstalk limits of a 1000BASE-T link segment, f in MHz, from IEEE Std 802.3,
# Clause 40.7.3.1 (NEXT loss, 27.1 - 16.8 log10(f/100)) and Clause 40.7.3.2
# (ELFEXT loss, 17 - 20 log10(f/100))
NEXT_LOSS_100MHZ = 27.1
NEXT_LOSS_SLOPE = 16.8
ELFEXT_LOSS_100MHZ = 17.0
ELFEXT_LOSS_SLOPE = 20.0

# Propagation delay, so that the far-end reflection of 100 m returns after 1.03 us
DELAY_NS_PER_M = 5.15

# Analog front end
TX_POLE_HZ = 200e6
RX_BUTTERWORTH_ORDER = 3
RX_CORNER_HZ = 80e6

# Hybrid and line reflections
HYBRID_LEAK = 0.7
HYBRID_DROOP = -0.3
HYBRID_DROOP_TAU = 100e-9
NEAR_REFLECTION = 0.04
NEAR_REFLECTION_DELAY = 3e-9
FAR_REFLECTION = 0.1
STRUCTURAL_REFLECTION_RMS = 0.003
EDGE_REFLECTION = 0.12

# Latency from the DAC word index to the first ADC sample that its echo reaches
ECHO_LATENCY = 8

# Symbol-spaced taps written per path
TAPS = {"il": 64, "echo": 176, "next": 144, "fext": 64}

# Partner partial-response shaping
PARTNER_MAIN = 0.75
PARTNER_POST = 0.25

# Symbol-spaced line of the start-up reports: raised-cosine pulse, line taps
# per length, echo and NEXT tap laws on the local TX code, noise at the ADC
LINE_TAPS = {0: (1.0, 0.04), 50: (0.68, 0.20, 0.07, 0.03, 0.015)}
LINE_ROLLOFF = 0.5
LINE_PRECURSOR = 8
LINE_PATH_TAPS = {"il": 48, "echo": 112, "next": 64, "fext": 1}
LINE_ECHO_TAPS = 80
LINE_ECHO_HEAD = 3
LINE_ECHO_DECAY = 10.0
LINE_ECHO_RANGE = (0.4, 0.8)
LINE_NEXT_TAPS = 30
LINE_NEXT_DECAY = 8.0
LINE_NEXT_RANGE = (0.03, 0.06)
LINE_ADC_NOISE_LSB = 0.4

# Block's DAC shaper at reset (SHAPER MAIN 96 and POST 32 of 128)
DAC_MAIN = 0.75
DAC_POST = 0.25


def frequency_grid():
    return np.fft.rfftfreq(FFT_SIZE, FINE_STEP)


def delay(freq, seconds):
    return np.exp(-2j * np.pi * freq * seconds)


def cable_log_response(freq):
    # Complex log of 1 m of cable, so that L metres are exp(L * log)
    mhz = np.maximum(freq / 1e6, 0.1)
    loss_db = (IL_SQRT * np.sqrt(mhz) + IL_LINEAR * mhz + IL_INVERSE_SQRT / np.sqrt(mhz)) / 100.0
    cepstrum = np.fft.irfft(-loss_db * np.log(10.0) / 20.0, n=FFT_SIZE)
    fold = np.zeros(FFT_SIZE)
    fold[0] = 1.0
    fold[1:FFT_SIZE // 2] = 2.0
    fold[FFT_SIZE // 2] = 1.0
    return np.fft.rfft(cepstrum * fold)


CABLE_LOG = None


def cable_response(freq, length_m):
    global CABLE_LOG
    if length_m <= 0.0:
        return np.ones_like(freq, dtype=complex)
    if CABLE_LOG is None:
        CABLE_LOG = cable_log_response(freq)
    return np.exp(length_m * CABLE_LOG)


def front_end(freq):
    # Zero-order hold of one symbol, line driver pole, receive anti-alias filter
    hold = np.zeros(FFT_SIZE)
    hold[:PHASES] = 1.0
    response = np.fft.rfft(hold)
    response = response / (1.0 + 1j * freq / TX_POLE_HZ)
    b, a = signal.butter(RX_BUTTERWORTH_ORDER, 2 * np.pi * RX_CORNER_HZ, analog=True)
    _, rx = signal.freqs(b, a, worN=2 * np.pi * freq)
    return response * rx


def next_coupling(freq, length_m, rng):
    # Connector coupling plus random couplings every metre along the cable
    differentiator = 1j * freq / 100e6
    coupling = np.full_like(freq, rng.choice([-1.0, 1.0]), dtype=complex)
    step = round_trip_step(freq)
    travelled = np.ones_like(freq, dtype=complex)
    for _ in range(int(round(length_m))):
        travelled *= step
        coupling += rng.normal(0.0, 0.35) * travelled
    coupling *= differentiator

    # Scale to the NEXT limit plus a random margin
    margin_db = rng.uniform(2.0, 8.0)
    band = (freq >= 10e6) & (freq <= 100e6)
    mhz = freq[band] / 1e6
    limit = 10.0 ** (-(NEXT_LOSS_100MHZ - NEXT_LOSS_SLOPE * np.log10(mhz / 100.0)
                       + margin_db) / 10.0)
    scale = np.sqrt(np.mean(limit) / np.mean(np.abs(coupling[band]) ** 2))
    return coupling * scale


def fext_coupling(freq, length_m, rng):
    margin_db = rng.uniform(2.0, 8.0)
    amplitude = 10.0 ** (-(ELFEXT_LOSS_100MHZ + margin_db) / 20.0)
    amplitude *= np.sqrt(max(length_m, 5.0) / 100.0)
    slope = np.abs(freq / 100e6) ** (ELFEXT_LOSS_SLOPE / 20.0 - 1.0)
    return rng.choice([-1.0, 1.0]) * amplitude * slope * 1j * freq / 100e6


def echo_reflections(freq, length_m, rng):
    response = HYBRID_LEAK * (1.0 + HYBRID_DROOP / (1.0 + 2j * np.pi * freq * HYBRID_DROOP_TAU))
    response = response + NEAR_REFLECTION * delay(freq, NEAR_REFLECTION_DELAY)
    round_trip = 2.0 * length_m
    response = response + FAR_REFLECTION * cable_response(freq, round_trip) * delay(
        freq, round_trip * DELAY_NS_PER_M * 1e-9)
    step = round_trip_step(freq)
    travelled = np.ones_like(freq, dtype=complex)
    for _ in range(int(round(length_m))):
        travelled *= step
        response = response + rng.normal(0.0, STRUCTURAL_REFLECTION_RMS) * travelled
    return response


def round_trip_step(freq):
    # Loss and delay of 1 m of cable, there and back
    return cable_response(freq, 2.0) * delay(freq, 2.0 * DELAY_NS_PER_M * 1e-9)


def to_fine_time(response):
    return np.fft.irfft(response, n=FFT_SIZE)


def edge_taper(fine, end_symbols):
    # Add a late reflection and end the echo exactly at end_symbols
    end = end_symbols * PHASES
    taper_length = 3 * PHASES
    start = end - 8 * PHASES
    pulse = fine[:end - start].copy()
    peak = np.max(np.abs(fine))
    fine = fine.copy()
    fine[start:end] += EDGE_REFLECTION * pulse / np.max(np.abs(pulse)) * peak
    window = np.ones(FFT_SIZE)
    window[end - taper_length:end] = 0.5 * (1.0 + np.cos(np.pi * np.arange(taper_length) / taper_length))
    window[end:] = 0.0
    return fine * window


def partner_shaping(freq):
    return PARTNER_MAIN + PARTNER_POST * delay(freq, SYMBOL_PERIOD)


def phase_table(fine, taps, level_lsb):
    table = np.zeros((PHASES, taps))
    for tap in range(taps):
        table[:, tap] = fine[tap * PHASES:(tap + 1) * PHASES]
    return table * level_lsb


def tail_share(fine, taps):
    total = np.sum(fine[:FFT_SIZE // 2] ** 2)
    tail = np.sum(fine[taps * PHASES:FFT_SIZE // 2] ** 2)
    return tail / total if total > 0 else 0.0


def generate(args):
    rng = np.random.default_rng(args.seed)
    freq = frequency_grid()
    front = front_end(freq)
    line = cable_response(freq, args.length)
    shaping = partner_shaping(freq)
    skews = np.concatenate(([0.0], rng.uniform(0.0, args.max_skew_ns, PAIRS - 1))) * 1e-9

    paths = []

    # Partner signal and FEXT
    for rx in range(PAIRS):
        response = front * line * shaping * delay(freq, skews[rx])
        paths.append(("il", rx, rx, to_fine_time(response)))
        for source in range(PAIRS):
            if source == rx:
                continue
            coupling = fext_coupling(freq, args.length, rng)
            response = front * line * shaping * coupling * delay(freq, skews[source])
            paths.append(("fext", rx, source, to_fine_time(response)))

    # Echo and NEXT from the local DAC
    for rx in range(PAIRS):
        fine = to_fine_time(front * echo_reflections(freq, args.length, rng))
        if args.echo_edge:
            fine = edge_taper(fine, args.echo_edge)
        paths.append(("echo", rx, rx, fine))
        for offset in range(1, PAIRS):
            source = (rx + offset) % PAIRS
            fine = to_fine_time(front * next_coupling(freq, args.length, rng))
            paths.append(("next", rx, source, fine))

    return skews, paths


def raised_cosine(u):
    u = np.asarray(u, dtype=float)
    edge = np.abs(2.0 * LINE_ROLLOFF * u) == 1.0
    denominator = np.where(edge, 1.0, 1.0 - (2.0 * LINE_ROLLOFF * u) ** 2)
    value = np.sinc(u) * np.cos(np.pi * LINE_ROLLOFF * u) / denominator
    return np.where(edge, np.pi / 4.0 * np.sinc(1.0 / (2.0 * LINE_ROLLOFF)), value)


def line_pulse(u, length):
    # Partner's 0.75/0.25 shaping through the symbol-spaced line taps
    total = np.zeros_like(np.asarray(u, dtype=float))
    for k, weight in enumerate(LINE_TAPS[length]):
        total += weight * (PARTNER_MAIN * raised_cosine(u - k) + PARTNER_POST * raised_cosine(u - k - 1))
    return total


def partner_table(length, phase, taps):
    # Row r, tap k: the pulse at u = k + r/128 + phase, delayed by
    # LINE_PRECURSOR symbols so that the precursors fall on taps
    rows = np.arange(PHASES)[:, None] / PHASES
    return line_pulse(np.arange(taps)[None, :] + rows + phase - LINE_PRECURSOR, length)


def undo_dac_shaper(code_taps, taps):
    # The testbench drives the echo and NEXT paths with the DAC level
    # 0.75 t[i] + 0.25 t[i-1], so the taps on the TX code are divided by it
    out = np.zeros(taps)
    padded = np.zeros(taps)
    padded[:len(code_taps)] = code_taps
    for k in range(taps):
        out[k] = (padded[k] - (DAC_POST * out[k - 1] if k > 0 else 0.0)) / DAC_MAIN
    return out


def echo_code_taps(rng, rms, amplitude_range=LINE_ECHO_RANGE):
    scale = rng.uniform(*amplitude_range)
    draws = rng.uniform(0.0, 1.0, LINE_ECHO_TAPS)
    k = np.arange(LINE_ECHO_TAPS)
    taps = np.where(k < LINE_ECHO_HEAD, draws - 0.3,
                    (draws - 0.5) * np.exp(-(k - LINE_ECHO_HEAD) / LINE_ECHO_DECAY))
    taps = scale * taps
    if rms is not None:
        taps *= rms / np.sqrt(2.0 * np.sum(taps ** 2))
    return taps


def next_code_taps(rng):
    scale = rng.uniform(*LINE_NEXT_RANGE)
    draws = rng.uniform(0.0, 1.0, LINE_NEXT_TAPS)
    return scale * (draws - 0.5) * np.exp(-np.arange(LINE_NEXT_TAPS) / LINE_NEXT_DECAY)


def generate_line(args):
    if int(args.length) not in LINE_TAPS or args.length != int(args.length):
        raise SystemExit(f"bgt_channel: the line kind has no {args.length:g} m line")
    length = int(args.length)
    phases = parse_list(args.pair_phases, "--pair-phases")
    echo_rms = parse_list(args.echo_rms, "--echo-rms") if args.echo_rms else [None] * PAIRS
    echo_range = parse_range(args.echo_range, "--echo-range") if args.echo_range else LINE_ECHO_RANGE
    rng = np.random.default_rng(args.seed)

    tables = []
    for rx in range(PAIRS):
        tables.append(("il", rx, rx, partner_table(length, phases[rx], LINE_PATH_TAPS["il"])))
        for source in range(PAIRS):
            if source != rx:
                tables.append(("fext", rx, source, np.zeros((PHASES, LINE_PATH_TAPS["fext"]))))

    # Symbol-spaced echo and NEXT, the same at every phase
    echo_levels = []
    total_levels = []
    peaks = []
    for rx in range(PAIRS):
        code_taps = echo_code_taps(rng, echo_rms[rx], echo_range)
        next_taps = [next_code_taps(rng) for _ in range(1, PAIRS)]
        next_power = 2.0 * sum(np.sum(taps ** 2) for taps in next_taps)
        if args.echo_next_rms:
            echo_power = args.echo_next_rms ** 2 - next_power
            if echo_power <= 0.0:
                raise SystemExit(f"bgt_channel: the NEXT of pair {rx} alone exceeds --echo-next-rms")
            code_taps *= np.sqrt(echo_power / (2.0 * np.sum(code_taps ** 2)))
        echo_levels.append(np.sqrt(2.0 * np.sum(code_taps ** 2)))
        total_levels.append(np.sqrt(echo_levels[-1] ** 2 + next_power))
        peaks.append(2.0 * (np.sum(np.abs(code_taps)) + sum(np.sum(np.abs(taps)) for taps in next_taps)))
        row = undo_dac_shaper(code_taps, LINE_PATH_TAPS["echo"])
        tables.append(("echo", rx, rx, np.tile(row, (PHASES, 1))))
        for offset, taps in zip(range(1, PAIRS), next_taps):
            source = (rx + offset) % PAIRS
            row = undo_dac_shaper(taps, LINE_PATH_TAPS["next"])
            tables.append(("next", rx, source, np.tile(row, (PHASES, 1))))

    # Level drawn after every tap, so that the taps do not depend on it
    if args.level_range:
        args.level_lsb = rng.uniform(*parse_range(args.level_range, "--level-range"))
        limit = args.peak_lsb / max(peaks)
        if args.level_lsb > limit:
            print(f"bgt_channel: {args.level_lsb:.2f} LSB per level lowered to {limit:.2f}, "
                  f"because the echo plus NEXT can reach {max(peaks):.2f} levels", flush=True)
            args.level_lsb = limit
        print(f"bgt_channel: {args.level_lsb:.2f} LSB per level, peak at most "
              f"{args.level_lsb * max(peaks):.0f} LSB", flush=True)

    for rx in range(PAIRS):
        samples = line_pulse(phases[rx] + np.arange(-4, 8), length)
        first, second = sorted(np.argsort(samples)[-2:])
        received = np.sqrt(2.0 * np.sum(samples ** 2))
        print(f"bgt_channel: pair {rx} sampled at {phases[rx]:+.2f} UI "
              f"({samples[first]:.3f}/{samples[second]:.3f}), "
              f"received {received:.2f}, echo {echo_levels[rx]:.2f} and echo plus NEXT "
              f"{total_levels[rx]:.3f} levels rms", flush=True)
    return phases, tables


def parse_list(text, name):
    values = [float(field) for field in text.split(",")]
    if len(values) != PAIRS:
        raise SystemExit(f"bgt_channel: {name} takes {PAIRS} values")
    return values


def parse_range(text, name):
    values = [float(field) for field in text.split(",")]
    if len(values) != 2 or values[0] > values[1]:
        raise SystemExit(f"bgt_channel: {name} takes a low and a high value")
    return tuple(values)


def write_header(out, args, noise_rms, adc_noise_rms=None):
    out.write(f"format 1 0 {PHASES}\n")
    out.write(f"length 0 0 {args.length:.3f}\n")
    out.write(f"seed 0 0 {args.seed}\n")
    out.write(f"echo_latency 0 0 {ECHO_LATENCY}\n")
    out.write(f"level_lsb 0 0 {args.level_lsb:.6e}\n")
    out.write(f"noise_rms 0 0 {noise_rms:.6e}\n")
    if adc_noise_rms is not None:
        out.write(f"adc_noise_rms 0 0 {adc_noise_rms:.6e}\n")
    out.write(f"partner_shaper 0 0 {PARTNER_MAIN:.6e}\n")
    out.write(f"partner_shaper 1 0 {PARTNER_POST:.6e}\n")


def write_line_channel(args, phases, tables):
    with open(args.out, "w") as out:
        write_header(out, args, 0.0, LINE_ADC_NOISE_LSB)
        for pair, phase in enumerate(phases):
            out.write(f"arrival_ui {pair} 0 {phase:.6e}\n")
        for kind, rx, source, table in tables:
            out.write(f"{kind} {rx} {source} {table.shape[1]}\n")
            np.savetxt(out, table * args.level_lsb, fmt="%.6e")
        out.write("end 0 0 0\n")


def write_channel(args, skews, paths):
    with open(args.out, "w") as out:
        write_header(out, args, args.noise_level * args.level_lsb)
        for pair, skew in enumerate(skews):
            out.write(f"skew_ns {pair} 0 {skew * 1e9:.6e}\n")
        for kind, rx, source, fine in paths:
            taps = TAPS[kind]
            table = phase_table(fine, taps, args.level_lsb)
            out.write(f"{kind} {rx} {source} {taps}\n")
            np.savetxt(out, table, fmt="%.6e")
        out.write("end 0 0 0\n")


def main():
    parser = argparse.ArgumentParser(description="Generate the cable channel of one port")
    parser.add_argument("--length", type=float, required=True, help="cable length in metres")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--level-lsb", type=float, default=100.0,
                        help="ADC LSB per PAM5 level on the line at AFE gain code 32")
    parser.add_argument("--noise-level", type=float, default=0.004,
                        help="AWGN rms at the ADC input, in PAM5 levels on the line")
    parser.add_argument("--max-skew-ns", type=float, default=24.0)
    parser.add_argument("--echo-edge", type=int, default=0,
                        help="end the echo after this many symbols, with a reflection just before")
    parser.add_argument("--kind", choices=("cable", "line"), default="cable",
                        help="cable model, or the symbol-spaced line of the start-up reports (0 or 50 m)")
    parser.add_argument("--pair-phases", default="",
                        help="line kind: pulse time in UI at which each pair samples with the interpolator at "
                             "code 0, from the centre of the partner's main raised-cosine term")
    parser.add_argument("--echo-rms", default="",
                        help="line kind: echo of each pair scaled to this rms in levels, instead of the drawn size")
    parser.add_argument("--echo-range", default="",
                        help="line kind: low and high echo amplitude a, instead of 0.4,0.8")
    parser.add_argument("--echo-next-rms", type=float, default=0.0,
                        help="line kind: echo of each pair scaled so that echo plus NEXT has this rms in levels")
    parser.add_argument("--level-range", default="",
                        help="line kind: draw the ADC LSB per level from this range instead of --level-lsb")
    parser.add_argument("--peak-lsb", type=float, default=500.0,
                        help="line kind: lower a drawn level so that echo plus NEXT stays within this many LSB")
    args = parser.parse_args()

    line_options = (args.pair_phases or args.echo_rms or args.echo_range or args.echo_next_rms
                    or args.level_range)
    if args.kind != "line" and line_options:
        parser.error("--pair-phases, --echo-rms, --echo-range, --echo-next-rms and --level-range "
                     "apply to the line kind only")
    if args.echo_rms and args.echo_next_rms:
        parser.error("give --echo-rms or --echo-next-rms, not both")
    if args.kind == "line":
        args.pair_phases = args.pair_phases or "0,0,0,0"
        print(f"bgt_channel: line kind, {args.length:g} m, {args.level_lsb:g} LSB per level, "
              f"seed {args.seed}", flush=True)
        phases, tables = generate_line(args)
        write_line_channel(args, phases, tables)
        print(f"bgt_channel: wrote {args.out}", flush=True)
        return 0

    print(f"bgt_channel: {args.length:g} m, seed {args.seed}", flush=True)
    skews, paths = generate(args)

    # Report truncation and causality
    worst_tail = 0.0
    worst_early = 0.0
    for kind, rx, source, fine in paths:
        worst_tail = max(worst_tail, tail_share(fine, TAPS[kind]))
        total = np.sum(fine ** 2)
        early = np.sum(fine[FFT_SIZE * 3 // 4:] ** 2) / total if total > 0 else 0.0
        worst_early = max(worst_early, early)
    print(f"bgt_channel: {len(paths)} paths, energy past the last tap at most "
          f"{10 * np.log10(worst_tail + 1e-30):.1f} dB, before time zero at most "
          f"{10 * np.log10(worst_early + 1e-30):.1f} dB", flush=True)

    write_channel(args, skews, paths)
    print(f"bgt_channel: wrote {args.out}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
