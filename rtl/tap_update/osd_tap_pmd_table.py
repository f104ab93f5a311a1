#!/usr/bin/env python3
# =============================================================================
# osd_tap_pmd_table.py : writes the PMD filter table of the seed
# =============================================================================
"""Write osd_tap_pmd_table_pkg.sv beside this script.

Run it again after changing the table, then format the output with
verible-verilog-format --inplace. It prints the fit error of every
sixteenth entry.
"""

import pathlib

import numpy as np

ENTRIES = 129        # pmd_tau 0 to 128, delay i / 256 samples
TAPS = 5             # j = -2 to 2, positive j is the older sample
BAND = 0.75          # fit band edge, times pi
POINTS = 401
ONE = 16384
WIDTH = 16


def delay_filter(delay):
    """Least-squares fit of exp(-j w delay) with the tap sum held at 1."""
    offsets = np.arange(TAPS) - TAPS // 2
    w = np.linspace(0.0, BAND * np.pi, POINTS)
    basis = np.concatenate([np.cos(np.outer(w, offsets)), -np.sin(np.outer(w, offsets))])
    target = np.concatenate([np.cos(w * delay), -np.sin(w * delay)])
    system = np.zeros((TAPS + 1, TAPS + 1))
    system[:TAPS, :TAPS] = 2.0 * basis.T @ basis
    system[:TAPS, TAPS] = 1.0
    system[TAPS, :TAPS] = 1.0
    rhs = np.concatenate([2.0 * basis.T @ target, [1.0]])
    taps = np.linalg.solve(system, rhs)[:TAPS]
    error = np.sqrt(np.mean((basis @ taps - target) ** 2))
    return taps, error


def code(value):
    result = int(round(value * ONE))
    return max(-(1 << (WIDTH - 1)), min((1 << (WIDTH - 1)) - 1, result))


def table(name, values):
    body = [f"-16'sd{-v}" if v < 0 else f"16'sd{v}" for v in reversed(values)]
    rows = [", ".join(body[i:i + 8]) for i in range(0, len(body), 8)]
    lines = [f"  localparam logic signed [{len(values) - 1}:0][{WIDTH - 1}:0] {name} = {{"]
    lines.append(",\n".join(f"    {row}" for row in rows))
    lines.append("  };")
    return "\n".join(lines)


def main():
    columns = {"PMD_A0": [], "PMD_A1": [], "PMD_A2": [], "PMD_D1": [], "PMD_D2": []}
    centre = TAPS // 2
    for index in range(ENTRIES):
        taps, error = delay_filter(index / 256.0)
        g = {j: taps[centre + j] for j in range(-centre, centre + 1)}
        columns["PMD_A0"].append(code(g[0]))
        columns["PMD_A1"].append(code((g[-1] + g[1]) / 2))
        columns["PMD_A2"].append(code((g[-2] + g[2]) / 2))
        columns["PMD_D1"].append(code((g[-1] - g[1]) / 2))
        columns["PMD_D2"].append(code((g[-2] - g[2]) / 2))
        if index % 16 == 0 or index == ENTRIES - 1:
            print(f"entry {index:3d}  delay {index / 256:.4f} sample  fit error {100 * error:.2f}% rms")

    parts = [table(name, values) for name, values in columns.items()]
    text = f"""// =============================================================================
// osd_tap_pmd_table_pkg.sv : generated PMD filter table of the seed
// =============================================================================

// Written by osd_tap_pmd_table.py, do not edit.
package osd_tap_pmd_table_pkg;

  localparam int PMD_ENTRIES = {ENTRIES};

  // Half sum (a) and half difference (d) of an advance and a delay of
  // entry / 256 samples, 1.0 = {ONE}, entry 0 in the low bits. The taps at
  // -j follow as a[-j] = a[j] and d[-j] = -d[j], and d[0] is zero.
{chr(10).join(parts)}

endpackage
"""
    path = pathlib.Path(__file__).with_name("osd_tap_pmd_table_pkg.sv")
    path.write_text(text)


if __name__ == "__main__":
    main()
