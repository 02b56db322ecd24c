#!/usr/bin/env python3
"""Kinglet-DAQ channel chain in double precision, with the fixed-point rules as an option."""

import argparse
import sys
from dataclasses import dataclass, field

import numpy as np
from scipy.signal import lfilter

CHANNELS = 4
HOLDOFF_MIN = 24
HOLDOFF_MAX = 192

RESET_VALUES = {
    "BLK_CTRL": 0,
    "WINDOWS": 0x04081010,
    "CFT": 0x00006602,
    "HOLDOFF": 24,
    "BASELINE": 4,
    "ARRIVAL_THRESH": 0x400,
    "CHANNEL": 0x40000000,
    "INV_TAU1": 0,
    "INV_TAU2": 0,
    "THRESH": 0x7FFFF,
}


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp(value, low, high):
    return max(low, min(high, value))


@dataclass
class ChainConfig:
    sample_width: int = 14
    double: bool = False
    reject: bool = False
    m1: int = 16
    m2: int = 8
    window: int = 16
    gap: int = 4
    delay: int = 2
    fraction: int = 102
    holdoff: int = 24
    baseline_shift: int = 4
    arrival_thresh: int = 0x400
    pedestal: list = field(default_factory=lambda: [0] * CHANNELS)
    gain: list = field(default_factory=lambda: [16384] * CHANNELS)
    inv_tau1: list = field(default_factory=lambda: [0] * CHANNELS)
    inv_tau2: list = field(default_factory=lambda: [0] * CHANNELS)
    thresh: list = field(default_factory=lambda: [0x7FFFF] * CHANNELS)

    @classmethod
    def from_registers(cls, registers, pedestal, sample_width):
        """Fields from register values by name (CHANNEL_0, THRESH_2, ...), reset values elsewhere."""

        def read(name):
            base = name.rsplit("_", 1)[0] if name[-1].isdigit() and name[-2] == "_" else name
            return registers.get(name, RESET_VALUES[base])

        windows = read("WINDOWS")
        cft = read("CFT")
        return cls(
            sample_width=sample_width,
            double=bool(read("BLK_CTRL") >> 1 & 1),
            reject=bool(read("BLK_CTRL") >> 2 & 1),
            m1=clamp(windows & 63, 2, 32),
            m2=clamp(windows >> 8 & 63, 2, 32),
            window=clamp(windows >> 16 & 63, 2, 32),
            gap=windows >> 24 & 63,
            delay=clamp(cft & 15, 1, 8),
            fraction=cft >> 8 & 255,
            holdoff=read("HOLDOFF") & 255,
            baseline_shift=read("BASELINE") & 7,
            arrival_thresh=read("ARRIVAL_THRESH") & 0xFFFFF,
            pedestal=list(pedestal),
            gain=[read(f"CHANNEL_{c}") >> 16 & 0xFFFF for c in range(CHANNELS)],
            inv_tau1=[read(f"INV_TAU1_{c}") & 0xFFFF for c in range(CHANNELS)],
            inv_tau2=[read(f"INV_TAU2_{c}") & 0xFFFF for c in range(CHANNELS)],
            thresh=[sign_extend(read(f"THRESH_{c}"), 20) for c in range(CHANNELS)],
        )

    @property
    def span(self):
        return self.m1 + self.m2 if self.double else self.m1

    @property
    def effective_holdoff(self):
        return min(HOLDOFF_MAX, max(HOLDOFF_MIN, self.holdoff, self.gap + self.window + 1,
                                    self.span + self.delay + 1))


@dataclass
class Hit:
    block: int
    arrival: int
    pick: int
    energy: np.ndarray
    time: list
    qualified: list
    timing_channel: int
    piled_up: bool = False

    @property
    def energy_sum(self):
        return self.energy.sum()

    @property
    def hit_time(self):
        return None if self.timing_channel < 0 else self.time[self.timing_channel]


@dataclass
class BlockResult:
    hits: list
    arrivals: int = 0
    pileup: int = 0
    drain_loss: int = 0
    settle_end: int = -1
    complete_before: int = 0


# Filters

def delayed(values, steps):
    out = np.zeros_like(values)
    if steps < len(values):
        out[steps:] = values[:len(values) - steps]
    return out


def window_sum(values, length):
    """values[n - length] + ... + values[n - 1], zero before the clear."""
    cumulative = np.concatenate([np.zeros((1,) + values.shape[1:], dtype=values.dtype),
                                 np.cumsum(values, axis=0)])
    return cumulative[:-1] - delayed(cumulative, length)[:-1]


def mwd_fixed(x, m, inv_tau, history_width):
    low = -(1 << (history_width - 1))
    high = (1 << (history_width - 1)) - 1
    total = window_sum(x, m)
    fraction = (total * np.asarray(inv_tau, dtype=np.int64) + (1 << 15)) >> 16
    return np.clip(x - delayed(x, m) + fraction, low, high)


