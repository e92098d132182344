#!/usr/bin/env python3
"""Writes rtl/lane/rft_stat_tables.v, the constant tables of the statistics solver."""

import math
import shutil
import subprocess
from pathlib import Path

OUT = Path(__file__).resolve().parent / "rft_stat_tables.v"
MANT_BITS = 5
RECIP_BITS = 7
EXP_MAX = 24


def recip(index):
    return round(2**15 / (128 + index + 0.5))


def ln_exp(exponent):
    return round(128 * math.log(2) * exponent)


def ln_frac(index):
    return round(128 * math.log(1 + (index + 0.5) / 2**MANT_BITS))


def weight_mant(index):
    return min(15, round(16 / (1 + (index + 0.5) / 2**MANT_BITS)))


def case_block(name, select, width, entries):
    lines = ["  always @* begin", f"    case ({select})"]
    for index, value in entries:
        lines.append(f"      {index}: {name} = {width}'d{value};")
    lines.append(f"      default: {name} = {width}'d0;")
    lines.append("    endcase")
    lines.append("  end")
    return lines


def main():
    recips = [(f"{RECIP_BITS}'d{i}", recip(i)) for i in range(2**RECIP_BITS)]
    exps = [(f"5'd{e}", ln_exp(e)) for e in range(EXP_MAX + 1)]
    fracs = [(f"{MANT_BITS}'d{i}", ln_frac(i)) for i in range(2**MANT_BITS)]
    mants = [(f"{MANT_BITS}'d{i}", weight_mant(i)) for i in range(2**MANT_BITS)]
    assert all(128 <= value <= 255 for _, value in recips)
    assert all(8 <= value <= 15 for _, value in mants)
    lines = [
        "// Constant tables of the statistics solver, written by rft_stat_tables.py",
        "module rft_stat_tables (",
        "    recip_index,",
        "    ln_exp,",
        "    ln_mant,",
        "    tbl_recip,",
        "    tbl_ln_exp,",
        "    tbl_ln_mant,",
        "    tbl_weight_mant",
        ");",
        "",
        "  localparam integer RECIP_IDX_W = 7;",
        "  localparam integer RECIP_W = 8;",
        "  localparam integer EXP_W = 5;",
        "  localparam integer MANT_W = 5;",
        "  localparam integer LN_EXP_W = 12;",
        "  localparam integer LN_MANT_W = 7;",
        "  localparam integer WMANT_W = 4;",
        "",
        "  input wire [RECIP_IDX_W-1:0] recip_index;",
        "  input wire [EXP_W-1:0] ln_exp;",
        "  input wire [MANT_W-1:0] ln_mant;",
        "  output reg [RECIP_W-1:0] tbl_recip;",
        "  output reg [LN_EXP_W-1:0] tbl_ln_exp;",
        "  output reg [LN_MANT_W-1:0] tbl_ln_mant;",
        "  output reg [WMANT_W-1:0] tbl_weight_mant;",
        "",
    ]
    lines += case_block("tbl_recip", "recip_index", 8, recips)
    lines.append("")
    lines += case_block("tbl_ln_exp", "ln_exp", 12, exps)
    lines.append("")
    lines += case_block("tbl_ln_mant", "ln_mant", 7, fracs)
    lines.append("")
    lines += case_block("tbl_weight_mant", "ln_mant", 4, mants)
    lines.append("")
    lines.append("endmodule")
    OUT.write_text("\n".join(lines) + "\n")
    formatter = shutil.which("verible-verilog-format")
    if formatter is None:
        raise SystemExit("verible-verilog-format is not on PATH, so the table is left unformatted")
    subprocess.run([formatter, "--inplace", str(OUT)], check=True)


if __name__ == "__main__":
    main()
