+incdir+${CF_ROOT}/rtl
${CF_ROOT}/rtl/cf_pkg.sv
-f ${CF_ROOT}/rtl/cf_common.f
${CF_ROOT}/rtl/cf_tagpipe_pkg.sv
${CF_ROOT}/rtl/cf_tagpipe_bypass.sv
${CF_ROOT}/dv/tagpipe/tb_cf_tagpipe_bypass.sv
