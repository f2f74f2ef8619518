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
        self.se_s = model.bit("cut_req", REQUEST_BITS["se"])
        self.se_c = ppi[self.se_s]
        self.chain_c = np.array([ppi[model.bit("cut_req", c)] for c in range(NUM_CHAINS)],
                                dtype=np.int64)
        self.free_s = {self.se_s} | {model.bit("cut_req", c) for c in range(NUM_CHAINS)}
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

    def constants(self, capture=False):
        """Lines constant under the test-mode inputs, with every flop, the RAM data and the
        chain inputs free: value 0 or 1, or -1. Scan enable is free, or low in a capture frame."""
        high = np.full((self.size, 1), ALL, dtype=np.uint64)
        low = np.full((self.size, 1), ALL, dtype=np.uint64)
        port_high, port_low = self.port_planes(False, UNKNOWN)
        for i, s in enumerate(self.port_s.tolist()):
            if s not in self.free_s or (capture and s == self.se_s):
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

    def capture_cones(self, useful, constant):
        """The domain cones of two capture frames, narrowed by the capture-frame constants: a
        line that is constant cannot change between the frames and passes no fault effect, and
        a multiplexer with a constant select passes only its selected input. The RAM data, the
        chain inputs and the clock lines read as data may change under either domain."""
        launch = np.zeros(self.size, dtype=np.int64)
        launch[self.q_loc] = 1 << self.domain
        launch[self.ram_c] = 3
        launch[self.chain_c] = 3
        launch[self.unknown] = 3
        capture = np.zeros(self.size, dtype=np.int64)
        capture[self.d_loc[useful]] = 1 << self.domain[useful]
        narrow_cones(self.code, self.out, self.in0, self.in1, self.in2, constant, launch,
                     capture)
        return launch, capture

    def launch_witnesses(self, constant, words=16, rounds=4, seed=1):
        """Lines that random free states show to rise or to fall between two capture frames of
        each domain: rise[d], fall[d]. A witness only spares a launch miter that would be
        satisfiable, so it proves nothing."""
        rng = np.random.default_rng(seed)
        port_high, port_low = self.port_planes(False, UNKNOWN)
        fixed = np.array([s not in self.free_s or s == self.se_s for s in self.port_s.tolist()])
        free = np.concatenate([self.port_c[~fixed], [self.unknown]])
        rise = np.zeros((2, self.size), dtype=bool)
        fall = np.zeros((2, self.size), dtype=bool)
        high = np.zeros((self.size, words), dtype=np.uint64)
        low = np.zeros((self.size, words), dtype=np.uint64)

        def draw(locs):
            bits = rng.integers(ALL, size=(len(locs), words), dtype=np.uint64, endpoint=True)
            high[locs] = bits
            low[locs] = ~bits

        for _ in range(rounds):
            for d in (0, 1):
                high[self.port_c[fixed]] = port_high[fixed, None]
                low[self.port_c[fixed]] = port_low[fixed, None]
                draw(free)
                draw(self.q_loc)
                good_eval(self.code, self.out, self.in0, self.in1, self.in2, high, low)
                before = high.copy()
                taken = self.domain == d
                high[self.q_loc[taken]] = high[self.d_loc[taken]]
                low[self.q_loc[taken]] = ~high[self.d_loc[taken]]
                draw(free)
                good_eval(self.code, self.out, self.in0, self.in1, self.in2, high, low)
                rise[d] |= (~before & high).any(axis=1)
                fall[d] |= (before & ~high).any(axis=1)
        return rise, fall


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


@numba.njit(cache=True)
def narrow_cones(code, out, in0, in1, in2, constant, launch, capture):
    for k in range(out.shape[0]):
        o, a, b, s = out[k], in0[k], in1[k], in2[k]
        if constant[o] >= 0:
            launch[o] = 0
        elif code[k] == MUX and constant[s] == 0:
            launch[o] = launch[a]
        elif code[k] == MUX and constant[s] == 1:
            launch[o] = launch[b]
        else:
            launch[o] = launch[a] | launch[b] | launch[s]
    for k in range(out.shape[0] - 1, -1, -1):
        o, a, b, s = out[k], in0[k], in1[k], in2[k]
        bits = capture[o]
        if bits == 0 or constant[o] >= 0:
            continue
        if code[k] == MUX:
            if constant[s] != 1:
                capture[a] |= bits
            if constant[s] != 0:
                capture[b] |= bits
            if constant[s] < 0:
                capture[s] |= bits
        elif code[k] == AND or code[k] == NAND:
            if constant[b] != 0:
                capture[a] |= bits
            if constant[a] != 0:
                capture[b] |= bits
        elif code[k] == OR or code[k] == NOR:
            if constant[b] != 1:
                capture[a] |= bits
            if constant[a] != 1:
                capture[b] |= bits
        else:
            capture[a] |= bits
            capture[b] |= bits
            capture[s] |= bits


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


