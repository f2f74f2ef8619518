"""Stuck-at and launch-on-capture transition fault grading of the CUT netlist on logged patterns."""
import argparse
import math
import multiprocessing
import os
import sys
import time
from pathlib import Path

import numba
import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "netlist"))

from check_signatures import read_log, shift_bits  # noqa: E402
from cut_sim import NUM_CHAINS, REQUEST_BITS, UNKNOWN, ZERO, scan_model  # noqa: E402
from kyupy import sim  # noqa: E402
from kyupy.logic_sim import LogicSim  # noqa: E402

# Gate inputs whose stuck value equals a stuck value of the output: (input value, output value)
EQUIVALENT = {"AND2": (0, 0), "NAND2": (0, 1), "OR2": (1, 1), "NOR2": (1, 0)}
KYUPY_OPS = (sim.BUF1, sim.INV1, sim.AND2, sim.NAND2, sim.OR2, sim.NOR2, sim.XOR2, sim.XNOR2,
             sim.MUX21)
BUF, INV, AND, NAND, OR, NOR, XOR, XNOR, MUX = range(9)
CAUSES = ("tied by test-mode constants", "no structural path to an observed cell",
          "cross-domain only", "never excited", "excited but not propagated")
ALL = np.uint64(0xFFFF_FFFF_FFFF_FFFF)


# Three-valued logic on 64 patterns a word. A line is a pair of planes (can be 1, can be 0):
# 0 is (0, 1), 1 is (1, 0) and X is (1, 1). The multiplexer is the and-or of kyupy's own
# four-valued simulation, so an X select gives X even with equal data inputs.
@numba.njit(cache=True, inline="always")
def gate(code, ah, al, bh, bl, sh, sl):
    if code == BUF:
        return ah, al
    if code == INV:
        return al, ah
    if code == AND:
        return ah & bh, al | bl
    if code == NAND:
        return al | bl, ah & bh
    if code == OR:
        return ah | bh, al & bl
    if code == NOR:
        return al & bl, ah | bh
    if code == XOR:
        return (ah & bl) | (al & bh), (ah & bh) | (al & bl)
    if code == XNOR:
        return (ah & bh) | (al & bl), (ah & bl) | (al & bh)
    return (ah & sl) | (bh & sh), (al | sh) & (bl | sl)


@numba.njit(cache=True)
def good_eval(code, out, in0, in1, in2, high, low):
    for k in range(code.shape[0]):
        o, a, b, s = out[k], in0[k], in1[k], in2[k]
        for w in range(high.shape[1]):
            h, l = gate(code[k], high[a, w], low[a, w], high[b, w], low[b, w], high[s, w], low[s, w])
            high[o, w] = h
            low[o, w] = l


@numba.njit(cache=True, inline="always")
def push(heap, size, item):
    i = size
    heap[i] = item
    while i > 0:
        parent = (i - 1) >> 1
        if heap[parent] <= heap[i]:
            break
        heap[parent], heap[i] = heap[i], heap[parent]
        i = parent
    return size + 1


@numba.njit(cache=True, inline="always")
def pop(heap, size):
    top = heap[0]
    size -= 1
    heap[0] = heap[size]
    i = 0
    while True:
        left = 2 * i + 1
        if left >= size:
            break
        child = left
        if left + 1 < size and heap[left + 1] < heap[left]:
            child = left + 1
        if heap[i] <= heap[child]:
            break
        heap[i], heap[child] = heap[child], heap[i]
        i = child
    return top, size


@numba.njit(cache=True)
def fault_frame(net, good_high, good_low, site, stuck, mask, active, work, count):
    """One frame of the faulty machine, event-driven from the differing flops and the fault
    site. Returns the number of lines that differ from the good machine, listed in touched."""
    code, out, in0, in1, in2, fanout_start, fanout_ops, q_loc = net
    high, low, changed, touched, scheduled, heap, diff, diff_high, diff_low = work
    words = mask.shape[0]
    size = 0
    touches = 0
    for i in range(count):
        loc = q_loc[diff[i]]
        high[loc] = diff_high[i]
        low[loc] = diff_low[i]
        changed[loc] = True
        touched[touches] = loc
        touches += 1
        for p in range(fanout_start[loc], fanout_start[loc + 1]):
            k = fanout_ops[p]
            if not scheduled[k]:
                scheduled[k] = True
                size = push(heap, size, k)
    if active and not scheduled[site]:
        scheduled[site] = True
        size = push(heap, size, site)
    while size > 0:
        k, size = pop(heap, size)
        scheduled[k] = False
        o, a, b, s = out[k], in0[k], in1[k], in2[k]
        forced = active and k == site
        differs = False
        for w in range(words):
            ah = high[a, w] if changed[a] else good_high[a, w]
            al = low[a, w] if changed[a] else good_low[a, w]
            bh = high[b, w] if changed[b] else good_high[b, w]
            bl = low[b, w] if changed[b] else good_low[b, w]
            sh = high[s, w] if changed[s] else good_high[s, w]
            sl = low[s, w] if changed[s] else good_low[s, w]
            h, l = gate(code[k], ah, al, bh, bl, sh, sl)
            if forced:
                if stuck == 0:
                    h &= ~mask[w]
                    l |= mask[w]
                else:
                    h |= mask[w]
                    l &= ~mask[w]
            high[o, w] = h
            low[o, w] = l
            if h != good_high[o, w] or l != good_low[o, w]:
                differs = True
        if differs:
            changed[o] = True
            touched[touches] = o
            touches += 1
            for p in range(fanout_start[o], fanout_start[o + 1]):
                j = fanout_ops[p]
                if not scheduled[j]:
                    scheduled[j] = True
                    size = push(heap, size, j)
    return touches


