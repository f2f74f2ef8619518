"""Scan stitching, weight sets and schedule of the POST program, chosen on the CUT gate netlist."""
import argparse
import re
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "netlist"))

from cut_sim import NUM_CHAINS, REQUEST_BITS, ZERO, scan_model  # noqa: E402

PLAN = ROOT / "dv" / "cut" / "lb_tb_cut_plan_pkg.sv"
MAX_LEN = 256

# Weight codes of the PRPG and their probability of a one, in eighths
EIGHTHS = (1, 2, 4, 6, 7)
UNIFORM = 2
NUM_SETS = 4

# Stitching: the X chain is the last core chain. The core chains run 256, 255 and 254
# cells long in turn, and the half chains 245 down to 236.
CORE_LENGTHS = [MAX_LEN - c % 3 for c in range(21)]
HALF_LENGTHS = [245 - c for c in range(10)]
X_CHAIN = len(CORE_LENGTHS)

# Three-valued logic of the tie analysis, X as None
GATES = {
    "AND2": lambda a, b: 0 if 0 in (a, b) else (1 if a == b == 1 else None),
    "OR2": lambda a, b: 1 if 1 in (a, b) else (0 if a == b == 0 else None),
    "XOR2": lambda a, b: None if None in (a, b) else a ^ b,
    "MUX21": lambda a, b, s: a if s == 0 else (b if s == 1 else (a if a == b else None)),
    "BUF1": lambda a: a,
}
INVERTED = {"INV1": "BUF1", "NAND2": "AND2", "NOR2": "OR2", "XNOR2": "XOR2"}


def evaluate(kind, values):
    value = GATES[INVERTED.get(kind, kind)](*values)
    return value if value is None or kind not in INVERTED else 1 - value


class Sampler:
    """Random loads at per-chain weights, and the line values of their capture."""

    def __init__(self, model):
        self.model = model
        self.sim = model.sim
        self.lines = np.unique(self.sim.ops[:, 1])
        self.locs = np.asarray(self.sim.c_locs)[self.lines]
        valid = np.zeros(self.sim.sims, dtype=np.uint8)
        valid[:model.sims] = 1
        self.valid = np.packbits(valid, bitorder="little")
        self.chain_of = np.zeros(len(model.flops), dtype=np.int64)
        for c, chain in enumerate(model.chains):
            self.chain_of[chain] = c

    def values(self, codes, seed):
        """One load per simulation, each cell a one with the weight of its chain."""
        rng = np.random.default_rng(seed)
        density = np.array([EIGHTHS[code] for code in codes], dtype=np.uint8)[self.chain_of]
        draw = rng.integers(0, 8, (len(self.model.flops), self.model.sims), dtype=np.uint8)
        return (draw < density[:, None]).astype(np.uint8)

    def seen(self, codes, seed, subset=None):
        """Per line, whether it took 0 and 1 in the loaded state or after one core pulse, and
        the ones it took in the loaded state."""
        model, simulator = self.model, self.sim
        locs = self.locs if subset is None else self.locs[subset]
        model.start_capture(self.values(codes, seed), ram=ZERO)
        zero = np.zeros(len(locs), dtype=bool)
        one = np.zeros(len(locs), dtype=bool)
        for domain in (0, 1):
            simulator.s_to_c()
            simulator.c_prop()
            planes = simulator.c[locs, 0, :]
            if domain == 0:
                ones = np.unpackbits(planes & self.valid, axis=1).sum(axis=1)
            zero |= np.any(~planes & self.valid, axis=1)
            one |= np.any(planes & self.valid, axis=1)
            simulator.c_to_s()
            taken = model.flops[model.domain == domain]
            simulator.s[0, taken, :2] = simulator.s[1, taken, :2]
        return zero, one, ones


def constants(circuit, scan_enable=None):
    """Line constants from the test-mode inputs, with every flop, the RAM and the other inputs
    unknown, and scan enable and the scan-output gate low when scan_enable is 0."""
    known = {f"cut_req[{REQUEST_BITS['test_mode']}]": 1, f"cut_req[{REQUEST_BITS['rst_n']}]": 1}
    if scan_enable == 0:
        known.update({f"cut_req[{REQUEST_BITS[name]}]": 0 for name in ("se", "so_gate")})
    value = [None] * len(circuit.lines)
    for node in circuit.topological_order():
        if node.kind == "DFF" or not node.ins:
            result = known.get(node.name)
        elif node.kind == "__fork__":
            result = value[node.ins[0].index]
        elif node.kind in GATES or node.kind in INVERTED:
            result = evaluate(node.kind, [value[line.index] for line in node.ins])
        else:
            result = None
        for line in node.outs:
            if line is not None:
                value[line.index] = result
    return value


