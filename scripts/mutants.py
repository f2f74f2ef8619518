#!/usr/bin/env python3
"""Draw the RTL mutants of dv/mutants.tsv, and run each against its catching test."""
import argparse
import concurrent.futures
import dataclasses
import re
import shutil
import subprocess
import sys
import tempfile
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
TABLE = Path("dv/mutants.tsv")
UNITS = Path("dv/mutant_units.list")
NOTES = Path("dv/mutant_notes.list")
COLUMNS = ("id", "unit", "file", "line", "kind", "operator", "old", "new", "test")
COUNT = 30
LINT_TIMEOUT = 300
EQY_TIMEOUT = 3600
MAX_WAIVED = 2

# Files that hold no unit logic
WRAPPERS = {"lb_sync", "lb_rst_sync", "lb_iso_cell", "lb_clk_gate", "lb_mbist_ram"}
TOPS = {"lb_core", "lb_field", "lb_mfg", "lb_mbist", "lb_mbist_top", "lb_lockstep_top"}

# Each block draws its own rows, the memory BIST from its lb_mbist_* files and the
# lockstep comparator from its lb_lockstep_* files
BLOCKS = ("lbist", "mbist", "lockstep")

# Units tested by a testbench of another name
UNIT_TESTS = {"prpg": "stim", "hold": "stim", "jtag": "tap", "compact": "decomp",
              "mbist_regs": "mb_post_default", "mbist_seq": "mb_run_length",
              "mbist_agen": "mb_run_length", "mbist_cmp": "mb_fail_log",
              "mbist_bira": "mb_bira", "mbist_collar": "mb_repair_random",
              "lockstep_queue": "ls_queue", "lockstep_delay": "ls_full_rate",
              "lockstep_cmp": "ls_mismatch", "lockstep_ctrl": "ls_mismatch",
              "lockstep_regs": "ls_mismatch", "lockstep": "ls_ls5_input_timing"}

# Kind of a line that neither its condition nor its names decide
CONTROL_UNITS = {"occ", "seq", "pwr", "mbist_seq", "mbist_agen", "lockstep_ctrl"}

# Names that mark a line as control logic
CONTROL_NAME = re.compile(
    r"state|count|cnt|timer|tick|busy|done|valid|enable|_en\b|active|pending|phase|armed|"
    r"start|_go\b|kill|lock|first|last|final|ready|req|gnt|grant|abort|step|prep|advance|"
    r"load|release|engage|frozen|wait|hold_reset|strobe|pulse|period|index|ptr|sel\b|"
    r"se_|_se\b|clk_en|test_mode|rst|run|clear|gate|flag|mode|err|fail|pass|irq|iso|timeout|"
    r"retry|missed|wset|interval|pattern|_on\b|_off\b",
    re.IGNORECASE)

DATA_NAME = re.compile(r"lfsr|misr|seed|sig|data|weight|mask|golden|shifter|poly|tap|chain|"
                       r"\bsi\b|\bso\b|_si\b|_so\b", re.IGNORECASE)
CONDITION = re.compile(r"==|!=|<|>")

ASSIGNMENT = re.compile(r"(?<![<>=!])(<=|=)(?!=)")

# Lines that hold no logic to mutate
SKIP_KEYWORD = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|"
    r"import|module|endmodule|package|endpackage|function|endfunction|task|endtask|always|"
    r"always_ff|always_comb|always_latch|initial|generate|endgenerate|for|case|unique|"
    r"priority|endcase|begin|end|else|assert|assume|cover|property|endproperty|sequence|"
    r"endsequence)\b")
SKIP_OTHER = re.compile(r"^([.()`}\]]|/\*|default\s*:\s*$)|\bif\s*\(\s*!\s*\w*rst\w*\s*\)")
SIMPLE_OPERAND = r"[~!]?(?:\d+'[bdhoBDHO][0-9a-fA-F_xXzZ]+|'[01]|[\w$.]+(?:\[[^\]]*\])*|\([^()]*\))"


@dataclasses.dataclass
class Row:
    id: str
    unit: str
    file: str
    line: int
    kind: str
    operator: str
    old: str
    new: str
    test: str

    def fields(self):
        return [self.id, self.unit, self.file, str(self.line), self.kind, self.operator,
                self.old, self.new, self.test]


