rtl/ym_pkg.sv
rtl/macros/fakeram7_256x32.sv
rtl/ym_ram_1p.sv
rtl/ym_ram_1r1w.sv
rtl/ym_pu_recip_rom.sv
rtl/ym_pu_accum.sv
rtl/ym_pu_index.sv
rtl/ym_pu_cand_buf.sv
rtl/ym_clear_track.sv
rtl/ym_pu_weight.sv
dv/units/ym_pu_weight/tb_ym_pu_weight_bench.sv
dv/units/ym_pu_weight/tb_ym_pu_weight.sv
