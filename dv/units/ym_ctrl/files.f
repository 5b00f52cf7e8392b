rtl/ym_pkg.sv
rtl/ym_ctrl_timer.sv
rtl/ym_ctrl_counters.sv
rtl/ym_ctrl_watchdog.sv
rtl/ym_ctrl_regs.sv
rtl/ym_ctrl.sv
dv/units/ym_ctrl/tb_ym_ctrl.sv
