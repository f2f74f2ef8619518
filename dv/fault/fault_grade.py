"""Stuck-at and launch-on-capture transition fault grading of the CUT netlist on logged patterns."""
import argparse
import math
import sys
import time
from pathlib import Path

import numba
import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "netlist"))

from check_signatures import read_log, shift_bits  # noqa: E402
from cut_sim import NUM_CHAINS, ZERO, ScanModel, load_circuit  # noqa: E402
from kyupy import sim  # noqa: E402

# Gate inputs whose stuck value equals a stuck value of the output: (input value, output value)
EQUIVALENT = {"AND2": (0, 0), "NAND2": (0, 1), "OR2": (1, 1), "NOR2": (1, 0)}
OPS = (sim.BUF1, sim.INV1, sim.AND2, sim.NAND2, sim.OR2, sim.NOR2, sim.XOR2, sim.XNOR2, sim.MUX21)


@numba.njit(cache=True)
def faulty_prop(ops, c_locs, good, value, changed, fault_line, mask, model):
    """Propagate only the ops whose inputs differ from the good machine."""
    width = good.shape[1]
    for k in range(ops.shape[0]):
        o0l = ops[k, 1]
        active = o0l == fault_line
        for j in range(2, 6):
            line = ops[k, j]
            if line >= 0 and changed[c_locs[line]]:
                active = True
        if not active:
            continue
        op = ops[k, 0]
        o0 = c_locs[o0l]
        x0 = c_locs[ops[k, 2]]
        x1 = c_locs[ops[k, 3]] if ops[k, 3] >= 0 else x0
        x2 = c_locs[ops[k, 4]] if ops[k, 4] >= 0 else x0
        s0 = value if changed[x0] else good
        s1 = value if changed[x1] else good
        s2 = value if changed[x2] else good
        differs = False
        for byte in range(width):
            a = s0[x0, byte]
            b = s1[x1, byte]
            if op == sim.BUF1:
                r = a
            elif op == sim.INV1:
                r = ~a
            elif op == sim.AND2:
                r = a & b
            elif op == sim.NAND2:
                r = ~(a & b)
            elif op == sim.OR2:
                r = a | b
            elif op == sim.NOR2:
                r = ~(a | b)
            elif op == sim.XOR2:
                r = a ^ b
            elif op == sim.XNOR2:
                r = ~(a ^ b)
            else:
                select = s2[x2, byte]
                r = (a & ~select) | (b & select)
            if o0l == fault_line:
                r = r & ~mask[byte] if model == 0 else r | mask[byte]
            value[o0, byte] = r
            if r != good[o0, byte]:
                differs = True
        if differs:
            changed[o0] = True


