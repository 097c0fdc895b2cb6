#!/usr/bin/env python3
"""Compare the tone mapper register map of rtl/include with sw/ant_ltm_regs.h."""

import argparse
import pathlib
import sys

from check_regs import evaluate, parse_header, parse_vh

VH_FILES = ["ant_ltm_defs.vh", "ant_ltm_regs.vh"]

# Header field: register, field, LSB expression and width expression in the include files.
FIELDS = [
    ("CTRL", "EN", "LTM_CTRL_EN", "1"),
    ("CTRL", "LOCAL", "LTM_CTRL_LOCAL", "1"),
    ("CTRL", "CFA", "LTM_CTRL_CFA_LSB", "LTM_CTRL_CFA_W"),
    ("CTRL", "S", "LTM_CTRL_S_LSB", "LTM_S_SEL_W"),
    ("CTRL", "BW", "LTM_CTRL_BW_LSB", "LTM_BW_SEL_W"),
    ("CTRL", "CURVE_BANK", "LTM_CTRL_CURVE_BANK", "1"),
    ("COMMAND", "COMMIT", "LTM_CMD_COMMIT", "1"),
    ("COMMAND", "CLEAR_COUNTERS", "LTM_CMD_CLEAR_COUNTERS", "1"),
    ("FRAME_SIZE", "W", "LTM_FRAME_SIZE_W_LSB", "LTM_X_W"),
    ("FRAME_SIZE", "H", "LTM_FRAME_SIZE_H_LSB", "LTM_Y_W"),
    ("FRAME_TIMEOUT", "CYCLES", "0", "LTM_FTO_W"),
    ("LUMA_RB", "CR", "LTM_LUMA_CR_LSB", "LTM_COEF_W"),
    ("LUMA_RB", "CB", "LTM_LUMA_CB_LSB", "LTM_COEF_W"),
    ("LUMA_G", "CG", "LTM_LUMA_CG_LSB", "LTM_COEF_W"),
    ("LFLOOR", "VALUE", "0", "LTM_LOG_W"),
    ("DETAIL", "K", "0", "LTM_K_W"),
    ("RATE", "R", "0", "LTM_RATE_W"),
    ("STATUS", "GRID_VALID", "LTM_STATUS_GRID_VALID", "1"),
    ("STATUS", "COMMIT_PENDING", "LTM_STATUS_COMMIT_PENDING", "1"),
    ("STATUS", "FRAME_OPEN", "LTM_STATUS_FRAME_OPEN", "1"),
    ("IRQ", "EVENTS", "0", "LTM_EV_N"),
    ("CNT", "VALUE", "0", "LTM_CNT_REG_W"),
    ("CURVE", "ENTRY", "0", "LTM_CURVE_W"),
]
SHARED_NAMES = ["LTM_ID_VALUE", "LTM_CURVE_N", "LTM_EV_N"]
RESET_REGS = ["CTRL", "FRAME_SIZE", "FRAME_TIMEOUT", "LUMA_RB", "LUMA_G", "LFLOOR", "DETAIL",
              "RATE", "IRQ_ENABLE"]
RESET_FIELDS = {"IRQ_ENABLE": "IRQ"}


def pairs(vh):
    """Yield (header name, expected value, source) for every name the header must carry."""
    for key, value in vh.items():
        if key.startswith("LTM_REG_") or (key.startswith("LTM_EV_") and key != "LTM_EV_N"):
            yield key, value, key
    for key in SHARED_NAMES:
        yield key, vh[key], key
    for register, field, lsb, width in FIELDS:
        shift = evaluate(lsb, vh, f"{register}.{field}")
        mask = ((1 << evaluate(width, vh, f"{register}.{field}")) - 1) << shift
        yield f"LTM_{register}_{field}_SHIFT", shift, lsb
        yield f"LTM_{register}_{field}_MASK", mask, f"{lsb}, {width}"
    for register in RESET_REGS:
        yield f"LTM_{register}_RESET", vh[f"LTM_RST_{register}"], f"LTM_RST_{register}"


def reset_outside_fields(vh):
    """Reset values with a bit set outside every field of their register."""
    problems = []
    for register in RESET_REGS:
        group = RESET_FIELDS.get(register, register)
        mask = 0
        for name, field, lsb, width in FIELDS:
            if name == group:
                mask |= ((1 << evaluate(width, vh, field)) - 1) << evaluate(lsb, vh, field)
        value = vh[f"LTM_RST_{register}"]
        if mask == 0 or value & ~mask:
            problems.append(f"LTM_RST_{register} = 0x{value:08X} has bits outside the fields")
    return problems


def main():
    root = pathlib.Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--include", type=pathlib.Path, default=root / "rtl" / "include")
    parser.add_argument("--header", type=pathlib.Path, default=root / "sw" / "ant_ltm_regs.h")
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
        if name == "ANT_LTM_REGS_H":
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
