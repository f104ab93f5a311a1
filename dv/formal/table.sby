[tasks]
forward
apb_meet

[options]
forward: mode prove
apb_meet: mode bmc
apb_meet: depth 8

[engines]
forward: abc pdr
apb_meet: smtbmc yices

[script]
forward: read_slang --top osd_formal_table -G APB_MEET=0 osd_pkg.sv osd_burst_seq_pkg.sv osd_ram_1p.sv osd_burst_seq_grant.sv osd_burst_seq_table.sv osd_formal_table.sv
apb_meet: read_slang --top osd_formal_table -G APB_MEET=1 osd_pkg.sv osd_burst_seq_pkg.sv osd_ram_1p.sv osd_burst_seq_grant.sv osd_burst_seq_table.sv osd_formal_table.sv
prep -top osd_formal_table

[files]
../../rtl/common/osd_pkg.sv
../../rtl/burst_seq/osd_burst_seq_pkg.sv
../../rtl/common/osd_ram_1p.sv
../../rtl/burst_seq/osd_burst_seq_grant.sv
../../rtl/burst_seq/osd_burst_seq_table.sv
osd_formal_table.sv
