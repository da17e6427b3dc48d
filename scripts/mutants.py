#!/usr/bin/env python3
"""Draw and run the deliberate one-line RTL faults of a mutant table (dv/mutants.tsv)."""

import argparse
import concurrent.futures
import dataclasses
import functools
import hashlib
import importlib.util
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "ci", "waiver"]

HEADER = """# Deliberate test bugs. Every row is a one-line fault that is applied to a copy of the RTL
# and run against the named test, which must fail. The product RTL never contains them.
# Top-level rows share one copy and one build per size, each fault switched on by its row
# number at run time (+NVR_MUTANT=17 for M17).
# Lines were drawn with shuf (scripts/mutants.py draw) and the fault picked from the fixed
# operator list of that script. Rows are only added. A row leaves only when it does not build
# or its line is gone. Columns are tab separated. Every row runs in CI and says ci=yes.
# Draws skip reset branches, whose faults only change reset values.
# A waiver gives its reason; at most two rows are waived.
# An equiv: row is proved equivalent by eqy.
"""

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r" >= ", " > "),
    ("gt-to-ge", r"(?<![>=-]) > (?!=)", " >= "),
    ("lt-to-le", r"(?<![<]) < (?![<=])", " <= "),
    ("add-to-sub", r"(?<![+]) \+ (?![+])", " - "),
    ("sub-to-add", r"(?<![-]) - (?![-])", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[a-zA-Z_(])", ""),
    ("drop-invert", r"~(?=[a-zA-Z_(])", ""),
    ("bitand-to-or", r"(?<![&]) & (?![&])", " | "),
    ("bitor-to-and", r"(?<![|]) \| (?![|])", " & "),
    ("ashr-to-shr", r">>>", ">>"),
    ("rhs-to-zero", r"(?<=<= )[^;]+(?=;)", "'0"),
]

CONTROL_WORDS = re.compile(
    r"\bif\b|\bcase\b|==|!=|&&|\|\||state|valid|pending|enable|_en\b|1'b|busy|done|start|clear"
)
SKIP_LINE = re.compile(
    r"^\s*(//|`|import|module|endmodule|input|output|logic|localparam|parameter|typedef|"
    r"function|endfunction|genvar|assert|assume|cover|property|endproperty|\)|\(|end\b|begin\b|"
    r"else\s*begin\s*$|default:\s*;)"
)


# Regulator proofs run at the rail count of each build and four phases
BUILD_PARAMS = {
    "large": "-GNUM_RAILS=2 -GNUM_PHASES=4",
    "small": "-GNUM_RAILS=1 -GNUM_PHASES=4",
}

# Only the sby strategy, because eqy's sat strategy passed a register whose reset value differs.
# Tables that synthesis turns into ROMs are mapped to logic, which the sby strategy needs. Names of
# nets that only alias others (a slice or a zero-extended register) are purged, because as match
# points they hide from a partition how the nets it reads relate.
EQY_CONFIG = """[gold]
{gold}

[gate]
{gate}

{sections}[strategy sby]
use sby
depth {depth}
engine {engine}
"""
EQY_DEPTH = 10
EQY_JOBS = 2


@dataclasses.dataclass(frozen=True)
class EqySettings:
    gate_read: str = ""
    unmatched: tuple = ()
    group: str = ""
    engine: str = "smtbmc yices"


# Rows whose proof needs more than the plain name-matched partitions, by file and row id.
# An out-of-range generate index is an error in slang, so the gate of DPC M10 and M13 is read with
# that error as a warning, and eqy then shows that the extra driver is dropped. A cut at a matched
# register loses an invariant that the proof needs, so those names stay inside one partition: the
# clamp of floor_r to 1024..65536 for DPC M24, and for regulator M06 and M10 that pulsed_r and
# base_period_r are read only while running_r, which is low after reset. abc pdr finds those
# invariants where smtbmc's induction does not.
EQY_ROWS = {
    ("rtl/nvr_dpc_clock_domain.sv", "M10"): EqySettings(gate_read="-Wno-error=index-oob"),
    ("rtl/nvr_dpc_clock_domain.sv", "M13"): EqySettings(gate_read="-Wno-error=index-oob"),
    ("rtl/nvr_dpc_cap.sv", "M24"): EqySettings(unmatched=("floor_r", "whole_floor", "integrator_low")),
    ("rtl/nvr_dpwm_phase.sv", "M06"): EqySettings(
        unmatched=("pulsed_r", "pulsed_nxt", "drive", "running_r"), group="low_nxt|o_running", engine="abc pdr"),
    ("rtl/nvr_dpwm_phase.sv", "M10"): EqySettings(
        unmatched=("base_period_r", "base_period_nxt", "running_r", "running_nxt", "start_first", "start_now"),
        group="frozen|o_settled|o_running", engine="abc pdr"),
}


