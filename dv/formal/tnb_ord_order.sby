[tasks]
small
medium

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS tnb_pkg.sv tnb_fifo_ptr.sv tnb_fifo.sv tnb_ram_1r1w.sv tnb_ord_queue.sv tnb_ord.sv tnb_ord_props.sv tnb_ord_formal.sv --top tnb_ord_formal
prep -top tnb_ord_formal
flatten
opt_clean
memory_map
splitcells
opt_clean

[files]
../../rtl/tnb_fifo_ptr.sv
../../rtl/tnb_fifo.sv
../../rtl/tnb_ram_1r1w.sv
../../rtl/tnb_ord_queue.sv
../../rtl/tnb_ord.sv
tnb_ord_props.sv
tnb_ord_formal.sv

--pycode-begin--
# The package is read with smaller queues and arrival numbers. Each size must be found exactly
# once, and no line may look like a section header of this file.
import re
if task == "small":
    sizes = {"ARRIVAL_W": 4, "P_HDR_DEPTH": 4, "NP_DEPTH": 2, "CPL_DEPTH": 2}
else:
    sizes = {"ARRIVAL_W": 5, "P_HDR_DEPTH": 8, "NP_DEPTH": 4, "CPL_DEPTH": 4}
output("[file tnb_pkg.sv]")
found = []
for line in open("../../rtl/tnb_pkg.sv"):
    line = line.rstrip("\n")
    match = re.match(r"^(\s*localparam int (\w+) = )(\d+);(.*)$", line)
    if match and match.group(2) in sizes:
        line = f"{match.group(1)}{sizes[match.group(2)]};{match.group(4)}"
        found.append(match.group(2))
    if re.match(r"^\s*\[.*\]\s*$", line):
        raise ValueError(f"package line reads as a section header: {line}")
    output(line)
if sorted(found) != sorted(sizes):
    raise ValueError(f"sizes not found exactly once in tnb_pkg.sv: {found}")
--pycode-end--
