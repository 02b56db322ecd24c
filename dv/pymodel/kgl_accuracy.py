#!/usr/bin/env python3
"""Timing and energy accuracy of reported hits against the double-precision chain."""

import argparse
import math
import sys

import numpy as np

# keeps the import from writing a cache into the source tree
sys.dont_write_bytecode = True
import kgl_chain  # noqa: E402

TIME_RMS_LIMIT = 1.0 / 32.0
ENERGY_LIMIT = 0.5
MATCH_DISTANCE = 2


def read_hits(path, offset):
    """block channel instant time energy, time in 1/64 sample."""
    hits = []
    with open(path) as stream:
        for number, line in enumerate(stream, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 5:
                raise ValueError(f"{path}:{number}: expected block channel instant time energy")
            try:
                block, channel, instant = (int(word, 0) for word in words[:3])
                time, energy = float(words[3]), float(words[4])
            except ValueError:
                raise ValueError(f"{path}:{number}: not a number") from None
            if not 0 <= channel < kgl_chain.CHANNELS or not math.isfinite(time + energy):
                raise ValueError(f"{path}:{number}: bad channel or value")
            hits.append((block, channel, instant - offset, time - 64 * offset, energy))
    return hits


def match(reported, results):
    """Pairs each reported hit with the model hit of its block nearest in arrival."""
    model = {(hit.block, hit.arrival): hit for result in results for hit in result.hits}
    offsets = sorted(range(-MATCH_DISTANCE, MATCH_DISTANCE + 1), key=abs)

    pairs = []
    unmatched = []
    used = set()
    for entry in reported:
        keys = [(entry[0], entry[2] + offset) for offset in offsets]
        key = next((key for key in keys if key in model and key not in used), None)
        if key is None:
            unmatched.append(entry)
            continue
        used.add(key)
        pairs.append((entry, model[key]))

    missing = [hit for result in results for hit in result.hits
               if (hit.block, hit.arrival) not in used and hit.arrival < result.complete_before]
    return pairs, unmatched, missing


def print_row(name, value, limit, passed):
    print(f"{name:<36} {value:>14} {limit:>14}  {'pass' if passed else 'FAIL'}")
    return passed


def shared_energy_error(pairs, shared_results):
    """Largest energy error against the chain with the fixed-point decisions."""
    shared = {(hit.block, hit.arrival): hit for result in shared_results for hit in result.hits}
    errors = []
    for entry, hit in pairs:
        reference = shared.get((hit.block, hit.arrival))
        if reference is not None:
            errors.append(100.0 * abs(entry[4] - reference.energy_sum) / abs(reference.energy_sum))
    return max(errors) if errors else None


def measure(pairs, unmatched, missing, shared_worst):
    time_errors = []
    energy_errors = []
    no_time = 0
    moved = 0
    for (block, channel, instant, time, energy), hit in pairs:
        moved += instant != hit.arrival
        if hit.time[channel] is None:
            no_time += 1
            continue
        time_errors.append((time - hit.time[channel]) / 64.0)
        energy_errors.append(100.0 * abs(energy - hit.energy_sum) / abs(hit.energy_sum))

    passed = print_row("hits compared", len(pairs), "> 0", len(pairs) > 0)
    passed &= print_row("reported hits without a model hit", len(unmatched), "0", not unmatched)
    passed &= print_row("model hits not reported", len(missing), "0", not missing)
    passed &= print_row("hits with another arrival instant", moved, "-", True)
    passed &= print_row("channels without a model crossing", no_time, "0", no_time == 0)
    if time_errors:
        errors = np.asarray(time_errors)
        rms = float(np.sqrt(np.mean(errors ** 2)))
        passed &= print_row("mean time error (sample)", f"{errors.mean():.5f}", "-", True)
        passed &= print_row("RMS time error (sample)", f"{rms:.5f}", f"<= {TIME_RMS_LIMIT:.5f}",
                            rms <= TIME_RMS_LIMIT)
        worst = max(energy_errors)
        passed &= print_row("largest energy error (%)", f"{worst:.4f}", f"<= {ENERGY_LIMIT}",
                            worst <= ENERGY_LIMIT)
        if shared_worst is not None:
            print_row("  with the chip's window choice (%)", f"{shared_worst:.4f}", "-", True)
    else:
        passed &= print_row("RMS time error (sample)", "none", f"<= {TIME_RMS_LIMIT:.5f}", False)
        passed &= print_row("largest energy error (%)", "none", f"<= {ENERGY_LIMIT}", False)
    return passed


def compare_exact(pairs, unmatched, missing):
    differ = 0
    for (block, channel, instant, time, energy), hit in pairs:
        differ += (instant, channel, time, energy) != (hit.arrival, hit.timing_channel,
                                                       hit.hit_time, hit.energy_sum)
    passed = print_row("hits compared", len(pairs), "> 0", len(pairs) > 0)
    passed &= print_row("reported hits without a model hit", len(unmatched), "0", not unmatched)
    passed &= print_row("model hits not reported", len(missing), "0", not missing)
    passed &= print_row("hits not bit-exact", differ, "0", differ == 0)
    return passed


def main():
    parser = argparse.ArgumentParser(description="Measure reported hits against the chain model.")
    parser.add_argument("codes", help="codes file of the waveform generator run")
    parser.add_argument("hits", help="reported hits: block channel instant time energy")
    parser.add_argument("--config", help="register values, one NAME VALUE per line")
    parser.add_argument("--clear", type=int, default=0, help="first instant after the clear")
    parser.add_argument("--offset", type=int, default=0,
                        help="reported instant minus the codes instant")
    parser.add_argument("--exact", action="store_true",
                        help="compare bit for bit with the fixed-point rules instead")
    args = parser.parse_args()

    try:
        codes, width, pedestal, _ = kgl_chain.read_codes(args.codes)
        registers = kgl_chain.read_registers(args.config)
        reported = read_hits(args.hits, args.offset)
    except (OSError, ValueError) as error:
        print(f"kgl_accuracy: {error}", file=sys.stderr)
        return 2

    results = kgl_chain.run_codes(codes, width, pedestal, registers, args.exact, args.clear)
    pairs, unmatched, missing = match(reported, results)
    print(f"{'figure':<36} {'value':>14} {'limit':>14}  result")
    if args.exact:
        passed = compare_exact(pairs, unmatched, missing)
    else:
        # The baseline keeps or skips a window on a threshold, so one LSB
        # of y can move the baseline by its noise. We print the error with
        # the fixed-point decisions as well to tell the two causes apart.
        shared = kgl_chain.run_codes(codes, width, pedestal, registers, False, args.clear,
                                     shared=True)
        passed = measure(pairs, unmatched, missing, shared_energy_error(pairs, shared))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
