rtl/ym_pkg.sv
rtl/ym_cordic_rot.sv
rtl/ym_cordic_xy.sv
dv/units/ym_cordic_xy/tb_ym_cordic_xy.sv
