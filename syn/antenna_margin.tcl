# Antenna diodes go in before detailed routing, with a margin on the ratio
# for the difference between the global and the detailed routes. Repaired
# only after detailed routing, the diodes of sd_dma_rest left shorts that
# the incremental router did not clear in 50 iterations.
repair_antennas -ratio_margin $::env(SD_ANTENNA_MARGIN) -iterations 5
check_placement -verbose
check_antennas -report_file $::env(REPORTS_DIR)/grt_antennas_margin.log
