rtl/ym_pkg.sv
rtl/ym_sum_tree.sv
dv/units/ym_sum_tree/tb_ym_sum_tree.sv
