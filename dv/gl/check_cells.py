#!/usr/bin/env python3
"""Compares the kit's Verilog model of every standard cell of a netlist with its Liberty function."""

import argparse
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import flatten_cells  # noqa: E402

STEPS = 20000


def used_cells(netlist, keep):
    used = set()
    with open(netlist) as source:
        for line in source:
            match = flatten_cells.INSTANCE_RE.match(line)
            if match and match.group(1) not in ("module", "input", "output", "wire", "inout"):
                used.add(match.group(1))
    return sorted(used - set(keep))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--liberty", action="append", required=True)
    parser.add_argument("--keep", action="append", default=[])
    parser.add_argument("--models", required=True, help="file list of the kit's cell models")
    parser.add_argument("--dir", required=True, help="work folder")
    parser.add_argument("netlist")
    args = parser.parse_args()
    os.makedirs(args.dir, exist_ok=True)

    cells = flatten_cells.read_cells(args.liberty)
    inputs = 0
    outputs = []
    body = []
    for name in used_cells(args.netlist, args.keep):
        if name not in cells:
            print(f"check_cells: FAIL {name} is in no Liberty file")
            return 1
        # A flop with clear and preset is checked with each tied off in turn, as the netlist uses it
        ff = cells[name]["ff"]
        tied_variants = [None]
        if ff and ff["clear"] and ff["preset"]:
            tied_variants = [flatten_cells.inactive_value(ff["clear"]), flatten_cells.inactive_value(ff["preset"])]
        for variant, tied in enumerate(tied_variants):
            pins = []
            for pin, (direction, _) in cells[name]["pins"].items():
                if tied and pin == tied[0]:
                    net = "1'b" + tied[1]
                elif direction == "input":
                    net = "clk" if ff and pin == ff["clock"] else f"in[{inputs}]"
                    inputs += net != "clk"
                else:
                    net = f"out[{len(outputs)}]"
                    outputs.append(f"{name}.{pin}" + (f" ({tied[0]} tied)" if tied else ""))
                pins.append(f"    .{pin}({net})")
            body.append(f"  {name} u_{name}_{variant} (\n" + ",\n".join(pins) + "\n  );\n")

    # KIT MODELS AND LIBERTY FUNCTIONS
    kit = os.path.join(args.dir, "cells_kit.v")
    with open(kit, "w") as out:
        out.write(f"module cells_kit(clk, in, out);\n  input clk;\n  input [{inputs - 1}:0] in;\n"
                  f"  output [{len(outputs) - 1}:0] out;\n")
        out.writelines(body)
        out.write("endmodule\n")
    flat = os.path.join(args.dir, "cells_flat.v")
    command = [sys.executable, os.path.join(os.path.dirname(os.path.abspath(__file__)), "flatten_cells.py")]
    for path in args.liberty:
        command += ["--liberty", path]
    subprocess.run(command + [kit, flat + ".tmp"], check=True)
    with open(flat + ".tmp") as source, open(flat, "w") as out:
        out.write(re.sub(r"\bmodule cells_kit\b", "module cells_flat", source.read()))

    # TESTBENCH
    # Random inputs with the clock toggled every step. Flops start from unknown values in both
    # views, so outputs are compared from the fourth step on.
    tb = os.path.join(args.dir, "tb_cells.sv")
    names = ", ".join(f'"{name}"' for name in outputs)
    with open(tb, "w") as out:
        out.write(f"""module tb_cells;
  localparam int Inputs = {inputs};
  localparam int Outputs = {len(outputs)};
  localparam string Names[Outputs] = '{{{names}}};
  logic clk = 1'b0;
  logic [Inputs-1:0] in;
  wire [Outputs-1:0] out_kit, out_flat;
  int errors = 0;
  cells_kit u_kit (.clk(clk), .in(in), .out(out_kit));
  cells_flat u_flat (.clk(clk), .in(in), .out(out_flat));
  initial begin
    for (int step = 0; step < {STEPS}; step++) begin
      for (int bit_index = 0; bit_index < Inputs; bit_index++) in[bit_index] = 1'($urandom);
      #1 clk = ~clk;
      #1;
      if (step >= 4) begin
        for (int o = 0; o < Outputs; o++) begin
          if (out_kit[o] !== out_flat[o]) begin
            if (errors < 20) $display("MISMATCH step %0d %s kit %b flat %b", step, Names[o], out_kit[o], out_flat[o]);
            errors++;
          end
        end
      end
    end
    if (errors == 0) $display("PASS cells %0d outputs over %0d steps", Outputs, {STEPS});
    else $display("FAIL cells %0d mismatches", errors);
    $finish;
  end
endmodule
""")
    with open(args.models) as handle:
        models = [line.strip() for line in handle if line.strip()]
    build = os.path.join(args.dir, "obj")
    result = subprocess.run(["verilator", "--binary", "--timing", "--x-initial", "unique", "--x-assign", "unique",
                             "-Wno-fatal", "-Wno-lint", "-Wno-style", "--timescale", "1ns/1ps", "--top-module",
                             "tb_cells", tb, kit, flat] + models + ["-Mdir", build],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        print(result.stdout[-3000:])
        print("check_cells: FAIL build")
        return 1
    run = subprocess.run([os.path.join(build, "Vtb_cells"), "+verilator+rand+reset+2"],
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    print("\n".join(line for line in run.stdout.splitlines() if line.startswith(("PASS", "FAIL", "MISMATCH"))))
    passed = run.returncode == 0 and any(line.startswith("PASS cells") for line in run.stdout.splitlines())
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
