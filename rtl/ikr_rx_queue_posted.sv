// Receive posted queue of one port.
// Headers wait in a RAM FIFO and payload is written 1024 bits a cycle into two 512-bit banks of
// 64-byte slots, each TLP from a new slot. A header is offered to the DMA master once its last
// beat is stored; a sequencer reads the slots of stored TLPs in order, one a cycle, and releases
// their credits as the slots free up.
module ikr_rx_queue_posted
  import ikr_pkg::*;
  import ikr_order_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input  logic clk,
    input  logic rst_n,
    input  logic contained,
    output logic posted_dropped_increment,

    // from the receive checker
    input  logic           rx_p_hdr_valid,
    output logic           rx_p_hdr_ready,
    input  ikr_tlp_hdr_t   rx_p_hdr,
    input  logic           rx_p_beat_valid,
    output logic           rx_p_beat_ready,
    input  ikr_wide_beat_t rx_p_beat,

    // to the DMA master
    output logic         dma_p_hdr_valid,
    input  logic         dma_p_hdr_ready,
    output ikr_tlp_hdr_t dma_p_hdr,
    output logic         dma_p_beat_valid,
    input  logic         dma_p_beat_ready,
    output ikr_beat_t    dma_p_beat,

    // credits freed
    output logic                       release_valid,
    input  logic                       release_ready,
    output logic [DataCreditWidth-1:0] release_data
);

  localparam int unsigned Slots = Cfg.rx_p_payload_bytes / BeatBytes;
  localparam int unsigned BankRows = Slots / 2;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned RowWidth = SlotWidth - 1;
  localparam int unsigned HeaderCountWidth = $clog2(Cfg.rx_p_headers + 1);
  localparam int unsigned StoredWidth = SlotWidth + 1;
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatCountWidth = $clog2(BeatDepth + 1);
  localparam int unsigned ReleaseDepth = 4;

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
  // Headers and lengths
  // ---------------------------------------------------------------------------
  logic header_fifo_ready;
  logic length_fifo_ready;
  logic hdr_push;
  logic head_valid;
  ikr_tlp_hdr_t head;
  logic hdr_pop;
  logic [HeaderCountWidth-1:0] header_count;
  logic length_valid;
  logic [LengthWidth-1:0] length_head;
  logic length_pop;
  logic [HeaderCountWidth-1:0] length_count;

  assign rx_p_hdr_ready = active && header_fifo_ready && length_fifo_ready;
  assign hdr_push = rx_p_hdr_valid && rx_p_hdr_ready;

  ikr_order_ram_fifo #(
      .item_t(ikr_tlp_hdr_t),
      .Depth (Cfg.rx_p_headers)
  ) u_headers (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(hdr_push),
      .push_ready(header_fifo_ready),
      .push_item (rx_p_hdr),
      .pop_valid (head_valid),
      .pop_ready (hdr_pop),
      .pop_item  (head),
      .count     (header_count)
  );

  // The sequencer needs each TLP's length before its header leaves
  ikr_fifo #(
      .item_t(logic [LengthWidth-1:0]),
      .Depth (Cfg.rx_p_headers)
  ) u_lengths (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(hdr_push),
      .push_ready(length_fifo_ready),
      .push_item (rx_p_hdr.length),
      .pop_valid (length_valid),
      .pop_ready (length_pop),
      .pop_item  (length_head),
      .count     (length_count)
  );

  // ---------------------------------------------------------------------------
  // Payload banks
  // ---------------------------------------------------------------------------
  logic [SlotWidth-1:0] write_slot;
  logic [SlotWidth-1:0] write_slot_next;
  logic [SlotWidth:0] free_slots;
  logic [1:0] beat_slots;
  logic beat_push;
  logic [1:0] bank_write;
  logic [1:0][RowWidth-1:0] bank_write_row;
  logic [1:0][BeatWidth-1:0] bank_write_data;
  logic [1:0] bank_read;
  logic [RowWidth-1:0] read_row;
  logic [1:0][BeatWidth-1:0] bank_read_data;
  logic [StoredWidth-1:0] hdr_stored;
  logic [StoredWidth-1:0] seq_stored;
  logic [SlotWidth-1:0] slots_freed;

  assign beat_slots = (rx_p_beat.bytes > ($clog2(WideBytes) + 1)'(BeatBytes)) ? 2'd2 : 2'd1;
  assign rx_p_beat_ready = active && (free_slots >= (SlotWidth + 1)'(beat_slots));
  assign beat_push = rx_p_beat_valid && rx_p_beat_ready;
  assign write_slot_next = write_slot + SlotWidth'(1);

  // Low half to the write slot, high half to the slot after it
  always_comb begin
    bank_write = '0;
    bank_write_row = '0;
    bank_write_data = '0;
    if (beat_push) begin
      bank_write[write_slot[0]] = 1'b1;
      bank_write_row[write_slot[0]] = write_slot[SlotWidth-1:1];
      bank_write_data[write_slot[0]] = rx_p_beat.data[BeatWidth-1:0];
      if (beat_slots == 2'd2) begin
        bank_write[write_slot_next[0]] = 1'b1;
        bank_write_row[write_slot_next[0]] = write_slot_next[SlotWidth-1:1];
        bank_write_data[write_slot_next[0]] = rx_p_beat.data[WideWidth-1:BeatWidth];
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    ikr_ram_1r1w #(
        .Width(BeatWidth),
        .Depth(BankRows)
    ) u_payload (
        .clk          (clk),
        .write_enable (bank_write[bank]),
        .write_address(bank_write_row[bank]),
        .write_data   (bank_write_data[bank]),
        .read_enable  (bank_read[bank]),
        .read_address (read_row),
        .read_data    (bank_read_data[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot <= '0;
      free_slots <= (SlotWidth + 1)'(Slots);
      hdr_stored <= '0;
      seq_stored <= '0;
    end else begin
      if (beat_push) begin
        write_slot <= write_slot + SlotWidth'(beat_slots);
      end
      free_slots <= free_slots - (beat_push ? (SlotWidth + 1)'(beat_slots) : '0)
          + (SlotWidth + 1)'(slots_freed);
      hdr_stored <= hdr_stored + StoredWidth'(beat_push && rx_p_beat.last) - StoredWidth'(hdr_pop);
      seq_stored <= seq_stored + StoredWidth'(beat_push && rx_p_beat.last)
          - StoredWidth'(length_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Headers out, or dropped while contained
  // ---------------------------------------------------------------------------
  logic hdr_offer;
  logic hdr_drop;
  logic fate_ready;
  logic fate_valid;
  logic fate_deliver;
  logic fate_pop;
  logic [HeaderCountWidth-1:0] fate_count;

  assign hdr_offer = head_valid && (hdr_stored != '0) && fate_ready;
  assign dma_p_hdr_valid = hdr_offer && !contained;
  assign dma_p_hdr = head;
  assign hdr_drop = hdr_offer && contained;
  assign hdr_pop = (dma_p_hdr_valid && dma_p_hdr_ready) || hdr_drop;
  assign posted_dropped_increment = hdr_drop;

  // Whether each TLP's beats go to the master or are thrown away, in header order
  ikr_fifo #(
      .item_t(logic),
      .Depth (Cfg.rx_p_headers)
  ) u_fates (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(hdr_pop),
      .push_ready(fate_ready),
      .push_item (!hdr_drop),
      .pop_valid (fate_valid),
      .pop_ready (fate_pop),
      .pop_item  (fate_deliver),
      .count     (fate_count)
  );

  // ---------------------------------------------------------------------------
  // Slot sequencer
  // ---------------------------------------------------------------------------
  logic [SlotWidth-1:0] read_slot;
  logic [SlotBeatsWidth-1:0] beat_index;
  logic [SlotBeatsWidth-1:0] tlp_beats;
  logic [PayloadBytesWidth-1:0] bytes_left;
  logic [BeatCountWidth-1:0] beat_count;
  logic release_push_ready;
  logic [$clog2(ReleaseDepth+1)-1:0] release_count;
  logic read_issue;
  logic read_last;
  logic read_valid;
  logic read_bank;
  logic [$clog2(BeatBytes):0] read_bytes;
  logic read_first;
  logic read_is_last;
  ikr_beat_t stored_beat;
  logic beat_push_ready;
  logic out_valid;
  logic out_pop;
  ikr_beat_t out_beat;

  assign tlp_beats = ikr_payload_beats(length_head);
  assign bytes_left = PayloadBytesWidth'({length_head, 2'b00})
      - PayloadBytesWidth'({beat_index, $clog2(
      BeatBytes
  )'(0)});
  assign read_last = (beat_index == tlp_beats - 1'b1);
  assign read_issue = length_valid && (seq_stored != '0) && release_push_ready
      && ((beat_count + BeatCountWidth'(read_valid)) < BeatCountWidth'(BeatDepth));
  assign length_pop = read_issue && read_last;
  assign bank_read = {read_issue && read_slot[0], read_issue && !read_slot[0]};
  assign read_row = read_slot[SlotWidth-1:1];
  assign slots_freed = SlotWidth'(read_issue);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot    <= '0;
      beat_index   <= '0;
      read_valid   <= 1'b0;
      read_bank    <= 1'b0;
      read_bytes   <= '0;
      read_first   <= 1'b0;
      read_is_last <= 1'b0;
    end else begin
      if (read_issue) begin
        read_slot  <= read_slot + 1'b1;
        beat_index <= read_last ? '0 : beat_index + 1'b1;
      end
      read_valid <= read_issue;
      read_bank <= read_slot[0];
      read_bytes <= (bytes_left > PayloadBytesWidth'(BeatBytes)) ? ($clog2(
          BeatBytes
      ) + 1)'(BeatBytes) : ($clog2(
          BeatBytes
      ) + 1)'(bytes_left);
      read_first <= (beat_index == '0);
      read_is_last <= read_last;
    end
  end

  assign stored_beat.data  = bank_read_data[read_bank];
  assign stored_beat.bytes = read_bytes;
  assign stored_beat.first = read_first;
  assign stored_beat.last  = read_is_last;

  ikr_fifo #(
      .item_t(ikr_beat_t),
      .Depth (BeatDepth)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(read_valid),
      .push_ready(beat_push_ready),
      .push_item (stored_beat),
      .pop_valid (out_valid),
      .pop_ready (out_pop),
      .pop_item  (out_beat),
      .count     (beat_count)
  );

  assign dma_p_beat_valid = out_valid && fate_valid && fate_deliver;
  assign dma_p_beat = out_beat;
  assign out_pop = out_valid && fate_valid && (!fate_deliver || dma_p_beat_ready);
  assign fate_pop = out_pop && out_beat.last;

  // ---------------------------------------------------------------------------
  // Credits freed with the last slot of each TLP
  // ---------------------------------------------------------------------------
  ikr_fifo #(
      .item_t(logic [DataCreditWidth-1:0]),
      .Depth (ReleaseDepth)
  ) u_releases (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(length_pop),
      .push_ready(release_push_ready),
      .push_item (ikr_data_units(length_head)),
      .pop_valid (release_valid),
      .pop_ready (release_ready),
      .pop_item  (release_data),
      .count     (release_count)
  );

`ifndef SYNTHESIS
  // Credits held by TLPs that entered and have not been released
  localparam int unsigned AdvertisedHeaders = Cfg.rx_p_headers;
  localparam int unsigned AdvertisedData =
      (Cfg.rx_p_payload_bytes - 48 * Cfg.rx_p_headers) / CreditUnitBytes;
  int unsigned held_headers;
  int unsigned held_data;
  int unsigned reserved_slots;
  logic expect_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_first <= 1'b1;
    end else if (beat_push) begin
      expect_first <= rx_p_beat.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_headers   <= 0;
      held_data      <= 0;
      reserved_slots <= 0;
    end else begin
      held_headers <= held_headers + int'(hdr_push) - int'(release_valid && release_ready);
      held_data <= held_data + (hdr_push ? int'(ikr_data_units(
          rx_p_hdr.length
      )) : 0) - ((release_valid && release_ready) ? int'(release_data) : 0);
      reserved_slots <= reserved_slots + (hdr_push ? int'(ikr_payload_beats(
          rx_p_hdr.length
      )) : 0) - int'(read_issue);
    end
  end

  free_space_covers_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_headers <= AdvertisedHeaders) && (held_data <= AdvertisedData)
      |-> (Slots - reserved_slots) * BeatBytes
          >= CreditUnitBytes * (AdvertisedData - held_data)
             + 48 * (AdvertisedHeaders - held_headers));
  beat_fifo_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> beat_push_ready);
  header_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_p_hdr_valid && !dma_p_hdr_ready |=> (dma_p_hdr_valid && $stable(
      dma_p_hdr
  )) || contained);
  beat_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_p_beat_valid && !dma_p_beat_ready |=> dma_p_beat_valid && $stable(
      dma_p_beat
  ));
  slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_slots <= (SlotWidth + 1)'(Slots));
  counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_count <= HeaderCountWidth'(Cfg.rx_p_headers)
      && length_count <= HeaderCountWidth'(Cfg.rx_p_headers)
      && fate_count <= HeaderCountWidth'(Cfg.rx_p_headers)
      && release_count <= 3'(ReleaseDepth));
  wide_beats_full_until_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_push && !rx_p_beat.last |-> rx_p_beat.bytes == 8'(WideBytes));
  first_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_push |-> rx_p_beat.first == expect_first);
`endif

endmodule
