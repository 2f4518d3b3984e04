// Host AXI4 slave shared by both ports.
// AW and AR are decoded to a port, the configuration window or the bridge's own error responder,
// and admitted once their ID is not outstanding at another target. Writes are split into MWr TLPs
// from the strobes, or become CfgWr; reads become MRds of at most the maximum read request size.
// R data is rebuilt per port in issue order and merged beat by beat; B leaves in per-ID order,
// merged in turn by port like R.
module ikr_axi_slave_bridge
  import ikr_pkg::*;
  import ikr_host_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter type axi_req_t = ikr_axi_req_t,
    parameter type axi_resp_t = ikr_axi_resp_t
) (
    input logic clk,
    input logic rst_n,
    input ikr_host_control_t host_control,
    input ikr_port_mode_e [PortCount-1:0] port_mode,
    input ikr_port_control_t [LinkTargetCount-1:0] port_control,
    input axi_req_t axi_req,
    output axi_resp_t axi_resp,
    output logic [LinkTargetCount-1:0] host_p_hdr_valid,
    input logic [LinkTargetCount-1:0] host_p_hdr_ready,
    output ikr_tlp_hdr_t [LinkTargetCount-1:0] host_p_hdr,
    output logic [LinkTargetCount-1:0] host_p_beat_valid,
    input logic [LinkTargetCount-1:0] host_p_beat_ready,
    output ikr_beat_t [LinkTargetCount-1:0] host_p_beat,
    output logic [LinkTargetCount-1:0] host_np_valid,
    input logic [LinkTargetCount-1:0] host_np_ready,
    output ikr_tlp_hdr_t [LinkTargetCount-1:0] host_np_hdr,
    output logic [LinkTargetCount-1:0][31:0] host_np_data,
    output logic [LinkTargetCount-1:0] tag_request_valid,
    input logic [LinkTargetCount-1:0] tag_request_ready,
    output ikr_tag_request_t [LinkTargetCount-1:0] tag_request,
    input logic [LinkTargetCount-1:0][TagWidth-1:0] tag_grant,
    input logic [LinkTargetCount-1:0] host_return_valid,
    output logic [LinkTargetCount-1:0] host_return_ready,
    input ikr_host_return_t [LinkTargetCount-1:0] host_return,
    input logic [LinkTargetCount-1:0] port_available,
    input logic [LinkTargetCount-1:0] port_contained,
    input logic [LinkTargetCount-1:0] port_in_reset,
    output logic [LinkTargetCount-1:0] host_idle,
    output logic [LinkTargetCount-1:0] host_admission_timeout
);

  localparam int unsigned RSources = PortCount + 1;
  localparam int unsigned LocalRSource = PortCount;
  localparam int unsigned RSourceWidth = $clog2(RSources);
  localparam int unsigned BusyWidth = $clog2(Cfg.host_writes_per_port + 1);
  localparam int unsigned LocalOutputDepth = 2;

  // ---------------------------------------------------------------------------
  // Link targets
  // ---------------------------------------------------------------------------
  // Only link A of each port is served for now. Link B targets answer DECERR, because their
  // windows are not decoded, and their request outputs stay idle.
  ikr_port_control_t [PortCount-1:0] a_port_control;
  logic [PortCount-1:0] a_host_p_hdr_valid;
  logic [PortCount-1:0] a_host_p_hdr_ready;
  ikr_tlp_hdr_t [PortCount-1:0] a_host_p_hdr;
  logic [PortCount-1:0] a_host_p_beat_valid;
  logic [PortCount-1:0] a_host_p_beat_ready;
  ikr_beat_t [PortCount-1:0] a_host_p_beat;
  logic [PortCount-1:0] a_host_np_valid;
  logic [PortCount-1:0] a_host_np_ready;
  ikr_tlp_hdr_t [PortCount-1:0] a_host_np_hdr;
  logic [PortCount-1:0][31:0] a_host_np_data;
  logic [PortCount-1:0] a_tag_request_valid;
  logic [PortCount-1:0] a_tag_request_ready;
  ikr_tag_request_t [PortCount-1:0] a_tag_request;
  logic [PortCount-1:0][TagWidth-1:0] a_tag_grant;
  logic [PortCount-1:0] a_host_return_valid;
  logic [PortCount-1:0] a_host_return_ready;
  ikr_host_return_t [PortCount-1:0] a_host_return;
  logic [PortCount-1:0] a_port_available;
  logic [PortCount-1:0] a_port_contained;
  logic [PortCount-1:0] a_port_in_reset;
  logic [PortCount-1:0] a_host_idle;
  logic [PortCount-1:0] a_host_admission_timeout;
  logic [PortCount-1:0][AddrWidth-1:0] a_mmio_base;
  logic [PortCount-1:0][AddrWidth-1:0] a_mmio_limit;
  ikr_port_mode_e [PortCount-1:0] port_mode_unused;

  logic [AddrWidth-1:0] config_b_base_unused;

  assign port_mode_unused = port_mode;
  assign config_b_base_unused = host_control.config_b_base;

  for (genvar port = 0; port < PortCount; port++) begin : g_link
    localparam int unsigned TargetA = LinkCount * port + LinkA;
    localparam int unsigned TargetB = LinkCount * port + LinkB;

    assign a_port_control[port] = port_control[TargetA];
    assign a_host_p_hdr_ready[port] = host_p_hdr_ready[TargetA];
    assign a_host_p_beat_ready[port] = host_p_beat_ready[TargetA];
    assign a_host_np_ready[port] = host_np_ready[TargetA];
    assign a_tag_request_ready[port] = tag_request_ready[TargetA];
    assign a_tag_grant[port] = tag_grant[TargetA];
    assign a_host_return_valid[port] = host_return_valid[TargetA];
    assign a_host_return[port] = host_return[TargetA];
    assign a_port_available[port] = port_available[TargetA];
    assign a_port_contained[port] = port_contained[TargetA];
    assign a_port_in_reset[port] = port_in_reset[TargetA];
    assign a_mmio_base[port] = host_control.mmio_base[TargetA];
    assign a_mmio_limit[port] = host_control.mmio_limit[TargetA];

    assign host_p_hdr_valid[TargetA] = a_host_p_hdr_valid[port];
    assign host_p_hdr[TargetA] = a_host_p_hdr[port];
    assign host_p_beat_valid[TargetA] = a_host_p_beat_valid[port];
    assign host_p_beat[TargetA] = a_host_p_beat[port];
    assign host_np_valid[TargetA] = a_host_np_valid[port];
    assign host_np_hdr[TargetA] = a_host_np_hdr[port];
    assign host_np_data[TargetA] = a_host_np_data[port];
    assign tag_request_valid[TargetA] = a_tag_request_valid[port];
    assign tag_request[TargetA] = a_tag_request[port];
    assign host_return_ready[TargetA] = a_host_return_ready[port];
    assign host_idle[TargetA] = a_host_idle[port];
    assign host_admission_timeout[TargetA] = a_host_admission_timeout[port];

    assign host_p_hdr_valid[TargetB] = 1'b0;
    assign host_p_hdr[TargetB] = '0;
    assign host_p_beat_valid[TargetB] = 1'b0;
    assign host_p_beat[TargetB] = '0;
    assign host_np_valid[TargetB] = 1'b0;
    assign host_np_hdr[TargetB] = '0;
    assign host_np_data[TargetB] = '0;
    assign tag_request_valid[TargetB] = 1'b0;
    assign tag_request[TargetB] = '0;
    assign host_return_ready[TargetB] = 1'b0;
    assign host_idle[TargetB] = 1'b1;
    assign host_admission_timeout[TargetB] = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // AXI request fields
  // ---------------------------------------------------------------------------
  ikr_host_ax_t aw;
  ikr_host_ax_t ar;
  logic aw_ready;
  logic aw_room;
  logic aw_accepted;
  logic w_ready;
  logic ar_ready;

  assign aw = '{
          id: axi_req.aw.id,
          addr: axi_req.aw.addr,
          len: axi_req.aw.len,
          size: axi_req.aw.size,
          burst: axi_req.aw.burst
      };
  assign ar = '{
          id: axi_req.ar.id,
          addr: axi_req.ar.addr,
          len: axi_req.ar.len,
          size: axi_req.ar.size,
          burst: axi_req.ar.burst
      };

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  assign aw_accepted = axi_req.aw_valid && aw_ready;

  logic aw_request_valid;
  logic aw_request_ready;
  ikr_host_request_t aw_request;
  logic ar_request_valid;
  logic ar_request_ready;
  ikr_host_request_t ar_request;

  ikr_host_decode u_aw_decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .mmio_base     (a_mmio_base),
      .mmio_limit    (a_mmio_limit),
      .config_base   (host_control.config_base[AddrWidth-1:ConfigWindowBits]),
      .port_available(a_port_available),
      .ax_room       (aw_room),
      .ax_valid      (axi_req.aw_valid),
      .ax_ready      (aw_ready),
      .ax            (aw),
      .request_valid (aw_request_valid),
      .request_ready (aw_request_ready),
      .request       (aw_request)
  );

  ikr_host_decode u_ar_decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .mmio_base     (a_mmio_base),
      .mmio_limit    (a_mmio_limit),
      .config_base   (host_control.config_base[AddrWidth-1:ConfigWindowBits]),
      .port_available(a_port_available),
      .ax_room       (1'b1),
      .ax_valid      (axi_req.ar_valid),
      .ax_ready      (ar_ready),
      .ax            (ar),
      .request_valid (ar_request_valid),
      .request_ready (ar_request_ready),
      .request       (ar_request)
  );

  // ---------------------------------------------------------------------------
  // Write path
  // ---------------------------------------------------------------------------
  logic [AxiIdWidth-1:0] write_lookup_id;
  logic [TicketWidth-1:0] write_lookup_issued;
  logic write_lookup_busy;
  ikr_host_target_e write_lookup_target;
  logic write_issue_valid;
  ikr_host_target_e write_issue_target;
  logic [ResponseSources-1:0][AxiIdWidth-1:0] b_head_id;
  logic [ResponseSources-1:0][TicketWidth-1:0] b_head_served;
  logic b_serve_valid;
  logic [AxiIdWidth-1:0] b_serve_id;
  logic b_done_valid;
  ikr_host_target_e b_done_target;
  logic b_done_config;
  logic b_done_owned;
  logic b_done_port;
  logic b_valid;
  logic [AxiIdWidth-1:0] b_id;
  logic [1:0] b_resp;

  logic write_valid;
  logic write_ready;
  ikr_host_write_t write;

  logic ring_write_enable;
  logic [RingIndexWidth-1:0] ring_write_address;
  logic [BeatWidth-1:0] ring_write_data;
  logic [RingPointerWidth-1:0] ring_free_pointer;
  logic [PortCount-1:0] split_header_valid;
  logic [PortCount-1:0] split_header_ready;
  ikr_tlp_hdr_t split_header;
  logic job_valid;
  logic job_ready;
  ikr_host_job_t job;
  logic [PortCount-1:0] cfg_write_valid;
  logic [PortCount-1:0] cfg_write_ready;
  ikr_host_cfg_write_t cfg_write;
  logic local_b_valid;
  logic local_b_ready;
  ikr_host_local_b_t local_b;
  logic [PortCount-1:0] posted_b_valid;
  logic [PortCount-1:0] posted_b_ready;
  ikr_host_b_t posted_b;
  logic [PortCount-1:0] cfg_b_valid;
  logic [PortCount-1:0] cfg_b_ready;
  ikr_host_b_t [PortCount-1:0] cfg_b;

  ikr_host_id_table #(
      .HeadCount(ResponseSources)
  ) u_write_ids (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_id    (write_lookup_id),
      .lookup_issued(write_lookup_issued),
      .lookup_busy  (write_lookup_busy),
      .lookup_target(write_lookup_target),
      .issue_valid  (write_issue_valid),
      .issue_id     (write_lookup_id),
      .issue_target (write_issue_target),
      .serve_valid  (b_serve_valid),
      .serve_id     (b_serve_id),
      .head_id      (b_head_id),
      .head_served  (b_head_served)
  );

  ikr_host_write_admit #(
      .Cfg(Cfg)
  ) u_write_admit (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_available(a_port_available),
      .aw_accepted   (aw_accepted),
      .aw_room       (aw_room),
      .request_valid (aw_request_valid),
      .request_ready (aw_request_ready),
      .request       (aw_request),
      .lookup_id     (write_lookup_id),
      .lookup_issued (write_lookup_issued),
      .lookup_busy   (write_lookup_busy),
      .lookup_target (write_lookup_target),
      .issue_valid   (write_issue_valid),
      .issue_target  (write_issue_target),
      .b_done_valid  (b_done_valid),
      .b_done_target (b_done_target),
      .b_done_config (b_done_config),
      .b_done_owned  (b_done_owned),
      .b_done_port   (b_done_port),
      .write_valid   (write_valid),
      .write_ready   (write_ready),
      .write         (write)
  );

  ikr_host_write_split u_write_split (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_control      (a_port_control),
      .write_valid       (write_valid),
      .write_ready       (write_ready),
      .write             (write),
      .w_valid           (axi_req.w_valid),
      .w_ready           (w_ready),
      .w_data            (axi_req.w.data),
      .w_strb            (axi_req.w.strb),
      .w_last            (axi_req.w.last),
      .ring_write_enable (ring_write_enable),
      .ring_write_address(ring_write_address),
      .ring_write_data   (ring_write_data),
      .ring_free_pointer (ring_free_pointer),
      .header_valid      (split_header_valid),
      .header_ready      (split_header_ready),
      .header            (split_header),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .cfg_write_valid   (cfg_write_valid),
      .cfg_write_ready   (cfg_write_ready),
      .cfg_write         (cfg_write),
      .local_b_valid     (local_b_valid),
      .local_b_ready     (local_b_ready),
      .local_b           (local_b)
  );

  ikr_host_payload u_payload (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_contained    (a_port_contained),
      .port_in_reset     (a_port_in_reset),
      .header_valid      (split_header_valid),
      .header_ready      (split_header_ready),
      .header            (split_header),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .ring_write_enable (ring_write_enable),
      .ring_write_address(ring_write_address),
      .ring_write_data   (ring_write_data),
      .ring_free_pointer (ring_free_pointer),
      .host_p_hdr_valid  (a_host_p_hdr_valid),
      .host_p_hdr_ready  (a_host_p_hdr_ready),
      .host_p_hdr        (a_host_p_hdr),
      .host_p_beat_valid (a_host_p_beat_valid),
      .host_p_beat_ready (a_host_p_beat_ready),
      .host_p_beat       (a_host_p_beat),
      .posted_b_valid    (posted_b_valid),
      .posted_b_ready    (posted_b_ready),
      .posted_b          (posted_b)
  );

  ikr_host_b_order #(
      .Cfg(Cfg)
  ) u_b_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .posted_valid (posted_b_valid),
      .posted_ready (posted_b_ready),
      .posted       ({PortCount{posted_b}}),
      .config_valid (cfg_b_valid),
      .config_ready (cfg_b_ready),
      .config_b     (cfg_b),
      .local_valid  (local_b_valid),
      .local_ready  (local_b_ready),
      .local_b      (local_b),
      .head_id      (b_head_id),
      .head_served  (b_head_served),
      .serve_valid  (b_serve_valid),
      .serve_id     (b_serve_id),
      .b_done_valid (b_done_valid),
      .b_done_target(b_done_target),
      .b_done_config(b_done_config),
      .b_done_owned (b_done_owned),
      .b_done_port  (b_done_port),
      .b_valid      (b_valid),
      .b_ready      (axi_req.b_ready),
      .b_id         (b_id),
      .b_resp       (b_resp)
  );

  // ---------------------------------------------------------------------------
  // Read path
  // ---------------------------------------------------------------------------
  logic [AxiIdWidth-1:0] read_lookup_id;
  logic read_lookup_busy;
  ikr_host_target_e read_lookup_target;
  logic read_issue_valid;
  ikr_host_target_e read_issue_target;
  logic read_serve_valid;
  logic [PortCount-1:0] read_done;
  logic [PortCount-1:0] read_done_error_only;
  logic [PortCount-1:0][AxiLenWidth:0] read_done_beats;
  logic [PortCount-1:0] read_valid;
  logic [PortCount-1:0] read_ready;
  ikr_host_read_t read;
  logic local_read_valid;
  logic local_read_ready;
  ikr_host_local_read_t local_read;
  logic [TicketWidth-1:0] read_issued_unused;
  logic [TicketWidth-1:0] read_served_unused;

  ikr_host_id_table #(
      .HeadCount(1)
  ) u_read_ids (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_id    (read_lookup_id),
      .lookup_issued(read_issued_unused),
      .lookup_busy  (read_lookup_busy),
      .lookup_target(read_lookup_target),
      .issue_valid  (read_issue_valid),
      .issue_id     (read_lookup_id),
      .issue_target (read_issue_target),
      .serve_valid  (read_serve_valid),
      .serve_id     (axi_resp.r.id),
      .head_id      ('0),
      .head_served  (read_served_unused)
  );

  ikr_host_read_admit #(
      .Cfg(Cfg)
  ) u_read_admit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .admission_timeout     (host_control.admission_timeout),
      .port_available        (a_port_available),
      .request_valid         (ar_request_valid),
      .request_ready         (ar_request_ready),
      .request               (ar_request),
      .lookup_id             (read_lookup_id),
      .lookup_busy           (read_lookup_busy),
      .lookup_target         (read_lookup_target),
      .issue_valid           (read_issue_valid),
      .issue_target          (read_issue_target),
      .read_done             (read_done),
      .read_done_error_only  (read_done_error_only),
      .read_done_beats       (read_done_beats),
      .read_valid            (read_valid),
      .read_ready            (read_ready),
      .read                  (read),
      .local_valid           (local_read_valid),
      .local_ready           (local_read_ready),
      .local_read            (local_read),
      .host_admission_timeout(a_host_admission_timeout)
  );

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic [RSources-1:0] source_valid;
  logic [RSources-1:0] source_pop;
  ikr_host_r_t [RSources-1:0] source;
  logic [PortCount-1:0] issue_busy;
  logic [PortCount-1:0] returns_pending;
  logic [PortCount-1:0][BusyWidth-1:0] writes_busy;

  for (genvar port = 0; port < PortCount; port++) begin : g_port
    logic order_valid;
    logic order_ready;
    ikr_host_return_order_t order;
    logic granted_valid;
    logic [ChunkCountWidth-1:0] granted_beats;

    ikr_host_issue #(
        .Cfg(Cfg)
    ) u_issue (
        .clk              (clk),
        .rst_n            (rst_n),
        .requester_id     (a_port_control[port].requester_id),
        .max_read_request (a_port_control[port].max_read_request),
        .port_contained   (a_port_contained[port]),
        .port_in_reset    (a_port_in_reset[port]),
        .read_valid       (read_valid[port]),
        .read_ready       (read_ready[port]),
        .read             (read),
        .cfg_write_valid  (cfg_write_valid[port]),
        .cfg_write_ready  (cfg_write_ready[port]),
        .cfg_write        (cfg_write),
        .tag_request_valid(a_tag_request_valid[port]),
        .tag_request_ready(a_tag_request_ready[port]),
        .tag_request      (a_tag_request[port]),
        .tag_grant        (a_tag_grant[port]),
        .host_np_valid    (a_host_np_valid[port]),
        .host_np_ready    (a_host_np_ready[port]),
        .host_np_hdr      (a_host_np_hdr[port]),
        .host_np_data     (a_host_np_data[port]),
        .order_valid      (order_valid),
        .order_ready      (order_ready),
        .order            (order),
        .granted_valid    (granted_valid),
        .granted_beats    (granted_beats),
        .busy             (issue_busy[port])
    );

    ikr_host_rebuild #(
        .Cfg(Cfg)
    ) u_rebuild (
        .clk                 (clk),
        .rst_n               (rst_n),
        .port_in_reset       (a_port_in_reset[port]),
        .order_valid         (order_valid),
        .order_ready         (order_ready),
        .order               (order),
        .granted_valid       (granted_valid),
        .granted_beats       (granted_beats),
        .host_return_valid   (a_host_return_valid[port]),
        .host_return_ready   (a_host_return_ready[port]),
        .host_return         (a_host_return[port]),
        .cfg_b_valid         (cfg_b_valid[port]),
        .cfg_b_ready         (cfg_b_ready[port]),
        .cfg_b               (cfg_b[port]),
        .r_valid             (source_valid[port]),
        .r_ready             (source_pop[port]),
        .r                   (source[port]),
        .read_done           (read_done[port]),
        .read_done_error_only(read_done_error_only[port]),
        .read_done_beats     (read_done_beats[port]),
        .returns_pending     (returns_pending[port])
    );

    // Writes admitted to the port and not yet finished there
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writes_busy[port] <= '0;
      end else begin
        writes_busy[port] <= writes_busy[port]
            + BusyWidth'(write_issue_valid && write_issue_target == ikr_host_target_e'(port))
            - BusyWidth'(posted_b_valid[port] && posted_b_ready[port])
            - BusyWidth'(cfg_b_valid[port] && cfg_b_ready[port]);
      end
    end

    assign a_host_idle[port] = !issue_busy[port] && !returns_pending[port] && writes_busy[port] == '0;
  end

  // ---------------------------------------------------------------------------
  // Reads answered by the bridge
  // ---------------------------------------------------------------------------
  logic local_head_valid;
  logic local_head_pop;
  ikr_host_local_read_t local_head;
  logic [AxiLenWidth-1:0] local_beat;
  logic local_output_ready;
  logic local_emit;
  logic local_last;
  logic [$clog2(LocalRequests+1)-1:0] local_read_count_unused;
  logic [$clog2(LocalOutputDepth+1)-1:0] local_output_count_unused;

  typedef struct packed {
    logic        owned;
    logic        port;
    ikr_host_r_t beat;
  } local_beat_t;

  local_beat_t local_output;

  ikr_fifo #(
      .item_t(ikr_host_local_read_t),
      .Depth (LocalRequests)
  ) u_local_reads (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(local_read_valid),
      .push_ready(local_read_ready),
      .push_item (local_read),
      .pop_valid (local_head_valid),
      .pop_ready (local_head_pop),
      .pop_item  (local_head),
      .count     (local_read_count_unused)
  );

  assign local_emit = local_head_valid && local_output_ready;
  assign local_last = local_beat == local_head.len;
  assign local_head_pop = local_emit && local_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_beat <= '0;
    end else if (local_emit) begin
      local_beat <= local_last ? '0 : local_beat + 1'b1;
    end
  end

  ikr_fifo #(
      .item_t(local_beat_t),
      .Depth (LocalOutputDepth)
  ) u_local_output (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(local_emit),
      .push_ready(local_output_ready),
      .push_item(
      '{
          owned: local_head.owned,
          port: local_head.port,
          beat: '{id: local_head.id, data: '0, resp: local_head.resp, last: local_last}
      }
      ),
      .pop_valid(source_valid[LocalRSource]),
      .pop_ready(source_pop[LocalRSource]),
      .pop_item(local_output),
      .count(local_output_count_unused)
  );

  assign source[LocalRSource] = local_output.beat;

  // ---------------------------------------------------------------------------
  // R merge, beat by beat in turn per port
  // ---------------------------------------------------------------------------
  // The turns go to port 0, port 1 and unowned answers (DECERR, unsupported forms). An SLVERR
  // the bridge gives for a port's request takes that port's turn, alternating with the port's
  // own beats, so a contained port's flush and its new SLVERRs never squeeze the other port.
  localparam int unsigned TurnMembers = 2;  // the port's own beats, then the bridge's answers
  localparam int unsigned LocalMember = 1;

  logic r_load;
  logic r_valid;
  ikr_host_r_t r_beat;
  logic [RSources-1:0] owner_valid;
  logic [PortCount-1:0] local_owner;
  logic [PortCount-1:0] local_picked;
  logic chosen_valid;
  logic [RSourceWidth-1:0] chosen_owner;
  logic [RSourceWidth-1:0] chosen;

  assign r_load = !r_valid || axi_req.r_ready;

  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      local_owner[port] = answer_takes_turn(source_valid[LocalRSource], local_output.owned,
                                            local_output.port, port);
      owner_valid[port] = source_valid[port] || local_owner[port];
    end
    owner_valid[LocalRSource] = source_valid[LocalRSource] && !local_output.owned;
  end

  ikr_round_robin_pick #(
      .Count(RSources)
  ) u_owner_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  (owner_valid),
      .advance   (r_load && chosen_valid),
      .pick_valid(chosen_valid),
      .pick      (chosen_owner)
  );

  // Source within the owner's turn, which passes only when both contend
  for (genvar port = 0; port < PortCount; port++) begin : g_turn
    logic member_valid_unused;
    logic member_advance;
    logic member;

    assign member_advance = r_load && chosen_valid && chosen_owner == RSourceWidth'(port)
        && local_owner[port] && source_valid[port];

    ikr_round_robin_pick #(
        .Count(TurnMembers)
    ) u_member_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .eligible  ({local_owner[port], source_valid[port]}),
        .advance   (member_advance),
        .pick_valid(member_valid_unused),
        .pick      (member)
    );

    assign local_picked[port] = (member == 1'(LocalMember));
  end

  always_comb begin
    chosen = chosen_owner;
    for (int port = 0; port < PortCount; port++) begin
      if (chosen_owner == RSourceWidth'(port) && local_picked[port]) begin
        chosen = RSourceWidth'(LocalRSource);
      end
    end

    source_pop = '0;
    if (r_load && chosen_valid) begin
      source_pop[chosen] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else if (r_load) begin
      r_valid <= chosen_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_load && chosen_valid) begin
      r_beat <= source[chosen];
    end
  end

  assign read_serve_valid = r_valid && axi_req.r_ready && r_beat.last;

  // ---------------------------------------------------------------------------
  // AXI responses
  // ---------------------------------------------------------------------------
  always_comb begin
    axi_resp = '0;
    axi_resp.aw_ready = aw_ready;
    axi_resp.w_ready = w_ready;
    axi_resp.ar_ready = ar_ready;
    axi_resp.b_valid = b_valid;
    axi_resp.b.id = b_id;
    axi_resp.b.resp = b_resp;
    axi_resp.r_valid = r_valid;
    axi_resp.r.id = r_beat.id;
    axi_resp.r.data = r_beat.data;
    axi_resp.r.resp = r_beat.resp;
    axi_resp.r.last = r_beat.last;
  end

`ifndef SYNTHESIS
  // AXI handshakes
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_resp.r_valid && !axi_req.r_ready |=> axi_resp.r_valid && $stable(
      axi_resp.r
  ));
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_resp.b_valid && !axi_req.b_ready |=> axi_resp.b_valid && $stable(
      axi_resp.b
  ));

  // Per-ID order across targets
  for (genvar port = 0; port < PortCount; port++) begin : g_check
    idle_means_nothing_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        a_host_idle[port] |-> !a_tag_request_valid[port] && !a_host_np_valid[port]
        && !a_host_p_hdr_valid[port] && !a_host_p_beat_valid[port]);
    writes_busy_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        writes_busy[port] <= BusyWidth'(Cfg.host_writes_per_port));
  end
  read_same_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue_valid && read_lookup_busy |-> read_lookup_target == read_issue_target);
  write_same_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_issue_valid && write_lookup_busy |-> write_lookup_target == write_issue_target);
`endif

endmodule