class Grader:
    """Good-machine snapshots of one pattern batch and single-fault simulation against them."""

    def __init__(self, model, observed_chains):
        self.model = model
        self.sim = model.sim
        simulator = self.sim
        if not set(np.unique(simulator.ops[:, 0]).tolist()) <= set(OPS):
            raise ValueError("the netlist has ops the grader does not know")
        self.ops = np.ascontiguousarray(simulator.ops[:, :6]).astype(np.int64)
        self.c_locs = np.asarray(simulator.c_locs, dtype=np.int64)
        ppi = dict(zip(simulator.pippi_s_locs.tolist(), simulator.pippi_c_locs.tolist()))
        ppo = dict(zip(simulator.poppo_s_locs.tolist(), simulator.poppo_c_locs.tolist()))
        self.q_locs = np.array([ppi[f] for f in model.flops])
        self.d_locs = np.array([ppo[f] for f in model.flops])
        self.domain = model.domain
        watched = np.zeros(len(model.flops), dtype=bool)
        for c in observed_chains:
            watched[model.chains[c]] = True
        self.watched = watched
        self.changed = np.zeros(simulator.c_len, dtype=bool)

    def good(self, values, core_pulses, half_pulses):
        """Snapshots of every line before each capture pulse, and of one shift cycle."""
        model, simulator = self.model, self.sim
        self.pulses = [0] * core_pulses + [1] * half_pulses
        self.count = values.shape[-1]
        self.values = values
        valid = np.zeros(simulator.sims, dtype=np.uint8)
        valid[:self.count] = 1
        self.valid = np.packbits(valid, bitorder="little")
        model.start_capture(values, ram=ZERO)
        self.snapshots = []
        for domain in self.pulses:
            simulator.s_to_c()
            simulator.c_prop()
            self.snapshots.append(simulator.c[:, 0, :].copy())
            simulator.c_to_s()
            taken = model.flops[model.domain == domain]
            simulator.s[0, taken, :2] = simulator.s[1, taken, :2]
        model.start_capture(values, ram=ZERO)
        model.set_port("cut_req", (np.uint8(255), np.uint8(255)), 36)
        simulator.s_to_c()
        simulator.c_prop()
        self.shift = simulator.c[:, 0, :].copy()
        self.value = np.zeros_like(self.shift)

    def prop(self, good, state, line, mask, model):
        """One faulty propagate from a faulty flop state (flop -> bytes); returns next D values."""
        self.changed[:] = False
        for flop, bytes_ in state.items():
            loc = self.q_locs[flop]
            self.value[loc] = bytes_
            self.changed[loc] = True
        faulty_prop(self.ops, self.c_locs, good, self.value, self.changed, line, mask, model)
        return {i: self.value[self.d_locs[i]].copy() for i in np.nonzero(self.changed[self.d_locs])[0]}

    def stuck_at(self, line, stuck, shift=True):
        """True when the stuck-at fault shows in a watched flop, in shift or after the capture."""
        mask = self.valid
        if shift:
            shifted = self.prop(self.shift, {}, line, mask, stuck)
            for flop, bytes_ in shifted.items():
                if self.watched[flop] and np.any((bytes_ ^ self.shift[self.d_locs[flop]]) & mask):
                    return True
        state = {}
        for good, domain in zip(self.snapshots, self.pulses):
            captured = self.prop(good, state, line, mask, stuck)
            state = {f: b for f, b in state.items() if self.domain[f] != domain}
            state.update({f: b for f, b in captured.items() if self.domain[f] == domain})
        return any(self.watched[f] and np.any((b ^ self.final_state(f)) & self.valid)
                   for f, b in state.items())

    def reference(self, line, stuck):
        """The capture with kyupy's own fault injection on every line, to cross-check stuck_at."""
        model, simulator = self.model, self.sim
        model.start_capture(self.values, ram=ZERO)
        for domain in self.pulses:
            simulator.s_to_c()
            simulator.c_prop(fault_line=line, fault_mask=self.valid, fault_model=stuck)
            simulator.c_to_s()
            taken = model.flops[model.domain == domain]
            simulator.s[0, taken, :2] = simulator.s[1, taken, :2]
        faulty = simulator.s[0, model.flops, 0]
        good = np.array([self.final_state(f) for f in range(len(model.flops))])
        return bool(np.any(((faulty ^ good) & self.valid)[self.watched]))

    def observable(self):
        """Lines with a structural path to a watched flop, through the logic and through flops."""
        drivers = {}
        for row in self.ops:
            drivers[self.c_locs[row[1]]] = [self.c_locs[line] for line in row[2:6] if line >= 0]
        for q, d in zip(self.q_locs, self.d_locs):
            drivers[q] = [d]
        reached = np.zeros(self.sim.c_len, dtype=bool)
        stack = list(self.d_locs[self.watched])
        while stack:
            loc = stack.pop()
            if reached[loc]:
                continue
            reached[loc] = True
            stack.extend(drivers.get(loc, []))
        return reached

    def seen(self, locs):
        """Per line, whether it was 0 and 1 in some pattern of any good snapshot."""
        planes = [snapshot[locs] for snapshot in self.snapshots + [self.shift]]
        zero = np.any([np.any(~plane & self.valid, axis=1) for plane in planes], axis=0)
        one = np.any([np.any(plane & self.valid, axis=1) for plane in planes], axis=0)
        return zero, one

    def final_state(self, flop):
        """Good flop value after the whole capture."""
        for index in range(len(self.pulses) - 1, -1, -1):
            if self.domain[flop] == self.pulses[index]:
                return self.snapshots[index][self.d_locs[flop]]
        return self.snapshots[0][self.q_locs[flop]]

    def transition(self, line, rising):
        """True when the launch makes the line transition and its late value shows at capture."""
        loc = self.c_locs[line]
        for domain in (0, 1):
            steps = [i for i, d in enumerate(self.pulses) if d == domain]
            if len(steps) < 2:
                continue
            launch, capture = self.snapshots[steps[0]], self.snapshots[steps[1]]
            if rising:
                mask = ~launch[loc] & capture[loc] & self.valid
            else:
                mask = launch[loc] & ~capture[loc] & self.valid
            if not mask.any():
                continue
            captured = self.prop(capture, {}, line, mask, 0 if rising else 1)
            for flop, bytes_ in captured.items():
                if (self.domain[flop] == domain and self.watched[flop]
                        and np.any((bytes_ ^ capture[self.d_locs[flop]]) & mask)):
                    return True
        return False


def fault_lists(circuit, injectable):
    """Collapsed stuck-at faults (line, value) and transition faults (line, rising)."""
    dropped = set()
    for node in circuit.nodes:
        kind = node.kind
        if kind in ("INV1", "BUF1"):
            for line in node.ins:
                dropped.add((line.index, 0))
                dropped.add((line.index, 1))
        elif kind in EQUIVALENT:
            for line in node.ins:
                dropped.add((line.index, EQUIVALENT[kind][0]))
    stuck = [(line, value) for line in sorted(injectable) for value in (0, 1)
             if (line, value) not in dropped]
    transition = [(line, rising) for line in sorted(injectable) for rising in (True, False)]
    return stuck, transition


