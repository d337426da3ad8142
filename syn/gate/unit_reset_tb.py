#!/usr/bin/env python3
"""Writes an Icarus testbench that starts a unit netlist from X through reset."""
import re
import sys

RESET_CYCLES = 16
IDLE_CYCLES = 2000


def ports(netlist, design):
    """Direction, width and name of every port of the design's module."""
    found = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if line.startswith(f"module {design}("):
                inside = True
            elif inside and line.startswith("endmodule"):
                break
            elif inside:
                match = re.match(r"\s*(input|output)\s*(?:\[(\d+):0\])?\s*(\w+);", line)
                if match:
                    width = int(match.group(2)) + 1 if match.group(2) else 1
                    found.append((match.group(1), width, match.group(3)))
    if not found:
        sys.exit(f"error: no ports of {design} in {netlist}")
    return found


def main():
    netlist, design, top_outputs = sys.argv[1], sys.argv[2], sys.argv[3].split()
    port_list = ports(netlist, design)
    names = [name for _, _, name in port_list]
    for name in top_outputs:
        if name not in names:
            sys.exit(f"error: {design} has no output {name}")

    # Handshake and interrupt outputs must be known from the first reset edge
    control = [name for direction, _, name in port_list
               if direction == "output" and re.search(r"(valid|ready|irq)$", name)]
    if not control:
        sys.exit(f"error: {design} has no valid, ready or irq output")
    top_control = ", ".join(top_outputs) if top_outputs else "1'b0"
    lines = ["`timescale 1ns / 10ps", "", "module tb_unit_reset;", "  logic i_clk = 1'b0;",
             "  logic i_rst_n = 1'b0;"]
    for direction, width, name in port_list:
        if name in ("i_clk", "i_rst_n"):
            continue
        if direction == "input":
            # Sinks are ready and every source is idle
            value = "'1" if name.endswith("ready") else "'0"
            lines.append(f"  logic [{width - 1}:0] {name} = {value};")
        else:
            lines.append(f"  logic [{width - 1}:0] {name};")
    lines += [f"  {design} dut (.*);", "", "  always #1.25 i_clk = ~i_clk;", "",
              f"  wire [{len(control) - 1}:0] control = {{{', '.join(control)}}};",
              f"  wire [{max(len(top_outputs), 1) - 1}:0] top_control = {{{top_control}}};",
              "  int errors = 0;", "",
              "  initial begin",
              f"    for (int cycle = 0; cycle < {RESET_CYCLES + IDLE_CYCLES}; cycle++) begin",
              f"      if (cycle == {RESET_CYCLES}) i_rst_n = 1'b1;",
              "      @(negedge i_clk);",
              "      if ($isunknown(control) || (!i_rst_n && top_control !== '0)) begin",
              "        errors++;",
              "        if (errors <= 10) $display(\"FAIL cycle %0d reset %b: control %b\","
              " cycle, i_rst_n, control);",
              "      end",
              "    end",
              "    if (errors == 0) begin",
              f"      $display(\"{design}: %0d control outputs known for %0d cycles from X\","
              f" $bits(control), {RESET_CYCLES + IDLE_CYCLES});",
              "      $display(\"PASS\");",
              "    end",
              "    $finish;",
              "  end", "", "endmodule"]
    print("\n".join(lines))


if __name__ == "__main__":
    main()
