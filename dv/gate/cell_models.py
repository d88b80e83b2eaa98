#!/usr/bin/env python3
"""Write continuous-assign models of the combinational ASAP7 cells that a netlist uses.

Each output is assigned the Boolean function of its pin in the TT RVT Liberty files, so the
models carry no primitives, internal nets or specify blocks. --check compares every written
model with the platform's TT Verilog model of the same cell in Icarus, over every combination of
0, 1 and X on its inputs, so the two agree on X as well.
"""
import argparse
import gzip
import os
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
LIBERTY = [
    "asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
]
VERILOG = ["AO", "OA", "SIMPLE", "INVBUF"]
# the flop becomes a register or takes the SEQ model, the macros take fakeram7_models.v
FLOP = "DFFHQx4_ASAP7_75t_R"
OTHER = re.compile(r"^(DFFHQx4_ASAP7_75t_R|fakeram7_\w+)$")
INSTANCE = re.compile(r"^\s*([A-Za-z][A-Za-z0-9_]*_ASAP7_75t_R|fakeram7_\w+)\s+\S+\s*\(\s*$", re.M)
GROUP = re.compile(r"\b(cell|pin)\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)\s*\{")
ATTRIBUTE = re.compile(r"(?<![A-Za-z_])(direction|function)\s*:\s*\"?([^\";]*)\"?\s*;")
PIN = re.compile(r"^\s*\.([A-Za-z0-9_]+)\((.*)\),?\s*$")
TOKEN = re.compile(r"\s*(?:([A-Za-z_][A-Za-z0-9_]*)|([01])|([!*+^()]))")


def lib_dir():
    return pathlib.Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "lib" / "NLDM"


def verilog_dir():
    return pathlib.Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"


def closing(text, start):
    """Index just past the brace that closes the group opened before start."""
    depth = 1
    index = start
    while depth:
        opening = text.find("{", index)
        ending = text.index("}", index)
        if opening != -1 and opening < ending:
            depth += 1
            index = opening + 1
        else:
            depth -= 1
            index = ending + 1
    return index


def read_cells(text):
    """Map each cell name to (inputs, {output: function}) from one Liberty file."""
    cells = {}
    position = 0
    while True:
        match = GROUP.search(text, position)
        if not match:
            return cells
        if match.group(1) != "cell":
            position = match.end()
            continue
        end = closing(text, match.end())
        body = text[match.end():end]
        inputs, outputs = [], {}
        for pin in GROUP.finditer(body):
            if pin.group(1) != "pin":
                continue
            pin_body = body[pin.end():closing(body, pin.end())]
            # nested groups (timing, power) hold no direction or function of the pin
            top_level = re.sub(r"\{[^{}]*\}", "", pin_body)
            while re.search(r"\{[^{}]*\}", top_level):
                top_level = re.sub(r"\{[^{}]*\}", "", top_level)
            attributes = dict(ATTRIBUTE.findall(top_level))
            if attributes.get("direction") == "input":
                inputs.append(pin.group(2))
            elif attributes.get("direction") == "output":
                outputs[pin.group(2)] = attributes.get("function")
        cells[match.group(2)] = (inputs, outputs)
        position = end


def expression(function, inputs):
    """Verilog form of a Liberty function, which must use only ! * + ^, parentheses and pins."""
    words = []
    position = 0
    previous = None
    while position < len(function.rstrip()):
        match = TOKEN.match(function, position)
        if not match:
            raise ValueError(f"cannot read '{function}'")
        name, constant, operator = match.groups()
        kind = "operand" if name or constant else operator
        # Liberty also allows AND by juxtaposition, which these libraries never use
        if kind in ("operand", "(", "!") and previous in ("operand", ")"):
            raise ValueError(f"implied AND in '{function}'")
        if name and name not in inputs:
            raise ValueError(f"'{function}' reads {name}, not an input")
        if name:
            words.append(name)
        elif constant:
            words.append(f"1'b{constant}")
        else:
            words.append({"!": "~", "*": "&", "+": "|"}.get(operator, operator))
        previous = kind
        position = match.end()
    return " ".join(words).replace("~ ", "~").replace("( ", "(").replace(" )", ")")


def substitute(function, pins):
    """A Liberty function with each pin replaced by the net on it."""
    words = []
    position = 0
    while position < len(function.rstrip()):
        match = TOKEN.match(function, position)
        name, constant, operator = match.groups()
        if name:
            words.append(f"({pins[name]} )")
        elif constant:
            words.append(f"1'b{constant}")
        else:
            words.append({"!": "~", "*": "&", "+": "|"}.get(operator, operator))
        position = match.end()
    return " ".join(words)


def inline(source, target, cells, flops=False):
    """Copy a netlist with every combinational cell replaced by assigns of its outputs.

    With flops, each DFFHQx4 becomes a register of its own, written in an always block.
    """
    replaced = 0
    with open(source) as reader, open(target, "w") as writer:
        lines = iter(reader)
        for line in lines:
            match = INSTANCE.match(line)
            if not match or (match.group(1) not in cells and not (flops and match.group(1) == FLOP)):
                writer.write(line)
                continue
            pins = {}
            for pin_line in lines:
                if pin_line.strip() == ");":
                    break
                pin = PIN.match(pin_line)
                if not pin:
                    raise ValueError(f"{source}: cannot read '{pin_line.strip()}'")
                pins[pin.group(1)] = pin.group(2).strip()
            if match.group(1) == FLOP:
                known = {"CLK", "D", "Q"}
            else:
                known = set(cells[match.group(1)][0]) | set(cells[match.group(1)][1])
            unknown = sorted(set(pins) - known)
            if unknown:
                raise ValueError(f"{source}: {match.group(1)} has no pin {', '.join(unknown)}")
            replaced += 1
            if match.group(1) == FLOP:
                state = f"flop_{replaced}"
                writer.write(f"  reg {state};\n  always @(posedge {pins['CLK']} ) {state} <= {pins['D']} ;\n"
                             f"  assign {pins['Q']} = {state};\n")
                continue
            for output, function in cells[match.group(1)][1].items():
                if pins.get(output):
                    writer.write(f"  assign {pins[output]} = {substitute(function, pins)};\n")
    return replaced


