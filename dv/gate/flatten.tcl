# Verilator has no UDP support, so the cells are taken from their Liberty functions and flattened
# into plain logic. The RAM macros stay as instances of their behavioral models.
foreach lib $::env(GATE_CELL_LIBS) {
  yosys read_liberty -ignore_miss_func $lib
}
foreach lib $::env(GATE_MACRO_LIBS) {
  yosys read_liberty -lib $lib
}

yosys read_verilog $::env(GATE_NETLIST)
yosys hierarchy -check -top $::env(GATE_TOP)
yosys flatten
yosys opt_clean
yosys write_verilog -noattr $::env(GATE_OUT)
