rtl/ym_pkg.sv
rtl/ym_reset_sync.sv
dv/units/ym_reset_sync/tb_ym_reset_sync.sv
