[tasks]
unissued
write
unissued_pdr

[options]
~unissued_pdr: mode bmc
~unissued_pdr: depth 12
unissued_pdr: mode prove

[engines]
~unissued_pdr: smtbmc bitwuzla
unissued_pdr: abc pdr

[script]
unissued: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=1
unissued_pdr: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=1
write: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=2
prep -top cf_formal_wbuf

[files]
rtl/cf_pkg.sv ../../rtl/cf_pkg.sv
rtl/cf_typedef.svh ../../rtl/cf_typedef.svh
rtl/cf_ram_1r1w.sv ../../rtl/cf_ram_1r1w.sv
rtl/cf_wbuf.sv ../../rtl/cf_wbuf.sv
cf_formal_wbuf.sv
