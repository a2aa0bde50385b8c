#!/usr/bin/env python3
# usage: dv/mutants/miter.py ID [ID...]
# proves a surviving row equivalent to the design, with the settings of its line in proofs/proofs.tsv

import json
import os
import re
import shutil
import signal
import subprocess
import sys

ROOT = os.path.realpath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.environ.get("MUTANT_TABLE", os.path.join(ROOT, "dv/mutants/table.tsv"))
PROOFS = os.environ.get("PROOF_TABLE", os.path.join(ROOT, "dv/mutants/proofs/proofs.tsv"))
PROOF_RTL = os.path.join(ROOT, "dv/mutants/proofs")
OUT = os.environ.get("MUTANT_OUT", os.path.join(ROOT, "build/mutants"))
TIMEOUT = int(os.environ.get("PROOF_TIMEOUT", "600"))


def read_tsv(path):
    rows = {}
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            rows[fields[0]] = fields
    return rows


def locate(path, hint, old):
    with open(path) as handle:
        lines = handle.read().split("\n")
    matches = [n + 1 for n, text in enumerate(lines) if text == old]
    if not matches:
        raise SystemExit(f"old text not found in {path}")
    distances = sorted((abs(n - hint), n) for n in matches)
    if len(distances) > 1 and distances[0][0] == distances[1][0]:
        raise SystemExit(f"old text ambiguous in {path} near line {hint}")
    return lines, distances[0][1]


def module_of(path):
    with open(path) as handle:
        for text in handle:
            found = re.match(r"\s*module\s+(\w+)", text)
            if found:
                return found.group(1)
    raise SystemExit(f"no module in {path}")


def source_files():
    files = sorted(
        os.path.join(ROOT, "rtl", name)
        for name in os.listdir(os.path.join(ROOT, "rtl"))
        if name.startswith("hl_") and name.endswith(".v")
    )
    with open(os.path.join(ROOT, "rtl/macros.f")) as handle:
        files += [os.path.join(ROOT, name.strip()) for name in handle if name.strip()]
    files += sorted(
        os.path.join(PROOF_RTL, name) for name in os.listdir(PROOF_RTL) if name.endswith(".v")
    )
    return files


def rename(text, names):
    for name in names:
        text = re.sub(r"\b%s\b" % name, name + "_mutant", text)
    return text


def descendants(root):
    parents = {}
    for entry in os.listdir("/proc"):
        try:
            with open(f"/proc/{entry}/stat") as handle:
                parents[int(entry)] = int(handle.read().rsplit(")", 1)[1].split()[1])
        except (ValueError, OSError):
            continue
    found = [root]
    for pid in found:
        found += [child for child, parent in parents.items() if parent == pid]
    return [pid for pid in found[1:] if pid in parents]


def run(command, work, log):
    with open(os.path.join(work, log), "w") as handle:
        process = subprocess.Popen(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            # sby starts its engines in sessions of their own
            for pid in descendants(process.pid):
                os.kill(pid, signal.SIGKILL)
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"\nstopped after {TIMEOUT} s\n")
            return 1


def slang_params(params):
    return " ".join(f"-G {item}" for item in params)


