rtl/ym_pkg.sv
rtl/macros/fakeram7_256x32.sv
rtl/ym_ram_1p.sv
rtl/ym_clear_track.sv
rtl/ym_bitonic_sorter.sv
rtl/ym_jet_add_tree.sv
rtl/ym_jet_capture.sv
rtl/ym_jet_seed.sv
rtl/ym_jet_cone.sv
rtl/ym_jet_ht.sv
rtl/ym_jet_iso.sv
rtl/ym_jet_calib.sv
rtl/ym_jet_cluster.sv
dv/units/ym_jet_cluster/iso_seed_check.sv
dv/units/ym_jet_cluster/tb_ym_jet_cluster.sv
