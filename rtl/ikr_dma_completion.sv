// Completion assembly on the DMA master.
// R beats of one read at a time are held for one cycle so that each completion payload beat can be
// taken from two neighbouring R beats: the first completion is rotated from the DW of the address
// to byte 0, and every later completion starts on a 64-byte boundary and needs no rotation. Once a
// read's last beat is written, a record of the read waits for its completion headers, which follow
// at one a cycle, or a single completer abort if any beat of the read came back with an error.
// Payload slots are reserved at AR issue and the record queue has an entry for every outstanding
// read, so R is taken in every cycle out of reset.
module ikr_dma_completion
  import ikr_pkg::*;
  import ikr_order_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [IdWidth-1:0] completer_id,

    // reads in issue order
    input  logic          read_valid,
    output logic          read_ready,
    input  ikr_dma_read_t read,
    output logic          read_done,

    // AXI read data
    input  logic       r_valid,
    output logic       r_ready,
    input  ikr_axi_r_t r,

    // to the transmit completion queue
    output logic         cpl_hdr_valid,
    input  logic         cpl_hdr_ready,
    output ikr_tlp_hdr_t cpl_hdr,
    output logic         cpl_beat_valid,
    input  logic         cpl_beat_ready,
    output ikr_beat_t    cpl_beat,

    output logic idle
);

  localparam int unsigned DwordsPerBeat = BeatBytes / 4;
  localparam int unsigned RecordDepth = Cfg.dma_reads;
  localparam int unsigned RecordCountWidth = $clog2(RecordDepth + 1);
  localparam logic [AxiIdWidth-1:0] ReadId = '0;

  typedef struct packed {
    ikr_dma_read_t read;
    logic          error;
  } finished_t;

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
  // Held R beat
  // ---------------------------------------------------------------------------
  logic record_valid;
  logic record_pop;
  finished_t record;
  finished_t finished;
  logic beat_ends_read;
  finished_t beat_record;
  logic [RecordCountWidth-1:0] record_count;
  logic held_valid;
  logic [BeatWidth-1:0] held_data;
  logic [SlotBeatsWidth-1:0] held_index;
  logic held_last;
  logic held_error;
  ikr_dma_read_t held_read;
  logic start_new;
  logic out_free;
  logic record_push_ready;
  logic r_handshake;
  logic flush;
  logic emit;
  logic new_error;

  assign out_free = !cpl_beat_valid || cpl_beat_ready;
  assign start_new = !held_valid || held_last;
  // The transmit queue takes every payload beat, its slots being reserved
  assign r_ready = active && out_free;
  assign r_handshake = r_valid && r_ready;
  assign flush = held_valid && held_last && !r_handshake && out_free;
  assign emit = (r_handshake && held_valid) || flush;
  assign read_ready = r_handshake && start_new;
  assign new_error = r.resp[1];
  assign finished.read = held_read;
  assign finished.error = held_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_data  <= '0;
      held_index <= '0;
      held_last  <= 1'b0;
      held_error <= 1'b0;
      held_read  <= '0;
    end else if (r_handshake) begin
      held_valid <= 1'b1;
      held_data  <= r.data;
      if (start_new) begin
        held_index <= '0;
        held_last  <= (read.read_beats == SlotBeatsWidth'(1));
        held_error <= new_error;
        held_read  <= read;
      end else begin
        held_index <= held_index + 1'b1;
        held_last  <= (held_index + SlotBeatsWidth'(2) == held_read.read_beats);
        held_error <= held_error || new_error;
      end
    end else if (flush) begin
      held_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Payload beats: one per emitted slot while the read has payload left
  // ---------------------------------------------------------------------------
  logic [3:0] shift;
  logic [SlotBeatsWidth-1:0] first_beats;
  logic rotate;
  logic slot_has_beat;
  logic [BeatWidth-1:0] window;
  logic [ReadDwordsWidth-1:0] cpl_left;  // DW of the current completion still to emit
  logic [ReadDwordsWidth-1:0] read_left;  // DW of the read after the current completion
  logic [ReadDwordsWidth-1:0] beat_cpl_left;
  logic [ReadDwordsWidth-1:0] beat_read_left;
  logic beat_first;
  logic beat_last;
  logic cpl_first_pending;

  assign shift = held_read.address_dword[3:0];
  assign first_beats = SlotBeatsWidth'((held_read.first_dwords + 8'd15) >> 4);
  assign rotate = (shift != '0) && (held_index < first_beats);
  assign slot_has_beat = (held_index < held_read.payload_beats);
  assign window = BeatWidth'({r.data, held_data} >> (32 * int'(shift)));

  // A read's first slot starts its first completion
  assign beat_cpl_left = (held_index == '0) ? held_read.first_dwords : cpl_left;
  assign beat_read_left = (held_index == '0) ? held_read.length - held_read.first_dwords :
      read_left;
  assign beat_last = (beat_cpl_left <= ReadDwordsWidth'(DwordsPerBeat));
  assign beat_first = (held_index == '0) || cpl_first_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_left          <= '0;
      read_left         <= '0;
      cpl_first_pending <= 1'b0;
      cpl_beat_valid    <= 1'b0;
      cpl_beat          <= '0;
      beat_ends_read    <= 1'b0;
      beat_record       <= '0;
    end else begin
      if (emit && slot_has_beat) begin
        cpl_beat_valid <= 1'b1;
        beat_ends_read <= held_last;
        beat_record <= finished;
        cpl_beat.data <= rotate ? window : held_data;
        cpl_beat.bytes <= beat_last ? ($clog2(
            BeatBytes
        ) + 1)'({beat_cpl_left, 2'b00}) : ($clog2(
            BeatBytes
        ) + 1)'(BeatBytes);
        cpl_beat.first <= beat_first;
        cpl_beat.last <= beat_last;
        if (beat_last) begin
          cpl_left <= (beat_read_left < held_read.max_dwords) ? beat_read_left :
              held_read.max_dwords;
          read_left <= (beat_read_left < held_read.max_dwords) ? '0 :
              beat_read_left - held_read.max_dwords;
          cpl_first_pending <= 1'b1;
        end else begin
          cpl_left          <= beat_cpl_left - ReadDwordsWidth'(DwordsPerBeat);
          read_left         <= beat_read_left;
          cpl_first_pending <= 1'b0;
        end
      end else if (cpl_beat_ready) begin
        cpl_beat_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Finished reads wait for their headers
  // ---------------------------------------------------------------------------
  logic record_push;
  finished_t record_item;

  // A read's headers follow only once its last payload beat has been taken
  assign record_push = (emit && held_last && !slot_has_beat)
      || (cpl_beat_valid && cpl_beat_ready && beat_ends_read);
  assign record_item = (cpl_beat_valid && beat_ends_read) ? beat_record : finished;

  ikr_order_ram_fifo #(
      .item_t(finished_t),
      .Depth (RecordDepth)
  ) u_finished (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(record_push),
      .push_ready(record_push_ready),
      .push_item (record_item),
      .pop_valid (record_valid),
      .pop_ready (record_pop),
      .pop_item  (record),
      .count     (record_count)
  );

  // ---------------------------------------------------------------------------
  // Completion headers
  // ---------------------------------------------------------------------------
  logic [ReadDwordsWidth-1:0] consumed;  // DW covered by earlier completions of this read
  logic [ReadDwordsWidth-1:0] remaining;
  logic [ReadDwordsWidth-1:0] this_dwords;
  logic first_header;
  logic last_header;
  logic header_load;
  ikr_tlp_hdr_t header;

  assign first_header = (consumed == '0);
  assign remaining = record.read.length - consumed;
  assign this_dwords = first_header ? record.read.first_dwords :
      ((remaining < record.read.max_dwords) ? remaining : record.read.max_dwords);
  assign last_header = record.error || (this_dwords == remaining);
  assign header_load = record_valid && (!cpl_hdr_valid || cpl_hdr_ready);
  assign record_pop = header_load && last_header;
  assign read_done = record_pop;

  always_comb begin
    logic [4:0] start_dword;
    start_dword = record.read.address_dword + 5'(consumed);
    header = '0;
    header.kind = KindCplData;
    header.ro = record.read.ro;
    header.ido = record.read.ido;
    header.ns = record.read.ns;
    header.length = LengthWidth'(this_dwords);
    header.requester_id = record.read.requester_id;
    header.completer_id = completer_id;
    header.tag = record.read.tag;
    header.status = CplSuccess;
    if (first_header) begin
      header.byte_count = ByteCountWidth'(record.read.end_offset - ReadBytesWidth'(record.read.lead));
      header.lower_address = {record.read.address_dword, record.read.lead};
    end else begin
      header.byte_count = ByteCountWidth'(record.read.end_offset - ReadBytesWidth'({consumed, 2'b00}));
      header.lower_address = {start_dword, 2'b00};
    end

    // The aborted read frees all of its slots through one header
    if (record.error) begin
      header.status = CplAbort;
      header.length = LengthWidth'({record.read.payload_beats, 4'b0000});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumed      <= '0;
      cpl_hdr_valid <= 1'b0;
      cpl_hdr       <= '0;
    end else begin
      if (header_load) begin
        cpl_hdr_valid <= 1'b1;
        cpl_hdr       <= header;
        consumed      <= last_header ? '0 : consumed + this_dwords;
      end else if (cpl_hdr_ready) begin
        cpl_hdr_valid <= 1'b0;
      end
    end
  end

  assign idle = !held_valid && !record_valid && !cpl_hdr_valid && !cpl_beat_valid;

`ifndef SYNTHESIS
  header_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_hdr_valid && !cpl_hdr_ready |=> cpl_hdr_valid && $stable(
      cpl_hdr
  ));
  beat_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_beat_valid && !cpl_beat_ready |=> cpl_beat_valid && $stable(
      cpl_beat
  ));
  read_known_for_data :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && start_new |-> read_valid);
  read_id :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r.id == ReadId);
  burst_end_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_handshake |-> r.last == (start_new ? (read.read_beats == SlotBeatsWidth'(1)) :
      (held_index + SlotBeatsWidth'(2) == held_read.read_beats)));
  record_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> record_push_ready);
  one_record_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((emit && held_last && !slot_has_beat) && (cpl_beat_valid && cpl_beat_ready
      && beat_ends_read)));
  emit_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> out_free);
  records_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_count <= RecordCountWidth'(RecordDepth));
  r_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> r_ready);
  payload_within_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit && slot_has_beat |-> beat_cpl_left != '0);
`endif

endmodule
