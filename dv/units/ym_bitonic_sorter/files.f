rtl/ym_pkg.sv
rtl/ym_bitonic_sorter.sv
dv/units/ym_bitonic_sorter/tb_ym_bitonic_sorter_case.sv
dv/units/ym_bitonic_sorter/tb_ym_bitonic_sorter.sv
