rtl/map/sd_map.sv