@numba.njit(cache=True, inline="always")
def differ_known(good_high, good_low, high, low, valid):
    """True when some valid pattern has a known good and a known faulty value that differ."""
    for w in range(valid.shape[0]):
        g1 = good_high[w] & ~good_low[w]
        g0 = good_low[w] & ~good_high[w]
        f1 = high[w] & ~low[w]
        f0 = low[w] & ~high[w]
        if ((g1 & f0) | (g0 & f1)) & valid[w]:
            return True
    return False


@numba.njit(cache=True)
def simulate(net, flops, good_high, good_low, frame_domain, final_high, final_low, valid,
             site, stuck, mask, first, last_active, shift, work, spare):
    """Fault simulation over the frames of one batch: the shift frame (frame 0) when shift is
    set, then capture frames first.. with the fault active up to last_active. Returns 2 when
    an observed cell differs in a shift or after the capture, 1 when only the next state of a
    useful flop differed in some frame, else 0."""
    q_loc, d_flop, domain, observed, useful = flops
    reached = 0
    high, low, changed, touched, scheduled, heap, diff, diff_high, diff_low = work
    next_diff, next_high, next_low = spare
    if shift:
        touches = fault_frame(net, good_high[0], good_low[0], site, stuck, mask, True, work, 0)
        found = False
        for i in range(touches):
            loc = touched[i]
            flop = d_flop[loc]
            if flop >= 0 and useful[flop]:
                reached = 1
            if flop >= 0 and observed[flop] and not found:
                found = differ_known(good_high[0, loc], good_low[0, loc], high[loc], low[loc], valid)
            changed[loc] = False
        if found:
            return 2
    count = 0
    for frame in range(first, good_high.shape[0]):
        active = frame <= last_active
        if count == 0 and not active:
            return reached
        touches = fault_frame(net, good_high[frame], good_low[frame], site, stuck, mask, active,
                              work, count)
        taken = frame_domain[frame]
        kept = 0
        for i in range(count):
            if domain[diff[i]] != taken:
                next_diff[kept] = diff[i]
                next_high[kept] = diff_high[i]
                next_low[kept] = diff_low[i]
                kept += 1
        for i in range(touches):
            loc = touched[i]
            flop = d_flop[loc]
            if flop >= 0 and domain[flop] == taken:
                if useful[flop]:
                    reached = 1
                next_diff[kept] = flop
                next_high[kept] = high[loc]
                next_low[kept] = low[loc]
                kept += 1
            changed[loc] = False
        count = kept
        diff[:count] = next_diff[:count]
        diff_high[:count] = next_high[:count]
        diff_low[:count] = next_low[:count]
    for i in range(count):
        flop = diff[i]
        if observed[flop] and differ_known(final_high[flop], final_low[flop], diff_high[i],
                                           diff_low[i], valid):
            return 2
    return reached


