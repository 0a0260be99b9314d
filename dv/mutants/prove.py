#!/usr/bin/env python3
"""Sequential equivalence of a unit and its mutant"""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import time

import mutants
import run

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(HERE))
PROOFS = os.path.join(HERE, "proofs")
STUBS = os.path.join(HERE, "ram_stubs.v")

# Ports of the RAM wrappers, which the proof cuts out of both designs
RAM_INPUTS = {
    "mtm_ram_sp": ("en", "we", "addr", "wdata", "wmask"),
    "mtm_ram_2p": ("wr_en", "wr_addr", "wr_data", "rd_en", "rd_addr"),
}
RAM_OUTPUTS = {"mtm_ram_sp": ("rdata",), "mtm_ram_2p": ("rd_data",)}

# A RAM acts the same in both designs when these terms agree
RAM_RULES = {
    "mtm_ram_sp": ("{g}en == {m}en",
                   "!{g}en || ({g}we == {m}we && {g}addr == {m}addr)",
                   "!({g}en && {g}we) || ({g}wmask == {m}wmask && "
                   "({g}wdata & {g}wmask) == ({m}wdata & {m}wmask))"),
    "mtm_ram_2p": ("{g}wr_en == {m}wr_en",
                   "!{g}wr_en || ({g}wr_addr == {m}wr_addr && {g}wr_data == {m}wr_data)",
                   "{g}rd_en == {m}rd_en",
                   "!{g}rd_en || {g}rd_addr == {m}rd_addr"),
}


# Induction over a miter of both designs, or the synthesis flow's equivalence check
METHODS = ("induction", "synthesis")


class ProofError(Exception):
    pass


def run_limited(command, log_path, timeout, cwd=None, environment=None):
    """Run a command into a log and return its exit status, failing after timeout seconds"""
    status = mutants.run_limited(command, log_path, timeout, cwd, environment)
    if status is None:
        raise ProofError("no answer within %d s, see %s" % (timeout, os.path.relpath(log_path)))
    return status


def read_spec(path):
    """Return the top module, parameters and relaxed registers of a proof"""
    spec = {"top": None, "method": "induction", "params": [], "relax": []}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 2)
            if words[0] == "top" and len(words) == 2:
                spec["top"] = words[1]
            elif words[0] == "method" and len(words) == 2 and words[1] in METHODS:
                spec["method"] = words[1]
            elif words[0] == "param" and len(words) == 3:
                spec["params"].append((words[1], words[2]))
            elif words[0] == "relax" and len(words) == 3:
                spec["relax"].append((re.compile(words[1]), words[2]))
            else:
                raise ProofError("%s:%d: cannot read %r" % (path, number, line))
    if not spec["top"]:
        raise ProofError("%s names no top module" % path)
    if spec["method"] == "synthesis" and spec["relax"]:
        raise ProofError("%s: the synthesis check cannot relax a register" % path)
    return spec


def source_files(root):
    """Return the RTL files of the top-level list, without the RAM wrappers"""
    files = []

    def walk(list_path):
        with open(list_path) as handle:
            for line in handle:
                line = line.split("//", 1)[0].strip()
                if not line or line.startswith("+incdir+"):
                    continue
                if line.startswith("-f "):
                    walk(os.path.join(root, line[3:].strip()))
                elif not line.endswith(("mtm_ram_sp.v", "mtm_ram_2p.v", "mtm_top.v")):
                    files.append(os.path.join(root, line))

    walk(os.path.join(root, "rtl", "mtm_top.f"))
    return files


