#!/usr/bin/env python3
"""Lists every register address of a build from regs/*.yaml for the register sweep."""
import argparse
import pathlib
import sys

import yaml

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
BUILDS = {
    "small": {"port": 3, "venue": 1, "session": 2, "fec_port": 3},
    "large": {"port": 6, "venue": 2, "session": 8, "fec_port": 6},
}
SCOPES = {
    "global": (0x0000, 0),
    "port": (0x1000, 0x100),
    "venue": (0x2000, 0x100),
    "session": (0x3000, 0x40),
    "fec_port": (0x4000, 0x100),
}


def field_mask(reg):
    fields = reg.get("fields")
    if not fields:
        return 0xFFFFFFFF
    mask = 0
    for field in fields:
        bits = str(field["bits"])
        msb, lsb = (int(x) for x in bits.split(":")) if ":" in bits else (int(bits), int(bits))
        mask |= ((1 << (msb - lsb + 1)) - 1) << lsb
    return mask


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", choices=sorted(BUILDS))
    parser.add_argument("out")
    args = parser.parse_args()
    counts = BUILDS[args.build]
    lines = []
    for path in sorted((ROOT / "regs").glob("*.yaml")):
        # a file of enumerations only, such as the reject codes, has no blocks
        for block in yaml.safe_load(path.read_text()).get("blocks", []):
            base, stride = SCOPES[block["scope"]]
            for instance in range(counts.get(block["scope"], 1)):
                block_base = base + instance * stride + block["base"]
                used = set()
                for reg in block["registers"]:
                    used.add(reg["offset"])
                    name = f"{block['name']}{instance if stride else ''}.{reg['name']}"
                    # a register with no fixed reset value is read but not compared after reset
                    reset = reg.get("reset", "none")
                    reset = "-" if reset == "none" else reset
                    lines.append(f"reg {block_base + reg['offset']} {reg['access']} {reset} "
                                 f"{field_mask(reg)} {block['name']} {name}")
                free = [ofs for ofs in range(0, block["size"], 4) if ofs not in used]
                if free:
                    lines.append(f"hole {block_base + free[-1]} {block['name']}")
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
