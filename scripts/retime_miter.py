#!/usr/bin/env python3
"""Proves that a scheduler unit at one revision behaves exactly as at another.

Usage: retime_miter.py UNIT REF NEW [options]

UNIT is a module of rtl/ or rtl/sched/, REF and NEW are revisions of the
repository. Both copies are driven by the same inputs from the same reset,
and every output that both have must be equal in every cycle. See the formal
proofs manual, section Retiming miter.
"""

import argparse
import json
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COMMON = ["rtl/jtg_assert.svh", "rtl/jtg_pkg.sv", "rtl/jtg_run_cycle.sv", "rtl/jtg_prefix_adder.sv"]
RAM = "jtg_ram_1r1w"
SUFFIX = "_ref"
MITER = "retime_miter"

# the sizes of the scheduler proof
SIZES = [
    "NumChannels=2", "ChannelBits=1", "FineSlots=32", "FineSlotBits=5", "FineRanges=4",
    "CoarseSlots=8", "CoarseSlotBits=3", "CoarseSlotCycles=8", "NumProfiles=4", "ProfileBits=2",
    "CycleBits=33",
]

FORMAL_CELLS = {"$check", "$assert", "$assume", "$cover", "$live", "$fair"}
# registers that keep their power-up content until their first load
UNRESET_FLOPS = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$ff"}

# The register file of both copies. A colliding read returns unknown data, so
# it returns a free value here that both copies share (the pairing is made by
# pair_state on collision_free). It is mixed with the old and the new word, so
# the two copies read the same value only when their accesses were the same.
RAM_MODEL = """\
module jtg_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit COLLISION_OK = 1'b0,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                read_i,
    input  logic [AddrBits-1:0] read_addr_i,
    output logic [   WIDTH-1:0] read_data_o,
    input  logic                write_i,
    input  logic [AddrBits-1:0] write_addr_i,
    input  logic [   WIDTH-1:0] write_data_i
);

  logic [DEPTH-1:0][WIDTH-1:0] memory_q;
  logic [WIDTH-1:0] read_data_q;
  logic [WIDTH-1:0] old_word;
  (* anyseq *) logic [WIDTH-1:0] collision_free;
  logic collision;
  logic unused;

  assign collision = read_i && write_i && read_addr_i == write_addr_i;
  assign old_word = {1'b0, read_addr_i} < (AddrBits + 1)'(DEPTH) ? memory_q[read_addr_i] : '0;
  assign unused = rst_ni ^ COLLISION_OK;

  always_ff @(posedge clk_i) begin
    if (write_i && {1'b0, write_addr_i} < (AddrBits + 1)'(DEPTH)) begin
      memory_q[write_addr_i] <= write_data_i;
    end
    if (read_i) begin
      read_data_q <= collision ? collision_free ^ old_word ^ write_data_i : old_word;
    end
  end

  assign read_data_o = read_data_q;

endmodule
"""


def git(repo, *args):
    return subprocess.run(["git", "-C", str(repo), *args], check=True, capture_output=True,
                          text=True).stdout


def export(repo, rev, folder, suffix, sizes):
    """Writes the scheduler sources of a revision, sized, with renamed modules."""
    folder.mkdir(parents=True, exist_ok=True)
    listed = git(repo, "ls-tree", "-r", "--name-only", rev, "rtl").split()
    paths = [path for path in listed
             if path in COMMON or (path.startswith("rtl/sched/") and path.endswith(".sv"))]
    texts = {Path(path).name: git(repo, "show", f"{rev}:{path}") for path in paths}
    declared = set()
    for text in texts.values():
        declared |= set(re.findall(r"^\s*(?:module|package)\s+(\w+)", text, re.M))
    declared.discard(RAM)
    for name, text in texts.items():
        if suffix:
            for module in declared:
                text = re.sub(rf"\b{module}\b", module + suffix, text)
        (folder / name).write_text(text)
    if sizes:
        subprocess.run([sys.executable, str(ROOT / "formal/jtg_size.py"),
                        str(folder / "jtg_pkg.sv"), *sizes], check=True)
    sources = sorted((folder / name for name in texts if name.endswith(".sv")),
                     key=lambda path: (not path.stem.endswith("_pkg"), path.name != "jtg_pkg.sv",
                                       path.name))
    return sources, declared


