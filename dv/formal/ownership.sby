[tasks]
slots
size_other
size_placed
size_rest
regions
zero
tags
powered
move
found
bypass

[options]
mode bmc
depth 2

[engines]
smtbmc bitwuzla

[script]
slots: read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_bound.sv rtl/cf_tagpipe_occupancy.sv rtl/cf_tagpipe_bypass.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership -G Check=1 -G Census=1
size_other: read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_bound.sv rtl/cf_tagpipe_occupancy.sv rtl/cf_tagpipe_bypass.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership -G Check=2 -G Census=3 -G OneLine=1 -G Kinds=16'h0BF6
size_placed: read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_bound.sv rtl/cf_tagpipe_occupancy.sv rtl/cf_tagpipe_bypass.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership -G Check=2 -G Census=3 -G OneLine=1 -G Kinds=16'h0008 -G Role=1
size_rest: read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_bound.sv rtl/cf_tagpipe_occupancy.sv rtl/cf_tagpipe_bypass.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership -G Check=2 -G Census=3 -G OneLine=1 -G Kinds=16'h0008 -G Role=2 -G AssumeNoMove=1
regions: read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_bound.sv rtl/cf_tagpipe_occupancy.sv rtl/cf_tagpipe_bypass.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership -G Check=3 -G Census=5 -G OneLine=1
zero: read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_bound.sv rtl/cf_tagpipe_occupancy.sv rtl/cf_tagpipe_bypass.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership -G Check=4 -G Census=3 -G OneLine=1
tags: read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_bound.sv rtl/cf_tagpipe_occupancy.sv rtl/cf_tagpipe_bypass.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership -G Check=5 -G Census=0
powered: read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_bound.sv rtl/cf_tagpipe_occupancy.sv rtl/cf_tagpipe_bypass.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership -G Check=6 -G Census=0
move: read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_bound.sv rtl/cf_tagpipe_occupancy.sv rtl/cf_tagpipe_bypass.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership -G Check=7 -G Census=0
found: read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_bound.sv rtl/cf_tagpipe_occupancy.sv rtl/cf_tagpipe_bypass.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership -G Check=8 -G Census=0
bypass: read_slang --unroll-limit 200000 -I rtl rtl/cf_pkg.sv rtl/cf_tagpipe_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_tagpipe_array.sv rtl/cf_tagpipe_lookup.sv rtl/cf_bptr.sv rtl/cf_tagpipe_bound.sv rtl/cf_tagpipe_occupancy.sv rtl/cf_tagpipe_bypass.sv rtl/cf_tagpipe_decide.sv cf_formal_ownership_pkg.sv cf_formal_ownership.sv --top cf_formal_ownership -G Check=9 -G Census=0 -G Kinds=16'h0008
prep -top cf_formal_ownership

[files]
rtl/cf_pkg.sv ../../rtl/cf_pkg.sv
rtl/cf_tagpipe_pkg.sv ../../rtl/cf_tagpipe_pkg.sv
rtl/cf_typedef.svh ../../rtl/cf_typedef.svh
rtl/cf_ram_1r1w.sv ../../rtl/cf_ram_1r1w.sv
rtl/cf_tagpipe_array.sv ../../rtl/cf_tagpipe_array.sv
rtl/cf_tagpipe_lookup.sv ../../rtl/cf_tagpipe_lookup.sv
rtl/cf_bptr.sv ../../rtl/cf_bptr.sv
rtl/cf_tagpipe_bound.sv ../../rtl/cf_tagpipe_bound.sv
rtl/cf_tagpipe_occupancy.sv ../../rtl/cf_tagpipe_occupancy.sv
rtl/cf_tagpipe_bypass.sv ../../rtl/cf_tagpipe_bypass.sv
rtl/cf_tagpipe_decide.sv ../../rtl/cf_tagpipe_decide.sv
cf_formal_ownership_pkg.sv
cf_formal_ownership.sv
