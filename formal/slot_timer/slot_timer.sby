[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 80

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top slot_timer_fv ym_pkg.sv ym_ctrl_timer.sv slot_timer_fv.sv
prep -top slot_timer_fv

[files]
rtl/ym_pkg.sv
rtl/ym_ctrl_timer.sv
formal/slot_timer/slot_timer_fv.sv
