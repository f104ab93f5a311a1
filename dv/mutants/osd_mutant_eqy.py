#!/usr/bin/env python3
# =============================================================================
# osd_mutant_eqy.py : equivalence proofs of surviving mutants with eqy
# =============================================================================

import argparse
import csv
import os
import re
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
FILE_LIST = "rtl/osd.f"

# Mutant, module proved, builds. A module with interface ports is taken from
# the elaborated osd_top, where its ports are flat. Most proofs run at P = 8
# only, because eqy reads both designs at once and the product build of these
# modules does not fit in memory beside other work. The BPS rows also run at
# P = 64, where each proof takes 22 to 30 minutes and 2.9 GB.
PROOFS = {
    "M14": ("osd_timing_track", False, (8,)),
    "M18": ("osd_tap_update", True, (8,)),
    "M23": ("osd_fe_iq", False, (8,)),
    "M24": ("osd_freq_nco", False, (8,)),
    "M25": ("osd_car_sync", False, (8,)),
    "M27": ("osd_car_vv", False, (8,)),
    "M36": ("osd_car_bps", False, (8, 64)),
    "M38": ("osd_monitor", True, (8,)),
    "M40": ("osd_car_bps", False, (8, 64)),
}

# These are proved with Yosys' own equivalence induction over the whole module
# instead of eqy. M18 changes a reset value, so one register differs until it
# is first written, and eqy cuts the design at every matched register, which
# loses the invariant that hides the difference. The probe module names the
# invariant, and the changed register is left out of the matching. M23 only
# differs while the IQ accumulator is outside its clamped range, which
# induction over two cycles excludes and a single partition cannot.
#
# The carrier rows pair every register of the two copies by name, so the
# unreset datapath registers start equal and each pipeline stage is proved on
# its own.
INDUCTION = {
    "M18": ("dv/mutants/osd_tap_burst_probe.sv", ["dc_valid_q"]),
    "M23": (None, []),
    "M25": (None, []),
    "M36": (None, []),
    "M40": (None, []),
}

# These rows read every array as registers rather than as a memory, and let
# equiv_struct merge internal cells as well. Most of their arrays are indexed
# by loop constants, which need no mux once the loops are unrolled. Read as
# memories, the proof of a lane loop of osd_car_bps merged one mux level per
# iteration and had not finished after 40 minutes.
FLAT_ARRAYS = ("M25", "M36", "M40")

# M38 is proved on a cut through the always block it touches. The decision
# error of the monitor is only read by its square, so the cut takes the
# function, its constants and the squaring line from each copy and proves the
# squares equal for every sample and format. The lines that name the error
# registers are checked first, so a new reader of them breaks the cut.
CUT = {
    "M38": {
        "function": "function automatic logic signed [ERR_W-1:0] decision_error",
        "params": ("ERR_W", "SQ_W", "QPSK_A", "QAM_INNER", "QAM_OUTER", "QAM_EDGE"),
        "registers": ("err_re", "err_im"),
        "readers": ("logic signed [NSYM-1:0][ERR_W-1:0] err_",
                    "<= decision_error($signed(pick_",
                    "<= SQ_W'($signed(err_"),
        "square": "sq_re[s] <=",
    },
}

# Both designs are read into one miter, optimized together and handed to ABC.
# The out-of-range loop pass elaborates to no logic, so Yosys merges the two
# netlists and ABC proves the miter output constant.
MITER = ("M27",)


def mutate(row, work):
    with open(row["file"]) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            sys.exit("%s: line gone" % row["id"])
        number = matches[0]
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path = os.path.join(work, os.path.basename(row["file"]))
    with open(path, "w") as handle:
        handle.writelines(lines)
    return path


def file_list(path, original, replacement, extra=None):
    with open(FILE_LIST) as handle:
        names = [line.strip() for line in handle if line.strip()]
    if extra:
        names.append(extra)
    with open(path, "w") as handle:
        for name in names:
            handle.write(os.path.abspath(replacement if name == original else name) + "\n")
    return path


