[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top osd_formal_ctx osd_pkg.sv osd_burst_seq_pkg.sv osd_ram_1p.sv osd_burst_seq_ctx.sv osd_formal_ctx.sv
prep -top osd_formal_ctx
flatten
memory_map
opt -full
opt_clean -purge

[files]
../../rtl/common/osd_pkg.sv
../../rtl/burst_seq/osd_burst_seq_pkg.sv
../../rtl/common/osd_ram_1p.sv
../../rtl/burst_seq/osd_burst_seq_ctx.sv
osd_formal_ctx.sv