def library():
    cells = {}
    for name in LIBERTY:
        with gzip.open(lib_dir() / name, "rt") as handle:
            cells.update(read_cells(handle.read()))
    return cells


def used_cells(netlists):
    used = set()
    for path in netlists:
        with open(path) as handle:
            for line in handle:
                match = INSTANCE.match(line)
                if match:
                    used.add(match.group(1))
    return sorted(used)


def model(name, inputs, outputs):
    ports = ", ".join(list(outputs) + inputs)
    lines = [f"module {name} ({ports});"]
    if inputs:
        lines.append(f"  input {', '.join(inputs)};")
    lines.append(f"  output {', '.join(outputs)};")
    for pin, function in outputs.items():
        if function is None:
            raise ValueError(f"{name}: output {pin} has no function")
        lines.append(f"  assign {pin} = {expression(function, inputs)};")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def write_models(netlists, target):
    cells = library()
    used = used_cells(netlists)
    missing = [name for name in used if name not in cells and not OTHER.match(name)]
    if missing:
        raise SystemExit(f"no Liberty function for {', '.join(missing)}")
    modelled = [name for name in used if name in cells]
    text = [f"// generated by dv/gate/cell_models.py from the ASAP7 TT RVT Liberty functions, "
            f"{len(modelled)} cells\n"]
    text += [model(name, *cells[name]) for name in modelled]
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("\n".join(text))
    return modelled


def reference_models(names):
    """The platform's TT Verilog model of each cell, renamed with a _ref suffix."""
    wanted = set(names)
    found = {}
    for group in VERILOG:
        path = next(verilog_dir().glob(f"asap7sc7p5t_{group}_RVT_TT_*.v"))
        for match in re.finditer(r"^module (\S+)\s*\(.*?^endmodule", path.read_text(), re.M | re.S):
            if match.group(1) in wanted:
                found[match.group(1)] = match.group(0).replace(
                    f"module {match.group(1)}", f"module {match.group(1)}_ref", 1)
    return found


def check(models, names):
    """Drive every input value, X included, into both models of each cell and compare the outputs."""
    cells = library()
    references = reference_models(names)
    missing = sorted(set(names) - set(references))
    if missing:
        print(f"no platform Verilog model of {', '.join(missing)}")
        return False
    lines = ["module cell_check;", "  integer errors = 0;", "  integer value, digits, index;"]
    body = []
    for number, name in enumerate(names):
        inputs, outputs = cells[name]
        width = max(len(inputs), 1)
        lines.append(f"  reg [{width - 1}:0] in_{number};")
        for suffix in ("model", "ref"):
            lines.append(f"  wire [{len(outputs) - 1}:0] {suffix}_{number};")
            pins = [f".{pin}(in_{number}[{bit}])" for bit, pin in enumerate(inputs)]
            pins += [f".{pin}({suffix}_{number}[{bit}])" for bit, pin in enumerate(outputs)]
            module = name if suffix == "model" else f"{name}_ref"
            lines.append(f"  {module} u_{suffix}_{number} ({', '.join(pins)});")
        body += [f"    for (value = 0; value < {3 ** len(inputs)}; value = value + 1) begin",
                 "      digits = value;",
                 f"      for (index = 0; index < {len(inputs)}; index = index + 1) begin",
                 f"        in_{number}[index] = digits % 3 == 0 ? 1'b0 : digits % 3 == 1 ? 1'b1 : 1'bx;",
                 "        digits = digits / 3;",
                 "      end",
                 "      #1;",
                 f"      if (model_{number} !== ref_{number}) begin",
                 "        errors = errors + 1;",
                 f"        $display(\"MISMATCH {name} inputs %b model %b platform %b\", "
                 f"in_{number}, model_{number}, ref_{number});",
                 "      end",
                 "    end"]
    lines += ["  initial begin", *body,
              f"    $display(\"checked {len(names)} cells, %0d mismatches\", errors);",
              "    if (errors == 0) $display(\"TEST PASSED\");",
              "    else $display(\"TEST FAILED\");",
              "    $finish;", "  end", "endmodule"]
    with tempfile.TemporaryDirectory() as folder:
        bench = pathlib.Path(folder) / "cell_check.v"
        bench.write_text("\n".join(lines) + "\n" + "\n".join(references[name] for name in names))
        image = pathlib.Path(folder) / "cell_check.vvp"
        status = subprocess.run(["iverilog", "-g2012", "-o", str(image), str(bench), str(models)],
                                capture_output=True, text=True)
        if status.returncode != 0:
            print(status.stdout + status.stderr)
            return False
        status = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
    output = status.stdout + status.stderr
    print("\n".join(line for line in output.splitlines() if not line.startswith("VCD")))
    return status.returncode == 0 and "TEST PASSED" in output and "MISMATCH" not in output


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", nargs="+", type=pathlib.Path)
    parser.add_argument("--out", type=pathlib.Path, default=ROOT / "build" / "gate" / "dzh_asap7_cells.v")
    parser.add_argument("--check", action="store_true",
                        help="compare the models with the platform's Verilog models in Icarus")
    args = parser.parse_args()

    names = write_models(args.netlist, args.out)
    print(f"wrote {len(names)} cell models to {args.out}")
    if args.check and not check(args.out, names):
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