def yosys(script, log):
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], capture_output=True,
                            text=True)
    if result.returncode:
        sys.exit(f"retime_miter: yosys failed, see {log}\n{result.stderr[-2000:]}")


def slang(top, files, folders, params):
    includes = " ".join(f"-I {folder}" for folder in folders)
    overrides = " ".join(f"-G {param}" for param in params)
    names = " ".join(str(path) for path in files)
    return f"read_slang -D FORMAL {includes} --top {top} {overrides} {names}"


def ports_of(top, files, folder, params, out):
    yosys(f"{slang(top, files, [folder], params)}; write_json {out}", out.with_suffix(".log"))
    module = json.loads(out.read_text())["modules"][top]
    return {name: (port["direction"], len(port["bits"])) for name, port in module["ports"].items()}


def miter_text(unit, ref_ports, new_ports, params, reset, drives, start):
    clocks = {"clk_i", "rst_ni"}
    driven = dict(drive.split("=", 1) for drive in drives)
    inputs = sorted({name for name, (way, _) in {**ref_ports, **new_ports}.items()
                     if way == "input"} - clocks - set(driven))
    compared = sorted(name for name, (way, _) in ref_ports.items()
                      if way == "output" and new_ports.get(name, ("", 0))[0] == "output")
    lines = [f"module {MITER} ("]
    lines.append("    input logic clk_i,")
    port_lines = ["    input logic rst_ni"]
    for name in inputs:
        width = (new_ports.get(name) or ref_ports[name])[1]
        port_lines.append(f"    input logic [{width - 1}:0] {name}")
    lines.append(",\n".join(port_lines))
    lines.append(");")
    lines.append("")
    lines.append("  logic first_step_q = 1'b1;")
    lines.append("  logic unit_rst_n;")
    lines.append("")
    lines.append("  always_ff @(posedge clk_i) first_step_q <= 1'b0;")
    lines.append("")
    # The reset of the first cycle is wired in, not assumed, so that the reset
    # registers of the two copies are equal from the start by construction.
    if reset == "once":
        lines.append("  assign unit_rst_n = !first_step_q;")
    else:
        lines.append("  assign unit_rst_n = rst_ni && !first_step_q;")
    lines.append("")
    for name, expression in sorted(driven.items()):
        width = (new_ports.get(name) or ref_ports[name])[1]
        lines.append(f"  logic [{width - 1}:0] {name};")
        lines.append(f"  assign {name} = {expression};")
        lines.append("")
    for name in compared:
        width = ref_ports[name][1]
        lines.append(f"  logic [{width - 1}:0] ref_{name};")
        lines.append(f"  logic [{width - 1}:0] new_{name};")
    overrides = ", ".join(f".{key}({value})" for key, _, value in
                          (param.partition("=") for param in params))
    for side, module, ports in (("ref", unit + SUFFIX, ref_ports), ("new", unit, new_ports)):
        lines.append("")
        head = f"  {module} #({overrides})" if overrides else f"  {module}"
        lines.append(f"{head} u_{side} (")
        connections = []
        for name, (way, _) in sorted(ports.items()):
            if name == "rst_ni":
                connections.append("      .rst_ni(unit_rst_n)")
            elif way == "input":
                connections.append(f"      .{name}({name})")
            elif name in compared:
                connections.append(f"      .{name}({side}_{name})")
            else:
                connections.append(f"      .{name}()")
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines.append("")
    if start:
        lines.append("  logic [7:0] cycle_q = '0;")
        lines.append("")
        lines.append("  always_ff @(posedge clk_i) if (cycle_q != 8'd255) cycle_q <= cycle_q + 1'b1;")
        lines.append("")
        lines.append(f"  always_comb if (cycle_q >= 8'd{start}) begin")
    else:
        lines.append("  always_comb begin")
    for name in compared:
        lines.append(f"    same_{name}: assert (ref_{name} == new_{name});")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", inputs, compared


