+incdir+${CF_ROOT}/rtl
${CF_ROOT}/rtl/cf_pkg.sv
${CF_ROOT}/rtl/cf_prefetch.sv
${CF_ROOT}/dv/prefetch/tb_cf_prefetch.sv
