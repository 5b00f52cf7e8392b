[tasks]
prove pdr
prove_narrow pdr
cover_record cover
cover_stall cover
cover_wrap cover
cover_restart cover

[options]
pdr: mode prove
cover: mode cover
# Start checking at the first release (step 311), for a cut or a drop at its
# deadline 126 cycles later, for the slot count that meets the held record
# again at step 513, and for the timer that starts again once the first slot
# has left the history at step 513
cover_record: depth 340
cover_record: skip 311
cover_stall: depth 520
cover_stall: skip 437
cover_wrap: depth 520
cover_wrap: skip 505
cover_restart: depth 520
cover_restart: skip 505

[engines]
pdr: abc pdr
cover: btor btormc

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top topn_fv ym_pkg.sv ym_crc32.sv ym_topn_sort.sv ym_stream_egress.sv ym_topn_pack.sv ym_topn.sv topn_fv.sv
prove_narrow: read_slang -D SYNTHESIS -D FORMAL -G CountW=2 --top topn_fv ym_pkg.sv ym_crc32.sv ym_topn_sort.sv ym_stream_egress.sv ym_topn_pack.sv ym_topn.sv topn_fv.sv
cover_record: read_slang -D SYNTHESIS -D FORMAL -D COVER -D COVER_RECORD --top topn_fv ym_pkg.sv ym_crc32.sv ym_topn_sort.sv ym_stream_egress.sv ym_topn_pack.sv ym_topn.sv topn_fv.sv
cover_stall: read_slang -D SYNTHESIS -D FORMAL -D COVER -D COVER_STALL --top topn_fv ym_pkg.sv ym_crc32.sv ym_topn_sort.sv ym_stream_egress.sv ym_topn_pack.sv ym_topn.sv topn_fv.sv
cover_wrap: read_slang -D SYNTHESIS -D FORMAL -D COVER -D COVER_WRAP -G CountW=3 --top topn_fv ym_pkg.sv ym_crc32.sv ym_topn_sort.sv ym_stream_egress.sv ym_topn_pack.sv ym_topn.sv topn_fv.sv
cover_restart: read_slang -D SYNTHESIS -D FORMAL -D COVER -D COVER_RESTART --top topn_fv ym_pkg.sv ym_crc32.sv ym_topn_sort.sv ym_stream_egress.sv ym_topn_pack.sv ym_topn.sv topn_fv.sv
prep -top topn_fv

[files]
rtl/ym_pkg.sv
rtl/ym_crc32.sv
rtl/ym_topn_sort.sv
rtl/ym_stream_egress.sv
rtl/ym_topn_pack.sv
rtl/ym_topn.sv
formal/topn/topn_fv.sv
