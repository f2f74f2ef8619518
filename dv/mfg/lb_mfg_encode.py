#!/usr/bin/env python3
"""Encode random test cubes into tester channel data for the compressed-scan tests."""
import argparse
import random
import re
import sys
from pathlib import Path

import galois
import numpy as np

GF2 = galois.GF(2)

RING_W = 32
NUM_CHAINS = 32
NUM_CHANNELS = 4
CHANNEL_STRIDE = 8
TAPS_PER_CHAIN = 3
MAX_ATTEMPTS = 20


def read_constants(path):
    """RING_POLY and DECOMP_TAPS from the generated constant package."""
    text = path.read_text(encoding="utf-8")
    match = re.search(r"RING_POLY\s*=\s*32'h([0-9A-Fa-f_]+)", text)
    if not match:
        raise ValueError(f"{path}: no RING_POLY")
    poly = int(match.group(1).replace("_", ""), 16)
    body = re.search(r"DECOMP_TAPS\s*=\s*\{(.*?)\};", text, re.S)
    if not body:
        raise ValueError(f"{path}: no DECOMP_TAPS")
    rows = re.findall(r"\{\s*5'd(\d+),\s*5'd(\d+),\s*5'd(\d+)\s*\}", body.group(1))
    if len(rows) != NUM_CHAINS:
        raise ValueError(f"{path}: {len(rows)} DECOMP_TAPS entries")
    # The packed array is listed from its highest index down
    taps = [None] * NUM_CHAINS
    for position, row in enumerate(rows):
        taps[NUM_CHAINS - 1 - position] = [int(value) for value in row]
    return poly, taps


def read_request(path):
    request = {"lengths": [0] * NUM_CHAINS, "runs": []}
    for number, raw in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        fields = raw.split("#", 1)[0].split()
        if not fields:
            continue
        key, values = fields[0], [int(value) for value in fields[1:]]
        if key == "p_init" and len(values) == 1:
            request["p_init"] = values[0]
        elif key == "channels" and values == [NUM_CHANNELS]:
            pass
        elif key == "length" and len(values) == 2:
            request["lengths"][values[0]] = values[1]
        elif key == "run" and len(values) == 6:
            index, shift_len, loads, care_min, care_max, seed = values
            request["runs"].append({"index": index, "shift_len": shift_len, "loads": loads,
                                    "care_min": care_min, "care_max": care_max, "seed": seed})
        else:
            raise ValueError(f"{path}:{number}: cannot parse '{raw}'")
    if "p_init" not in request or 0 in request["lengths"]:
        raise ValueError(f"{path}: incomplete request")
    return request


def ring_step_matrix(poly):
    """R' = (R << 1) XOR (R[31] ? poly : 0), as a matrix on column vectors."""
    step = np.zeros((RING_W, RING_W), dtype=np.uint8)
    for bit in range(1, RING_W):
        step[bit, bit - 1] = 1
    for bit in range(RING_W):
        if (poly >> bit) & 1:
            step[bit, RING_W - 1] ^= 1
    return step


def chain_input_maps(poly, taps, p_init, shift_len):
    """For every shift s, the 32 x (4 * strobes) map from channel bits to chain inputs.

    Channel bit i of strobe j is variable 4j + i. The ring is cleared before the load and
    steps at every strobe, and shift s reads the ring after strobe p_init + s."""
    strobes = p_init + shift_len
    variables = NUM_CHANNELS * strobes
    step = ring_step_matrix(poly)
    tap_matrix = np.zeros((NUM_CHAINS, RING_W), dtype=np.uint8)
    for chain, chain_taps in enumerate(taps):
        for tap in chain_taps:
            tap_matrix[chain, tap] ^= 1
    ring = np.zeros((RING_W, variables), dtype=np.uint8)
    maps = np.zeros((shift_len, NUM_CHAINS, variables), dtype=np.uint8)
    for strobe in range(strobes):
        ring = (step.astype(np.int64) @ ring) % 2
        for channel in range(NUM_CHANNELS):
            ring[CHANNEL_STRIDE * channel, NUM_CHANNELS * strobe + channel] ^= 1
        ring = ring.astype(np.uint8)
        if strobe >= p_init:
            maps[strobe - p_init] = (tap_matrix.astype(np.int64) @ ring) % 2
    return maps


