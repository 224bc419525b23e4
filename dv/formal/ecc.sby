[tasks]
flags_d128 flags
codeword_d128 codeword
flags_d64 flags
codeword_d64 codeword
flags_d32 flags
codeword_d32 codeword
flags_d16 flags
codeword_d16 codeword
cover_d128 cover
cover_d64 cover
cover_d32 cover
cover_d16 cover

[options]
# The design is combinational, so a proof at depth 1 covers every input.
codeword: mode prove
codeword: depth 1
flags: mode prove
flags: depth 1
cover: mode cover
cover: depth 1

[engines]
# abc proves the codeword tasks in under a minute, where yices ran for minutes on 64-bit lanes.
# bitwuzla decides the flags tasks of the two wider lanes in about 60% and 85% of yices's time,
# and yices is the faster of the two on the narrower lanes.
codeword: abc pdr
flags_d128: smtbmc bitwuzla
flags_d64: smtbmc bitwuzla
flags_d32: smtbmc yices
flags_d16: smtbmc yices
cover: smtbmc yices

[script]
codeword_d128: read_slang -D FORMAL -D CHECK_CODEWORD --top amb_ecc_formal -G WIDTH=128 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
codeword_d64: read_slang -D FORMAL -D CHECK_CODEWORD --top amb_ecc_formal -G WIDTH=64 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
codeword_d32: read_slang -D FORMAL -D CHECK_CODEWORD --top amb_ecc_formal -G WIDTH=32 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
codeword_d16: read_slang -D FORMAL -D CHECK_CODEWORD --top amb_ecc_formal -G WIDTH=16 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
flags_d128: read_slang -D FORMAL -D CHECK_FLAGS --top amb_ecc_formal -G WIDTH=128 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
flags_d64: read_slang -D FORMAL -D CHECK_FLAGS --top amb_ecc_formal -G WIDTH=64 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
flags_d32: read_slang -D FORMAL -D CHECK_FLAGS --top amb_ecc_formal -G WIDTH=32 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
flags_d16: read_slang -D FORMAL -D CHECK_FLAGS --top amb_ecc_formal -G WIDTH=16 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
cover_d128: read_slang -D FORMAL -D CHECK_COVER --top amb_ecc_formal -G WIDTH=128 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
cover_d64: read_slang -D FORMAL -D CHECK_COVER --top amb_ecc_formal -G WIDTH=64 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
cover_d32: read_slang -D FORMAL -D CHECK_COVER --top amb_ecc_formal -G WIDTH=32 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
cover_d16: read_slang -D FORMAL -D CHECK_COVER --top amb_ecc_formal -G WIDTH=16 -G LANES=2 amb_pkg.sv amb_ecc_pkg.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_ecc_check.sv amb_ecc_formal.sv
prep -top amb_ecc_formal

[files]
../../rtl/pkg/amb_pkg.sv
../../rtl/pkg/amb_ecc_pkg.sv
../../rtl/collar/amb_ecc_enc.sv
../../rtl/collar/amb_ecc_dec.sv
ecc/amb_ecc_check.sv
ecc/amb_ecc_formal.sv
