// Transmit class queues of one port.
// Posted, non-posted and completion headers wait in their own queues, with posted and completion
// payload in 64-byte slots of two RAMs. Non-posted and completion entries are stamped with the
// posted count on entry, and the arbiter and streamer below pick and deliver one TLP at a time.
module ikr_tx_queues
  import ikr_pkg::*;
  import ikr_order_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       link_up,
    input  logic       tlp_enable,
    input  logic       contained,
    output logic [1:0] posted_dropped_increment,

    // host posted requests
    input  logic         host_p_hdr_valid,
    output logic         host_p_hdr_ready,
    input  ikr_tlp_hdr_t host_p_hdr,
    input  logic         host_p_beat_valid,
    output logic         host_p_beat_ready,
    input  ikr_beat_t    host_p_beat,

    // host non-posted requests
    input  logic                host_np_valid,
    output logic                host_np_ready,
    input  ikr_tlp_hdr_t        host_np_hdr,
    input  logic         [31:0] host_np_data,

    // completions from the master bridge
    input  logic                                               cpl_reserve_valid,
    output logic                                               cpl_reserve_ready,
    input  logic         [$clog2(MaxPayloadBytes/BeatBytes):0] cpl_reserve_beats,
    input  logic                                               cpl_hdr_valid,
    output logic                                               cpl_hdr_ready,
    input  ikr_tlp_hdr_t                                       cpl_hdr,
    input  logic                                               cpl_beat_valid,
    output logic                                               cpl_beat_ready,
    input  ikr_beat_t                                          cpl_beat,

    // unsupported-request completions
    input  logic         ur_valid,
    output logic         ur_ready,
    input  ikr_tlp_hdr_t ur_hdr,

    // to the flit packer
    output logic         tx_tlp_hdr_valid,
    input  logic         tx_tlp_hdr_ready,
    output ikr_tlp_hdr_t tx_tlp_hdr,
    output logic         tx_tlp_beat_valid,
    input  logic         tx_tlp_beat_ready,
    output ikr_beat_t    tx_tlp_beat,

    // partner credits
    input  ikr_credit_t [                2:0] tx_credit_room,
    input  logic        [                2:0] tx_header_infinite,
    input  logic        [                2:0] tx_data_infinite,
    output logic                              tx_consume_valid,
    output ikr_class_e                        tx_consume_class,
    output logic        [DataCreditWidth-1:0] tx_consume_data,
    output logic        [                2:0] tx_class_waiting
);

  localparam int unsigned PostedSlots = Cfg.tx_p_payload_bytes / BeatBytes;
  localparam int unsigned CplSlots = Cfg.tx_cpl_payload_bytes / BeatBytes;
  localparam int unsigned PostedSlotWidth = $clog2(PostedSlots);
  localparam int unsigned CplSlotWidth = $clog2(CplSlots);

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
  // Posted counts for stamps
  // ---------------------------------------------------------------------------
  logic [TxStampWidth-1:0] p_entered_total;
  logic [BucketCount-1:0][TxStampWidth-1:0] p_entered_bucket;
  logic p_hdr_push;
  logic [BucketWidth-1:0] p_hdr_bucket;

  assign p_hdr_bucket = host_p_hdr.requester_id[BucketWidth-1:0];

  // Counts plus one come from the counters alone, so the late push only selects between them.
  // The push comes from the host bridge across the die, and an increment behind it misses the clock.
  logic [TxStampWidth-1:0] p_entered_total_next;
  logic [BucketCount-1:0][TxStampWidth-1:0] p_entered_bucket_next;
  logic [BucketCount-1:0] p_bucket_push;

  always_comb begin
    p_entered_total_next = p_entered_total + 1'b1;
    for (int unsigned bucket = 0; bucket < BucketCount; bucket++) begin
      p_entered_bucket_next[bucket] = p_entered_bucket[bucket] + 1'b1;
      p_bucket_push[bucket] = p_hdr_push && (p_hdr_bucket == BucketWidth'(bucket));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_entered_total  <= '0;
      p_entered_bucket <= '0;
    end else begin
      if (p_hdr_push) begin
        p_entered_total <= p_entered_total_next;
      end
      for (int unsigned bucket = 0; bucket < BucketCount; bucket++) begin
        if (p_bucket_push[bucket]) begin
          p_entered_bucket[bucket] <= p_entered_bucket_next[bucket];
        end
      end
    end
  end

  // A posted header entering in the same cycle counts as earlier
  logic [BucketCount-1:0][TxStampWidth-1:0] stamp_bucket;
  logic [TxStampWidth-1:0] stamp_total;

  always_comb begin
    stamp_total = p_hdr_push ? p_entered_total_next : p_entered_total;
    for (int unsigned bucket = 0; bucket < BucketCount; bucket++) begin
      stamp_bucket[bucket] = p_bucket_push[bucket] ? p_entered_bucket_next[bucket]
          : p_entered_bucket[bucket];
    end
  end

  function automatic ikr_tx_stamp_t stamp_for(logic [TxStampWidth-1:0] total,
                                              logic [BucketCount-1:0][TxStampWidth-1:0] counts,
                                              logic [BucketWidth-1:0] bucket);
    ikr_tx_stamp_t stamp;
    stamp.total = total;
    stamp.bucket_count = counts[bucket];
    stamp.bucket = bucket;
    return stamp;
  endfunction

  // ---------------------------------------------------------------------------
  // Posted queue
  // ---------------------------------------------------------------------------
  logic p_hdr_fifo_ready;
  logic [$clog2(Cfg.tx_p_headers+1)-1:0] p_header_count;
  logic p_head_valid;
  ikr_tlp_hdr_t p_head;
  logic p_pop;
  logic [PostedSlotWidth-1:0] p_write_slot;
  logic [PostedSlotWidth:0] p_free_slots;
  logic [PostedSlotWidth:0] p_stored_count;
  logic p_beat_push;
  logic p_read_enable;
  logic [PostedSlotWidth-1:0] p_read_slot;
  logic [BeatWidth-1:0] p_read_data;
  logic [SlotBeatsWidth-1:0] p_slots_freed;
  logic [SlotBeatsWidth-1:0] p_drop_slots;
  logic p_write_enable;

  assign host_p_hdr_ready = active && p_hdr_fifo_ready;
  assign p_hdr_push = host_p_hdr_valid && host_p_hdr_ready;
  assign host_p_beat_ready = active && (p_free_slots != '0);
  assign p_beat_push = host_p_beat_valid && host_p_beat_ready;

  // While contained every posted write is dropped and its slots may be freed out of order, so
  // the RAM keeps only what a TLP in transfer still needs
  assign p_write_enable = p_beat_push && !contained;

  ikr_order_ram_fifo #(
      .item_t(ikr_tlp_hdr_t),
      .Depth (Cfg.tx_p_headers)
  ) u_p_headers (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(p_hdr_push),
      .push_ready(p_hdr_fifo_ready),
      .push_item (host_p_hdr),
      .pop_valid (p_head_valid),
      .pop_ready (p_pop),
      .pop_item  (p_head),
      .count     (p_header_count)
  );

  ikr_ram_1r1w #(
      .Width(BeatWidth),
      .Depth(PostedSlots)
  ) u_p_payload (
      .clk          (clk),
      .write_enable (p_write_enable),
      .write_address(p_write_slot),
      .write_data   (host_p_beat.data),
      .read_enable  (p_read_enable),
      .read_address (p_read_slot),
      .read_data    (p_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_write_slot   <= '0;
      p_free_slots   <= (PostedSlotWidth + 1)'(PostedSlots);
      p_stored_count <= '0;
    end else begin
      if (p_beat_push) begin
        p_write_slot <= (p_write_slot == PostedSlotWidth'(PostedSlots - 1)) ? '0 :
            p_write_slot + 1'b1;
      end
      p_free_slots <= p_free_slots - (PostedSlotWidth + 1)'(p_beat_push)
          + (PostedSlotWidth + 1)'(p_slots_freed) + (PostedSlotWidth + 1)'(p_drop_slots);
      p_stored_count <= p_stored_count + (PostedSlotWidth + 1)'(p_beat_push && host_p_beat.last)
          - (PostedSlotWidth + 1)'(p_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Non-posted queue
  // ---------------------------------------------------------------------------
  logic np_fifo_ready;
  logic [$clog2(Cfg.tx_np_headers+1)-1:0] np_header_count;
  logic np_head_valid;
  ikr_tx_np_entry_t np_head;
  ikr_tx_np_entry_t np_entry;
  logic np_pop;

  assign host_np_ready = active && np_fifo_ready;
  assign np_entry.hdr = host_np_hdr;
  assign np_entry.data = host_np_data;
  assign np_entry.stamp = stamp_for(
      stamp_total, stamp_bucket, host_np_hdr.requester_id[BucketWidth-1:0]
  );

  ikr_order_ram_fifo #(
      .item_t(ikr_tx_np_entry_t),
      .Depth (Cfg.tx_np_headers)
  ) u_np_headers (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(host_np_valid && host_np_ready),
      .push_ready(np_fifo_ready),
      .push_item (np_entry),
      .pop_valid (np_head_valid),
      .pop_ready (np_pop),
      .pop_item  (np_head),
      .count     (np_header_count)
  );

  // ---------------------------------------------------------------------------
  // Completion queue, master completions and UR completions in turn
  // ---------------------------------------------------------------------------
  logic cpl_fifo_ready;
  logic [$clog2(Cfg.tx_cpl_headers+1)-1:0] cpl_header_count;
  logic cpl_head_valid;
  ikr_tx_cpl_entry_t cpl_head;
  ikr_tx_cpl_entry_t cpl_entry;
  logic cpl_pop;
  logic cpl_source_any;
  logic cpl_source_pick;
  logic take_ur;
  logic [CplSlotWidth-1:0] cpl_write_slot;
  logic [CplSlotWidth:0] cpl_free_slots;
  logic cpl_beat_push;
  logic cpl_read_enable;
  logic [CplSlotWidth-1:0] cpl_read_slot;
  logic [BeatWidth-1:0] cpl_read_data;
  logic [SlotBeatsWidth-1:0] cpl_slots_freed;
  logic [SlotBeatsWidth-1:0] cpl_drop_slots;
  logic cpl_write_enable;
  logic cpl_reserve;

  // Unsupported-request answers and completions in turn
  ikr_round_robin_pick #(
      .Count(2)
  ) u_cpl_source_turn (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  ({ur_valid, cpl_hdr_valid}),
      .advance   ((ur_valid && ur_ready) || (cpl_hdr_valid && cpl_hdr_ready)),
      .pick_valid(cpl_source_any),
      .pick      (cpl_source_pick)
  );

  assign take_ur = cpl_source_any && cpl_source_pick;
  assign ur_ready = active && cpl_fifo_ready && take_ur;
  assign cpl_hdr_ready = active && cpl_fifo_ready && !take_ur;
  assign cpl_entry.hdr = take_ur ? ur_hdr : cpl_hdr;
  assign cpl_entry.stamp = stamp_for(
      stamp_total,
      stamp_bucket,
      take_ur ? ur_hdr.completer_id[BucketWidth-1:0] : cpl_hdr.completer_id[BucketWidth-1:0]
  );

  ikr_order_ram_fifo #(
      .item_t(ikr_tx_cpl_entry_t),
      .Depth (Cfg.tx_cpl_headers)
  ) u_cpl_headers (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid((ur_valid && ur_ready) || (cpl_hdr_valid && cpl_hdr_ready)),
      .push_ready(cpl_fifo_ready),
      .push_item (cpl_entry),
      .pop_valid (cpl_head_valid),
      .pop_ready (cpl_pop),
      .pop_item  (cpl_head),
      .count     (cpl_header_count)
  );

  // Completion space is reserved before the AXI read, so beats are always accepted
  assign cpl_reserve_ready = active && (cpl_free_slots >= (CplSlotWidth + 1)'(cpl_reserve_beats));
  assign cpl_reserve = cpl_reserve_valid && cpl_reserve_ready;
  assign cpl_beat_ready = active;
  assign cpl_beat_push = cpl_beat_valid && cpl_beat_ready;
  assign cpl_write_enable = cpl_beat_push && !contained;

  ikr_ram_1r1w #(
      .Width(BeatWidth),
      .Depth(CplSlots)
  ) u_cpl_payload (
      .clk          (clk),
      .write_enable (cpl_write_enable),
      .write_address(cpl_write_slot),
      .write_data   (cpl_beat.data),
      .read_enable  (cpl_read_enable),
      .read_address (cpl_read_slot),
      .read_data    (cpl_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_write_slot <= '0;
      cpl_free_slots <= (CplSlotWidth + 1)'(CplSlots);
    end else begin
      if (cpl_beat_push) begin
        cpl_write_slot <= (cpl_write_slot == CplSlotWidth'(CplSlots - 1)) ? '0 :
            cpl_write_slot + 1'b1;
      end
      cpl_free_slots <= cpl_free_slots
          - (cpl_reserve ? (CplSlotWidth + 1)'(cpl_reserve_beats) : '0)
          + (CplSlotWidth + 1)'(cpl_slots_freed) + (CplSlotWidth + 1)'(cpl_drop_slots);
    end
  end

  // ---------------------------------------------------------------------------
  // Arbiter and payload streamer
  // ---------------------------------------------------------------------------
  logic job_valid;
  logic job_ready;
  ikr_tx_job_t job;
  logic header_open;
  logic first_beat_stored;
  logic payload_start;
  logic [SlotBeatsWidth-1:0] payload_beats;
  logic [TxStampWidth-1:0] p_left_total;

  ikr_tx_arbiter u_arbiter (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .link_up                 (link_up),
      .tlp_enable              (tlp_enable),
      .contained               (contained),
      .p_head_valid            (p_head_valid),
      .p_head                  (p_head),
      .p_head_stored           (p_stored_count != '0),
      .p_pop                   (p_pop),
      .np_head_valid           (np_head_valid),
      .np_head                 (np_head),
      .np_pop                  (np_pop),
      .cpl_head_valid          (cpl_head_valid),
      .cpl_head                (cpl_head),
      .cpl_pop                 (cpl_pop),
      .p_left_total            (p_left_total),
      .posted_dropped_increment(posted_dropped_increment),
      .tx_credit_room          (tx_credit_room),
      .tx_header_infinite      (tx_header_infinite),
      .tx_data_infinite        (tx_data_infinite),
      .tx_consume_valid        (tx_consume_valid),
      .tx_consume_class        (tx_consume_class),
      .tx_consume_data         (tx_consume_data),
      .tx_class_waiting        (tx_class_waiting),
      .job_valid               (job_valid),
      .job_ready               (job_ready),
      .job                     (job),
      .header_open             (header_open),
      .first_beat_stored       (first_beat_stored),
      .payload_start           (payload_start),
      .payload_beats           (payload_beats),
      .posted_drop_slots       (p_drop_slots),
      .cpl_drop_slots          (cpl_drop_slots),
      .tx_tlp_hdr_valid        (tx_tlp_hdr_valid),
      .tx_tlp_hdr_ready        (tx_tlp_hdr_ready),
      .tx_tlp_hdr              (tx_tlp_hdr)
  );

  ikr_tx_streamer #(
      .PostedSlots(PostedSlots),
      .CplSlots   (CplSlots)
  ) u_streamer (
      .clk               (clk),
      .rst_n             (rst_n),
      .contained         (contained),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .posted_read_enable(p_read_enable),
      .posted_read_slot  (p_read_slot),
      .posted_read_data  (p_read_data),
      .cpl_read_enable   (cpl_read_enable),
      .cpl_read_slot     (cpl_read_slot),
      .cpl_read_data     (cpl_read_data),
      .posted_slots_freed(p_slots_freed),
      .cpl_slots_freed   (cpl_slots_freed),
      .payload_start     (payload_start),
      .payload_beats     (payload_beats),
      .header_open       (header_open),
      .first_beat_stored (first_beat_stored),
      .tx_tlp_beat_valid (tx_tlp_beat_valid),
      .tx_tlp_beat_ready (tx_tlp_beat_ready),
      .tx_tlp_beat       (tx_tlp_beat)
  );

`ifndef SYNTHESIS
  logic p_beat_expect_first;
  logic cpl_beat_expect_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_beat_expect_first   <= 1'b1;
      cpl_beat_expect_first <= 1'b1;
    end else begin
      if (p_beat_push) begin
        p_beat_expect_first <= host_p_beat.last;
      end
      if (cpl_beat_push) begin
        cpl_beat_expect_first <= cpl_beat.last;
      end
    end
  end

  posted_slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      p_free_slots <= (PostedSlotWidth + 1)'(PostedSlots));
  cpl_slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_free_slots <= (CplSlotWidth + 1)'(CplSlots));
  posted_stored_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      p_stored_count <= (PostedSlotWidth + 1)'(PostedSlots));
  posted_ordered_stamps :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p_entered_total - p_left_total) <= TxStampWidth'(Cfg.tx_p_headers));
  header_counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) p_header_count <= $bits(
      p_header_count
  )'(Cfg.tx_p_headers) && np_header_count <= $bits(
      np_header_count
  )'(Cfg.tx_np_headers) && cpl_header_count <= $bits(
      cpl_header_count
  )'(Cfg.tx_cpl_headers));
  posted_beats_full_until_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      p_beat_push && !host_p_beat.last |-> host_p_beat.bytes == 7'(BeatBytes));
  posted_first_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      p_beat_push |-> host_p_beat.first == p_beat_expect_first);
  cpl_beats_full_until_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_beat_push && !cpl_beat.last |-> cpl_beat.bytes == 7'(BeatBytes));
  cpl_first_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_beat_push |-> cpl_beat.first == cpl_beat_expect_first);
  no_reserve_in_reset :
  assert property (@(posedge clk) !active |-> !cpl_reserve && !p_beat_push && !p_hdr_push);
  ur_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      ur_valid && !ur_ready |=> ur_valid && $stable(
      ur_hdr
  ));
`endif

endmodule
