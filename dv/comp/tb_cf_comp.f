-f ${CF_ROOT}/rtl/cf_comp.f
${CF_ROOT}/dv/model/cf_ref_comp_pkg.sv
${CF_ROOT}/dv/comp/tb_cf_comp.sv
