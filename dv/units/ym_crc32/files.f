rtl/ym_pkg.sv
rtl/ym_crc32.sv
dv/units/ym_crc32/tb_ym_crc32.sv
