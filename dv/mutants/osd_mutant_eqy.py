#!/usr/bin/env python3
# =============================================================================
# osd_mutant_eqy.py : equivalence proofs of surviving mutants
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

# Mutant, module, whether the module sits behind interface ports of osd_top,
# and builds. Every proof is a cut of the module's own file.
PROOFS = {
    "M14": ("osd_timing_track", False, (8, 64)),
    "M18": ("osd_tap_update", True, (8,)),
    "M23": ("osd_fe_iq", False, (8, 64)),
    "M24": ("osd_freq_nco", False, (8, 64)),
    "M27": ("osd_car_vv", False, (8, 64)),
    "M36": ("osd_car_bps", False, (8, 64)),
    "M38": ("osd_monitor", True, (8,)),
    "M40": ("osd_car_bps", False, (8, 64)),
}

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

# M18 is proved on a cut around the burst and DC flags of the tap update. The
# cut takes the lines of each copy that write the registers below and the
# assign lines of the wires, and every other signal becomes an input shared by
# both copies. sby then proves by k-induction that after reset the copies agree
# on the registers and wires, and on the changed flag while a signal of
# agree_when is asserted. The rest of the unit may read the flag only inside
# if (trigger), or through the matcher's port, which samples it only when
# started. The script stops when a line breaks that.
STATE_CUT = {
    "M18": {
        "registers": ("in_burst_q", "dc_valid_q"),
        "wires": ("chk_current", "trigger"),
        "changed": "dc_valid_q",
        "gate": "trigger",
        "agree_when": ("in_burst_q", "trigger"),
        "port": {"instance": "osd_tap_match u_match (", "file": "rtl/tap_update/osd_tap_match.sv",
                 "name": "dc_valid", "start": "start", "sample": "start && !busy"},
    },
}

# These rows are proved at the given sizes on the block that holds the mutated
# line, a procedural block or a generate if whose condition is the line. The
# cut makes every variable that the block reads an input shared by both
# copies, and compares every variable that it writes. An always_ff block is
# compared by its next state, with the current state shared. The rest of the
# module is the same text in both copies, so equal blocks leave every register
# and output unchanged. The script stops when the line is not in such a block
# at module level, or when a name that the block reads has no single
# declaration there.
BLOCK_CUT = {
    "M14": (8, 64),
    "M23": (8, 64),
    "M24": (8, 64),
    "M27": (8, 64),
    "M36": (8, 64),
    "M40": (8, 64),
}

# At the given sizes these cuts also hold the blocks that contain the given
# lines, keep their registers, and are proved by k-induction with sby. M23
# only differs while the IQ accumulator lies outside its clamped range, so the
# cut holds the blocks that clamp and store it and is proved after reset. A
# variable read nowhere outside the cut is not compared.
STATE_BLOCKS = {
    "M23": ((8, 64), ("beta_load  = ONE;", "beta_acc  <= beta_load;")),
}


def mutated_line(row):
    with open(row["file"]) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            sys.exit("%s: line gone" % row["id"])
        number = matches[0]
    return lines, number


def mutate(row, work):
    lines, number = mutated_line(row)
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path = os.path.join(work, os.path.basename(row["file"]))
    with open(path, "w") as handle:
        handle.writelines(lines)
    return path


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


def run_sat(work, commands):
    result = subprocess.run(["yosys", "-q", "-l", os.path.join(work, "yosys.log"), "-p",
                             "; ".join(commands)], capture_output=True, text=True)
    with open(os.path.join(work, "yosys.log")) as handle:
        log = handle.read()
    with open(os.path.join(work, "proof.log"), "w") as handle:
        handle.write(result.stdout + result.stderr + log)
    return result.returncode == 0 and "no model found: SUCCESS" in log


