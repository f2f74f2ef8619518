"""X reach of the CUT netlist: the chains that can capture an X, against the configured x_source_chains."""
import argparse
import sys
import time
from pathlib import Path

import numpy as np

from cut_sim import MAX_PULSES, NUM_CHAINS, ROOT, ScanModel, load_circuit, pkg_mask

# Probability of a one in the random loads, the five PRPG weights
WEIGHTS = (1 / 8, 1 / 4, 1 / 2, 3 / 4, 7 / 8)


def x_chains(model):
    """Chains with an X in any cell of any pattern, from the assigned planes."""
    planes = model.sim.s[0, model.flops]
    unknown = (planes[:, 0] ^ planes[:, 1]).any(axis=-1)
    return sum(1 << c for c, chain in enumerate(model.chains) if unknown[chain].any())


def reach(model, values):
    """X chains over every pulse count, and over the longest capture alone."""
    model.start_capture(values)
    every = 0
    longest = 0
    for core in range(1, MAX_PULSES + 1):
        model.pulse(0)
        every |= x_chains(model)
        after_core = model.sim.s[0, model.flops, :2].copy()
        for half in range(1, MAX_PULSES + 1):
            model.pulse(1)
            chains = x_chains(model)
            every |= chains
            if core == MAX_PULSES and half == MAX_PULSES:
                longest = chains
        model.sim.s[0, model.flops, :2] = after_core
    return every, longest


def chain_list(mask):
    return " ".join(str(c) for c in range(NUM_CHAINS) if mask >> c & 1) or "none"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, default=ROOT / "build" / "netlist" / "lb_tb_cut.v")
    parser.add_argument("--patterns", type=int, default=2048, help="random loads")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    start = time.monotonic()
    model = ScanModel(load_circuit(args.netlist), args.patterns)
    loaded = time.monotonic()
    rng = np.random.default_rng(args.seed)
    density = rng.choice(WEIGHTS, args.patterns)
    values = (rng.random((len(model.flops), args.patterns)) < density).astype(np.uint8)
    every, longest = reach(model, values)
    configured = pkg_mask("X_SOURCE_CHAINS")
    print(f"netlist loaded in {loaded - start:.1f} s, {args.patterns} random loads, "
          f"20 capture pulses simulated in {time.monotonic() - loaded:.1f} s")
    print(f"X after 4 core and 4 half pulses: chains {chain_list(longest)}")
    print(f"X after any pulse of any capture: chains {chain_list(every)}")
    print(f"x_source_chains of the CUT:       chains {chain_list(configured)}")
    if every & ~configured:
        print(f"FAIL chains {chain_list(every & ~configured)} can capture an X but are not X sources")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
