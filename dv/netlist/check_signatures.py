"""Recompute the interval signatures of a pattern log on the CUT netlist and compare them with the RTL's."""
import argparse
import re
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from cut_sim import NUM_CHAINS, ROOT, ScanModel, load_circuit

CONST_PKG = ROOT / "rtl" / "lb_const_pkg.sv"
MISR_WIDTH = 64
MISR_MASK = (1 << MISR_WIDTH) - 1
NUM_SETS = 4
SHOWN = 5


@dataclass
class Run:
    number: int
    shift_len: int = 0
    shift_div: int = 0
    window: int = 0
    core_pulses: int = 0
    half_pulses: int = 0
    patterns: int = 0
    intervals: int = 0
    density: int = 0
    hold_enable: int = 0
    schedule: list = field(default_factory=list)
    chain_length: list = field(default_factory=list)
    x_mask: list = field(default_factory=list)
    loads: dict = field(default_factory=dict)
    unloads: dict = field(default_factory=dict)
    signatures: list = field(default_factory=list)
    ended: str = ""

    @property
    def total(self):
        return self.patterns * self.intervals

    def describe(self):
        return (f"L {self.shift_len} D {self.shift_div} W {self.window} NC {self.core_pulses} "
                f"NH {self.half_pulses} P {self.patterns} I {self.intervals} d {self.density} "
                f"runs {'/'.join(str(r) for r in self.schedule)}")


def misr_poly(path=CONST_PKG):
    """MISR_POLY of lb_const_pkg, without its leading term."""
    match = re.search(r"MISR_POLY\s*=\s*64'h([0-9A-Fa-f_]+)", path.read_text(encoding="utf-8"))
    if not match:
        raise ValueError(f"MISR_POLY not found in {path}")
    return int(match.group(1).replace("_", ""), 16)


def read_log(path):
    """Runs of a pattern log, each with its parameters, loads and signatures."""
    runs = []
    run = None
    with open(path, encoding="ascii") as handle:
        header = handle.readline().split()
        if header != ["lb_pattern_log", "1"]:
            raise ValueError(f"{path} is not a pattern log")
        for number, line in enumerate(handle, 2):
            words = line.split()
            if not words:
                continue
            key, values = words[0], words[1:]
            if key == "run":
                run = Run(int(values[0]))
                runs.append(run)
            elif run is None:
                raise ValueError(f"{path}:{number}: {key} before the first run")
            elif key == "shift":
                run.shift_len, run.shift_div = map(int, values)
            elif key == "window":
                run.window, run.core_pulses, run.half_pulses = map(int, values)
            elif key == "count":
                run.patterns, run.intervals = map(int, values)
            elif key == "hold":
                run.density, run.hold_enable = int(values[0]), int(values[1], 16)
            elif key == "schedule":
                run.schedule = [int(value) for value in values]
            elif key == "chains":
                run.chain_length = [int(value) for value in values]
            elif key == "xmask":
                run.x_mask = [int(value, 16) for value in values]
            elif key in ("load", "unload"):
                words = [int(value, 16) for value in values[1:]]
                if len(words) != run.shift_len:
                    raise ValueError(f"{path}:{number}: {key} with {len(words)} shifts")
                (run.loads if key == "load" else run.unloads)[int(values[0])] = words
            elif key == "sig":
                run.signatures.append((int(values[0]), int(values[1], 16)))
            elif key in ("end", "abort"):
                run.ended = key
            else:
                raise ValueError(f"{path}:{number}: unknown line {key}")
    return runs


def weight_sets(run):
    """Weight set of every pattern of the run, from the schedule."""
    order = [s for s in range(NUM_SETS) for _ in range(run.schedule[s])]
    return [order[n % len(order)] for n in range(run.total)]


def shift_bits(table, first, count):
    """Logged words of patterns first .. first+count-1 as (patterns, L, chains) bits."""
    words = np.array([table[n] for n in range(first, first + count)], dtype=np.uint32)
    return ((words[:, :, None] >> np.arange(NUM_CHAINS, dtype=np.uint32)) & 1).astype(np.uint8)


def fold(samples, unknown, run, first, poly, signatures, errors):
    """Absorb the unloads of patterns first.. into the MISR, one sample of every chain per step."""
    weights = np.uint64(1) << (2 * np.arange(NUM_CHAINS, dtype=np.uint64))
    lengths = np.array(run.chain_length)
    in_range = np.arange(run.shift_len)[:, None] < lengths[None, :]
    for offset in range(samples.shape[0]):
        pattern = first + offset
        interval = pattern // run.patterns
        unmasked = in_range & ~((run.x_mask[interval] >> np.arange(NUM_CHAINS)) & 1).astype(bool)
        for shift, chain in zip(*np.nonzero(unknown[offset] & unmasked)):
            errors.append(f"pattern {pattern} sample {shift} of chain {chain} is X and not masked")
        vectors = ((samples[offset] & unmasked).astype(np.uint64) * weights).sum(axis=1)
        if pattern % run.patterns == 0:
            signatures[interval] = 0
        state = signatures[interval]
        for vector in vectors.tolist():
            state = ((state << 1) & MISR_MASK) ^ (poly if state >> (MISR_WIDTH - 1) else 0) ^ vector
        signatures[interval] = state


