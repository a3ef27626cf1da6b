-f ${CF_ROOT}/rtl/cf_slice.f
+incdir+${CF_ROOT}/dv/top
${CF_ROOT}/dv/model/cf_ref_comp_pkg.sv
${CF_ROOT}/dv/top/cf_tb_pkg.sv
${CF_ROOT}/dv/top/cf_tb_ram_probe.sv
${CF_ROOT}/dv/top/cf_tb_regfile_probe.sv
${CF_ROOT}/dv/top/cf_tb_bypass_probe.sv
${CF_ROOT}/dv/top/cf_tb_axi_master.sv
${CF_ROOT}/dv/top/cf_tb_interleaver.sv
${CF_ROOT}/dv/top/cf_tb_axi_memory.sv
${CF_ROOT}/dv/top/cf_tb_apb_master.sv
${CF_ROOT}/dv/top/cf_tb_power_ack.sv
${CF_ROOT}/dv/top/cf_tb_slice_monitor.sv
${CF_ROOT}/dv/top/cf_tb_cover.sv
${CF_ROOT}/dv/formal/cf_sva_ownership.sv
${CF_ROOT}/dv/formal/cf_sva_mshr.sv
${CF_ROOT}/dv/formal/cf_sva_wbuf.sv
${CF_ROOT}/dv/formal/cf_sva_order.sv
${CF_ROOT}/dv/formal/cf_sva_counters.sv
${CF_ROOT}/dv/formal/cf_sva_atomic.sv
${CF_ROOT}/dv/formal/cf_sva_walk.sv
${CF_ROOT}/dv/formal/cf_formal_binds.sv
${CF_ROOT}/dv/top/tb_cf_top.sv
