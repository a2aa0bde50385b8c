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
CUT_RTL = os.path.join(PROOF_RTL, "cut")
OUT = os.environ.get("MUTANT_OUT", os.path.join(ROOT, "build/mutants"))
TIMEOUT = int(os.environ.get("PROOF_TIMEOUT", "600"))
STATIC_LOCALS = "delete w:*.advance.* w:*.state_bits.* %u %ci1 t:$dff t:$dlatch %u %i"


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


# RAM wrappers of the cut engine, whose inputs are compared and whose read_data is shared
def cut_modules():
    modules = {}
    for name in sorted(os.listdir(CUT_RTL)):
        with open(os.path.join(CUT_RTL, name)) as handle:
            text = handle.read()
        inputs = re.findall(r"^\s*\(\* keep \*\) input wire (?:\[[^\]]*\] )?(\w+)", text, re.M)
        modules[module_of(os.path.join(CUT_RTL, name))] = {
            "file": os.path.join(CUT_RTL, name),
            "inputs": inputs,
        }
    return modules


def cut_source_files(modules):
    replaced = {os.path.basename(item["file"]) for item in modules.values()}
    with open(os.path.join(ROOT, "rtl/macros.f")) as handle:
        macros = {os.path.join(ROOT, name.strip()) for name in handle if name.strip()}
    files = [f for f in source_files() if f not in macros and not (
        os.path.dirname(f) == os.path.join(ROOT, "rtl") and os.path.basename(f) in replaced)]
    return files + [item["file"] for item in modules.values()]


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


