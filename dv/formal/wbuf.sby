[tasks]
unissued bmc check1
write bmc check2
tracker bmc check3
issue bmc check4
awid bmc check5
response bmc check6
reserved bmc check7
pinned bmc check8
unissued_pdr pdr check1
write_pdr pdr check2
tracker_pdr pdr check3
issue_pdr pdr check4
awid_pdr pdr check5
response_pdr pdr check6
reserved_pdr pdr check7
pinned_pdr pdr check8
cover

[options]
bmc: mode bmc
bmc: depth 12
pdr: mode prove
cover: mode cover
cover: depth 20

[engines]
bmc: smtbmc bitwuzla
pdr: abc pdr
cover: smtbmc bitwuzla

[script]
check1: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf_offer.sv rtl/cf_wbuf_tracker.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=1
check2: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf_offer.sv rtl/cf_wbuf_tracker.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=2
check3: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf_offer.sv rtl/cf_wbuf_tracker.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=3
check4: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf_offer.sv rtl/cf_wbuf_tracker.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=4
check5: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf_offer.sv rtl/cf_wbuf_tracker.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=5
check6: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf_offer.sv rtl/cf_wbuf_tracker.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=6
check7: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf_offer.sv rtl/cf_wbuf_tracker.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=7
check8: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf_offer.sv rtl/cf_wbuf_tracker.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf -G Check=8
cover: read_slang -I rtl rtl/cf_pkg.sv rtl/cf_ram_1r1w.sv rtl/cf_wbuf_offer.sv rtl/cf_wbuf_tracker.sv rtl/cf_wbuf.sv cf_formal_wbuf.sv --top cf_formal_wbuf
prep -top cf_formal_wbuf

[files]
rtl/cf_typedef.svh ../../rtl/cf_typedef.svh
rtl/cf_pkg.sv ../../rtl/cf_pkg.sv
rtl/cf_ram_1r1w.sv ../../rtl/cf_ram_1r1w.sv
rtl/cf_wbuf_offer.sv ../../rtl/cf_wbuf_offer.sv
rtl/cf_wbuf_tracker.sv ../../rtl/cf_wbuf_tracker.sv
rtl/cf_wbuf.sv ../../rtl/cf_wbuf.sv
cf_formal_wbuf.sv