class Miters:
    """SAT miters of one line at a time. Each holds the line's own cones only, on variables
    numbered for that line: the faulty cone that leads to a useful flop and its good fanin for
    the propagation miter, and the two capture frames of one domain for the launch miter. Every
    fault of the line is then one query under assumptions, so the encoding is built once per
    line and kind of miter."""

    def __init__(self, net, constants, capture_constants, launch):
        self.net = net
        self.constants = constants
        self.capture_constants = capture_constants
        self.launch = launch
        self.out = net.out.tolist()
        self.drivers = np.full(net.size, -1, dtype=np.int64)
        self.drivers[net.out] = np.arange(len(net.out))
        self.q_flop = np.full(net.size, -1, dtype=np.int64)
        self.q_flop[net.q_loc] = np.arange(len(net.q_loc))
        self.seen = np.zeros(len(net.code), dtype=np.bool_)
        self.keep = np.zeros(net.size, dtype=np.bool_)
        self.ops = np.zeros(len(net.code), dtype=np.int64)
        self.stack = np.zeros(net.size + 3 * len(net.code), dtype=np.int64)
        self.first = np.zeros(net.size, dtype=np.int64)
        self.second = np.zeros(net.size, dtype=np.int64)
        self.cone = None
        self.frames = {}

    def start(self):
        """Drop the solvers of the previous line."""
        if self.cone is not None:
            self.cone[0].delete()
        for solver, _, _ in self.frames.values():
            solver.delete()
        self.cone = None
        self.frames = {}

    def encode(self, ops, second):
        net = self.net
        return encode(ops, net.code, net.out, net.in0, net.in1, net.in2, self.first,
                      second).tolist()

    def good(self, roots, constants):
        """Variables 1.. for the combinational fanin of the root lines, its clauses, and the
        constants as units."""
        net = self.net
        ops, lines = fanin(np.asarray(roots, dtype=np.int64), self.drivers, net.in0, net.in1,
                           net.in2, self.keep, self.stack)
        self.first[lines] = np.arange(1, len(lines) + 1)
        clauses = self.encode(ops, np.zeros(0, dtype=np.int64))
        tied = lines[constants[lines] >= 0]
        literals = np.where(constants[tied] == 1, self.first[tied], -self.first[tied])
        clauses.extend([[int(literal)] for literal in literals])
        return lines, clauses

    def propagation(self, site, stuck, key, capture, budget):
        """True when the fault at the site can change no target flop input in one free frame
        (scan enable low in a capture frame), False when it can, None when undecided."""
        if self.cone is None:
            self.cone = self.faulty_cone(site)
        solver, literals, selectors = self.cone
        if key not in selectors:
            return True
        faulty, good, scan_enable = literals
        assumptions = [faulty if stuck else -faulty, -good if stuck else good, selectors[key]]
        if capture:
            assumptions.append(-scan_enable)
        return self.solve(solver, assumptions, budget)

    def faulty_cone(self, site):
        """Solver with the faulty copy of the cone of the site that leads to a useful flop
        input, its good fanin, a difference variable per flop input reached, and a selector
        per target set."""
        from pysat.solvers import Solver

        net = self.net
        kept, reached = fault_cone(site, net.out, net.in0, net.in1, net.in2, net.fanout_start,
                                   net.fanout_ops, net.target, self.seen, self.keep, self.ops,
                                   self.stack)
        root = self.out[site]
        roots = np.concatenate([[root, net.se_c], reached, net.in0[kept], net.in1[kept],
                                net.in2[kept]]).astype(np.int64)
        lines, clauses = self.good(roots, self.constants)
        top = len(lines)
        faulty_lines = np.concatenate([[root], net.out[kept]]).astype(np.int64)
        self.second[faulty_lines] = np.arange(top + 1, top + 1 + len(faulty_lines))
        top += len(faulty_lines)
        clauses.extend(self.encode(kept, self.second))
        differ = {0: [], 1: []}
        for loc in reached.tolist():
            top += 1
            good, faulty = int(self.first[loc]), int(self.second[loc])
            clauses.append([-top, good, faulty])
            clauses.append([-top, -good, -faulty])
            for d in (0, 1):
                if net.target[loc] & (1 << d):
                    differ[d].append(top)
        selectors = {}
        for key, literals in (("all", differ[0] + differ[1]), (0, differ[0]), (1, differ[1])):
            if literals:
                top += 1
                selectors[key] = top
                clauses.append([-top] + literals)
        literals = (int(self.second[root]), int(self.first[root]), int(self.first[net.se_c]))
        self.first[lines] = 0
        self.second[faulty_lines] = 0
        return Solver(name="g4", bootstrap_with=clauses), literals, selectors

    def launch_frames(self, loc, domain):
        """Solver with the line in a capture frame and in the frame after a pulse of the
        domain. There the flops of the domain hold the first frame's next state, the RAM data,
        the chain inputs and the clock lines take fresh values, and lines that the pulse cannot
        change keep the variable of the first frame."""
        from pysat.solvers import Solver

        net = self.net
        ops, leaves = fanin_changed(loc, domain, self.launch, self.drivers, net.in0, net.in1,
                                    net.in2, self.keep, self.stack)
        flops = self.q_flop[leaves]
        pulsed = leaves[(flops >= 0) & (net.domain[np.maximum(flops, 0)] == domain)]
        fresh = leaves[((self.launch[leaves] >> domain) & 1 == 1) & (self.q_flop[leaves] < 0)]
        unchanged = leaves[(self.launch[leaves] >> domain) & 1 == 0]
        next_state = net.d_loc[self.q_flop[pulsed]]
        roots = np.concatenate([[loc], unchanged, next_state]).astype(np.int64)
        lines, clauses = self.good(roots, self.capture_constants)
        top = len(lines)
        changed = np.concatenate([fresh, net.out[ops]]).astype(np.int64)
        self.second[changed] = np.arange(top + 1, top + 1 + len(changed))
        self.second[pulsed] = self.first[next_state]
        clauses.extend(self.encode(ops, self.second))
        literals = int(self.first[loc]), int(self.second[loc] or self.first[loc])
        self.first[lines] = 0
        self.second[changed] = 0
        self.second[pulsed] = 0
        return Solver(name="g4", bootstrap_with=clauses), literals[0], literals[1]

    def launched(self, loc, rising, domain, budget):
        """True when no free capture frame lets the line take its initial value and the
        opposite value after one pulse of the domain, False when one does, None when undecided."""
        if domain not in self.frames:
            self.frames[domain] = self.launch_frames(int(loc), domain)
        solver, before, after = self.frames[domain]
        assumptions = [-before, after] if rising else [before, -after]
        return self.solve(solver, assumptions, budget)

    @staticmethod
    def solve(solver, assumptions, budget):
        solver.conf_budget(budget)
        result = solver.solve_limited(assumptions=assumptions)
        return None if result is None else not result

    def transition(self, site, rising, domains, witnessed, stuck_proven, budget):
        """Verdict and method of a transition fault over the domains that could launch and
        capture it. A domain is closed by an unsatisfiable launch miter, or else by the
        propagation miter of the capture stuck-at fault towards the flops of that domain."""
        loc = self.out[site]
        stuck = 0 if rising else 1
        methods = set()
        undecided = False
        for d in domains:
            launch = False if witnessed[d] else self.launched(loc, rising, d, budget)
            if launch is True:
                methods.add("launch")
                continue
            propagate = True if stuck_proven else self.propagation(site, stuck, d, True, budget)
            if propagate is True:
                methods.add("propagation")
                continue
            if launch is False and propagate is False:
                return False, None
            undecided = True
        if undecided:
            return None, None
        if methods == {"launch"}:
            return True, "launch miter"
        if methods == {"propagation"}:
            return True, "propagation miter"
        return True, "launch and propagation miters"


