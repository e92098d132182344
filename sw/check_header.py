#!/usr/bin/env python3
"""Compare the C register header with the RTL register map include file."""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
VH = ROOT / "rtl" / "include" / "rft_regmap.vh"
HEADER = ROOT / "sw" / "include" / "rft_rdc_regs.h"


def rtl_values():
    offsets, fields = {}, {}
    for line in VH.read_text().splitlines():
        m = re.match(r"\s*localparam \[11:0\] R_(\w+) = 12'h([0-9A-Fa-f_]+);", line)
        if m:
            offsets[m.group(1)] = int(m.group(2).replace("_", ""), 16)
        m = re.match(r"\s*localparam integer F_CTRL_(\w+) = (\d+);", line)
        if m:
            fields[m.group(1)] = int(m.group(2))
    return offsets, fields


def header_values():
    text = HEADER.read_text()
    offsets = {m.group(1): int(m.group(2), 16)
               for m in re.finditer(r"#define RFT_(\w+) 0x([0-9A-Fa-f]+)u\b", text)}
    fields = {m.group(1): int(m.group(2))
              for m in re.finditer(r"#define RFT_CTRL_(\w+) \(1u << (\d+)\)", text)}
    return offsets, fields


def main():
    rtl_offsets, rtl_fields = rtl_values()
    hdr_offsets, hdr_fields = header_values()
    errors = []
    if not rtl_offsets or not rtl_fields:
        errors.append("no register offsets or TRK_CTRL fields parsed from the RTL map")
    for name, value in rtl_offsets.items():
        if name not in hdr_offsets:
            errors.append(f"RFT_{name} missing from the header")
        elif hdr_offsets[name] != value:
            errors.append(f"RFT_{name}: header 0x{hdr_offsets[name]:03X}, RTL 0x{value:03X}")
    for name, bit in rtl_fields.items():
        if hdr_fields.get(name) != bit:
            errors.append(f"RFT_CTRL_{name}: header {hdr_fields.get(name)}, RTL {bit}")
    for line in errors:
        print("header mismatch:", line)
    print(f"register header: {len(rtl_offsets)} offsets and {len(rtl_fields)} fields compared, "
          f"{len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
