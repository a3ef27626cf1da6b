-f ${CF_ROOT}/rtl/cf_common.f
+incdir+${CF_ROOT}/rtl
${CF_ROOT}/rtl/cf_pkg.sv
${CF_ROOT}/rtl/cf_ingress_order.sv
${CF_ROOT}/rtl/cf_ingress_hold.sv
${CF_ROOT}/rtl/cf_ingress_queue.sv
${CF_ROOT}/rtl/cf_ingress_rbuf.sv
${CF_ROOT}/rtl/cf_ingress_wbuf.sv
${CF_ROOT}/rtl/cf_ingress.sv
${CF_ROOT}/dv/ingress/tb_cf_ingress.sv