def compare_samples(samples, unknown, logged, run, first, errors):
    """Netlist unload samples against the chain outputs of the CUT model in the RTL run."""
    lengths = np.array(run.chain_length)
    in_range = np.arange(run.shift_len)[:, None] < lengths[None, :]
    differ = (samples != logged) & in_range[None] & ~unknown.astype(bool)
    for offset, shift, chain in list(zip(*np.nonzero(differ)))[:SHOWN]:
        errors.append(f"pattern {first + offset} sample {shift} of chain {chain}: netlist "
                      f"{samples[offset, shift, chain]}, CUT model {logged[offset, shift, chain]}")
    return int(differ.sum())


def check_run(model, run, poly, batch):
    """Expected signatures of one completed run against the logged ones; returns the errors."""
    errors = []
    if run.chain_length != model.lengths:
        return [f"logged chain lengths {run.chain_length} differ from the netlist {model.lengths}"]
    missing = [n for n in range(run.total) if n not in run.loads or n not in run.unloads]
    if missing:
        return [f"{len(missing)} loads or unloads missing, the first is {missing[0]}"]
    expected = {}
    observed = {}
    different = 0
    times = {"load": 0.0, "capture": 0.0, "fold": 0.0}
    for first in range(0, run.total, batch):
        count = min(batch, run.total - first)
        start = time.monotonic()
        values = model.load(shift_bits(run.loads, first, count))
        loaded = time.monotonic()
        known, unknown = model.capture(values, run.core_pulses, run.half_pulses)
        captured = time.monotonic()
        samples = model.unload(known, run.shift_len)
        unknown = model.unload(unknown, run.shift_len)
        logged = shift_bits(run.unloads, first, count)
        different += compare_samples(samples, unknown, logged, run, first, errors)
        fold(samples, unknown, run, first, poly, expected, errors)
        fold(logged, np.zeros_like(logged), run, first, poly, observed, [])
        times["load"] += loaded - start
        times["capture"] += captured - loaded
        times["fold"] += time.monotonic() - captured
    print("  " + ", ".join(f"{step} {seconds:.1f} s" for step, seconds in times.items()))
    print(f"  {different} known unload samples differ from the CUT model in the RTL run")
    signatures = run.signatures
    if [k for k, _ in signatures] != list(range(run.intervals)):
        errors.append(f"the RTL gave signatures of intervals {[k for k, _ in signatures]}")
    print("  interval  RTL signature     netlist fold      CUT model fold")
    for interval, value in signatures:
        want = expected.get(interval)
        verdict = "match" if want == value else "MISMATCH"
        print(f"  {interval:8d}  {value:016x}  {want or 0:016x}  {observed.get(interval, 0):016x}"
              f"  {verdict}")
        if want != value:
            errors.append(f"interval {interval}: expected {want or 0:016x}, got {value:016x}")
    return errors


def mixed_features(run):
    """The features that the mixed run must exercise, and whether each is there."""
    sets = weight_sets(run)
    switch_on_reseed = [n for n in range(run.patterns, run.total, run.patterns)
                        if sets[n] != sets[n - 1]]
    return {
        "unequal chains": len(set(run.chain_length)) > 1,
        "holding on": run.density > 0 and run.hold_enable != 0,
        "set switch on a reseed": bool(switch_on_reseed),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", type=Path)
    parser.add_argument("--netlist", type=Path, default=ROOT / "build" / "netlist" / "lb_tb_cut.v")
    parser.add_argument("--batch", type=int, default=4096, help="patterns simulated at once")
    parser.add_argument("--mixed", action="store_true", help="require the mixed run features")
    args = parser.parse_args()

    start = time.monotonic()
    runs = read_log(args.log)
    parsed = time.monotonic()
    print(f"log {args.log}: {len(runs)} runs, read in {parsed - start:.1f} s")
    completed = [run for run in runs if run.ended == "end"]
    if not completed:
        print("FAIL no completed run in the log")
        return 1
    batch = min(args.batch, max(run.total for run in completed))
    circuit = load_circuit(args.netlist)
    model = ScanModel(circuit, max(64, -(-batch // 8) * 8))
    print(f"netlist loaded and chains traced in {time.monotonic() - parsed:.1f} s")
    poly = misr_poly()

    failures = 0
    for run in runs:
        print(f"run {run.number}: {run.describe()}")
        if run.ended != "end":
            print("  aborted, not checked")
            continue
        started = time.monotonic()
        errors = check_run(model, run, poly, batch)
        if args.mixed:
            for name, present in mixed_features(run).items():
                print(f"  {name}: {'yes' if present else 'NO'}")
                if not present:
                    errors.append(f"the run has no {name}")
        for error in errors[:SHOWN]:
            print(f"  ERROR {error}")
        if len(errors) > SHOWN:
            print(f"  ... {len(errors) - SHOWN} more errors")
        print(f"  {run.intervals} signatures, {'FAIL' if errors else 'ok'} "
              f"in {time.monotonic() - started:.1f} s")
        failures += bool(errors)
    print(f"{len(completed)} runs checked, {failures} failed, {time.monotonic() - start:.1f} s")
    print("FAIL" if failures else "PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
