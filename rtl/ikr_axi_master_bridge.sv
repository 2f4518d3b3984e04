module ikr_axi_master_bridge
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter type axi_req_t = ikr_axi_req_t,
    parameter type axi_resp_t = ikr_axi_resp_t
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic contained,
    output axi_req_t axi_req,
    input axi_resp_t axi_resp,
    input logic dma_p_hdr_valid,
    output logic dma_p_hdr_ready,
    input ikr_tlp_hdr_t dma_p_hdr,
    input logic dma_p_beat_valid,
    output logic dma_p_beat_ready,
    input ikr_beat_t dma_p_beat,
    input logic dma_np_valid,
    output logic dma_np_ready,
    input ikr_tlp_hdr_t dma_np_hdr,
    input ikr_stamp_t dma_np_stamp,
    output logic cpl_reserve_valid,
    input logic cpl_reserve_ready,
    output logic [$clog2(MaxPayloadBytes/BeatBytes):0] cpl_reserve_beats,
    output logic cpl_hdr_valid,
    input logic cpl_hdr_ready,
    output ikr_tlp_hdr_t cpl_hdr,
    output logic cpl_beat_valid,
    input logic cpl_beat_ready,
    output ikr_beat_t cpl_beat,
    output logic [StampWidth-1:0] b_count_total,
    output logic [BucketCount-1:0][StampWidth-1:0] b_count_bucket,
    output logic idle
);

  assign axi_req = '0;
  assign dma_p_hdr_ready = '0;
  assign dma_p_beat_ready = '0;
  assign dma_np_ready = '0;
  assign cpl_reserve_valid = '0;
  assign cpl_reserve_beats = '0;
  assign cpl_hdr_valid = '0;
  assign cpl_hdr = '0;
  assign cpl_beat_valid = '0;
  assign cpl_beat = '0;
  assign b_count_total = '0;
  assign b_count_bucket = '0;
  assign idle = '0;

endmodule