def flatten(root, spec, name, folder):
    """Flatten one design, cut out its RAMs and show every register as an output"""
    top = spec["top"]
    chparams = " ".join("-chparam %s %s" % pair for pair in spec["params"])
    script = "\n".join([
        "read_verilog -sv -DSYNTHESIS -I%s %s %s" % (
            os.path.join(root, "rtl", "include"), STUBS, " ".join(source_files(root))),
        "hierarchy -check -top %s %s" % (top, chparams),
        "blackbox mtm_ram_sp mtm_ram_2p $paramod*mtm_ram_sp $paramod*mtm_ram_2p",
        "proc",
        "flatten",
        "memory -nomap -nordff",
        "memory_map",
        "setundef -zero",
        "opt_clean",
        "tee -q -o %s select -list %s/x:*" % (os.path.join(folder, name + ".ports"), top),
        "expose -evert %s/t:*mtm_ram_sp %s/t:*mtm_ram_2p" % (top, top),
        "expose -dff %s" % top,
        "rename %s %s" % (top, name),
        "write_verilog -noattr %s" % os.path.join(folder, name + ".v"),
        "write_json %s" % os.path.join(folder, name + ".json"),
    ]) + "\n"
    script_path = os.path.join(folder, name + ".ys")
    with open(script_path, "w") as handle:
        handle.write(script)
    with open(os.path.join(folder, name + ".log"), "w") as log:
        status = subprocess.call(["yosys", "-q", "-s", script_path], stdout=log,
                                 stderr=subprocess.STDOUT)
    if status != 0 or not os.path.getsize(os.path.join(folder, name + ".json")):
        raise ProofError("flattening %s failed, see %s.log" % (name, name))

    # Every register must be an output, or its state would go unconstrained
    with open(os.path.join(folder, name + ".v")) as handle:
        text = handle.read()
    declared = re.findall(r"^\s*reg\s+(?:\[[^\]]*\]\s*)?(\S+)\s*;", text, re.M)
    shown = set(re.findall(r"^\s*output\s+(?:\[[^\]]*\]\s*)?(\S+)\s*;", text, re.M))
    hidden = [register for register in declared if register not in shown]
    if hidden:
        raise ProofError("%s: registers not shown as outputs: %s" % (name, " ".join(hidden[:10])))

    # Sort the ports: the unit's own, the RAMs' cut pins and the registers
    with open(os.path.join(folder, name + ".json")) as handle:
        module = json.load(handle)["modules"][name]
    os.remove(os.path.join(folder, name + ".json"))
    with open(os.path.join(folder, name + ".ports")) as handle:
        own = {line.strip().split("/", 1)[1] for line in handle if "/" in line}
    ports = {"input": [], "output": [], "ram": {}, "register": []}
    for port, info in module["ports"].items():
        width = len(info["bits"])
        if port in own:
            ports[info["direction"]].append((port, width))
            continue
        instance, _, pin = port.rpartition(".")
        kind = next((kind for kind in RAM_INPUTS
                     if pin in RAM_INPUTS[kind] + RAM_OUTPUTS[kind] + ("clk",)), None)
        if kind and instance:
            ports["ram"].setdefault(instance, {"pins": {}, "kind": None})
            ports["ram"][instance]["pins"][pin] = (port, width, info["direction"])
        elif info["direction"] == "output":
            ports["register"].append((port, width))
        else:
            raise ProofError("%s: unexpected input %s" % (name, port))
    for instance, ram in ports["ram"].items():
        pins = set(ram["pins"])
        ram["kind"] = next((kind for kind in RAM_INPUTS
                            if set(RAM_INPUTS[kind]) <= pins), None)
        if ram["kind"] is None:
            raise ProofError("%s: cannot tell the RAM kind of %s" % (name, instance))
    return ports


def escape(name):
    return "\\%s " % name