def prove_cut(mutant, row, work):
    gate_file = mutate(row, work)
    cut = CUT[mutant]
    for name, path in (("gold", row["file"]), ("gate", gate_file)):
        with open(os.path.join(work, name + "_cut.sv"), "w") as handle:
            handle.write(cut_module(name, path, cut))
    return run_sat(work, [
        "read_slang rtl/common/osd_pkg.sv %s %s --top gold --top gate"
        % (os.path.join(work, "gold_cut.sv"), os.path.join(work, "gate_cut.sv")),
        "proc", "opt_clean", "miter -equiv -flatten -make_assert gold gate miter",
        "hierarchy -top miter", "flatten", "opt",
        "sat -verify -prove-asserts -show-ports -set-def-inputs miter"])


def enclosing(lines, index):
    openers = []
    depth = 0
    for j in range(index - 1, -1, -1):
        for token in reversed(re.findall(r"\b(begin|end)\b", re.sub(r"//.*", "", lines[j]))):
            depth += 1 if token == "end" else -1
            if depth < 0:
                openers.append(lines[j].strip())
                depth = 0
    return openers


def block_end(lines, start):
    depth = 0
    for j in range(start, len(lines)):
        for token in re.findall(r"\b(begin|end)\b", re.sub(r"//.*", "", lines[j])):
            depth += 1 if token == "begin" else -1
        if depth == 0:
            return j
    sys.exit("unbalanced block from line %d" % (start + 1))


def names(text):
    text = re.sub(r"//.*", "", text)
    text = re.sub(r"\d*'[sS]?[bdhBDH]?[0-9a-fA-F_xXzZ]+|'[01xz]", " ", text)
    return set(re.findall(r"[A-Za-z_]\w*(?:\.\w+)*", text))


def state_cut_text(path, cut):
    with open(path) as handle:
        lines = handle.read().split("\n")
    kept = cut["registers"] + cut["wires"]
    changed = cut["changed"]
    named = lambda name, line: re.search(r"\b%s\b" % name, re.sub(r"//.*", "", line))
    fail = lambda line, why: sys.exit("%s: %s: %s" % (path, line.strip(), why))

    # state block
    writes = [i for i, line in enumerate(lines)
              if re.match(r"\s*(%s)\s*<=" % "|".join(cut["registers"]), line)]
    start = next(i for i in range(writes[0], -1, -1) if lines[i].lstrip().startswith("always_ff"))
    end = block_end(lines, start)
    for i in writes:
        if not start < i < end:
            fail(lines[i], "written outside the state block")
    block = []
    for line in lines[start:end + 1]:
        text = re.sub(r"//.*", "", line).strip()
        target = re.match(r"(\w+)\s*<=.*;$", text)
        if text == "" or (target and target.group(1) not in cut["registers"] and not named(changed, text)):
            continue
        if target or re.match(r"(always_ff @\(posedge clk\)|(end else )?if \(.*\)) begin$"
                              r"|end( else begin)?$", text):
            if named(changed, text) and not (target and target.group(1) == changed):
                fail(line, "reads %s in the state block" % changed)
            block.append(line)
        else:
            fail(line, "unexpected statement in the state block")

    # Empty if blocks go, so that their conditions do not become inputs.
    emptied = True
    while emptied:
        emptied = False
        for i in range(len(block) - 1):
            if re.match(r"\s*if \(", block[i]) and block[i + 1].strip() == "end":
                del block[i:i + 2]
                emptied = True
                break

    # wires
    assigns = []
    covered = set(range(start, end + 1))
    for wire in cut["wires"]:
        drivers = [i for i, line in enumerate(lines)
                   if re.match(r"\s*(assign\s+)?%s\s*(<=|=)(?!=)" % wire, line)]
        if len(drivers) != 1 or not lines[drivers[0]].lstrip().startswith("assign"):
            sys.exit("%s: %s is not driven by one assign" % (path, wire))
        last = next(i for i in range(drivers[0], len(lines)) if lines[i].rstrip().endswith(";"))
        assigns += lines[drivers[0]:last + 1]
        covered |= set(range(drivers[0], last + 1))

    # readers of the changed register
    port = cut["port"]
    top = next(i for i, line in enumerate(lines) if line.strip() == port["instance"])
    bottom = next(i for i in range(top, len(lines)) if lines[i].strip() == ");")
    if not any(re.match(r"\s*\.%s\s*\(%s\),?$" % (port["start"], cut["gate"]), lines[i])
               for i in range(top, bottom)):
        sys.exit("%s: %s is not started by %s" % (path, port["instance"], cut["gate"]))
    for i, line in enumerate(lines):
        if (not named(changed, line) or i in covered
                or re.match(r"\s*logic\b[^;]*\b%s\s*;" % changed, line)
                or (top < i < bottom and re.match(r"\s*\.%s\s*\(%s\),?$" % (port["name"], changed), line))):
            continue
        if "if (%s) begin" % cut["gate"] not in enclosing(lines, i):
            fail(line, "reads %s outside an if (%s) block" % (changed, cut["gate"]))
    with open(port["file"]) as handle:
        inner = handle.read().split("\n")
    for i, line in enumerate(inner):
        if named(port["name"], line) and not re.match(r"\s*input logic %s,$" % port["name"], line):
            if "if (%s) begin" % port["sample"] not in enclosing(inner, i):
                fail(line, "samples %s outside if (%s)" % (port["name"], port["sample"]))

    # Free inputs keep their declared width. An interface field has no
    # declaration here and is taken as one bit, which holds only while it is
    # used as a condition.
    body = "\n".join(assigns + block)
    flat = re.sub(r"//.*", "", body)
    declarations = {}
    for name in sorted(names(body)):
        if name in ("always_ff", "posedge", "clk", "rst", "begin", "end", "else", "if", "assign") \
                or re.match(r"[A-Z][A-Z0-9_]*$", name):
            continue
        if "." in name:
            uses = len(re.findall(r"\b%s\b" % re.escape(name), flat))
            conditions = len(re.findall(r"(?:\(|!|&&|\|\|)\s*%s\s*(?=\)|&&|\|\|)" % re.escape(name), flat))
            if uses != conditions:
                sys.exit("%s: %s is not only used as a condition" % (path, name))
            declarations[name] = ("logic", "", "")
        else:
            declarations[name] = declaration_of(lines, module_context(lines)[0], name)
            if declarations[name] is None:
                sys.exit("%s: no single declaration of %s" % (path, name))
    params = [line for line in lines if re.match(r"  localparam ", line)]
    return body, declarations, params


