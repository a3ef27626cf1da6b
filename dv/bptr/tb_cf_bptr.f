+incdir+${CF_ROOT}/rtl
${CF_ROOT}/rtl/cf_pkg.sv
-f ${CF_ROOT}/rtl/cf_common.f
${CF_ROOT}/rtl/cf_tagpipe_pkg.sv
${CF_ROOT}/rtl/cf_tagpipe_array.sv
${CF_ROOT}/rtl/cf_bptr.sv
${CF_ROOT}/dv/bptr/tb_cf_bptr.sv