def live_inputs(node, value):
    """Input lines of a node that can matter in a capture: not constant, and only the
    selected data input of a MUX with a constant select."""
    if node.kind == "MUX21" and value[node.ins[2].index] is not None:
        selected = node.ins[value[node.ins[2].index]]
        return [selected] if value[selected.index] is None else []
    return [line for line in node.ins if line is not None and value[line.index] is None]


def x_cells(circuit, model, value):
    """Flops on a path from the RAM read data over 4 core and then 4 half pulses, which
    contains every cell that can capture an X."""
    nodes = circuit.s_nodes
    flop_of = {id(nodes[loc]): i for i, loc in enumerate(model.flops)}
    reached = np.zeros(len(model.flops), dtype=bool)
    ram = [nodes[model.port[name]] for name in model.ram]
    for domain in [0] * 4 + [1] * 4:
        sources = ram + [nodes[model.flops[i]] for i in np.flatnonzero(reached)]
        stack = [line for node in sources for line in node.outs if line is not None]
        seen = set()
        while stack:
            line = stack.pop()
            if line.index in seen or value[line.index] is not None:
                continue
            seen.add(line.index)
            node = line.reader
            if node.kind == "DFF":
                flop = flop_of[id(node)]
                if model.domain[flop] == domain:
                    reached[flop] = True
            elif any(line is live for live in live_inputs(node, value)):
                stack += [out for out in node.outs if out is not None]
    return reached


def hold_cells(circuit, model, value):
    """Flops whose next state in a capture depends on their own value alone (input registers).
    Every line carries the one flop it depends on, -1 for none and -2 for more."""
    source = [-1] * len(circuit.lines)
    for node in circuit.topological_order():
        if node.kind == "DFF":
            result = node.index
        else:
            found = {source[line.index] for line in live_inputs(node, value)} - {-1}
            result = found.pop() if len(found) == 1 else (-2 if found else -1)
        for line in node.outs:
            if line is not None:
                source[line.index] = result
    nodes = circuit.s_nodes
    return np.array([source[nodes[loc].ins[0].index] == nodes[loc].index for loc in model.flops])


def backtrace(circuit, p_one, need, tied):
    """Demand for 0 and 1 on every line, traced back from the needed line values to the flops.
    An AND needs both inputs for its controlled value and the easier input otherwise, a MUX
    takes the likelier branch, and an XOR passes a demand only where one choice is clearly
    likelier, or both inputs equal at 1 when they should be equal."""
    demand = np.zeros((len(circuit.lines), 2))
    for line, value in need:
        demand[line, value] += 1.0
    order = [node for node in circuit.topological_order() if node.kind != "DFF" and node.ins]
    for node in reversed(order):
        wanted = np.zeros(2)
        for line in node.outs:
            if line is not None:
                wanted += demand[line.index]
        if not wanted.any():
            continue
        ins = [line.index for line in node.ins]
        kind = node.kind
        if kind in INVERTED:
            kind, wanted = INVERTED[kind], wanted[::-1]
        p1 = [p_one[i] for i in ins]
        if kind in ("__fork__", "BUF1"):
            demand[ins[0]] += wanted
            continue
        if kind in ("AND2", "OR2"):
            control = 0 if kind == "AND2" else 1
            both, either = wanted[1 - control], wanted[control]
            for i in ins:
                demand[i, 1 - control] += both
            ease = [1 - p if control == 0 else p for p in p1]
            if abs(ease[0] - ease[1]) < 0.05:
                for i in ins:
                    demand[i, control] += either / 2
            else:
                demand[ins[int(ease[1] > ease[0])], control] += either
        elif kind == "MUX21":
            for value in (0, 1):
                if not wanted[value]:
                    continue
                odds = [p if value else 1 - p for p in p1[:2]]
                branch = int(p1[2] * odds[1] > (1 - p1[2]) * odds[0])
                demand[ins[2], branch] += wanted[value]
                demand[ins[branch], value] += wanted[value]
        elif kind == "XOR2":
            level = int(p1[0] * p1[1] + 0.05 >= (1 - p1[0]) * (1 - p1[1]))
            for i in ins:
                demand[i, level] += wanted[0]
            differ = (p1[0] * (1 - p1[1]), (1 - p1[0]) * p1[1])
            if abs(differ[0] - differ[1]) > 0.05:
                first = int(differ[0] > differ[1])
                demand[ins[0], first] += wanted[1]
                demand[ins[1], 1 - first] += wanted[1]
        for i in ins:
            if tied[i] is not None:
                demand[i] = 0
    return demand


