#!/usr/bin/env python3
import re
import sys

text = open(sys.argv[1]).read()
start = text.index("module \\miter\n")
end = text.index("\nend\n", start)
body = text[start:end]

widths = {}
for cell in re.finditer(r"cell \$dff \S+\n(.*?)\n  end", body, re.S):
    width = int(re.search(r"parameter \\WIDTH (\d+)", cell.group(1)).group(1))
    q = re.search(r"connect \\Q (.*)", cell.group(1)).group(1)
    widths[q] = width
pairs = [(q, q.replace("\\gold.", "\\gate."), w) for q, w in widths.items() if "\\gold." in q]
missing = [gold for gold, gate, _ in pairs if gate not in widths]
if not pairs or missing:
    sys.exit(f"reset_miter: no gold register, or no twin in the gate for {missing[:3]}")
total = sum(w for _, _, w in pairs)

# START FROM RESET
# In the first step rst_ni is low and every register of the gate holds what
# its twin in the gold holds. Registers without a reset then start equal but
# free, and those with one load their own reset values.

added = f"""
  attribute \\init 1'1
  wire \\reset_first
  wire \\reset_equal
  wire \\reset_held
  wire \\reset_start
  cell $dff \\reset_first_ff
    parameter \\CLK_POLARITY 1
    parameter \\WIDTH 1
    connect \\CLK \\in_clk_i
    connect \\D 1'0
    connect \\Q \\reset_first
  end
  cell $eq \\reset_equal_cell
    parameter \\A_SIGNED 0
    parameter \\B_SIGNED 0
    parameter \\A_WIDTH {total}
    parameter \\B_WIDTH {total}
    parameter \\Y_WIDTH 1
    connect \\A {{ {' '.join(gold for gold, _, _ in pairs)} }}
    connect \\B {{ {' '.join(gate for _, gate, _ in pairs)} }}
    connect \\Y \\reset_equal
  end
  cell $not \\reset_held_cell
    parameter \\A_SIGNED 0
    parameter \\A_WIDTH 1
    parameter \\Y_WIDTH 1
    connect \\A \\in_rst_ni
    connect \\Y \\reset_held
  end
  cell $and \\reset_start_cell
    parameter \\A_SIGNED 0
    parameter \\B_SIGNED 0
    parameter \\A_WIDTH 1
    parameter \\B_WIDTH 1
    parameter \\Y_WIDTH 1
    connect \\A \\reset_equal
    connect \\B \\reset_held
    connect \\Y \\reset_start
  end
  cell $assume \\reset_start_assume
    connect \\A \\reset_start
    connect \\EN \\reset_first
  end"""
open(sys.argv[2], "w").write(text[:end] + added + text[end:])
print(f"{len(pairs)} register pairs, {total} bits")
