`verilator_config
// Testbench code is not measured. Its covergroups are still collected.
coverage_off -file "*/dv/*"
coverage_off -file "*verilated_std.sv"