# an invariant of the form @FILE is read from dv/mutants/proofs/FILE, one term a line, and
# the terms are joined with &&
def invariant_text(invariant):
    if not invariant.startswith("@"):
        return invariant
    with open(os.path.join(PROOF_RTL, invariant[1:])) as handle:
        terms = [text.strip() for text in handle if text.strip() and not text.startswith("#")]
    if not terms:
        raise SystemExit(f"no terms in {invariant[1:]}")
    return " && ".join(f"({term})" for term in terms)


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
    invariant = invariant_text(invariant)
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
    cuts = cut_modules() if engine == "cut" else {}
    sources = cut_source_files(cuts) if cuts else source_files()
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
    # the reader keeps the locals of two functions as registers, which the design has not
    script = (f"read_slang {include} --top {top} {slang_params(params)} {' '.join(sources)}; "
              f"{STATIC_LOCALS}; "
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
    instances = []
    for name in design["netnames"]:
        found = re.fullmatch(r"(.+)\.cut_(\w+)", name)
        if found and found.group(2) in cuts:
            instances.append((found.group(1), cuts[found.group(2)]))
    if cuts and not instances:
        raise SystemExit(f"{row_id}: no RAM to cut in {top}")
    for name in free:
        word = re.fullmatch(r"(.+)\[(\d+)\]", name)
        if name not in registers and not (word and int(word.group(2)) in registers.get(
                word.group(1), [])):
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

    engines = {"pdr": "abc pdr", "induction": "smtbmc yices", "shared": "smtbmc yices",
               "cut": "smtbmc yices", "step": "smtbmc bitwuzla"}
    if engine not in engines:
        raise SystemExit(f"{row_id}: unknown engine {engine}")
    all_files = sources + gate_files + [os.path.join(work, "hl_miter.sv")]
    if engine == "shared":
        passed = prove_shared(work, include, top, params, sources, gate_files, renamed,
                              clocks == "gated")
    elif engine in ("cut", "step"):
        if depth != "1":
            raise SystemExit(f"{row_id}: the {engine} engine checks one step, so its depth is 1")
        passed = prove_cut(work, include, top, params, sources, gate_files, renamed, instances,
                           free, invariant, engines[engine], engine == "step")
    else:
        passed = prove_miter(work, include, clocks, engines[engine], depth, all_files)
    kind = f"{engine}, {engines[engine]}, depth {depth}"
    cut = f", {len(instances)} RAMs cut" if instances else ""
    print(f"{row_id} {'proven' if passed else 'not proven'} ({top}, {kind}, "
          f"{len(registers)} registers{cut}, {work})")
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
        STATIC_LOCALS,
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


# The copy of one side of the cut engine: the read data of each cut RAM becomes an input, clock
# gates become enables, and every register becomes an input (.q) and outputs of its next value
# (.d) and of its clock gate enable (.e).
def open_copy(source, target, name, reads):
    with open(source) as handle:
        design = json.load(handle)
    module = design["modules"][name]
    cells = module["cells"]
    ports = module["ports"]
    nets = module["netnames"]
    clk = ports["clk"]["bits"][0]
    last = max([bit for net in nets.values() for bit in net["bits"] if isinstance(bit, int)]
               + [bit for cell in cells.values() for bits in cell["connections"].values()
                  for bit in bits if isinstance(bit, int)])

    def buffer(cell_name, bits):
        nonlocal last
        out = list(range(last + 1, last + 1 + len(bits)))
        last += len(bits)
        cells[cell_name] = {
            "hide_name": 1,
            "type": "$pos",
            "parameters": {"A_SIGNED": "0", "A_WIDTH": f"{len(bits):b}",
                           "Y_WIDTH": f"{len(bits):b}"},
            "attributes": {},
            "port_directions": {"A": "input", "Y": "output"},
            "connections": {"A": bits, "Y": out},
        }
        return out

    # a port on the read data's own bits drives every alias of them, which expose -input does not
    for read in reads:
        ports[read] = {"direction": "input", "bits": nets[read]["bits"]}

    # A clock gate (a latch open while clk is low, and an AND with clk) becomes the enable of the
    # registers it clocks, so that one step is one clock cycle. The latch passes the enable of
    # the cycle to the rising edge that ends it, which is what the enable gives. The latch input
    # is a select on clk, whose low side is the enable.
    drivers = {}
    for cell_name, cell in cells.items():
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) == "output":
                for bit in bits:
                    drivers[bit] = cell
    enables = {}
    for cell_name, cell in list(cells.items()):
        if cell["type"] != "$dlatch":
            continue
        latch = cell["connections"]
        if latch["EN"] != [clk] or int(cell["parameters"]["EN_POLARITY"], 2) != 0:
            raise SystemExit(f"{cell_name}: a latch that is not a clock gate latch")
        if len(latch["Q"]) != 1:
            raise SystemExit(f"{cell_name}: a clock gate latch wider than one bit")
        enable = latch["D"][0]
        select = drivers.get(enable)
        if select and select["type"] == "$mux" and select["connections"]["S"] == [clk]:
            enable = select["connections"]["A"][0]
        enables[latch["Q"][0]] = enable
        del cells[cell_name]
        cells[cell_name] = {
            "hide_name": 1, "type": "$pos", "attributes": {},
            "parameters": {"A_SIGNED": "0", "A_WIDTH": "1", "Y_WIDTH": "1"},
            "port_directions": {"A": "input", "Y": "output"},
            "connections": {"A": [enable], "Y": latch["Q"]},
        }
    gated = {}
    for cell in cells.values():
        if cell["type"] not in ("$and", "$logic_and") or len(cell["connections"]["Y"]) != 1:
            continue
        inputs = cell["connections"]["A"] + cell["connections"]["B"]
        others = [bit for bit in inputs if bit != clk]
        if clk in inputs and len(others) == 1 and others[0] in enables:
            gated[cell["connections"]["Y"][0]] = enables[others[0]]

    # registers
    names = {}
    for net_name, net in sorted(nets.items(), key=lambda item: (
            item[1].get("hide_name", 0), item[0].count("."), item[0])):
        for index, bit in enumerate(net["bits"]):
            names.setdefault(bit, (net_name, index, net))
    for cell_name, cell in list(cells.items()):
        connections = cell["connections"]
        if "CLK" not in connections:
            continue
        if cell["type"] != "$dff":
            raise SystemExit(f"{cell_name}: a register of type {cell['type']} after dffunmap")
        if int(cell["parameters"]["CLK_POLARITY"], 2) != 1:
            raise SystemExit(f"{cell_name}: clocked on the falling edge")
        clock = connections["CLK"]
        if clock != [clk] and (len(clock) != 1 or clock[0] not in gated):
            raise SystemExit(f"{cell_name}: a clock other than clk or a clock gate of it")
        q = connections["Q"]
        net_name, index, net = names[q[0]]
        base = net_name if net["bits"] == q else \
            f"{net_name}[{index + net.get('offset', 0)}+:{len(q)}]"
        if base + ".q" in ports:
            raise SystemExit(f"{cell_name}: two registers named {base}")
        del cells[cell_name]
        ports[base + ".q"] = {"direction": "input", "bits": q}
        ports[base + ".d"] = {"direction": "output",
                              "bits": buffer(f"{cell_name}$d", connections["D"])}
        if clock != [clk]:
            ports[base + ".e"] = {"direction": "output",
                                  "bits": buffer(f"{cell_name}$e", [gated[clock[0]]])}
    for cell_name, cell in cells.items():
        if re.search(r"ff|mem|latch|^\$_?sr|anyinit", cell["type"], re.I):
            raise SystemExit(f"{cell_name}: state of type {cell['type']} left after the cut")
    with open(target, "w") as handle:
        json.dump(design, handle)