@numba.njit(cache=True, inline="always")
def variable(first, second, loc):
    value = first[loc]
    if second.shape[0] > 0 and second[loc] != 0:
        value = second[loc]
    if value == 0:
        raise ValueError("a miter line has no variable")
    return value


@numba.njit(cache=True)
def encode(ops, code, out, in0, in1, in2, first, second):
    """Tseitin clauses of the ops as rows of three literals (a shorter clause repeats one), on
    the variables of the first map, or of the second where it has one."""
    rows = np.zeros((6 * ops.shape[0], 3), dtype=np.int64)
    n = 0
    for k in ops:
        o = variable(first, second, out[k])
        a = variable(first, second, in0[k])
        b = variable(first, second, in1[k])
        s = variable(first, second, in2[k])
        c = code[k]
        if c == BUF or c == INV:
            y = o if c == BUF else -o
            rows[n, 0], rows[n, 1], rows[n, 2] = -y, a, a
            rows[n + 1, 0], rows[n + 1, 1], rows[n + 1, 2] = y, -a, -a
            n += 2
        elif c == AND or c == NAND or c == OR or c == NOR:
            y = o if c == AND or c == OR else -o
            if c == OR or c == NOR:
                y, a, b = -y, -a, -b
            rows[n, 0], rows[n, 1], rows[n, 2] = -y, a, a
            rows[n + 1, 0], rows[n + 1, 1], rows[n + 1, 2] = -y, b, b
            rows[n + 2, 0], rows[n + 2, 1], rows[n + 2, 2] = y, -a, -b
            n += 3
        elif c == XOR or c == XNOR:
            y = o if c == XOR else -o
            rows[n, 0], rows[n, 1], rows[n, 2] = -y, a, b
            rows[n + 1, 0], rows[n + 1, 1], rows[n + 1, 2] = -y, -a, -b
            rows[n + 2, 0], rows[n + 2, 1], rows[n + 2, 2] = y, -a, b
            rows[n + 3, 0], rows[n + 3, 1], rows[n + 3, 2] = y, a, -b
            n += 4
        else:
            rows[n, 0], rows[n, 1], rows[n, 2] = -s, -b, o
            rows[n + 1, 0], rows[n + 1, 1], rows[n + 1, 2] = -s, b, -o
            rows[n + 2, 0], rows[n + 2, 1], rows[n + 2, 2] = s, -a, o
            rows[n + 3, 0], rows[n + 3, 1], rows[n + 3, 2] = s, a, -o
            rows[n + 4, 0], rows[n + 4, 1], rows[n + 4, 2] = -a, -b, o
            rows[n + 5, 0], rows[n + 5, 1], rows[n + 5, 2] = a, b, -o
            n += 6
    return rows[:n]


