amb_macro_cells.sv
fakeram7_256x34.sv
fakeram_32x46.sv
fakeram_512x8.sv
fakeram_64x22.sv
fakeregfile_64x64.sv
