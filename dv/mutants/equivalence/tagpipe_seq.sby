[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_seq.sv mutant.sv cf_equiv_tagpipe_seq.sv --top cf_equiv_tagpipe_seq
prep -top cf_equiv_tagpipe_seq

[files]
rtl/cf_pkg.sv ../../../rtl/cf_pkg.sv
rtl/cf_typedef.svh ../../../rtl/cf_typedef.svh
rtl/cf_tagpipe_seq.sv ../../../rtl/cf_tagpipe_seq.sv
mutant.sv
cf_equiv_tagpipe_seq.sv
