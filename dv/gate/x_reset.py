#!/usr/bin/env python3

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

CLOCK = "i_clk"
RESET = "i_rst_n"
PERIOD_PS = 1739
# Link inputs go up a few cycles after the reset, so the outputs they gate are checked with the
# function resets over
LINK_UP = re.compile(r"link_up$")
LINK_UP_DELAY = 4

# tnb_cont holds the function and link resets high through the global reset and drops them together
# CONT_LAG cycles after the link-up inputs rise, once it has registered the link state and then the
# resets. Its event, fail, containment and epoch outputs stay low, so those inputs are held low with
# the idle ones. A part select holds only its bits (the function reset bits of CONT_STATUS).
CONT_LAG = 2
RESET_RELEASE = LINK_UP_DELAY + CONT_LAG
RESET_INPUTS = {
    "tnb_rx": ("i_func_reset", "i_link_reset"),
    "tnb_xlat": ("i_func_reset",),
    "tnb_ord": (),
    "tnb_npt": (),
    "tnb_npt_tags": (),
    "tnb_npt_buf": (),
    "tnb_npt_emit": (),
    "tnb_npt_emit_data": (),
    "tnb_cfg": ("i_func_reset", "i_cont_status[5:4]"),
    "tnb_egr": ("i_func_reset", "i_link_reset"),
    "tnb_cont": (),
    "tnb_msg": ("i_func_reset",),
    "tnb_top": (),
}
RESET_SELECT = re.compile(r"^(\w+)(?:\[(\d+):(\d+)\])?$")

# The check of tnb_cont compares its outputs with that schedule, so a change of its latency shows
SCHEDULE_HIGH = {"tnb_cont": ("o_a_func_reset", "o_b_func_reset", "o_a_link_reset", "o_b_link_reset")}
SCHEDULE_LOW = {"tnb_cont": ("o_event", "o_event_early", "o_fail", "o_fail_link", "o_fail_stall", "o_epoch",
                             "o_contained")}

# Handshakes, stream ends, interrupts, credit returns and the reset and event strobes. Fields
# that travel with a valid (a window index, byte enables, the last DW of a piece, the tag and
# kind of a release or commit) are data, and so is an output that has an output of its own name
# with _valid added.
CONTROL_NAME = re.compile(
    r"valid|ready|grant|last(?!_dw|_line)|irq|pop|free|release(?!_(?:tag|drop|ans)$)|retire|issued|started(?!_tag)"
    r"|chosen|abandon|recall|commit(?!_tag)|abort|(?<!release_)drop$|stall$|reset|event|fail|contained|tick"
    r"|idle|init_flr|arm$|clear|write_en")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([\w$\\.\[\]]+)\s*;")


class NetlistError(Exception):
    pass


def module_lines(netlist, top):
    """The lines of module top in the netlist, after its header and before endmodule."""
    inside = False
    with open(netlist) as handle:
        for line in handle:
            if not inside:
                inside = re.match(rf"\s*module\s+{re.escape(top)}\s*\(", line) is not None
                continue
            if line.strip().startswith("endmodule"):
                return
            yield line
    if not inside:
        raise NetlistError(f"no module {top} in {netlist}")


def read_ports(netlist, top):
    ports = []
    for line in module_lines(netlist, top):
        if match := PORT.match(line):
            direction, msb, lsb, name = match.groups()
            if direction == "inout":
                raise NetlistError(f"inout port {name} in {top}")
            width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
            ports.append((direction, name, width))
    names = [name for _, name, _ in ports]
    for needed in (CLOCK, RESET):
        if needed not in names:
            raise NetlistError(f"{top} has no port {needed}")
    return ports


def reset_holds(top, inputs):
    if top not in RESET_INPUTS:
        raise NetlistError(f"no reset indications listed for {top}")
    widths = dict(inputs)
    holds = {}
    for entry in RESET_INPUTS[top]:
        name, msb, lsb = RESET_SELECT.match(entry).groups()
        if name not in widths:
            raise NetlistError(f"{top} has no input {name}")
        msb, lsb = (int(msb), int(lsb)) if msb is not None else (widths[name] - 1, 0)
        if msb >= widths[name] or lsb > msb:
            raise NetlistError(f"{top} input {name} has no bits {msb}:{lsb}")
        holds[name] = holds.get(name, 0) | ((1 << (msb + 1)) - (1 << lsb))
    return holds


def scheduled_outputs(top, outputs):
    widths = dict(outputs)
    expected = [(name, True) for name in SCHEDULE_HIGH.get(top, ())]
    expected += [(name, False) for name in SCHEDULE_LOW.get(top, ())]
    missing = [name for name, _ in expected if name not in widths]
    if missing:
        raise NetlistError(f"{top} has no output {', '.join(missing)}")
    return [(name, widths[name], high) for name, high in expected]


