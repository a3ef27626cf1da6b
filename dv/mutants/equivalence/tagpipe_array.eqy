[gold]
read_slang -I ../../../rtl -D CF_EQUIV_TAGPIPE_ARRAY=cf_tagpipe_array ../../../rtl/cf_pkg.sv ../../../rtl/cf_tagpipe_pkg.sv ../../../rtl/cf_ram_1r1w.sv ../../../rtl/cf_tagpipe_array.sv cf_equiv_tagpipe_array.sv --top cf_equiv_tagpipe_array
prep -flatten -top cf_equiv_tagpipe_array
opt_clean -purge

[gate]
read_slang -I ../../../rtl -D CF_EQUIV_TAGPIPE_ARRAY=cf_tagpipe_array_mutant ../../../rtl/cf_pkg.sv ../../../rtl/cf_tagpipe_pkg.sv ../../../rtl/cf_ram_1r1w.sv mutant.sv cf_equiv_tagpipe_array.sv --top cf_equiv_tagpipe_array
prep -flatten -top cf_equiv_tagpipe_array
opt_clean -purge

[strategy sat]
use sat