def aliases(module):
    """Maps each bit to the visible names that carry it, as (name, index)."""
    found = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name"):
            continue
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int):
                found.setdefault(bit, []).append((name, index))
    return found


def has_init(net):
    value = net.get("attributes", {}).get("init")
    return value is not None and set(str(value)) - {"x"}


def pair_state(design):
    """Shares free values and ties the power-up content of equal registers."""
    module = design["modules"][MITER]
    names = aliases(module)
    by_name = {}
    for bit, found in names.items():
        for name, index in found:
            by_name[(name, index)] = bit

    def partner(bit):
        for name, index in names.get(bit, []):
            if name.startswith("u_ref."):
                other = by_name.get(("u_new." + name[len("u_ref."):], index))
                if other is not None:
                    return other
        return None

    # Free values: the collision value of each register file, and the
    # undefined values that the front end leaves (a field of a register that
    # is only reset, for example). One of the new copy at a signal that the
    # reference has as well takes the reference's value.
    free_bits = {bit for cell in module["cells"].values() if cell["type"] == "$anyseq"
                 for bit in cell["connections"]["Y"]}
    remap = {}
    shared = 0
    for cell_name in [name for name, cell in module["cells"].items() if cell["type"] == "$anyseq"]:
        cell = module["cells"][cell_name]
        mates = {}
        for bit in cell["connections"]["Y"]:
            for name, index in names.get(bit, []):
                if name.startswith("u_new."):
                    mate = by_name.get(("u_ref." + name[len("u_new."):], index))
                    if mate in free_bits:
                        mates[bit] = mate
                        break
        if mates and len(mates) == len(cell["connections"]["Y"]):
            remap.update(mates)
            shared += 1
            del module["cells"][cell_name]

    def apply(bits):
        return [remap.get(bit, bit) if isinstance(bit, int) else bit for bit in bits]

    for cell in module["cells"].values():
        for port, bits in cell["connections"].items():
            if cell.get("port_directions", {}).get(port) != "output":
                cell["connections"][port] = apply(bits)
    for name, net in module["netnames"].items():
        net["bits"] = apply(net["bits"])

    # power-up content
    initialized = set()
    for net in module["netnames"].values():
        if has_init(net):
            initialized |= {bit for bit in net["bits"] if isinstance(bit, int)}
    unreset = {}
    for cell in module["cells"].values():
        if cell["type"] in UNRESET_FLOPS:
            for index, bit in enumerate(cell["connections"]["Q"]):
                if isinstance(bit, int):
                    unreset[bit] = (cell, index)
    pairs = []
    for bit in sorted(set(unreset) - initialized):
        if not any(name.startswith("u_ref.") for name, _ in names.get(bit, [])):
            continue
        other = partner(bit)
        if other is not None and other in unreset and other not in initialized:
            pairs.append((bit, other))
    paired_new = {new for _, new in pairs}
    lone = set()
    for bit in set(unreset) - initialized - paired_new:
        for name, _ in names.get(bit, []):
            if name.startswith("u_new."):
                lone.add(name[len("u_new."):])
    if lone:
        print(f"  registers without reset that only the new copy has: {' '.join(sorted(lone))}")
    if pairs:
        # Both registers of a pair show one free value in the first cycle, so
        # the two copies power up alike by construction rather than by an
        # assumption, which keeps the register correspondence inductive.
        first = module["netnames"]["first_step_q"]["bits"][0]
        next_bit = 1 + max(bit for net in module["netnames"].values() for bit in net["bits"]
                           if isinstance(bit, int))
        width = len(pairs)
        powerup = list(range(next_bit, next_bit + width))
        next_bit += width
        module["cells"]["$retime$powerup"] = {
            "hide_name": 1, "type": "$anyconst", "parameters": {"WIDTH": width},
            "attributes": {}, "port_directions": {"Y": "output"},
            "connections": {"Y": powerup}}
        for side in (0, 1):
            stored = list(range(next_bit, next_bit + width))
            next_bit += width
            for position, pair in enumerate(pairs):
                cell, index = unreset[pair[side]]
                cell["connections"]["Q"][index] = stored[position]
            module["cells"][f"$retime$powerup$mux{side}"] = {
                "hide_name": 1, "type": "$mux", "parameters": {"WIDTH": width},
                "attributes": {},
                "port_directions": {"A": "input", "B": "input", "S": "input", "Y": "output"},
                "connections": {"A": stored, "B": powerup, "S": [first],
                                "Y": [pair[side] for pair in pairs]}}
    return shared, len(pairs)