def preferences(circuit, model, sampler, rounds, seed, log):
    """Preferred probability of a one of every flop, and the demand behind it."""
    uniform = [UNIFORM] * NUM_CHAINS
    zero = np.zeros(len(sampler.lines), dtype=bool)
    one = np.zeros(len(sampler.lines), dtype=bool)
    ones = np.zeros(len(sampler.lines))
    for r in range(rounds):
        seen_zero, seen_one, count = sampler.seen(uniform, seed + r)
        zero |= seen_zero
        one |= seen_one
        ones += count
    p_one = np.full(len(circuit.lines), 0.5)
    p_one[sampler.lines] = ones / (rounds * model.sims)
    tied = constants(circuit)
    free = np.array([tied[line] is None for line in sampler.lines])
    need = [(int(line), 0) for line in sampler.lines[~zero & free]]
    need += [(int(line), 1) for line in sampler.lines[~one & free]]
    log(f"{len(need)} line values never reached by uniform loads and not tied")
    demand = backtrace(circuit, p_one, need, tied)
    flop_demand = np.zeros((len(model.flops), 2))
    nodes = circuit.s_nodes
    for i, loc in enumerate(model.flops):
        for line in nodes[loc].outs:
            if line is not None:
                flop_demand[i] += demand[line.index]
    total = flop_demand.sum(axis=1)
    prefer = np.full(len(model.flops), 0.5)
    strong = total >= 1.0
    prefer[strong] = flop_demand[strong, 1] / total[strong]
    return prefer, total


def stitch(model, prefer, x_reach, hold):
    """Chains of flop indices, cell 0 first. Cells are sorted by preferred probability within
    a domain and cut into chains. The core domain has more cells than its non-X chains hold,
    so the X chain also takes the most neutral hold cells (input registers)."""
    core = ~x_reach & (model.domain == 0)
    extra = int(core.sum()) - sum(CORE_LENGTHS)
    spare = np.flatnonzero(core & hold)
    spare = spare[np.argsort(np.abs(prefer[spare] - 0.5), kind="stable")][:extra]
    if len(spare) < extra or x_reach.sum() + extra > MAX_LEN:
        raise ValueError(f"{extra} core cells do not fit beside the X cells")
    core[spare] = False
    core_chains = cut_sorted(np.flatnonzero(core), prefer, CORE_LENGTHS)
    half_chains = cut_sorted(np.flatnonzero(model.domain == 1), prefer, HALF_LENGTHS)
    return core_chains + [list(np.flatnonzero(x_reach)) + list(spare)] + half_chains


def cut_sorted(cells, prefer, lengths):
    if len(cells) != sum(lengths):
        raise ValueError(f"{len(cells)} cells for chains of {sum(lengths)} cells")
    cells = cells[np.argsort(prefer[cells], kind="stable")]
    ends = np.cumsum(lengths)
    return [list(cells[end - length:end]) for end, length in zip(ends, lengths)]


def read_plan(path):
    """State bits of every chain of a plan package, cell 0 first."""
    chains = {}
    for match in re.finditer(r"CHAIN_(\d+)_RUNS = \{(.*?)\};", path.read_text(encoding="utf-8"), re.S):
        bits = []
        for cell, state, length in sorted(re.findall(r"\{8'd(\d+), 13'd(\d+), 9'd(\d+)\}", match.group(2)),
                                          key=lambda run: int(run[0])):
            bits += range(int(state), int(state) + int(length))
        chains[int(match.group(1))] = bits
    return [chains[c] for c in range(NUM_CHAINS)]


def runs_of(bits):
    """Runs of consecutive state bits on consecutive cells, as (first cell, first bit, length)."""
    runs = []
    for cell, bit in enumerate(bits):
        if runs and bit == runs[-1][1] + runs[-1][2]:
            runs[-1][2] += 1
        else:
            runs.append([cell, bit, 1])
    return runs


