-f rtl/ym_sim.f
dv/units/ym_top_regs/tb_ym_top_regs.sv