class Netlist:
    """The kyupy circuit as flat arrays: ops in topological order, fanout lists, flops, ports."""

    def __init__(self, model, observed_chains):
        self.model = model
        simulator = model.sim
        kinds = simulator.ops[:, 0]
        if not set(np.unique(kinds).tolist()) <= set(KYUPY_OPS):
            raise ValueError("the netlist has ops the grader does not know")
        c_locs = np.asarray(simulator.c_locs, dtype=np.int64)

        # The clock lines have no value in kyupy. The few ops that read one as data read an
        # extra line that is X in every frame.
        self.unknown = simulator.c_len
        self.size = simulator.c_len + 1
        self.code = np.array([KYUPY_OPS.index(kind) for kind in kinds], dtype=np.int64)
        self.line = simulator.ops[:, 1].astype(np.int64)
        self.out = c_locs[self.line]
        inputs = []
        for column in (2, 3, 4):
            lines = simulator.ops[:, column].astype(np.int64)
            inputs.append(np.where(lines >= 0, c_locs[np.maximum(lines, 0)], -2))
        self.in0 = np.where(inputs[0] >= 0, inputs[0], self.unknown)
        self.in1 = np.where(inputs[1] == -2, self.in0, np.where(inputs[1] >= 0, inputs[1],
                                                                self.unknown))
        self.in2 = np.where(inputs[2] == -2, self.in0, np.where(inputs[2] >= 0, inputs[2],
                                                                self.unknown))
        single = self.code <= INV
        self.in1[single] = self.in0[single]
        self.in2[self.code != MUX] = self.in0[self.code != MUX]
        self.site = {int(line): k for k, line in enumerate(self.line)}

        readers = [[] for _ in range(self.size)]
        for k in range(len(self.code)):
            for loc in {self.in0[k], self.in1[k], self.in2[k]}:
                readers[loc].append(k)
        self.fanout_start = np.zeros(self.size + 1, dtype=np.int64)
        self.fanout_start[1:] = np.cumsum([len(r) for r in readers])
        self.fanout_ops = np.array([k for r in readers for k in r], dtype=np.int64)

        ppi = dict(zip(simulator.pippi_s_locs.tolist(), simulator.pippi_c_locs.tolist()))
        ppo = dict(zip(simulator.poppo_s_locs.tolist(), simulator.poppo_c_locs.tolist()))
        self.q_loc = np.array([ppi[f] for f in model.flops], dtype=np.int64)
        self.d_loc = np.array([ppo[f] for f in model.flops], dtype=np.int64)
        self.domain = model.domain.astype(np.int64)
        self.d_flop = np.full(self.size, -1, dtype=np.int64)
        self.d_flop[self.d_loc] = np.arange(len(self.d_loc))
        self.observed = np.zeros(len(model.flops), dtype=np.bool_)
        self.useful = np.zeros(len(model.flops), dtype=np.bool_)
        for c in observed_chains:
            self.observed[model.chains[c]] = True
        flop_set = set(model.flops.tolist())
        self.port_s = np.array([s for s in ppi if s not in flop_set], dtype=np.int64)
        self.port_c = np.array([ppi[s] for s in self.port_s], dtype=np.int64)
        self.ram_c = np.array([ppi[model.bit(name)] for name in model.ram], dtype=np.int64)
        se = model.bit("cut_req", REQUEST_BITS["se"])
        self.free_s = {se} | {model.bit("cut_req", c) for c in range(NUM_CHAINS)}
        self.free_s |= {model.bit(name) for name in model.ram}

    def arrays(self):
        return (self.code, self.out, self.in0, self.in1, self.in2, self.fanout_start,
                self.fanout_ops, self.q_loc)

    def flop_arrays(self):
        return self.q_loc, self.d_flop, self.domain, self.observed, self.useful

    def port_planes(self, scan_enable, ram):
        """(can be 1, can be 0) words of every port for a frame, broadcast over the patterns."""
        self.model.test_inputs(scan_enable, ram)
        planes = self.model.sim.s[0, self.port_s, :2, 0]
        plane0 = np.where(planes[:, 0] & 1, ALL, np.uint64(0))
        plane1 = np.where(planes[:, 1] & 1, ALL, np.uint64(0))
        return plane0 | plane1, ~(plane0 & plane1)

    def constants(self):
        """Lines constant under the test-mode inputs, with every flop, the RAM data, scan
        enable and the chain inputs free: value 0 or 1, or -1."""
        high = np.full((self.size, 1), ALL, dtype=np.uint64)
        low = np.full((self.size, 1), ALL, dtype=np.uint64)
        port_high, port_low = self.port_planes(False, UNKNOWN)
        for i, s in enumerate(self.port_s.tolist()):
            if s not in self.free_s:
                high[self.port_c[i], 0] = port_high[i]
                low[self.port_c[i], 0] = port_low[i]
        good_eval(self.code, self.out, self.in0, self.in1, self.in2, high, low)
        value = np.full(self.size, -1, dtype=np.int64)
        value[(high[:, 0] == ALL) & (low[:, 0] == 0)] = 1
        value[(high[:, 0] == 0) & (low[:, 0] == ALL)] = 0
        return value

    def observable_flops(self):
        """Flops with a structural path to an observed cell, through the logic and through
        flops, and the lines on such a path."""
        drivers = np.full(self.size, -1, dtype=np.int64)
        drivers[self.out] = np.arange(len(self.out))
        q_flop = np.full(self.size, -1, dtype=np.int64)
        q_flop[self.q_loc] = np.arange(len(self.q_loc))
        reached = backward_reach(drivers, self.in0, self.in1, self.in2, q_flop, self.d_loc,
                                 self.d_loc[self.observed])
        return self.observed | reached[self.q_loc], reached

    def domain_cones(self, useful):
        """Per line, the domains whose flops (or the RAM) can launch a transition on it, and
        the domains of useful flops that capture it, as bit masks."""
        launch = np.zeros(self.size, dtype=np.int64)
        launch[self.q_loc] = 1 << self.domain
        launch[self.ram_c] = 3
        capture = np.zeros(self.size, dtype=np.int64)
        capture[self.d_loc[useful]] = 1 << self.domain[useful]
        cones(self.out, self.in0, self.in1, self.in2, launch, capture)
        return launch, capture