@numba.njit(cache=True)
def fanin(roots, drivers, in0, in1, in2, mark, stack):
    """Ops of the combinational fanin of the root lines, and every line they touch."""
    size = 0
    for r in roots:
        stack[size] = r
        size += 1
    lines = []
    ops = []
    while size > 0:
        size -= 1
        loc = stack[size]
        if mark[loc]:
            continue
        mark[loc] = True
        lines.append(loc)
        k = drivers[loc]
        if k >= 0:
            ops.append(k)
            stack[size] = in0[k]
            stack[size + 1] = in1[k]
            stack[size + 2] = in2[k]
            size += 3
    for loc in lines:
        mark[loc] = False
    return np.array(ops, dtype=np.int64), np.array(lines, dtype=np.int64)


@numba.njit(cache=True)
def fanin_changed(root, domain, launch, drivers, in0, in1, in2, mark, stack):
    """Ops of the fanin of the root line that a pulse of the domain can change, and the lines
    where that part of the fanin ends: flops, ports and lines the pulse cannot change."""
    bit = 1 << domain
    size = 1
    stack[0] = root
    lines = []
    ops = []
    leaves = []
    while size > 0:
        size -= 1
        loc = stack[size]
        if mark[loc]:
            continue
        mark[loc] = True
        lines.append(loc)
        k = drivers[loc]
        if k >= 0 and launch[loc] & bit:
            ops.append(k)
            stack[size] = in0[k]
            stack[size + 1] = in1[k]
            stack[size + 2] = in2[k]
            size += 3
        else:
            leaves.append(loc)
    for loc in lines:
        mark[loc] = False
    return np.array(ops, dtype=np.int64), np.array(leaves, dtype=np.int64)


