[tasks]
delivered
intact
tag
cover
diag
balance
count

[options]
tag: mode prove
intact: mode bmc
intact: depth 8
delivered: mode prove
diag: mode prove
balance: mode bmc
balance: depth 12
count: mode prove
cover: mode cover
cover: depth 24

[engines]
tag: abc pdr
intact: abc bmc3
delivered: abc pdr
diag: abc pdr
balance: abc bmc3
count: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions --top amb_fail_fifo -G NUM_COLLARS=3 -G DEPTH=4 amb_pkg.sv amb_ram_1r1w.sv amb_skid.sv amb_fail_fifo.sv
intact: read_slang -D FORMAL -D CHECK_INTACT --top amb_fail_fifo_formal amb_pkg.sv amb_fail_fifo_check.sv amb_fail_fifo_formal.sv
tag: read_slang -D FORMAL -D CHECK_TAG --top amb_fail_fifo_formal amb_pkg.sv amb_fail_fifo_check.sv amb_fail_fifo_formal.sv
delivered: read_slang -D FORMAL -D CHECK_DELIVERED --top amb_fail_fifo_formal amb_pkg.sv amb_fail_fifo_check.sv amb_fail_fifo_formal.sv
diag: read_slang -D FORMAL -D CHECK_DIAG --top amb_fail_fifo_formal amb_pkg.sv amb_fail_fifo_check.sv amb_fail_fifo_formal.sv
balance: read_slang -D FORMAL -D CHECK_BALANCE --top amb_fail_fifo_formal amb_pkg.sv amb_fail_fifo_check.sv amb_fail_fifo_formal.sv
count: read_slang -D FORMAL -D CHECK_COUNT --top amb_fail_fifo_formal amb_pkg.sv amb_fail_fifo_check.sv amb_fail_fifo_formal.sv
cover: read_slang -D FORMAL -D CHECK_COVER --top amb_fail_fifo_formal amb_pkg.sv amb_fail_fifo_check.sv amb_fail_fifo_formal.sv
prep -top amb_fail_fifo_formal

[files]
../../rtl/pkg/amb_pkg.sv
../../rtl/common/amb_ram_1r1w.sv
../../rtl/common/amb_skid.sv
../../rtl/hub/amb_fail_fifo.sv
fifo/amb_fail_fifo_check.sv
fifo/amb_fail_fifo_formal.sv
