+incdir+${CF_ROOT}/rtl
${CF_ROOT}/rtl/cf_pkg.sv
${CF_ROOT}/rtl/cf_reset_sync.sv
${CF_ROOT}/rtl/cf_sync.sv
${CF_ROOT}/rtl/cf_comp.sv
${CF_ROOT}/rtl/cf_decomp.sv
${CF_ROOT}/rtl/cf_ingress.sv
${CF_ROOT}/rtl/cf_tagpipe.sv
${CF_ROOT}/rtl/cf_data.sv
${CF_ROOT}/rtl/cf_mshr.sv
${CF_ROOT}/rtl/cf_wbuf.sv
${CF_ROOT}/rtl/cf_axim.sv
${CF_ROOT}/rtl/cf_maint.sv
${CF_ROOT}/rtl/cf_csr.sv
${CF_ROOT}/rtl/cf_slice.sv