@numba.njit(cache=True)
def fault_cone(site, out, in0, in1, in2, fanout_start, fanout_ops, target, seen, keep, ops,
               stack):
    """Ops of the fanout cone of the site that lead to a target line, in topological order,
    and the target lines of the cone."""
    root = out[site]
    count = 0
    size = 1
    stack[0] = root
    while size > 0:
        size -= 1
        loc = stack[size]
        for p in range(fanout_start[loc], fanout_start[loc + 1]):
            k = fanout_ops[p]
            if not seen[k]:
                seen[k] = True
                ops[count] = k
                count += 1
                stack[size] = out[k]
                size += 1
    cone = np.sort(ops[:count])
    reached = np.zeros(count + 1, dtype=np.int64)
    targets = 0
    if target[root]:
        reached[0] = root
        targets = 1
    for k in cone:
        seen[k] = False
        if target[out[k]]:
            reached[targets] = out[k]
            targets += 1
    for i in range(targets):
        keep[reached[i]] = True
    kept = np.zeros(count, dtype=np.int64)
    used = 0
    for i in range(count - 1, -1, -1):
        k = cone[i]
        if keep[out[k]]:
            kept[used] = k
            used += 1
            keep[in0[k]] = True
            keep[in1[k]] = True
            keep[in2[k]] = True
    keep[root] = False
    for i in range(targets):
        keep[reached[i]] = False
    for i in range(used):
        k = kept[i]
        keep[out[k]] = False
        keep[in0[k]] = False
        keep[in1[k]] = False
        keep[in2[k]] = False
    return kept[:used][::-1].copy(), reached[:targets].copy()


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


def batches(total, patterns, size, pulses):
    """(first, count, pulse counts) of every batch. Batches stay inside one interval when the
    intervals differ in their pulse counts."""
    same = len(set(pulses)) == 1
    first = 0
    while first < total:
        interval = first // patterns
        end = total if same else min(total, (interval + 1) * patterns)
        count = min(size, end - first)
        yield first, count, pulses[interval % len(pulses)]
        first += count


def grade_slice(indices):
    """Detected and excited flags of the faults at indices, over every batch, with dropping."""
    net, model, run = CONTEXT["net"], CONTEXT["model"], CONTEXT["run"]
    faults, kind, total, batch_size = (CONTEXT["faults"], CONTEXT["kind"], CONTEXT["total"],
                                       CONTEXT["batch"])
    grader = Grader(net)
    outcome = np.zeros(len(indices), dtype=np.int64)
    excited = np.zeros(len(indices), dtype=bool)
    locs = net.out[[net.site[faults[i][0]] for i in indices]]
    for first, count, (core, half) in batches(total, run.patterns, batch_size,
                                              CONTEXT["pulses"]):
        if (outcome == 2).all():
            break
        batch = Batch(net, model.load(shift_bits(run.loads, first, count)),
                      [0] * core + [1] * half, CONTEXT["ram"])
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


def prove_slice(groups):
    """(index, verdict, method) of the faults of each line, with verdict True when proven
    untestable, False when a miter found a test frame and None when undecided."""
    kind, budget = CONTEXT["kind"], CONTEXT["budget"]
    if "miters" not in CONTEXT:
        CONTEXT["miters"] = Miters(CONTEXT["net"], CONTEXT["constants"],
                                   CONTEXT["capture_constants"], CONTEXT["launch"])
    miters = CONTEXT["miters"]
    results = []
    for site, faults in groups:
        miters.start()
        for index, value, domains, witnessed, shared in faults:
            if kind == "stuck":
                verdict = miters.propagation(site, value, "all", False, budget)
                method = "propagation miter"
            else:
                verdict, method = miters.transition(site, value, domains, witnessed, shared,
                                                    budget)
            results.append((index, verdict, method if verdict else None))
    miters.start()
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


