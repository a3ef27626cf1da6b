[tasks]
pdr
bmc

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 12

[engines]
pdr: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf
prep -top cf_formal_wbuf

[files]
rtl/cf_pkg.sv ../../rtl/cf_pkg.sv
rtl/cf_typedef.svh ../../rtl/cf_typedef.svh
rtl/cf_ram_1r1w.sv ../../rtl/cf_ram_1r1w.sv
rtl/cf_wbuf.sv ../../rtl/cf_wbuf.sv
cf_formal_wbuf.sv
