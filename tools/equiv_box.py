#!/usr/bin/env python3
# ==============================================================================
# equiv_box.py : eqcheck of a layout with one wrapper boxed
# ==============================================================================
import argparse
import gzip
import json
import re
import sys
import time
from pathlib import Path
from string import Template

sys.path.insert(0, str(Path(__file__).resolve().parent))
from equiv_layout import (INSTANCE, VERDICTS, X_FINDINGS, finding_kinds, reference_clocks,  # noqa: E402
                          run, strip_physical, verdict_of)

PIN = re.compile(r"\.(\w+)\s*\(\s*(\\\S+\s|[^()\s]*)\s*\)")
TIE_CELLS = re.compile(r"^TIE(HI|LO)")
INVERTER = re.compile(r"^INV")
BUFFER = re.compile(r"^(BUF|HB)")
CLOCK_INVERTER = re.compile(r"^CKINV")
INVERTING_OUTPUTS = ("QN",)
CHAIN_LIMIT = 16


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--job", required=True)
    parser.add_argument("--box-module", required=True)
    parser.add_argument("--box-instance", required=True)
    parser.add_argument("--box-pins", required=True, help="cell pin to wrapper input, as CLK=clk,RESETN=rst_n")
    parser.add_argument("--box-output", required=True)
    parser.add_argument("--inverter", default="INVx1_ASAP7_75t_R:A:Y", help="cell:input:output")
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--dont-use", action="append", default=[])
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--physical", action="append", default=[])
    parser.add_argument("--budget", type=int, default=900)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--synth", default="gatesyn")
    parser.add_argument("--checker", default="eqcheck")
    return parser.parse_args()


