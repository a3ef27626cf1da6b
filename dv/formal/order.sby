[tasks]
r_channel
b_channel

[options]
mode prove

[engines]
abc pdr

[script]
r_channel: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ingress_order.sv cf_formal_order.sv --top cf_formal_order -G Retires=3
b_channel: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ingress_order.sv cf_formal_order.sv --top cf_formal_order -G Retires=1
prep -top cf_formal_order

[files]
rtl/cf_pkg.sv ../../rtl/cf_pkg.sv
rtl/cf_ingress_order.sv ../../rtl/cf_ingress_order.sv
cf_formal_order.sv
