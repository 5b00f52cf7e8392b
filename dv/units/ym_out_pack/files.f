rtl/ym_pkg.sv
rtl/macros/fakeram7_64x256.sv
rtl/ym_crc32.sv
rtl/ym_ram_1p.sv
rtl/ym_out_store.sv
rtl/ym_stream_egress.sv
rtl/ym_out_egress.sv
rtl/ym_out_pack.sv
dv/units/ym_stream_check.sv
dv/units/ym_out_pack/tb_ym_out_pack.sv
