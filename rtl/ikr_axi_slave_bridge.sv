// Host AXI4 slave shared by both ports and their links.
// AW and AR are decoded to one of four link targets (link A and link B of each port) through their
// MMIO windows and the two configuration windows, or to the bridge's own error responder, and
// admitted once their ID is not outstanding at another target. Writes are split into MWr TLPs from
// the strobes, or become CfgWr; reads become MRds of at most the maximum read request size. R data
// is rebuilt per link in issue order and merged beat by beat in turns per port, a bifurcated port's
// turn split between its links; B leaves in per-ID order, merged in turn by port like R.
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

  localparam int unsigned BusyWidth = $clog2(Cfg.host_writes_per_port + 1);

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
      .clk            (clk),
      .rst_n          (rst_n),
      .mmio_base      (host_control.mmio_base),
      .mmio_limit     (host_control.mmio_limit),
      .config_base    (host_control.config_base[AddrWidth-1:ConfigWindowBits]),
      .config_b_base  (host_control.config_b_base[AddrWidth-1:ConfigWindowBits]),
      .config_b_enable(host_control.config_b_base[ConfigEnableBit]),
      .port_mode      (port_mode),
      .port_available (port_available),
      .ax_room        (aw_room),
      .ax_valid       (axi_req.aw_valid),
      .ax_ready       (aw_ready),
      .ax             (aw),
      .request_valid  (aw_request_valid),
      .request_ready  (aw_request_ready),
      .request        (aw_request)
  );

  ikr_host_decode u_ar_decode (
      .clk            (clk),
      .rst_n          (rst_n),
      .mmio_base      (host_control.mmio_base),
      .mmio_limit     (host_control.mmio_limit),
      .config_base    (host_control.config_base[AddrWidth-1:ConfigWindowBits]),
      .config_b_base  (host_control.config_b_base[AddrWidth-1:ConfigWindowBits]),
      .config_b_enable(host_control.config_b_base[ConfigEnableBit]),
      .port_mode      (port_mode),
      .port_available (port_available),
      .ax_room        (1'b1),
      .ax_valid       (axi_req.ar_valid),
      .ax_ready       (ar_ready),
      .ax             (ar),
      .request_valid  (ar_request_valid),
      .request_ready  (ar_request_ready),
      .request        (ar_request)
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
  logic b_done_link;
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
  logic [LinkTargetCount-1:0] split_header_valid;
  logic [LinkTargetCount-1:0] split_header_ready;
  ikr_tlp_hdr_t split_header;
  logic job_valid;
  logic job_ready;
  ikr_host_job_t job;
  logic [LinkTargetCount-1:0] cfg_write_valid;
  logic [LinkTargetCount-1:0] cfg_write_ready;
  ikr_host_cfg_write_t cfg_write;
  logic local_b_valid;
  logic local_b_ready;
  ikr_host_local_b_t local_b;
  logic [LinkTargetCount-1:0] posted_b_valid;
  logic [LinkTargetCount-1:0] posted_b_ready;
  ikr_host_b_t posted_b;
  logic [LinkTargetCount-1:0] cfg_b_valid;
  logic [LinkTargetCount-1:0] cfg_b_ready;
  ikr_host_b_t [LinkTargetCount-1:0] cfg_b;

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
      .port_mode     (port_mode),
      .port_available(port_available),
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
      .b_done_link   (b_done_link),
      .write_valid   (write_valid),
      .write_ready   (write_ready),
      .write         (write)
  );

  ikr_host_write_split u_write_split (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_control      (port_control),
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
      .port_contained    (port_contained),
      .port_in_reset     (port_in_reset),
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
      .host_p_hdr_valid  (host_p_hdr_valid),
      .host_p_hdr_ready  (host_p_hdr_ready),
      .host_p_hdr        (host_p_hdr),
      .host_p_beat_valid (host_p_beat_valid),
      .host_p_beat_ready (host_p_beat_ready),
      .host_p_beat       (host_p_beat),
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
      .posted       ({LinkTargetCount{posted_b}}),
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
      .b_done_link  (b_done_link),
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
  logic [LinkTargetCount-1:0] read_done;
  logic [LinkTargetCount-1:0] read_done_error_only;
  logic [LinkTargetCount-1:0][AxiLenWidth:0] read_done_beats;
  logic [LinkTargetCount-1:0] read_valid;
  logic [LinkTargetCount-1:0] read_ready;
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
      .port_mode             (port_mode),
      .port_available        (port_available),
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
      .host_admission_timeout(host_admission_timeout)
  );

  // ---------------------------------------------------------------------------
  // Links
  // ---------------------------------------------------------------------------
  logic [LinkTargetCount-1:0] source_valid;
  logic [LinkTargetCount-1:0] source_pop;
  ikr_host_r_t [LinkTargetCount-1:0] source;
  logic [LinkTargetCount-1:0] issue_busy;
  logic [LinkTargetCount-1:0] returns_pending;
  logic [LinkTargetCount-1:0][BusyWidth-1:0] writes_busy;

  for (genvar link = 0; link < LinkTargetCount; link++) begin : g_link
    // Link B's queues are sized for the half a bifurcated port gives it
    localparam ikr_cfg_t LinkCfg = (link % LinkCount == LinkA) ? Cfg : ikr_x4_cfg(Cfg);

    logic order_valid;
    logic order_ready;
    ikr_host_return_order_t order;
    logic granted_valid;
    logic [ChunkCountWidth-1:0] granted_beats;

    ikr_host_issue #(
        .Cfg(LinkCfg)
    ) u_issue (
        .clk              (clk),
        .rst_n            (rst_n),
        .requester_id     (port_control[link].requester_id),
        .max_read_request (port_control[link].max_read_request),
        .port_contained   (port_contained[link]),
        .port_in_reset    (port_in_reset[link]),
        .read_valid       (read_valid[link]),
        .read_ready       (read_ready[link]),
        .read             (read),
        .cfg_write_valid  (cfg_write_valid[link]),
        .cfg_write_ready  (cfg_write_ready[link]),
        .cfg_write        (cfg_write),
        .tag_request_valid(tag_request_valid[link]),
        .tag_request_ready(tag_request_ready[link]),
        .tag_request      (tag_request[link]),
        .tag_grant        (tag_grant[link]),
        .host_np_valid    (host_np_valid[link]),
        .host_np_ready    (host_np_ready[link]),
        .host_np_hdr      (host_np_hdr[link]),
        .host_np_data     (host_np_data[link]),
        .order_valid      (order_valid),
        .order_ready      (order_ready),
        .order            (order),
        .granted_valid    (granted_valid),
        .granted_beats    (granted_beats),
        .busy             (issue_busy[link])
    );

    ikr_host_rebuild #(
        .Cfg(LinkCfg)
    ) u_rebuild (
        .clk                 (clk),
        .rst_n               (rst_n),
        .port_in_reset       (port_in_reset[link]),
        .order_valid         (order_valid),
        .order_ready         (order_ready),
        .order               (order),
        .granted_valid       (granted_valid),
        .granted_beats       (granted_beats),
        .host_return_valid   (host_return_valid[link]),
        .host_return_ready   (host_return_ready[link]),
        .host_return         (host_return[link]),
        .cfg_b_valid         (cfg_b_valid[link]),
        .cfg_b_ready         (cfg_b_ready[link]),
        .cfg_b               (cfg_b[link]),
        .r_valid             (source_valid[link]),
        .r_ready             (source_pop[link]),
        .r                   (source[link]),
        .read_done           (read_done[link]),
        .read_done_error_only(read_done_error_only[link]),
        .read_done_beats     (read_done_beats[link]),
        .returns_pending     (returns_pending[link])
    );

    // Writes admitted to the link and not yet finished there
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writes_busy[link] <= '0;
      end else begin
        writes_busy[link] <= writes_busy[link]
            + BusyWidth'(write_issue_valid && write_issue_target == ikr_host_target_e'(link))
            - BusyWidth'(posted_b_valid[link] && posted_b_ready[link])
            - BusyWidth'(cfg_b_valid[link] && cfg_b_ready[link]);
      end
    end

    assign host_idle[link] = !issue_busy[link] && !returns_pending[link] && writes_busy[link] == '0;
  end

  // ---------------------------------------------------------------------------
  // R
  // ---------------------------------------------------------------------------
  logic r_valid;
  ikr_host_r_t r_beat;

  ikr_host_r_merge u_r_merge (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_valid      (source_valid),
      .link_ready      (source_pop),
      .link_beat       (source),
      .local_read_valid(local_read_valid),
      .local_read_ready(local_read_ready),
      .local_read      (local_read),
      .r_valid         (r_valid),
      .r_ready         (axi_req.r_ready),
      .r               (r_beat)
  );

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

  for (genvar link = 0; link < LinkTargetCount; link++) begin : g_check
    idle_means_nothing_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_idle[link] |-> !tag_request_valid[link] && !host_np_valid[link]
        && !host_p_hdr_valid[link] && !host_p_beat_valid[link]);
    writes_busy_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        writes_busy[link] <= BusyWidth'(Cfg.host_writes_per_port));
  end

  // An unbifurcated port's link B is never sent a request
  for (genvar port = 0; port < PortCount; port++) begin : g_mode_check
    unbifurcated_link_b_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) port_mode[port] == ModeX8 && $stable(
        port_mode[port]
    ) |-> !read_valid[LinkCount*port+LinkB] && !cfg_write_valid[LinkCount*port+LinkB] &&
        !split_header_valid[LinkCount*port+LinkB]);
  end

  // Per-ID order across targets
  read_same_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue_valid && read_lookup_busy |-> read_lookup_target == read_issue_target);
  write_same_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_issue_valid && write_lookup_busy |-> write_lookup_target == write_issue_target);
`endif

endmodule
