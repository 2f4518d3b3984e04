// Proof harness of the receive credits: checker, ordering queues and credit manager at small sizes
module ikr_credit_formal
  import ikr_pkg::*;
#(
    parameter int unsigned PostedHeaders = 2,
    parameter int unsigned NonPostedHeaders = 2,
    // Check the delivery counts instead of the credit places
    parameter bit Delivery = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic contained,
    input logic link_up,
    input logic tlp_enable,

    // partner side
    input logic tlp_hdr_valid,
    input logic [HeaderWidth-1:0] tlp_hdr,
    input logic tlp_beat_valid,
    input ikr_wide_beat_t tlp_beat,
    input logic partner_credit_valid,
    input ikr_credit_t partner_posted,
    input ikr_credit_t partner_non_posted,
    input ikr_credit_t partner_completion,
    input logic flit_valid,
    input logic flit_half,
    input logic flit_good,
    input ikr_link_control_t flit_control,
    input logic update_sent,

    // SoC and tracker side
    input logic cpl_hdr_ready,
    input logic cpl_beat_ready,
    // receive checker outputs taken freely, delivery task only
    input logic delivery_p_hdr_ready,
    input logic delivery_p_beat_ready,
    input logic delivery_np_ready,
    input logic delivery_ur_ready,
    input logic dma_p_hdr_ready,
    input logic dma_p_beat_ready,
    input logic dma_np_ready,
    input logic tx_tlp_hdr_ready,
    input logic tx_tlp_beat_ready
);

  // Four payload slots, ten data credits
  function automatic ikr_cfg_t small_cfg();
    ikr_cfg_t cfg;
    cfg = IkrDefaultCfg;
    cfg.rx_p_headers = PostedHeaders;
    cfg.rx_np_headers = NonPostedHeaders;
    cfg.rx_p_payload_bytes = 4 * BeatBytes;
    cfg.tx_p_headers = 2;
    cfg.tx_np_headers = 2;
    cfg.tx_cpl_headers = 2;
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

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (!tlp_enable || link_up);
  end

  // Receive checker
  logic tlp_hdr_ready;
  logic tlp_beat_ready;
  logic rx_p_hdr_valid;
  logic rx_p_hdr_ready;
  ikr_tlp_hdr_t rx_p_hdr;
  logic rx_p_beat_valid;
  logic rx_p_beat_ready;
  ikr_wide_beat_t rx_p_beat;
  logic rx_np_valid;
  logic rx_np_ready;
  ikr_tlp_hdr_t rx_np_hdr;
  ikr_stamp_t rx_np_stamp;
  logic cpl_hdr_valid;
  ikr_tlp_hdr_t cpl_hdr;
  ikr_stamp_t cpl_stamp;
  logic cpl_beat_valid;
  ikr_wide_beat_t cpl_beat;
  logic ur_valid;
  logic ur_ready;
  ikr_tlp_hdr_t ur_hdr;
  logic rx_consume_valid;
  ikr_class_e rx_consume_class;
  logic [DataCreditWidth-1:0] rx_consume_data;
  logic [HeaderWidth-1:0] rx_consume_hdr;
  logic rx_drop_valid;
  ikr_class_e rx_drop_class;
  logic [DataCreditWidth-1:0] rx_drop_data;
  ikr_error_report_t checker_report;

  ikr_rx_checker #(
      .Cfg(Cfg)
  ) u_rx_checker (
      .clk             (clk),
      .rst_n           (rst_n),
      .control         (control),
      .contained       (contained),
      .tlp_hdr_valid   (tlp_hdr_valid),
      .tlp_hdr_ready   (tlp_hdr_ready),
      .tlp_hdr         (tlp_hdr),
      .tlp_beat_valid  (tlp_beat_valid),
      .tlp_beat_ready  (tlp_beat_ready),
      .tlp_beat        (tlp_beat),
      .rx_p_hdr_valid  (rx_p_hdr_valid),
      .rx_p_hdr_ready  (rx_p_hdr_ready),
      .rx_p_hdr        (rx_p_hdr),
      .rx_p_beat_valid (rx_p_beat_valid),
      .rx_p_beat_ready (rx_p_beat_ready),
      .rx_p_beat       (rx_p_beat),
      .rx_np_valid     (rx_np_valid),
      .rx_np_ready     (rx_np_ready),
      .rx_np_hdr       (rx_np_hdr),
      .rx_np_stamp     (rx_np_stamp),
      .cpl_hdr_valid   (cpl_hdr_valid),
      .cpl_hdr_ready   (cpl_hdr_ready),
      .cpl_hdr         (cpl_hdr),
      .cpl_stamp       (cpl_stamp),
      .cpl_beat_valid  (cpl_beat_valid),
      .cpl_beat_ready  (cpl_beat_ready),
      .cpl_beat        (cpl_beat),
      .ur_valid        (ur_valid),
      .ur_ready        (ur_ready),
      .ur_hdr          (ur_hdr),
      .rx_consume_valid(rx_consume_valid),
      .rx_consume_class(rx_consume_class),
      .rx_consume_data (rx_consume_data),
      .rx_consume_hdr  (rx_consume_hdr),
      .rx_drop_valid   (rx_drop_valid),
      .rx_drop_class   (rx_drop_class),
      .rx_drop_data    (rx_drop_data),
      .report          (checker_report)
  );

  // The delivery task ends at the receive checker's outputs, so free readies stand in for the
  // queues there and the queues and credit manager leave the proof's cone
  logic queue_p_hdr_ready;
  logic queue_p_beat_ready;
  logic queue_np_ready;
  logic queue_ur_ready;

  assign rx_p_hdr_ready = Delivery ? delivery_p_hdr_ready : queue_p_hdr_ready;
  assign rx_p_beat_ready = Delivery ? delivery_p_beat_ready : queue_p_beat_ready;
  assign rx_np_ready = Delivery ? delivery_np_ready : queue_np_ready;
  assign ur_ready = Delivery ? delivery_ur_ready : queue_ur_ready;

  // Ordering queues, no transmit traffic
  logic [31:0] posted_dropped;
  logic host_p_hdr_ready;
  logic host_p_beat_ready;
  logic host_np_ready;
  logic cpl_reserve_ready;
  logic cpl_queue_hdr_ready;
  logic cpl_queue_beat_ready;
  logic tx_tlp_hdr_valid;
  ikr_tlp_hdr_t tx_tlp_hdr;
  logic tx_tlp_beat_valid;
  ikr_beat_t tx_tlp_beat;
  ikr_credit_t [2:0] tx_credit_room;
  logic [2:0] tx_header_infinite;
  logic [2:0] tx_data_infinite;
  logic tx_consume_valid;
  ikr_class_e tx_consume_class;
  logic [DataCreditWidth-1:0] tx_consume_data;
  logic [2:0] tx_class_waiting;
  logic dma_p_hdr_valid;
  ikr_tlp_hdr_t dma_p_hdr;
  logic dma_p_beat_valid;
  ikr_beat_t dma_p_beat;
  logic dma_np_valid;
  ikr_tlp_hdr_t dma_np_hdr;
  ikr_stamp_t dma_np_stamp;
  logic rx_release_valid;
  ikr_class_e rx_release_class;
  logic [DataCreditWidth-1:0] rx_release_data;

  ikr_order_queues #(
      .Cfg(Cfg)
  ) u_order_queues (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_up           (link_up),
      .tlp_enable        (tlp_enable),
      .contained         (contained),
      .posted_dropped    (posted_dropped),
      .host_p_hdr_valid  (1'b0),
      .host_p_hdr_ready  (host_p_hdr_ready),
      .host_p_hdr        ('0),
      .host_p_beat_valid (1'b0),
      .host_p_beat_ready (host_p_beat_ready),
      .host_p_beat       ('0),
      .host_np_valid     (1'b0),
      .host_np_ready     (host_np_ready),
      .host_np_hdr       ('0),
      .host_np_data      ('0),
      .cpl_reserve_valid (1'b0),
      .cpl_reserve_ready (cpl_reserve_ready),
      .cpl_reserve_beats ('0),
      .cpl_hdr_valid     (1'b0),
      .cpl_hdr_ready     (cpl_queue_hdr_ready),
      .cpl_hdr           ('0),
      .cpl_beat_valid    (1'b0),
      .cpl_beat_ready    (cpl_queue_beat_ready),
      .cpl_beat          ('0),
      .ur_valid          (ur_valid),
      .ur_ready          (queue_ur_ready),
      .ur_hdr            (ur_hdr),
      .tx_tlp_hdr_valid  (tx_tlp_hdr_valid),
      .tx_tlp_hdr_ready  (tx_tlp_hdr_ready),
      .tx_tlp_hdr        (tx_tlp_hdr),
      .tx_tlp_beat_valid (tx_tlp_beat_valid),
      .tx_tlp_beat_ready (tx_tlp_beat_ready),
      .tx_tlp_beat       (tx_tlp_beat),
      .tx_credit_room    (tx_credit_room),
      .tx_header_infinite(tx_header_infinite),
      .tx_data_infinite  (tx_data_infinite),
      .tx_consume_valid  (tx_consume_valid),
      .tx_consume_class  (tx_consume_class),
      .tx_consume_data   (tx_consume_data),
      .tx_class_waiting  (tx_class_waiting),
      .rx_p_hdr_valid    (rx_p_hdr_valid),
      .rx_p_hdr_ready    (queue_p_hdr_ready),
      .rx_p_hdr          (rx_p_hdr),
      .rx_p_beat_valid   (rx_p_beat_valid),
      .rx_p_beat_ready   (queue_p_beat_ready),
      .rx_p_beat         (rx_p_beat),
      .rx_np_valid       (rx_np_valid),
      .rx_np_ready       (queue_np_ready),
      .rx_np_hdr         (rx_np_hdr),
      .rx_np_stamp       (rx_np_stamp),
      .dma_p_hdr_valid   (dma_p_hdr_valid),
      .dma_p_hdr_ready   (dma_p_hdr_ready),
      .dma_p_hdr         (dma_p_hdr),
      .dma_p_beat_valid  (dma_p_beat_valid),
      .dma_p_beat_ready  (dma_p_beat_ready),
      .dma_p_beat        (dma_p_beat),
      .dma_np_valid      (dma_np_valid),
      .dma_np_ready      (dma_np_ready),
      .dma_np_hdr        (dma_np_hdr),
      .dma_np_stamp      (dma_np_stamp),
      .rx_release_valid  (rx_release_valid),
      .rx_release_class  (rx_release_class),
      .rx_release_data   (rx_release_data)
  );

  // Credit manager
  ikr_credit_t advertised_posted;
  ikr_credit_t advertised_non_posted;
  ikr_credit_t advertised_completion;
  ikr_class_e update_class;
  ikr_credit_t update_credit;
  ikr_error_report_t credit_report;

  ikr_credit_manager #(
      .Cfg(Cfg)
  ) u_credit_manager (
      .clk                  (clk),
      .rst_n                (rst_n),
      .control              (control),
      .tick_us              (1'b0),
      .link_up              (link_up),
      .partner_credit_valid (partner_credit_valid),
      .partner_posted       (partner_posted),
      .partner_non_posted   (partner_non_posted),
      .partner_completion   (partner_completion),
      .advertised_posted    (advertised_posted),
      .advertised_non_posted(advertised_non_posted),
      .advertised_completion(advertised_completion),
      .flit_valid           (flit_valid),
      .flit_half            (flit_half),
      .flit_good            (flit_good),
      .flit_control         (flit_control),
      .tx_credit_room       (tx_credit_room),
      .tx_header_infinite   (tx_header_infinite),
      .tx_data_infinite     (tx_data_infinite),
      .tx_consume_valid     (tx_consume_valid),
      .tx_consume_class     (tx_consume_class),
      .tx_consume_data      (tx_consume_data),
      .tx_class_waiting     (tx_class_waiting),
      .window_full          (1'b0),
      .rx_consume_valid     (rx_consume_valid),
      .rx_consume_class     (rx_consume_class),
      .rx_consume_data      (rx_consume_data),
      .rx_consume_hdr       (rx_consume_hdr),
      .rx_release_valid     (rx_release_valid),
      .rx_release_class     (rx_release_class),
      .rx_release_data      (rx_release_data),
      .rx_drop_valid        (rx_drop_valid),
      .rx_drop_class        (rx_drop_class),
      .rx_drop_data         (rx_drop_data),
      .update_class         (update_class),
      .update_credit        (update_credit),
      .update_sent          (update_sent),
      .report               (credit_report)
  );

  // Credit places with the same connections as the bind into the port, or delivery through the
  // receive checker with the unpacker's stream taken as given
  if (!Delivery) begin : g_places
    ikr_credit_place_checker #(
        .Cfg(Cfg)
    ) u_credit_place_checker (
        .clk                             (clk),
        .rst_n                           (rst_n),
        .limit                           (u_credit_manager.rx_limit),
        .sent                            (u_credit_manager.rx_sent),
        .consumed                        (u_credit_manager.rx_consumed),
        .advertised_posted               (advertised_posted),
        .advertised_non_posted           (advertised_non_posted),
        .consume_valid                   (rx_consume_valid),
        .consume_class                   (rx_consume_class),
        .consume_data                    (rx_consume_data),
        .consume_hdr                     (rx_consume_hdr),
        .drop_valid                      (rx_drop_valid),
        .drop_class                      (rx_drop_class),
        .drop_data                       (rx_drop_data),
        .checker_raw_valid               (u_rx_checker.raw_valid),
        .checker_raw_class               (u_rx_checker.raw_class),
        .checker_raw_data                (rx_consume_data),
        .checker_decoded_valid           (u_rx_checker.decoded_valid),
        .checker_decoded_class           (u_rx_checker.decoded.tlp_class),
        .checker_decoded_data            (u_rx_checker.decoded.data_units),
        .checker_decoded_hdr             (u_rx_checker.decoded.header),
        .checker_posted_held             (rx_p_hdr_valid),
        .checker_posted_hdr              (rx_p_hdr),
        .checker_non_posted_held         (rx_np_valid),
        .checker_non_posted_hdr          (rx_np_hdr),
        .posted_length_count             (u_order_queues.u_rx_posted.length_count),
        .posted_length_head_valid        (u_order_queues.u_rx_posted.u_lengths.head_valid),
        .posted_length_head              (u_order_queues.u_rx_posted.u_lengths.head),
        .posted_length_storage           (u_order_queues.u_rx_posted.u_lengths.storage),
        .posted_length_read_pointer      (u_order_queues.u_rx_posted.u_lengths.read_pointer),
        .posted_length_write_pointer     (u_order_queues.u_rx_posted.u_lengths.write_pointer),
        .posted_release_count            (u_order_queues.u_rx_posted.release_count),
        .posted_release_head_valid       (u_order_queues.u_rx_posted.u_releases.head_valid),
        .posted_release_head             (u_order_queues.u_rx_posted.u_releases.head),
        .posted_release_storage          (u_order_queues.u_rx_posted.u_releases.storage),
        .posted_release_read_pointer     (u_order_queues.u_rx_posted.u_releases.read_pointer),
        .posted_release_write_pointer    (u_order_queues.u_rx_posted.u_releases.write_pointer),
        .non_posted_count                (u_order_queues.np_count),
        .non_posted_head_count           (u_order_queues.u_rx_non_posted.head_count),
        .non_posted_head_first           (u_order_queues.u_rx_non_posted.head_item[0]),
        .non_posted_head_second          (u_order_queues.u_rx_non_posted.head_item[1]),
        .non_posted_read_in_flight       (u_order_queues.u_rx_non_posted.read_in_flight),
        .non_posted_read_data            (u_order_queues.u_rx_non_posted.ram_read_data),
        .non_posted_ram_count            (u_order_queues.u_rx_non_posted.ram_count),
        .non_posted_ram_read_pointer     (u_order_queues.u_rx_non_posted.read_pointer),
        .non_posted_ram_write_pointer    (u_order_queues.u_rx_non_posted.write_pointer),
        .non_posted_ram                  (u_order_queues.u_rx_non_posted.u_ram.g_flops.storage),
        .non_posted_release_count        (u_order_queues.np_release_count),
        .non_posted_release_head_valid   (u_order_queues.u_np_releases.head_valid),
        .non_posted_release_head         (u_order_queues.u_np_releases.head),
        .non_posted_release_storage      (u_order_queues.u_np_releases.storage),
        .non_posted_release_read_pointer (u_order_queues.u_np_releases.read_pointer),
        .non_posted_release_write_pointer(u_order_queues.u_np_releases.write_pointer)
    );
  end else begin : g_delivery
    ikr_rx_delivery_checker #(
        .Cfg         (Cfg),
        .AssumeStream(1'b1),
        .CountWidth  (4),
        .Depth       (4)
    ) u_rx_delivery_checker (
        .clk            (clk),
        .rst_n          (rst_n),
        .tlp_hdr_valid  (tlp_hdr_valid),
        .tlp_hdr_ready  (tlp_hdr_ready),
        .tlp_hdr        (tlp_hdr),
        .tlp_beat_valid (tlp_beat_valid),
        .tlp_beat_ready (tlp_beat_ready),
        .tlp_beat       (tlp_beat),
        .raw_valid      (u_rx_checker.raw_valid),
        .decoded_valid  (u_rx_checker.decoded_valid),
        .decoded_advance(u_rx_checker.decoded_advance),
        .decoded_payload(u_rx_checker.decoded.payload),
        .target         (u_rx_checker.target),
        .beat_pop       (u_rx_checker.beat_pop),
        .beat_last      (u_rx_checker.beat.last),
        .rx_p_hdr_valid (rx_p_hdr_valid),
        .rx_p_hdr_ready (rx_p_hdr_ready),
        .rx_p_beat_valid(rx_p_beat_valid),
        .rx_p_beat_ready(rx_p_beat_ready),
        .rx_p_beat      (rx_p_beat),
        .rx_np_valid    (rx_np_valid),
        .rx_np_ready    (rx_np_ready),
        .cpl_hdr_valid  (cpl_hdr_valid),
        .cpl_hdr_ready  (cpl_hdr_ready),
        .cpl_beat_valid (cpl_beat_valid),
        .cpl_beat_ready (cpl_beat_ready),
        .cpl_beat       (cpl_beat),
        .ur_valid       (ur_valid),
        .ur_ready       (ur_ready)
    );
  end

endmodule
