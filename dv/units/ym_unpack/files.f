rtl/ym_pkg.sv
rtl/ym_clear_track.sv
rtl/ym_unpack.sv
dv/units/ym_unpack/tb_ym_unpack.sv