def eqy_sections(settings):
    """The [match] and [collect] sections of a row's settings."""
    text = ""
    if settings.unmatched:
        text += "[match *]\n" + "".join(f"{side}-nomatch {name}\n" for name in settings.unmatched
                                        for side in ("gold", "gate")) + "\n"
    if settings.group:
        text += f"[collect *]\ngroup /({settings.group})/\n\n"
    return text


@dataclasses.dataclass(frozen=True)
class Design:
    filelist: str
    params: str
    ties: tuple = ()


# Designs by file list, with the Makefile variables of their builds. The DPC proofs take the
# shipped builds. A one-rail regulator holds the phase-to-rail map at zero, which the nvr_ctrl
# proof and its own assertion show, so its proofs tie that input there.
DESIGNS = (
    Design("rtl/nvr_dpc.f", "DPC_PARAMS_"),
    Design("rtl/nvr.f", "", (("small", "i_phase_rail"),)),
)


@dataclasses.dataclass(frozen=True)
class Bench:
    runner: str
    programs: str
    binary: str
    mismatch: str
    build_options: tuple = ()


# Top-level testbenches by the prefix of a row's test. Every runner has TESTS, build and run_one
# as dv/run_top.py has them, and the DPC's build also takes its design sources.
BENCHES = {
    "top": Bench("dv/run_top.py", "dv/tests", "nvr_tb", r"MISMATCH"),
    "dpc": Bench("dv/dpc/run_dpc.py", "dv/dpc/tests", "nvr_dpc_tb", r"^cycle \d+ .*: expected .*, seen ",
                 (("design", None),)),
}

TOP_TEST = "{python} {runner} {build} --build {size} -j 2 --cxx-opt={cxx_opt} {name}"
UNIT_TEST = "bash dv/unit/run_units.sh {build} {name}"
UNIT_TESTS = {"dpc_clock": "bash dv/dpc/unit/run_clock.sh {build}"}
UNIT_RESULT = re.compile(r"^([0-9]+) passed, ([0-9]+) failed", re.MULTILINE)


def unit_command(name, build):
    return UNIT_TESTS.get(name, UNIT_TEST).format(build=build, name=name)