def read_script(flist, module, from_top, p, flat=False):
    top = "osd_top" if from_top else module
    # the carrier lane loops pass slang's default unroll limit at P = 64
    lines = ["read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy --unroll-limit 1000000%s "
             "-f %s --top %s -G P=%d" % (" --no-implicit-memories" if flat else "", flist, top, p)]
    if from_top:
        lines.append("hierarchy -top %s$osd_top.u_%s" % (module, module[4:]))
        lines.append("rename %s$osd_top.u_%s %s" % (module, module[4:], module))
    # prep without its check pass, which ran for more than ten minutes on
    # osd_car_sync and osd_monitor without an end in sight
    prep = ["hierarchy -check -top %s" % module, "proc", "opt_expr -keepdc", "opt_clean",
            "opt -noff -keepdc", "memory_collect", "opt -noff -keepdc -fast"]
    lines += ["setattr -unset init"] + (prep if flat else ["prep -top %s" % module])
    lines += ["memory_map", "opt_clean"]
    return "\n".join(lines)


def config(module, from_top, p, gold_f, gate_f):
    text = ["[options]", "splitnets on", "",
            "[gold]", read_script(gold_f, module, from_top, p), "",
            "[gate]", read_script(gate_f, module, from_top, p), "",
            "[strategy sat]", "use sat", "depth 2", ""]
    return "\n".join(text)


def induction_script(module, from_top, p, gold_f, gate_f, blacklist, flat):
    text = []
    for name, flist in (("gold", gold_f), ("gate", gate_f)):
        text += [read_script(flist, module, from_top, p, flat), "flatten", "opt_clean",
                 "rename %s %s" % (module, name), "design -stash %s" % name]
    text += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
             "equiv_make -blacklist %s gold gate equiv" % blacklist, "hierarchy -top equiv",
             "opt_clean", "equiv_struct -icells" if flat else "equiv_struct",
             "equiv_simple -short" if flat else "equiv_simple", "equiv_induct",
             "equiv_status -assert"]
    return "\n".join(text) + "\n"


def miter_script(module, from_top, p, gold_f, gate_f, aiger):
    text = []
    for name, flist in (("gold", gold_f), ("gate", gate_f)):
        text += [read_script(flist, module, from_top, p), "flatten", "opt_clean",
                 "rename %s %s" % (module, name), "design -stash %s" % name]
    text += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
             "miter -equiv -flatten -make_assert gold gate miter", "hierarchy -top miter",
             "flatten", "opt -fast", "memory_map", "opt -fast", "techmap", "opt -fast",
             "dffunmap", "async2sync", "dffunmap", "aigmap", "opt_clean",
             "setundef -anyseq -undriven", "write_aiger -zinit %s" % aiger]
    return "\n".join(text) + "\n"


def cut_module(name, path, cut):
    with open(path) as handle:
        lines = handle.read().split("\n")
    for line in lines:
        if any(re.search(r"\b%s\b" % r, line) for r in cut["registers"]):
            if not any(reader in line for reader in cut["readers"]):
                sys.exit("%s: %s is read outside the cut" % (path, line.strip()))
    start = next(i for i, line in enumerate(lines) if cut["function"] in line)
    end = next(i for i in range(start, len(lines)) if lines[i].strip() == "endfunction")
    params = [line for line in lines
              if re.match(r"\s*localparam int (%s)\b" % "|".join(cut["params"]), line)]
    square = next(line for line in lines if cut["square"] in line).strip().replace("<=", "=")
    return "\n".join(
        ["module %s" % name, "  import osd_pkg::*;", "(",
         "    input  logic signed [SYM_W-1:0] y,", "    input  logic qam,",
         "    output logic [2*SYM_W+1:0] square", ");"]
        + params + lines[start:end + 1]
        + ["  logic signed [ERR_W-1:0] err_re[1];", "  logic [SQ_W-1:0] sq_re[1];",
           "  always_comb begin", "    for (int s = 0; s < 1; s++) begin",
           "      err_re[s] = decision_error(y, qam);", "      " + square, "    end", "  end",
           "  assign square = sq_re[0];", "endmodule", ""])


def prove_cut(mutant, row, work):
    gate_file = mutate(row, work)
    cut = CUT[mutant]
    for name, path in (("gold", row["file"]), ("gate", gate_file)):
        with open(os.path.join(work, name + "_cut.sv"), "w") as handle:
            handle.write(cut_module(name, path, cut))
    script = ["read_slang rtl/common/osd_pkg.sv %s %s --top gold --top gate"
              % (os.path.join(work, "gold_cut.sv"), os.path.join(work, "gate_cut.sv")),
              "proc", "opt_clean", "miter -equiv -flatten -make_assert gold gate miter",
              "hierarchy -top miter", "flatten", "opt",
              "sat -verify -prove-asserts -show-ports -set-def-inputs miter"]
    result = subprocess.run(["yosys", "-q", "-l", os.path.join(work, "yosys.log"), "-p",
                             "; ".join(script)], capture_output=True, text=True)
    with open(os.path.join(work, "yosys.log")) as handle:
        log = handle.read()
    with open(os.path.join(work, "proof.log"), "w") as handle:
        handle.write(result.stdout + result.stderr + log)
    return result.returncode == 0 and "no model found: SUCCESS" in log