# The cut engine works as the shared engine, with three changes. The read data of each RAM
# wrapper is a shared input and every input of the wrapper (clock, enables, addresses, write
# data, sleep) is compared. This is sound, because two RAMs that start with the same contents
# and see the same port activity hold the same contents and return the same read data.
# A clock gate is compared by its enable. A free register keeps a value of its own in each
# copy, and the invariant is assumed of the present values and asserted of the next ones. The
# invariant must hold wherever the two copies are equal, which the start task checks, so it
# holds from any common start, reset included.
# The step engine (from_reset) cuts no RAM, so RAM words are registers like the others, and its
# invariant may tie them to the pipeline. Such an invariant need not hold in every common state,
# so the start task checks it after one cycle of reset from any common state instead.
def prove_cut(work, include, top, params, sources, gate_files, renamed, instances, free,
              invariant, solver, from_reset):
    gate_top = top + "_mutant" if top in renamed else top
    modules = {}
    for copy, files, module in (("gold", sources, top), ("gate", sources + gate_files, gate_top)):
        script = [
            f"read_slang {include} --top {module} {slang_params(params)} " + " ".join(files),
            STATIC_LOCALS,
            f"prep -top {module}",
            "flatten",
        ]
        for path, ram in instances:
            pattern = re.sub(r"[][]", "?", path)
            script += [f"expose w:{pattern}.{port}" for port in ram["inputs"]]
        # the read data of a cut RAM is left undriven here, and becomes an input below
        script += ["memory_map"] + (["setundef -undriven -undef"] if from_reset else []) + [
            "opt_clean", "dffunmap", f"write_json {copy}_read.json"]
        if run(["yosys", "-q", "-p", "; ".join(script)], work, copy + "_read.log") != 0:
            return False
        open_copy(os.path.join(work, copy + "_read.json"), os.path.join(work, copy + "_open.json"),
                  module, [path + ".read_data" for path, _ in instances])
        script = [
            f"read_json {copy}_open.json",
            "check -assert",
            "opt_clean",
            f"rename {module} {copy}_open",
            f"write_rtlil {copy}_open.il",
        ]
        if run(["yosys", "-q", "-p", "; ".join(script)], work, copy + "_open.log") != 0:
            return False
        with open(os.path.join(work, copy + "_open.json")) as handle:
            modules[copy] = json.load(handle)["modules"][module]

    ports = {name: (port["direction"], len(port["bits"]))
             for name, port in modules["gold"]["ports"].items()}
    if ports != {name: (port["direction"], len(port["bits"]))
                 for name, port in modules["gate"]["ports"].items()}:
        raise SystemExit("the two copies have different ports after the cut")
    signals = {port: f"s{index}" for index, port in enumerate(sorted(ports))}

    # the input that holds a register
    def register(name):
        nets = modules["gold"]["netnames"]
        if name not in nets:
            raise SystemExit(f"register {name} not found after the cut")
        for port, item in modules["gold"]["ports"].items():
            if port.endswith(".q") and item["bits"] == nets[name]["bits"]:
                return port[:-2]
        raise SystemExit(f"register {name} is not one input after the cut")

    free_registers = {register(name) for name in free}

    def present(copy, base):
        return (copy if base in free_registers else "") + signals[base + ".q"]

    def following(copy, base):
        value = copy + signals[base + ".d"]
        if base + ".e" in ports:
            value = f"({copy}{signals[base + '.e']} ? {value} : {present(copy, base)})"
        return value

    # A name may hold indices of generate blocks and memory words, and a trailing index that is
    # no part of a net name selects a bit, counted from the net's lowest index.
    def side(expression, value):
        nets = modules["gold"]["netnames"]

        def replace(found):
            name = found.group(2)
            selects = []
            while name not in nets:
                tail = re.fullmatch(r"(.+)\[(\d+)\]", name)
                if not tail:
                    break
                name = tail.group(1)
                selects.insert(0, int(tail.group(2)))
            text = value(found.group(1), register(name))
            if len(selects) > 1 or selects and not re.fullmatch(r"\w+", text):
                raise SystemExit(f"{found.group(0)}: one bit select of a register at most")
            if selects:
                text += f"[{selects[0] - nets[name].get('offset', 0)}]"
            return text

        return re.sub(r"\b(gold|gate)\.([A-Za-z_][\w.]*(?:\[\d+\][\w.]*)*)", replace,
                      expression)

    def escaped(name):
        return name if re.fullmatch(r"[A-Za-z_]\w*", name) else "\\" + name + " "

    declarations = []
    for port, (direction, width) in sorted(ports.items()):
        if direction == "input":
            free_port = port.endswith(".q") and port[:-2] in free_registers
            for copy in ("gold", "gate") if free_port else ("",):
                declarations.append(f"    input wire [{width - 1}:0] {copy}{signals[port]}")
    header = ",\n".join(declarations) + "\n);"

    def copies(header, split):
        text = [header]
        for port, (direction, width) in sorted(ports.items()):
            if direction == "output":
                text.append(f"  wire [{width - 1}:0] gold{signals[port]};")
                text.append(f"  wire [{width - 1}:0] gate{signals[port]};")
        for copy in ("gold", "gate"):
            connections = []
            for port, (direction, width) in sorted(ports.items()):
                if direction == "output":
                    connections.append(f".{escaped(port)}({copy}{signals[port]})")
                elif split and port.endswith(".q") and port[:-2] in free_registers:
                    connections.append(f".{escaped(port)}({copy}{signals[port]})")
                else:
                    connections.append(f".{escaped(port)}({signals[port]})")
            text.append(f"  {copy}_open {copy} (\n    " + ",\n    ".join(connections) + "\n  );")
        return text

    if from_reset:
        # From any common state, a cycle with reset asserted leaves the copies equal outside the
        # free registers, and leaves the invariant true.
        if "rst_n" not in ports:
            raise SystemExit("the step engine needs a rst_n input")
        common = ",\n".join(f"    input wire [{width - 1}:0] {signals[port]}"
                             for port, (direction, width) in sorted(ports.items())
                             if direction == "input") + "\n);"
        text = copies("module hl_start (\n" + common, False)
        text.append("  always @* begin")
        text.append(f"    assume (!{signals['rst_n']});")
        for port, (direction, width) in sorted(ports.items()):
            if port.endswith(".d") and port[:-2] not in free_registers:
                text.append(f"    assert (gold{signals[port]} == gate{signals[port]});")
        if invariant != "-":
            text.append(f"    assert ({side(invariant, following)});")
        text.append("  end")
        text.append("endmodule")
        start_script = [
            f"read_rtlil {os.path.join(work, 'gold_open.il')}",
            f"read_rtlil {os.path.join(work, 'gate_open.il')}",
            f"read_verilog -sv -formal {os.path.join(work, 'hl_start.sv')}",
            "hierarchy -top hl_start",
            "proc",
            "flatten",
            "setundef -anyseq",
        ]
    else:
        # the invariant holds wherever the two copies are equal
        start = side(invariant, lambda copy, base: present("gold", base)) \
            if invariant != "-" else "1'b1"
        text = [f"module hl_start (\n{header}\n  always @* assert ({start});", "endmodule"]
        start_script = [f"read_verilog -sv -formal {os.path.join(work, 'hl_start.sv')}",
                        "prep -top hl_start"]
    with open(os.path.join(work, "hl_start.sv"), "w") as handle:
        handle.write("\n".join(text) + "\n")

    text = copies("module hl_step (\n" + header, True)
    text.append("  always @* begin")
    if invariant != "-":
        text.append(f"    assume ({side(invariant, present)});")
    for port, (direction, width) in sorted(ports.items()):
        if direction == "output" and port[:-2] not in free_registers:
            text.append(f"    assert (gold{signals[port]} == gate{signals[port]});")
    if invariant != "-":
        text.append(f"    assert ({side(invariant, following)});")
    text.append("  end")
    text.append("endmodule")
    with open(os.path.join(work, "hl_step.sv"), "w") as handle:
        handle.write("\n".join(text) + "\n")

    # under the invariant, each free register can still differ between the copies, so the
    # assumptions leave the fault room to show
    if from_reset:
        text = copies("module hl_reach (\n" + header, True)
        text.append("  always @* begin")
        if invariant != "-":
            text.append(f"    assume ({side(invariant, present)});")
        for base in sorted(free_registers):
            text.append(f"    cover (gold{signals[base + '.q']} != gate{signals[base + '.q']});")
        text.append("  end")
        text.append("endmodule")
        with open(os.path.join(work, "hl_reach.sv"), "w") as handle:
            handle.write("\n".join(text) + "\n")

    options = ["mode prove", "depth 1", "", "[engines]", solver]
    # logic that the two copies share merges, and opt_expr then folds its comparisons, once
    # setundef has left no unknown value
    step_script = [
        f"read_rtlil {os.path.join(work, 'gold_open.il')}",
        f"read_rtlil {os.path.join(work, 'gate_open.il')}",
        f"read_verilog -sv -formal {os.path.join(work, 'hl_step.sv')}",
        "hierarchy -top hl_step",
        "proc",
        "flatten",
        "opt_merge",
        "opt_clean",
        "setundef -anyseq",
        "opt_expr",
        "opt_merge",
        "opt_clean",
    ]
    reach_script = [text.replace("hl_step", "hl_reach") for text in step_script]
    reach = ["mode cover", "depth 1", "", "[engines]", solver]
    return (sby_run(work, "start", options, start_script)
            and sby_run(work, "prove", options, step_script)
            and (not from_reset or sby_run(work, "reach", reach, reach_script)))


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
