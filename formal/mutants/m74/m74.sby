[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
timeout 1800

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top m74_fv ym_pkg.sv ym_jet_add_tree.sv ym_jet_cone.sv ym_jet_cone_m74.sv m74_fv.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D COVER --top m74_fv ym_pkg.sv ym_jet_add_tree.sv ym_jet_cone.sv ym_jet_cone_m74.sv m74_fv.sv
prep -top m74_fv
# Merge the registers of the two copies that the fault cannot reach. They start
# equal, as the harness assumes for the others. Single bits and plain flip-flops
# let the merge go through the shift registers and the stage arrays.
flatten
memory_map
opt -keepdc
simplemap
opt_merge
opt_clean

[files]
rtl/ym_pkg.sv
rtl/ym_jet_add_tree.sv
rtl/ym_jet_cone.sv
build/mutant_proofs/m74/ym_jet_cone_m74.sv
formal/mutants/m74/m74_fv.sv
