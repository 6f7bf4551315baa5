rtl/tdmc_pkg.sv
rtl/tdmc_fakeregfile_model.sv
dv/macros/fakeregfile_32x46.sv