def mwd_real(x, m, inv_tau):
    y = np.empty_like(x)
    for c in range(x.shape[1]):
        taps = np.full(m + 1, inv_tau[c])
        taps[0] = 1.0
        taps[m] = inv_tau[c] - 1.0
        y[:, c] = lfilter(taps, [1.0], x[:, c])
    return y


def filter_block(codes, config, fixed):
    """x, y, T and C of one block from its raw codes (instants x 4)."""
    if fixed:
        history_width = config.sample_width + 4
        s = codes.astype(np.int64) - np.asarray(config.pedestal, dtype=np.int64)
        x = (s * np.asarray(config.gain, dtype=np.int64) + (1 << 13)) >> 14
        y = mwd_fixed(x, config.m1, config.inv_tau1, history_width)
        if config.double:
            y = mwd_fixed(y, config.m2, config.inv_tau2, history_width)
        trapezoid = window_sum(y, config.window) + y - delayed(y, config.window)
        cft = 256 * delayed(y, config.delay) - config.fraction * y
    else:
        x = (codes - np.asarray(config.pedestal, dtype=float)) * (np.asarray(config.gain) / 16384.0)
        y = mwd_real(x, config.m1, np.asarray(config.inv_tau1) / 65536.0)
        if config.double:
            y = mwd_real(y, config.m2, np.asarray(config.inv_tau2) / 65536.0)
        trapezoid = lfilter(np.ones(config.window), [1.0], y, axis=0)
        cft = delayed(y, config.delay) - (config.fraction / 256.0) * y
    return x, y, trapezoid, cft


# Block state

def find_arrivals(x, config, fixed):
    previous = delayed(x, 1)
    if fixed:
        tail = (previous * np.asarray(config.inv_tau1, dtype=np.int64) + (1 << 15)) >> 16
    else:
        tail = previous * (np.asarray(config.inv_tau1) / 65536.0)
    step = (x - previous + tail).sum(axis=1)
    edge = step + delayed(step, 1)
    above = edge >= config.arrival_thresh
    before = np.concatenate([[0 >= config.arrival_thresh], above[:-1]])
    return np.flatnonzero(above & ~before)


def quiet_instants(y, config, arrivals, busy):
    count = len(y)
    quiet = ~busy & np.all(y < np.asarray(config.thresh), axis=1)
    quiet[:min(count, config.span + config.window + config.delay)] = False
    protect = config.span + config.delay
    for n in arrivals:
        quiet[n:n + protect + 1] = False
    return quiet


