#!/usr/bin/env python3
# usage: cut.py source module_name output [old new]
#   copy of rhn_l2_data under another name, with its data array replaced by ports, and with a
#   row's old text replaced by its new text when given

import sys

source, name, output = sys.argv[1:4]
text = open(source).read()

if len(sys.argv) == 6:
    old, new = sys.argv[4:6]
    lines = text.split("\n")
    found = [i for i, line in enumerate(lines) if line.split("//")[0].strip() == old]
    if len(found) != 1:
        sys.exit(f"cut: old text found {len(found)} times")
    line = lines[found[0]]
    lines[found[0]] = line[: len(line) - len(line.lstrip())] + new
    text = "\n".join(lines)

ports_end = "    output l2_wb_data_t    victim_o\n);"
instance = "  rhn_l2_data_array #("
if not text.startswith("`include") or ports_end not in text or instance not in text:
    sys.exit("cut: rhn_l2_data does not have the expected port list or array instance")

text = text.replace("module rhn_l2_data\n", f"module {name}\n", 1)
text = text.replace(ports_end, """    output l2_wb_data_t    victim_o,

    output logic array_req_o,
    output logic array_we_o,
    output logic [$clog2(NumSets)+L2WayIdWidth-1:0] array_row_o,
    output l2_line_data_t array_wdata_o,
    input l2_line_data_t array_rdata_i
);""", 1)

start = text.index(instance)
end = text.index("  );\n", start) + len("  );\n")
text = text[:start] + """  assign array_req_o = array_req;
  assign array_we_o = array_we;
  assign array_row_o = array_row;
  assign array_wdata_o = array_wdata;
  assign array_rdata = array_rdata_i;
""" + text[end:]

open(output, "w").write(text)
