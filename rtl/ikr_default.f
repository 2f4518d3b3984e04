rtl/ikr_pkg.sv
rtl/common/ikr_reset_sync.sv
rtl/common/ikr_tick.sv
rtl/common/ikr_fifo.sv
rtl/common/ikr_ram_1r1w.sv
rtl/common/ikr_ram_1p.sv
rtl/ikr_order_queues.sv
rtl/ikr_axi_master_bridge.sv
rtl/ikr_tag_tracker.sv
rtl/ikr_rx_checker.sv
rtl/ikr_credit_manager.sv
rtl/ikr_flit_packer.sv
rtl/ikr_flit_receiver.sv
rtl/ikr_replay_engine.sv
rtl/ikr_link_training.sv
rtl/ikr_error_unit.sv
rtl/ikr_axi_slave_bridge.sv
rtl/ikr_apb_registers.sv
rtl/ikr_port.sv
rtl/ikr_top.sv
