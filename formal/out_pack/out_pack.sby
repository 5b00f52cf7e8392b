[tasks]
prove
open timer
open_narrow timer
cover
reach_cut reach
reach_wrap reach
reach_restart reach

[options]
prove: mode prove
timer: mode prove
timer: depth 1
cover: mode cover
cover: depth 60
reach: mode cover
# Start checking shortly before the first goal: the first cut comes at step
# 477, the slot count meets the held record again at step 513, and the timer
# starts again at step 449
reach_cut: depth 546
reach_cut: skip 470
reach_wrap: depth 520
reach_wrap: skip 505
reach_restart: depth 460
reach_restart: skip 440

[engines]
prove: abc pdr
timer: smtbmc bitwuzla
cover: smtbmc yices
reach: btor btormc

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top out_pack_fv ym_pkg.sv ym_crc32.sv ym_ram_1p_stub.sv ym_out_store.sv ym_stream_egress.sv ym_out_egress.sv ym_out_pack.sv out_pack_fv.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top out_pack_fv ym_pkg.sv ym_crc32.sv ym_ram_1p_stub.sv ym_out_store.sv ym_stream_egress.sv ym_out_egress.sv ym_out_pack.sv out_pack_fv.sv
open: read_slang -D SYNTHESIS -D FORMAL -D SLOT_TIMER --top out_pack_fv ym_pkg.sv ym_crc32.sv ym_ram_1p_stub.sv ym_out_store.sv ym_stream_egress.sv ym_out_egress.sv ym_out_pack.sv out_pack_fv.sv
open_narrow: read_slang -D SYNTHESIS -D FORMAL -D SLOT_TIMER -G CountW=2 --top out_pack_fv ym_pkg.sv ym_crc32.sv ym_ram_1p_stub.sv ym_out_store.sv ym_stream_egress.sv ym_out_egress.sv ym_out_pack.sv out_pack_fv.sv
reach_cut: read_slang -D SYNTHESIS -D FORMAL -D SLOT_TIMER -D REACH -D REACH_CUT --top out_pack_fv ym_pkg.sv ym_crc32.sv ym_ram_1p_stub.sv ym_out_store.sv ym_stream_egress.sv ym_out_egress.sv ym_out_pack.sv out_pack_fv.sv
reach_wrap: read_slang -D SYNTHESIS -D FORMAL -D SLOT_TIMER -D REACH -D REACH_WRAP -G CountW=3 --top out_pack_fv ym_pkg.sv ym_crc32.sv ym_ram_1p_stub.sv ym_out_store.sv ym_stream_egress.sv ym_out_egress.sv ym_out_pack.sv out_pack_fv.sv
reach_restart: read_slang -D SYNTHESIS -D FORMAL -D SLOT_TIMER -D REACH -D REACH_RESTART --top out_pack_fv ym_pkg.sv ym_crc32.sv ym_ram_1p_stub.sv ym_out_store.sv ym_stream_egress.sv ym_out_egress.sv ym_out_pack.sv out_pack_fv.sv
prep -top out_pack_fv

[files]
rtl/ym_pkg.sv
rtl/ym_crc32.sv
rtl/ym_out_store.sv
rtl/ym_stream_egress.sv
rtl/ym_out_egress.sv
rtl/ym_out_pack.sv
formal/out_pack/ym_ram_1p_stub.sv
formal/out_pack/out_pack_fv.sv
