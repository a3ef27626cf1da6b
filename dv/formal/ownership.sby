[options]
mode bmc
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership
prep -top cf_formal_ownership

[files]
rtl/cf_pkg.sv ../../rtl/cf_pkg.sv
rtl/cf_tagpipe_pkg.sv ../../rtl/cf_tagpipe_pkg.sv
rtl/cf_typedef.svh ../../rtl/cf_typedef.svh
rtl/cf_ram_1r1w.sv ../../rtl/cf_ram_1r1w.sv
rtl/cf_tagpipe_array.sv ../../rtl/cf_tagpipe_array.sv
rtl/cf_tagpipe_lookup.sv ../../rtl/cf_tagpipe_lookup.sv
rtl/cf_bptr.sv ../../rtl/cf_bptr.sv
rtl/cf_tagpipe_decide.sv ../../rtl/cf_tagpipe_decide.sv
cf_formal_ownership_pkg.sv
cf_formal_ownership.sv
