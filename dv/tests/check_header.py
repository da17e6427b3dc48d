#!/usr/bin/env python3
"""Check every define of a register header against the localparams of its package.

With no argument both headers are checked, sw/nvr_regs.h against rtl/nvr_pkg.sv and
sw/nvr_dpc_regs.h against rtl/nvr_dpc_pkg.sv. Name nvr or dpc to check one of them.
"""

import ast
import operator
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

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
    text = re.sub(r"\b\w+'\(", "(", text)
    return re.sub(r"(?<=\d)_(?=\d)", "", text)


def c_literals(text):
    """Turn C integer literals with suffixes into Python integers."""
    return re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b", r"\1", text)


def read_localparams(path, values, strict=True):
    """Add the localparams and enum values of one source to values.

    A module's localparams that depend on its parameters or use other operators are skipped, so
    only plain constants of a module (such as the fields of a word it builds) reach the check.
    """
    text = path.read_text()
    text = re.sub(r"//.*", "", text)
    text = re.sub(r"function\b.*?endfunction", "", text, flags=re.S)
    for match in re.finditer(r"localparam\b[^=;]*?\b(\w+)\s*=\s*([^;]+);", text):
        try:
            values[match.group(1)] = evaluate(sv_literals(match.group(2)), values)
        except (ValueError, SyntaxError):
            if strict:
                raise
    for body in re.findall(r"typedef\s+enum\b[^{]*\{(.*?)\}", text, flags=re.S):
        for name, value in re.findall(r"(\w+)\s*=\s*([^,]+)", body):
            values[name] = evaluate(sv_literals(value), values)
    return values


def read_package(block):
    values = read_localparams(ROOT / block["package"], {})
    for module in block.get("modules", ()):
        read_localparams(ROOT / module, values, strict=False)
    values.update(block.get("derived", lambda pkg: {})(values))
    return values


def read_header(block):
    lines = (ROOT / block["header"]).read_text().replace("\\\n", " ")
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
        elif plain and plain.group(1) == block["guard"] and plain.group(2) is None:
            continue
        elif plain and plain.group(2) is not None:
            objects[plain.group(1)] = c_literals(plain.group(2))
        else:
            unparsed.append(line)
    return objects, functions, unparsed


def field_width(base, pkg, block):
    """Width of a field from its own _W localparam or the block's table of field formats."""
    if f"{base}_W" in pkg:
        return pkg[f"{base}_W"]
    if base in block.get("field_widths", {}):
        return pkg[block["field_widths"][base]]
    return None


def is_bit_field(name, block):
    """A package name that is itself a bit index, such as CTRL_EN of the DPC."""
    return (name.startswith(block.get("bit_prefixes", ("-",)))
            and not name.endswith(("_W", "_RESET")))


def expected_value(name, pkg, block):
    """Package value that a header define must equal, or None."""
    if name in pkg:
        return pkg[name]
    alias = block.get("alias")
    if alias and f"{alias}{name}" in pkg:
        return pkg[f"{alias}{name}"]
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
            width = field_width(base, pkg, block)
            if width is not None:
                return ((1 << width) - 1) << lsb
        if base in pkg and is_bit_field(base, block):
            bit = pkg[base]
            if suffix == "_SHIFT":
                return bit
            return ((1 << (field_width(base, pkg, block) or 1)) - 1) << bit
        if block.get("value_masks") and suffix == "_MASK" and f"{base}_W" in pkg:
            return (1 << pkg[f"{base}_W"]) - 1
    return None