def interval(detected, total):
    """Coverage and its 95% Wilson interval in percent."""
    if total == 0:
        return 0.0, 0.0, 0.0
    z = 1.96
    p = detected / total
    centre = (p + z * z / (2 * total)) / (1 + z * z / total)
    half = z * math.sqrt(p * (1 - p) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return 100 * p, 100 * (centre - half), 100 * (centre + half)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", type=Path)
    parser.add_argument("--run", type=int, default=0, help="run of the log to grade")
    parser.add_argument("--model", choices=("stuck", "transition"), default="stuck")
    parser.add_argument("--sample", type=int, default=2000, help="faults graded, 0 for all")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--patterns", type=int, default=0, help="first patterns only, 0 for all")
    parser.add_argument("--batch", type=int, default=1024)
    parser.add_argument("--check", type=int, default=0,
                        help="faults of the first batch also simulated by kyupy alone")
    parser.add_argument("--netlist", type=Path, default=ROOT / "build" / "netlist" / "lb_tb_cut.v")
    args = parser.parse_args()

    start = time.monotonic()
    runs = [run for run in read_log(args.log) if run.number == args.run]
    if not runs or runs[0].ended != "end":
        print(f"FAIL run {args.run} of {args.log} is missing or did not complete")
        return 1
    run = runs[0]
    total = run.total if args.patterns == 0 else min(args.patterns, run.total)
    missing = [n for n in range(total) if n not in run.loads]
    if missing:
        print(f"FAIL {len(missing)} loads missing from the log")
        return 1
    masked = 0
    for k in range(-(-total // run.patterns)):
        masked |= run.x_mask[k]
    observed = [c for c in range(NUM_CHAINS) if not (masked >> c) & 1]
    print(f"run {run.number}: {run.describe()}, grading {total} patterns, "
          f"chains masked {masked:08x}")

    circuit = load_circuit(args.netlist)
    batch = min(args.batch, total)
    model = ScanModel(circuit, -(-batch // 8) * 8, m=2)
    if run.chain_length != model.lengths:
        print("FAIL logged chain lengths differ from the netlist")
        return 1
    grader = Grader(model, observed)
    injectable = set(grader.ops[:, 1].tolist())
    stuck, transition = fault_lists(circuit, injectable)
    faults = stuck if args.model == "stuck" else transition
    print(f"{len(circuit.lines)} lines, {len(injectable)} injectable, {len(stuck)} collapsed "
          f"stuck-at faults, {len(transition)} transition faults")
    rng = np.random.default_rng(args.seed)
    if args.sample and args.sample < len(faults):
        chosen = sorted(rng.choice(len(faults), args.sample, replace=False).tolist())
        faults = [faults[i] for i in chosen]

    setup = time.monotonic()
    remaining = list(faults)
    locs = grader.c_locs[[line for line, _ in faults]]
    was_zero = np.zeros(len(faults), dtype=bool)
    was_one = np.zeros(len(faults), dtype=bool)
    for first in range(0, total, batch):
        count = min(batch, total - first)
        values = model.load(shift_bits(run.loads, first, count))
        grader.good(values, run.core_pulses, run.half_pulses)
        if first == 0 and args.check:
            differ = [f for f in faults[:args.check]
                      if grader.stuck_at(*f, shift=False) != grader.reference(*f)]
            print(f"  cross-check of {min(args.check, len(faults))} stuck-at captures with kyupy: "
                  f"{len(differ)} differ")
            if differ:
                print(f"FAIL the grader and kyupy disagree on {differ[:5]}")
                return 1
            grader.good(values, run.core_pulses, run.half_pulses)
        zero, one = grader.seen(locs)
        was_zero |= zero
        was_one |= one
        if args.model == "stuck":
            remaining = [f for f in remaining if not grader.stuck_at(*f)]
        else:
            remaining = [f for f in remaining if not grader.transition(*f)]
        print(f"  patterns {first + count}: {len(faults) - len(remaining)} of {len(faults)} "
              f"detected, {time.monotonic() - start:.0f} s")

    seconds = time.monotonic() - start
    found = len(faults) - len(remaining)
    coverage, low, high = interval(found, len(faults))
    listed = len(stuck if args.model == "stuck" else transition)
    full = (time.monotonic() - setup) * listed / len(faults)
    print(f"{args.model} coverage {coverage:.2f}% ({found} of {len(faults)} sampled faults, "
          f"95% interval {low:.2f} to {high:.2f}%), {total} patterns, {seconds:.0f} s, "
          f"full list about {full / 60:.0f} min")

    # Undetected faults by cause
    reached = grader.observable()
    index = {fault: i for i, fault in enumerate(faults)}
    causes = {"no path to an observed cell": 0, "line never at the other value": 0, "not propagated": 0}
    for fault in remaining:
        i = index[fault]
        polarity = fault[1] if args.model == "stuck" else int(not fault[1])
        if not reached[locs[i]]:
            causes["no path to an observed cell"] += 1
        elif not (was_one[i] if polarity == 0 else was_zero[i]):
            causes["line never at the other value"] += 1
        else:
            causes["not propagated"] += 1
    for cause, count in causes.items():
        print(f"  undetected, {cause}: {count}")
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
