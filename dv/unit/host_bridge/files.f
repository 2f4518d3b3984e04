rtl/ikr_pkg.sv
rtl/ikr_host_pkg.sv
rtl/common/ikr_fifo.sv
rtl/common/ikr_round_robin_pick.sv
rtl/common/ikr_ram_1r1w.sv
rtl/ikr_host_b_order.sv
rtl/ikr_host_decode.sv
rtl/ikr_host_id_table.sv
rtl/ikr_host_issue.sv
rtl/ikr_host_payload.sv
rtl/ikr_host_r_merge.sv
rtl/ikr_host_read_admit.sv
rtl/ikr_host_rebuild.sv
rtl/ikr_host_write_admit.sv
rtl/ikr_host_write_split.sv
rtl/ikr_axi_slave_bridge.sv
dv/unit/host_bridge/ikr_host_bridge_tb.sv
