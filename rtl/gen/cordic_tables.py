#!/usr/bin/env python3
# ============================================================================
# cordic_tables.py : writes hds_cordic_pkg.sv, the CORDIC angle tables
# ============================================================================
"""Usage: cordic_tables.py > rtl/hds_cordic_pkg.sv"""

import math

FRACTIONS = (20, 22)
ENTRIES = 32


def atan_turns(index: int, fraction: int) -> int:
    """atan(2^-index) in turns, rounded to nearest at the given fraction bits."""
    return int(math.floor(math.atan(2.0 ** -index) / (2.0 * math.pi) * (1 << fraction) + 0.5))


def main() -> None:
    lines = [
        "// " + "=" * 76,
        "// hds_cordic_pkg.sv : CORDIC angle tables, generated",
        "// " + "=" * 76,
        "",
        "// Written by rtl/gen/cordic_tables.py. Do not edit by hand.",
        "// AtanTurnsF[i] is atan(2^-i) / (2 pi) rounded to nearest with F fraction bits.",
        "",
        "// The phase-only build has no rotators, so it reads only one of the tables.",
        "// verilog_format: off",
        "`pragma diagnostic ignore=\"-Wunused-package-parameter\"",
        "// verilog_format: on",
        "",
        "package hds_cordic_pkg;",
        "",
        f"  localparam int unsigned AtanEntries = {ENTRIES};",
    ]
    for fraction in FRACTIONS:
        width = fraction - 2
        lines.append("")
        lines.append(f"  localparam logic [{width - 1}:0] AtanTurns{fraction}[AtanEntries] = '{{")
        values = [atan_turns(i, fraction) for i in range(ENTRIES)]
        for i, value in enumerate(values):
            comma = "," if i < ENTRIES - 1 else ""
            lines.append(f"      {width}'d{value}{comma}")
        lines.append("  };")
    lines += ["", "endpackage", ""]
    print("\n".join(lines))


if __name__ == "__main__":
    main()