def write_plan(path, chains, domain, x_chains, args):
    mask = lambda value: f"32'h{value >> 16:04X}_{value & 0xFFFF:04X}"  # noqa: E731
    table = lambda values: [  # noqa: E731
        "    " + ", ".join(f"9'd{v}" for v in values[k:k + 8]) + ("," if k + 8 < len(values) else "")
        for k in range(0, len(values), 8)]
    runs = [runs_of(chain) for chain in chains]
    out = [
        "// Scan chain plan of the testbench CUT. Generated by dv/program/select_weights.py",
        f"// (--seed {args.seed}) from the CUT gate netlist, do not edit.",
        "package lb_tb_cut_plan_pkg;",
        "",
        "  // Run fields: first cell, first state bit, length",
        "  localparam int unsigned RUN_W = 30;",
        "  localparam int unsigned CHAIN_RUNS_W = lb_pkg::MAX_CHAIN_LEN * RUN_W;",
        f"  localparam int unsigned NUM_CORE_CHAINS = {NUM_CHAINS - bin(domain).count('1')};",
        f"  localparam logic [lb_pkg::NUM_CHAINS-1:0] CHAIN_DOMAIN = {mask(domain)};",
        f"  localparam logic [lb_pkg::NUM_CHAINS-1:0] X_SOURCE_CHAINS = {mask(x_chains)};",
        "",
        "  // Chain lengths and runs per chain, chain 31 first",
        "  localparam logic [lb_pkg::NUM_CHAINS*lb_pkg::LEN_W-1:0] CHAIN_LENGTHS = {",
        *table([len(chain) for chain in reversed(chains)]),
        "  };",
        "  localparam logic [lb_pkg::NUM_CHAINS*lb_pkg::LEN_W-1:0] CHAIN_NUM_RUNS = {",
        *table([len(chain_runs) for chain_runs in reversed(runs)]),
        "  };",
        "",
        "  // Runs of consecutive state bits on consecutive cells, the last run first",
    ]
    for c, chain_runs in enumerate(runs):
        entries = [f"{{8'd{cell}, 13'd{bit}, 9'd{length}}}" for cell, bit, length in reversed(chain_runs)]
        out.append(f"  localparam logic [CHAIN_RUNS_W-1:0] CHAIN_{c}_RUNS = {{")
        if len(entries) < MAX_LEN:
            out.append(f"    {{{MAX_LEN - len(entries)}{{30'd0}}}},")
        for k in range(0, len(entries), 4):
            out.append("    " + ", ".join(entries[k:k + 4]) + ("," if k + 4 < len(entries) else ""))
        out.append("  };")
    out += ["", "  function automatic logic [CHAIN_RUNS_W-1:0] chain_runs(int unsigned chain);",
            "    case (chain)"]
    out += [f"      {c}: return CHAIN_{c}_RUNS;" for c in range(NUM_CHAINS)]
    out += ["      default: return '0;", "    endcase", "  endfunction", "", "endpackage"]
    path.write_text("\n".join(out) + "\n", encoding="utf-8")


def select(sampler, need_zero, need_one, rounds, passes, seed, log):
    """Codes of one set, chain by chain, that give the most target line values."""
    subset = np.nonzero(need_zero | need_one)[0]
    need_zero, need_one = need_zero[subset], need_one[subset]

    def score(trial):
        zero = np.zeros(len(subset), dtype=bool)
        one = np.zeros(len(subset), dtype=bool)
        for r in range(rounds):
            seen_zero, seen_one, _ = sampler.seen(trial, seed + r, subset)
            zero |= seen_zero
            one |= seen_one
        return int((zero & need_zero).sum() + (one & need_one).sum()), zero, one

    codes = [UNIFORM] * NUM_CHAINS
    best = score(codes)
    for sweep in range(passes):
        changed = False
        for c in range(NUM_CHAINS):
            for code in range(len(EIGHTHS)):
                if code == codes[c]:
                    continue
                trial = list(codes)
                trial[c] = code
                result = score(trial)
                if result[0] > best[0]:
                    best, codes, changed = result, trial, True
        log(f"  pass {sweep + 1}: {best[0]} target values, codes {' '.join(map(str, codes))}")
        if not changed:
            break
    zero = np.zeros(len(sampler.lines), dtype=bool)
    one = np.zeros(len(sampler.lines), dtype=bool)
    zero[subset] = best[1]
    one[subset] = best[2]
    return codes, zero, one


