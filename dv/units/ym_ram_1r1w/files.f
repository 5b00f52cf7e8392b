rtl/ym_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/ym_ram_1r1w.sv
dv/units/ym_ram_1r1w/tb_ym_ram_1r1w.sv
