#!/usr/bin/env python3
"""Compare the C register header with the RTL register map and servo include files."""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
VH = ROOT / "rtl" / "include" / "rft_regmap.vh"
SERVO_VH = ROOT / "rtl" / "include" / "rft_servo.vh"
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


def verilog_number(text):
    m = re.fullmatch(r"(?:\d+)?'([dhb])([0-9A-Fa-f_]+)|(\d+)", text.strip())
    if not m:
        raise ValueError(f"cannot read the number {text!r}")
    if m.group(3):
        return int(m.group(3))
    return int(m.group(2).replace("_", ""), {"d": 10, "h": 16, "b": 2}[m.group(1)])


def servo_rtl_values():
    """Servo offsets, field positions, reset values, events and record fields."""
    values = {}
    for line in SERVO_VH.read_text().splitlines():
        m = re.match(r"\s*localparam\b[^=]*\b(\w+)\s*=\s*([^;]+);", line)
        if m:
            values[m.group(1)] = m.group(2)
    expected = {}
    for name, text in values.items():
        if name.startswith("R_SRV_"):
            expected[("offset", name[2:])] = verilog_number(text)
        elif name.startswith("SRV_") and name.endswith("_RESET"):
            expected[("offset", name)] = verilog_number(text)
        elif name.startswith("F_SRV_") and name.endswith("_LSB"):
            expected[("shift", name[2:-4])] = verilog_number(text)
        elif name in ("F_SRV_ENABLE", "F_SRV_REVERSE"):
            expected[("bit", name[2:])] = verilog_number(text)
        elif name.startswith("SRV_EVT_"):
            expected[("enum", name)] = verilog_number(text)
        elif name.startswith("SRV_IRQ_") and name != "SRV_IRQ_W":
            expected[("bit", name)] = verilog_number(text)
        elif name.startswith("SRV_REC_") and name.endswith("_LSB"):
            expected[("shift", name[:-4])] = verilog_number(text)
        elif name.startswith("SRV_REC_") and name != "SRV_REC_W":
            expected[("bit", name)] = verilog_number(text)
    expected[("offset", "BLOCK_SERVO")] = verilog_number(values["BLOCK_SERVO"])
    expected[("bit", "GLB_SUMMARY_SERVO")] = verilog_number(values["SUMMARY_SERVO"])
    expected[("bit", "GLB_CONFIG_SERVO")] = verilog_number(values["F_CONFIG_SERVO"])
    return expected


def servo_header_values():
    text = HEADER.read_text()
    found = {}
    for m in re.finditer(r"#define RFT_(\w+) (0x[0-9A-Fa-f]+|\d+)u\b", text):
        found[("offset", m.group(1))] = int(m.group(2), 0)
    for m in re.finditer(r"#define RFT_(\w+) \(1u?l?l? << (\d+)\)", text):
        found[("bit", m.group(1))] = int(m.group(2))
    for m in re.finditer(r"#define RFT_(\w+)\(\w+\) (.*)", text):
        shift = re.search(r">> (\d+)\)|<< (\d+)\)", m.group(2))
        found[("shift", m.group(1))] = int(next(g for g in shift.groups() if g)) if shift else 0
    for m in re.finditer(r"\bRFT_(SRV_EVT_\w+) = (\d+)", text):
        found[("enum", m.group(1))] = int(m.group(2))
    return found


def main():
    rtl_offsets, rtl_fields, rtl_words = rtl_values()
    hdr_offsets, hdr_fields = header_values()
    errors = []
    servo_expected = servo_rtl_values()
    servo_found = servo_header_values()
    if not servo_expected:
        errors.append("nothing parsed from the servo include file")
    for (kind, name), value in sorted(servo_expected.items()):
        if (kind, name) not in servo_found:
            errors.append(f"RFT_{name} ({kind}) missing from the header")
        elif servo_found[(kind, name)] != value:
            errors.append(f"RFT_{name} ({kind}): header {servo_found[(kind, name)]}, RTL {value}")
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
    print(f"register header: {len(rtl_offsets)} offsets, {len(rtl_fields)} fields, "
          f"{len(rtl_words)} masks and reset values and {len(servo_expected)} servo values "
          f"compared, {len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
