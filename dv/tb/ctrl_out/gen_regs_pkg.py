#!/usr/bin/env python3
import re
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[3]
header = (root / "include" / "rdm_regs.h").read_text()
lines = ["// Register map for the testbench, generated from the C register header by gen_regs_pkg.py.",
         "package rdm_regs_pkg;", ""]
for name, value in re.findall(r"^#define\s+(RDM_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", header, re.M):
    number = int(value, 0)
    lines.append(f"  localparam logic [31:0] {name} = 32'h{number:08X};")
lines += ["", "endpackage", ""]
target = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).with_name("rdm_regs_pkg.sv")
target.write_text("\n".join(lines))
