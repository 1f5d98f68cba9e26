rtl/common/macros/ks_macro_sp_model.sv
rtl/common/macros/ks_macro_rf_model.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_256x34.sv
rtl/common/macros/fakeram7_64x21.sv
rtl/common/macros/fakeram7_64x25.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_64x28.sv
rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeram_256x64.sv
rtl/common/macros/fakeram_32x46.sv
rtl/common/macros/fakeram_512x8.sv
rtl/common/macros/fakeram_64x20.sv
rtl/common/macros/fakeram_64x22.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
