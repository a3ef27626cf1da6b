[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/cf_pkg.sv rtl/cf_csr.sv cf_formal_counters.sv --top cf_formal_counters
prep -top cf_formal_counters

[files]
rtl/cf_pkg.sv ../../rtl/cf_pkg.sv
rtl/cf_typedef.svh ../../rtl/cf_typedef.svh
rtl/cf_csr.sv ../../rtl/cf_csr.sv
cf_formal_counters.sv
