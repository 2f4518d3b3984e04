module ikr_order_queues
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic contained,
    output logic [31:0] posted_dropped,

    // host posted requests
    input logic host_p_hdr_valid,
    output logic host_p_hdr_ready,
    input ikr_tlp_hdr_t host_p_hdr,
    input logic host_p_beat_valid,
    output logic host_p_beat_ready,
    input ikr_beat_t host_p_beat,

    // host non-posted requests
    input logic host_np_valid,
    output logic host_np_ready,
    input ikr_tlp_hdr_t host_np_hdr,
    input logic [31:0] host_np_data,

    // completions from the master bridge
    input logic cpl_reserve_valid,
    output logic cpl_reserve_ready,
    input logic [$clog2(MaxPayloadBytes/BeatBytes):0] cpl_reserve_beats,
    input logic cpl_hdr_valid,
    output logic cpl_hdr_ready,
    input ikr_tlp_hdr_t cpl_hdr,
    input logic cpl_beat_valid,
    output logic cpl_beat_ready,
    input ikr_beat_t cpl_beat,

    // unsupported-request completions
    input logic ur_valid,
    output logic ur_ready,
    input ikr_tlp_hdr_t ur_hdr,

    // to the flit packer
    output logic tx_tlp_hdr_valid,
    input logic tx_tlp_hdr_ready,
    output ikr_tlp_hdr_t tx_tlp_hdr,
    output logic tx_tlp_beat_valid,
    input logic tx_tlp_beat_ready,
    output ikr_beat_t tx_tlp_beat,

    // partner credits
    input ikr_credit_t [2:0] tx_credit_room,
    input logic [2:0] tx_header_infinite,
    input logic [2:0] tx_data_infinite,
    output logic tx_consume_valid,
    output ikr_class_e tx_consume_class,
    output logic [DataCreditWidth-1:0] tx_consume_data,
    output logic [2:0] tx_class_waiting,

    // receive queues
    input logic rx_p_hdr_valid,
    output logic rx_p_hdr_ready,
    input ikr_tlp_hdr_t rx_p_hdr,
    input logic rx_p_beat_valid,
    output logic rx_p_beat_ready,
    input ikr_wide_beat_t rx_p_beat,
    input logic rx_np_valid,
    output logic rx_np_ready,
    input ikr_tlp_hdr_t rx_np_hdr,
    input ikr_stamp_t rx_np_stamp,
    output logic dma_p_hdr_valid,
    input logic dma_p_hdr_ready,
    output ikr_tlp_hdr_t dma_p_hdr,
    output logic dma_p_beat_valid,
    input logic dma_p_beat_ready,
    output ikr_beat_t dma_p_beat,
    output logic dma_np_valid,
    input logic dma_np_ready,
    output ikr_tlp_hdr_t dma_np_hdr,
    output ikr_stamp_t dma_np_stamp,
    output logic rx_release_valid,
    output ikr_class_e rx_release_class,
    output logic [DataCreditWidth-1:0] rx_release_data
);

  assign posted_dropped = '0;
  assign host_p_hdr_ready = '0;
  assign host_p_beat_ready = '0;
  assign host_np_ready = '0;
  assign cpl_reserve_ready = '0;
  assign cpl_hdr_ready = '0;
  assign cpl_beat_ready = '0;
  assign ur_ready = '0;
  assign tx_tlp_hdr_valid = '0;
  assign tx_tlp_hdr = '0;
  assign tx_tlp_beat_valid = '0;
  assign tx_tlp_beat = '0;
  assign tx_consume_valid = '0;
  assign tx_consume_class = ClassNone;
  assign tx_consume_data = '0;
  assign tx_class_waiting = '0;
  assign rx_p_hdr_ready = '0;
  assign rx_p_beat_ready = '0;
  assign rx_np_ready = '0;
  assign dma_p_hdr_valid = '0;
  assign dma_p_hdr = '0;
  assign dma_p_beat_valid = '0;
  assign dma_p_beat = '0;
  assign dma_np_valid = '0;
  assign dma_np_hdr = '0;
  assign dma_np_stamp = '0;
  assign rx_release_valid = '0;
  assign rx_release_class = ClassNone;
  assign rx_release_data = '0;

endmodule
