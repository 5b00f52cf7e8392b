rtl/ym_pkg.sv
rtl/ym_crc32.sv
rtl/ym_topn_sort.sv
rtl/ym_stream_egress.sv
rtl/ym_topn_pack.sv
rtl/ym_topn.sv
dv/units/ym_stream_check.sv
dv/units/ym_topn/tb_ym_topn.sv
