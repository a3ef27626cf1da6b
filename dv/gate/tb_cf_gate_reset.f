${CF_ROOT}/rtl/cf_pkg.sv
${CF_NETLIST}
-f ${CF_ROOT}/dv/gate/asap7_cells.f
${CF_ROOT}/dv/gate/cf_gate_macros.sv
${CF_ROOT}/dv/gate/tb_cf_gate_reset.sv