def read_table(path):
    rows = []
    for text in path.read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(path, rows):
    """Rows under the table's own header, or under HEADER for a new table."""
    header = HEADER.rstrip("\n").splitlines()
    if path.exists():
        header = [text for text in path.read_text().splitlines() if text.startswith("#")] or header
    lines = header + ["\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(row[column] for column in COLUMNS))
    path.write_text("\n".join(lines) + "\n")


def logic_lines(file_path):
    """Line numbers of synthesizable statements, outside assertion blocks."""
    result = []
    in_checks = False
    reset_indent = None
    for number, text in enumerate(file_path.read_text().splitlines(), start=1):
        stripped = text.strip()
        indent = len(text) - len(text.lstrip())
        # Reset branches only give reset-value faults, which are mostly unobservable
        if reset_indent is not None:
            if indent == reset_indent and stripped.startswith("end"):
                reset_indent = None
            continue
        if re.match(r"if \(!i_rst_n\)", stripped):
            reset_indent = indent
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if in_checks:
            if stripped.startswith("`endif"):
                in_checks = False
            continue
        if not stripped or SKIP_LINE.match(text):
            continue
        if mutate(text, random.Random(0))[0]:
            result.append(number)
    return result


def mutate(text, rng):
    """First operator of the fixed list that changes the line, at a random one of its matches."""
    code = text.split("//", 1)[0]
    for name, pattern, replacement in OPERATORS:
        matches = [match for match in re.finditer(pattern, code)]
        rng.shuffle(matches)
        for match in matches:
            new = text[: match.start()] + replacement + text[match.end():]
            if new != text:
                return name, new
    return None, text


def seed_stream(seed, path):
    data = b""
    block = seed.encode()
    while len(data) < 1 << 16:
        block = hashlib.sha256(block).digest()
        data += block
    path.write_bytes(data)


def shuf_pick(candidates, count, seed, scratch):
    source = scratch / f"seed-{hashlib.sha256(seed.encode()).hexdigest()[:12]}"
    seed_stream(seed, source)
    text = "\n".join(candidates) + "\n"
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=text,
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    return picked


def draw(args):
    table = Path(args.table)
    rows = read_table(table) if table.exists() else []
    used = {(row["file"], row["line"]) for row in rows}
    scratch = Path(args.out)
    scratch.mkdir(parents=True, exist_ok=True)
    files = sorted(ROOT.glob(f"rtl/nvr_{args.unit}.sv")) + sorted(ROOT.glob(f"rtl/nvr_{args.unit}_*.sv"))
    if not files:
        sys.exit(f"no RTL files for unit {args.unit}")
    pools = {"control": [], "data": []}
    for file_path in files:
        lines = file_path.read_text().splitlines()
        for number in logic_lines(file_path):
            key = (str(file_path.relative_to(ROOT)), str(number))
            if key in used:
                continue
            kind = "control" if CONTROL_WORDS.search(lines[number - 1]) else "data"
            pools[kind].append(f"{key[0]}:{key[1]}")
    rng = random.Random(args.seed)
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for kind, count in (("control", args.control), ("data", args.data)):
        if count > len(pools[kind]):
            sys.exit(f"{args.unit}: only {len(pools[kind])} {kind} lines for {count} draws")
        for pick in shuf_pick(sorted(pools[kind]), count, f"{args.seed}-{args.unit}-{kind}", scratch):
            file_name, number = pick.rsplit(":", 1)
            old = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
            name, new = mutate(old, rng)
            rows.append(
                {
                    "id": f"M{next_id:02d}",
                    "unit": args.unit,
                    "file": file_name,
                    "line": number,
                    "class": kind,
                    "operator": name,
                    "old": old.strip(),
                    "new": new.strip(),
                    "test": args.test,
                    "ci": "yes",
                    "waiver": "",
                }
            )
            next_id += 1
    write_table(table, rows)


def locate(row, lines):
    """Index of the row's line. Edits above it may have moved it, so we take the nearest copy."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not found:
        return None
    return min(found, key=lambda index: abs(index - number))


def apply_mutant(row, tree):
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return index + 1


def copy_tree(source, target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(source, target, ignore=shutil.ignore_patterns(".git", "build", "__pycache__"))


def top_size(source, kind, name):
    """Large unless the test runs only on the small build. Every mutated line is live in the
    large build except code for a one-rail build, and those rows carry an equivalence proof."""
    if kind not in BENCHES:
        return None
    for test in load_runner(source, kind).TESTS:
        if test.name == name:
            return "large" if "large" in test.builds else "small"
    return None


def module_parameters(source_text, module):
    header = source_text.split(f"module {module}", 1)[1].split(")", 1)[0]
    return re.findall(r"parameter\s+int\s+(\w+)", header)


def design_of(source, file_name):
    """The design whose file list holds the file, its sources and its builds."""
    for design in DESIGNS:
        files = (source / design.filelist).read_text().split()
        if file_name not in files:
            continue
        builds = BUILD_PARAMS
        if design.params:
            makefile = (source / "Makefile").read_text()
            builds = dict(re.findall(rf"^{design.params}(\w+)\s*:?=\s*(.*)$", makefile, re.MULTILINE))
        return design, files, builds
    return None, [], {}


def eqy_equiv(row, tree, source, module, work, timeout):
    """eqy proof of the mutated module against the product, once for every distinct set of build
    parameters that the module takes. Returns the builds and, unless every one was proved, why."""
    product = (source / row["file"]).read_text()
    if (tree / row["file"]).read_text() == product:
        return "", "the mutated copy does not differ from the product"
    if not re.search(rf"^module {module}\b", product, re.MULTILINE):
        return "", f"{row['file']} holds no module {module}"
    design, files, builds = design_of(source, row["file"])
    if design is None or not builds:
        return "", f"{row['file']} is in no file list with builds"
    header = product.split(f"module {module}", 1)[1].split(");", 1)[0]
    parameters = module_parameters(product, module)

    # Builds that give the module the same parameters share one proof
    runs = {}
    for size, options in builds.items():
        values = dict(re.findall(r"-G(\w+)=(\d+)", options))
        chosen = " ".join(f"-G{name}={values[name]}" for name in parameters if name in values)
        ties = tuple(port for tied, port in design.ties if tied == size and re.search(rf"\b{port}\b", header))
        runs.setdefault((chosen, ties), []).append(size)

    settings = EQY_ROWS.get((row["file"], row["id"]), EqySettings())
    for (chosen, ties), sizes in runs.items():
        label = "+".join(sizes)
        folder = work / label
        folder.mkdir(parents=True, exist_ok=True)
        scripts = {}
        for side, root in (("gold", source), ("gate", tree)):
            relaxed = f" {settings.gate_read}" if side == "gate" and settings.gate_read else ""
            script = [f"read_slang -DSYNTHESIS{relaxed} {chosen} --top {module} "
                      + " ".join(str(root / name) for name in files),
                      f"prep -top {module}", "memory_map", "opt_clean -purge"]
            for port in ties:
                script += [f"delete -port {module}/{port}", f"cd {module}", f"connect -set {port} 0", "cd"]
            scripts[side] = "\n".join(script)
        config = folder / f"{module}.eqy"
        config.write_text(EQY_CONFIG.format(depth=EQY_DEPTH, sections=eqy_sections(settings),
                                            engine=settings.engine, **scripts))
        code, output, elapsed = run_command(f"eqy -k -j {EQY_JOBS} -f -d {folder / 'eqy'} {config}", folder, timeout)
        (folder / "eqy.log").write_text(output)
        reason = eqy_verdict(code, output, elapsed, folder / "eqy")
        if reason:
            return label, f"{label}: {reason}"
    return "+".join(size for sizes in runs.values() for size in sizes), None


def eqy_verdict(code, output, elapsed, workdir):
    """None when eqy matched partitions and proved every one, else what it and the readers said. A
    proof needs a nonzero count so that a design that was not read can never pass."""
    if code is None:
        return f"eqy timed out after {elapsed:.0f} s"
    listing = workdir / "partition.list"
    partitions = len(listing.read_text().splitlines()) if listing.exists() else 0
    proved = len(re.findall(r"Successfully proved equivalence of partition ", output))
    if code == 0 and partitions and proved == partitions and "DONE (PASS" in output:
        return None
    said = [text for text in output.splitlines() if re.search(r"Could not prove|ERROR|Error|DONE", text)]
    for side in ("gold", "gate"):
        log = workdir / f"{side}.log"
        if log.exists():
            said += [f"{side}: {text.strip()}" for text in log.read_text(errors="replace").splitlines()
                     if re.search(r"error:", text)]
    return f"eqy proved {proved} of {partitions} partitions (exit {code})\n" + "\n".join(said[-8:])


def run_command(command, cwd, timeout):
    """Exit code (None after a time-out), output and wall time. A time-out ends the whole process
    group, because the compiler and simulator run as children of a shell."""
    start = time.monotonic()
    process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, "", time.monotonic() - start
    return process.returncode, output, time.monotonic() - start


# Gated copy

# Operators whose old and new text have the same width and signedness, so a ternary between the two
# yields exactly the operand it selects. Dropping a logical not changes the width and sign, so that
# operator is gated only in an if condition.
SAME_TYPE = {"eq-to-ne", "ne-to-eq", "and-to-or", "or-to-and", "ge-to-gt", "gt-to-ge", "lt-to-le", "add-to-sub",
             "sub-to-add", "one-to-zero", "zero-to-one", "drop-invert", "bitand-to-or", "bitor-to-and",
             "ashr-to-shr"}
KEYWORD = re.compile(r"^(if|else|for|case|casez|unique|priority|assign|return|begin|end|assert|assume|cover)\b")
TARGET = r"\w+(?:\[[^\]]*\]|\.\w+)*"
STATEMENT = re.compile(rf"^({TARGET})\s*(<=|=)\s*([^;]+);$")
CONDITION = re.compile(r"^((?:end else )?if) \((.*)\) begin$")
ASSIGN = re.compile(rf"^assign\s+({TARGET})\s*=\s*([^;]+);$")
SELECTOR = "  int nvr_mutant;\n"
SELECTOR_READ = '  initial if (!$value$plusargs("NVR_MUTANT=%d", nvr_mutant)) nvr_mutant = 0;\n'


def balanced(text):
    depth = 0
    for character in text:
        depth += {"(": 1, ")": -1}.get(character, 0)
        if depth < 0:
            return False
    return depth == 0


def groups(text):
    """Parenthesized groups of a line as (start, end) with end on the closing parenthesis."""
    stack, found = [], []
    for index, character in enumerate(text):
        if character == "(":
            stack.append(index)
        elif character == ")" and stack:
            found.append((stack.pop(), index))
    return found


def top_level_comma(text):
    depth = 0
    for character in text:
        depth += {"(": 1, ")": -1, "{": 1, "}": -1, "[": 1, "]": -1}.get(character, 0)
        if character == "," and depth == 0:
            return True
    return False


def gate(row, number):
    """The row's line with its fault behind the selector, or None with the reason it cannot be."""
    old, new = row["old"], row["new"]
    check = f"(nvr_mutant == {number})"

    # A selector in a loop header or a generate condition would not elaborate
    if re.match(r"for\b", old) or re.search(r"\bbegin\s*:", old):
        return None, "loop header or generate block"

    # Whole statement
    if not KEYWORD.match(old):
        old_statement, new_statement = STATEMENT.match(old), STATEMENT.match(new)
        if old_statement and new_statement and old_statement.group(1) == new_statement.group(1):
            return f"if {check} {new} else {old}", None

    # Condition of an if
    old_condition, new_condition = CONDITION.match(old), CONDITION.match(new)
    if old_condition and new_condition and old_condition.group(1) == new_condition.group(1):
        if balanced(old_condition.group(2)) and balanced(new_condition.group(2)):
            return (f"{old_condition.group(1)} ({check} ? ({new_condition.group(2)}) : "
                    f"({old_condition.group(2)})) begin"), None

    if row["operator"] not in SAME_TYPE:
        return None, f"operator {row['operator']} outside an if condition"

    # Smallest parenthesized group around the change that is an operand, not a call or a cast
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    shift = len(new) - len(old)
    for start, end in sorted(groups(old), key=lambda span: span[1] - span[0]):
        if start >= prefix or end < len(old) - suffix:
            continue
        if start > 0 and re.match(r"[\w'$#]", old[start - 1]):
            continue
        old_group, new_group = old[start:end + 1], new[start:end + 1 + shift]
        if top_level_comma(old_group[1:-1]) or not balanced(new_group) or not new_group.startswith("("):
            continue
        return f"{old[:start]}({check} ? {new_group} : {old_group}){old[end + 1:]}", None

    # Whole right-hand side of a continuous assignment
    old_assign, new_assign = ASSIGN.match(old), ASSIGN.match(new)
    if old_assign and new_assign and old_assign.group(1) == new_assign.group(1):
        return f"assign {old_assign.group(1)} = {check} ? ({new_assign.group(2)}) : ({old_assign.group(2)});", None
    return None, "no statement, if condition or parenthesized group to switch"


def add_selector(path):
    """Declare and read the selector right after the module's port list."""
    lines = path.read_text().splitlines(keepends=True)
    for index, text in enumerate(lines):
        if text.rstrip() == ");":
            lines[index + 1:index + 1] = [SELECTOR, SELECTOR_READ]
            path.write_text("".join(lines))
            return True
    return False


PROGRAM = re.compile(r"^`NVR_(?:DPC_)?TEST\((\w+)\)\s*$")


def keep_programs(tree, kind, benches):
    """Remove from a copy every test program that none of its runs selects. The test programs are
    nearly all of the testbench C++, and a test runs the same code with the others gone."""
    kept = set()
    for path in sorted((tree / BENCHES[kind].programs).glob("*.svh")):
        lines = path.read_text().splitlines(keepends=True)
        remaining = []
        for text in lines:
            match = PROGRAM.match(text.strip())
            if match and match.group(1) not in benches:
                continue
            if match:
                kept.add(match.group(1))
            remaining.append(text)
        if len(remaining) != len(lines):
            path.write_text("".join(remaining))
    missing = sorted(set(benches) - kept)
    if missing:
        raise RuntimeError("no test program for " + ", ".join(missing))


def gated_tree(rows, tree):
    """Every gateable top-level row in one copy. Returns the rows gated, with their lines, and the
    rows that need a copy of their own, with the reason."""
    gated, alone, files = {}, {}, set()
    original, used = {}, set()
    for row in rows:
        number = int(row["id"][1:])
        target = tree / row["file"]
        # Lines are found in the unmodified text, as for a copy of one row
        if target not in original:
            original[target] = target.read_text().splitlines(keepends=True)
        index = locate(row, original[target])
        if index is None:
            alone[row["id"]] = "line not found"
            continue
        if (target, index) in used:
            alone[row["id"]] = "line shared with another row"
            continue
        text, reason = gate(row, number)
        if text is None:
            alone[row["id"]] = reason
            continue
        used.add((target, index))
        lines = target.read_text().splitlines(keepends=True)
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + text + "\n"
        target.write_text("".join(lines))
        gated[row["id"]] = index + 1
        files.add(target)
    for path in files:
        if not add_selector(path):
            raise RuntimeError(f"no port list end in {path}")
    return gated, alone


# Top-level builds and runs through the tree's own runner

@functools.lru_cache(maxsize=None)
def load_runner(tree, kind):
    name = f"{kind}_runner_{abs(hash(str(tree)))}"
    spec = importlib.util.spec_from_file_location(name, tree / BENCHES[kind].runner)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def compile_bench(args):
    runner = load_runner(Path(args.tree).resolve(), args.bench)
    options = dict(BENCHES[args.bench].build_options)
    binary = runner.build(Path(args.out).resolve(), args.size, args.jobs, args.cxx_opt, **options)
    return 0 if binary else 1


def simulate(args):
    runner = load_runner(Path(args.tree).resolve(), args.bench)
    tests = [test for test in runner.TESTS if test.name == args.test and args.size in test.builds]
    if not tests:
        print(f"no test {args.test} in the {args.size} build")
        return 1
    test = dataclasses.replace(tests[0], plusargs=tests[0].plusargs + [f"+NVR_MUTANT={args.mutant}"], known="")
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    tag, passed, notes = runner.run_one(Path(args.binary).resolve(), out, args.size, test)[:3]
    print(f"{'PASS' if passed else 'FAIL'} {tag}")
    for note in notes:
        print(f"    {note}")
    return 0


def judge(code, output, run_dir, name, size, kind):
    """Outcome of one gated run. Only a failed check, the cycle watchdog (which fails the test) or
    an assertion is a kill. A crash or a run without a result line is an error."""
    if code is None:
        return "timeout"
    log = run_dir / "runs" / f"{name}.{size}.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    model = run_dir / "runs" / f"{name}.{size}.model.log"
    model_text = model.read_text(errors="replace") if model.exists() else ""
    if code != 0:
        return "error"
    if f"PASS {name}.{size}" in output:
        return "survived"
    if re.search(r"^TEST \S+ FAILED", text, re.MULTILINE) or "Assertion failed" in text:
        return "killed"
    if re.search(r"^TEST \S+ PASSED", text, re.MULTILINE) \
            and re.search(BENCHES[kind].mismatch, model_text, re.MULTILINE) and "Traceback" not in model_text:
        return "killed"
    return "error"


def run_baseline_unit(name, out, timeout):
    """The product tree against a unit bench, so a kill never comes from a test that fails anyway."""
    build = out / "baseline" / f"unit-{name}"
    code, output, elapsed = run_command(unit_command(name, build), out / "source", timeout)
    (out / "baseline" / f"unit-{name}.log").write_text(output)
    result = UNIT_RESULT.findall(output)
    return code == 0 and bool(result) and result[-1][1] == "0", elapsed


def run_one(row, out, timeout, cxx_opt):
    """One mutant on its own copy: status, the line it went to, the build, wall time and the tail."""
    tree = out / row["id"] / "tree"
    copy_tree(out / "source", tree)
    line = apply_mutant(row, tree)
    if line is None:
        return "line-gone", None, "", 0.0, ""
    build = out / row["id"] / "build"
    build.mkdir(parents=True, exist_ok=True)
    kind, name = row["test"].split(":", 1)

    if kind == "equiv":
        start = time.monotonic()
        sizes, reason = eqy_equiv(row, tree, out / "source", name, build, timeout)
        if reason:
            return "not-proved", line, sizes, time.monotonic() - start, reason
        return "equivalent", line, sizes, time.monotonic() - start, ""

    size = "unit" if kind == "unit" else top_size(out / "source", kind, name)
    if size is None:
        return "no-test", line, "", 0.0, f"no test {name}"
    if kind == "unit":
        command = unit_command(name, build)
    else:
        tests = load_runner(out / "source", kind).TESTS
        keep_programs(tree, kind, {test.bench or test.name for test in tests if test.name == name})
        command = TOP_TEST.format(python=sys.executable, runner=BENCHES[kind].runner, build=build, size=size,
                                  cxx_opt=cxx_opt, name=name)
    code, output, elapsed = run_command(command, tree, timeout)
    (out / row["id"] / "run.log").write_text(output)
    if code is None:
        return "timeout", line, size, elapsed, ""
    # A testbench that did not build is no kill
    if "build failed" in output or "vector generation failed" in output:
        return "error", line, size, elapsed, output[-600:]
    if kind == "unit":
        result = UNIT_RESULT.findall(output)
        if not result:
            return "error", line, size, elapsed, output[-600:]
        return ("killed" if result[-1][1] != "0" else "survived"), line, size, elapsed, ""
    if f"FAIL {name}.{size}" in output:
        return "killed", line, size, elapsed, ""
    if f"PASS {name}.{size}" in output:
        return "survived", line, size, elapsed, ""
    return "error", line, size, elapsed, output[-600:]


def guarded(function, *arguments):
    """A crash in the runner is a failed row, never a lost one."""
    try:
        return function(*arguments)
    except Exception as error:  # noqa: BLE001
        return None, f"{type(error).__name__}: {error}"


class Task:
    def __init__(self, priority, cores, function, arguments, done):
        self.priority = priority
        self.cores = cores
        self.function = function
        self.arguments = arguments
        self.done = done


def dispatch(tasks, cores):
    """Start tasks in priority order while their cores are free. A finished task may add tasks."""
    free = cores
    pending = list(tasks)
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=cores) as pool:
        while pending or running:
            pending.sort(key=lambda task: task.priority)
            for task in list(pending):
                need = min(task.cores, cores)
                if need <= free:
                    free -= need
                    pending.remove(task)
                    running[pool.submit(guarded, task.function, *task.arguments)] = (task, need)
            finished, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                task, need = running.pop(future)
                free += need
                pending += task.done(future.result()) or []


