#!/usr/bin/env python3
"""Check every define of sw/nvr_regs.h against the localparams of rtl/nvr_pkg.sv."""

import ast
import operator
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PKG = ROOT / "rtl" / "nvr_pkg.sv"
HEADER = ROOT / "sw" / "nvr_regs.h"
GUARD = "NVR_REGS_H"

OPERATORS = {
    ast.Add: operator.add,
    ast.Sub: operator.sub,
    ast.Mult: operator.mul,
    ast.LShift: operator.lshift,
    ast.RShift: operator.rshift,
    ast.BitOr: operator.or_,
    ast.BitAnd: operator.and_,
    ast.BitXor: operator.xor,
    ast.Invert: operator.invert,
    ast.USub: operator.neg,
}


def evaluate(text, names):
    """Evaluate an integer expression with + - * << >> | & ^ ~ and known names."""

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            if node.id not in names:
                raise ValueError(f"unknown name {node.id}")
            return names[node.id]
        if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](walk(node.left), walk(node.right))
        if isinstance(node, ast.UnaryOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](walk(node.operand))
        raise ValueError(f"unsupported expression {text!r}")

    return walk(ast.parse(text.strip(), mode="eval"))


def sv_literals(text):
    """Turn SystemVerilog sized literals into Python integers."""
    bases = {"h": 16, "d": 10, "b": 2, "o": 8}

    def convert(match):
        return str(int(match.group(2).replace("_", ""), bases[match.group(1).lower()]))

    text = re.sub(r"\d*'s?([hdbo])([0-9a-fA-F_]+)", convert, text)
    return re.sub(r"(?<=\d)_(?=\d)", "", text)


def c_literals(text):
    """Turn C integer literals with suffixes into Python integers."""
    return re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b", r"\1", text)


def read_package():
    text = PKG.read_text()
    text = re.sub(r"//.*", "", text)
    text = re.sub(r"function\b.*?endfunction", "", text, flags=re.S)
    values = {}
    for match in re.finditer(r"localparam\b[^=;]*?\b(\w+)\s*=\s*([^;]+);", text):
        values[match.group(1)] = evaluate(sv_literals(match.group(2)), values)
    for body in re.findall(r"typedef\s+enum\b[^{]*\{(.*?)\}", text, flags=re.S):
        for name, value in re.findall(r"(\w+)\s*=\s*([^,]+)", body):
            values[name] = evaluate(sv_literals(value), values)
    return values


def read_header():
    lines = HEADER.read_text().replace("\\\n", " ")
    lines = re.sub(r"/\*.*?\*/", "", lines, flags=re.S)
    objects = {}
    functions = {}
    unparsed = []
    for line in lines.splitlines():
        line = line.strip()
        if not line.startswith("#define"):
            continue
        function = re.match(r"#define\s+(\w+)\(([^)]*)\)\s+(.+)$", line)
        plain = re.match(r"#define\s+(\w+)(?:\s+(.+))?$", line)
        if function:
            params = [p.strip() for p in function.group(2).split(",")]
            functions[function.group(1)] = (params, c_literals(function.group(3)))
        elif plain and plain.group(1) == GUARD and plain.group(2) is None:
            continue
        elif plain and plain.group(2) is not None:
            objects[plain.group(1)] = c_literals(plain.group(2))
        else:
            unparsed.append(line)
    return objects, functions, unparsed


def expected_value(name, pkg):
    """Package value that a header define must equal, or None."""
    if name in pkg:
        return pkg[name]
    for suffix in ("_SHIFT", "_MASK"):
        if not name.endswith(suffix):
            continue
        base = name[: -len(suffix)]
        if f"{base}_BIT" in pkg:
            bit = pkg[f"{base}_BIT"]
            return bit if suffix == "_SHIFT" else 1 << bit
        if f"{base}_LSB" in pkg:
            lsb = pkg[f"{base}_LSB"]
            if suffix == "_SHIFT":
                return lsb
            if f"{base}_W" in pkg:
                return ((1 << pkg[f"{base}_W"]) - 1) << lsb
    return None


def main():
    pkg = read_package()
    objects, functions, unparsed = read_header()
    passed = 0
    failed = 0

    def report(ok, message):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {message}")

    for line in unparsed:
        report(False, f"unparsed define: {line}")

    # Object-like defines
    header_values = {}
    for name, text in objects.items():
        try:
            header_values[name] = evaluate(text, header_values)
        except (ValueError, SyntaxError) as error:
            report(False, f"{name}: cannot evaluate {text!r} ({error})")
            continue
        if not name.startswith("NVR_"):
            report(False, f"{name}: missing NVR_ prefix")
            continue
        expected = expected_value(name[len("NVR_"):], pkg)
        if expected is None:
            report(False, f"{name}: no matching package localparam")
        else:
            report(header_values[name] == expected,
                   f"{name} = {header_values[name]:#x}, package has {expected:#x}")

    # Address helpers, checked over every rail, bank, phase and register
    rail_regs = [v for k, v in pkg.items() if k.startswith("RREG_")]
    phase_regs = [v for k, v in pkg.items() if k.startswith("PREG_")]
    helpers = {
        "NVR_RAIL_ADDR": [
            ((r, reg), pkg["RAIL_BASE"] + r * pkg["RAIL_STRIDE"] + reg)
            for r in range(pkg["MAX_RAILS"]) for reg in rail_regs
        ],
        "NVR_COEF_ADDR": [
            ((r, b, k), pkg["COEF_BASE"] + r * pkg["COEF_RAIL_STRIDE"]
             + b * pkg["COEF_BANK_STRIDE"] + 4 * k)
            for r in range(pkg["MAX_RAILS"]) for b in range(2) for k in range(pkg["NUM_COEFS"])
        ],
        "NVR_PHASE_ADDR": [
            ((p, reg), pkg["PHASE_BASE"] + p * pkg["PHASE_STRIDE"] + reg)
            for p in range(pkg["MAX_PHASES"]) for reg in phase_regs
        ],
    }
    for name, (params, body) in functions.items():
        if name not in helpers:
            report(False, f"{name}: unknown function-like define")
            continue
        ok = True
        for args, expected in helpers[name]:
            scope = dict(header_values)
            scope.update(zip(params, args))
            try:
                value = evaluate(body, scope)
            except (ValueError, SyntaxError) as error:
                ok = False
                print(f"FAIL {name}{args}: cannot evaluate ({error})")
                break
            if value != expected:
                ok = False
                print(f"FAIL {name}{args} = {value:#x}, package gives {expected:#x}")
                break
        report(ok, f"{name}")
    for name in helpers:
        report(name in functions, f"{name}: missing from the header")

    # Every register offset and reset value of the package is in the header
    for name in pkg:
        if re.match(r"(REG|RREG|PREG|RST)_", name):
            report(f"NVR_{name}" in objects, f"NVR_{name}: missing from the header")

    # Every register field of the package has its shift and mask
    for name in pkg:
        field = re.match(r"(\w+)_(LSB|BIT)$", name)
        if not field:
            continue
        base = field.group(1)
        needs_mask = field.group(2) == "BIT" or f"{base}_W" in pkg
        for suffix in ("_SHIFT", "_MASK") if needs_mask else ("_SHIFT",):
            report(f"NVR_{base}{suffix}" in objects, f"NVR_{base}{suffix}: missing from the header")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