def read_table(root):
    path = root / TABLE
    if not path.is_file():
        return None
    rows = []
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            raise ValueError(f"{path}:{number}: expected {len(COLUMNS)} tab-separated columns")
        rows.append(Row(fields[0], fields[1], fields[2], int(fields[3]), *fields[4:]))
    return rows


def write_table(root, rows):
    lines = ["\t".join(COLUMNS)] + ["\t".join(row.fields()) for row in rows]
    (root / TABLE).write_text("\n".join(lines) + "\n", encoding="utf-8")


def read_notes(root):
    """Mutants settled without a test: id to (fate, eqy config or None, reason)."""
    path = root / NOTES
    notes = {}
    if not path.is_file():
        return notes
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        fields = line.split("#", 1)[0].split(None, 3)
        if not fields:
            continue
        if len(fields) >= 4 and fields[1] == "equivalent":
            notes[fields[0]] = ("equivalent", fields[2], fields[3])
        elif len(fields) >= 3 and fields[1] == "waived":
            notes[fields[0]] = ("waived", None, " ".join(fields[2:]))
        else:
            raise ValueError(f"{path}:{number}: expected 'id equivalent config reason' "
                             "or 'id waived reason'")
    rows = {row.id: row for row in read_table(root) or []}
    for block in BLOCKS:
        waived = [name for name, note in notes.items() if note[0] == "waived"
                  and name in rows and block_of(rows[name].file) == block]
        if len(waived) > MAX_WAIVED:
            raise ValueError(f"{path}: {len(waived)} waivers of {block}, at most {MAX_WAIVED}")
    unknown = [name for name in notes if name not in rows]
    if unknown:
        raise ValueError(f"{path}: notes for rows not in the table: {' '.join(unknown)}")
    return notes


def joined_units(root):
    path = root / UNITS
    if not path.is_file():
        return set()
    units = set()
    for line in path.read_text(encoding="utf-8").splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line)
    return units


def unit_of(path):
    """A memory BIST or lockstep unit is named by its file, lb_mbist_bira_sub counting as
    mbist_bira, and lb_lockstep itself as lockstep."""
    name = Path(path).stem[len("lb_"):]
    if name.startswith(("mbist_", "lockstep_")):
        return "_".join(name.split("_")[:2])
    return name.split("_", 1)[0]


def block_of(path):
    stem = Path(path).stem
    if stem.startswith("lb_mbist"):
        return "mbist"
    return "lockstep" if stem.startswith("lb_lockstep") else "lbist"


def unit_files(root):
    files = []
    for path in sorted((root / "rtl").glob("lb_*.sv")):
        if path.stem.endswith("_pkg") or path.stem in WRAPPERS or path.stem in TOPS:
            continue
        files.append(path.relative_to(root))
    return files


def split_comment(text):
    code, marker, comment = text.partition("//")
    return code.rstrip(), (marker + comment) if marker else ""


def candidate_lines(root, path):
    """Logic lines outside the assertion block and the elaboration checks (generate blocks
    named g_bad_*), as (line number, text)."""
    skip_depth = 0
    check_indent = None
    result = []
    for number, text in enumerate((root / path).read_text(encoding="utf-8").splitlines(), 1):
        stripped = text.strip()
        indent = len(text) - len(text.lstrip())
        if check_indent is not None:
            if indent == check_indent and stripped.startswith("end"):
                check_indent = None
            continue
        if re.search(r"\bbegin\s*:\s*g_bad_", stripped):
            check_indent = indent
            continue
        if skip_depth:
            if re.match(r"`if(n)?def\b", stripped):
                skip_depth += 1
            elif stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            skip_depth = 1
            continue
        code, _ = split_comment(stripped)
        else_if = re.match(r"^(end\s+)?else\s+if\s*\(", code)
        if not code or "\t" in text or SKIP_OTHER.search(code):
            continue
        if SKIP_KEYWORD.match(code) and not else_if:
            continue
        if code.endswith(";") and not ASSIGNMENT.search(code):
            continue
        result.append((number, text))
    return result


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def regions(code):
    """Parts of a line that a mutation may touch: a condition or a right-hand side."""
    found = []
    for match in re.finditer(r"\bif\s*\(", code):
        end = matching_paren(code, match.end() - 1)
        if end is not None:
            found.append((match.end(), end))
    if found:
        return found
    assignment = re.search(r"(?<![<>=!])(<=|=)(?!=)", code)
    if assignment and not code.lstrip().startswith(("if", "else", "end")):
        return [(assignment.end(), len(code))]
    return [(0, len(code))]


