[tasks]
pdr
cover
bmc

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 30

[engines]
pdr: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_rr_arbiter.sv rtl/cf_mshr_lines.sv rtl/cf_mshr_atomic.sv rtl/cf_mshr_handoff.sv rtl/cf_mshr_walker.sv rtl/cf_mshr.sv cf_formal_mshr.sv --top cf_formal_mshr
prep -top cf_formal_mshr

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
cf_formal_mshr.sv
