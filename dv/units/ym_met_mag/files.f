rtl/ym_pkg.sv
rtl/ym_cordic_vec.sv
rtl/ym_met_mag.sv
dv/units/ym_met_mag/tb_ym_met_mag.sv
