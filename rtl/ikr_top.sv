// Ikaite-RC top level: host slave bridge, register file and two ports of two link cores each
module ikr_top
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter type host_req_t = ikr_axi_req_t,
    parameter type host_resp_t = ikr_axi_resp_t,
    parameter type dma_req_t = ikr_dma_req_t,
    parameter type dma_resp_t = ikr_dma_resp_t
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

    output logic [LinkTargetCount-1:0] irq
);

  localparam ikr_cfg_t X4Cfg = ikr_x4_cfg(Cfg);
  localparam ikr_lane_mask_t LowerGroupLanes = ikr_lane_mask_t'((1 << GroupLanes) - 1);

  // Link targets, index 2 * port + link
  ikr_port_control_t [LinkTargetCount-1:0] port_control;
  ikr_port_status_t [LinkTargetCount-1:0] port_status;
  ikr_host_control_t host_control;
  ikr_mode_command_t [PortCount-1:0] mode_command;
  ikr_port_mode_e [PortCount-1:0] port_mode;
  logic [PortCount-1:0] mode_refused;

  logic [LinkTargetCount-1:0] host_p_hdr_valid;
  logic [LinkTargetCount-1:0] host_p_hdr_ready;
  ikr_tlp_hdr_t [LinkTargetCount-1:0] host_p_hdr;
  logic [LinkTargetCount-1:0] host_p_beat_valid;
  logic [LinkTargetCount-1:0] host_p_beat_ready;
  ikr_beat_t [LinkTargetCount-1:0] host_p_beat;
  logic [LinkTargetCount-1:0] host_np_valid;
  logic [LinkTargetCount-1:0] host_np_ready;
  ikr_tlp_hdr_t [LinkTargetCount-1:0] host_np_hdr;
  logic [LinkTargetCount-1:0][31:0] host_np_data;
  logic [LinkTargetCount-1:0] tag_request_valid;
  logic [LinkTargetCount-1:0] tag_request_ready;
  ikr_tag_request_t [LinkTargetCount-1:0] tag_request;
  logic [LinkTargetCount-1:0][TagWidth-1:0] tag_grant;
  logic [LinkTargetCount-1:0] host_return_valid;
  logic [LinkTargetCount-1:0] host_return_ready;
  ikr_host_return_t [LinkTargetCount-1:0] host_return;
  logic [LinkTargetCount-1:0] port_available;
  logic [LinkTargetCount-1:0] port_contained;
  logic [LinkTargetCount-1:0] port_in_reset;
  logic [LinkTargetCount-1:0] host_idle;
  logic [LinkTargetCount-1:0] host_admission_timeout;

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
      .host_control(host_control),
      .mode_command(mode_command),
      .port_mode   (port_mode),
      .mode_refused(mode_refused)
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
      .port_mode             (port_mode),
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
    localparam int unsigned TargetA = LinkCount * port + LinkA;
    localparam int unsigned TargetB = LinkCount * port + LinkB;

    ikr_axi_req_t [LinkCount-1:0] core_dma_req;
    ikr_axi_resp_t [LinkCount-1:0] core_dma_resp;
    ikr_link_pipe_tx_t [LinkCount-1:0] core_pipe_tx;
    ikr_link_pipe_rx_t [LinkCount-1:0] core_pipe_rx;
    logic [LinkCount-1:0] core_in_reset;
    logic [LinkCount-1:0] drain_hold;
    logic [LinkCount-1:0] core_outstanding;
    logic [LinkCount-1:0] reset_hold;
    logic mode_reset;
    ikr_lane_mask_t wide_lanes_present;
    logic x4_clock_enable;
    logic x4_clock;

    // Core resets and lanes
    assign reset_hold[LinkA] = mode_reset || drain_hold[LinkA];
    assign reset_hold[LinkB] = (port_mode[port] == ModeX8) || mode_reset || drain_hold[LinkB];
    assign core_in_reset[LinkA] = port_in_reset[TargetA];
    assign core_in_reset[LinkB] = port_in_reset[TargetB];

    assign wide_lanes_present = (port_mode[port] == ModeBifurcated) ?
        (Cfg.lanes_present & LowerGroupLanes) : Cfg.lanes_present;

    // The x4 core's clock stops once its port is unbifurcated and the core is in reset and
    // drained. The core's reset asserts on a clock edge, so the clock runs until it has, and the
    // mode command's reset pulse starts it again before the reset can end. It also runs during
    // rst_n, so that the core's first edges, like every other unit's, come while it is in reset.
    // The core's error unit stays on clk, because link B's error block is written and its irq
    // must follow in either mode.
    assign x4_clock_enable = !rst_n || (port_mode[port] == ModeBifurcated) || mode_reset
        || !port_in_reset[TargetB] || drain_hold[LinkB];

    ikr_clock_gate u_x4_clock_gate (
        .clk      (clk),
        .enable   (x4_clock_enable),
        .clk_gated(x4_clock)
    );

    // x8 core, link A
    ikr_port #(
        .Cfg(Cfg)
    ) u_port (
        .clk                   (clk),
        .error_clk             (clk),
        .rst_n                 (rst_n),
        .reset_hold            (reset_hold[LinkA]),
        .lanes_present         (wide_lanes_present),
        .control               (port_control[TargetA]),
        .status                (port_status[TargetA]),
        .irq                   (irq[TargetA]),
        .host_p_hdr_valid      (host_p_hdr_valid[TargetA]),
        .host_p_hdr_ready      (host_p_hdr_ready[TargetA]),
        .host_p_hdr            (host_p_hdr[TargetA]),
        .host_p_beat_valid     (host_p_beat_valid[TargetA]),
        .host_p_beat_ready     (host_p_beat_ready[TargetA]),
        .host_p_beat           (host_p_beat[TargetA]),
        .host_np_valid         (host_np_valid[TargetA]),
        .host_np_ready         (host_np_ready[TargetA]),
        .host_np_hdr           (host_np_hdr[TargetA]),
        .host_np_data          (host_np_data[TargetA]),
        .tag_request_valid     (tag_request_valid[TargetA]),
        .tag_request_ready     (tag_request_ready[TargetA]),
        .tag_request           (tag_request[TargetA]),
        .tag_grant             (tag_grant[TargetA]),
        .host_return_valid     (host_return_valid[TargetA]),
        .host_return_ready     (host_return_ready[TargetA]),
        .host_return           (host_return[TargetA]),
        .port_available        (port_available[TargetA]),
        .port_contained        (port_contained[TargetA]),
        .port_in_reset         (port_in_reset[TargetA]),
        .host_idle             (host_idle[TargetA]),
        .host_admission_timeout(host_admission_timeout[TargetA]),
        .dma_req               (core_dma_req[LinkA]),
        .dma_resp              (core_dma_resp[LinkA]),
        .pipe_tx               (core_pipe_tx[LinkA]),
        .pipe_rx               (core_pipe_rx[LinkA])
    );

    // x4 core, link B, held in reset while the port is unbifurcated
    ikr_port #(
        .Cfg(X4Cfg)
    ) u_x4_core (
        .clk                   (x4_clock),
        .error_clk             (clk),
        .rst_n                 (rst_n),
        .reset_hold            (reset_hold[LinkB]),
        .lanes_present         (X4Cfg.lanes_present),
        .control               (port_control[TargetB]),
        .status                (port_status[TargetB]),
        .irq                   (irq[TargetB]),
        .host_p_hdr_valid      (host_p_hdr_valid[TargetB]),
        .host_p_hdr_ready      (host_p_hdr_ready[TargetB]),
        .host_p_hdr            (host_p_hdr[TargetB]),
        .host_p_beat_valid     (host_p_beat_valid[TargetB]),
        .host_p_beat_ready     (host_p_beat_ready[TargetB]),
        .host_p_beat           (host_p_beat[TargetB]),
        .host_np_valid         (host_np_valid[TargetB]),
        .host_np_ready         (host_np_ready[TargetB]),
        .host_np_hdr           (host_np_hdr[TargetB]),
        .host_np_data          (host_np_data[TargetB]),
        .tag_request_valid     (tag_request_valid[TargetB]),
        .tag_request_ready     (tag_request_ready[TargetB]),
        .tag_request           (tag_request[TargetB]),
        .tag_grant             (tag_grant[TargetB]),
        .host_return_valid     (host_return_valid[TargetB]),
        .host_return_ready     (host_return_ready[TargetB]),
        .host_return           (host_return[TargetB]),
        .port_available        (port_available[TargetB]),
        .port_contained        (port_contained[TargetB]),
        .port_in_reset         (port_in_reset[TargetB]),
        .host_idle             (host_idle[TargetB]),
        .host_admission_timeout(host_admission_timeout[TargetB]),
        .dma_req               (core_dma_req[LinkB]),
        .dma_resp              (core_dma_resp[LinkB]),
        .pipe_tx               (core_pipe_tx[LinkB]),
        .pipe_rx               (core_pipe_rx[LinkB])
    );

    // Mode and PIPE lanes
    ikr_lane_steering #(
        .Cfg(Cfg)
    ) u_lane_steering (
        .clk             (clk),
        .rst_n           (rst_n),
        .mode_command    (mode_command[port]),
        .mode            (port_mode[port]),
        .mode_refused    (mode_refused[port]),
        .mode_reset      (mode_reset),
        .core_in_reset   (core_in_reset),
        .link_state      ({port_status[TargetB].link_state, port_status[TargetA].link_state}),
        .link_enable     ({port_control[TargetB].enable, port_control[TargetA].enable}),
        .link_disable    ({port_control[TargetB].disable_link, port_control[TargetA].disable_link}),
        .host_idle       ({host_idle[TargetB], host_idle[TargetA]}),
        .core_outstanding(core_outstanding),
        .wide_width      (port_status[TargetA].width),
        .wide_group      (port_status[TargetA].group),
        .core_tx         (core_pipe_tx),
        .core_rx         (core_pipe_rx),
        .pipe_tx         (pipe_tx[port]),
        .pipe_rx         (pipe_rx[port])
    );

    // DMA master
    ikr_dma_merge #(
        .Cfg        (Cfg),
        .core_req_t (ikr_axi_req_t),
        .core_resp_t(ikr_axi_resp_t),
        .port_req_t (dma_req_t),
        .port_resp_t(dma_resp_t)
    ) u_dma_merge (
        .clk             (clk),
        .rst_n           (rst_n),
        .core_req        (core_dma_req),
        .core_resp       (core_dma_resp),
        .core_in_reset   (core_in_reset),
        .drain_hold      (drain_hold),
        .core_outstanding(core_outstanding),
        .port_req        (dma_req[port]),
        .port_resp       (dma_resp[port])
    );
  end

endmodule
