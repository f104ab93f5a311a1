#!/usr/bin/env python3
# =============================================================================
# osd_car_tables.py : writes the carrier recovery constant tables
# =============================================================================
"""Write osd_car_tables_pkg.sv beside this script.

Run it again after changing a table size, then format the output with
verible-verilog-format --inplace.
"""

import math
import pathlib

SIN_STEPS = 256      # quarter turn
SIN_ONE = 4096
RECIP_STEPS = 256    # mantissa 1.0 to 2.0
RECIP_ONE = 32768
ATAN_STEPS = 12
TURN = 65536
TEST_PHASES = 16     # quarter turn in steps of 1/64
TEST_ONE = 256


def table(name, width, values, per_line=1):
    lines = [f"  localparam logic [{len(values) - 1}:0][{width - 1}:0] {name} = {{"]
    body = [f"{width}'d{v}" for v in reversed(values)]
    rows = [", ".join(body[i:i + per_line]) for i in range(0, len(body), per_line)]
    lines.append(",\n".join(f"    {row}" for row in rows))
    lines.append("  };")
    return "\n".join(lines)


def signed_digits(value):
    """Canonical signed digits of value as (plus, minus) bit masks."""
    plus = minus = 0
    bit = 0
    while value:
        if value & 1:
            digit = 2 - (value & 3)
            if digit > 0:
                plus |= 1 << bit
            else:
                minus |= 1 << bit
            value -= digit
        value >>= 1
        bit += 1
    return plus, minus


def main():
    sine = [round(SIN_ONE * math.sin(math.pi / 2 * i / SIN_STEPS))
            for i in range(SIN_STEPS + 1)]
    recip = [round(RECIP_ONE / (1 + i / RECIP_STEPS)) for i in range(RECIP_STEPS + 1)]
    atan = [round(TURN * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(ATAN_STEPS)]
    test = [round(TEST_ONE * math.cos(math.pi / 2 * k / TEST_PHASES))
            for k in range(TEST_PHASES + 1)]
    digits = [signed_digits(c) for c in test]

    text = f"""// =============================================================================
// osd_car_tables_pkg.sv : generated carrier constant tables
// =============================================================================

// Written by osd_car_tables.py, do not edit.
package osd_car_tables_pkg;

  // sin(i / {SIN_STEPS} quarter turn), 1.0 = {SIN_ONE}, index 0 in the low bits
{table("SIN_QUARTER", 13, sine)}

  // {RECIP_ONE} / (1 + i / {RECIP_STEPS})
{table("RECIP", 16, recip)}

  // atan(2^-i) in turns, 65536 = one turn
{table("ATAN", 14, atan)}

  // cos(k / {4 * TEST_PHASES} turn), 1.0 = {TEST_ONE}; entry {TEST_PHASES} - k is the sine
{table("TEST_COS", 9, test)}

  // TEST_COS in canonical signed digits, TEST_PLUS - TEST_MINUS
{table("TEST_PLUS", 9, [d[0] for d in digits])}

{table("TEST_MINUS", 9, [d[1] for d in digits])}

endpackage
"""
    out = pathlib.Path(__file__).with_name("osd_car_tables_pkg.sv")
    out.write_text(text)


if __name__ == "__main__":
    main()