def solve(rows, values, rng):
    """One solution of rows . x = values over GF(2), free variables random, or None."""
    variables = rows.shape[1]
    augmented = GF2(np.hstack([rows, values.reshape(-1, 1)]).astype(np.uint8))
    reduced = np.asarray(augmented.row_reduce(), dtype=np.uint8)
    solution = np.array([rng.randint(0, 1) for _ in range(variables)], dtype=np.uint8)
    pivots = []
    for row in reduced:
        nonzero = np.flatnonzero(row[:variables])
        if nonzero.size == 0:
            if row[variables]:
                return None
            continue
        pivots.append((nonzero[0], row))
    # Every pivot column is set from its row, given the random free columns
    pivot_columns = [column for column, _ in pivots]
    solution[pivot_columns] = 0
    for column, row in pivots:
        solution[column] = (int(row[variables]) + int(row[:variables].astype(np.int64) @ solution)) % 2
    return solution


def simulate(poly, taps, p_init, shift_len, channel_digits):
    """Chain inputs of every shift from the channel data, bit by bit."""
    ring = 0
    inputs = []
    for strobe, digit in enumerate(channel_digits):
        feedback = poly if (ring >> (RING_W - 1)) & 1 else 0
        ring = ((ring << 1) & ((1 << RING_W) - 1)) ^ feedback
        for channel in range(NUM_CHANNELS):
            if (digit >> channel) & 1:
                ring ^= 1 << (CHANNEL_STRIDE * channel)
        if strobe >= p_init:
            inputs.append([sum((ring >> tap) & 1 for tap in taps[chain]) % 2
                           for chain in range(NUM_CHAINS)])
    return inputs


def encode_run(run, request, poly, taps, out):
    p_init = request["p_init"]
    shift_len = run["shift_len"]
    lengths = request["lengths"]
    rng = random.Random(run["seed"])
    maps = chain_input_maps(poly, taps, p_init, shift_len)
    cells = [(chain, cell) for chain in range(NUM_CHAINS)
             for cell in range(min(lengths[chain], shift_len))]
    out.append(f"run {run['index']} {shift_len} {run['loads']}")
    retries = 0
    total_cares = 0
    for load in range(run["loads"]):
        for attempt in range(MAX_ATTEMPTS):
            count = max(1, len(cells) * rng.randint(run["care_min"], run["care_max"]) // 1_000_000)
            cares = [(chain, cell, rng.randint(0, 1)) for chain, cell in rng.sample(cells, count)]
            # Cell i holds the bit of shift L - 1 - i once the load is done
            rows = np.array([maps[shift_len - 1 - cell, chain] for chain, cell, _ in cares])
            values = np.array([value for _, _, value in cares], dtype=np.uint8)
            solution = solve(rows, values, rng)
            if solution is not None:
                break
            retries += 1
        else:
            raise RuntimeError(f"run {run['index']} load {load}: no encodable cube in "
                               f"{MAX_ATTEMPTS} attempts")
        digits = [int(sum(int(solution[NUM_CHANNELS * strobe + channel]) << channel
                          for channel in range(NUM_CHANNELS)))
                  for strobe in range(p_init + shift_len)]

        # Check against a plain simulation of the ring
        inputs = simulate(poly, taps, p_init, shift_len, digits)
        for chain, cell, value in cares:
            if inputs[shift_len - 1 - cell][chain] != value:
                raise RuntimeError(f"run {run['index']} load {load}: chain {chain} cell {cell} "
                                   "not met by the solution")
        total_cares += len(cares)
        out.append(f"load {load} {len(cares)}")
        out.append("chan " + "".join(f"{digit:x}" for digit in digits))
        for chain, cell, value in sorted(cares):
            out.append(f"care {chain} {cell} {value}")
    out.append("end")
    print(f"run {run['index']}: {run['loads']} loads, {total_cares} care bits, "
          f"{retries} cubes redrawn")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("request", type=Path)
    parser.add_argument("output", type=Path)
    parser.add_argument("--const", type=Path,
                        default=Path(__file__).resolve().parents[2] / "rtl" / "lb_const_pkg.sv")
    args = parser.parse_args()
    poly, taps = read_constants(args.const)
    request = read_request(args.request)
    out = [f"# channel data and care bits for {args.request.name}"]
    for run in request["runs"]:
        encode_run(run, request, poly, taps, out)
    args.output.write_text("\n".join(out) + "\n", encoding="utf-8")
    return 0


if __name__ == "__main__":
    sys.exit(main())
