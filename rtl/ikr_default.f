rtl/ikr_pkg.sv
rtl/ikr_lane_pkg.sv
rtl/ikr_flit_pkg.sv
rtl/ikr_host_pkg.sv
rtl/ikr_order_pkg.sv
rtl/ikr_tag_pkg.sv
rtl/common/ikr_reset_sync.sv
rtl/common/ikr_reset_sync_edge.sv
rtl/common/ikr_clock_gate.sv
rtl/common/ikr_tick.sv
rtl/common/ikr_fifo.sv
rtl/common/ikr_round_robin_pick.sv
rtl/common/ikr_ram_1r1w.sv
rtl/common/ikr_ram_1p.sv
rtl/ikr_apb_registers.sv
rtl/ikr_axi_master_bridge.sv
rtl/ikr_axi_slave_bridge.sv
rtl/ikr_cpl_return.sv
rtl/ikr_cpl_writer.sv
rtl/ikr_credit_manager.sv
rtl/ikr_dma_completion.sv
rtl/ikr_dma_merge.sv
rtl/ikr_dma_read.sv
rtl/ikr_dma_write.sv
rtl/ikr_error_unit.sv
rtl/ikr_crc64_map.sv
rtl/ikr_rs_map.sv
rtl/ikr_flit_decoder.sv
rtl/ikr_flit_encoder.sv
rtl/ikr_flit_packer.sv
rtl/ikr_flit_receiver.sv
rtl/ikr_flit_region_builder.sv
rtl/ikr_flit_unpacker.sv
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
rtl/ikr_lane_block_check.sv
rtl/ikr_lane_errors.sv
rtl/ikr_lane_repair.sv
rtl/ikr_lane_rx.sv
rtl/ikr_lane_steering.sv
rtl/ikr_lane_test.sv
rtl/ikr_lane_tx.sv
rtl/ikr_lane_unit.sv
rtl/ikr_link_training.sv
rtl/ikr_order_queues.sv
rtl/ikr_order_ram_fifo.sv
rtl/ikr_port.sv
rtl/ikr_reg_port.sv
rtl/ikr_replay_engine.sv
rtl/ikr_replay_receive.sv
rtl/ikr_replay_transmit.sv
rtl/ikr_rx_checker.sv
rtl/ikr_rx_queue_posted.sv
rtl/ikr_tag_state_pipeline.sv
rtl/ikr_tag_tracker.sv
rtl/ikr_top.sv
rtl/ikr_tx_arbiter.sv
rtl/ikr_tx_queues.sv
rtl/ikr_tx_streamer.sv
