#!/usr/bin/env python3
"""Merge the coverage data of the last make test and check rtl/ lines, branches and cover points."""
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
BUILDS = ("lb_field", "lb_mfg", "lb_mbist_top", "lb_lockstep_top")
LIMIT = 90.0
PREFIX = "cp_"
BRANCH_ARMS = ("if", "else", "elsif", "case")

# Tests and cover points of the memory BIST and the lockstep comparator carry these
# prefixes, as block: (build, test prefix, cover point prefix). Every other test and cover
# point belongs to the logic BIST builds.
COMPANIONS = {"mbist": ("lb_mbist_top", "mb_", "cp_mb_"),
              "lockstep": ("lb_lockstep_top", "ls_", "cp_ls_")}


def block(build):
    return next((name for name, (own, _, _) in COMPANIONS.items() if own == build), "logic")


def test_block(name):
    return next((key for key, (_, test, _) in COMPANIONS.items() if name.startswith(test)),
                "logic")


def point_block(name):
    return next((key for key, (_, _, point) in COMPANIONS.items() if name.startswith(point)),
                "logic")


def point_prefix(key):
    return COMPANIONS[key][2] if key in COMPANIONS else PREFIX


def read_waivers(root):
    """Tests without coverage data, rtl/ files and lines whose points are excluded."""
    tests, files, lines, errors = {}, {}, {}, []
    path = root / "dv" / "coverage_waivers"
    for number, raw in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        test = re.match(r"^test\s+(\S+)\s+(.+)$", raw)
        line = re.match(r'^line\s+(rtl/\S+):(\d+)\s+"([^"]+)"\s+(.+)$', raw)
        section = re.match(r'^section\s+"([^"]+)"\s+"([^"]+)"\s+(.+)$', raw)
        whole = re.match(r"^file\s+(rtl/\S+)\s+(.+)$", raw)
        if whole:
            if not (root / whole.group(1)).is_file():
                errors.append(f"{path.name}:{number}: {whole.group(1)} does not exist")
                continue
            files[whole.group(1)] = whole.group(2)
        elif section:
            for source in sorted((root / "rtl").glob("*.sv")):
                inside = False
                for index, text in enumerate(source.read_text(encoding="utf-8").splitlines(), 1):
                    inside = inside or text.strip() == section.group(1)
                    if inside:
                        lines[(str(source.relative_to(root)), index)] = section.group(3)
                    inside = inside and text.strip() != section.group(2)
        elif test:
            tests[test.group(1)] = test.group(2)
        elif line:
            file, number_in_file, text, reason = line.groups()
            source = root / file
            content = source.read_text(encoding="utf-8").splitlines() if source.is_file() else []
            if int(number_in_file) > len(content) or text not in content[int(number_in_file) - 1]:
                errors.append(f"{path.name}:{number}: {file}:{number_in_file} does not read {text!r}")
                continue
            lines[(file, int(number_in_file))] = reason
        else:
            errors.append(f"{path.name}:{number}: unknown waiver")
    return tests, files, lines, errors


