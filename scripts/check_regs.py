#!/usr/bin/env python3
"""Compare the register map of the RTL include files with sw/ant_regs.h."""

import argparse
import pathlib
import re
import sys

VH_FILES = ["ant_params.vh", "ant_regs.vh", "ant_events.vh", "ant_csr_defs.vh"]
SHARED_NAMES = [
    "ANT_ID_VALUE",
    "ANT_TBL_NOISE",
    "ANT_TBL_SIGMA",
    "ANT_TBL_ALPHA",
    "ANT_TBL_IDX_W",
    "ANT_NOISE_ENTRIES",
    "ANT_SIGMA_ENTRIES",
    "ANT_ALPHA_ENTRIES",
    "ANT_DPC_MAP_ENTRIES",
    "ANT_EV_N",
]
# Registers whose fields are defined once for a group of registers.
FIELD_GROUP = {
    "BLACK0": "BLACK", "BLACK1": "BLACK", "BLACK2": "BLACK",
    "RATIO1": "RATIO", "RATIO2": "RATIO",
    "KNEE0": "KNEE", "KNEE1": "KNEE", "KNEE2": "KNEE",
    "REF_BASE_A": "REF_BASE", "REF_BASE_B": "REF_BASE",
    "REF_RD_WDOG": "REF_WDOG", "REF_WR_WDOG": "REF_WDOG",
    "IRQ_ENABLE": "IRQ",
}


def literal(match):
    base, digits = match.group(2).lower(), match.group(3)
    radix = {"h": 16, "d": 10, "b": 2, "o": 8}[base]
    return str(int(digits.replace("_", ""), radix))


def evaluate(expr, env, where):
    text = re.sub(r"(\d*)'([hHdDbBoO])([0-9a-fA-F_]+)", literal, expr)
    text = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\b", lambda m: str(int(m.group(1), 0)), text)

    def name(match):
        key = match.group(0)
        if key not in env:
            raise ValueError(f"{where}: unknown name {key}")
        return str(env[key])

    text = re.sub(r"\b[A-Za-z_]\w*\b", name, text)
    if not re.fullmatch(r"[\d\s+\-*/()<>|&~]+", text):
        raise ValueError(f"{where}: cannot evaluate '{expr}'")
    return int(eval(text.replace("/", "//")))  # only digits and operators remain


def parse_vh(paths):
    env = {}
    pattern = re.compile(r"^\s*localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for path in paths:
        for number, line in enumerate(path.read_text().splitlines(), 1):
            match = pattern.match(line)
            if match:
                env[match.group(1)] = evaluate(match.group(2), env, f"{path.name}:{number}")
    return env


def parse_header(path):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.match(r"^\s*#define\s+(\w+)(\(?)\s*(.*?)\s*$", line)
        if not match or match.group(2) == "(" or not match.group(3):
            continue
        values[match.group(1)] = evaluate(match.group(3), values, f"{path.name}:{number}")
    return values


def pairs(vh):
    """Yield (header name, expected value, source) for every name the header must carry."""
    for key, value in vh.items():
        if key.startswith("ANT_REG_") or (key.startswith("ANT_EV_") and key != "ANT_EV_N"):
            yield key, value, key
    for key in SHARED_NAMES:
        yield key, vh[key], key
    for key, value in vh.items():
        match = re.fullmatch(r"ANT_CSR_(\w+)_LSB", key)
        if match:
            field = match.group(1)
            width = vh[f"ANT_CSR_{field}_W"]
            yield f"ANT_{field}_SHIFT", value, key
            yield f"ANT_{field}_MASK", ((1 << width) - 1) << value, f"ANT_CSR_{field}_W"
        match = re.fullmatch(r"ANT_CSR_RST_(\w+)", key)
        if match:
            yield f"ANT_{match.group(1)}_RESET", value, key


def reset_outside_fields(vh):
    """Reset values with a bit set outside every field of their register."""
    problems = []
    for key, value in vh.items():
        match = re.fullmatch(r"ANT_CSR_RST_(\w+)", key)
        if not match:
            continue
        group = FIELD_GROUP.get(match.group(1), match.group(1))
        mask = 0
        for name, lsb in vh.items():
            field = re.fullmatch(rf"ANT_CSR_{group}_(\w+)_LSB", name)
            if field:
                mask |= ((1 << vh[f"ANT_CSR_{group}_{field.group(1)}_W"]) - 1) << lsb
        if mask == 0 or value & ~mask:
            problems.append(f"{key} = 0x{value:08X} has bits outside the fields of {group}")
    return problems


def main():
    root = pathlib.Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--include", type=pathlib.Path, default=root / "rtl" / "include")
    parser.add_argument("--header", type=pathlib.Path, default=root / "sw" / "ant_regs.h")
    args = parser.parse_args()

    vh = parse_vh([args.include / name for name in VH_FILES])
    header = parse_header(args.header)
    failures = 0
    seen = set()

    for name, expected, source in pairs(vh):
        seen.add(name)
        if name not in header:
            print(f"MISSING  {name:36s} {source} = 0x{expected:X} has no define in the header")
            failures += 1
            continue
        status = "ok" if header[name] == expected else "MISMATCH"
        failures += status != "ok"
        print(f"{status:8s} {name:36s} header 0x{header[name]:X}  {source} 0x{expected:X}")

    for name in sorted(set(header) - seen):
        if name == "ANT_REGS_H":
            continue
        print(f"EXTRA    {name:36s} defined in the header but not in the include files")
        failures += 1

    for problem in reset_outside_fields(vh):
        print(f"RESET    {problem}")
        failures += 1

    print(f"{len(seen)} names compared, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