def baseline_updates(trapezoid, quiet, config, fixed):
    """Instants at which a new baseline takes effect, and the values."""
    length = config.window
    start = config.span + config.window + config.delay
    windows = max(0, (len(quiet) - start) // length)
    if windows < 2:
        return np.zeros(0, dtype=np.int64), np.zeros((0, CHANNELS))

    calm = quiet[start:start + windows * length].reshape(windows, length).all(axis=1)
    good = np.flatnonzero(calm[:-1] & calm[1:])
    group = 1 << config.baseline_shift
    groups = len(good) // group
    members = good[:groups * group].reshape(groups, group)

    effective = start + (members[:, -1] + 2) * length
    values = trapezoid[start + (members + 1) * length - 1]
    if fixed:
        base = values.sum(axis=1) >> config.baseline_shift
    else:
        base = values.sum(axis=1) / group
    return effective, base


def form_hits(block, arrivals, config, settle_end):
    result = BlockResult(hits=[], arrivals=len(arrivals), settle_end=settle_end)
    holdoff = config.effective_holdoff
    protect = config.span + config.delay
    last_arrival = None
    open_hit = None
    for n in arrivals:
        protected = last_arrival is not None and n - last_arrival <= protect
        last_arrival = n
        if open_hit is not None and n < open_hit.arrival + holdoff:
            result.pileup += 1
            open_hit.piled_up = True
        elif settle_end < 0 or n < settle_end:
            result.drain_loss += 1
        elif protected:
            result.pileup += 1
        else:
            open_hit = Hit(block=block, arrival=int(n), pick=int(n) + config.gap + config.window,
                           energy=None, time=[None] * CHANNELS, qualified=[False] * CHANNELS,
                           timing_channel=-1)
            result.hits.append(open_hit)
    return result


def crossing(cft, first, last, fixed):
    for n in range(max(first, 1), last + 1):
        before, after = cft[n - 1], cft[n]
        if before < 0 <= after:
            if fixed:
                return 64 * n - (64 * int(after)) // int(after - before)
            return 64.0 * (n - after / (after - before))
    return None


def run_block(block, codes, config, fixed=False, shared=False):
    """Hits of one block that leave the lane with a time; instant 0 follows the clear.

    With shared set, arrivals, quiet instants and qualification are decided on
    the fixed-point x and y, so only the values differ from the fixed-point chain.
    """
    count = len(codes)
    x, y, trapezoid, cft = filter_block(codes, config, fixed)
    if shared and not fixed:
        x, y = filter_block(codes, config, True)[:2]
    arrivals = find_arrivals(x, config, fixed or shared)

    # Settle ends at the first baseline update, before any hit can open.
    busy = np.zeros(count, dtype=bool)
    effective, _ = baseline_updates(trapezoid, quiet_instants(y, config, arrivals, busy), config, fixed)
    settle_end = int(effective[0]) if len(effective) else -1
    result = form_hits(block, arrivals, config, settle_end)

    for hit in result.hits:
        busy[hit.arrival + 1:hit.arrival + config.effective_holdoff] = True
    effective, base = baseline_updates(trapezoid, quiet_instants(y, config, arrivals, busy), config,
                                       fixed)

    complete = []
    last = config.delay + 3
    for hit in result.hits:
        if hit.pick >= count or hit.arrival + last >= count:
            continue
        update = np.searchsorted(effective, hit.pick, side="right") - 1
        level = base[update] if update >= 0 else np.zeros(CHANNELS, dtype=trapezoid.dtype)
        hit.energy = trapezoid[hit.pick] - level
        span = slice(hit.arrival, hit.arrival + last + 1)

        # stuck-channel detection is not modelled
        for c in range(CHANNELS):
            hit.qualified[c] = bool(np.any(y[span, c] >= config.thresh[c]))
            hit.time[c] = crossing(cft[:, c], hit.arrival, hit.arrival + last, fixed)
        candidates = [c for c in range(CHANNELS) if hit.qualified[c]]
        if candidates:
            hit.timing_channel = max(candidates, key=lambda c: (hit.energy[c], -c))
        if hit.hit_time is not None and not (hit.piled_up and config.reject):
            complete.append(hit)
    result.hits = complete
    result.complete_before = count - config.effective_holdoff
    return result


# Files

def read_codes(path):
    """Codes (instants x channels) and the header fields of a generator run."""
    header = {}
    pedestal = None
    with open(path) as stream:
        for line in stream:
            if not line.startswith("#"):
                break
            words = line[1:].split()
            if words and words[0] == "pedestal":
                pedestal = [int(word) for word in words[1:]]
            for word in words:
                if "=" in word:
                    key, value = word.split("=", 1)
                    header[key] = value
    data = np.loadtxt(path, comments="#", dtype=np.int64, ndmin=2)
    if data.shape[0] == 0 or np.any(data[:, 0] != np.arange(data.shape[0]) + data[0, 0]):
        raise ValueError(f"{path}: instants are not consecutive")
    if pedestal is None or "width" not in header or len(pedestal) != data.shape[1] - 1:
        raise ValueError(f"{path}: header lacks the width or the pedestals")
    return data[:, 1:], int(header["width"]), pedestal, int(data[0, 0])


def read_registers(path):
    """NAME VALUE lines, NAME a register such as WINDOWS or THRESH_2."""
    registers = {}
    if path is None:
        return registers
    with open(path) as stream:
        for number, line in enumerate(stream, 1):
            words = line.split("#", 1)[0].replace("=", " ").split()
            if not words:
                continue
            if len(words) != 2:
                raise ValueError(f"{path}:{number}: expected NAME VALUE")
            name = words[0].upper()
            base = name.rsplit("_", 1)[0] if name[-1].isdigit() and name[-2] == "_" else name
            if base not in RESET_VALUES:
                raise ValueError(f"{path}:{number}: unknown register {words[0]}")
            registers[name] = int(words[1], 0)
    return registers


def run_codes(codes, width, pedestal, registers, fixed=False, clear=0, blocks=None, shared=False):
    """Hits of every block, with instants counted in the codes frame."""
    results = []
    for block in range(codes.shape[1] // CHANNELS):
        if blocks is not None and block not in blocks:
            continue
        columns = slice(CHANNELS * block, CHANNELS * block + CHANNELS)
        config = ChainConfig.from_registers(registers, pedestal[columns], width)
        result = run_block(block, codes[clear:, columns], config, fixed, shared)
        result.complete_before += clear
        for hit in result.hits:
            hit.arrival += clear
            hit.pick += clear
            hit.time = [None if t is None else t + 64 * clear for t in hit.time]
        results.append(result)
    return results


def main():
    parser = argparse.ArgumentParser(description="Hits of a generator run through the channel chain.")
    parser.add_argument("codes", help="codes file of a waveform generator run")
    parser.add_argument("--config", help="register values, one NAME VALUE per line")
    parser.add_argument("--fixed", action="store_true", help="apply the fixed-point rules")
    parser.add_argument("--clear", type=int, default=0, help="first instant after the clear")
    args = parser.parse_args()

    try:
        codes, width, pedestal, _ = read_codes(args.codes)
        registers = read_registers(args.config)
    except (OSError, ValueError) as error:
        sys.exit(f"kgl_chain: {error}")

    print("# block channel instant time energy")
    for result in run_codes(codes, width, pedestal, registers, args.fixed, args.clear):
        for hit in result.hits:
            if args.fixed:
                print(f"{hit.block} {hit.timing_channel} {hit.arrival} {hit.hit_time} {hit.energy_sum}")
            else:
                print(f"{hit.block} {hit.timing_channel} {hit.arrival} {hit.hit_time:.6f} "
                      f"{hit.energy_sum:.6f}")


if __name__ == "__main__":
    main()
