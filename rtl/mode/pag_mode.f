rtl/mode/pag_mode_pkg.sv
rtl/mode/pag_mode_values.sv
rtl/mode/pag_mode_count.sv
rtl/mode/pag_mode_level.sv
rtl/mode/pag_mode_decide.sv
rtl/mode/pag_mode_ring.sv
rtl/mode/pag_mode_latent.sv
rtl/mode/pag_mode_norm.sv
rtl/mode/pag_mode.sv