def prove(mutant, row, module, from_top, p, work):
    if mutant in CUT:
        return prove_cut(mutant, row, work)
    gate_file = mutate(row, work)
    if mutant in MITER:
        gate_f = file_list(os.path.join(work, "gate.f"), row["file"], gate_file)
        gold_f = file_list(os.path.join(work, "gold.f"), "", "")
        aiger = os.path.join(work, "miter.aig")
        script = os.path.join(work, "miter.ys")
        with open(script, "w") as handle:
            handle.write(miter_script(module, from_top, p, gold_f, gate_f, aiger))
        built = subprocess.run(["yosys", "-q", "-l", os.path.join(work, "yosys.log"), script],
                               capture_output=True, text=True)
        result = subprocess.run(["yosys-abc", "-c", "read_aiger %s; print_stats; dprove" % aiger],
                                capture_output=True, text=True)
        log = built.stdout + built.stderr + result.stdout + result.stderr
        with open(os.path.join(work, "proof.log"), "w") as handle:
            handle.write(log)
        proved = re.search(r"^(UNSATISFIABLE|Networks are equivalent)", result.stdout, re.M)
        return built.returncode == 0 and result.returncode == 0 and proved is not None
    if mutant in INDUCTION:
        probe, names = INDUCTION[mutant]
        gate_f = file_list(os.path.join(work, "gate.f"), row["file"], gate_file, probe)
        gold_f = file_list(os.path.join(work, "gold.f"), "", "", probe)
        blacklist = os.path.join(work, "blacklist.txt")
        with open(blacklist, "w") as handle:
            handle.write("".join(name + "\n" for name in names))
        script = os.path.join(work, "proof.ys")
        with open(script, "w") as handle:
            handle.write(induction_script(module, from_top, p, gold_f, gate_f, blacklist,
                                          mutant in FLAT_ARRAYS))
        command = ["yosys", "-q", "-l", os.path.join(work, "yosys.log"), script]
        passed = "Equivalence successfully proven"
    else:
        gate_f = file_list(os.path.join(work, "gate.f"), row["file"], gate_file)
        gold_f = file_list(os.path.join(work, "gold.f"), "", "")
        script = os.path.join(work, "proof.eqy")
        with open(script, "w") as handle:
            handle.write(config(module, from_top, p, gold_f, gate_f))
        command = ["eqy", "-f", "-d", os.path.join(work, "eqy"), script]
        passed = "DONE (PASS"
    result = subprocess.run(command, capture_output=True, text=True)
    log = result.stdout + result.stderr
    if mutant in INDUCTION and os.path.exists(os.path.join(work, "yosys.log")):
        with open(os.path.join(work, "yosys.log")) as handle:
            log += handle.read()
    with open(os.path.join(work, "proof.log"), "w") as handle:
        handle.write(log)
    return result.returncode == 0 and passed in log


def prove_row(mutant, p, build):
    """One proof of one row at one size, for the mutant stage."""
    with open(TABLE) as handle:
        row = next(r for r in csv.DictReader(handle, delimiter="\t") if r["id"] == mutant)
    module, from_top, _ = PROOFS[mutant]
    work = os.path.abspath(os.path.join(build, "%s_p%d" % (mutant, p)))
    os.makedirs(work, exist_ok=True)
    return prove(mutant, row, module, from_top, p, work)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", default=sorted(PROOFS))
    parser.add_argument("--build", default="build/mutant_eqy")
    args = parser.parse_args()
    with open(TABLE) as handle:
        rows = {r["id"]: r for r in csv.DictReader(handle, delimiter="\t")}
    failures = 0
    for mutant in args.ids:
        row = rows[mutant]
        module, from_top, sizes = PROOFS[mutant]
        for p in sizes:
            work = os.path.abspath(os.path.join(args.build, "%s_p%d" % (mutant, p)))
            os.makedirs(work, exist_ok=True)
            start = time.time()
            proved = prove(mutant, row, module, from_top, p, work)
            verdict = "EQUIVALENT" if proved else "NOT PROVED"
            failures += 0 if proved else 1
            print("MUTANT %s P=%d %s %s (%.0f s)" % (mutant, p, module, verdict,
                                                  time.time() - start))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
