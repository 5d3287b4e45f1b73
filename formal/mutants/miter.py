#!/usr/bin/env python3
"""Build the equivalence miter of a surviving mutant for SymbiYosys."""

import argparse
import csv
import importlib.util
import json
import os
import re
import shutil
import subprocess
import sys

PROOFS = "formal/mutants/proofs.tsv"
MITER = "mrl_mutant_miter"
SUFFIX = "_mutant"
TIMEOUT_SECONDS = 1800


def load_mutants():
    """Load scripts/mutants.py, so the fault lands on the line that make mutants picks."""
    spec = importlib.util.spec_from_file_location("mutants", "scripts/mutants.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def read_proofs():
    with open(PROOFS) as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def read_list(path):
    with open(path) as handle:
        return [line.strip() for line in handle
                if line.strip() and not line.strip().startswith(("#", "//", "+", "-"))]


def parameters(text):
    if text.strip() in ("", "-"):
        return []
    return [item.split("=", 1) for item in text.split()]


def ports(top, files, overrides, work):
    """Read the ports and the register names of the original unit's top module from Yosys."""
    options = " ".join(f"-G {name}={value}" for name, value in overrides)
    script = (f"read_slang -DSYNTHESIS --top {top} {options} {' '.join(files)}; proc; "
              f"write_json {work}/ports.json")
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"miter: FAILED, Yosys could not read {top}:\n{result.stderr}{result.stdout}")
    with open(os.path.join(work, "ports.json")) as handle:
        modules = json.load(handle)["modules"]
    tops = [body for body in modules.values() if int(body.get("attributes", {}).get("top", "0"), 2)]
    if len(tops) != 1:
        sys.exit(f"miter: FAILED, no single top module {top} in the Yosys netlist")
    found = [(name, port["direction"], len(port["bits"])) for name, port in tops[0]["ports"].items()]
    names = [name for name, _, _ in found]
    if "i_clk" not in names or "i_rst_n" not in names:
        sys.exit(f"miter: FAILED, {top} has no i_clk or i_rst_n port")

    # Name the registers by the nets on their flop outputs
    flop_bits = set()
    for cell in tops[0]["cells"].values():
        if "dff" in cell["type"] and "Q" in cell["connections"]:
            flop_bits.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
    registers = sorted(name for name, net in tops[0]["netnames"].items()
                       if not net.get("hide_name") and name not in names and "." not in name
                       and all(bit in flop_bits for bit in net["bits"]))
    return found, registers


def copy_with_fault(mutants, row, copy):
    """Copy the tracked RTL and apply the row as make mutants does; return the changed file."""
    shutil.rmtree(copy, ignore_errors=True)
    tracked = subprocess.run(["git", "ls-files", "rtl"], capture_output=True, text=True,
                             check=True).stdout.split()
    for path in tracked:
        os.makedirs(os.path.dirname(os.path.join(copy, path)), exist_ok=True)
        shutil.copy2(path, os.path.join(copy, path))
    if not mutants.apply_fault(copy, row):
        sys.exit(f"miter: FAILED, the line of mutant {row['id']} is gone from {row['file']}")
    changed = []
    for path in tracked:
        with open(path) as original, open(os.path.join(copy, path)) as mutated:
            if original.read() != mutated.read():
                changed.append(path)
    if len(changed) != 1:
        sys.exit(f"miter: FAILED, mutant {row['id']} changed {len(changed)} files")
    return changed[0]


def rename_modules(copy, files, work):
    """Give every module of the mutated copy its own name, so both copies elaborate together."""
    texts = {}
    for path in files:
        with open(os.path.join(copy, path)) as handle:
            texts[path] = handle.read()
    names = set()
    for text in texts.values():
        names.update(re.findall(r"^\s*module\s+(\w+)", text, re.M))
    pattern = re.compile(r"\b(" + "|".join(sorted(names)) + r")\b")
    renamed = []
    for path, text in texts.items():
        target = os.path.join(work, "mutant", os.path.basename(path))
        os.makedirs(os.path.dirname(target), exist_ok=True)
        with open(target, "w") as handle:
            handle.write(pattern.sub(lambda found: found.group(1) + SUFFIX, text))
        renamed.append(target)
    return renamed


def mutated_register(row):
    found = re.match(r"\s*(\w+)\s*<=", row["old"])
    return found.group(1) if found else ""


