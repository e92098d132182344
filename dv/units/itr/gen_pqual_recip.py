"""Writes rtl/lane/rft_pqual_recip.v, the reciprocal table of the zero-gain start."""

import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SCALE = 95846
ENTRIES = 32
RECIP_W = 12


def recip(index):
    """round(SCALE / (32 + index)), halves up."""
    divisor = ENTRIES + index
    return (2 * SCALE + divisor) // (2 * divisor)


def main():
    lines = [
        "// Reciprocal table of the zero-gain start, written by",
        "// dv/units/itr/gen_pqual_recip.py: round(95846 / (32 + f)).",
        "module rft_pqual_recip (",
        "    recip_index,",
        "    recip_value",
        ");",
        "",
        "  localparam integer INDEX_W = 5;",
        f"  localparam integer RECIP_W = {RECIP_W};",
        "",
        "  input wire [INDEX_W-1:0] recip_index;",
        "  output reg [RECIP_W-1:0] recip_value;",
        "",
        "  always @* begin",
        "    case (recip_index)",
    ]
    for index in range(ENTRIES):
        value = recip(index)
        assert value < (1 << RECIP_W)
        lines.append(f"      5'd{index}: recip_value = 12'd{value};")
    lines[-1] = lines[-1].replace(f"5'd{ENTRIES - 1}:", "default:")
    lines += ["    endcase", "  end", "", "endmodule", ""]
    target = ROOT / "rtl" / "lane" / "rft_pqual_recip.v"
    target.write_text("\n".join(lines))
    subprocess.run(["verible-verilog-format", "--inplace", str(target)], check=True)


if __name__ == "__main__":
    main()
