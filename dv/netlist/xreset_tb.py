#!/usr/bin/env python3
"""Reset-from-X check of one unit netlist. With --out F it writes the testbench. With
--decide LOG it reads that testbench's output and proves every output bit the simulation
left unknown, through make netlist-reset-d or make netlist-reset-out."""
import argparse
import pathlib
import re
import subprocess
import sys

parser = argparse.ArgumentParser(description=__doc__)
parser.add_argument("--unit", required=True)
parser.add_argument("--netlist", required=True, help="netlist.v of the unit's synth target")
parser.add_argument("--top", required=True, help="top module of that netlist")
parser.add_argument("--outputs", default="dv/netlist/xreset_outputs.list")
parser.add_argument("--holds", default="dv/netlist/xreset_hold.list")
parser.add_argument("--out", help="testbench to write")
parser.add_argument("--decide", help="output of the testbench")
parser.add_argument("--proof-dir", help="folder for the proof logs")
parser.add_argument("--make", default="make")
parser.add_argument("--max-proofs", type=int, default=64)
args = parser.parse_args()


def fail(message):
    print(f"xreset: FAIL, {message}")
    sys.exit(1)


# Control outputs of the unit, by netlist port name
checked = []
for line in pathlib.Path(args.outputs).read_text().splitlines():
    line = line.split("#", 1)[0].strip()
    if not line:
        continue
    fields = line.split()
    if len(fields) != 2:
        fail(f"unparsed line in {args.outputs}: {line}")
    if fields[0] == args.unit:
        checked.append(fields[1])
if not checked:
    fail(f"no control outputs of {args.unit} in {args.outputs}")

# Ports of the top module as write_verilog gives them
text = pathlib.Path(args.netlist).read_text()
start = re.search(rf"^module \\?{re.escape(args.top)}\s*\(", text, re.M)
if not start:
    fail(f"no module {args.top} in {args.netlist}")
