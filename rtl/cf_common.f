${CF_ROOT}/rtl/cf_secded_pkg.sv
${CF_ROOT}/rtl/cf_secded_enc.sv
${CF_ROOT}/rtl/cf_secded_dec.sv
${CF_ROOT}/rtl/cf_fifo.sv
${CF_ROOT}/rtl/cf_rr_arbiter.sv
${CF_ROOT}/rtl/cf_sync.sv
${CF_ROOT}/rtl/cf_reset_sync.sv
${CF_ROOT}/rtl/cf_clock_gate.sv
${CF_ROOT}/rtl/cf_ram_1r1w.sv
${CF_ROOT}/rtl/cf_ram_1rw.sv
