// Ordering queues of one port: the transmit class queues with their arbiter, and the receive
// posted and non-posted queues in front of the DMA master. Credits of receive entries are released
// as the entries leave, and posted writes dropped by containment are counted in both directions.
module ikr_order_queues
  import ikr_pkg::*;
  import ikr_order_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic tlp_enable,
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


  localparam int unsigned NpReleaseDepth = 4;

  // Ready outputs stay low in reset
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit queues
  // ---------------------------------------------------------------------------
  logic [1:0] tx_dropped;

  ikr_tx_queues #(
      .Cfg(Cfg)
  ) u_tx (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .link_up                 (link_up),
      .tlp_enable              (tlp_enable),
      .contained               (contained),
      .posted_dropped_increment(tx_dropped),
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

  // ---------------------------------------------------------------------------
  // Receive posted queue
  // ---------------------------------------------------------------------------
  logic rx_dropped;
  logic p_release_valid;
  logic p_release_ready;
  logic [DataCreditWidth-1:0] p_release_data;

  ikr_rx_queue_posted #(
      .Cfg(Cfg)
  ) u_rx_posted (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .contained               (contained),
      .posted_dropped_increment(rx_dropped),
      .rx_p_hdr_valid          (rx_p_hdr_valid),
      .rx_p_hdr_ready          (rx_p_hdr_ready),
      .rx_p_hdr                (rx_p_hdr),
      .rx_p_beat_valid         (rx_p_beat_valid),
      .rx_p_beat_ready         (rx_p_beat_ready),
      .rx_p_beat               (rx_p_beat),
      .dma_p_hdr_valid         (dma_p_hdr_valid),
      .dma_p_hdr_ready         (dma_p_hdr_ready),
      .dma_p_hdr               (dma_p_hdr),
      .dma_p_beat_valid        (dma_p_beat_valid),
      .dma_p_beat_ready        (dma_p_beat_ready),
      .dma_p_beat              (dma_p_beat),
      .release_valid           (p_release_valid),
      .release_ready           (p_release_ready),
      .release_data            (p_release_data)
  );

  // ---------------------------------------------------------------------------
  // Receive non-posted queue, flushed while contained
  // ---------------------------------------------------------------------------
  logic np_fifo_ready;
  logic np_head_valid;
  ikr_rx_np_entry_t np_entry;
  ikr_rx_np_entry_t np_head;
  logic np_pop;
  logic [$clog2(Cfg.rx_np_headers+1)-1:0] np_count;
  logic np_release_push_ready;
  logic np_release_valid;
  logic np_release_ready;
  logic [DataCreditWidth-1:0] np_release_data;
  logic [$clog2(NpReleaseDepth+1)-1:0] np_release_count;

  assign rx_np_ready = active && np_fifo_ready;
  assign np_entry.hdr = rx_np_hdr;
  assign np_entry.stamp = rx_np_stamp;

  ikr_order_ram_fifo #(
      .item_t(ikr_rx_np_entry_t),
      .Depth (Cfg.rx_np_headers)
  ) u_rx_non_posted (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(rx_np_valid && rx_np_ready),
      .push_ready(np_fifo_ready),
      .push_item (np_entry),
      .pop_valid (np_head_valid),
      .pop_ready (np_pop),
      .pop_item  (np_head),
      .count     (np_count)
  );

  assign dma_np_valid = np_head_valid && np_release_push_ready && !contained;
  assign dma_np_hdr = np_head.hdr;
  assign dma_np_stamp = np_head.stamp;
  assign np_pop = (dma_np_valid && dma_np_ready)
      || (np_head_valid && np_release_push_ready && contained);

  ikr_fifo #(
      .item_t(logic [DataCreditWidth-1:0]),
      .Depth (NpReleaseDepth)
  ) u_np_releases (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(np_pop),
      .push_ready(np_release_push_ready),
      .push_item (ikr_kind_has_data(np_head.hdr.kind) ? ikr_data_units(np_head.hdr.length) : '0),
      .pop_valid (np_release_valid),
      .pop_ready (np_release_ready),
      .pop_item  (np_release_data),
      .count     (np_release_count)
  );

  // ---------------------------------------------------------------------------
  // Credit releases, posted and non-posted in turn
  // ---------------------------------------------------------------------------
  logic release_any;
  logic release_pick;
  logic take_np;

  // Posted and non-posted releases in turn
  ikr_round_robin_pick #(
      .Count(2)
  ) u_release_turn (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  ({np_release_valid, p_release_valid}),
      .advance   (rx_release_valid),
      .pick_valid(release_any),
      .pick      (release_pick)
  );

  assign take_np = release_any && release_pick;
  assign np_release_ready = take_np;
  assign p_release_ready = p_release_valid && !take_np;

  assign rx_release_valid = p_release_valid || np_release_valid;
  assign rx_release_class = take_np ? ClassNonPosted : ClassPosted;
  assign rx_release_data = take_np ? np_release_data : p_release_data;

  // ---------------------------------------------------------------------------
  // Dropped posted writes
  // ---------------------------------------------------------------------------
  // The drops of both directions are summed in one cycle and counted in the next, in two 16-bit
  // halves. The upper half takes the lower half's carry a cycle later, and the copy that the
  // register file reads skips the cycle in which that carry is pending, so software never sees a
  // half-carried count.
  localparam int unsigned DroppedHalfWidth = 16;

  logic [                 1:0] dropped_now;
  logic [DroppedHalfWidth-1:0] dropped_low;
  logic [DroppedHalfWidth-1:0] dropped_high;
  logic [  DroppedHalfWidth:0] dropped_low_sum;
  logic                        dropped_carry;

  assign dropped_low_sum = (DroppedHalfWidth + 1)'(dropped_low)
      + (DroppedHalfWidth + 1)'(dropped_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_now <= '0;
      dropped_low <= '0;
      dropped_high <= '0;
      dropped_carry <= 1'b0;
      posted_dropped <= '0;
    end else begin
      dropped_now   <= tx_dropped + 2'(rx_dropped);
      dropped_low   <= dropped_low_sum[DroppedHalfWidth-1:0];
      dropped_carry <= dropped_low_sum[DroppedHalfWidth];
      dropped_high  <= dropped_high + DroppedHalfWidth'(dropped_carry);
      if (!dropped_carry) begin
        posted_dropped <= {dropped_high, dropped_low};
      end
    end
  end

`ifndef SYNTHESIS
  // Whole-width count to check the halves against
  logic [31:0] dropped_reference;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_reference <= '0;
    end else begin
      dropped_reference <= dropped_reference + 32'(dropped_now);
    end
  end

  dropped_halves_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dropped_carry |-> {dropped_high, dropped_low} == dropped_reference);
  non_posted_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_np_valid && !dma_np_ready |=> (dma_np_valid && $stable(
      dma_np_hdr
  ) && $stable(
      dma_np_stamp
  )) || contained);
  non_posted_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) np_count <= $bits(
      np_count
  )'(Cfg.rx_np_headers) && np_release_count <= $bits(
      np_release_count
  )'(NpReleaseDepth));
  one_release_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(p_release_ready && np_release_ready));
  no_rx_ready_in_reset :
  assert property (@(posedge clk) !active |-> !rx_np_ready);
`endif

endmodule
