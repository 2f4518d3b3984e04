// Proof harness of the transmit queues and arbiter with two headers a class
module ikr_tx_order_formal
  import ikr_pkg::*;
#(
    parameter int unsigned Headers = 2
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic tlp_enable,
    input logic contained,
    input logic host_p_hdr_valid,
    input ikr_tlp_hdr_t host_p_hdr,
    input logic host_p_beat_valid,
    input ikr_beat_t host_p_beat,
    input logic host_np_valid,
    input ikr_tlp_hdr_t host_np_hdr,
    input logic [31:0] host_np_data,
    input logic cpl_reserve_valid,
    input logic [$clog2(MaxPayloadBytes/BeatBytes):0] cpl_reserve_beats,
    input logic cpl_hdr_valid,
    input ikr_tlp_hdr_t cpl_hdr,
    input logic cpl_beat_valid,
    input ikr_beat_t cpl_beat,
    input logic ur_valid,
    input ikr_tlp_hdr_t ur_hdr,
    input logic tx_tlp_hdr_ready,
    input logic tx_tlp_beat_ready,
    input ikr_credit_t [2:0] tx_credit_room,
    input logic [2:0] tx_header_infinite,
    input logic [2:0] tx_data_infinite
);

  function automatic ikr_cfg_t small_cfg();
    ikr_cfg_t cfg;
    cfg = IkrDefaultCfg;
    cfg.tx_p_headers = Headers;
    cfg.tx_np_headers = Headers;
    cfg.tx_cpl_headers = Headers;
    cfg.tx_p_payload_bytes = 4 * BeatBytes;
    cfg.tx_cpl_payload_bytes = 4 * BeatBytes;
    return cfg;
  endfunction

  localparam ikr_cfg_t Cfg = small_cfg();

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // A small domain keeps the proof short: one-beat TLPs, and IDs 0, 1, 8 and 9, so that two IDs
  // share a bucket and two do not
  localparam logic [IdWidth-1:0] IdMask = 16'h0009;

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (!tlp_enable || link_up);
    assume ((host_p_hdr.requester_id & ~IdMask) == '0);
    assume ((host_np_hdr.requester_id & ~IdMask) == '0);
    assume ((cpl_hdr.completer_id & ~IdMask) == '0);
    assume ((ur_hdr.completer_id & ~IdMask) == '0);
    assume ((host_p_hdr.length != '0) && (host_p_hdr.length <= LengthWidth'(16)));
    assume (host_np_hdr.length <= LengthWidth'(16));
    assume (cpl_hdr.length <= LengthWidth'(16));
    assume (ur_hdr.length <= LengthWidth'(16));
    assume (cpl_reserve_beats <= 1);
  end

  logic [1:0] posted_dropped_increment;
  logic host_p_hdr_ready;
  logic host_p_beat_ready;
  logic host_np_ready;
  logic cpl_reserve_ready;
  logic cpl_hdr_ready;
  logic cpl_beat_ready;
  logic ur_ready;
  logic tx_tlp_hdr_valid;
  ikr_tlp_hdr_t tx_tlp_hdr;
  logic tx_tlp_beat_valid;
  ikr_beat_t tx_tlp_beat;
  logic tx_consume_valid;
  ikr_class_e tx_consume_class;
  logic [DataCreditWidth-1:0] tx_consume_data;
  logic [2:0] tx_class_waiting;

  ikr_tx_queues #(
      .Cfg(Cfg)
  ) u_tx (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .link_up                 (link_up),
      .tlp_enable              (tlp_enable),
      .contained               (contained),
      .posted_dropped_increment(posted_dropped_increment),
      .host_p_hdr_valid        (host_p_hdr_valid),
      .host_p_hdr_ready        (host_p_hdr_ready),
      .host_p_hdr              (host_p_hdr),
      .host_p_beat_valid       (host_p_beat_valid),
      .host_p_beat_ready       (host_p_beat_ready),
      .host_p_beat             (host_p_beat),
      .host_np_valid           (host_np_valid),
      .host_np_ready           (host_np_ready),
      .host_np_hdr             (host_np_hdr),
      .host_np_data            (host_np_data),
      .cpl_reserve_valid       (cpl_reserve_valid),
      .cpl_reserve_ready       (cpl_reserve_ready),
      .cpl_reserve_beats       (cpl_reserve_beats),
      .cpl_hdr_valid           (cpl_hdr_valid),
      .cpl_hdr_ready           (cpl_hdr_ready),
      .cpl_hdr                 (cpl_hdr),
      .cpl_beat_valid          (cpl_beat_valid),
      .cpl_beat_ready          (cpl_beat_ready),
      .cpl_beat                (cpl_beat),
      .ur_valid                (ur_valid),
      .ur_ready                (ur_ready),
      .ur_hdr                  (ur_hdr),
      .tx_tlp_hdr_valid        (tx_tlp_hdr_valid),
      .tx_tlp_hdr_ready        (tx_tlp_hdr_ready),
      .tx_tlp_hdr              (tx_tlp_hdr),
      .tx_tlp_beat_valid       (tx_tlp_beat_valid),
      .tx_tlp_beat_ready       (tx_tlp_beat_ready),
      .tx_tlp_beat             (tx_tlp_beat),
      .tx_credit_room          (tx_credit_room),
      .tx_header_infinite      (tx_header_infinite),
      .tx_data_infinite        (tx_data_infinite),
      .tx_consume_valid        (tx_consume_valid),
      .tx_consume_class        (tx_consume_class),
      .tx_consume_data         (tx_consume_data),
      .tx_class_waiting        (tx_class_waiting)
  );

endmodule
