[tasks]
length
cover
payload
path
config
key

[options]
# Two collars in one bank, REG_ACCESS cut to its start, key and write bits (10) and STATUS to 2
# bits. Each solver step is one TCK edge.
multiclock on
length: mode prove
payload: mode prove
path: mode prove
config: mode prove
key: mode prove
cover: mode cover
cover: depth 90

[engines]
# Signal correspondence and a rewrite ahead of pdr shorten the length proof
length: abc scorr; dc2; pdr
payload: abc pdr
path: abc pdr
config: abc pdr
key: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions --top amb_tap --top amb_tap_network -G NUM_COLLARS=2 -G ACCESS_W=10 -G STATUS_W=2 amb_pkg.sv amb_tap.sv amb_sync.sv amb_sib.sv amb_tap_network.sv
length: read_slang -D FORMAL -D CHECK_LENGTH --top amb_net_formal amb_pkg.sv amb_net_formal.sv
path: read_slang -D FORMAL -D CHECK_PATH --top amb_net_formal amb_pkg.sv amb_net_formal.sv
config: read_slang -D FORMAL -D CHECK_CONFIG --top amb_net_formal amb_pkg.sv amb_net_formal.sv
payload: read_slang -D FORMAL -D CHECK_PAYLOAD --top amb_net_formal amb_pkg.sv amb_net_formal.sv
key: read_slang -D FORMAL -D CHECK_KEY --top amb_net_formal amb_pkg.sv amb_net_formal.sv
cover: read_slang -D FORMAL -D CHECK_COVER --top amb_net_formal amb_pkg.sv amb_net_formal.sv
hierarchy -top amb_net_formal
proc
flatten
# The STATUS and result shift flops reach the checker through these connections, since the
# network's own elaboration above is out of reach of a hierarchical reference.
cd amb_net_formal
connect -set status_probe dut.status_shift
connect -set result_probe dut.result_shift
cd ..
opt_clean
# read_slang has no global clock, so the harness's step flops on gclk become solver-step flops
# here and every other flop keeps its TCK edge.
formalff -clk2ff w:gclk %co t:$dff %i
prep -top amb_net_formal

[files]
../../rtl/pkg/amb_pkg.sv
../../rtl/common/amb_sync.sv
../../rtl/hub/amb_sib.sv
../../rtl/hub/amb_tap_network.sv
../../rtl/hub/amb_tap.sv
network/amb_net_formal.sv
