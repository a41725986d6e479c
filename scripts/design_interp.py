#!/usr/bin/env python3
"""Design the two default 17-row tables of the 8-tap fractional-delay interpolator.

Rows 0 and 16 are the impulses for delays of 3 and 4 samples. Rows 1 to 15
are fitted jointly, by weighted least squares over the 128 filters that the
sub-phase blend forms from them, and rounded to signed Q1.14. The tables are
written one coefficient per line, table 0 and then table 1, each in
row * 8 + tap order (TBL_INTERP word set * 256 + row * 8 + tap).
"""

import argparse
import pathlib
import sys

import numpy as np

TAPS = 8
PHASES = 16
ROWS = PHASES + 1
SUBPHASES = 8
FRACTIONS = PHASES * SUBPHASES
CENTRE = 3
FRAC_BITS = 14
BANDWIDTH = 0.60
STEP = 1 / 128
CENTRES = np.arange(4, 33) * STEP
GRID = np.linspace(0.0, 0.5, 513)
ITERATIONS = 20

# software selects table 0 up to the changeover and table 1 above it
CHANGEOVER = 3 / 16

# design bands of the two tables
BANDS = ((4 * STEP, 1 / 8), (25 * STEP, 1 / 4))

# error target in dB below the signal for a pulse centred up to each edge
TARGETS = ((1 / 8, 50.0), (1 / 4, 40.0))

# the interpolator's share of each target: what the worst delay-step error of
# the top-level accuracy cases (51.9 dB at fs/8, 45.4 dB at fs/4) leaves of it
BUDGETS = ((1 / 8, 54.5), (1 / 4, 41.5))


def pulse_power(centre):
    half_width = 0.5 * centre * BANDWIDTH
    sigma = np.sqrt(2 * np.log(2)) / (2 * np.pi * half_width)
    power = np.exp(-4 * np.pi ** 2 * sigma ** 2 * (GRID - centre) ** 2)
    return power / power.sum()


def target_db(centre, limits=TARGETS):
    for edge, target in limits:
        if centre <= edge + 1e-12:
            return target
    return limits[-1][1]


def blend_maps():
    """Taps of each blended filter as a map of the free rows plus a constant."""
    free = (PHASES - 1) * TAPS
    maps = np.zeros((FRACTIONS, TAPS, free))
    constants = np.zeros((FRACTIONS, TAPS))
    for fraction in range(FRACTIONS):
        phase, sub = divmod(fraction, SUBPHASES)
        for row, share in ((phase, (SUBPHASES - sub) / SUBPHASES), (phase + 1, sub / SUBPHASES)):
            if row == 0:
                constants[fraction, CENTRE] += share
            elif row == PHASES:
                constants[fraction, CENTRE + 1] += share
            else:
                maps[fraction, :, (row - 1) * TAPS:row * TAPS] += share * np.eye(TAPS)
    return maps, constants


BLEND_MAPS, BLEND_CONSTANTS = blend_maps()


def design_table(weight):
    # normal equations of the weighted error energy summed over all fractions
    w = 2 * np.pi * GRID
    taps = np.arange(TAPS)
    delays = CENTRE + np.arange(FRACTIONS) / FRACTIONS
    gram = np.cos(np.subtract.outer(taps, taps)[:, :, None] * w) @ weight
    wanted = np.cos(w * (taps[None, :, None] - delays[:, None, None])) @ weight
    matrix = np.einsum("kti,tu,kuj->ij", BLEND_MAPS, gram, BLEND_MAPS, optimize=True)
    vector = np.einsum("kti,kt->i", BLEND_MAPS, wanted - BLEND_CONSTANTS @ gram, optimize=True)
    rows = np.linalg.solve(matrix, vector)

    table = np.zeros((ROWS, TAPS))
    table[0, CENTRE] = 1.0
    table[PHASES, CENTRE + 1] = 1.0
    table[1:PHASES] = rows.reshape(PHASES - 1, TAPS)
    return np.round(table * (1 << FRAC_BITS)).astype(np.int64)


def blended(fixed):
    filters = []
    for phase in range(PHASES):
        for sub in range(SUBPHASES):
            mix = (SUBPHASES - sub) * fixed[phase] + sub * fixed[phase + 1]
            filters.append(mix / (SUBPHASES << FRAC_BITS))
    return np.array(filters)


def pulse_errors(fixed, centre):
    """Relative error energy of the pulse at each of the 128 fractions."""
    w = 2 * np.pi * GRID
    delays = CENTRE + np.arange(FRACTIONS) / FRACTIONS
    response = blended(fixed) @ np.exp(-1j * np.outer(np.arange(TAPS), w))
    ideal = np.exp(-1j * np.outer(delays, w))
    return (np.abs(response - ideal) ** 2) @ pulse_power(centre)


def figures(fixed, centres):
    errors = [pulse_errors(fixed, c) for c in centres]
    mean = np.array([10 * np.log10(e.mean()) for e in errors])
    worst = np.array([10 * np.log10(e.max()) for e in errors])
    return mean, worst


def design_band(centres):
    budgets = np.array([target_db(c, BUDGETS) for c in centres])
    scale = np.ones(len(centres))
    best = None
    for _ in range(ITERATIONS):
        weight = sum(s * pulse_power(c) for s, c in zip(scale, centres))
        fixed = design_table(weight)
        mean, _ = figures(fixed, centres)
        margin = -mean - budgets
        if best is None or margin.min() > best[0]:
            best = (margin.min(), fixed)
        scale *= 10 ** ((margin.mean() - margin) / 10)
        scale /= scale.max()
    return best[1]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    root = pathlib.Path(__file__).resolve().parent.parent
    parser.add_argument("--out", type=pathlib.Path,
                        default=root / "dv" / "tests" / "cases" / "interp_coefs.txt")
    args = parser.parse_args()

    tables = []
    for low, high in BANDS:
        inside = (CENTRES >= low - 1e-12) & (CENTRES <= high + 1e-12)
        tables.append(design_band(CENTRES[inside]))
    for fixed in tables:
        if np.abs(fixed).max() >= 1 << 15:
            sys.exit("coefficient out of Q1.14 range")

    args.out.parent.mkdir(parents=True, exist_ok=True)
    with open(args.out, "w", encoding="ascii") as out:
        out.write("# generated by scripts/design_interp.py\n")
        for fixed in tables:
            for value in fixed.flatten():
                out.write(f"{int(value)}\n")

    # the status checks each centre with the table software selects for it
    results = [figures(fixed, CENTRES) for fixed in tables]
    status = 0
    print("centre      table 0 mean  worst     table 1 mean  worst     target")
    for index, centre in enumerate(CENTRES):
        target = target_db(centre)
        chosen = 0 if centre <= CHANGEOVER + 1e-12 else 1
        cells = []
        for set_index, (mean, worst) in enumerate(results):
            mark = "*" if set_index == chosen else " "
            cells.append(f"{mean[index]:7.1f} {worst[index]:7.1f} dB{mark}")
        print(f"{round(centre / STEP):2d} fs/128   " + "   ".join(cells) + f"  {-target:5.0f} dB")
        status |= int(results[chosen][0][index] > -target)
    return status


if __name__ == "__main__":
    sys.exit(main())