def drop_unit_checks(design, miter_file):
    """Removes the checks of the units, so that only the miter's remain."""
    module = design["modules"][MITER]
    dropped = [name for name, cell in module["cells"].items()
               if cell["type"] in FORMAL_CELLS and
               miter_file not in cell.get("attributes", {}).get("src", "")]
    for name in dropped:
        del module["cells"][name]
    return len(dropped)


def sby_text(args):
    if args.mode == "bmc":
        options = f"mode bmc\ndepth {args.depth}"
        engine = args.engine or "abc bmc3"
    else:
        options = f"mode prove\ndepth {args.depth}"
        engine = args.engine or "abc scorr; pdr"
    # traces are replayed by the simulator of yosys, which needs far less
    # memory than a solver on the whole scheduler
    options += "\nvcd_sim on"
    return (f"[options]\n{options}\n\n[engines]\n{engine}\n\n[script]\n"
            f"read_json miter.json\nprep -top {MITER}\n\n[files]\nmiter.json\n")


def read_vcd(path):
    """Values of the top scope's signals in each step, as integers or None."""
    codes, names, scope = {}, {}, []
    steps, current, time_now = [], {}, None
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "$scope":
            scope.append(words[2])
        elif words[0] == "$upscope":
            scope.pop()
        elif words[0] == "$var" and len(scope) == 1:
            names[words[3]] = words[4]
        elif words[0].startswith("#"):
            if time_now is not None:
                steps.append((time_now, dict(current)))
            time_now = int(words[0][1:])
        elif words[0][0] in "bB" and len(words) == 2 and words[1] in names:
            text = words[0][1:]
            current[names[words[1]]] = int(text, 2) if set(text) <= set("01") else None
        elif words[0][0] in "01xz" and words[0][1:] in names:
            current[names[words[0][1:]]] = int(words[0][0]) if words[0][0] in "01" else None
    if time_now is not None:
        steps.append((time_now, dict(current)))
    # one row per rising clock edge, taken where the clock is high
    return [values for _, values in steps if values.get("clk_i") == 1] or \
        [values for _, values in steps]