def prove(row_id, table, proofs):
    if row_id not in proofs:
        raise SystemExit(f"{row_id}: no entry in {PROOFS}")
    _, file_name, hint, old, new = table[row_id][:5]
    _, top, params, chain, clocks, engine, depth, free, invariant = proofs[row_id][:9]
    params = [] if params == "-" else params.split(",")
    chain = [] if chain == "-" else chain.split(",")
    free = [] if free == "-" else free.split(",")
    work = os.path.join(OUT, "miter-" + row_id)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    # copy with the fault, and each module above it up to the proof top
    path = os.path.join(ROOT, file_name)
    lines, line = locate(path, int(hint), old)
    lines[line - 1] = new
    row_module = module_of(path)
    renamed = [row_module] + chain
    copies = {row_module: "\n".join(lines)}
    sources = source_files()
    for name in chain:
        holder = [f for f in sources if module_of(f) == name]
        if len(holder) != 1:
            raise SystemExit(f"{row_id}: module {name} not found once")
        with open(holder[0]) as handle:
            copies[name] = handle.read()
    gate_files = []
    for name, text in copies.items():
        gate = os.path.join(work, name + "_mutant.v")
        with open(gate, "w") as handle:
            handle.write(rename(text, renamed))
        gate_files.append(gate)

    # ports and registers of the unchanged top at the proof's parameters
    include = "-I " + os.path.join(ROOT, "rtl")
    script = (f"read_slang {include} --top {top} {slang_params(params)} {' '.join(sources)}; "
              f"prep -top {top}; flatten; opt_clean; write_json gold.json")
    if run(["yosys", "-q", "-p", script], work, "ports.log") != 0:
        raise SystemExit(f"{row_id}: yosys could not read {top} ({work}/ports.log)\n"
                         + open(os.path.join(work, "ports.log")).read()[-2000:])
    with open(os.path.join(work, "gold.json")) as handle:
        design = json.load(handle)["modules"][top]

    ports = design["ports"]
    bits = {}
    for name, net in design["netnames"].items():
        if net.get("hide_name") or "$" in name:
            continue
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int):
                bits.setdefault(bit, []).append((name, index + net.get("offset", 0), net))
    state = set()
    for cell in design["cells"].values():
        if "ff" not in cell["type"] and cell["type"] != "$anyinit":
            continue
        for bit in cell["connections"]["Q"]:
            names = bits.get(bit, [])
            if not names:
                raise SystemExit(f"{row_id}: a register bit of {top} has no name")
            name, index, net = min(names, key=lambda item: (item[0].count("."), item[0]))
            if net.get("upto"):
                raise SystemExit(f"{row_id}: {name} is declared upto")
            state.add((name, index, len(net["bits"])))
    registers = {}
    for name, index, size in sorted(state):
        registers.setdefault(name, [size, []])[1].append(index)
    for name, (size, indices) in registers.items():
        registers[name] = [None] if len(indices) == size else indices
    for cell in design["cells"].values():
        if cell["type"] == "$mem_v2":
            name = cell["parameters"]["MEMID"].lstrip("\\")
            size = int(cell["parameters"]["SIZE"], 2)
            offset = int(cell["parameters"]["OFFSET"], 2)
            registers[name] = list(range(offset, offset + size))
    for name in free:
        if name not in registers:
            raise SystemExit(f"{row_id}: free register {name} is not a register of {top}")

    def reference(copy, name, index):
        parts = []
        for part in name.split("."):
            parts.append(part if re.fullmatch(r"\w+(\[\d+\])*", part) else "\\" + part + " ")
        text = copy + "." + ".".join(parts)
        return text if index is None else f"{text}[{index}]"

    # miter
    inputs = [n for n, p in ports.items() if p["direction"] == "input"]
    outputs = [n for n, p in ports.items() if p["direction"] == "output"]
    if [n for n, p in ports.items() if p["direction"] not in ("input", "output")]:
        raise SystemExit(f"{row_id}: inout ports are not handled")
    width = {n: len(p["bits"]) for n, p in ports.items()}
    text = ["module hl_miter ("]
    text.append(",\n".join(f"    input wire [{width[n] - 1}:0] {n}" for n in inputs))
    text.append(");")
    for name in outputs:
        text.append(f"  wire [{width[name] - 1}:0] gold_{name};")
        text.append(f"  wire [{width[name] - 1}:0] gate_{name};")
    parameters = ", ".join(".{}({})".format(*item.split("=", 1)) for item in params)
    parameters = f" #({parameters})" if parameters else ""
    for copy, module in (("gold", top), ("gate", top + ("_mutant" if top in renamed else ""))):
        connections = [f".{n}({n})" for n in inputs] + [f".{n}({copy}_{n})" for n in outputs]
        text.append(f"  {module}{parameters} {copy} (" + ", ".join(connections) + ");")
    text.append("  reg first = 1'b1;")
    text.append("  always @(posedge clk) first <= 1'b0;")
    text.append("  always @* begin")
    text.append("    if (first) begin")
    if "rst_n" in inputs:
        text.append("      assume (!rst_n);")
    for name, indices in registers.items():
        for index in indices:
            text.append(f"      assume ({reference('gold', name, index)} == "
                        f"{reference('gate', name, index)});")
    text.append("    end else begin")
    for name, indices in registers.items():
        if name in free:
            continue
        for index in indices:
            text.append(f"      assert ({reference('gold', name, index)} == "
                        f"{reference('gate', name, index)});")
    if invariant != "-":
        text.append(f"      assert ({invariant});")
    text.append("    end")
    for name in outputs:
        text.append(f"    assert (gold_{name} == gate_{name});")
    text.append("    cover (!first);")
    text.append("  end")
    text.append("endmodule")
    with open(os.path.join(work, "hl_miter.sv"), "w") as handle:
        handle.write("\n".join(text) + "\n")

    engines = {"pdr": "abc pdr", "induction": "smtbmc yices", "shared": "smtbmc yices"}
    if engine not in engines:
        raise SystemExit(f"{row_id}: unknown engine {engine}")
    all_files = sources + gate_files + [os.path.join(work, "hl_miter.sv")]
    if engine == "shared":
        passed = prove_shared(work, include, top, params, sources, gate_files, renamed,
                              clocks == "gated")
    else:
        passed = prove_miter(work, include, clocks, engines[engine], depth, all_files)
    kind = f"{engine}, {engines[engine]}, depth {depth}"
    print(f"{row_id} {'proven' if passed else 'not proven'} ({top}, {kind}, "
          f"{len(registers)} registers, {work})")
    return passed


