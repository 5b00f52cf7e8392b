rtl/ym_pkg.sv
rtl/ym_bitonic_sorter.sv
rtl/ym_obj_store.sv
dv/units/ym_obj_store/tb_ym_obj_store_cfg.sv
dv/units/ym_obj_store/tb_ym_obj_store.sv
