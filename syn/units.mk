# Units laid out by make pnr, smallest first
# Per-port units are laid out once. Units in IKR_REDUCED_UNITS take the layout configuration
# (IkrLayoutCfg, 32-flit replay buffer), because at full size they do not route (see README.rst).

IKR_UNITS = ikr_link_training ikr_credit_manager ikr_error_unit ikr_apb_registers \
            ikr_replay_engine ikr_rx_checker ikr_axi_master_bridge ikr_order_queues \
            ikr_tag_tracker ikr_flit_packer ikr_flit_receiver ikr_axi_slave_bridge
IKR_REDUCED_UNITS = ikr_replay_engine
IKR_REDUCED_CFG   = ikr_pkg::IkrLayoutCfg