def write_miter(folder, spec, gold, gate):
    """Write the miter: shared inputs, one assertion per register and output"""
    declarations = []
    gold_pins = []
    gate_pins = []
    asserts = []
    assumes = []
    inputs = []

    # Shared unit inputs and RAM read data
    for port, width in gold["input"]:
        if port == "clk":
            gold_pins.append((port, "clk"))
            gate_pins.append((port, "clk"))
            continue
        wire = "in_%d" % len(inputs)
        inputs.append("    // %s\n    input wire [%d:0] %s" % (port, width - 1, wire))
        gold_pins.append((port, wire))
        gate_pins.append((port, wire))

    # Unit outputs
    for index, (port, width) in enumerate(gold["output"]):
        declarations.append("  wire [%d:0] g_out_%d, m_out_%d;  // %s"
                            % (width - 1, index, index, port))
        gold_pins.append((port, "g_out_%d" % index))
        gate_pins.append((port, "m_out_%d" % index))
        asserts.append(("output %s" % port, "g_out_%d == m_out_%d" % (index, index)))

    # RAM pins
    for ram_index, (instance, ram) in enumerate(sorted(gold["ram"].items())):
        other = gate["ram"].get(instance)
        if not other or other["kind"] != ram["kind"]:
            raise ProofError("RAM %s is not in both designs" % instance)
        for pin, (port, width, direction) in sorted(ram["pins"].items()):
            wire = "ram%d_%s" % (ram_index, pin)
            if pin == "clk":
                declarations.append("  wire g_%s, m_%s;" % (wire, wire))
                gold_pins.append((port, "g_" + wire))
                gate_pins.append((port, "m_" + wire))
            elif direction == "input":
                inputs.append("    // %s\n    input wire [%d:0] %s" % (port, width - 1, wire))
                gold_pins.append((port, wire))
                gate_pins.append((other["pins"][pin][0], wire))
            else:
                declarations.append("  wire [%d:0] g_%s, m_%s;" % (width - 1, wire, wire))
                gold_pins.append((port, "g_" + wire))
                gate_pins.append((other["pins"][pin][0], "m_" + wire))
        for rule in RAM_RULES[ram["kind"]]:
            asserts.append(("RAM %s" % instance, rule.format(
                g="g_ram%d_" % ram_index, m="m_ram%d_" % ram_index)))

    # Registers, equal unless the proof relaxes them
    gate_registers = dict(gate["register"])
    wires = {}
    relaxed_used = set()
    for index, (port, width) in enumerate(gold["register"]):
        if gate_registers.get(port) != width:
            continue
        wires[port] = index
        declarations.append("  wire [%d:0] g_reg_%d, m_reg_%d;  // %s"
                            % (width - 1, index, index, port))
        gold_pins.append((port, "g_reg_%d" % index))
        gate_pins.append((port, "m_reg_%d" % index))
        assumes.append("g_reg_%d == m_reg_%d" % (index, index))

    def substitute(expression, port):
        def replace(match):
            side, name = match.group(1), match.group(2) or port
            if name not in wires:
                raise ProofError("relation names %s, which is not a register in both" % name)
            return "%s_reg_%d" % ("g" if side == "gold" else "m", wires[name])
        return "(%s)" % re.sub(r"\{(gold|gate)(?::([^}]+))?\}", replace, expression)

    for port, index in wires.items():
        relation = next(((pattern, text) for pattern, text in spec["relax"]
                         if pattern.search(port)), None)
        if relation:
            relaxed_used.add(relation[0].pattern)
            asserts.append(("register %s" % port, substitute(relation[1], port)))
        else:
            asserts.append(("register %s" % port, "g_reg_%d == m_reg_%d" % (index, index)))
    unused = [pattern.pattern for pattern, _ in spec["relax"]
              if pattern.pattern not in relaxed_used]
    if unused:
        raise ProofError("no register matches %s" % ", ".join(unused))
    skipped = sorted(set(dict(gold["register"])) ^ set(gate_registers))

    # Assemble the module
    text = "module miter (\n    input wire clk%s\n);\n\n" % "".join(
        ",\n" + line for line in inputs)
    text += "\n".join(declarations) + "\n\n"
    for module, pins in (("gold", gold_pins), ("gate", gate_pins)):
        text += "  %s u_%s (\n%s\n  );\n\n" % (module, module, ",\n".join(
            "      .%s(%s)" % (escape(port), wire) for port, wire in pins))
    text += "  // Start both designs from the same state\n"
    text += "  reg start = 1'b1;\n\n  always @(posedge clk) begin\n    start <= 1'b0;\n  end\n\n"
    text += "  always @(*) begin\n    if (start) begin\n"
    text += "".join("      assume (%s);\n" % term for term in assumes)
    text += "    end\n"
    for label, term in asserts:
        text += "    // %s\n    assert (%s);\n" % (label, term)
    text += "  end\n\nendmodule\n"
    with open(os.path.join(folder, "miter.sv"), "w") as handle:
        handle.write(text)
    return len(wires), len(asserts), skipped


def prove_by_induction(args, spec, tree, folder, start):
    """Prove the miter of the unit and its mutant by induction from a common state"""
    gold = flatten(REPO, spec, "gold", folder)
    gate = flatten(tree, spec, "gate", folder)
    print("prove: flattened %s in %.0f s" % (spec["top"], time.monotonic() - start), flush=True)
    registers, checks, skipped = write_miter(folder, spec, gold, gate)
    for port in skipped:
        print("prove: register %s is in one design only, not compared" % port)
    print("prove: %d registers, %d RAMs, %d assertions" % (
        registers, len(gold["ram"]), checks), flush=True)

    # Run the induction
    with open(os.path.join(folder, "proof.sby"), "w") as handle:
        handle.write("[options]\nmode prove\ndepth %d\n\n[engines]\n%s\n\n"
                     "[script]\nread_verilog -formal miter.sv\nread_verilog gold.v\n"
                     "read_verilog gate.v\nprep -top miter\n\n[files]\nmiter.sv\n"
                     "gold.v\ngate.v\n" % (args.depth, args.engine))
    status = run_limited(["sby", "-f", "proof.sby"], os.path.join(folder, "sby.log"),
                         args.timeout, cwd=folder)
    with open(os.path.join(folder, "sby.log")) as handle:
        text = handle.read()
    if status != 0 or "DONE (PASS" not in text:
        failed = sorted(set(re.findall(r"Assert failed in miter: .*?(\S+)$", text, re.M)))
        raise ProofError("induction did not pass (see %s)%s" % (
            os.path.relpath(os.path.join(folder, "sby.log")),
            ": " + " ".join(failed) if failed else ""))
    return "induction depth %d" % args.depth


