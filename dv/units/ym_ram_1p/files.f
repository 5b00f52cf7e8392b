rtl/ym_pkg.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/ym_ram_1p.sv
dv/units/ym_ram_1p/tb_ym_ram_1p.sv