body = text[start.end():text.index("endmodule", start.end())]
ports = {}
for match in re.finditer(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", body, re.M):
    direction, high, low, name = match.groups()
    width = abs(int(high) - int(low)) + 1 if high else 1
    ports[name.lstrip("\\")] = (direction, width, high and (int(high), int(low)))
for name in ("clk_i", "rst_ni"):
    if ports.get(name, ("", 0))[0] != "input":
        fail(f"{args.top} has no input {name}")

missing = [name for name in checked if name not in ports or ports[name][0] != "output"]
if missing:
    fail(f"listed outputs missing from {args.top}: {' '.join(missing)}")
checked_bits = sum(ports[name][1] for name in checked)


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def local(name):
    return "p_" + re.sub(r"\W", "_", name)


def write_testbench():
    decls = []
    conns = ["      .clk_i(clk)", "      .rst_ni(rst_n)"]
    for name, (direction, width, _) in ports.items():
        if name in ("clk_i", "rst_ni"):
            continue
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if direction == "input":
            decls.append(f"  wire {vector}{local(name)} = {width}'d0;")
        else:
            decls.append(f"  wire {vector}{local(name)};")
        conns.append(f"      .{escape(name)}({local(name)})")

    max_width = max(ports[name][1] for name in checked)
    checks = [f"    check(\"{name}\", {local(name)}, {ports[name][1]});" for name in checked]
    prints = [f"    $display(\"xreset: checked %0s = %b\", \"{name}\", {local(name)});" for name in checked]

    tb = f"""// Reset from X of the {args.top} netlist, written by dv/netlist/xreset_tb.py
`timescale 1ns / 10ps
module ev_xreset_unit_tb;

  localparam integer RESET_CYCLES = 1;
  localparam integer CHECK_CYCLES = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // Every input other than clock and reset is held at 0
{chr(10).join(decls)}

  {args.top} u_dut (
{("," + chr(10)).join(conns)}
  );

  integer unknown = 0;
  integer cycle;
  integer bit_index;

  // Cycle 0 is the reset cycle after the reset edge, cycle n the n-th after release
  task check(input [8*80-1:0] name, input [{max_width - 1}:0] value, input integer width);
    for (bit_index = 0; bit_index < width; bit_index = bit_index + 1)
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        $display("xreset: unknown %0s bit %0d cycle %0d", name, bit_index, cycle);
        unknown = unknown + 1;
      end
  endtask

  task check_all;
{chr(10).join(checks)}
  endtask

  initial begin
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) @(posedge clk);
    #0.5;
    cycle = 0;
    check_all;

    rst_n = 1'b1;
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5;
      check_all;
    end

{chr(10).join(prints)}
    $display("xreset: simulation end, %0d unknown output bits", unknown);
    $finish;
  end

endmodule
"""
    pathlib.Path(args.out).write_text(tb)
    print(f"xreset: {args.unit}, {len(checked)} control outputs ({checked_bits} bits) listed, {len(ports)} ports")


# Unknown output bits of the simulation, by port bit, with the cycles they are unknown in
def read_simulation():
    unknown = {}
    count = None
    for line in pathlib.Path(args.decide).read_text().splitlines():
        if not line.startswith("xreset:"):
            continue
        match = re.fullmatch(r"xreset: unknown (\S+) bit (\d+) cycle (\d+)", line)
        if match and match[1] in checked and int(match[2]) < ports[match[1]][1]:
            unknown.setdefault((match[1], int(match[2])), []).append(int(match[3]))
            continue
        match = re.fullmatch(r"xreset: simulation end, (\d+) unknown output bits", line)
        if match and count is None:
            count = int(match[1])
            continue
        if line.startswith("xreset: checked "):
            continue
        fail(f"unparsed line in {args.decide}: {line}")
    if count is None:
        fail(f"the simulation did not finish, no end line in {args.decide}")
    if count != sum(len(cycles) for cycles in unknown.values()):
        fail(f"{count} unknown bits counted in {args.decide}, but not listed")
    return unknown


FLOPS = {"DFFHQNx1", "DFFHQNx2", "DFFHQNx3", "DFFHQx4"}


def net_name(expression):
    return re.sub(r"\s+", "", expression).replace("\\", "")


def port_bit(name, index):
    bounds = ports[name][2]
    if not bounds:
        return name
    high, low = bounds
    return f"{name}[{low + index if high >= low else low - index}]"


# Top-level nets as sat names them, and the cell output driving each
def read_cells():
    drivers = {}
    for match in re.finditer(r"^\s*(\w+)_ASAP7_75t_R\s+(?:\\\S+|\w+)\s*\((.*?)\);", body, re.M | re.S):
        cell, connections = match.groups()
        pins = {pin: net_name(net) for pin, net in re.findall(r"\.(\w+)\(([^()]*)\)", connections)}
        for pin in ("Y", "Q", "QN"):
            if pin in pins:
                drivers[pins[pin]] = (cell, pin, pins)
    return drivers


# Flip-flop driving a net straight or through buffers and inverters: its D net and the
# inversion between D and the net
def driving_flop(drivers, net):
    inverted = 0
    for _ in range(32):
        if net not in drivers:
            return None
        cell, pin, pins = drivers[net]
        if re.fullmatch(r"(BUF|HB\d)x\w+", cell) and "A" in pins:
            net = pins["A"]
        elif re.fullmatch(r"INVx\w+", cell) and "A" in pins:
            net = pins["A"]
            inverted ^= 1
        elif cell in FLOPS and "D" in pins and pins.get("CLK") == "clk_i":
            return pins["D"], inverted ^ (pin == "QN")
        else:
            return None
    return None


proof_count = 0


# One proof through make; proved, disproved or undecided
def prove(kind, variables):
    global proof_count
    proof_count += 1
    log = pathlib.Path(args.proof_dir) / f"proof{proof_count}.log"
    command = [args.make, "--no-print-directory", f"netlist-reset-{kind}", f"UNIT={args.unit}",
               f"PROOF_LOG={log}"] + [f"{name}={value}" for name, value in variables.items()]
    run = subprocess.run(command, capture_output=True, text=True)
    text = log.read_text() if log.exists() else run.stdout + run.stderr
    if run.returncode == 0 and "SAT proof finished - no model found: SUCCESS!" in text:
        result = "proved"
    elif "SAT proof finished - model found: FAIL!" in text:
        result = "disproved"
    else:
        result = "undecided"
    print(f"xreset: {' '.join(command[2:])}: {result}")
    if result != "undecided" and log.exists():
        log.write_text(text[text.rfind("Executing SAT pass"):])
    return result, " ".join(command[2:4] + command[5:])


# A bit in one cycle, first through its flip-flop's D input in the reset cycle, then as
# the output bit itself
def decide_bit(drivers, name, index, cycle):
    bit = port_bit(name, index)
    flop = driving_flop(drivers, bit) if cycle == 0 else None
    if flop:
        d_net, inverted = flop
        for value in (0, 1):
            if proof_count >= args.max_proofs:
                return None, f"over the limit of {args.max_proofs} proofs"
            result, target = prove("d", {"D_NET": d_net, "VALUE": value})
            if result == "proved":
                return value ^ inverted, target
            if result == "undecided":
                return None, f"make {target} undecided"
    for value in (0, 1):
        if proof_count >= args.max_proofs:
            return None, f"over the limit of {args.max_proofs} proofs"
        result, target = prove("out", {"OUT_BIT": bit, "CYCLE": cycle, "VALUE": value})
        if result == "proved":
            return value, target
        if result == "undecided":
            return None, f"make {target} undecided"
    return None, "neither 0 nor 1 holds from every state"


# Nets whose values after release carry an output bit by induction, per unit and port bit
def read_holds():
    holds = {}
    path = pathlib.Path(args.holds)
    if not path.exists():
        return holds
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        nets = [field.rsplit("=", 1) for field in fields[2:]]
        if len(fields) < 3 or any(len(net) != 2 or net[1] not in ("0", "1") for net in nets):
            fail(f"unparsed line in {args.holds}: {line}")
        if fields[0] == args.unit:
            holds[fields[1]] = [(net, int(value)) for net, value in nets]
    return holds


# Every cycle from 2 on at once: each held net is proved in cycle 1 as an output
# bit, then one step shows that the held values carry over to the next cycle and
# give the bit its value there
def decide_by_hold(bit, hold):
    for net, held in hold:
        if proof_count >= args.max_proofs:
            return None, f"over the limit of {args.max_proofs} proofs"
        result, target = prove("out", {"OUT_BIT": net, "CYCLE": 1, "VALUE": held})
        if result != "proved":
            return None, f"make {target} {result}"
    nets = " ".join(f"{net}={held}" for net, held in hold)
    for value in (0, 1):
        if proof_count >= args.max_proofs:
            return None, f"over the limit of {args.max_proofs} proofs"
        result, target = prove("hold", {"OUT_BIT": bit, "HOLD": nets, "VALUE": value})
        if result == "proved":
            return value, target
        if result == "undecided":
            return None, f"make {target} undecided"
    return None, "the held nets give the bit neither 0 nor 1"


def decide():
    unknown = read_simulation()
    holds = read_holds()
    summary = f"{len(checked)} outputs ({checked_bits} bits) of {args.unit}"
    if not unknown:
        print(f"xreset: PASS, {summary} known in simulation, no proof needed")
        return
    if not args.proof_dir:
        fail("unknown bits and no --proof-dir")
    pathlib.Path(args.proof_dir).mkdir(parents=True, exist_ok=True)

    drivers = read_cells()
    proved = {0: 0, 1: 0}
    undecided = 0
    for (name, index), cycles in sorted(unknown.items()):
        how = None
        bit = port_bit(name, index)
        later = [cycle for cycle in cycles if cycle >= 2]
        if bit in holds and later:
            value, how = decide_by_hold(bit, holds[bit])
            for cycle in later:
                if value is None:
                    undecided += 1
                    print(f"xreset: {bit} in cycle {cycle} is unknown and not proved: {how}")
                else:
                    proved[value] += 1
                    print(f"xreset: {bit} in cycle {cycle} proved {value} by make {how} and its held nets")
            cycles = [cycle for cycle in cycles if cycle < 2]
            how = None
        for cycle in cycles:
            # Later cycles of a bit that failed take longer proofs and cannot pass the check
            if how and value is None:
                undecided += 1
                print(f"xreset: {port_bit(name, index)} in cycle {cycle} is unknown and not proved: not tried")
                continue
            value, how = decide_bit(drivers, name, index, cycle)
            if value is None:
                undecided += 1
                print(f"xreset: {port_bit(name, index)} in cycle {cycle} is unknown and not proved: {how}")
            else:
                proved[value] += 1
                print(f"xreset: {port_bit(name, index)} in cycle {cycle} proved {value} by make {how}")

    counts = (f"{len(unknown)} of them unknown in simulation at {sum(map(len, unknown.values()))} checks, "
              f"{proved[0]} proved 0, {proved[1]} proved 1, {undecided} not proved, {proof_count} proofs run")
    if undecided:
        fail(f"{summary}, {counts}")
    print(f"xreset: PASS, {summary}, {counts}")


if args.decide:
    decide()
elif args.out:
    write_testbench()
else:
    fail("neither --out nor --decide given")
