# Cell count and area per module of the synthesized netlist.
yosys -import
set lib_args {}
foreach lib $::env(SD_LIBS) {
  read_liberty -lib $lib
  lappend lib_args -liberty $lib
}
read_verilog $::env(SD_NETLIST)
hierarchy -check -top $::env(SD_TOP)
tee -q -o $::env(SD_OUT)/stat.json stat -json {*}$lib_args