# ------------------------------------------------------------------------------
# Cell pin directions from the Liberty files
# ------------------------------------------------------------------------------
def output_pins(libs):
    outputs = {}
    cell = pin = None
    for lib in libs:
        opener = gzip.open if lib.endswith(".gz") else open
        with opener(lib, "rt") as text:
            for line in text:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    outputs.setdefault(cell, set())
                    continue
                match = re.match(r"\s*pin\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if match:
                    pin = match.group(1)
                    continue
                if cell and pin and re.match(r"\s*direction\s*:\s*output", line):
                    outputs[cell].add(pin)
    return outputs


# ------------------------------------------------------------------------------
# Netlist split
# ------------------------------------------------------------------------------
class Netlist:
    def __init__(self, text, outputs):
        self.statements = text.split(";")
        self.cells = {}
        for index, statement in enumerate(self.statements):
            match = INSTANCE.match(statement)
            if not match or match.group(1) in ("module", "input", "output", "wire", "assign"):
                continue
            pins = {pin: net.strip() for pin, net in PIN.findall(statement[match.end():])}
            kind = match.group(1)
            self.cells[match.group(2).strip()] = {"kind": kind, "pins": pins, "index": index,
                                                  "outputs": outputs.get(kind, set())}
        self.driver = {}
        self.loads = {}
        for name, cell in self.cells.items():
            for pin, net in cell["pins"].items():
                if pin in cell["outputs"]:
                    self.driver[net] = (name, pin)
                else:
                    self.loads.setdefault(net, []).append((name, pin))


def unescape(name):
    return name[1:] if name.startswith("\\") else name


def root_of(netlist, net):
    """The net behind a chain of buffers and inverters, with the chain's parity.

    The clock tree can feed the wrapper's flops from several leaves, and two
    leaves with the same root and parity carry the same value.
    """
    inverted = False
    for _ in range(4 * CHAIN_LIMIT):
        source = netlist.driver.get(net)
        if source is None:
            break
        cell = netlist.cells[source[0]]
        inputs = [n for p, n in cell["pins"].items() if p not in cell["outputs"]]
        inverter = bool(INVERTER.match(cell["kind"]) or CLOCK_INVERTER.match(cell["kind"]))
        if not (inverter or BUFFER.match(cell["kind"])) or len(inputs) != 1:
            break
        inverted = inverted != inverter
        net = inputs[0]
    return net, inverted


def split_box(netlist, instance, pin_map, box_output):
    """Cells of the wrapper, its input nets by wrapper pin, and its output net in the top."""
    prefix = instance + "."
    box = {name for name in netlist.cells
           if unescape(name).startswith(prefix) and not TIE_CELLS.match(netlist.cells[name]["kind"])}
    if not box:
        raise ValueError(f"no cell named {prefix}*")

    # Chains of single-input cells between the wrapper's flops (inverters and
    # hold buffers), and tie cells, which the wrapper gets copies of
    ties = {}
    changed = True
    while changed:
        changed = False
        for name in sorted(box):
            cell = netlist.cells[name]
            for pin, net in cell["pins"].items():
                if pin in cell["outputs"] or net not in netlist.driver:
                    continue
                chain = []
                source = netlist.driver[net][0]
                while source not in box and len(chain) < CHAIN_LIMIT:
                    kind = netlist.cells[source]["kind"]
                    if TIE_CELLS.match(kind):
                        if not chain:
                            ties[net] = kind
                        break
                    inputs = [n for p, n in netlist.cells[source]["pins"].items()
                              if p not in netlist.cells[source]["outputs"]]
                    if not (INVERTER.match(kind) or BUFFER.match(kind)) or len(inputs) != 1 \
                            or inputs[0] not in netlist.driver:
                        break
                    chain.append(source)
                    source = netlist.driver[inputs[0]][0]
                if chain and source in box:
                    box.update(chain)
                    changed = True

    # Output: follow single loads until the polarity of the wrapper's output is restored
    def escaping():
        nets = []
        for name in box:
            cell = netlist.cells[name]
            for pin, net in cell["pins"].items():
                if pin in cell["outputs"] and any(load not in box for load, _ in netlist.loads.get(net, ())):
                    nets.append((net, name, pin))
        return nets

    nets = escaping()
    if len(nets) != 1:
        raise ValueError(f"{len(nets)} nets leave the wrapper cells: {[net for net, _, _ in nets]}")
    net, name, pin = nets[0]
    inverted = pin in INVERTING_OUTPUTS
    while inverted:
        loads = [load for load, _ in netlist.loads.get(net, ()) if load not in box]
        kind = netlist.cells[loads[0]]["kind"] if len(loads) == 1 else ""
        if not (INVERTER.match(kind) or BUFFER.match(kind)) or len(box) > CHAIN_LIMIT:
            break
        box.add(loads[0])
        inverted = inverted != bool(INVERTER.match(kind))
        nets = escaping()
        if len(nets) != 1:
            raise ValueError(f"{len(nets)} nets leave the wrapper cells after {loads[0]}")
        net = nets[0][0]

    # Inputs by the pin they reach, and further nets that carry the same input
    inputs = {}
    aliases = {}
    for name in box:
        cell = netlist.cells[name]
        for pin, source in cell["pins"].items():
            if pin in cell["outputs"] or source in ties:
                continue
            if netlist.driver.get(source, ("", ""))[0] in box:
                continue
            port = pin_map.get(pin)
            if port is None:
                raise ValueError(f"{name} pin {pin} is driven from outside the wrapper by {source}")
            first = inputs.setdefault(port, source)
            if first != source:
                if root_of(netlist, first) != root_of(netlist, source):
                    raise ValueError(f"wrapper input {port} comes from {inputs[port]} and {source}")
                aliases[source] = port
    return box, ties, inputs, aliases, net, inverted


def write_split(netlist, module, box, ties, inputs, aliases, output, inverted, box_output, instance,
                inverter):
    """The top with the wrapper as a box, and the wrapper's cells as a module of their own.

    Where the routed netlist carries the wrapper's output only as its
    complement, an inverter pair is placed at the cut: one in the wrapper
    drives its output pin, and one in the top restores the net it cut.
    """
    cell_name, pin_in, pin_out = inverter.split(":")
    rename = {net: port for port, net in inputs.items()}
    rename.update(aliases)
    internal = {}
    body = []
    top_net = output
    if inverted:
        internal[output] = "n_inverted"
        body.append(f"  {cell_name} box_output_inverter (.{pin_in}(n_inverted), .{pin_out}({box_output}));")
        top_net = f"{instance}_{box_output}"
    else:
        rename[output] = box_output
    for index, (net, kind) in enumerate(sorted(ties.items())):
        internal[net] = f"tie_{index}"
        pin = "H" if "HI" in kind else "L"
        body.append(f"  {kind} box_tie_{index} (.{pin}(tie_{index}));")
    for name in sorted(box):
        cell = netlist.cells[name]
        pins = []
        for pin, net in cell["pins"].items():
            if net not in rename and net not in internal:
                internal[net] = f"n_{len(internal)}"
            pins.append(f".{pin}({rename.get(net, internal.get(net))})")
        body.append(f"  {cell['kind']} {name} ({', '.join(pins)});")
    ports = sorted(inputs) + [box_output]
    wires = sorted(set(internal.values()))
    wrapper = [f"module {module} ({', '.join(ports)});"]
    wrapper += [f"  input {port};" for port in sorted(inputs)] + [f"  output {box_output};"]
    wrapper += [f"  wire {wire};" for wire in wires] + body + ["endmodule", ""]

    drop = {netlist.cells[name]["index"] for name in box}
    statements = [statement for index, statement in enumerate(netlist.statements) if index not in drop]
    connections = ", ".join(f".{port}({net})" for port, net in sorted(inputs.items()))
    added = [f"\n  {module} {instance} ({connections}, .{box_output}({top_net} ))"]
    if inverted:
        added = [f"\n  wire {top_net}"] + added + [
            f"\n  {cell_name} {instance}_output_inverter (.{pin_in}({top_net}), .{pin_out}({output} ))"]
    for index in range(len(statements) - 1, -1, -1):
        if statements[index].strip().endswith("endmodule"):
            statements[index:index] = added
            break
    return ";".join(statements), "\n".join(wrapper)


# ------------------------------------------------------------------------------
# Proofs
# ------------------------------------------------------------------------------
def job_text(args, template, golden_x, boxes):
    text = Template(template).substitute(top=args.top, libs=", ".join(f"'{lib}'" for lib in args.lib),
                                         clocks=", ".join(f"'{clock}'" for clock in args.clock),
                                         golden_x=golden_x, budget=args.budget, threads=args.threads)
    if not boxes:
        text = text.replace("['in/ref.v', 'in/ref.v.boxes']", "'in/ref.v'")
        text = text.replace("['in/net.v', 'in/ref.v.boxes']", "'in/net.v'")
    return text


def reference(args, top, work, params, blackbox):
    inputs = work / "in"
    libs = [word for lib in args.lib for word in ("--lib", lib)]
    boxes = ["--blackbox", blackbox] if blackbox else []
    status = run([args.synth, "ref", "--top", top, *params, *libs, *boxes, "-o", str(inputs / "ref.v"),
                  "--findings", str(inputs / "ref.findings"), "-f", args.filelist], work / "ref.log")
    if status:
        raise RuntimeError(f"reference of {top} not written (exit {status}, see {work}/ref.log)")
    kinds = finding_kinds(inputs / "ref.findings")
    if "stop" in kinds or "latch" in kinds:
        raise RuntimeError(f"reference findings of {top}: {kinds.get('stop', []) + kinds.get('latch', [])}")
    unlisted = reference_clocks(inputs / "ref.v") - set(args.clock)
    if unlisted:
        raise RuntimeError(f"clocks of {top} not listed for the job: {sorted(unlisted)}")
    return "dont_care" if any(kind in kinds for kind in X_FINDINGS) else "free"


def hints(args, top, work, params, blackbox):
    libs = [word for lib in args.lib for word in ("--lib", lib)]
    libs += ["--blackbox", blackbox] if blackbox else []
    dont_use = [word for cell in args.dont_use for word in ("--dont-use", cell)]
    status = run([args.synth, "--top", top, *params, "-f", args.filelist, *libs, *dont_use, "--sdc", args.sdc,
                  "--same-polarity", "--threads", str(args.threads), "--stages", str(work / "in" / "stages"),
                  "-o", str(work / "hints_netlist.v")], work / "hints.log")
    if status:
        raise RuntimeError(f"hint synthesis of {top} failed (exit {status}, see {work}/hints.log)")


def prove(work, checker, budget):
    started = time.monotonic()
    try:
        status = run([checker, "--config", "job.yaml"], work / "run.log", cwd=work, timeout=budget + 300)
    except Exception as error:  # a hung checker is a failure with its reason
        return {"result": "no answer", "exit": None, "verdict": str(error), "seconds": 0.0}
    return {"result": VERDICTS.get(status, "error"), "exit": status, "verdict": verdict_of(work / "run.log"),
            "seconds": round(time.monotonic() - started, 1)}


def main(args):
    work = Path(args.work).resolve()
    top_work = work / "top"
    box_work = work / "box"
    for folder in (top_work / "in", box_work / "in"):
        folder.mkdir(parents=True, exist_ok=True)
    result = {"layout": args.name, "box": args.box_module, "result": "error", "notes": []}

    def finish(text, note=None):
        result["result"] = text
        if note:
            result["notes"].append(note)
        (work / "result.json").write_text(json.dumps(result, indent=2) + "\n")
        print(f"{args.name} with {args.box_module} boxed: {text}"
              + (f" ({'; '.join(result['notes'])})" if result["notes"] else ""))
        return 0 if text == "pass" else 1

    netlist_path = Path(args.netlist)
    if not netlist_path.is_file():
        return finish("no netlist", f"no routed netlist at {netlist_path}")
    strip_physical(netlist_path, work / "flat.v", args.physical)

    # Wrapper cells out of the routed netlist
    pin_map = dict(item.split("=", 1) for item in args.box_pins.split(","))
    netlist = Netlist((work / "flat.v").read_text(), output_pins(args.lib))
    try:
        box, ties, inputs, aliases, output, inverted = split_box(netlist, args.box_instance, pin_map,
                                                                 args.box_output)
    except ValueError as error:
        return finish("error", f"wrapper not split: {error}")
    top_text, wrapper_text = write_split(netlist, args.box_module, box, ties, inputs, aliases, output,
                                         inverted, args.box_output, args.box_instance, args.inverter)
    if inverted:
        result["notes"].append(f"the routed netlist carries {args.box_output} inverted from {output} on, "
                               f"so an inverter pair is placed at the cut")
    (top_work / "in" / "net.v").write_text(top_text)
    (box_work / "in" / "net.v").write_text(wrapper_text)
    result["box_cells"] = sorted(netlist.cells[name]["kind"] + " " + name for name in box)
    result["box_inputs"] = inputs
    result["box_output_net"] = output

    # References, hints and jobs
    params = [word for param in args.params.split() for word in ("-G", param)]
    template = Path(args.job).read_text()
    try:
        golden_x = reference(args, args.top, top_work, params, args.box_module)
        hints(args, args.top, top_work, params, args.box_module)
        (top_work / "job.yaml").write_text(job_text(args, template, golden_x,
                                                    (top_work / "in" / "ref.v.boxes").is_file()))
        box_args = argparse.Namespace(**{**vars(args), "top": args.box_module})
        golden_x = reference(box_args, args.box_module, box_work, [], None)
        hints(box_args, args.box_module, box_work, [], None)
        (box_work / "job.yaml").write_text(job_text(box_args, template, golden_x,
                                                    (box_work / "in" / "ref.v.boxes").is_file()))
    except RuntimeError as error:
        return finish("error", str(error))

    # The block with the wrapper compared at its pins, then the wrapper's own cells
    result["top"] = prove(top_work, args.checker, args.budget)
    result["wrapper"] = prove(box_work, args.checker, args.budget)
    both = [result["top"]["result"], result["wrapper"]["result"]]
    for part in ("top", "wrapper"):
        result["notes"].append(f"{part}: {result[part]['result']}, {result[part]['verdict'] or 'no verdict'}")
    return finish("pass" if both == ["pass", "pass"] else next(text for text in both if text != "pass"))


if __name__ == "__main__":
    sys.exit(main(parse_args()))
