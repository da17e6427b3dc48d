#!/usr/bin/env python3
"""Draw and run the deliberate one-line RTL faults of dv/mutants.tsv."""

import argparse
import concurrent.futures
import hashlib
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "ci", "waiver"]

HEADER = """# Deliberate test bugs. Every row is a one-line fault that is applied to a copy of the RTL
# and run against the named test, which must fail. The product RTL never contains them.
# Lines were drawn with shuf (scripts/mutants.py draw) and the fault picked from the fixed
# operator list of that script. Rows are only added. A row leaves only when it does not build
# or its line is gone. Columns are tab separated; ci=yes rows run in CI. Draws skip reset
# branches, whose faults only change reset values; M01 to M10 were drawn before that rule.
# A waiver gives its reason; at most two rows are waived.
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

EQUIV_SBY = """[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS {files} nvr_mutant_equiv.sv --top nvr_mutant_equiv
prep -top nvr_mutant_equiv

[files]
{paths}
nvr_mutant_equiv.sv {harness}
"""

PORT = re.compile(r"^\s*(input|output)\s+(.*?)\b(\w+)\s*,?\s*$")

KILL_MARK = {
    "unit": r"^[0-9]+ passed, [1-9][0-9]* failed",
    "top": r"^FAIL {name}\.",
}

TESTS = {
    "unit": "bash dv/unit/run_units.sh {build} {name}",
    "top": "{python} dv/run_top.py {build} --build large -j 1 {name}",
}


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
    lines = [HEADER.rstrip("\n"), "\t".join(COLUMNS)]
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
                    "ci": "no",
                    "waiver": "",
                }
            )
            next_id += 1
    write_table(table, rows)


def apply_mutant(row, tree):
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved; it counts as gone only if its text is not there once
        found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return False
        index = found[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def equiv_harness(tree, module, work):
    """Miter of the product module against its mutated copy, from reset."""
    source = (tree / "rtl" / f"{module}.sv").read_text()
    header = source.split(f"module {module}", 1)[1].split(");", 1)[0]
    inputs, outputs = [], []
    for text in header.splitlines():
        match = PORT.match(text.split("//", 1)[0])
        if match:
            (inputs if match.group(1) == "input" else outputs).append((match.group(2).strip(), match.group(3)))
    mutant = tree / "rtl" / f"{module}.sv"
    mutant.write_text(source.replace(f"module {module}", f"module {module}_mutant", 1))
    lines = ["module nvr_mutant_equiv", "  import nvr_pkg::*;", "("]
    lines += [f"  input {kind} {name}," for kind, name in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");"]
    for side in ("gold", "gate"):
        lines += [f"  {kind} {side}_{name};" for kind, name in outputs]
    for side, name in (("gold", module), ("gate", f"{module}_mutant")):
        ports = [f".{port}({port})" for _, port in inputs] + [f".{port}({side}_{port})" for _, port in outputs]
        lines += [f"  {name} u_{side} (", "    " + ",\n    ".join(ports), "  );"]
    lines += ["  logic started = 1'b0;", "  always_ff @(posedge i_clk) started <= 1'b1;",
              "  always_comb if (!started) assume (!i_rst_n);", "  always_comb if (started) begin"]
    lines += [f"    assert ({'gold_' + name} == {'gate_' + name});" for _, name in outputs]
    lines += ["  end", "endmodule"]
    (work / "nvr_mutant_equiv.sv").write_text("\n".join(lines) + "\n")
    # Product sources by name, then the mutated copy
    files = [ROOT / "rtl" / "nvr_pkg.sv"] + sorted((ROOT / "rtl").glob("nvr_*_pkg.sv"))
    files += [path for path in sorted((ROOT / "rtl").glob("nvr_*.sv")) if path not in files and path.name != "nvr_top.sv"]
    sources = [(path.name, path) for path in files] + [("mutant.sv", mutant)]
    (work / "equiv.sby").write_text(
        EQUIV_SBY.format(files=" ".join(name for name, _ in sources),
                         harness=work / "nvr_mutant_equiv.sv",
                         paths="\n".join(f"{name} {path}" for name, path in sources)))


def run_one(row, out, timeout):
    tree = out / row["id"] / "tree"
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(
        ROOT,
        tree,
        ignore=shutil.ignore_patterns(".git", "build", "__pycache__"),
    )
    if not apply_mutant(row, tree):
        return row["id"], "line-gone", ""
    build = out / row["id"] / "build"
    check = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "nvr_top",
         "-f", "rtl/nvr.f"],
        cwd=tree,
        capture_output=True,
        text=True,
    )
    if check.returncode != 0:
        return row["id"], "build-error", check.stderr[-400:]
    kind, name = row["test"].split(":", 1)
    if kind == "equiv":
        build.mkdir(parents=True, exist_ok=True)
        equiv_harness(tree, name, build)
        command = f"sby -f -d {build / 'proof'} {build / 'equiv.sby'}"
    else:
        command = TESTS[kind].format(build=build, name=name, python=sys.executable)
    try:
        result = subprocess.run(command, shell=True, cwd=tree, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", ""
    output = result.stdout + result.stderr
    if kind == "equiv":
        status = "equivalent" if result.returncode == 0 and "DONE (PASS" in result.stdout else "not-proved"
    elif result.returncode == 0:
        status = "survived"
    elif "build failed" not in output and re.search(KILL_MARK[kind].format(name=re.escape(name)), output, re.MULTILINE):
        status = "killed"
    else:
        # A testbench that did not build or run is no kill
        status = "error"
    return row["id"], status, output[-400:]


def run(args):
    rows = read_table(Path(args.table))
    selected = [row for row in rows if args.all or row["ci"] == "yes"]
    if args.only:
        selected = [row for row in selected if row["id"] in args.only.split(",")]
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    if not selected:
        print("no mutant rows selected")
        print("0 passed, 1 failed")
        return 1
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, out, args.timeout) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            identifier, status, tail = future.result()
            results[identifier] = (status, tail)
    passed = failed = 0
    for row in selected:
        status, tail = results[row["id"]]
        waived = status == "survived" and bool(row["waiver"])
        good = status in ("killed", "equivalent") or waived
        label = "waived" if waived else status
        print(f"{row['id']} {row['unit']:6} {row['test']:32} {label}")
        if not good and tail:
            print("    " + tail.strip().replace("\n", "\n    "))
        passed += good
        failed += not good
    waivers = sum(1 for row in rows if row["waiver"])
    if waivers > 2:
        print(f"{waivers} waivers, at most 2 are allowed")
        failed += 1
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
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--all", action="store_true")
    run_parser.add_argument("--only", default="")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
