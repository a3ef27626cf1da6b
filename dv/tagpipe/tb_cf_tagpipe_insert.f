+incdir+${CF_ROOT}/rtl
${CF_ROOT}/rtl/cf_pkg.sv
-f ${CF_ROOT}/rtl/cf_common.f
${CF_ROOT}/rtl/cf_tagpipe_pkg.sv
${CF_ROOT}/rtl/cf_tagpipe_array.sv
${CF_ROOT}/rtl/cf_tagpipe_lookup.sv
${CF_ROOT}/rtl/cf_tagpipe_arb.sv
${CF_ROOT}/rtl/cf_tagpipe_flow.sv
${CF_ROOT}/rtl/cf_bptr.sv
${CF_ROOT}/rtl/cf_tagpipe_bound.sv
${CF_ROOT}/rtl/cf_tagpipe_occupancy.sv
${CF_ROOT}/rtl/cf_tagpipe_decide.sv
${CF_ROOT}/rtl/cf_tagpipe_bypass.sv
${CF_ROOT}/rtl/cf_tagpipe_seq.sv
${CF_ROOT}/rtl/cf_tagpipe_cmdq.sv
${CF_ROOT}/rtl/cf_tagpipe.sv
${CF_ROOT}/dv/tagpipe/tb_cf_tagpipe_insert.sv
