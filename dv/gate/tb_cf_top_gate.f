+define+CF_NETLIST
+incdir+${CF_ROOT}/rtl
+incdir+${CF_ROOT}/dv/top
${CF_ROOT}/rtl/cf_pkg.sv
${CF_ROOT}/rtl/cf_tagpipe_pkg.sv
${CF_ROOT}/rtl/cf_ram_1r1w.sv
${CF_ROOT}/rtl/cf_ram_1rw.sv
${CF_NETLIST}
-f ${CF_ROOT}/dv/gate/asap7_cells.f
${CF_ROOT}/dv/gate/cf_gate_macros.sv
${CF_ROOT}/dv/gate/cf_slice_netlist.sv
${CF_ROOT}/dv/model/cf_ref_comp_pkg.sv
${CF_ROOT}/dv/top/cf_tb_pkg.sv
${CF_ROOT}/dv/top/cf_tb_ram_probe.sv
${CF_ROOT}/dv/top/cf_tb_regfile_probe.sv
${CF_ROOT}/dv/top/cf_tb_axi_master.sv
${CF_ROOT}/dv/top/cf_tb_interleaver.sv
${CF_ROOT}/dv/top/cf_tb_axi_memory.sv
${CF_ROOT}/dv/top/cf_tb_apb_master.sv
${CF_ROOT}/dv/top/cf_tb_power_ack.sv
${CF_ROOT}/dv/top/cf_tb_slice_monitor.sv
${CF_ROOT}/dv/top/cf_tb_cover.sv
${CF_ROOT}/dv/top/tb_cf_top.sv
