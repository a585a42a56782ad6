rtl/est/sd_est_lut.sv
rtl/est/sd_est_pkg.sv
rtl/est/sd_est_post_pkg.sv
rtl/est/sd_est_cordic.sv
rtl/est/sd_est_cubic.sv
rtl/est/sd_est_log2.sv
rtl/est/sd_est_post_multiplier.sv
rtl/est/sd_est_post_frequency.sv
rtl/est/sd_est_post_rotation.sv
rtl/est/sd_est_post_amplitude.sv
rtl/est/sd_est_post_noise.sv
rtl/est/sd_est_post_scale.sv
rtl/est/sd_est_post.sv
rtl/est/sd_est_calc.sv
rtl/est/sd_est_readout.sv
rtl/est/sd_est.sv
