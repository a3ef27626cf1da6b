+incdir+${CF_ROOT}/rtl
${CF_ROOT}/rtl/cf_pkg.sv
${CF_ROOT}/rtl/cf_comp_engine.sv
${CF_ROOT}/rtl/cf_comp.sv
${CF_ROOT}/rtl/cf_decomp.sv