def lhs_name(code):
    match = re.match(r"^\s*(?:assign\s+)?(?:[\w']+\s*:\s*)?([\w.\[\]:+\-\s]+?)\s*(?<![<>=!])(<=|=)(?!=)",
                     code)
    return match.group(1) if match else ""


def kind_of(code, unit):
    """Conditions, state, counters and enables are control, the rest is data."""
    if re.search(r"\bif\s*\(", code):
        return "control"
    if any(CONDITION.search(code[start:end].replace("<=", "<"))
           for start, end in regions(code)):
        return "control"
    name = lhs_name(code)
    if DATA_NAME.search(name):
        return "data"
    if CONTROL_NAME.search(name):
        return "control"
    return "control" if unit in CONTROL_UNITS else "data"


def sites(code, pattern, replacement):
    """Every way to apply a regex replacement once inside the mutable regions."""
    out = []
    for start, end in regions(code):
        for match in re.finditer(pattern, code[start:end]):
            begin, finish = start + match.start(), start + match.end()
            new = replacement(match) if callable(replacement) else replacement
            out.append(code[:begin] + new + code[finish:])
    return out


def invert_condition(code):
    out = []
    for match in re.finditer(r"\bif\s*\(", code):
        end = matching_paren(code, match.end() - 1)
        if end is not None:
            inner = code[match.end():end]
            out.append(code[:match.end()] + "!(" + inner + ")" + code[end:])
    return out


def swap_equality(code):
    return sites(code, r"(?<![=!<>])(==|!=)(?!=)",
                 lambda m: "!=" if m.group(1) == "==" else "==")


