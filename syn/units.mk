# Units laid out by make pnr, smallest first
# Per-port units are laid out once. A unit in IKR_REDUCED_UNITS would take the layout configuration
# (IkrLayoutCfg, 32-flit replay buffer). The list is empty, because the replay engine routes at
# full size on the RAM wrapper's 64-word tiles.

IKR_UNITS = ikr_link_training ikr_credit_manager ikr_error_unit ikr_lane_steering \
            ikr_dma_merge ikr_apb_registers ikr_replay_engine ikr_rx_checker ikr_axi_master_bridge ikr_lane_unit \
            ikr_order_queues ikr_tag_tracker ikr_flit_packer ikr_flit_receiver \
            ikr_axi_slave_bridge
IKR_REDUCED_UNITS =
IKR_REDUCED_CFG   = ikr_pkg::IkrLayoutCfg
