#!/usr/bin/env python3
"""Check the Yosys elaboration log written by syn/elab.ys."""
import re
import sys
from pathlib import Path

SECTIONS = ("latches", "gate_latches", "check", "undriven", "stat")

PROBLEMS = re.compile(r"^Found and reported (\d+) problems?\.$")


def sections(lines):
    found = {}
    current = None
    for line in lines:
        start = re.match(r"^==== section (\w+)$", line)
        end = re.match(r"^==== end (\w+)$", line)
        if start:
            current = start.group(1)
            found[current] = []
        elif end:
            if end.group(1) != current:
                return found, f"section {end.group(1)} ends outside itself"
            current = None
        elif current is not None:
            found[current].append(line)
    if current is not None:
        return found, f"section {current} has no end"
    return found, None


def main():
    if len(sys.argv) != 4 or not sys.argv[3].isdigit():
        print("usage: check_elab.py LOG TOP GATE_LATCHES")
        return 2
    path = Path(sys.argv[1])
    top = sys.argv[2]
    gate_latch_count = int(sys.argv[3])
    if not path.is_file():
        print(f"FAIL {path} is missing")
        return 1
    lines = path.read_text(encoding="utf-8", errors="replace").splitlines()
    errors = []

    if not any(re.match(r"^Top module:\s+\\" + re.escape(top) + "$", line) for line in lines):
        errors.append(f"no top module {top} in the hierarchy")
    errors += [line for line in lines if line.startswith("ERROR")]

    found, problem = sections(lines)
    if problem:
        errors.append(problem)
    for name in SECTIONS:
        if name not in found:
            errors.append(f"section {name} is missing")

    # Only the clock gate wrapper may hold a latch
    latches = [line.strip() for line in found.get("latches", []) if line.strip()]
    gate_latches = {line.strip() for line in found.get("gate_latches", []) if line.strip()}
    for latch in latches:
        if latch not in gate_latches:
            errors.append(f"latch {latch} outside lb_clk_gate (its source is printed after the section)")
    if len(latches) != gate_latch_count:
        errors.append(f"{len(latches)} latches, expected {gate_latch_count} clock-gate latch(es)")

    check = found.get("check", [])
    counts = [PROBLEMS.match(line.strip()) for line in check]
    counts = [int(match.group(1)) for match in counts if match]
    if len(counts) != 1:
        errors.append("check section has no problem count")
    elif counts[0] != 0:
        errors.append(f"check found {counts[0]} problems")
    if not counts or counts[0] != 0:
        errors += [line.rstrip() for line in check
                   if line.strip() and not line.startswith(("Checking module", "Found and", "Executing"))
                   and "Executing CHECK pass" not in line]

    for wire in (line.strip() for line in found.get("undriven", []) if line.strip()):
        errors.append(f"undriven {wire}")

    if not any(line.strip() for line in found.get("stat", [])):
        errors.append("stat section is empty")

    for error in errors:
        print(f"FAIL {error}")
    if errors:
        return 1
    print(f"ok   {top} elaborates with {len(latches)} clock-gate latch(es), "
          "no loop, no undriven or multiply driven net")
    return 0


if __name__ == "__main__":
    sys.exit(main())