def state_cut_module(mutant, row, gate_file, p):
    cut = STATE_CUT[mutant]
    kept = cut["registers"] + cut["wires"]
    copies = {}
    for name, path in (("gold", row["file"]), ("gate", gate_file)):
        copies[name] = state_cut_text(path, cut)
    if copies["gold"][0] == copies["gate"][0]:
        sys.exit("%s: the mutated line lies outside the cut" % mutant)
    declarations, params = copies["gold"][1], copies["gold"][2]
    free = sorted(name for name in declarations if name not in kept)
    ports = ["clk", "rst"] + [name.replace(".", "_") for name in free]
    text = ["module osd_state_cut", "  import osd_pkg::*;", "(",
            ",\n".join("    " + name for name in ports), ");", "  parameter int P = %d;" % p]
    text += params + ["  input logic clk;", "  input logic rst;"]
    text += ["  input %s %s %s %s;" % (declarations[name][:2] + (name.replace(".", "_"),)
                                       + declarations[name][2:]) for name in free]
    for copy in ("gold", "gate"):
        body = copies[copy][0]
        for name in sorted(declarations, key=len, reverse=True):
            if "." in name:
                body = body.replace(name, name.replace(".", "_"))
        body = re.sub(r"\b(%s)\b" % "|".join(kept), copy + r"_\1", body)
        text += ["  %s %s %s_%s %s;" % (declarations[name][:2] + (copy, name) + declarations[name][2:])
                 for name in kept]
        text.append(body)
    same = ["gold_%s == gate_%s" % (name, name) for name in kept if name != cut["changed"]]
    agree = "gold_%s == gate_%s" % (cut["changed"], cut["changed"])
    text += ["  logic reset_seen = 1'b0;", "  always_ff @(posedge clk) begin", "    if (rst) begin",
             "      reset_seen <= 1'b1;", "    end", "  end", "  always_comb begin",
             "    if (reset_seen) begin"]
    text += ["      assert (%s);" % check for check in same]
    text += ["      assert (!gold_%s || %s);" % (name, agree)
             for name in cut["agree_when"]]
    text += ["    end", "  end", "endmodule", ""]
    return "\n".join(text)


