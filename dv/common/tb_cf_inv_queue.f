-f ${CF_ROOT}/rtl/cf_common.f
${CF_ROOT}/rtl/cf_inv_queue.sv
${CF_ROOT}/dv/common/tb_cf_inv_queue.sv