def miter_text(proof, row, found, registers, overrides, rules):
    """Write the miter: both copies on the same inputs, reset together, outputs compared."""
    inputs = [(name, width) for name, direction, width in found if direction == "input"]
    outputs = [(name, width) for name, direction, width in found if direction == "output"]
    if not outputs:
        sys.exit(f"miter: FAILED, {proof['top']} has no outputs")

    def declare(width):
        return "logic" if width == 1 else f"logic [{width - 1}:0]"

    lines = [f"// Equivalence miter of mutant {row['id']}, written by formal/mutants/miter.py", ""]
    lines.append(f"module {MITER} (")
    lines.append(",\n".join(f"    input {declare(width)} {name}" for name, width in inputs))
    lines.append(");")
    lines.append("")
    for name, width in outputs:
        lines.append(f"  {declare(width)} gold_{name};")
        lines.append(f"  {declare(width)} mutant_{name};")
    lines.append("  logic checking_r = 1'b0;")
    lines.append("")
    setting = ""
    if overrides:
        setting = " #(" + ", ".join(f".{name}({value})" for name, value in overrides) + ")"
    for instance, module, prefix in (("u_gold", proof["top"], "gold_"),
                                     ("u_mutant", proof["top"] + SUFFIX, "mutant_")):
        connections = [f"      .{name}({name})" for name, _ in inputs]
        connections += [f"      .{name}({prefix}{name})" for name, _ in outputs]
        lines.append(f"  {module}{setting} {instance} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
        lines.append("")
    if rules:
        lines.append(rules.rstrip("\n"))
        lines.append("")
    lines.append("  always @(posedge i_clk) begin")
    lines.append("    checking_r <= 1'b1;")
    lines.append("    if (!checking_r) begin")
    lines.append("      assume (!i_rst_n);")
    lines.append("    end else begin")
    for name, _ in outputs:
        qualifier = f"compare_{name}"
        if re.search(rf"\b{qualifier}\b", rules):
            lines.append(f"      assert (!{qualifier} || gold_{name} == mutant_{name});")
        else:
            lines.append(f"      assert (gold_{name} == mutant_{name});")
    lines.append("    end")
    lines.append("  end")
    lines.append("")

    # Hold every register but the mutated one equal in both copies, to make the proof inductive
    if proof["registers"] == "equal":
        lines.append("  always @(posedge i_clk) begin")
        lines.append("    if (checking_r) begin")
        for name in registers:
            if name != mutated_register(row):
                lines.append(f"      assert (u_gold.{name} == u_mutant.{name});")
        lines.append("    end")
        lines.append("  end")
        lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def prepare(identifier, out):
    mutants = load_mutants()
    proofs = {proof["id"]: proof for proof in read_proofs()}
    rows = {row["id"]: row for row in mutants.read_table()}
    if identifier not in proofs:
        sys.exit(f"miter: FAILED, no proof of mutant {identifier} in {PROOFS}")
    if identifier not in rows:
        sys.exit(f"miter: FAILED, mutant {identifier} is not in the mutant table")
    proof = proofs[identifier]
    row = rows[identifier]
    work = os.path.abspath(os.path.join(out, f"mutant_{identifier}_src"))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    # Build the mutated copy
    print(f"miter: applying mutant {identifier} to a copy of rtl/")
    changed = copy_with_fault(mutants, row, os.path.join(work, "copy"))
    listed = read_list(proof["files"])
    if changed not in listed:
        sys.exit(f"miter: FAILED, mutant {identifier} changed {changed}, which {proof['files']} does not list")
    print(f"miter: mutated {changed}")

    # Read both copies, sharing the packages, which are never mutated
    gold = [os.path.abspath(path) for path in listed]
    packages = [path for path in listed if path.endswith("_pkg.sv")]
    modules = [path for path in listed if not path.endswith("_pkg.sv")]
    mutant = rename_modules(os.path.join(work, "copy"), modules, work)
    overrides = parameters(proof["parameters"])
    found, registers = ports(proof["top"], gold, overrides, work)

    # Write the miter and its job
    rules = ""
    if proof["rules"].strip() not in ("", "-"):
        with open(os.path.join(os.path.dirname(PROOFS), proof["rules"])) as handle:
            rules = handle.read()
    miter = os.path.join(work, "miter.sv")
    with open(miter, "w") as handle:
        handle.write(miter_text(proof, row, found, registers, overrides, rules))
    sources = gold + mutant + [miter]
    job = os.path.join(os.path.abspath(out), f"mutant_{identifier}.sby")
    with open(job, "w") as handle:
        handle.write("[options]\nmode prove\n")
        if proof["depth"] != "-":
            handle.write(f"depth {proof['depth']}\n")
        handle.write(f"timeout {TIMEOUT_SECONDS}\n\n")
        handle.write(f"[engines]\n{proof['engine']}\n\n")
        handle.write("[script]\n")
        handle.write(f"read_slang -DSYNTHESIS --top {MITER} {' '.join(sources)}\n")
        handle.write(f"prep -top {MITER}\n")

        # Start every flop of both copies from zero, so the flops without a reset match
        if proof["start"] == "zero":
            handle.write("memory_map\nopt -fast\nsetundef -zero -init\n")
        elif proof["start"] != "free":
            sys.exit(f"miter: FAILED, start {proof['start']} of mutant {identifier} is neither free nor zero")
    print(f"miter: wrote {job} ({len(packages)} shared packages, {len(mutant)} mutated modules)")
    return job


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("list")
    preparing = sub.add_parser("prepare")
    preparing.add_argument("--id", required=True)
    preparing.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.command == "list":
        print(" ".join(proof["id"] for proof in read_proofs()))
        return 0
    os.makedirs(args.out, exist_ok=True)
    prepare(args.id, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