def swap_relational(code):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return sites(code, r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", lambda m: swap[m.group(1)])


def constant_off_by_one(code):
    def sized(match):
        width, base, digits = int(match.group(1)), match.group(2).lower(), match.group(3)
        radix = {"d": 10, "h": 16, "b": 2, "o": 8}[base]
        value = int(digits.replace("_", ""), radix)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        text = {"d": str(value), "h": f"{value:X}", "b": f"{value:b}", "o": f"{value:o}"}[base]
        return f"{width}'{match.group(2)}{text}"

    out = sites(code, r"\b(\d+)'([bdhoBDHO])([0-9a-fA-F_]+)\b", sized)
    out += sites(code, r"(?<![\w'])(\d+)(?![\w'])", lambda m: str(int(m.group(1)) + 1))
    return out


def and_or_swap(code):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return sites(code, r"(?<=\s)(&&|\|\||&|\|)(?=\s)", lambda m: swap[m.group(1)])


def drop_term(code):
    return sites(code, r"\s+(?:\^|&&|\|\||&|\||\+|-)\s+" + SIMPLE_OPERAND, "")


def drop_negation(code):
    return sites(code, r"(?<![\w)\]'])[!~](?![=^&|])", "")


def swap_increment(code):
    return sites(code, r"(?<=\s)([+-])(?=\s)", lambda m: "-" if m.group(1) == "+" else "+")


ZERO = re.compile(r"^('0|0|\d*'[bdhoBDHO]0+)$")
ONE = re.compile(r"^('1|1|1'[bB]1|1'[dDhHoO]1)$")


def stuck(value):
    same = ZERO if value == "'0" else ONE

    def operator(code):
        match = re.search(r"(?<![<>=!])(<=|=)(?!=)\s*(.+);\s*$", code)
        if not match or code.lstrip().startswith(("if", "else", "for")):
            return []
        if same.match(match.group(2).strip().replace("_", "")):
            return []
        return [code[:match.start(2)] + value + ";"]
    return operator


OPERATORS = {
    "invert_condition": invert_condition,
    "swap_equality": swap_equality,
    "swap_relational": swap_relational,
    "constant_off_by_one": constant_off_by_one,
    "and_or_swap": and_or_swap,
    "drop_term": drop_term,
    "drop_negation": drop_negation,
    "swap_increment": swap_increment,
    "stuck_at_0": stuck("'0"),
    "stuck_at_1": stuck("'1"),
}


def shuffled(items, count=None):
    """Order a list with shuf, so that the draw is shuf's own."""
    if not items:
        return []
    command = ["shuf"] + (["-n", str(count)] if count else [])
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    output = subprocess.run(command, input=text, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in output.stdout.split()]


def mutate(text, operator):
    """All mutated versions of a source line for one operator."""
    indent = text[:len(text) - len(text.lstrip())]
    code, comment = split_comment(text.strip())
    out = []
    for new in OPERATORS[operator](code):
        if new != code:
            out.append(indent + new + (" " + comment if comment else ""))
    return out


def build_list(root, path):
    for filelist in sorted((root / "rtl").glob("*.f")):
        entries = run_tests.read_filelist(filelist, root)
        if (root / path) in entries:
            return filelist
    return None


def builds(root, path, number, new_text, strict=False):
    """Verilator lint of the build that holds the file, with the mutated line. A new row
    must pass the -Wall lint of make lint, because some unit tests build with -Wall."""
    filelist = build_list(root, path)
    if filelist is None:
        return False, f"{path} is in no rtl/*.f"
    lines = (root / path).read_text(encoding="utf-8").splitlines()
    lines[number - 1] = new_text
    with tempfile.TemporaryDirectory(prefix="lb_mutant_") as scratch:
        mutated = Path(scratch) / Path(path).name
        mutated.write_text("\n".join(lines) + "\n", encoding="utf-8")
        entries = [mutated if entry == root / path else entry
                   for entry in run_tests.read_filelist(filelist, root)]
        waivers = ["-Wall", str(root / "rtl" / "lb_lint.vlt")] if strict else []
        command = ["verilator", "--lint-only", *waivers, "--top-module", filelist.stem,
                   *[str(entry) for entry in entries]]
        try:
            process = subprocess.run(command, cwd=root, capture_output=True, text=True,
                                     timeout=LINT_TIMEOUT)
        except subprocess.TimeoutExpired:
            return False, "lint timed out"
    return process.returncode == 0, process.stdout + process.stderr


def locate(root, row, rows=()):
    """Line of the row's old text nearest to where the row is expected, so that an edit
    elsewhere in the file moves the row instead of dropping it. A text that occurs more
    than once is expected to have moved like the nearest row of its file with a unique text.
    Runs of white space compare equal, because the formatter realigns a line when a
    neighbouring declaration changes."""
    path = root / row.file
    if not path.is_file():
        return None
    lines = [" ".join(text.split()) for text in path.read_text(encoding="utf-8").splitlines()]

    def found(old):
        return [index + 1 for index, text in enumerate(lines) if text == " ".join(old.split())]

    shift = 0
    if len(found(row.old)) > 1:
        anchors = [(abs(other.line - row.line), found(other.old)[0] - other.line)
                   for other in rows if other.file == row.file and len(found(other.old)) == 1]
        shift = min(anchors, default=(0, 0))[1]
    return min(found(row.old), key=lambda number: abs(number - row.line - shift), default=None)


def apply(root, row, number):
    path = root / row.file
    lines = path.read_text(encoding="utf-8").splitlines()
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row.new
    path.write_text("\n".join(lines) + "\n", encoding="utf-8")


def draw(root, count):
    rows = read_table(root) or []
    kept = []
    for row in rows:
        number = locate(root, row, rows)
        if number is None:
            print(f"drop {row.id}: its old text is gone from {row.file}")
            continue
        text = (root / row.file).read_text(encoding="utf-8").splitlines()[number - 1]
        ok, _ = builds(root, row.file, number,
                       text[:len(text) - len(text.lstrip())] + row.new)
        if not ok:
            print(f"drop {row.id}: it does not build")
            continue
        row.line = number
        kept.append(row)

    taken = {(row.file, row.line) for row in kept}
    used = {int(row.id[1:]) for row in kept if row.id[1:].isdigit()}
    used |= {int(row.id[1:]) for row in rows if row.id[1:].isdigit()}
    next_id = max(used, default=0) + 1
    added = []
    for block in BLOCKS:
        next_id = draw_block(root, count, block, kept, taken, next_id, added)
    write_table(root, kept + added)
    print(f"{len(kept)} rows kept, {len(added)} added, {len(rows) - len(kept)} dropped")
    return 0


def draw_block(root, count, block, kept, taken, next_id, added):
    """Add rows of one block up to its count, half of them control, from next_id on. Rows
    named r are reported faults, which the draw neither counts nor replaces."""
    own = [row for row in kept if block_of(row.file) == block and row.id.startswith("m")]
    quota = {"control": count // 2 - sum(row.kind == "control" for row in own),
             "data": count - count // 2 - sum(row.kind == "data" for row in own)}
    if quota["control"] <= 0 and quota["data"] <= 0:
        return next_id

    pool = []
    for path in unit_files(root):
        if block_of(path) != block:
            continue
        for number, text in candidate_lines(root, path):
            if (str(path), number) not in taken:
                pool.append((str(path), number, text))
    for path, number, text in shuffled(pool):
        if quota["control"] <= 0 and quota["data"] <= 0:
            break
        kind = kind_of(split_comment(text.strip())[0], unit_of(path))
        if quota[kind] <= 0:
            continue
        # A stuck value fits almost every line, so it is taken only where no
        # other operator applies
        applicable = [name for name in OPERATORS if mutate(text, name)]
        logic = [name for name in applicable if not name.startswith("stuck")]
        stuck_values = [name for name in applicable if name.startswith("stuck")]
        for operator in shuffled(logic) + shuffled(stuck_values):
            new_text = shuffled(mutate(text, operator), 1)[0]
            ok, _ = builds(root, path, number, new_text, strict=True)
            if not ok:
                continue
            row = Row(f"m{next_id:02d}", unit_of(path), path, number, kind, operator,
                      text.strip(), new_text.strip(),
                      UNIT_TESTS.get(unit_of(path), unit_of(path)))
            next_id += 1
            quota[kind] -= 1
            added.append(row)
            print(f"add  {row.id}: {row.file}:{row.line} {row.kind} {row.operator}")
            break
    if quota["control"] > 0 or quota["data"] > 0:
        drawn = count - max(quota["control"], 0) - max(quota["data"], 0)
        print(f"only {drawn} of {count} rows of {block} could be drawn")
    return next_id


def copy_tree(root, destination):
    if destination.exists():
        shutil.rmtree(destination)

    def ignore(folder, names):
        if Path(folder).resolve() == root:
            return [name for name in names if name in ("build", ".git")]
        return [name for name in names if name == "__pycache__"]

    shutil.copytree(root, destination, ignore=ignore, symlinks=True)


def prove(tree, config, log):
    """eqy in the mutated copy, against the clean copy next to it, and its CPU seconds."""
    command = ["eqy", "-f", "-d", "build/eqy", "-j", str(run_tests.BUILD_JOBS), config]
    if not shutil.which("eqy"):
        log.write_text("eqy not found\n", encoding="utf-8")
        return "unproved", "eqy not found", 0.0
    code, timed_out, _, cpu = run_tests.run_command(command, tree, None, EQY_TIMEOUT, log)
    if timed_out:
        return "unproved", f"eqy timed out after {EQY_TIMEOUT} s", cpu
    if code == 0 and "DONE (PASS" in log.read_text(encoding="utf-8", errors="replace"):
        return "equivalent", config, cpu
    return "unproved", f"eqy did not prove {config}", cpu


def run(root, jobs, ids, keep):
    rows = read_table(root)
    notes = read_notes(root)
    units = joined_units(root)
    if rows is None:
        if units:
            print(f"no {TABLE}, but units {' '.join(sorted(units))} have joined")
            print("0 passed, 1 failed")
            return 1
        print("no unit has joined the mutant run")
        print("0 passed, 0 failed")
        return 0
    rows = [row for row in rows if row.unit in units and (not ids or row.id in ids)]
    tests = {test.name: test for test in run_tests.parse_list(root / "dv" / "tests.list")}
    out = root / "build" / "mutants"
    out.mkdir(parents=True, exist_ok=True)
    python = run_tests.default_python(root)
    cache = root / "build" / "ccache"
    # One mutant per core. Much of a mutant's time goes to single-threaded steps (the lint,
    # Verilator's own pass, the link and the simulation), so a second mutant uses the core
    # that the compilers of the first leave idle.
    workers = max(1, jobs)

    # A mutant run needs only the verdict, so the base and every mutant build without
    # coverage instrumentation
    # Every catching test must pass on the unmutated tree first
    needed = sorted({row.test for row in rows if row.test in tests and row.id not in notes})
    base = out / "base"
    baseline = {}
    copy_tree(root, base)
    if needed:
        runner = run_tests.Runner(base, base / "build" / "tests", jobs, python, cache,
                                  coverage=False)
        for result in runner.run_all([tests[name] for name in needed], lambda result: None):
            baseline[result.name] = result.status
            print(f"base     {result.name:<16} {result.status} ({result.seconds:.0f} s,"
                  f" {result.cpu:.0f} s CPU)",
                  flush=True)

    def one(row):
        """Outcome of a mutant, its reason and the CPU seconds of its build and run."""
        fate, config, reason = notes.get(row.id, (None, None, None))
        if fate == "waived":
            return row, "waived", reason, 0.0
        if fate is None and row.test not in tests:
            return row, "error", f"no test {row.test} in dv/tests.list", 0.0
        if fate is None and baseline.get(row.test) != "PASS":
            return row, "error", f"test {row.test} fails without the mutant", 0.0
        number = locate(root, row, rows)
        if number is None:
            return row, "gone", f"OLD TEXT GONE from {row.file}, the next draw drops this row", 0.0
        if number != row.line:
            print(f"moved     {row.id} {row.file}:{row.line} is now line {number}", flush=True)
        text = (root / row.file).read_text(encoding="utf-8").splitlines()[number - 1]
        ok, _ = builds(root, row.file, number, text[:len(text) - len(text.lstrip())] + row.new)
        if not ok:
            return row, "no-build", "lint of the mutated build fails", 0.0
        tree = out / row.id
        copy_tree(root, tree)
        apply(tree, row, number)
        if fate == "equivalent":
            status, reason, cpu = prove(tree, config, out / f"{row.id}.log")
            if not keep:
                shutil.rmtree(tree, ignore_errors=True)
            return row, status, reason, cpu
        runner = run_tests.Runner(tree, tree / "build" / "tests", run_tests.BUILD_JOBS, python,
                                  cache, coverage=False)
        result = runner.run(tests[row.test])
        log = out / f"{row.id}.log"
        shutil.copyfile(result.log, log)
        if str(root / "rtl") in log.read_text(encoding="utf-8", errors="replace"):
            status, reason = "error", "the test read the original tree"
        elif result.status == "FAIL":
            status, reason = "killed", result.reason
        elif result.status == "PASS":
            status, reason = "survived", ""
        elif result.status == "NOBUILD":
            status, reason = "no-build", "build error"
        else:
            status, reason = result.status.lower(), result.reason
        if not keep:
            shutil.rmtree(tree, ignore_errors=True)
        return row, status, reason, result.cpu

    def timed(row):
        start = time.monotonic()
        return (*one(row), time.monotonic() - start)

    # The eqy proofs and the tests with the longest time-outs start first, so that no long
    # mutant is left to run alone at the end
    def expected(row):
        fate = notes.get(row.id, (None,))[0]
        return (fate != "equivalent", -(tests[row.test].timeout if row.test in tests else 0))

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        for row, status, reason, cpu, seconds in pool.map(timed, sorted(rows, key=expected)):
            results.append((row, status, reason))
            print(f"{status:<10} {row.id} {row.unit:<6} {row.file}:{row.line} {row.operator}"
                  f" ({row.test}, {seconds:.0f} s, {cpu:.0f} s CPU)"
                  f"{'  ' + reason if reason and status != 'killed' else ''}", flush=True)

    with open(out / "results.tsv", "w", encoding="utf-8") as handle:
        handle.write("id\tunit\tstatus\treason\n")
        for row, status, reason in results:
            handle.write(f"{row.id}\t{row.unit}\t{status}\t{reason}\n")
    passed = sum(status in ("killed", "equivalent") for _, status, _ in results)
    waived = [(row.id, reason) for row, status, reason in results if status == "waived"]
    failed = len(results) - passed - len(waived)
    for name, reason in waived:
        print(f"waived, not counted: {name} ({reason})")
    for row, status, reason in results:
        if status == "gone":
            print(f"GONE: the old text of {row.id} is no longer in {row.file}; run make "
                  "mutants-draw to drop the row and draw its replacement")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=ROOT)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="drop rows that are gone or do not build, "
                                              "then add rows up to the count")
    draw_parser.add_argument("--count", type=int, default=COUNT)
    run_parser = sub.add_parser("run", help="run the mutants of the joined units")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=run_tests.cores())
    run_parser.add_argument("--keep", action="store_true", help="keep each mutant's tree")
    args = parser.parse_args()
    root = args.root.resolve()
    if args.command == "draw":
        return draw(root, args.count)
    return run(root, args.jobs, set(args.ids), args.keep)


if __name__ == "__main__":
    sys.exit(main())
