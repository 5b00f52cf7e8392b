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
prove: read_slang -D SYNTHESIS -D FORMAL --top event_align_fv ym_pkg.sv ym_ram_1r1w_stub.sv ym_align_link.sv ym_event_align.sv event_align_fv.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D COVER --top event_align_fv ym_pkg.sv ym_ram_1r1w_stub.sv ym_align_link.sv ym_event_align.sv event_align_fv.sv
prep -top event_align_fv

[files]
rtl/ym_pkg.sv
rtl/ym_align_link.sv
rtl/ym_event_align.sv
formal/event_align/ym_ram_1r1w_stub.sv
formal/event_align/event_align_fv.sv
