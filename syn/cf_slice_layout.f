-f ${CF_ROOT}/rtl/cf_slice.f
${CF_ROOT}/syn/cf_slice_layout.sv
