[gold]
read_slang -I ../../../rtl -D CF_EQUIV_CSR=cf_csr ../../../rtl/cf_pkg.sv ../../../rtl/cf_csr.sv cf_equiv_csr.sv --top cf_equiv_csr
prep -top cf_equiv_csr

[gate]
read_slang -I ../../../rtl -D CF_EQUIV_CSR=cf_csr_mutant ../../../rtl/cf_pkg.sv mutant.sv cf_equiv_csr.sv --top cf_equiv_csr
prep -top cf_equiv_csr

[collect *]
group *

[strategy sat]
use sat
