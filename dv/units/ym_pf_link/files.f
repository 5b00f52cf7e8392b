rtl/ym_pkg.sv
rtl/ym_reset_sync.sv
rtl/ym_pf_dist.sv
rtl/ym_pf_argmin.sv
rtl/ym_clear_track.sv
rtl/ym_pf_link.sv
dv/units/ym_pf_link/tb_ym_pf_link_env.sv
dv/units/ym_pf_link/tb_ym_pf_link.sv
