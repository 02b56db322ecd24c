// Simulation sources: the RTL plus models of the ASAP7 macros
-f rtl/kgl_rtl.f
rtl/macros/kgl_macro_regfile_model.sv
rtl/macros/kgl_macro_sram_model.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_512x8.sv
