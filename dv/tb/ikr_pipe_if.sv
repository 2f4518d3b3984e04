// PIPE bundle of one port between the design and the PHY model
interface ikr_pipe_if (
    input logic clk
);
  ikr_pkg::ikr_pipe_tx_t tx;
  ikr_pkg::ikr_pipe_rx_t rx;
endinterface