def testbench(top, ports, reset_cycles, check_cycles, active):
    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in (CLOCK, RESET)]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    names = {name for name, _ in outputs}
    holds = reset_holds(top, inputs)
    scheduled = scheduled_outputs(top, outputs)
    control = [(name, width) for name, width in outputs
               if CONTROL_NAME.search(name) and f"{name}_valid" not in names]
    if not control:
        raise NetlistError(f"{top} has no control output")
    missing = [name for name in active if name not in names]
    if missing:
        raise NetlistError(f"{top} has no output {', '.join(missing)}")
    links = [name for name, _ in inputs if LINK_UP.search(name)]
    lines = ["`timescale 1ps / 1ps", "module tnb_gate_x_tb;", f"  reg {CLOCK} = 1'b0;", f"  reg {RESET} = 1'b0;"]

    # PORTS
    for name, width in inputs:
        lines.append(f"  reg [{width - 1}:0] {name} = {width}'h{holds.get(name, 0):x};")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    connections = [f"      .{name}({name})" for _, name, _ in ports]
    lines += [f"  {top} dut (", ",\n".join(connections), "  );", ""]

    # CLOCK AND RESET
    lines += [
        f"  always #{PERIOD_PS // 2} {CLOCK} = ~{CLOCK};",
        "  integer cycle;",
        "  integer unknown = 0;",
        "  integer off_schedule = 0;",
        "  initial begin",
        f"    repeat ({reset_cycles}) @(posedge {CLOCK});",
        f"    #1 {RESET} = 1'b1;",
        f"    repeat ({LINK_UP_DELAY}) @(posedge {CLOCK});",
    ]
    lines += [f"    #1 {name} = 1'b1;" for name in links]
    if holds:
        lines += [f"    repeat ({CONT_LAG}) @(posedge {CLOCK});", "    #1;"]
        lines += [f"    {name} = '0;" for name in holds]
    lines += ["  end", ""]
    for index, _ in enumerate(active):
        lines.append(f"  reg seen_{index} = 1'b0;")

    # CHECKS
    # The check starts in the last cycle of reset and samples at the falling edge.
    lines += [
        "  initial begin",
        f"    repeat ({reset_cycles - 1}) @(posedge {CLOCK});",
        f"    for (cycle = 0; cycle <= {check_cycles}; cycle = cycle + 1) begin",
        f"      @(negedge {CLOCK});",
    ]
    for name, _ in control:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f'        $display("unknown %0s = %b, %0d cycles after reset", "{name}", {name}, cycle);')
        lines.append("        unknown = unknown + 1;")
        lines.append("      end")
    for name, width, high in scheduled:
        value = f"(cycle <= {RESET_RELEASE} ? {{{width}{{1'b1}}}} : {width}'b0)" if high else f"{width}'b0"
        lines.append(f"      if ({name} !== {value}) begin")
        lines.append(f'        $display("off schedule %0s = %b, %0d cycles after reset", "{name}", {name}, cycle);')
        lines.append("        off_schedule = off_schedule + 1;")
        lines.append("      end")
    for index, name in enumerate(active):
        lines.append(f"      if ({name} === 1'b1) seen_{index} = 1'b1;")
    lines += ["    end"]
    for index, name in enumerate(active):
        lines.append(f"    if (!seen_{index}) begin")
        lines.append(f'      $display("{name} never went high after reset");')
        lines.append("      unknown = unknown + 1;")
        lines.append("    end")
    released = f", {len(holds)} reset inputs released {RESET_RELEASE} cycles after it" if holds else ""
    compared = f", {len(scheduled)} outputs compared with the reset schedule" if scheduled else ""
    lines += [
        f'    $display("checked {len(control)} control outputs of {len(outputs)} for {check_cycles} cycles after '
        f'{reset_cycles} cycles of reset, with {len(links)} link inputs up {LINK_UP_DELAY} cycles after it'
        f'{released}{compared}");',
        '    if (unknown == 0 && off_schedule == 0) $display("X-RESET PASSED");',
        '    else $display("X-RESET FAILED with %0d unknown and %0d off-schedule samples", unknown, off_schedule);',
        "    $finish;",
        "  end",
        "endmodule",
        "",
    ]
    return "\n".join(lines), [name for name, _ in control]


def main():
    parser = argparse.ArgumentParser(description="Netlist from X through reset, with the control outputs checked for X and Z")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--models", type=Path, nargs="+", required=True)
    parser.add_argument("--reset-cycles", type=int, default=32)
    parser.add_argument("--check-cycles", type=int, default=128)
    parser.add_argument("--active", nargs="*", default=[],
                        help="outputs that must go high in the checked cycles, which shows the block left reset")
    arguments = parser.parse_args()

    try:
        ports = read_ports(arguments.netlist, arguments.top)
        text, control = testbench(arguments.top, ports, arguments.reset_cycles, arguments.check_cycles,
                                  arguments.active)
    except (OSError, NetlistError) as error:
        print(f"gate-x {arguments.top}: FAILED, {error}")
        return 1
    arguments.work.mkdir(parents=True, exist_ok=True)
    bench = arguments.work / "tnb_gate_x_tb.v"
    bench.write_text(text)
    (arguments.work / "control_outputs.txt").write_text("\n".join(control) + "\n")
    for model in arguments.models:
        if not model.is_file():
            print(f"gate-x {arguments.top}: FAILED, missing model {model}")
            return 1

    start = time.time()
    image = arguments.work / "sim.vvp"
    compile_log = arguments.work / "compile.log"
    command = ["iverilog", "-g2012", "-s", "tnb_gate_x_tb", "-o", str(image), str(bench),
               str(arguments.netlist)] + [str(model) for model in arguments.models]
    with open(compile_log, "w") as log:
        if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            print(f"gate-x {arguments.top}: FAILED to compile ({compile_log})")
            return 1
    compiled = time.time()
    sim_log = arguments.work / "sim.log"
    with open(sim_log, "w") as log:
        status = subprocess.run(["vvp", "-n", str(image)], stdout=log, stderr=subprocess.STDOUT).returncode
    finished = time.time()
    output = sim_log.read_text()
    passed = status == 0 and "X-RESET PASSED" in output.splitlines()
    times = f"compile {compiled - start:.0f} s, simulation {finished - compiled:.0f} s"
    summary = [line for line in output.splitlines() if line.startswith(("checked", "X-RESET"))]
    print(f"gate-x {arguments.top}: {'passed' if passed else 'FAILED'}, {'; '.join(summary) or 'no result'} ({times})")
    if not passed:
        print("\n".join(output.splitlines()[:40]))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
