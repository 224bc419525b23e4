+define+AMB_MARCH_TESTS
+define+AMB_MACRO_FAULTS
-F ../model/model.f
../mem/amb_sram_model.sv
../mem/amb_fuse_model.sv
-F ../mem/macros.f
-F ../../rtl/pnr/pnr.f
amb_tb_if.sv
amb_tb_pkg.sv
amb_tests_pkg.sv
tb_top.sv
amb_bitbang.c
