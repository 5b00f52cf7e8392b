rtl/ym_pkg.sv
rtl/ym_crc32.sv
rtl/ym_link_rx.sv
dv/units/ym_link_rx/tb_ym_link_rx.sv
