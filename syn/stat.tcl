# Cell count and area per module of the synthesized netlist.
yosys -import
set lib_args {}
foreach lib $::env(SD_LIBS) {
  read_liberty -lib $lib
  lappend lib_args -liberty $lib
}
read_verilog $::env(SD_NETLIST)

# The units are left undefined in the glue netlist.
if {[info exists ::env(SD_BLACKBOXES)]} {
  hierarchy -top $::env(SD_TOP)
} else {
  hierarchy -check -top $::env(SD_TOP)
}
tee -q -o $::env(SD_OUT)/stat.json stat -json {*}$lib_args
