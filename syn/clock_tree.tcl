# Before clock tree synthesis: the port constraints take the tree's insertion
# delay from here on (syn/constraint.sdc, INSERTION DELAY), and hold repair
# may add the buffers it needs (syn/repair_hold.tcl). The flow clears SDC_FILE
# before this stage, so the SDC is found beside this script.
set ::sd_clock_tree 1
read_sdc [file join [file dirname [info script]] constraint.sdc]
source [file join [file dirname [info script]] repair_hold.tcl]
