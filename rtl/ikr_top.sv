// Ikaite-RC top level: host slave bridge, register file and two link ports
module ikr_top
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter type host_req_t = ikr_axi_req_t,
    parameter type host_resp_t = ikr_axi_resp_t,
    parameter type dma_req_t = ikr_axi_req_t,
    parameter type dma_resp_t = ikr_axi_resp_t
) (
    input logic clk,
    input logic rst_n,

    // APB4 register port
    input  logic                    presetn,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Host AXI4 slave
    input  host_req_t  host_req,
    output host_resp_t host_resp,

    // DMA AXI4 masters
    output dma_req_t  [PortCount-1:0] dma_req,
    input  dma_resp_t [PortCount-1:0] dma_resp,

    // PIPE
    output ikr_pipe_tx_t [PortCount-1:0] pipe_tx,
    input  ikr_pipe_rx_t [PortCount-1:0] pipe_rx,

    output logic [PortCount-1:0] irq
);

  ikr_port_control_t [PortCount-1:0] port_control;
  ikr_port_status_t [PortCount-1:0] port_status;
  ikr_host_control_t host_control;

  logic [PortCount-1:0] host_p_hdr_valid;
  logic [PortCount-1:0] host_p_hdr_ready;
  ikr_tlp_hdr_t [PortCount-1:0] host_p_hdr;
  logic [PortCount-1:0] host_p_beat_valid;
  logic [PortCount-1:0] host_p_beat_ready;
  ikr_beat_t [PortCount-1:0] host_p_beat;
  logic [PortCount-1:0] host_np_valid;
  logic [PortCount-1:0] host_np_ready;
  ikr_tlp_hdr_t [PortCount-1:0] host_np_hdr;
  logic [PortCount-1:0][31:0] host_np_data;
  logic [PortCount-1:0] tag_request_valid;
  logic [PortCount-1:0] tag_request_ready;
  ikr_tag_request_t [PortCount-1:0] tag_request;
  logic [PortCount-1:0][TagWidth-1:0] tag_grant;
  logic [PortCount-1:0] host_return_valid;
  logic [PortCount-1:0] host_return_ready;
  ikr_host_return_t [PortCount-1:0] host_return;
  logic [PortCount-1:0] port_available;
  logic [PortCount-1:0] port_contained;
  logic [PortCount-1:0] port_in_reset;
  logic [PortCount-1:0] host_idle;
  logic [PortCount-1:0] host_admission_timeout;

  ikr_apb_registers #(
      .Cfg(Cfg)
  ) u_registers (
      .clk         (clk),
      .presetn     (presetn),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .port_control(port_control),
      .port_status (port_status),
      .host_control(host_control)
  );

  ikr_axi_slave_bridge #(
      .Cfg       (Cfg),
      .axi_req_t (host_req_t),
      .axi_resp_t(host_resp_t)
  ) u_slave_bridge (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_control          (host_control),
      .port_control          (port_control),
      .axi_req               (host_req),
      .axi_resp              (host_resp),
      .host_p_hdr_valid      (host_p_hdr_valid),
      .host_p_hdr_ready      (host_p_hdr_ready),
      .host_p_hdr            (host_p_hdr),
      .host_p_beat_valid     (host_p_beat_valid),
      .host_p_beat_ready     (host_p_beat_ready),
      .host_p_beat           (host_p_beat),
      .host_np_valid         (host_np_valid),
      .host_np_ready         (host_np_ready),
      .host_np_hdr           (host_np_hdr),
      .host_np_data          (host_np_data),
      .tag_request_valid     (tag_request_valid),
      .tag_request_ready     (tag_request_ready),
      .tag_request           (tag_request),
      .tag_grant             (tag_grant),
      .host_return_valid     (host_return_valid),
      .host_return_ready     (host_return_ready),
      .host_return           (host_return),
      .port_available        (port_available),
      .port_contained        (port_contained),
      .port_in_reset         (port_in_reset),
      .host_idle             (host_idle),
      .host_admission_timeout(host_admission_timeout)
  );

  for (genvar port = 0; port < PortCount; port++) begin : g_port
    ikr_port #(
        .Cfg       (Cfg),
        .axi_req_t (dma_req_t),
        .axi_resp_t(dma_resp_t)
    ) u_port (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .control               (port_control[port]),
        .status                (port_status[port]),
        .irq                   (irq[port]),
        .host_p_hdr_valid      (host_p_hdr_valid[port]),
        .host_p_hdr_ready      (host_p_hdr_ready[port]),
        .host_p_hdr            (host_p_hdr[port]),
        .host_p_beat_valid     (host_p_beat_valid[port]),
        .host_p_beat_ready     (host_p_beat_ready[port]),
        .host_p_beat           (host_p_beat[port]),
        .host_np_valid         (host_np_valid[port]),
        .host_np_ready         (host_np_ready[port]),
        .host_np_hdr           (host_np_hdr[port]),
        .host_np_data          (host_np_data[port]),
        .tag_request_valid     (tag_request_valid[port]),
        .tag_request_ready     (tag_request_ready[port]),
        .tag_request           (tag_request[port]),
        .tag_grant             (tag_grant[port]),
        .host_return_valid     (host_return_valid[port]),
        .host_return_ready     (host_return_ready[port]),
        .host_return           (host_return[port]),
        .port_available        (port_available[port]),
        .port_contained        (port_contained[port]),
        .port_in_reset         (port_in_reset[port]),
        .host_idle             (host_idle[port]),
        .host_admission_timeout(host_admission_timeout[port]),
        .dma_req               (dma_req[port]),
        .dma_resp              (dma_resp[port]),
        .pipe_tx               (pipe_tx[port]),
        .pipe_rx               (pipe_rx[port])
    );
  end

endmodule
