[tasks]
restore_sp1 restore proved
read_sp1 read proved
read_dual1 read bounded
scrub_data_dual1 scrub scrub_bounded
scrub_data_sp2 scrub scrub_bounded
scrub_data_whole2 scrub scrub_bounded
scrub_cover_dual1 scrub cover
scrub_cover_whole2 scrub cover
scrub_port_whole2 scrub scrub_proved
scrub_port_sp2 scrub scrub_proved
scrub_port_dual1 scrub scrub_proved
scrub_port_sp1 scrub scrub_proved
cover_sp2 cover
cover_dual1 cover
cover_sp1 cover
restore_dual1 restore bounded
restore_sp2 restore bounded
read_sp2 read bounded
wait_sp2 wait
wait_sp1 wait
wait_dual1 wait
restore_ecc1 restore ecc_bounded
read_ecc1 read ecc_bounded
read_ecc_dual1 read ecc_bounded
restore_ecc_dual1 restore ecc_bounded
cover_ecc1 cover
cover_ecc_dual1 cover
wait_ecc1 wait
wait_ecc_dual1 wait

[options]
wait: mode prove
proved: mode prove
bounded: mode bmc
bounded: depth 12
ecc_bounded: mode bmc
ecc_bounded: depth 10
scrub_proved: mode prove
scrub_bounded: mode bmc
scrub_bounded: depth 10
cover: mode cover
cover: depth 20

[engines]
wait: abc pdr
# pdr alone sometimes missed the 900 s limit on the restore proof with its core shared three ways
proved: abc scorr; dc2; pdr
bounded: abc bmc3
ecc_bounded: abc bmc3
scrub_proved: abc pdr
scrub_bounded: abc bmc3
cover: smtbmc yices

