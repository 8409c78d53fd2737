#!/usr/bin/env python3
"""Draws behind the Hanning split threshold table of doc/acquisition.rst."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv"))

from model import mcf_acquisition_model as am  # noqa: E402

POINTS = 256
PILOTS = 16
SPACING = 7
RANGE = 8
SNR_DB = 30.0
SEED = 2601
RESIDUALS = (0.40, 0.44, 0.48, 0.49, 0.50)


def pilot_positions(rng):
    """Pseudorandom positions with neighbors at least SPACING bins apart, cyclically."""
    spare = POINTS - PILOTS * SPACING
    cuts = np.sort(rng.integers(0, spare + 1, PILOTS))
    start = int(rng.integers(0, POINTS))
    return sorted(int(start + k * SPACING + cut) % POINTS for k, cut in enumerate(cuts))


def pilot(rng, positions, offset):
    """Unit QPSK tones at p_i + offset spacings in AWGN at SNR_DB per pilot bin."""
    n = np.arange(POINTS)
    signal = np.zeros(POINTS, dtype=complex)
    for position in positions:
        phase = np.pi / 4 + np.pi / 2 * int(rng.integers(0, 4))
        signal += np.exp(1j * (phase + 2 * np.pi * (position + offset) * n / POINTS))
    sigma = np.sqrt(POINTS / 10 ** (SNR_DB / 10))
    return signal + sigma / np.sqrt(2) * (rng.normal(size=POINTS) + 1j * rng.normal(size=POINTS))


def config(positions):
    """Hanning with DETECT 0 and SPLIT 0, which take every attempt to the doubled grid."""
    return am.AcquisitionConfig(points=POINTS, order=1, positions=positions, acq_range=RANGE,
                                detect=0, split=0)


def peak_to_mean(search):
    inside = [search.correlation[d] for d in range(-RANGE, RANGE + 1)]
    return len(inside) * max(inside) / sum(inside)


def draw(rng, residual, draws):
    """RMS error at Q = 1 and Q = 2 in spacings, and the Q = 1 peak-to-mean ratios."""
    errors = {1: [], 2: []}
    ratios = []
    for _ in range(draws):
        positions = pilot_positions(rng)
        offset = int(rng.integers(-RANGE + 1, RANGE)) + float(rng.choice([-1, 1])) * residual
        samples = pilot(rng, positions, offset)

        # Q = 1 estimate whatever its split test says
        settings = config(positions)
        spectrum = am.grid_spectrum(am.derotated(samples, 0), False)
        search = am.coarse_search(spectrum, settings, 1)
        fine = am.fine_estimate(spectrum, settings, 1, search.shift)
        errors[1].append(search.shift + fine.delta - offset)
        ratios.append(peak_to_mean(search))

        doubled = am.acquire(samples, 0, settings)
        if doubled.outcome != am.SUCCESS or doubled.q != 2:
            raise RuntimeError(f"residual {residual}: {doubled.outcome} at Q = {doubled.q}")
        errors[2].append(doubled.offset - offset)
    rms = {q: float(np.sqrt(np.mean(np.square(values)))) for q, values in errors.items()}
    return rms[1], rms[2], float(np.mean(ratios)), float(np.min(ratios))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--draws", type=int, default=400, help="draws per residual")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--residuals", type=float, nargs="+", default=RESIDUALS)
    args = parser.parse_args()

    print(f"N = {POINTS}, {PILOTS} pilots at least {SPACING} bins apart, D = {RANGE}, "
          f"{SNR_DB:g} dB, {args.draws} draws per residual, seed {args.seed}")
    print("residual  Q=1 RMS  Q=2 RMS  Q=1 peak-to-mean mean, lowest")
    for residual in args.residuals:
        rng = np.random.default_rng([args.seed, int(round(residual * 100))])
        single, doubled, mean, lowest = draw(rng, residual, args.draws)
        print(f"{residual:8.3f}  {single:7.4f}  {doubled:7.4f}  {mean:.2f}, {lowest:.2f}")


if __name__ == "__main__":
    main()