def describe(trace, inputs, compared, out):
    """Inputs of each step (changes only, after the first) and the outputs that differ."""
    steps = read_vcd(trace)
    rows = []
    before = {}
    for step, values in enumerate(steps):
        shown = []
        values["rst_ni"] = 0 if step == 0 else values.get("rst_ni")
        for name in ["rst_ni", *inputs]:
            value = values.get(name)
            if step == 0 or value != before.get(name):
                shown.append(f"{name}={value:x}" if value is not None else f"{name}=?")
        before = values
        rows.append(f"step {step}: {' '.join(shown) or '(inputs unchanged)'}")
        for name in compared:
            ref, new = values.get("ref_" + name), values.get("new_" + name)
            if ref != new:
                rows.append(f"  differs {name}: main {ref if ref is None else hex(ref)}"
                            f" branch {new if new is None else hex(new)}")
    out.write_text("\n".join(rows) + "\n")
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("unit")
    parser.add_argument("ref")
    parser.add_argument("new")
    parser.add_argument("--repo", default=str(ROOT), help="repository holding both revisions")
    parser.add_argument("--out", help="job folder (default build/miter/UNIT_NEW)")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the unit")
    parser.add_argument("--size", action="append", help="package constant NAME=VALUE "
                        "(default the sizes of the scheduler proof)")
    parser.add_argument("--mode", choices=["prove", "bmc"], default="prove")
    parser.add_argument("--depth", type=int, default=20)
    parser.add_argument("--engine", help="sby engine line (default abc pdr, or abc bmc3)")
    parser.add_argument("--reset", choices=["free", "once"], default="free",
                        help="reset free after the first cycle, or only in the first")
    parser.add_argument("--drive", action="append", default=[], metavar="PORT=EXPR",
                        help="drive an input that copies others from them instead of "
                        "leaving it free")
    parser.add_argument("--start", type=int, default=0, choices=range(0, 255), metavar="N",
                        help="compare from cycle N on (default 0, the reset cycle)")
    parser.add_argument("--prepare", action="store_true", help="build the job, do not run it")
    parser.add_argument("--timeout", type=int, default=3600, help="wall seconds of the proof")
    args = parser.parse_args()

    revision = git(args.repo, "rev-parse", "--short", args.new).strip()
    out = Path(args.out or ROOT / "build/miter" / f"{args.unit}_{revision}").resolve()
    out.mkdir(parents=True, exist_ok=True)
    sizes = SIZES if args.size is None else args.size

    ref_files, _ = export(args.repo, args.ref, out / "ref", SUFFIX, sizes)
    new_files, _ = export(args.repo, args.new, out / "new", "", sizes)
    ram_file = out / "ram_model.sv"
    ram_file.write_text(RAM_MODEL)
    ref_ports = ports_of(args.unit + SUFFIX, [ram_file, *ref_files], out / "ref", args.param,
                         out / "ref_ports.json")
    new_ports = ports_of(args.unit, [ram_file, *new_files], out / "new", args.param,
                         out / "new_ports.json")
    text, inputs, compared = miter_text(args.unit, ref_ports, new_ports, args.param, args.reset,
                                         args.drive, args.start)
    miter_file = out / f"{MITER}.sv"
    miter_file.write_text(text)

    design_files = [miter_file, ram_file, *ref_files, *new_files]
    script = (f"{slang(MITER, design_files, [out / 'ref', out / 'new'], [])}; "
              f"setundef -anyseq; prep -top {MITER}; flatten; memory_map; opt_clean; write_json {out / 'flat.json'}")
    yosys(script, out / "flat.log")
    design = json.loads((out / "flat.json").read_text())
    removed = drop_unit_checks(design, f"{MITER}.sv")
    shared, paired = pair_state(design)
    (out / "miter.json").write_text(json.dumps(design))

    only_ref = sorted(set(ref_ports) - set(new_ports))
    only_new = sorted(set(new_ports) - set(ref_ports))
    print(f"{args.unit}: {len(compared)} outputs compared, {len(inputs)} inputs")
    if only_ref or only_new:
        print(f"  ports only in {args.ref}: {' '.join(only_ref) or '-'}")
        print(f"  ports only in {args.new}: {' '.join(only_new) or '-'}")
    print(f"  unit checks removed {removed}, collision values shared {shared}, "
          f"power-up bits tied {paired}")

    (out / "job.sby").write_text(sby_text(args))
    if args.prepare:
        return 0
    start = time.monotonic()
    with open(out / "sby.log", "w") as log_file:
        process = subprocess.Popen(["sby", "-f", "job.sby"], cwd=out, stdout=log_file,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            print(f"  TIMEOUT after {args.timeout} s, not proved")
            return 1
    log = (out / "sby.log").read_text()
    elapsed = time.monotonic() - start
    status = (out / "job/status").read_text().split()[0] if (out / "job/status").exists() else "ERROR"
    print(f"  {status} ({args.mode}, {args.engine or 'default engine'}, depth {args.depth}) "
          f"in {elapsed:.0f} s")
    traces = sorted((out / "job").glob("engine_*/trace*.vcd"))
    if status == "FAIL" and traces:
        rows = describe(traces[0], inputs, compared, out / "counterexample.txt")
        print("\n".join("  " + row for row in rows))
        failed = re.findall(r"failed assertion [\w.]*?(same_\w+)", log)
        print(f"  failed: {' '.join(sorted(set(failed)))}")
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
