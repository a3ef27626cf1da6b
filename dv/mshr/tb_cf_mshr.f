+incdir+${CF_ROOT}/rtl
${CF_ROOT}/rtl/cf_pkg.sv
-f ${CF_ROOT}/rtl/cf_common.f
${CF_ROOT}/rtl/cf_mshr_lines.sv
${CF_ROOT}/rtl/cf_mshr_atomic.sv
${CF_ROOT}/rtl/cf_mshr_handoff.sv
${CF_ROOT}/rtl/cf_mshr_walker.sv
${CF_ROOT}/rtl/cf_mshr.sv
${CF_ROOT}/dv/mshr/tb_cf_mshr.sv
