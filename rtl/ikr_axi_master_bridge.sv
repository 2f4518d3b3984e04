// DMA AXI4 master of one port: inbound posted writes on AW and W, inbound reads on AR, and
// completion assembly from R into the transmit completion queue. Writes and reads each use one AXI
// ID, so responses return in issue order, and the B counts let later reads and completions wait
// for the writes ahead of them.
module ikr_axi_master_bridge
  import ikr_pkg::*;
  import ikr_order_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter type axi_req_t = ikr_axi_req_t,
    parameter type axi_resp_t = ikr_axi_resp_t
) (
    input logic clk,
    input logic rst_n,
    // Only the windows, the fence mode, the payload size and the own ID are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ikr_port_control_t control,
    /* verilator lint_on UNUSEDSIGNAL */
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


  // ---------------------------------------------------------------------------
  // Posted writes
  // ---------------------------------------------------------------------------
  logic aw_valid;
  ikr_axi_ax_t aw;
  logic w_valid;
  ikr_axi_w_t w;
  logic b_ready;
  logic write_idle;

  ikr_dma_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .msi_base        (control.msi_base),
      .msi_limit       (control.msi_limit),
      .write_fence     (control.write_fence),
      .dma_p_hdr_valid (dma_p_hdr_valid),
      .dma_p_hdr_ready (dma_p_hdr_ready),
      .dma_p_hdr       (dma_p_hdr),
      .dma_p_beat_valid(dma_p_beat_valid),
      .dma_p_beat_ready(dma_p_beat_ready),
      .dma_p_beat      (dma_p_beat),
      .aw_valid        (aw_valid),
      .aw_ready        (axi_resp.aw_ready),
      .aw              (aw),
      .w_valid         (w_valid),
      .w_ready         (axi_resp.w_ready),
      .w               (w),
      .b_valid         (axi_resp.b_valid),
      .b_ready         (b_ready),
      .b               (axi_resp.b),
      .b_count_total   (b_count_total),
      .b_count_bucket  (b_count_bucket),
      .idle            (write_idle)
  );

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  logic ar_valid;
  ikr_axi_ax_t ar;
  logic read_valid;
  logic read_ready;
  ikr_dma_read_t read;
  logic read_done;
  logic read_idle;
  logic r_ready;
  logic completion_idle;

  ikr_dma_read #(
      .Cfg(Cfg)
  ) u_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .max_payload      (control.max_payload),
      .contained        (contained),
      .dma_np_valid     (dma_np_valid),
      .dma_np_ready     (dma_np_ready),
      .dma_np_hdr       (dma_np_hdr),
      .dma_np_stamp     (dma_np_stamp),
      .b_count_total    (b_count_total),
      .b_count_bucket   (b_count_bucket),
      .cpl_reserve_valid(cpl_reserve_valid),
      .cpl_reserve_ready(cpl_reserve_ready),
      .cpl_reserve_beats(cpl_reserve_beats),
      .ar_valid         (ar_valid),
      .ar_ready         (axi_resp.ar_ready),
      .ar               (ar),
      .read_valid       (read_valid),
      .read_ready       (read_ready),
      .read             (read),
      .read_done        (read_done),
      .idle             (read_idle)
  );

  ikr_dma_completion #(
      .Cfg(Cfg)
  ) u_completion (
      .clk           (clk),
      .rst_n         (rst_n),
      .completer_id  (control.requester_id),
      .read_valid    (read_valid),
      .read_ready    (read_ready),
      .read          (read),
      .read_done     (read_done),
      .r_valid       (axi_resp.r_valid),
      .r_ready       (r_ready),
      .r             (axi_resp.r),
      .cpl_hdr_valid (cpl_hdr_valid),
      .cpl_hdr_ready (cpl_hdr_ready),
      .cpl_hdr       (cpl_hdr),
      .cpl_beat_valid(cpl_beat_valid),
      .cpl_beat_ready(cpl_beat_ready),
      .cpl_beat      (cpl_beat),
      .idle          (completion_idle)
  );

  // ---------------------------------------------------------------------------
  // AXI request
  // ---------------------------------------------------------------------------
  always_comb begin
    axi_req = '0;
    axi_req.aw = aw;
    axi_req.aw_valid = aw_valid;
    axi_req.w = w;
    axi_req.w_valid = w_valid;
    axi_req.b_ready = b_ready;
    axi_req.ar = ar;
    axi_req.ar_valid = ar_valid;
    axi_req.r_ready = r_ready;
  end

  // Registered so the quiesce logic sees a clean level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= write_idle && read_idle && completion_idle;
    end
  end

`ifndef SYNTHESIS
  no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axi_req.aw_valid && !axi_req.w_valid
      && !axi_req.ar_valid && !axi_req.b_ready && !axi_req.r_ready);
  r_only_for_issued_reads :
  assert property (@(posedge clk) disable iff (!rst_n) axi_resp.r_valid |-> !read_idle);
`endif

endmodule