def prove_state_cut(mutant, row, p, work):
    gate_file = mutate(row, work)
    source = os.path.join(work, "osd_state_cut.sv")
    with open(source, "w") as handle:
        handle.write(state_cut_module(mutant, row, gate_file, p))
    return run_sby(work, "osd_state_cut", [os.path.abspath("rtl/common/osd_pkg.sv"), source], p)


def run_sby(work, top, files, p):
    config = os.path.join(work, top + ".sby")
    names = " ".join(os.path.basename(name) for name in files)
    # Undriven bits and x constants become free values before opt can pick them.
    with open(config, "w") as handle:
        handle.write("\n".join([
            "[options]", "mode prove", "depth 4", "",
            "[engines]", "smtbmc yices", "",
            "[script]", "read_slang -D SYNTHESIS %s --top %s -G P=%d" % (names, top, p),
            "proc", "check -assert", "setundef -undriven -anyseq", "prep -top %s" % top, "",
            "[files]"] + files + [""]))
    result = subprocess.run(["sby", "-f", "-d", os.path.join(work, "sby"), config],
                            capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(os.path.join(work, "proof.log"), "w") as handle:
        handle.write(log)
    return result.returncode == 0 and "DONE (PASS" in log


def module_context(lines):
    header = next(i for i, line in enumerate(lines) if line.startswith(");"))
    imports = [line.strip() for i, line in enumerate(lines)
               if re.match(r"\s*import \w+::\*;$", line) and (i < header or line.startswith("  import"))]
    params = []
    for line in lines[:header]:
        match = re.match(r"\s*parameter\s+(.*?),?\s*(//.*)?$", line)
        if match:
            params.append("  parameter %s;" % match.group(1))
    context = []
    i = header + 1
    while i < len(lines):
        if re.match(r"  (localparam|typedef|function)\b", lines[i]):
            j = i
            if lines[i].startswith("  function"):
                while lines[j] != "  endfunction":
                    j += 1
            else:
                code = lambda k: re.sub(r"//.*", "", "\n".join(lines[i:k + 1])).rstrip()
                while not code(j).endswith(";") or code(j).count("{") != code(j).count("}"):
                    j += 1
            context += lines[i:j + 1]
            i = j
        i += 1
    return header, imports, params, context


def declaration_of(lines, header, name):
    found = []
    for i, line in enumerate(lines):
        if (i < header and re.match(r"\s{4}(input|output)\b", line)) or re.match(r"  [a-z]\w*\b", line):
            match = re.match(r"\s*(?:(?:input|output)\s+)?([a-z]\w*(?:\s+signed)?)\s*((?:\[[^\]]*\]\s*)*)"
                             r"\b%s\b\s*((?:\[[^\]]*\]\s*)*)[,;]?\s*(//.*)?$" % name, line)
            if match and match.group(1).split()[0] not in ("localparam", "typedef", "function",
                                                           "assign", "parameter"):
                found.append((match.group(1), match.group(2).strip(), match.group(3).strip()))
    return found[0] if len(found) == 1 else None


def block_cut_text(path, numbers):
    with open(path) as handle:
        lines = handle.read().split("\n")
    if re.search(r"\b(golden|mutant)_", "\n".join(lines)):
        sys.exit("%s: names starting with golden_ or mutant_ clash with the cut" % path)
    header, imports, params, context = module_context(lines)
    blocks = []
    inside = set()
    for number in numbers:
        start = next((i for i in range(number - 1, header, -1)
                      if re.match(r"  always_(comb|ff @\(posedge clk\)) begin$", lines[i])), None)
        if re.match(r"  if \(.*\) begin : \w+$", lines[number - 1]):
            start = number - 1
        if start is None or block_end(lines, start) < number - 1:
            sys.exit("%s:%d: the line is not in a block at module level" % (path, number))
        blocks.append(lines[start:block_end(lines, start) + 1])
        inside |= set(range(start, block_end(lines, start) + 1))
    local = set()
    written = set()
    registers = set()
    scanned = []
    for block in blocks:
        code = [re.sub(r"//.*|begin\s*:\s*\w+", "", line) for line in block]
        for line in code:
            local |= set(re.findall(r"\bfor \(int (\w+)", line))
            local |= set(re.findall(r"^\s*(?:logic|int|bit)\b[^;=]*?\b(\w+)\s*(?:=[^;]*)?;", line))
        for line in code:
            match = re.match(r"\s*(?:assign\s+)?(\w+)\s*(?:\[[^=]*\])*(?:\.\w+)?\s*(<=|=)(?!=)", line)
            if match:
                written.add(match.group(1))
                if block[0].startswith("  always_ff"):
                    registers.add(match.group(1))
        scanned += code[1:] if block[0].startswith("  always") else code
    written -= local
    internal = set()
    for name in written:
        if not any(re.search(r"\b%s\b" % name, re.sub(r"//.*", "", line)) for i, line in enumerate(lines)
                   if i not in inside and not re.match(r"\s*logic\b[^;]*\b%s\b[^;]*;" % name, line)):
            internal.add(name)
    functions = set(re.findall(r"function automatic .*?\b(\w+)\(", "\n".join(context)))
    text = re.sub(r"\$\w+|\.\w+|\d*'[sS]?[bdhBDH]?[0-9a-fA-F_xXzZ]+|'[01xz]", " ", "\n".join(scanned))
    keywords = {"always_comb", "always_ff", "posedge", "begin", "end", "else", "if", "for", "int",
                "assign", "logic", "bit", "signed", "unsigned", "case", "endcase", "default", "return"}
    variables = {}
    for name in sorted(set(re.findall(r"\b[A-Za-z_]\w*\b", text)) - keywords - local - functions):
        if re.match(r"[A-Z][A-Z0-9_]*$", name) or re.search(r"\b%s\s*\(" % name, text):
            continue
        variables[name] = declaration_of(lines, header, name)
        if variables[name] is None:
            sys.exit("%s: no single declaration of %s, read in the block" % (path, name))
    return {"imports": imports, "params": params, "context": context, "blocks": blocks,
            "written": written, "registers": registers - local, "internal": internal,
            "variables": variables}


def block_cut_module(gold, gate, sequential):
    written = sorted(gold["written"])
    names = "|".join(written)
    next_state = not sequential and gold["blocks"][0][0].startswith("  always_ff")
    shared = sorted(name for name in gold["variables"] if name not in written or next_state)
    ports = (["clk"] if sequential else []) + shared + ["same"]
    text = ["module osd_block_cut", "  " + " ".join(gold["imports"]), "(",
            ",\n".join("    " + name for name in ports), ");"]
    text += gold["params"] + gold["context"]
    declare = lambda kind, name, alias: "  %s %s %s %s %s;" % ((kind,) + gold["variables"][name][:2]
                                                              + (alias,) + gold["variables"][name][2:])
    text += ["  input logic clk;"] if sequential else []
    text += [declare("input", name, name) for name in shared]
    text.append("  output logic same;")
    for copy, cut in (("golden", gold), ("mutant", gate)):
        text += [declare("", name, copy + "_" + name) for name in written]
        for block in cut["blocks"]:
            if next_state:
                body = ["  always_comb begin"] + ["    %s_%s = %s;" % (copy, name, name)
                                                 for name in written] + block[1:]
                body = [re.sub(r"^(\s*)(%s)\b([^=]*?)<=" % names, r"\1%s_\2\3=" % copy, line)
                        for line in body]
            else:
                body = [re.sub(r"(?<![\w.])(%s)\b" % names, copy + r"_\1", line) for line in block]
                body = [re.sub(r"(begin\s*:\s*)(\w+)", r"\1%s_\2" % copy, line) for line in body]
            text += body
    compared = [name for name in written if not (sequential and name in gold["internal"])]
    text.append("  assign same = %s;" % " && ".join(
        "golden_%s == mutant_%s" % (name, name) for name in compared))

    # A cut that reads rst is checked from its first reset on. Otherwise its
    # registers start equal in both copies, as unreset registers do in a
    # proof over the whole module.
    if sequential and "rst" in shared:
        text += ["  logic reset_seen = 1'b0;", "  always_ff @(posedge clk) begin",
                 "    if (rst) begin", "      reset_seen <= 1'b1;", "    end", "  end",
                 "  always_comb begin", "    if (reset_seen) begin", "      assert (same);",
                 "    end", "  end"]
    elif sequential:
        text += ["  logic started = 1'b0;", "  always_ff @(posedge clk) begin",
                 "    started <= 1'b1;", "  end", "  always_comb begin", "    if (!started) begin"]
        text += ["      assume (golden_%s == mutant_%s);" % (name, name)
                 for name in sorted(gold["registers"])]
        text += ["    end", "    assert (same);", "  end"]
    text += ["endmodule", ""]
    return "\n".join(text)


def prove_block_cut(mutant, row, p, work):
    gate_file = mutate(row, work)
    lines, number = mutated_line(row)
    numbers = [number]
    sizes, anchors = STATE_BLOCKS.get(mutant, ((), ()))
    sequential = p in sizes
    for anchor in anchors if sequential else ():
        found = [i + 1 for i, line in enumerate(lines) if line.strip() == anchor]
        if len(found) != 1:
            sys.exit("%s: %s does not stand exactly once in %s" % (mutant, anchor, row["file"]))
        numbers += found
    gold = block_cut_text(row["file"], numbers)
    gate = block_cut_text(gate_file, numbers)
    if gold["blocks"] == gate["blocks"] or gold["written"] != gate["written"] \
            or gold["variables"] != gate["variables"]:
        sys.exit("%s: the copies differ outside the block, or the block's variables differ" % mutant)
    source = os.path.join(work, "osd_block_cut.sv")
    with open(source, "w") as handle:
        handle.write(block_cut_module(gold, gate, sequential))
    with open(FILE_LIST) as handle:
        packages = [os.path.abspath(line.strip()) for line in handle
                    if line.strip().endswith("_pkg.sv")]
    if sequential:
        return run_sby(work, "osd_block_cut", packages + [source], p)
    return run_sat(work, [
        "read_slang -D SYNTHESIS %s %s --top osd_block_cut -G P=%d" % (" ".join(packages), source, p),
        "proc", "check -assert", "setundef -undriven -anyseq", "flatten", "opt",
        "sat -verify -prove same 1"])


def prove(mutant, row, module, from_top, p, work):
    if p in BLOCK_CUT.get(mutant, ()):
        return prove_block_cut(mutant, row, p, work)
    if mutant in CUT:
        return prove_cut(mutant, row, work)
    if mutant in STATE_CUT:
        return prove_state_cut(mutant, row, p, work)
    sys.exit("%s: no proof at P = %d" % (mutant, p))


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
    parser.add_argument("--size", type=int, action="append",
                        help="run at this P instead of the sizes of PROOFS")
    args = parser.parse_args()
    with open(TABLE) as handle:
        rows = {r["id"]: r for r in csv.DictReader(handle, delimiter="\t")}
    failures = 0
    for mutant in args.ids:
        row = rows[mutant]
        module, from_top, sizes = PROOFS[mutant]
        for p in args.size or sizes:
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
