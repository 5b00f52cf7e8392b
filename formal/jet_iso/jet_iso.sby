[tasks]
prove
cover
cover_tau_prongs cover_tau
cover_tau_photon cover_tau
cover_tau_read cover_tau

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 62
cover_tau: mode cover
cover_tau: depth 68
cover_tau: skip 63

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector
cover_tau: smtbmc boolector

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top jet_iso_fv ym_pkg.sv ym_jet_add_tree.sv ym_jet_capture.sv ym_jet_seed.sv ym_jet_cone.sv ym_bitonic_sorter.sv ym_jet_ht.sv ym_jet_iso.sv ym_ram_1p_stub.sv ym_jet_calib.sv ym_jet_cluster.sv jet_streams_fv.sv jet_iso_fv.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D COVER --top jet_iso_fv ym_pkg.sv ym_jet_add_tree.sv ym_jet_capture.sv ym_jet_seed.sv ym_jet_cone.sv ym_bitonic_sorter.sv ym_jet_ht.sv ym_jet_iso.sv ym_ram_1p_stub.sv ym_jet_calib.sv ym_jet_cluster.sv jet_streams_fv.sv jet_iso_fv.sv
cover_tau_prongs: read_slang -D SYNTHESIS -D FORMAL -D COVER -D COVER_TAU -G TauGoal=1 --top jet_iso_fv ym_pkg.sv ym_jet_add_tree.sv ym_jet_capture.sv ym_jet_seed.sv ym_jet_cone.sv ym_bitonic_sorter.sv ym_jet_ht.sv ym_jet_iso.sv ym_ram_1p_stub.sv ym_jet_calib.sv ym_jet_cluster.sv jet_streams_fv.sv jet_iso_fv.sv
cover_tau_photon: read_slang -D SYNTHESIS -D FORMAL -D COVER -D COVER_TAU -G TauGoal=2 --top jet_iso_fv ym_pkg.sv ym_jet_add_tree.sv ym_jet_capture.sv ym_jet_seed.sv ym_jet_cone.sv ym_bitonic_sorter.sv ym_jet_ht.sv ym_jet_iso.sv ym_ram_1p_stub.sv ym_jet_calib.sv ym_jet_cluster.sv jet_streams_fv.sv jet_iso_fv.sv
cover_tau_read: read_slang -D SYNTHESIS -D FORMAL -D COVER -D COVER_TAU -G TauGoal=3 --top jet_iso_fv ym_pkg.sv ym_jet_add_tree.sv ym_jet_capture.sv ym_jet_seed.sv ym_jet_cone.sv ym_bitonic_sorter.sv ym_jet_ht.sv ym_jet_iso.sv ym_ram_1p_stub.sv ym_jet_calib.sv ym_jet_cluster.sv jet_streams_fv.sv jet_iso_fv.sv
prep -top jet_iso_fv

[files]
rtl/ym_pkg.sv
rtl/ym_jet_add_tree.sv
rtl/ym_jet_capture.sv
rtl/ym_jet_seed.sv
rtl/ym_jet_cone.sv
rtl/ym_bitonic_sorter.sv
rtl/ym_jet_ht.sv
rtl/ym_jet_iso.sv
formal/out_pack/ym_ram_1p_stub.sv
rtl/ym_jet_calib.sv
rtl/ym_jet_cluster.sv
formal/jet_cluster/jet_streams_fv.sv
formal/jet_iso/jet_iso_fv.sv
