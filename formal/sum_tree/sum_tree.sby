[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 95

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top sum_tree_fv ym_pkg.sv ym_sum_tree.sv sum_tree_fv.sv
prep -top sum_tree_fv

[files]
rtl/ym_pkg.sv
rtl/ym_sum_tree.sv
formal/sum_tree/sum_tree_fv.sv
