[tasks]
order
progress

[options]
order: mode prove
progress: mode bmc
progress: depth 10

[engines]
order: abc pdr
progress: smtbmc yices

[script]
order: read_slang --top osd_formal_grant -G PROGRESS=0 osd_pkg.sv osd_burst_seq_pkg.sv osd_burst_seq_grant.sv osd_formal_grant.sv
progress: read_slang --top osd_formal_grant -G PROGRESS=1 osd_pkg.sv osd_burst_seq_pkg.sv osd_burst_seq_grant.sv osd_formal_grant.sv
prep -top osd_formal_grant

[files]
../../rtl/common/osd_pkg.sv
../../rtl/burst_seq/osd_burst_seq_pkg.sv
../../rtl/burst_seq/osd_burst_seq_grant.sv
osd_formal_grant.sv