@numba.njit(cache=True)
def backward_reach(drivers, in0, in1, in2, q_flop, d_loc, roots):
    reached = np.zeros(drivers.shape[0], dtype=np.bool_)
    stack = np.empty(drivers.shape[0] * 3 + roots.shape[0], dtype=np.int64)
    size = 0
    for r in roots:
        stack[size] = r
        size += 1
    while size > 0:
        size -= 1
        loc = stack[size]
        if reached[loc]:
            continue
        reached[loc] = True
        k = drivers[loc]
        if k >= 0:
            stack[size] = in0[k]
            stack[size + 1] = in1[k]
            stack[size + 2] = in2[k]
            size += 3
        elif q_flop[loc] >= 0:
            stack[size] = d_loc[q_flop[loc]]
            size += 1
    return reached


@numba.njit(cache=True)
def cones(out, in0, in1, in2, launch, capture):
    for k in range(out.shape[0]):
        launch[out[k]] = launch[in0[k]] | launch[in1[k]] | launch[in2[k]]
    for k in range(out.shape[0] - 1, -1, -1):
        bits = capture[out[k]]
        capture[in0[k]] |= bits
        capture[in1[k]] |= bits
        capture[in2[k]] |= bits


class Batch:
    """Good-machine snapshots of every frame of one pattern batch."""

    def __init__(self, net, values, pulses, ram):
        self.net = net
        count = values.shape[-1]
        self.words = -(-count // 64)
        bits = np.zeros((values.shape[0], self.words * 64), dtype=np.uint8)
        bits[:, :count] = values
        packed = np.packbits(bits, axis=-1, bitorder="little").view(np.uint64)
        valid_bits = np.zeros(self.words * 64, dtype=np.uint8)
        valid_bits[:count] = 1
        self.valid = np.packbits(valid_bits, bitorder="little").view(np.uint64)
        self.frame_domain = np.array([-1] + pulses, dtype=np.int64)
        frames = len(pulses) + 1
        self.high = np.zeros((frames, net.size, self.words), dtype=np.uint64)
        self.low = np.zeros((frames, net.size, self.words), dtype=np.uint64)

        state_high = packed.copy()
        state_low = ~packed
        for frame in range(frames):
            port_high, port_low = net.port_planes(frame == 0, ram)
            high, low = self.high[frame], self.low[frame]
            high[net.unknown] = ALL
            low[net.unknown] = ALL
            high[net.port_c] = port_high[:, None]
            low[net.port_c] = port_low[:, None]
            high[net.q_loc] = state_high
            low[net.q_loc] = state_low
            good_eval(net.code, net.out, net.in0, net.in1, net.in2, high, low)
            if frame > 0:
                taken = net.domain == pulses[frame - 1]
                state_high[taken] = high[net.d_loc[taken]]
                state_low[taken] = low[net.d_loc[taken]]
        self.final_high = state_high
        self.final_low = state_low

    def known(self, frame, locs):
        """(known 1, known 0) words of lines in a frame, invalid patterns cleared."""
        high, low = self.high[frame, locs], self.low[frame, locs]
        return high & ~low & self.valid, low & ~high & self.valid


class Grader:
    """Single-fault simulation of stuck-at and transition faults against a batch."""

    def __init__(self, net):
        self.net = net
        flops = len(net.q_loc)
        self.scratch = None
        self.flops = flops

    def work(self, words):
        if self.scratch is None or self.scratch[0][0].shape[1] != words:
            size, ops, flops = self.net.size, len(self.net.code), self.flops
            self.scratch = (
                (np.zeros((size, words), dtype=np.uint64), np.zeros((size, words), dtype=np.uint64),
                 np.zeros(size, dtype=np.bool_), np.zeros(size, dtype=np.int64),
                 np.zeros(ops, dtype=np.bool_), np.zeros(ops, dtype=np.int64),
                 np.zeros(flops, dtype=np.int64), np.zeros((flops, words), dtype=np.uint64),
                 np.zeros((flops, words), dtype=np.uint64)),
                (np.zeros(flops, dtype=np.int64), np.zeros((flops, words), dtype=np.uint64),
                 np.zeros((flops, words), dtype=np.uint64)))
        return self.scratch

    def run(self, batch, site, stuck, mask, first, last_active, shift):
        work, spare = self.work(batch.words)
        return simulate(self.net.arrays(), self.net.flop_arrays(), batch.high, batch.low,
                        batch.frame_domain, batch.final_high, batch.final_low, batch.valid,
                        site, stuck, mask, first, last_active, shift, work, spare)

    def stuck_at(self, batch, line, stuck, shift=True):
        """2 detected, 1 a useful flop's next state differed, 0 neither."""
        site = self.net.site[line]
        return self.run(batch, site, stuck, batch.valid, 1, batch.high.shape[0] - 1, shift)

    def pairs(self, batch):
        """Launch and capture frames of every consecutive pulse pair within one domain."""
        domains = batch.frame_domain
        return [(f, f + 1) for f in range(1, len(domains) - 1) if domains[f] == domains[f + 1]]

    def transition(self, batch, line, rising):
        """Excited in some pair, and detected: the line holds its launch value at the capture
        pulse, and the effect reaches an observed cell by the end of the window."""
        site = self.net.site[line]
        loc = self.net.out[site]
        excited = False
        reached = 0
        for launch, capture in self.pairs(batch):
            one_before, zero_before = batch.known(launch, loc)
            one_after, zero_after = batch.known(capture, loc)
            mask = zero_before & one_after if rising else one_before & zero_after
            if not mask.any():
                continue
            excited = True
            reached = max(reached, self.run(batch, site, 0 if rising else 1, mask, capture,
                                            capture, False))
            if reached == 2:
                break
        return reached, excited


class Prover:
    """SAT proofs of redundancy. One frame with every flop free contains every state of every
    capture frame, so a fault whose effect can reach no useful flop input in that frame is
    redundant in every frame of the run."""

    def __init__(self, net, constants):
        self.net = net
        self.code = net.code.tolist()
        self.out = net.out.tolist()
        self.pins = list(zip(net.in0.tolist(), net.in1.tolist(), net.in2.tolist()))
        self.fanout_start = net.fanout_start.tolist()
        self.fanout_ops = net.fanout_ops.tolist()
        self.drivers = np.full(net.size, -1, dtype=np.int64)
        self.drivers[net.out] = np.arange(len(net.out))
        self.no_flop = np.full(net.size, -1, dtype=np.int64)
        self.constants = constants

    def redundant(self, site, stuck, targets, budget):
        """True when proven redundant, False when a one-frame test exists, None when undecided.
        The miter holds the faulty cone to the targets and the good fanin of that cone."""
        from pysat.solvers import Solver

        out, pins, start, fanout = self.out, self.pins, self.fanout_start, self.fanout_ops
        root = out[site]
        cone = {root}
        ops = []
        pending = [root]
        marked = {site}
        while pending:
            loc = pending.pop()
            for k in fanout[start[loc]:start[loc + 1]]:
                if k not in marked:
                    marked.add(k)
                    ops.append(k)
                    cone.add(out[k])
                    pending.append(out[k])
        ops.sort()
        reached = [loc for loc in cone if targets[loc]]
        if not reached:
            return True
        useful = set(reached)
        kept = []
        for k in reversed(ops):
            if out[k] in useful:
                kept.append(k)
                useful.update(pins[k])
        net = self.net
        roots = np.array(sorted(useful | {root}), dtype=np.int64)
        support = backward_reach(self.drivers, net.in0, net.in1, net.in2, self.no_flop, net.d_loc,
                                 roots)
        clauses = []
        for loc in np.nonzero(support)[0].tolist():
            k = self.drivers[loc]
            if k >= 0:
                a, b, s = pins[k]
                clauses.extend(tseitin(self.code[k], loc + 1, a + 1, b + 1, s + 1))
            value = self.constants[loc]
            if value >= 0:
                clauses.append([loc + 1 if value else -(loc + 1)])
        top = net.size + 1
        faulty = {}
        for loc in sorted(cone & useful):
            top += 1
            faulty[loc] = top
        good = root + 1
        clauses.append([faulty[root] if stuck else -faulty[root]])
        clauses.append([-good if stuck else good])
        for k in reversed(kept):
            inputs = [faulty.get(loc, loc + 1) for loc in pins[k]]
            clauses.extend(tseitin(self.code[k], faulty[out[k]], *inputs))
        differ = []
        for loc in reached:
            top += 1
            clauses.append([-top, loc + 1, faulty[loc]])
            clauses.append([-top, -(loc + 1), -faulty[loc]])
            differ.append(top)
        clauses.append(differ)
        with Solver(name="g4", bootstrap_with=clauses) as solver:
            solver.conf_budget(budget)
            result = solver.solve_limited()
        return None if result is None else not result


def tseitin(code, o, a, b, s):
    if code == BUF:
        return [[-o, a], [o, -a]]
    if code == INV:
        return [[o, a], [-o, -a]]
    if code in (AND, NAND):
        y = o if code == AND else -o
        return [[-y, a], [-y, b], [y, -a, -b]]
    if code in (OR, NOR):
        y = o if code == OR else -o
        return [[y, -a], [y, -b], [-y, a, b]]
    if code in (XOR, XNOR):
        y = o if code == XOR else -o
        return [[-y, a, b], [-y, -a, -b], [y, -a, b], [y, a, -b]]
    return [[-s, -b, o], [-s, b, -o], [s, -a, o], [s, a, -o], [-a, -b, o], [a, b, -o]]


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
    transition = [(line, int(rising)) for line in sorted(injectable) for rising in (1, 0)]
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


# State of the graded run, set before the worker processes fork
CONTEXT = {}


def grade_slice(indices):
    """Detected and excited flags of the faults at indices, over every batch, with dropping."""
    net, model, run = CONTEXT["net"], CONTEXT["model"], CONTEXT["run"]
    faults, kind, total, batch_size = (CONTEXT["faults"], CONTEXT["kind"], CONTEXT["total"],
                                       CONTEXT["batch"])
    grader = Grader(net)
    outcome = np.zeros(len(indices), dtype=np.int64)
    excited = np.zeros(len(indices), dtype=bool)
    locs = net.out[[net.site[faults[i][0]] for i in indices]]
    pulses = [0] * run.core_pulses + [1] * run.half_pulses
    for first in range(0, total, batch_size):
        if (outcome == 2).all():
            break
        count = min(batch_size, total - first)
        batch = Batch(net, model.load(shift_bits(run.loads, first, count)), pulses, CONTEXT["ram"])
        if kind == "stuck":
            ones = np.zeros(len(indices), dtype=bool)
            zeros = np.zeros(len(indices), dtype=bool)
            for frame in range(batch.high.shape[0]):
                one, zero = batch.known(frame, locs)
                ones |= one.any(axis=1)
                zeros |= zero.any(axis=1)
        for j, i in enumerate(indices):
            line, value = faults[i]
            if outcome[j] == 2:
                continue
            if kind == "stuck":
                excited[j] |= zeros[j] if value else ones[j]
                if excited[j]:
                    outcome[j] = max(outcome[j], grader.stuck_at(batch, line, value))
            else:
                reached, hit = grader.transition(batch, line, value)
                outcome[j] = max(outcome[j], reached)
                excited[j] |= hit
    return indices, outcome, excited


def prove_slice(items):
    """Redundancy of each (index, targets key) item: True, False or None."""
    net, faults, kind = CONTEXT["net"], CONTEXT["faults"], CONTEXT["kind"]
    if "prover" not in CONTEXT:
        CONTEXT["prover"] = Prover(net, CONTEXT["constants"].tolist())
    prover = CONTEXT["prover"]
    results = []
    for index, keys in items:
        line, value = faults[index]
        site = net.site[line]
        stuck = value if kind == "stuck" else int(not value)
        verdict = True
        for key in keys:
            answer = prover.redundant(site, stuck, CONTEXT["targets"][key], CONTEXT["budget"])
            if answer is not True:
                verdict = answer
                break
        results.append((index, verdict))
    return results


def run_pool(function, chunks, jobs):
    """Results of the chunks as each one finishes, so that progress can be printed."""
    if jobs <= 1:
        for chunk in chunks:
            yield function(chunk)
        return
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        yield from pool.imap_unordered(function, chunks)


def split(items, parts):
    return [items[i::parts] for i in range(parts) if items[i::parts]]


def cross_check(net, model, run, faults, count, total):
    """The first faults against kyupy's own fault injection (two-valued, RAM at zero), and the
    good machine against kyupy's four-valued simulation (RAM as X)."""
    patterns = min(total, 64 * max(1, model.sims // 64))
    values = model.load(shift_bits(run.loads, 0, patterns))
    pulses = [0] * run.core_pulses + [1] * run.half_pulses
    batch = Batch(net, values, pulses, UNKNOWN)
    four = LogicSim(model.circuit, sims=model.sims, m=4)
    model.start_capture(values, ram=UNKNOWN)
    four.s[:] = model.sim.s
    four.s_to_c()
    four.c_prop()
    # Every op output line, located in each simulator by its own allocation
    theirs = np.asarray(four.c_locs)[net.line]
    plane0, plane1 = four.c[theirs, 0], four.c[theirs, 1]
    theirs_high = np.unpackbits(plane0 | plane1, axis=-1, bitorder="little")[:, :patterns]
    theirs_low = np.unpackbits(~(plane0 & plane1), axis=-1, bitorder="little")[:, :patterns]
    mine_high = np.unpackbits(batch.high[1, net.out].view(np.uint8), axis=-1,
                              bitorder="little")[:, :patterns]
    mine_low = np.unpackbits(batch.low[1, net.out].view(np.uint8), axis=-1,
                             bitorder="little")[:, :patterns]

    # kyupy reads no defined value where a clock line feeds logic, so those cones are skipped
    clocked = np.zeros(net.size, dtype=bool)
    clocked[net.unknown] = True
    for k in range(len(net.code)):
        clocked[net.out[k]] = clocked[net.in0[k]] | clocked[net.in1[k]] | clocked[net.in2[k]]
    compared = ~clocked[net.out]
    differ = ((mine_high != theirs_high) | (mine_low != theirs_low))[compared]
    mismatch = int(differ.sum())
    mine_high, mine_low = mine_high[compared], mine_low[compared]
    unknown = int(np.sum(mine_high & mine_low))
    print(f"  good machine against kyupy four-valued, RAM X: {mismatch} of "
          f"{mine_high.size} line values differ, {unknown} are X, "
          f"{int((~compared).sum())} lines fed by a clock skipped")

    zero = Batch(net, values, pulses, ZERO)
    grader = Grader(net)
    valid = np.packbits(np.ones(patterns, dtype=np.uint8), bitorder="little")
    differ = []
    for line, stuck in faults[:count]:
        mine = grader.stuck_at(zero, line, stuck, shift=False) == 2
        model.start_capture(values, ram=ZERO)
        for domain in pulses:
            model.sim.s_to_c()
            model.sim.c_prop(fault_line=line, fault_mask=valid, fault_model=stuck)
            model.sim.c_to_s()
            taken = model.flops[model.domain == domain]
            model.sim.s[0, taken, :2] = model.sim.s[1, taken, :2]
        faulty = np.unpackbits(model.sim.s[0, model.flops, 0], axis=-1, bitorder="little")
        good = np.unpackbits(zero.final_high.view(np.uint8), axis=-1, bitorder="little")
        theirs = bool(np.any((faulty[:, :patterns] != good[:, :patterns])[net.observed]))
        if mine != theirs:
            differ.append((line, stuck))
    print(f"  {min(count, len(faults))} stuck-at captures against kyupy fault injection, RAM at "
          f"zero: {len(differ)} differ")
    return mismatch == 0 and not differ


def grade_log(args, kind, check, log, model, net, faults, listed):
    """Grade the faults on one run of a log; returns the detected flags or None on failure."""
    runs = [run for run in read_log(log) if run.number == args.run]
    if not runs or runs[0].ended != "end":
        print(f"FAIL run {args.run} of {log} is missing or did not complete")
        return None
    run = runs[0]
    total = run.total if args.patterns == 0 else min(args.patterns, run.total)
    missing = [n for n in range(total) if n not in run.loads]
    if missing:
        print(f"FAIL {len(missing)} loads missing from the log")
        return None
    masked = 0
    for k in range(-(-total // run.patterns)):
        masked |= run.x_mask[k]
    observed = [c for c in range(NUM_CHAINS) if not (masked >> c) & 1]
    if run.chain_length != model.lengths:
        print("FAIL logged chain lengths differ from the netlist")
        return None
    net.observed[:] = False
    for c in observed:
        net.observed[model.chains[c]] = True
    print(f"log {log} run {run.number}: {run.describe()}, grading {total} patterns, "
          f"chains masked {masked:08x}")

    start = time.monotonic()
    useful, reached = net.observable_flops()
    net.useful[:] = useful
    if check and not cross_check(net, model, run, faults, check, total):
        print("FAIL the grader and kyupy disagree")
        return None
    CONTEXT.update(net=net, model=model, run=run, faults=faults, kind=kind, total=total,
                   batch=args.batch, ram=ZERO if args.ram == "zero" else UNKNOWN)
    chunks = split(list(range(len(faults))), max(args.jobs * 4, len(faults) // 5000))
    outcome = np.zeros(len(faults), dtype=np.int64)
    excited = np.zeros(len(faults), dtype=bool)
    done = 0
    for indices, result, hit in run_pool(grade_slice, chunks, args.jobs):
        outcome[indices] = result
        excited[indices] = hit
        done += len(indices)
        if args.jobs > 1 or len(chunks) > 1:
            print(f"  {done} of {len(faults)} faults graded, {int((outcome == 2).sum())} "
                  f"detected, {time.monotonic() - start:.0f} s", flush=True)
    seconds = time.monotonic() - start
    detected = outcome == 2
    found = int(detected.sum())
    coverage, low, high = interval(found, len(faults))
    what = "sampled faults" if len(faults) < listed else "faults, full list"
    print(f"{kind} coverage {coverage:.2f}% ({found} of {len(faults)} {what}, 95% interval "
          f"{low:.2f} to {high:.2f}%), {total} patterns, RAM {args.ram}, {seconds:.0f} s on "
          f"{args.jobs} processes")

    # Undetected faults by cause
    constants = net.constants()
    launch, capture = net.domain_cones(useful)
    paired = sum(1 << d for d, n in ((0, run.core_pulses), (1, run.half_pulses)) if n >= 2)
    cause = {}
    for i in np.nonzero(~detected)[0].tolist():
        line, value = faults[i]
        loc = net.out[net.site[line]]
        if kind_tied(kind, constants[loc], value):
            cause[i] = 0
        elif (kind == "stuck" and not reached[loc]) or (
                kind == "transition" and not capture[loc]):
            cause[i] = 1
        elif kind == "transition" and not (launch[loc] & capture[loc] & paired):
            cause[i] = 2
        elif not excited[i]:
            cause[i] = 3
        else:
            cause[i] = 4
    counts = [sum(1 for c in cause.values() if c == n) for n in range(len(CAUSES))]
    for name, count in zip(CAUSES, counts):
        print(f"  undetected, {name}: {count}")

    # Proofs for the undetected faults that are not tied and whose effect never reached the
    # next state of a useful flop in simulation, which already shows a one-frame test
    tied = [i for i, c in cause.items() if c == 0]
    shown = [i for i, c in cause.items() if c != 0 and outcome[i] == 1]
    targets = {}
    if kind == "stuck":
        targets["all"] = np.zeros(net.size, dtype=bool)
        targets["all"][net.d_loc[useful]] = True
    else:
        for d in (0, 1):
            mask = np.zeros(net.size, dtype=bool)
            mask[net.d_loc[useful & (net.domain == d)]] = True
            targets[d] = mask
    items = []
    for i, c in cause.items():
        if c == 0 or outcome[i] == 1:
            continue
        if kind == "stuck":
            items.append((i, ["all"]))
        else:
            loc = net.out[net.site[faults[i][0]]]
            items.append((i, [d for d in (0, 1) if launch[loc] & paired & (1 << d)]))
    CONTEXT.update(constants=constants, targets=targets, budget=args.budget)
    CONTEXT.pop("prover", None)
    proof_start = time.monotonic()
    verdicts = {}
    if args.prove:
        for results in run_pool(prove_slice, split(items, max(1, args.jobs * 4)), args.jobs):
            verdicts.update(results)
            proven = sum(1 for v in verdicts.values() if v is True)
            print(f"  {len(verdicts)} of {len(items)} proofs, {proven} redundant, "
                  f"{time.monotonic() - proof_start:.0f} s", flush=True)
    redundant = [i for i, v in verdicts.items() if v is True]
    undecided = [i for i, v in verdicts.items() if v is None]
    by_cause = [sum(1 for i in redundant if cause[i] == n) for n in range(len(CAUSES))]
    if args.prove:
        classes = ", ".join(f"{n} {name}" for n, name in zip(by_cause, CAUSES) if n)
        print(f"  proven untestable: {len(tied)} tied by test-mode constants, {len(redundant)} "
              f"redundant by SAT ({classes or 'none'}), {len(undecided)} undecided, "
              f"{len(shown)} with a one-frame test in simulation, "
              f"{len(items) - len(redundant) - len(undecided)} by SAT, "
              f"{time.monotonic() - proof_start:.0f} s")
    else:
        print(f"  proven untestable: {len(tied)} tied by test-mode constants, SAT not run")
    testable = len(faults) - len(tied) - len(redundant)
    coverage, low, high = interval(found, testable)
    print(f"{kind} coverage without proven untestable faults {coverage:.2f}% ({found} of "
          f"{testable}, 95% interval {low:.2f} to {high:.2f}%)")
    return detected


def kind_tied(model, constant, value):
    if constant < 0:
        return False
    return model == "transition" or constant == value


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", type=Path)
    parser.add_argument("--against", type=Path, help="a second log graded on the same faults")
    parser.add_argument("--run", type=int, default=0, help="run of the log to grade")
    parser.add_argument("--model", choices=("stuck", "transition"), nargs="+", default=["stuck"])
    parser.add_argument("--sample", type=int, default=2000, help="faults graded, 0 for all")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--patterns", type=int, default=0, help="first patterns only, 0 for all")
    parser.add_argument("--batch", type=int, default=1024)
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    parser.add_argument("--ram", choices=("x", "zero"), default="x", help="RAM read data")
    parser.add_argument("--prove", action="store_true", help="SAT proofs of undetected faults")
    parser.add_argument("--budget", type=int, default=20000, help="SAT conflicts per proof")
    parser.add_argument("--check", type=int, default=0,
                        help="stuck-at faults of the first batch also simulated by kyupy alone")
    parser.add_argument("--netlist", type=Path, default=ROOT / "build" / "netlist" / "lb_tb_cut.v")
    args = parser.parse_args()

    start = time.monotonic()
    args.batch = -(-args.batch // 64) * 64
    model = scan_model(args.netlist, args.batch, m=2)
    circuit = model.circuit
    net = Netlist(model, [])
    lists = dict(zip(("stuck", "transition"), fault_lists(circuit, set(net.line.tolist()))))
    print(f"{len(circuit.lines)} lines, {len(net.line)} injectable, {len(lists['stuck'])} "
          f"collapsed stuck-at faults, {len(lists['transition'])} transition faults, "
          f"{os.cpu_count()} cores, {args.jobs} processes, set up in "
          f"{time.monotonic() - start:.0f} s")
    chosen = {}
    for kind in args.model:
        faults = lists[kind]
        if args.sample and args.sample < len(faults):
            rng = np.random.default_rng(args.seed)
            picked = sorted(rng.choice(len(faults), args.sample, replace=False).tolist())
            faults = [faults[i] for i in picked]
        chosen[kind] = faults

    results = {}
    check = args.check
    for log in [args.log] + ([args.against] if args.against else []):
        for kind in args.model:
            detected = grade_log(args, kind, check if kind == "stuck" else 0, log, model, net,
                                 chosen[kind], len(lists[kind]))
            if detected is None:
                return 1
            results[log, kind] = detected
        check = 0
    if args.against:
        for kind in args.model:
            first, second = results[args.log, kind], results[args.against, kind]
            gained = int(np.sum(first & ~second))
            lost = int(np.sum(~first & second))
            n = len(first)
            points = 100 * (gained - lost) / n
            spread = 196 * math.sqrt(max(gained + lost - (gained - lost) ** 2 / n, 0)) / n
            print(f"{kind} {args.log.stem} against {args.against.stem}: {points:+.2f} points "
                  f"(95% interval {points - spread:+.2f} to {points + spread:+.2f}), "
                  f"{gained} faults only in the first, {lost} only in the second")
    print(f"wall time {time.monotonic() - start:.0f} s")
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
