[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_tagpipe_bypass.sv mutant.sv cf_equiv_tagpipe_bypass.sv --top cf_equiv_tagpipe_bypass
prep -top cf_equiv_tagpipe_bypass

[files]
rtl/cf_pkg.sv ../../../rtl/cf_pkg.sv
rtl/cf_tagpipe_pkg.sv ../../../rtl/cf_tagpipe_pkg.sv
rtl/cf_typedef.svh ../../../rtl/cf_typedef.svh
rtl/cf_tagpipe_bypass.sv ../../../rtl/cf_tagpipe_bypass.sv
mutant.sv
cf_equiv_tagpipe_bypass.sv