def read_points(path, root):
    """Points of a Verilator coverage file as (keys, count)."""
    points = []
    for raw in path.read_text(encoding="utf-8", errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        body, count = raw[3:].rsplit("' ", 1)
        keys = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        file = Path(keys.get("f", ""))
        if file.is_absolute() and file.is_relative_to(root):
            file = file.relative_to(root)
        keys["f"] = str(file)
        points.append((keys, int(count)))
    return points


def source_lines(keys):
    lines = []
    for part in keys.get("S", keys["l"]).split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{hit:>5}/{total:<5} {percent(hit, total):6.1f}%" if total else f"{hit:>5}/{total:<5}      -"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", type=Path, help="test build folder, build/tests by default")
    parser.add_argument("--builds", nargs="+", choices=BUILDS, default=list(BUILDS),
                        help="builds to check, all by default, each over its own tests")
    args = parser.parse_args()
    blocks = {block(build) for build in args.builds}
    root = ROOT
    tests_dir = args.tests or root / "build" / "tests"
    out = root / "build" / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    failures = []

    # Data of every listed test that runs a coverage build
    no_data, waived_files, waived_lines, errors = read_waivers(root)
    failures += errors
    data = []
    for test in run_tests.parse_list(root / "dv" / "tests.list"):
        if test.name in no_data or test_block(test.name) not in blocks:
            continue
        files = sorted((tests_dir / test.name).glob(run_tests.COVERAGE_FILES))
        if files:
            data.extend(str(dat) for dat in files)
        else:
            failures.append(f"no coverage data from {test.name} "
                            f"({tests_dir / test.name / run_tests.COVERAGE_FILES})")
    if not data:
        print("no coverage data, run make test first")
        return 1
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *data], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                    str(merged)], check=True, cwd=root, stdout=subprocess.DEVNULL)

    # Points merged over instances, each rtl/ line hit by any of its blocks
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    expr_hits = defaultdict(int)
    cover_hits = defaultdict(int)
    for keys, count in read_points(merged, root):
        file, kind, comment = keys["f"], keys.get("t"), keys.get("o", "")
        if kind == "user" and comment.startswith(PREFIX) and point_block(comment) in blocks:
            cover_hits[(comment, f"{file}:{keys['l']}")] += count
        elif kind == "covergroup" and keys.get("page", "").split("/")[-1].startswith(PREFIX) \
                and point_block(keys["page"].split("/")[-1]) in blocks:
            cover_hits[(keys["h"], f"{file}:{keys['l']}")] += count
        if not file.startswith("rtl/") or file in waived_files or (file, int(keys["l"])) in waived_lines:
            continue
        if kind == "line":
            for line in source_lines(keys):
                line_hits[(file, line)] += count
        if kind == "branch" or (kind == "line" and comment in BRANCH_ARMS):
            branch_hits[(file, int(keys["l"]), keys.get("n", ""), comment)] += count
        if kind == "expr":
            expr_hits[(file, int(keys["l"]), keys.get("n", ""), comment)] += count

    # Figures per module and per build
    modules = defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    for table, offset in ((line_hits, 0), (branch_hits, 2), (expr_hits, 4)):
        for key, count in table.items():
            figures = modules[Path(key[0]).stem]
            figures[offset] += count > 0
            figures[offset + 1] += 1
    members = {build: [Path(line).stem for line in (root / "rtl" / f"{build}.f").read_text().split()
                       if line.startswith("rtl/") and line not in waived_files] for build in args.builds}

    def row(name, figures, limit=None):
        lines = percent(figures[0], figures[1])
        branches = percent(figures[2], figures[3])
        verdict = ""
        if limit is not None:
            verdict = "ok" if lines >= limit and branches >= limit and figures[1] else "BELOW"
            if verdict != "ok":
                failures.append(f"{name}: lines {lines:.1f}%, branches {branches:.1f}%, limit {limit}%")
        print(f"{name:<16} {figure(*figures[0:2])}  {figure(*figures[2:4])}  {figure(*figures[4:6])}"
              f"  {verdict}")

    header = f"{'':<16} {'lines':>18}  {'branches':>18}  {'expressions':>18}"
    print(header)
    for name in sorted(modules):
        row(name, modules[name])
    print()
    for build in args.builds:
        total = [sum(modules[name][i] for name in members[build] if name in modules) for i in range(6)]
        row(build, total, LIMIT)

    # Holes and waivers
    holes = [f"{file}:{line} line" for (file, line), count in sorted(line_hits.items()) if not count]
    holes += [f"{file}:{line} branch {comment}" for (file, line, _, comment), count
              in sorted(branch_hits.items()) if not count]
    (out / "holes.txt").write_text("".join(hole + "\n" for hole in holes), encoding="utf-8")
    print(f"\n{len(holes)} holes in {out.relative_to(root)}/holes.txt, "
          f"annotated sources in {out.relative_to(root)}/annotated")
    for file, reason in sorted(waived_files.items()):
        print(f"waived {file} ({reason})")
    for reason in sorted(set(waived_lines.values())):
        where = sorted(f"{file}:{line}" for (file, line), text in waived_lines.items() if text == reason)
        print(f"waived {len(where)} lines ({reason}), first {where[0]}")
    for name, reason in sorted(no_data.items()):
        if test_block(name) in blocks:
            print(f"no data from {name} ({reason})")

    # Cover points of the test plan
    print(f"\n{'cover point':<48} {'where':<36} count")
    for (name, where), count in sorted(cover_hits.items()):
        print(f"{name:<48} {where:<36} {count}")
        if not count:
            failures.append(f"cover point {name} never hit")
    for name in sorted(blocks):
        if not any(point_block(point) == name for point, _ in cover_hits):
            failures.append(f"no {name} cover points named {point_prefix(name)}* in the data")

    for failure in failures:
        print(f"FAIL {failure}")
    print("PASS" if not failures else "FAIL")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
