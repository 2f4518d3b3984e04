rtl/ikr_pkg.sv
rtl/ikr_flit_pkg.sv
rtl/common/ikr_fifo.sv
rtl/ikr_crc64_map.sv
rtl/ikr_rs_map.sv
rtl/ikr_flit_region_builder.sv
rtl/ikr_flit_encoder.sv
rtl/ikr_flit_packer.sv
rtl/ikr_flit_decoder.sv
rtl/ikr_flit_unpacker.sv
rtl/ikr_flit_receiver.sv
dv/unit/flit/ikr_flit_tb_pkg.sv
dv/unit/flit/ikr_flit_tb.sv