def sby_run(work, task, options, script):
    with open(os.path.join(work, task + ".sby"), "w") as handle:
        handle.write("\n".join(["[options]"] + options + ["", "[script]"] + script) + "\n")
    code = run(["sby", "-f", task + ".sby"], work, task + ".log")
    with open(os.path.join(work, task + ".log")) as handle:
        return code == 0 and re.search(r"DONE \(PASS", handle.read()) is not None


# both copies from one arbitrary state, run side by side
def prove_miter(work, include, clocks, engine, depth, all_files):
    script = [
        f"read_slang {include} --top hl_miter " + " ".join(all_files),
        "prep -top hl_miter",
        "check -assert",
        "flatten",
        "memory_map" if engine == "abc pdr" else "opt_clean",
        "opt -keepdc",
        "setundef -anyseq",
    ]
    multiclock = "multiclock " + {"gated": "on", "single": "off"}[clocks]
    prove = [multiclock, "mode prove", f"depth {depth}", "", "[engines]", engine]
    # the cover run fails when the assumptions leave no trace past the first cycle
    cover = [multiclock, "mode cover", "depth 2", "", "[engines]", "smtbmc yices"]
    return sby_run(work, "prove", prove, script) and sby_run(work, "cover", cover, script)


# registers and memories of both copies become shared inputs, and one state and
# one input must give the same outputs, next state and clock gate enables
# a gated clock is compared through the enable into its latch, because the latch
# stays a separate state in each copy
def prove_shared(work, include, top, params, sources, gate_files, renamed, gated):
    gate_top = top + "_mutant" if top in renamed else top
    read = f"read_verilog -defer -sv {include} "
    chparam = [f"chparam -set {item.replace('=', ' ', 1)} " for item in params]
    script = [read + " ".join(sources)]
    script += [line + top for line in chparam]
    script += [
        f"prep -top {top}",
        "check -assert",
        "flatten",
        f"rename {top} gold",
        "design -stash gold",
        read + " ".join(sources + gate_files),
    ]
    script += [line + gate_top for line in chparam]
    script += [
        f"prep -top {gate_top}",
        "check -assert",
        "flatten",
        f"rename {gate_top} gate",
        "design -stash gate",
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "memory_map",
        "opt_clean",
        "dffunmap",
        "expose -evert-dff t:$dff",
    ] + (["expose t:$dlatch %ci:+[D] w:* %i", "delete -port o:*.c"] if gated else []) + [
        "opt_clean",
        "miter -equiv -flatten -make_assert gold gate hl_miter",
        "hierarchy -top hl_miter",
        "opt -keepdc",
        "setundef -anyseq",
    ]
    return sby_run(work, "prove", ["mode prove", "depth 1", "", "[engines]", "smtbmc yices"], script)


def main():
    if len(sys.argv) < 2:
        raise SystemExit("usage: dv/mutants/miter.py ID [ID...]")
    table = read_tsv(TABLE)
    proofs = read_tsv(PROOFS)
    failed = [row_id for row_id in sys.argv[1:] if not prove(row_id, table, proofs)]
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
