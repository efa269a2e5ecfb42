+define+SYNTHESIS
../../rtl/asap7/fakeram7_256x256.sv
../../rtl/asap7/fakeram7_2048x39.sv
../../rtl/asap7/fakeram7_64x256.sv
../../rtl/asap7/fakeram7_128x64.sv
../../rtl/asap7/fakeram7_256x32.sv
../../rtl/asap7/fakeram7_256x34.sv
../../rtl/asap7/fakeram_256x128.sv
../../rtl/asap7/fakeram_256x64.sv
../../rtl/asap7/fakeram_512x8.sv
../../rtl/asap7/fakeregfile_128x64.sv
../../rtl/asap7/fakeregfile_64x64.sv
../../rtl/asap7/fakeregfile_32x46.sv
../../rtl/dsg_ram_1rw.sv
../../rtl/dsg_ram_1r1w.sv
tb_ram_map.sv
