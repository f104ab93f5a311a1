[tasks]
reduced
slots

[options]
mode prove

[engines]
abc pdr

[script]
reduced: read_slang --top osd_formal_fill -G DEPTH=4 osd_pkg.sv osd_burst_seq_pkg.sv osd_burst_seq_fill.sv osd_formal_fill.sv
slots: read_slang --top osd_formal_fill -G DEPTH=16 osd_pkg.sv osd_burst_seq_pkg.sv osd_burst_seq_fill.sv osd_formal_fill.sv
prep -top osd_formal_fill

[files]
../../rtl/common/osd_pkg.sv
../../rtl/burst_seq/osd_burst_seq_pkg.sv
../../rtl/burst_seq/osd_burst_seq_fill.sv
osd_formal_fill.sv
