[tasks]
pdr
bmc
cover

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 30

[engines]
pdr: abc pdr
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_rr_arbiter.sv rtl/cf_mshr_lines.sv rtl/cf_mshr_atomic.sv rtl/cf_mshr_handoff.sv rtl/cf_mshr_walker.sv rtl/cf_mshr.sv cf_formal_atomic.sv --top cf_formal_atomic
prep -top cf_formal_atomic

[files]
rtl/cf_pkg.sv ../../rtl/cf_pkg.sv
rtl/cf_typedef.svh ../../rtl/cf_typedef.svh
rtl/cf_ram_1r1w.sv ../../rtl/cf_ram_1r1w.sv
rtl/cf_rr_arbiter.sv ../../rtl/cf_rr_arbiter.sv
rtl/cf_mshr_lines.sv ../../rtl/cf_mshr_lines.sv
rtl/cf_mshr_atomic.sv ../../rtl/cf_mshr_atomic.sv
rtl/cf_mshr_handoff.sv ../../rtl/cf_mshr_handoff.sv
rtl/cf_mshr_walker.sv ../../rtl/cf_mshr_walker.sv
rtl/cf_mshr.sv ../../rtl/cf_mshr.sv
cf_formal_atomic.sv
