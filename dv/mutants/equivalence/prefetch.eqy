[gold]
read_slang -I ../../../rtl -D CF_EQUIV_PREFETCH=cf_prefetch ../../../rtl/cf_pkg.sv ../../../rtl/cf_prefetch.sv cf_equiv_prefetch.sv --top cf_equiv_prefetch
prep -top cf_equiv_prefetch

[gate]
read_slang -I ../../../rtl -D CF_EQUIV_PREFETCH=cf_prefetch_mutant ../../../rtl/cf_pkg.sv mutant.sv cf_equiv_prefetch.sv --top cf_equiv_prefetch
prep -top cf_equiv_prefetch

[strategy sat]
use sat