[script]
wait_sp1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=0 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
wait_sp1: read_slang -D FORMAL -D CHECK_WAIT --top amb_online_formal -G LATENCY=1 -G DUAL=0 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
wait_sp2: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=2 -G DUAL=0 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
wait_sp2: read_slang -D FORMAL -D CHECK_WAIT --top amb_online_formal -G LATENCY=2 -G DUAL=0 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
wait_dual1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=1 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
wait_dual1: read_slang -D FORMAL -D CHECK_WAIT --top amb_online_formal -G LATENCY=1 -G DUAL=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
read_sp1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=0 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
read_sp1: read_slang -D FORMAL -D CHECK_READ --top amb_online_formal -G LATENCY=1 -G DUAL=0 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
read_sp2: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=2 -G DUAL=0 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
read_sp2: read_slang -D FORMAL -D CHECK_READ --top amb_online_formal -G LATENCY=2 -G DUAL=0 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
read_dual1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=1 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
read_dual1: read_slang -D FORMAL -D CHECK_READ --top amb_online_formal -G LATENCY=1 -G DUAL=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
restore_sp1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=0 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
restore_sp1: read_slang -D FORMAL -D CHECK_RESTORE --top amb_online_formal -G LATENCY=1 -G DUAL=0 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
restore_sp2: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=2 -G DUAL=0 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
restore_sp2: read_slang -D FORMAL -D CHECK_RESTORE --top amb_online_formal -G LATENCY=2 -G DUAL=0 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
restore_dual1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=1 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
restore_dual1: read_slang -D FORMAL -D CHECK_RESTORE --top amb_online_formal -G LATENCY=1 -G DUAL=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
cover_sp1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=0 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
cover_sp1: read_slang -D FORMAL -D CHECK_COVER --top amb_online_formal -G LATENCY=1 -G DUAL=0 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
cover_sp2: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=2 -G DUAL=0 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
cover_sp2: read_slang -D FORMAL -D CHECK_COVER --top amb_online_formal -G LATENCY=2 -G DUAL=0 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
cover_dual1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=1 amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_scrub.sv amb_transparent.sv amb_collar_port.sv amb_online_shell.sv
cover_dual1: read_slang -D FORMAL -D CHECK_COVER --top amb_online_formal -G LATENCY=1 -G DUAL=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
wait_ecc1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=0 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
wait_ecc1: read_slang -D FORMAL -D CHECK_WAIT --top amb_online_formal -G LATENCY=1 -G DUAL=0 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
wait_ecc_dual1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=1 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
wait_ecc_dual1: read_slang -D FORMAL -D CHECK_WAIT --top amb_online_formal -G LATENCY=1 -G DUAL=1 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
read_ecc1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=0 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
read_ecc1: read_slang -D FORMAL -D CHECK_READ --top amb_online_formal -G LATENCY=1 -G DUAL=0 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
read_ecc_dual1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=1 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
read_ecc_dual1: read_slang -D FORMAL -D CHECK_READ --top amb_online_formal -G LATENCY=1 -G DUAL=1 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
restore_ecc1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=0 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
restore_ecc1: read_slang -D FORMAL -D CHECK_RESTORE --top amb_online_formal -G LATENCY=1 -G DUAL=0 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
restore_ecc_dual1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=1 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
restore_ecc_dual1: read_slang -D FORMAL -D CHECK_RESTORE --top amb_online_formal -G LATENCY=1 -G DUAL=1 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
cover_ecc1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=0 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
cover_ecc1: read_slang -D FORMAL -D CHECK_COVER --top amb_online_formal -G LATENCY=1 -G DUAL=0 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
cover_ecc_dual1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=1 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
cover_ecc_dual1: read_slang -D FORMAL -D CHECK_COVER --top amb_online_formal -G LATENCY=1 -G DUAL=1 -G ECC=1 amb_ecc_pkg.sv amb_pkg.sv amb_online_wait.sv amb_online_env.sv amb_online_check.sv amb_online_formal.sv
scrub_port_sp1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=0 -G WHOLE=0 -G ECC=1 -G LANES=2 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
scrub_port_sp1: read_slang -D FORMAL --top amb_scrub_formal -G LATENCY=1 -G DUAL=0 -G WHOLE=0 amb_ecc_pkg.sv amb_pkg.sv amb_scrub_code_pkg.sv amb_online_wait.sv amb_online_env.sv amb_scrub_check.sv amb_scrub_formal.sv
scrub_port_sp2: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=2 -G DUAL=0 -G WHOLE=0 -G ECC=1 -G LANES=2 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
scrub_port_sp2: read_slang -D FORMAL --top amb_scrub_formal -G LATENCY=2 -G DUAL=0 -G WHOLE=0 amb_ecc_pkg.sv amb_pkg.sv amb_scrub_code_pkg.sv amb_online_wait.sv amb_online_env.sv amb_scrub_check.sv amb_scrub_formal.sv
scrub_port_dual1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=1 -G WHOLE=0 -G ECC=1 -G LANES=2 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
scrub_port_dual1: read_slang -D FORMAL --top amb_scrub_formal -G LATENCY=1 -G DUAL=1 -G WHOLE=0 amb_ecc_pkg.sv amb_pkg.sv amb_scrub_code_pkg.sv amb_online_wait.sv amb_online_env.sv amb_scrub_check.sv amb_scrub_formal.sv
scrub_port_whole2: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=2 -G DUAL=0 -G WHOLE=1 -G ECC=1 -G LANES=2 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
scrub_port_whole2: read_slang -D FORMAL --top amb_scrub_formal -G LATENCY=2 -G DUAL=0 -G WHOLE=1 amb_ecc_pkg.sv amb_pkg.sv amb_scrub_code_pkg.sv amb_online_wait.sv amb_online_env.sv amb_scrub_check.sv amb_scrub_formal.sv
scrub_data_sp2: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=2 -G DUAL=0 -G WHOLE=0 -G ECC=1 -G LANES=2 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
scrub_data_sp2: read_slang -D FORMAL -D CHECK_DATA --top amb_scrub_formal -G LATENCY=2 -G DUAL=0 -G WHOLE=0 amb_ecc_pkg.sv amb_pkg.sv amb_scrub_code_pkg.sv amb_online_wait.sv amb_online_env.sv amb_scrub_check.sv amb_scrub_formal.sv
scrub_data_dual1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=1 -G WHOLE=0 -G ECC=1 -G LANES=2 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
scrub_data_dual1: read_slang -D FORMAL -D CHECK_DATA --top amb_scrub_formal -G LATENCY=1 -G DUAL=1 -G WHOLE=0 amb_ecc_pkg.sv amb_pkg.sv amb_scrub_code_pkg.sv amb_online_wait.sv amb_online_env.sv amb_scrub_check.sv amb_scrub_formal.sv
scrub_data_whole2: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=2 -G DUAL=0 -G WHOLE=1 -G ECC=1 -G LANES=2 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
scrub_data_whole2: read_slang -D FORMAL -D CHECK_DATA --top amb_scrub_formal -G LATENCY=2 -G DUAL=0 -G WHOLE=1 amb_ecc_pkg.sv amb_pkg.sv amb_scrub_code_pkg.sv amb_online_wait.sv amb_online_env.sv amb_scrub_check.sv amb_scrub_formal.sv
scrub_cover_dual1: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=1 -G DUAL=1 -G WHOLE=0 -G ECC=1 -G LANES=2 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
scrub_cover_dual1: read_slang -D FORMAL -D CHECK_COVER --top amb_scrub_formal -G LATENCY=1 -G DUAL=1 -G WHOLE=0 amb_ecc_pkg.sv amb_pkg.sv amb_scrub_code_pkg.sv amb_online_wait.sv amb_online_env.sv amb_scrub_check.sv amb_scrub_formal.sv
scrub_cover_whole2: read_slang --ignore-assertions --top amb_online_shell -G LATENCY=2 -G DUAL=0 -G WHOLE=1 -G ECC=1 -G LANES=2 amb_ecc_pkg.sv amb_pkg.sv amb_addr_scramble.sv amb_word_cam.sv amb_repair_steer.sv amb_ecc_enc.sv amb_ecc_dec.sv amb_scrub.sv amb_transparent.sv amb_collar_ecc.sv amb_collar_port.sv amb_online_shell.sv
scrub_cover_whole2: read_slang -D FORMAL -D CHECK_COVER --top amb_scrub_formal -G LATENCY=2 -G DUAL=0 -G WHOLE=1 amb_ecc_pkg.sv amb_pkg.sv amb_scrub_code_pkg.sv amb_online_wait.sv amb_online_env.sv amb_scrub_check.sv amb_scrub_formal.sv
~scrub: prep -top amb_online_formal
scrub: prep -top amb_scrub_formal

[files]
../../rtl/pkg/amb_ecc_pkg.sv
../../rtl/pkg/amb_pkg.sv
../../rtl/collar/amb_addr_scramble.sv
../../rtl/collar/amb_word_cam.sv
../../rtl/collar/amb_repair_steer.sv
../../rtl/collar/amb_ecc_enc.sv
../../rtl/collar/amb_ecc_dec.sv
../../rtl/collar/amb_scrub.sv
../../rtl/collar/amb_transparent.sv
../../rtl/collar/amb_collar_ecc.sv
../../rtl/collar/amb_collar_port.sv
online/amb_online_shell.sv
online/amb_online_wait.sv
online/amb_online_env.sv
online/amb_scrub_code_pkg.sv
online/amb_online_check.sv
online/amb_online_formal.sv
online/amb_scrub_check.sv
online/amb_scrub_formal.sv
