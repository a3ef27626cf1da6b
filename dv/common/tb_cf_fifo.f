-f ${CF_ROOT}/rtl/cf_common.f
${CF_ROOT}/dv/common/tb_cf_fifo.sv