def cross_check(net, model, run, faults, count, total, counts):
    """The first faults against kyupy's own fault injection (two-valued, RAM at zero), and the
    good machine against kyupy's four-valued simulation (RAM as X)."""
    patterns = min(total, 64 * max(1, model.sims // 64), run.patterns)
    values = model.load(shift_bits(run.loads, 0, patterns))
    pulses = [0] * counts[0] + [1] * counts[1]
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


class Proofs:
    """Proven-untestable faults of one grade, with what they depend on: the observed chains
    and the domains that have pulse pairs (the stuck-at proofs need neither of the latter)."""

    def __init__(self, observed, paired, sample, seed):
        self.observed = observed
        self.paired = paired
        self.sample = sample
        self.seed = seed
        self.method = {"stuck": {}, "transition": {}}

    def fits(self, kind, observed, paired, sample, seed):
        """The proofs hold for a grade of these faults that observes these chains and pairs
        pulses in no other domain."""
        if observed != self.observed or (sample, seed) != (self.sample, self.seed):
            return False
        return kind == "stuck" or paired & ~self.paired == 0

    def write(self, path):
        with open(path, "w", encoding="ascii") as handle:
            handle.write("lb_fault_proofs 1\n")
            handle.write(f"observed {self.observed:08x}\npaired {self.paired}\n")
            handle.write(f"sample {self.sample} {self.seed}\n")
            for kind, proven in self.method.items():
                for (line, value), method in sorted(proven.items()):
                    handle.write(f"{kind} {line} {value} {method.replace(' ', '_')}\n")

    @classmethod
    def read(cls, path):
        with open(path, encoding="ascii") as handle:
            if handle.readline().split() != ["lb_fault_proofs", "1"]:
                raise ValueError(f"{path} is not a proof list")
            header = {}
            for _ in range(3):
                words = handle.readline().split()
                header[words[0]] = words[1:]
            proofs = cls(int(header["observed"][0], 16), int(header["paired"][0]),
                         int(header["sample"][0]), int(header["sample"][1]))
            for line in handle:
                kind, site, value, method = line.split()
                proofs.method[kind][int(site), int(value)] = method.replace("_", " ")
        return proofs


def pulse_counts(text, run):
    """Core and half pulses of every interval: C/H a field, cycled over the intervals."""
    if not text:
        return [(run.core_pulses, run.half_pulses)]
    counts = []
    for field in text:
        core, half = (int(value) for value in field.split("/"))
        if not (1 <= core <= 4 and 1 <= half <= 4):
            raise ValueError(f"pulse counts {field} outside 1 to 4")
        counts.append((core, half))
    return counts


def grade_log(args, kind, check, log, model, net, faults, listed, pulse_text, proofs, required,
              shared):
    """Grade the faults on one run of a log, and prove the undetected ones unless proofs of
    the same faults are given. Returns the detected flags and the proofs, or None on failure."""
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
    observed_mask = ~masked & ((1 << NUM_CHAINS) - 1)
    observed = [c for c in range(NUM_CHAINS) if (observed_mask >> c) & 1]
    if run.chain_length != model.lengths:
        print("FAIL logged chain lengths differ from the netlist")
        return None
    pulses = pulse_counts(pulse_text, run)
    paired = 0
    for core, half in pulses:
        paired |= (core >= 2) | ((half >= 2) << 1)
    net.observed[:] = False
    for c in observed:
        net.observed[model.chains[c]] = True
    schedule = " ".join(f"{core}/{half}" for core, half in pulses)
    print(f"log {log} run {run.number}: {run.describe()}, grading {total} patterns with "
          f"core/half pulses {schedule} by interval, chains masked {masked:08x}")

    start = time.monotonic()
    useful, reached = net.observable_flops()
    net.useful[:] = useful
    net.target = np.zeros(net.size, dtype=np.int64)
    net.target[net.d_loc[useful]] = 1 << net.domain[useful]
    if check and kind == "stuck" and not cross_check(net, model, run, faults, check, total,
                                                     pulses[0]):
        print("FAIL the grader and kyupy disagree")
        return None
    CONTEXT.update(net=net, model=model, run=run, faults=faults, kind=kind, total=total,
                   batch=args.batch, pulses=pulses, ram=ZERO if args.ram == "zero" else UNKNOWN)
    CONTEXT.pop("miters", None)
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
    print(f"{kind} fault coverage {coverage:.2f}% ({found} of {len(faults)} {what}, 95% "
          f"interval {low:.2f} to {high:.2f}%), {total} patterns, RAM {args.ram}, {seconds:.0f} s "
          f"on {args.jobs} processes")

    # Undetected faults by cause
    constants = net.constants()
    launch, capture = net.domain_cones(useful)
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

    # Proofs, taken over when they were made for the same faults and observed chains
    fits = proofs is not None and proofs.fits(kind, observed_mask, paired, args.sample, args.seed)
    if proofs is not None and required and not fits:
        print("FAIL the proof list is for other observed chains, pulse pairs or faults")
        return None
    if fits:
        method = {}
        for i in cause:
            found_method = proofs.method[kind].get(faults[i])
            if found_method:
                method[i] = found_method
        print(f"  proofs taken over for {len(method)} faults")
        undecided = set()
    else:
        method, undecided = prove(args, kind, net, faults, cause, outcome, detected, reached,
                                  constants, useful, paired, check, shared)
        if method is None:
            return None
        proofs = Proofs(observed_mask, paired, args.sample, args.seed)
        proofs.method[kind] = {faults[i]: m for i, m in method.items()}

    # Causes against proofs
    names = sorted(set(method.values()))
    print(f"  undetected faults by cause, and proven untestable by method "
          f"({', '.join(names) or 'no proofs'}):")
    for n, name in enumerate(CAUSES):
        members = [i for i, c in cause.items() if c == n]
        counts = [(sum(1 for i in members if method.get(i) == m), m) for m in names]
        split_text = ", ".join(f"{count} by {m}" for count, m in counts if count)
        print(f"    {name}: {len(members)} undetected, proven {split_text or 'none'}, "
              f"{sum(1 for i in members if i in undecided)} undecided")
    proven = len(method)
    print(f"  proven untestable: {proven} of {len(cause)} undetected, "
          + ", ".join(f"{sum(1 for m in method.values() if m == name)} by {name}"
                      for name in names) + f", {len(undecided)} undecided")
    testable = len(faults) - proven
    coverage, low, high = interval(found, testable)
    print(f"{kind} test coverage {coverage:.2f}% ({found} of {testable} faults not proven "
          f"untestable, 95% interval {low:.2f} to {high:.2f}%)")
    return detected, proofs


def prove(args, kind, net, faults, cause, outcome, detected, reached, constants, useful, paired,
          check, shared):
    """Proof method of every undetected fault proven untestable, and the undecided faults.
    The structural rules are also applied to the detected faults, and the miters to the first
    check of them, where any proof is an error of the prover."""
    start = time.monotonic()
    capture_constants = net.constants(capture=True)
    narrow_launch, narrow_capture = net.capture_cones(useful, capture_constants)
    witnesses = net.launch_witnesses(capture_constants) if kind == "transition" else None
    method = {}
    items = {}
    wrong = []
    checked = np.nonzero(detected)[0].tolist()[:check] if args.prove else []
    for i in range(len(faults)):
        line, value = faults[i]
        site = net.site[line]
        loc = net.out[site]
        if not detected[i] and cause[i] == 0:
            method[i] = "constant propagation"
            continue
        if kind == "stuck":
            domains = []
            witnessed = []
            structural = not reached[loc]
        else:
            domains = [d for d in (0, 1)
                       if narrow_launch[loc] & narrow_capture[loc] & paired & (1 << d)]
            witnessed = [bool(witnesses[0 if value else 1][d, loc]) for d in (0, 1)]
            structural = not domains
        if detected[i] or outcome[i] == 1:
            if structural:
                wrong.append(i)
            continue
        if structural:
            method[i] = "structural"
            continue
        stuck = value if kind == "stuck" else 1 - value
        items[i] = (site, value, domains, witnessed, (line, stuck) in shared)
    if wrong:
        print(f"FAIL {len(wrong)} faults that simulation detected or propagated are "
              f"structurally proven, first {faults[wrong[0]]}")
        return None, None
    shown = sum(1 for i in cause if outcome[i] == 1 and cause[i] != 0)
    print(f"  {len(method)} proven without SAT, {shown} with a one-frame test in simulation, "
          f"{len(items)} to the miters, {time.monotonic() - start:.0f} s", flush=True)
    if not args.prove:
        print("  miters not run")
        return method, set()

    # Detected faults as a check of the miters, which must not prove any of them
    for i in checked:
        line, value = faults[i]
        site = net.site[line]
        loc = net.out[site]
        domains = [d for d in (0, 1)
                   if narrow_launch[loc] & narrow_capture[loc] & paired & (1 << d)]
        items[i] = (site, value, domains if kind == "transition" else [], [False, False], False)

    CONTEXT.update(constants=constants, capture_constants=capture_constants,
                   launch=narrow_launch)
    CONTEXT.pop("miters", None)
    verdicts = {}
    pending = sorted(items, key=lambda i: items[i][0])
    for budget in (args.budget, args.retry_budget):
        if not pending:
            break
        CONTEXT["budget"] = budget
        groups = []
        for i in pending:
            site = items[i][0]
            if not groups or groups[-1][0] != site:
                groups.append((site, []))
            groups[-1][1].append((i,) + items[i][1:])
        parts = max(1, min(len(groups), max(args.jobs * 16, len(groups) // 200)))
        chunks = [groups[n * len(groups) // parts:(n + 1) * len(groups) // parts]
                  for n in range(parts)]
        done = 0
        for results in run_pool(prove_slice, chunks, args.jobs):
            for index, verdict, name in results:
                verdicts[index] = verdict
                if verdict and not detected[index]:
                    method[index] = name
            done += len(results)
            if len(chunks) > args.jobs * 16 or done == len(pending):
                print(f"  {done} of {len(pending)} faults to the miters at a budget of {budget} "
                      f"conflicts, {time.monotonic() - start:.0f} s", flush=True)
        pending = [i for i in pending if verdicts[i] is None]
    proven_detected = [i for i in checked if verdicts.get(i)]
    if proven_detected:
        print(f"FAIL {len(proven_detected)} detected faults proven untestable by the miters, "
              f"first {faults[proven_detected[0]]}")
        return None, None
    undecided = {i for i in items if verdicts.get(i) is None and not detected[i]}
    print(f"  miters: {sum(1 for i in items if verdicts[i] and not detected[i])} proven, "
          f"{sum(1 for i in items if verdicts[i] is False and not detected[i])} with a test "
          f"frame, {len(undecided)} undecided after {args.retry_budget} conflicts, "
          f"{len(checked)} detected faults checked, {time.monotonic() - start:.0f} s")
    return method, undecided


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
    parser.add_argument("--pulses", nargs="+", metavar="C/H",
                        help="core and half pulses by interval instead of the logged counts")
    parser.add_argument("--against-pulses", nargs="+", metavar="C/H",
                        help="the same for the second log")
    parser.add_argument("--batch", type=int, default=1024)
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    parser.add_argument("--ram", choices=("x", "zero"), default="x", help="RAM read data")
    parser.add_argument("--prove", action="store_true", help="prove undetected faults untestable")
    parser.add_argument("--budget", type=int, default=20000, help="SAT conflicts per miter")
    parser.add_argument("--retry-budget", type=int, default=1_000_000,
                        help="SAT conflicts for a second try of the undecided miters")
    parser.add_argument("--proofs", type=Path, help="take the proofs from this list")
    parser.add_argument("--write-proofs", type=Path, help="write the proofs to this list")
    parser.add_argument("--check", type=int, default=0,
                        help="stuck-at faults of the first batch also simulated by kyupy alone, "
                             "and detected faults given to the miters")
    parser.add_argument("--netlist", type=Path, default=ROOT / "build" / "netlist" / "lb_tb_cut.v")
    args = parser.parse_args()
    if args.proofs and not args.proofs.is_file():
        print(f"FAIL proof list {args.proofs} not found")
        return 1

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

    given = Proofs.read(args.proofs) if args.proofs else None
    results = {}
    check = args.check
    shared = set()
    grades = [(args.log, args.pulses)]
    if args.against:
        grades.append((args.against, args.against_pulses))
    for n, (log, pulse_text) in enumerate(grades):
        for kind in args.model:
            proofs = given if given or n == 0 else results[0, kind][1]
            graded = grade_log(args, kind, check, log, model, net, chosen[kind],
                               len(lists[kind]), pulse_text, proofs, given is not None, shared)
            if graded is None:
                return 1
            results[n, kind] = graded
            if kind == "stuck":
                shared = set(graded[1].method["stuck"])
        check = 0
    if args.write_proofs:
        last = results[0, args.model[-1]][1]
        merged = Proofs(last.observed, last.paired, args.sample, args.seed)
        for kind in args.model:
            merged.method[kind] = results[0, kind][1].method[kind]
        merged.write(args.write_proofs)
        print(f"proofs written to {args.write_proofs}")
    if args.against:
        for kind in args.model:
            first, second = results[0, kind][0], results[1, kind][0]
            proven = set(results[0, kind][1].method[kind]) & set(results[1, kind][1].method[kind])
            gained = int(np.sum(first & ~second))
            lost = int(np.sum(~first & second))
            n = len(first)
            testable = n - len(proven)
            points = 100 * (gained - lost) / n
            spread = 196 * math.sqrt(max(gained + lost - (gained - lost) ** 2 / n, 0)) / n
            test_points = 100 * (gained - lost) / testable
            test_spread = spread * n / testable
            print(f"{kind} {args.log.stem} against {args.against.stem}: test coverage "
                  f"{test_points:+.2f} points (95% interval {test_points - test_spread:+.2f} to "
                  f"{test_points + test_spread:+.2f}, {testable} faults not proven untestable), "
                  f"fault coverage {points:+.2f} points (95% interval {points - spread:+.2f} to "
                  f"{points + spread:+.2f}), {gained} faults only in the first, {lost} only in "
                  f"the second")
    print(f"wall time {time.monotonic() - start:.0f} s")
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
