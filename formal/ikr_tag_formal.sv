// Proof harness of the tag tracker with eight tags
module ikr_tag_formal
  import ikr_pkg::*;
#(
    parameter int unsigned TagCount = 8,
    parameter int unsigned BufferBytes = 1024
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic tick_us,
    input logic contained,
    input logic tag_request_valid,
    input ikr_tag_request_t tag_request,
    input logic cpl_hdr_valid,
    input ikr_tlp_hdr_t cpl_hdr,
    input ikr_stamp_t cpl_stamp,
    input logic cpl_beat_valid,
    input ikr_wide_beat_t cpl_beat,
    input logic [StampWidth-1:0] b_count_total,
    input logic [BucketCount-1:0][StampWidth-1:0] b_count_bucket,
    input logic host_return_ready
);

  function automatic ikr_cfg_t small_cfg();
    ikr_cfg_t cfg;
    cfg = IkrDefaultCfg;
    cfg.tag_count = TagCount;
    cfg.cpl_buffer_bytes = BufferBytes;
    return cfg;
  endfunction

  localparam ikr_cfg_t Cfg = small_cfg();

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // At full size every 8-bit tag names a table entry, so partner tags stay below the small count
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (cpl_hdr.tag < TagWidth'(TagCount));
  end

  logic tag_request_ready;
  logic [TagWidth-1:0] tag_grant;
  logic cpl_hdr_ready;
  logic cpl_beat_ready;
  logic host_return_valid;
  ikr_host_return_t host_return;
  logic idle;
  ikr_error_report_t report;

  ikr_tag_tracker #(
      .Cfg(Cfg)
  ) u_tag_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .control          (control),
      .tick_us          (tick_us),
      .contained        (contained),
      .tag_request_valid(tag_request_valid),
      .tag_request_ready(tag_request_ready),
      .tag_request      (tag_request),
      .tag_grant        (tag_grant),
      .cpl_hdr_valid    (cpl_hdr_valid),
      .cpl_hdr_ready    (cpl_hdr_ready),
      .cpl_hdr          (cpl_hdr),
      .cpl_stamp        (cpl_stamp),
      .cpl_beat_valid   (cpl_beat_valid),
      .cpl_beat_ready   (cpl_beat_ready),
      .cpl_beat         (cpl_beat),
      .b_count_total    (b_count_total),
      .b_count_bucket   (b_count_bucket),
      .host_return_valid(host_return_valid),
      .host_return_ready(host_return_ready),
      .host_return      (host_return),
      .idle             (idle),
      .report           (report)
  );

endmodule
