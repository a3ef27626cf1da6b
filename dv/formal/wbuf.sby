[tasks]
unissued
write

[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
unissued: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=1
write: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=2
prep -top cf_formal_wbuf

[files]
rtl/cf_pkg.sv ../../rtl/cf_pkg.sv
rtl/cf_typedef.svh ../../rtl/cf_typedef.svh
rtl/cf_ram_1r1w.sv ../../rtl/cf_ram_1r1w.sv
rtl/cf_wbuf.sv ../../rtl/cf_wbuf.sv
cf_formal_wbuf.sv
