// =============================================================================
// tol_macros.f : simulation models of the platform RAM macros
// =============================================================================
rtl/fakeregfile_128x64.sv
rtl/fakeregfile_64x64.sv
rtl/fakeregfile_32x46.sv
rtl/fakeram7_256x256.sv
rtl/fakeram7_64x256.sv
rtl/fakeram7_128x64.sv
rtl/fakeram7_256x32.sv
