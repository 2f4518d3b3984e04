rtl/ikr_pkg.sv
rtl/ikr_flit_pkg.sv
rtl/ikr_host_pkg.sv
rtl/ikr_order_pkg.sv
rtl/ikr_tag_pkg.sv
rtl/common/ikr_ram_fakeram7_256x256.sv
rtl/common/ikr_ram_fakeram7_64x256.sv
rtl/common/ikr_ram_fakeregfile_64x64.sv
rtl/common/ikr_ram_fakeregfile_32x46.sv
dv/gate/ikr_top_netlist_shell.sv