def write_svh(path, sets, schedule, args):
    lines = [
        f"// Generated by dv/program/select_weights.py (--seed {args.seed}) from the CUT gate",
        "// netlist, do not edit",
        "localparam logic [NUM_WSETS-1:0][NUM_CHAINS-1:0][WCODE_W-1:0] POST_WEIGHT_CODES = {",
    ]
    for s in reversed(range(NUM_SETS)):
        codes = ", ".join(f"3'd{code}" for code in reversed(sets[s]))
        lines.append(f"  {{{codes}}}{',' if s else ''}")
    lines.append("};")
    runs = ", ".join(f"16'd{run}" for run in reversed(schedule))
    lines.append(f"localparam logic [NUM_WSETS-1:0][RUN_LEN_W-1:0] POST_RUN_LENGTH = {{{runs}}};")
    path.write_text("\n".join(lines) + "\n", encoding="utf-8")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, default=ROOT / "build" / "netlist" / "lb_tb_cut.v")
    parser.add_argument("--plan", type=Path, default=PLAN)
    parser.add_argument("--out", type=Path, default=ROOT / "dv" / "tests" / "cases" / "post_weights.svh")
    parser.add_argument("--sims", type=int, default=512, help="loads per simulation")
    parser.add_argument("--rounds", type=int, default=1, help="simulations per score")
    parser.add_argument("--passes", type=int, default=1, help="sweeps over the chains per set")
    parser.add_argument("--patterns", type=int, default=512, help="patterns per interval")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    start = time.monotonic()

    def log(text):
        print(f"{time.monotonic() - start:6.0f} s {text}", flush=True)

    model = scan_model(args.netlist, args.sims, m=2)
    circuit = model.circuit
    sampler = Sampler(model)
    log(f"{len(sampler.lines)} lines")

    # Cell classes and preferred probabilities on the netlist as it is stitched now
    state_bit = np.zeros(len(model.flops), dtype=np.int64)
    for chain, bits in zip(model.chains, read_plan(args.plan)):
        state_bit[chain] = bits
    capture = constants(circuit, scan_enable=0)
    x_reach, hold = x_cells(circuit, model, capture), hold_cells(circuit, model, capture)
    log(f"{int(x_reach.sum())} X cells, {int(hold.sum())} hold cells")
    prefer, demand = preferences(circuit, model, sampler, 4, args.seed + 1000, log)
    for low, high in ((0, 0.2), (0.2, 0.4), (0.4, 0.6), (0.6, 0.8), (0.8, 1.01)):
        chosen = (prefer >= low) & (prefer < high)
        log(f"  preferred probability {low:.1f} to {min(high, 1):.1f}: {int(chosen.sum())} cells, "
            f"{int((chosen & (demand >= 1)).sum())} with demand")

    # New stitching, and the sampler on it
    chains = stitch(model, prefer, x_reach, hold)
    for c, chain in enumerate(chains):
        sampler.chain_of[chain] = c
    domain = sum(1 << c for c, chain in enumerate(chains) if model.domain[chain[0]])
    write_plan(args.plan, [list(state_bit[chain]) for chain in chains], domain, 1 << X_CHAIN, args)
    log(f"wrote {args.plan}, X chain {X_CHAIN}, mean preferred probability per chain "
        + " ".join(f"{prefer[chain].mean():.2f}" for chain in chains))

    # Set 0 stays uniform. Its line values are the reference that the other sets add to.
    sets = [[UNIFORM] * NUM_CHAINS]
    zero = np.zeros(len(sampler.lines), dtype=bool)
    one = np.zeros(len(sampler.lines), dtype=bool)
    for r in range(4 * args.rounds):
        seen_zero, seen_one, _ = sampler.seen(sets[0], args.seed + 1000 + r)
        zero |= seen_zero
        one |= seen_one
    log(f"set 0 uniform: {int((~zero).sum())} lines never 0, {int((~one).sum())} never 1")

    # Each further set aims at the line values that the sets before it never set
    for s in range(1, NUM_SETS):
        log(f"set {s}: {int((~zero).sum() + (~one).sum())} target line values")
        codes, found_zero, found_one = select(sampler, ~zero, ~one, args.rounds, args.passes,
                                              args.seed + 100 * s, log)
        sets.append(codes)
        zero |= found_zero
        one |= found_one
    log(f"all sets: {int((~zero).sum())} lines never 0, {int((~one).sum())} never 1")

    # Equal shares, so that every interval of P patterns applies every set
    share = args.patterns // NUM_SETS
    schedule = [share] * (NUM_SETS - 1) + [args.patterns - share * (NUM_SETS - 1)]
    write_svh(args.out, sets, schedule, args)
    log(f"wrote {args.out}, schedule {' '.join(map(str, schedule))}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
