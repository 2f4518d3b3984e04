// PIPE bundle of one port between the design and the PHY model
interface ikr_pipe_if
  import ikr_pkg::*;
(
    input logic clk
);
  ikr_pipe_tx_t port_tx;
  ikr_pipe_rx_t port_rx;

  // Each link's lanes in the single-framing form of a link core. Link A sees all eight lanes with
  // group 0 framing, link B sees lanes 4 to 7 as its lanes 0 to 3 with group 1 framing.
  ikr_link_pipe_tx_t [LinkCount-1:0] link_tx;
  ikr_link_pipe_rx_t [LinkCount-1:0] link_rx;
  ikr_link_pipe_tx_t tx;
  ikr_link_pipe_rx_t rx;

  always_comb begin
    for (int link = 0; link < LinkCount; link++) begin
      link_tx[link].data = link == LinkA ? port_tx.data : BeatWidth'(port_tx.data >> (BeatWidth / 2));
      link_tx[link].data_valid = port_tx.data_valid[link];
      link_tx[link].start_flit = port_tx.start_flit[link];
      link_tx[link].elec_idle = port_tx.elec_idle[link];
      link_tx[link].power_down = port_tx.power_down[link];
      link_tx[link].phy_reset_n = port_tx.phy_reset_n[link];
      link_rx[link].data = link == LinkA ? port_rx.data : BeatWidth'(port_rx.data >> (BeatWidth / 2));
      link_rx[link].data_valid = port_rx.data_valid[link];
      link_rx[link].start_flit = port_rx.start_flit[link];
      link_rx[link].valid = link == LinkA ? port_rx.valid : LaneCount'(port_rx.valid >> GroupLanes);
      link_rx[link].elec_idle =
          link == LinkA ? port_rx.elec_idle : {{GroupLanes{1'b1}}, port_rx.elec_idle[LaneCount-1-:GroupLanes]};
      link_rx[link].phy_status = port_rx.phy_status[link];
    end
  end

  assign tx = link_tx[LinkA];
  assign rx = link_rx[LinkA];
endinterface
