+define+WH_ASAP7_MACROS
syn/ram/wh_sram_1rw_model.sv
syn/ram/wh_sram_1r1w_model.sv
syn/ram/fakeram7_128x64.sv
syn/ram/fakeram7_2048x39.sv
syn/ram/fakeram7_256x256.sv
syn/ram/fakeram7_256x32.sv
syn/ram/fakeram7_256x34.sv
syn/ram/fakeram7_64x21.sv
syn/ram/fakeram7_64x25.sv
syn/ram/fakeram7_64x256.sv
syn/ram/fakeram7_64x28.sv
syn/ram/fakeram_256x128.sv
syn/ram/fakeram_256x64.sv
syn/ram/fakeram_32x46.sv
syn/ram/fakeram_512x8.sv
syn/ram/fakeram_64x20.sv
syn/ram/fakeram_64x22.sv
syn/ram/fakeregfile_128x64.sv
syn/ram/fakeregfile_32x46.sv
syn/ram/fakeregfile_64x64.sv
rtl/common/wh_ram_pkg.sv
rtl/common/wh_ram_tiles.sv
rtl/common/wh_ram_1rw.sv
rtl/common/wh_ram_1r1w.sv
dv/unit/ram/tb_ram_1rw_check.sv
dv/unit/ram/tb_ram_1r1w_check.sv
dv/unit/ram/tb_ram_macros.sv
