rtl/ym_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/ym_ram_1r1w.sv
rtl/ym_align_link.sv
rtl/ym_event_align.sv
dv/units/ym_event_align/tb_ym_event_align.sv
