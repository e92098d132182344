#!/usr/bin/env python3
"""Compare the C register header with the RTL register map include file."""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
VH = ROOT / "rtl" / "include" / "rft_regmap.vh"
HEADER = ROOT / "sw" / "include" / "rft_rdc_regs.h"


def rtl_values():
    offsets, fields, words = {}, {}, {}
    for line in VH.read_text().splitlines():
        m = re.match(r"\s*localparam \[11:0\] R_(\w+) = 12'h([0-9A-Fa-f_]+);", line)
        if m:
            offsets[m.group(1)] = int(m.group(2).replace("_", ""), 16)
        m = re.match(r"\s*localparam integer F_CTRL_(\w+) = (\d+);", line)
        if m:
            fields["CTRL_" + m.group(1)] = int(m.group(2))
        m = re.match(r"\s*localparam integer F_STATUS_(\w+) = (\d+);", line)
        if m:
            fields["STATUS_" + m.group(1)] = int(m.group(2))
        m = re.match(r"\s*localparam \[31:0\] (MASK|RESET)_(\w+) = 32'h([0-9A-Fa-f_]+);", line)
        if m:
            words[f"{m.group(2)}_{m.group(1)}"] = int(m.group(3).replace("_", ""), 16)
    return offsets, fields, words


def header_values():
    text = HEADER.read_text()
    offsets = {m.group(1): int(m.group(2), 16)
               for m in re.finditer(r"#define RFT_(\w+) 0x([0-9A-Fa-f]+)u\b", text)}
    fields = {m.group(1): int(m.group(2))
              for m in re.finditer(r"#define RFT_((?:CTRL|STATUS)_\w+) \(1u << (\d+)\)", text)}
    return offsets, fields


def main():
    rtl_offsets, rtl_fields, rtl_words = rtl_values()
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
            errors.append(f"RFT_{name}: header {hdr_fields.get(name)}, RTL {bit}")
    if not rtl_words:
        errors.append("no MASK_ or RESET_ values parsed from the RTL map")
    for name, value in rtl_words.items():
        if name not in hdr_offsets:
            errors.append(f"RFT_{name} missing from the header")
        elif hdr_offsets[name] != value:
            errors.append(f"RFT_{name}: header 0x{hdr_offsets[name]:08X}, RTL 0x{value:08X}")
    for line in errors:
        print("header mismatch:", line)
    print(f"register header: {len(rtl_offsets)} offsets, {len(rtl_fields)} fields and "
          f"{len(rtl_words)} masks and reset values compared, {len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