def nvr_helpers(pkg):
    rail_regs = [v for k, v in pkg.items() if k.startswith("RREG_")]
    phase_regs = [v for k, v in pkg.items() if k.startswith("PREG_")]
    return {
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


def dpc_helpers(pkg):
    domain_regs = [v for k, v in pkg.items() if k.startswith("DREG_")]
    sensors = range(pkg["MAX_SENSORS"])
    return {
        "NVR_DPC_ICC_MAX_ADDR": [
            ((r,), pkg["REG_ICC_MAX"] + 4 * r) for r in range(pkg["MAX_RAILS"])
        ],
        "NVR_DPC_DOMAIN_ADDR": [
            ((d, reg), pkg["DOMAIN_BASE"] + d * pkg["DOMAIN_STRIDE"] + reg)
            for d in range(pkg["MAX_DOMAINS"]) for reg in domain_regs
        ],
        "NVR_DPC_SENSOR_CFG_ADDR": [((s,), pkg["SENSOR_CFG_BASE"] + 4 * s) for s in sensors],
        "NVR_DPC_LOWEST_ADDR": [((s,), pkg["LOWEST_BASE"] + 4 * s) for s in sensors],
        "NVR_DPC_WEIGHT_ADDR": [
            ((d, e), pkg["WEIGHT_BASE"] + 4 * (d * pkg["MAX_EVENTS"] + e))
            for d in range(pkg["MAX_DOMAINS"]) for e in range(pkg["MAX_EVENTS"])
        ],
    }


def dpc_resets(pkg):
    """Reset words of the DPC registers, composed from the package's reset fields."""
    energy_ones = (1 << pkg["ENERGY_W"]) - 1
    return {
        "RST_CTRL": pkg["CTRL_RESET"],
        "RST_WINDOW": pkg["WINDOW_RESET"],
        "RST_RAMP_STEP": pkg["RAMP_STEP_RESET"],
        "RST_RAMP_INTERVAL": pkg["RAMP_INTERVAL_RESET"],
        "RST_THROTTLE_RATIO": pkg["THROTTLE_RATIO_RESET"],
        "RST_PEAK_RATIO": pkg["PEAK_RATIO_RESET"],
        "RST_SAFE_RATIO": pkg["SAFE_RATIO_RESET"],
        "RST_RATIO_MIN": pkg["RATIO_MIN_RESET"],
        "RST_PL1": energy_ones,
        "RST_PL2": energy_ones,
        "RST_TAU": (pkg["K1_RESET"] << pkg["TAU_K1_LSB"]) | (pkg["K2_RESET"] << pkg["TAU_K2_LSB"]),
        "RST_PI_SHIFT": pkg["PI_SHIFT_RESET"],
        "RST_PEAK_ENERGY": energy_ones,
        "RST_PEAK_HOLD": pkg["PEAK_HOLD_RESET"],
        "RST_TELEM_SCALE": pkg["TELEM_SCALE_RESET"],
        "RST_TELEM_TIMEOUT": pkg["TELEM_TIMEOUT_RESET"],
        "RST_SENSOR_TIMEOUT": pkg["SENSOR_TIMEOUT_RESET"],
        "RST_ICC_MAX": pkg["ICC_MAX_RESET"],
        "RST_CAP_RATIO": pkg["RATIO_ONE"],
        "RST_SW_RATIO": pkg["RATIO_ONE"],
        "RST_LEVELS": pkg["WARN_COUNT_RESET"] << pkg["LEVELS_COUNT_LSB"],
        "RST_EMERG_RATIO": pkg["EMERG_RATIO_RESET"],
        "RST_WARN_RATIO": pkg["WARN_RATIO_RESET"],
        "RST_HOLD": pkg["HOLD_RESET"],
        "RST_RATIO": pkg["RATIO_ONE"],
        "RST_LOWEST": pkg["CODE_MAX"],
    }


BLOCKS = {
    "nvr": {
        "package": "rtl/nvr_pkg.sv",
        "header": "sw/nvr_regs.h",
        "guard": "NVR_REGS_H",
        "prefix": "NVR_",
        "helpers": nvr_helpers,
        "registers": r"(REG|RREG|PREG|RST)_",
    },
    "dpc": {
        "package": "rtl/nvr_dpc_pkg.sv",
        # The CONFIG fields and the COMMIT bit are constants of the register file itself
        "modules": ("rtl/nvr_dpc_ctrl_status.sv", "rtl/nvr_dpc_ctrl_settings.sv"),
        "header": "sw/nvr_dpc_regs.h",
        "guard": "NVR_DPC_REGS_H",
        "prefix": "NVR_DPC_",
        "alias": "DPC_",
        "helpers": dpc_helpers,
        "derived": dpc_resets,
        "registers": r"(REG|DREG|RST)_",
        "bit_prefixes": ("CTRL_", "ST_", "DST_"),
        "field_widths": {
            "LEVELS_EMERG": "CODE_W",
            "LEVELS_WARN": "CODE_W",
            "LEVELS_COUNT": "WARN_COUNT_W",
            "TAU_K1": "TAU_W",
            "TAU_K2": "TAU_W",
            "PI_KP": "GAIN_W",
            "PI_KI": "GAIN_W",
            "ST_ALL_MASKED": "MAX_DOMAINS",
        },
        "value_masks": True,
    },
}


def check(name):
    block = BLOCKS[name]
    prefix = block["prefix"]
    pkg = read_package(block)
    objects, functions, unparsed = read_header(block)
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
    for define, text in objects.items():
        try:
            header_values[define] = evaluate(text, header_values)
        except (ValueError, SyntaxError) as error:
            report(False, f"{define}: cannot evaluate {text!r} ({error})")
            continue
        if not define.startswith(prefix):
            report(False, f"{define}: missing {prefix} prefix")
            continue
        expected = expected_value(define[len(prefix):], pkg, block)
        if expected is None:
            report(False, f"{define}: no matching package localparam")
        else:
            report(header_values[define] == expected,
                   f"{define} = {header_values[define]:#x}, package has {expected:#x}")

    # Address helpers, checked over every index and register
    helpers = block["helpers"](pkg)
    for define, (params, body) in functions.items():
        if define not in helpers:
            report(False, f"{define}: unknown function-like define")
            continue
        ok = True
        for args, expected in helpers[define]:
            scope = dict(header_values)
            scope.update(zip(params, args))
            try:
                value = evaluate(body, scope)
            except (ValueError, SyntaxError) as error:
                ok = False
                print(f"FAIL {define}{args}: cannot evaluate ({error})")
                break
            if value != expected:
                ok = False
                print(f"FAIL {define}{args} = {value:#x}, package gives {expected:#x}")
                break
        report(ok, f"{define}")
    for define in helpers:
        report(define in functions, f"{define}: missing from the header")

    # Every register offset and reset value of the package is in the header
    for key in pkg:
        if re.match(block["registers"], key):
            report(f"{prefix}{key}" in objects, f"{prefix}{key}: missing from the header")

    # Every register field of the package has its shift and mask
    for key in pkg:
        field = re.match(r"(\w+)_(LSB|BIT)$", key)
        if field:
            base = field.group(1)
            needs_mask = field.group(2) == "BIT" or field_width(base, pkg, block) is not None
        elif is_bit_field(key, block):
            base = key
            needs_mask = True
        else:
            continue
        for suffix in ("_SHIFT", "_MASK") if needs_mask else ("_SHIFT",):
            report(f"{prefix}{base}{suffix}" in objects,
                   f"{prefix}{base}{suffix}: missing from the header")

    print(f"{block['header']}: {passed} passed, {failed} failed")
    return failed


def main():
    names = sys.argv[1:] or list(BLOCKS)
    unknown = [name for name in names if name not in BLOCKS]
    if unknown:
        print(f"unknown block {', '.join(unknown)}, choose from {', '.join(BLOCKS)}")
        return 2
    failed = sum(check(name) for name in names)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
