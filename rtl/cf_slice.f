+incdir+${CF_ROOT}/rtl
${CF_ROOT}/rtl/cf_pkg.sv
-f ${CF_ROOT}/rtl/cf_common.f
${CF_ROOT}/rtl/cf_comp_engine.sv
${CF_ROOT}/rtl/cf_comp.sv
${CF_ROOT}/rtl/cf_decomp.sv
${CF_ROOT}/rtl/cf_ingress_order.sv
${CF_ROOT}/rtl/cf_ingress_rbuf.sv
${CF_ROOT}/rtl/cf_ingress_wbuf.sv
${CF_ROOT}/rtl/cf_ingress_hold.sv
${CF_ROOT}/rtl/cf_ingress_queue.sv
${CF_ROOT}/rtl/cf_ingress.sv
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
${CF_ROOT}/rtl/cf_inv_queue.sv
${CF_ROOT}/rtl/cf_data.sv
${CF_ROOT}/rtl/cf_mshr_lines.sv
${CF_ROOT}/rtl/cf_mshr_atomic.sv
${CF_ROOT}/rtl/cf_mshr_handoff.sv
${CF_ROOT}/rtl/cf_mshr_walker.sv
${CF_ROOT}/rtl/cf_mshr.sv
${CF_ROOT}/rtl/cf_wbuf_tracker.sv
${CF_ROOT}/rtl/cf_wbuf_offer.sv
${CF_ROOT}/rtl/cf_wbuf.sv
${CF_ROOT}/rtl/cf_axim.sv
${CF_ROOT}/rtl/cf_maint.sv
${CF_ROOT}/rtl/cf_prefetch.sv
${CF_ROOT}/rtl/cf_csr.sv
${CF_ROOT}/rtl/cf_slice.sv