def check_netlist(args, spec, tree, folder, start):
    """Synthesize the unit, then check its netlist against the unit and against the mutant

    Both checks passing shows that one netlist implements both RTL versions.
    """
    top = spec["top"]
    settings = ["TOP=" + top, "SYNTH_THREADS=1", "EQUIV_THREADS=1",
                "EQUIV_BUDGET=%d" % args.timeout]
    if spec["params"]:
        settings.append("SYNTH_PARAMS=" + " ".join("%s=%s" % pair for pair in spec["params"]))

    # Keep the settings of a calling make out of the runs below
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    def step(label, root, target, build):
        log = os.path.join(folder, "%s_%s.log" % (os.path.basename(build), target))
        status = run_limited(["make", "-C", root, target, "BUILD=" + build] + settings,
                             log, args.timeout + 600, environment=environment)
        if status != 0:
            raise ProofError("%s failed (exit %d), see %s" % (label, status,
                                                              os.path.relpath(log)))
        print("prove: %s passed, %.0f s" % (label, time.monotonic() - start), flush=True)

    unit_build = os.path.join(folder, "unit")
    step("synthesis of %s" % top, REPO, "synth", unit_build)
    step("netlist against the unit", REPO, "equiv", unit_build)

    # Check the unit's own netlist, with its synthesis stages, against the mutant
    mutant_build = os.path.join(folder, "mutant")
    netlist_folder = os.path.join(mutant_build, "synth", top)
    os.makedirs(netlist_folder)
    source = os.path.join(unit_build, "synth", top)
    shutil.copy(os.path.join(source, top + ".v"), netlist_folder)
    shutil.copytree(os.path.join(source, "stages"), os.path.join(netlist_folder, "stages"))
    step("netlist against the mutant", tree, "equiv", mutant_build)
    return "synthesis equivalence check"


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant equivalent to the unit.")
    parser.add_argument("id", help="mutant id, with its relation file in dv/mutants/proofs")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--out", default=os.path.join(REPO, "build", "mutants", "proofs"))
    parser.add_argument("--depth", type=int, default=1, help="induction depth")
    parser.add_argument("--timeout", type=int, default=3600,
                        help="seconds for the solver or for each equivalence check")
    parser.add_argument("--engine", default="smtbmc bitwuzla", help="SymbiYosys engine line")
    args = parser.parse_args()
    start = time.monotonic()

    try:
        rows = {row["id"]: row for row in mutants.read_table(args.table)}
        if args.id not in rows:
            raise ProofError("%s is not in the table" % args.id)
        spec = read_spec(os.path.join(PROOFS, args.id + ".rel"))
        folder = os.path.abspath(os.path.join(args.out, args.id))
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)

        # Apply the mutant to a copy
        tree, line = run.make_tree(rows[args.id], folder)
        if line < 0:
            raise ProofError("the line of %s is gone" % args.id)
        print("prove: %s applied at %s:%d, %s of %s" % (
            args.id, rows[args.id]["file"], line,
            "synthesis check" if spec["method"] == "synthesis" else "induction", spec["top"]),
            flush=True)

        if spec["method"] == "synthesis":
            method = check_netlist(args, spec, tree, folder, start)
        else:
            method = prove_by_induction(args, spec, tree, folder, start)
    except (ProofError, mutants.TableError, OSError) as error:
        print("prove: FAIL %s: %s after %.0f s" % (args.id, error, time.monotonic() - start))
        return 1
    print("prove: PASS %s equivalent to its unit, %s, %.0f s" % (
        args.id, method, time.monotonic() - start))
    return 0


if __name__ == "__main__":
    sys.exit(main())