def run(args):
    wall = time.monotonic()
    rows = read_table(Path(args.table))
    selected = rows
    problems = []
    if args.only:
        wanted = args.only.split(",")
        problems += [f"{identifier} is not in {args.table}" for identifier in wanted
                     if identifier not in {row["id"] for row in rows}]
        selected = [row for row in rows if row["id"] in wanted]
    else:
        problems += [f"{row['id']} says ci={row['ci']}, and every row must run in CI" for row in rows
                     if row["ci"] != "yes"]
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    if not selected:
        print("no mutant rows selected")
        print("0 passed, 1 failed")
        return 1

    # One snapshot of the tree for the baselines and every copy, because the tree may change
    copy_tree(ROOT, out / "source")

    # Top-level rows share one gated copy, and a build of it per testbench and size
    sizes = {}
    for row in selected:
        kind, name = row["test"].split(":", 1)
        size = top_size(out / "source", kind, name)
        if size:
            sizes[row["id"]] = (kind, size)
    top_rows = [row for row in selected if row["id"] in sizes]
    copy_tree(out / "source", out / "gated" / "tree")
    gated, alone = gated_tree(top_rows, out / "gated" / "tree")

    # Rows on their own copies still take their baselines from the gated build
    for kind in sorted({kind for kind, _ in sizes.values()}):
        names = {row["test"].split(":", 1)[1] for row in top_rows if sizes[row["id"]][0] == kind}
        source_tests = load_runner(out / "source", kind).TESTS
        keep_programs(out / "gated" / "tree", kind,
                      {test.bench or test.name for test in source_tests if test.name in names})
    for identifier, reason in sorted(alone.items()):
        print(f"{identifier} runs on its own copy: {reason}")
    builds = sorted(set(sizes.values()), key=lambda key: (key[1] != "large", key[0]))

    # Memory caps the C++ jobs the same way as for the tests
    share = load_runner(out / "source", "top").build_jobs(args.jobs, len(builds))
    results = {}
    reference = {}
    binaries = {}
    timings = {}
    failed_setup = 0

    def report(identifier, result):
        results[identifier] = result
        print(f"{identifier} {result[0]} after {result[3]:.0f} s", flush=True)

    def gated_run(identifier, key, name, number):
        kind, size = key
        run_dir = out / (identifier if number else f"baseline/{kind}-{size}")
        command = (f"{sys.executable} {ROOT / 'scripts' / 'mutants.py'} simulate --bench {kind} "
                   f"--tree {out / 'gated' / 'tree'} --binary {binaries[key]} --size {size} --test {name} "
                   f"--mutant {number} --out {run_dir}")
        code, output, elapsed = run_command(command, out, args.timeout)
        run_dir.mkdir(parents=True, exist_ok=True)
        (run_dir / f"{name}.run.log").write_text(output)
        return judge(code, output, run_dir, name, size, kind), output, elapsed

    def after_build(key):
        kind, size = key

        def done(result):
            nonlocal failed_setup
            (out / "gated" / f"compile-{kind}-{size}.log").write_text(str(result[1]))
            if result[0] is None or result[0] != 0:
                print(f"build {kind} {size} failed, see {out / 'gated' / 'build' / kind / size / 'build.log'}")
                failed_setup += 1
                for row in top_rows:
                    if sizes[row["id"]] == key and row["id"] in gated:
                        report(row["id"], ("error", gated[row["id"]], size, 0.0, "gated build failed"))
                return []
            timings[f"build {kind} {size}"] = result[2]
            print(f"gated {kind} {size} build after {result[2]:.0f} s", flush=True)
            binaries[key] = out / "gated" / "build" / kind / size / BENCHES[kind].binary
            tasks = []
            names = sorted({row["test"].split(":", 1)[1] for row in top_rows if sizes[row["id"]] == key})
            for name in names:
                tasks.append(Task(1, 1, gated_run, ("baseline", key, name, 0), baseline_done(key, name)))
            for row in top_rows:
                if sizes[row["id"]] == key and row["id"] in gated:
                    name = row["test"].split(":", 1)[1]
                    tasks.append(Task(1, 1, gated_run, (row["id"], key, name, int(row["id"][1:])),
                                      row_done(row, size)))
            return tasks
        return done

    def unless_crashed(label, record):
        def done(result):
            nonlocal failed_setup
            if result[0] is None:
                print(f"baseline {label} crashed: {result[1]}")
                failed_setup += 1
            else:
                record(result)
            return []
        return done

    def baseline_done(key, name):
        kind, size = key

        def record(result):
            status, _, elapsed = result
            reference[(kind, size, name)] = status == "survived"
            timings[f"baseline {kind}:{name} {size}"] = elapsed
            print(f"baseline {kind}:{name} {size} {'pass' if status == 'survived' else 'FAIL'} after {elapsed:.0f} s",
                  flush=True)
        return unless_crashed(f"{kind}:{name} {size}", record)

    def row_done(row, size):
        def done(result):
            if result[0] is None:
                report(row["id"], ("error", gated[row["id"]], size, 0.0, result[1]))
                return []
            status, output, elapsed = result
            report(row["id"], (status, gated[row["id"]], size, elapsed, "" if status != "error" else output[-600:]))
            return []
        return done

    def unit_baseline_done(name):
        def record(result):
            reference[("unit", name, name)] = result[0]
            timings[f"baseline unit:{name}"] = result[1]
        return unless_crashed(f"unit:{name}", record)

    def single_done(row):
        def done(result):
            if result[0] is None:
                result = ("error", None, "", 0.0, result[1])
            report(row["id"], result)
            return []
        return done

    def build_task(key):
        kind, size = key
        command = (f"{sys.executable} {ROOT / 'scripts' / 'mutants.py'} compile --bench {kind} "
                   f"--tree {out / 'gated' / 'tree'} --size {size} --jobs {share} --cxx-opt={args.cxx_opt} "
                   f"--out {out / 'gated' / 'build' / kind}")
        return Task(0, share, run_command, (command, out, args.timeout), after_build(key))

    # Builds first, then the top-level runs as each build ends, and the unit and equivalence rows
    # whenever cores are free
    tasks = [build_task(key) for key in builds]
    units = sorted({row["test"].split(":", 1)[1] for row in selected if row["test"].startswith("unit:")})
    tasks += [Task(2, 2, run_baseline_unit, (name, out, args.timeout), unit_baseline_done(name)) for name in units]
    for row in selected:
        if row["id"] in gated:
            continue
        kind = row["test"].split(":", 1)[0]
        cores = EQY_JOBS if kind == "equiv" else 2
        tasks.append(Task(2 if kind not in BENCHES else 0, cores, run_one, (row, out, args.timeout, args.cxx_opt),
                          single_done(row)))
    workers = max(1, args.jobs)
    dispatch(tasks, workers)

    passed = 0
    failed = failed_setup
    counts = dict.fromkeys(("killed", "equivalent", "waived", "survived", "other"), 0)
    for key, good in sorted(reference.items()):
        print(f"baseline {key[0]}:{key[2]} {key[1] if key[0] != 'unit' else ''} {'pass' if good else 'FAIL'}")
        failed += not good
    width = max(6, *(len(row["unit"]) for row in selected))
    for row in selected:
        status, line, size, elapsed, tail = results[row["id"]]
        kind, name = row["test"].split(":", 1)
        size_key = name if kind == "unit" else size
        if (kind in BENCHES or kind == "unit") and status in ("killed", "survived") \
                and not reference.get((kind, size_key, name), False):
            status = "no-baseline"
        waived = status == "survived" and bool(row["waiver"])
        good = status in ("killed", "equivalent") or waived
        label = "waived" if waived else status
        moved = f" (line {line})" if line and str(line) != row["line"] else ""
        print(f"{row['id']} {row['unit']:{width}} {row['test']:36} {size:11} {label:12} {elapsed:6.0f} s{moved}")
        if not good and tail:
            print("    " + tail.strip().replace("\n", "\n    "))
        passed += good
        failed += not good
        counts[label if label in counts else "other"] += 1
    waivers = sum(1 for row in rows if row["waiver"])
    if waivers > 2:
        problems.append(f"{waivers} waivers, at most 2 are allowed")
    for problem in problems:
        print(problem)
    failed += len(problems)
    for kind, size in builds:
        if f"build {kind} {size}" in timings:
            print(f"gated {kind} {size} build with {share} jobs and {args.cxx_opt}: "
                  f"{timings[f'build {kind} {size}']:.0f} s")
    print(f"wall time {time.monotonic() - wall:.0f} s with {workers} cores")
    print(f"{args.table}: {len(selected)} rows run, " + ", ".join(f"{count} {name}" for name, count in counts.items()))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", default="dv/mutants.tsv")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--control", type=int, required=True)
    draw_parser.add_argument("--data", type=int, required=True)
    draw_parser.add_argument("--seed", default="neckar")
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--out", default="build/mutants")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--table", default="dv/mutants.tsv")
    run_parser.add_argument("--out", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--timeout", type=int, default=3600)
    run_parser.add_argument("--cxx-opt", default="-O0")
    run_parser.add_argument("--only", default="")
    # Steps of a run, each started as its own process so that a time-out can end it
    compile_parser = commands.add_parser("compile")
    compile_parser.add_argument("--bench", choices=sorted(BENCHES), default="top")
    compile_parser.add_argument("--tree", required=True)
    compile_parser.add_argument("--size", required=True)
    compile_parser.add_argument("--jobs", type=int, default=2)
    compile_parser.add_argument("--cxx-opt", default="-O0")
    compile_parser.add_argument("--out", required=True)
    simulate_parser = commands.add_parser("simulate")
    simulate_parser.add_argument("--bench", choices=sorted(BENCHES), default="top")
    simulate_parser.add_argument("--tree", required=True)
    simulate_parser.add_argument("--binary", required=True)
    simulate_parser.add_argument("--size", required=True)
    simulate_parser.add_argument("--test", required=True)
    simulate_parser.add_argument("--mutant", type=int, required=True)
    simulate_parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "compile":
        return compile_bench(args)
    if args.command == "simulate":
        return simulate(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
