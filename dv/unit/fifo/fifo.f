../../../rtl/pkg/amb_pkg.sv
../../../rtl/common/amb_ram_1r1w.sv
../../../rtl/common/amb_skid.sv
../../../rtl/hub/amb_fail_fifo.sv
tb_amb_fail_fifo.sv
