// Reads held payload flits in sequence order, half a flit per cycle, into a window of three flit
// slots, and cuts the TLP stream out of their 59-DW regions. The parser looks at two adjacent
// slots, which shift down by one once its position passes the end of the lower one. Per cycle it
// emits at most one 32-DW payload beat and one header, so the next TLP can start in the cycle that
// ends the previous one.
module ikr_flit_unpacker
  import ikr_pkg::*;
  import ikr_flit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                 hold_available,
    output logic                 hold_read_enable,
    output logic                 hold_read_half,
    input  logic [WideWidth-1:0] hold_read_data,
    output logic                 hold_release,

    output logic                             tlp_hdr_valid,
    input  logic                             tlp_hdr_ready,
    output logic           [HeaderWidth-1:0] tlp_hdr,
    output logic                             tlp_beat_valid,
    input  logic                             tlp_beat_ready,
    output ikr_wide_beat_t                   tlp_beat,

    output logic                   malformed,
    output logic [HeaderWidth-1:0] malformed_header
);

  localparam int unsigned SlotCount = 3;
  localparam int unsigned SlotIndexWidth = 2;
  localparam int unsigned HalfDwords = WideDwords;
  localparam int unsigned UpperHalfDwords = RegionDwords - HalfDwords;
  localparam int unsigned ViewDwords = 2 * RegionDwords;
  localparam int unsigned PositionWidth = $clog2(ViewDwords);
  localparam int unsigned ViewSpan = 2 ** PositionWidth;
  localparam int unsigned FrameIndexWidth = PositionWidth + 1;
  localparam int unsigned FrameSpan = 2 ** FrameIndexWidth;
  localparam int unsigned RemainingWidth = $clog2(MaxPayloadBytes / 4 + 1);
  localparam int unsigned MaxPayloadDwords = MaxPayloadBytes / 4;
  localparam int unsigned FifoDepth = 2;

  // ---------------------------------------------------------------------------
  // Hold buffer reads
  // ---------------------------------------------------------------------------
  logic [SlotIndexWidth-1:0] slot_count;
  logic read_upper;
  logic shift;
  logic read_lower;

  // Window slots
  dword_t [SlotCount-1:0][RegionDwords-1:0] slot_data;
  logic [SlotCount-1:0] slot_lower_valid;
  logic [SlotCount-1:0] slot_upper_valid;

  // Parser
  logic [PositionWidth-1:0] base;
  logic [PositionWidth-1:0] frame_base;
  logic [PositionWidth-1:0] position_next;
  logic [RemainingWidth-1:0] remaining;
  logic first_beat;

  // Shift and base come from flops, so the wide selects start early in the cycle. The frame base
  // is the base counted from slot 0, before a pending shift.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base <= '0;
      frame_base <= '0;
      shift <= 1'b0;
    end else begin
      frame_base <= position_next;
      shift <= (position_next >= PositionWidth'(RegionDwords));
      base     <= (position_next >= PositionWidth'(RegionDwords)) ?
          position_next - PositionWidth'(RegionDwords) : position_next;
    end
  end
  assign read_lower = !read_upper && hold_available
      && ((slot_count < SlotIndexWidth'(SlotCount)) || shift);
  assign hold_read_enable = read_lower || read_upper;
  assign hold_read_half = read_upper;
  assign hold_release = read_upper;

  // Arriving half: its slot index follows the shifts, and a slot shifted out drops it
  logic arrive_valid;
  logic arrive_upper;
  logic [SlotIndexWidth-1:0] load_slot;
  logic load_dropped;
  logic [SlotIndexWidth-1:0] arrive_slot;
  logic arrive_dropped;

  assign arrive_dropped = load_dropped || (shift && (load_slot == '0));
  assign arrive_slot = shift ? load_slot - 1'b1 : load_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_upper   <= 1'b0;
      slot_count   <= '0;
      arrive_valid <= 1'b0;
      arrive_upper <= 1'b0;
      load_slot    <= '0;
      load_dropped <= 1'b0;
    end else begin
      read_upper   <= read_lower;
      slot_count   <= slot_count + SlotIndexWidth'(read_lower) - SlotIndexWidth'(shift);
      arrive_valid <= hold_read_enable;
      arrive_upper <= read_upper;
      if (read_lower) begin
        load_slot    <= slot_count - SlotIndexWidth'(shift);
        load_dropped <= 1'b0;
      end else begin
        load_slot    <= arrive_slot;
        load_dropped <= arrive_dropped;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window slots
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_lower_valid <= '0;
      slot_upper_valid <= '0;
    end else begin
      if (shift) begin
        slot_lower_valid <= {1'b0, slot_lower_valid[SlotCount-1:1]};
        slot_upper_valid <= {1'b0, slot_upper_valid[SlotCount-1:1]};
      end
      if (arrive_valid && !arrive_dropped) begin
        if (arrive_upper) begin
          slot_upper_valid[arrive_slot] <= 1'b1;
        end else begin
          slot_lower_valid[arrive_slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      slot_data[SlotCount-2:0] <= slot_data[SlotCount-1:1];
    end
    if (arrive_valid && !arrive_dropped) begin
      if (arrive_upper) begin
        for (int k = 0; k < UpperHalfDwords; k++) begin
          slot_data[arrive_slot][HalfDwords+k] <= hold_read_data[DwordWidth*k+:DwordWidth];
        end
      end else begin
        for (int k = 0; k < HalfDwords; k++) begin
          slot_data[arrive_slot][k] <= hold_read_data[DwordWidth*k+:DwordWidth];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Parser view: two adjacent slots, the upper pair while shifting
  // ---------------------------------------------------------------------------
  // Padded to a power of two so every index of the position width is defined
  dword_t [ViewSpan-1:0] view;
  logic [PositionWidth-1:0] view_end;
  logic lower_complete;

  always_comb begin
    logic lower_h0;
    logic lower_h1;
    logic upper_h0;
    logic upper_h1;
    if (shift) begin
      view = {(DwordWidth * (ViewSpan - ViewDwords))'(0), slot_data[2], slot_data[1]};
      lower_h0 = slot_lower_valid[1];
      lower_h1 = slot_upper_valid[1];
      upper_h0 = slot_lower_valid[2];
      upper_h1 = slot_upper_valid[2];
    end else begin
      view = {(DwordWidth * (ViewSpan - ViewDwords))'(0), slot_data[1], slot_data[0]};
      lower_h0 = slot_lower_valid[0];
      lower_h1 = slot_upper_valid[0];
      upper_h0 = slot_lower_valid[1];
      upper_h1 = slot_upper_valid[1];
    end

    lower_complete = lower_h0 && lower_h1;
    if (!lower_h0) begin
      view_end = '0;
    end else if (!lower_h1) begin
      view_end = PositionWidth'(HalfDwords);
    end else if (!upper_h0) begin
      view_end = PositionWidth'(RegionDwords);
    end else if (!upper_h1) begin
      view_end = PositionWidth'(RegionDwords + HalfDwords);
    end else begin
      view_end = PositionWidth'(ViewDwords);
    end
  end

  // ---------------------------------------------------------------------------
  // Payload beat
  // ---------------------------------------------------------------------------
  logic beat_fifo_ready;
  logic header_fifo_ready;
  logic [PositionWidth-1:0] beat_dwords;
  logic beat_emit;
  logic [PositionWidth-1:0] after_beat;
  logic [RemainingWidth-1:0] remaining_after_beat;
  ikr_wide_beat_t beat_out;

  assign beat_dwords = (remaining > RemainingWidth'(WideDwords)) ? PositionWidth'(WideDwords) :
      PositionWidth'(remaining);
  assign beat_emit = (remaining != '0) && beat_fifo_ready && ((base + beat_dwords) <= view_end);
  assign after_beat = beat_emit ? base + beat_dwords : base;
  assign remaining_after_beat = beat_emit ? remaining - RemainingWidth'(beat_dwords) : remaining;

  always_comb begin
    beat_out.data = '0;
    for (int j = 0; j < WideDwords; j++) begin
      if (PositionWidth'(j) < beat_dwords) begin
        beat_out.data[DwordWidth*j+:DwordWidth] = view[base+PositionWidth'(j)];
      end
    end
    beat_out.bytes = ($bits(beat_out.bytes))'(beat_dwords) << 2;
    beat_out.first = first_beat;
    beat_out.last  = (remaining_after_beat == '0);
  end

  // ---------------------------------------------------------------------------
  // Header at the TLP start
  // ---------------------------------------------------------------------------
  logic header_look;
  logic [PositionWidth-1:0] header_position;
  dword_t [HeaderDwords-1:0] header_dwords;
  logic [HeaderDwords-1:0] header_present;
  ikr_type_info_t type_info;
  logic [LengthWidth-1:0] header_length;
  logic [PositionWidth-1:0] header_size;
  logic header_in_lower;
  logic type_nop;
  logic type_bad;
  logic header_emit;
  logic skip_flit;
  logic report_malformed;
  logic [HeaderWidth-1:0] header_wire;

  // The next header starts where the remaining payload ends, so its position comes from flops
  // and the wide header select does not wait for the beat decision.
  assign header_look = (remaining == '0)
      || (beat_emit && (remaining <= RemainingWidth'(WideDwords)));
  assign header_position = base + PositionWidth'(remaining);
  assign header_in_lower = (header_position < PositionWidth'(RegionDwords));

  // The header dwords are taken from all three slots at the frame position, so that the shift
  // flop, which drives every view select, stays off the start loop.
  dword_t [FrameSpan-1:0] frame;
  logic [FrameIndexWidth-1:0] header_frame_position;

  assign frame = {(DwordWidth * (FrameSpan - SlotCount * RegionDwords))'(0), slot_data};
  assign header_frame_position = FrameIndexWidth'(frame_base)
      + FrameIndexWidth'(PositionWidth'(remaining));

  always_comb begin
    for (int k = 0; k < HeaderDwords; k++) begin
      header_dwords[k]  = frame[header_frame_position+FrameIndexWidth'(k)];
      header_present[k] = (header_position + PositionWidth'(k)) < view_end;
    end
  end

  assign type_info = tlp_type_info(header_dwords[0][7:0]);
  assign header_length = {header_dwords[0][17:16], header_dwords[0][31:24]};
  assign header_size = type_info.four_dwords ? PositionWidth'(4) : PositionWidth'(3);
  assign type_nop = (header_dwords[0][7:0] == TlpNop);
  assign type_bad = !type_nop && (!type_info.known || (type_info.has_payload
      && ((header_length == '0) || (header_length > LengthWidth'(MaxPayloadDwords)))));

  // A NOP or bad type byte ends the flit it lies in, once that flit is the lower slot
  assign skip_flit = header_look && header_present[0] && header_in_lower
      && (type_nop || (type_bad && ((header_present == '1) || lower_complete)));
  assign report_malformed = skip_flit && type_bad;
  assign header_emit = header_look && header_present[0] && !type_nop && !type_bad
      && header_fifo_ready && ((header_position + header_size) <= view_end);

  always_comb begin
    header_wire = '0;
    for (int k = 0; k < HeaderDwords; k++) begin
      if (header_present[k] && (k < 3 || type_info.four_dwords || type_bad)) begin
        header_wire[HeaderWidth-DwordWidth*(k+1)+:DwordWidth] = swap_bytes(header_dwords[k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Parser state
  // ---------------------------------------------------------------------------
  always_comb begin
    if (skip_flit) begin
      position_next = PositionWidth'(RegionDwords);
    end else if (header_emit) begin
      position_next = header_position + header_size;
    end else begin
      position_next = after_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining  <= '0;
      first_beat <= 1'b0;
    end else begin

      if (header_emit) begin
        remaining  <= type_info.has_payload ? RemainingWidth'(header_length) : '0;
        first_beat <= 1'b1;
      end else begin
        remaining <= remaining_after_beat;
        if (beat_emit) begin
          first_beat <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      malformed <= 1'b0;
      malformed_header <= '0;
    end else begin
      malformed <= report_malformed;
      if (report_malformed) begin
        malformed_header <= header_wire;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------
  logic [$clog2(FifoDepth+1)-1:0] header_fill;
  logic [$clog2(FifoDepth+1)-1:0] beat_fill;

  ikr_fifo #(
      .item_t(logic [HeaderWidth-1:0]),
      .Depth (FifoDepth)
  ) u_header_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(header_emit),
      .push_ready(header_fifo_ready),
      .push_item (header_wire),
      .pop_valid (tlp_hdr_valid),
      .pop_ready (tlp_hdr_ready),
      .pop_item  (tlp_hdr),
      .count     (header_fill)
  );

  ikr_fifo #(
      .item_t(ikr_wide_beat_t),
      .Depth (FifoDepth)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(beat_emit),
      .push_ready(beat_fifo_ready),
      .push_item (beat_out),
      .pop_valid (tlp_beat_valid),
      .pop_ready (tlp_beat_ready),
      .pop_item  (tlp_beat),
      .count     (beat_fill)
  );

`ifndef SYNTHESIS
  upper_half_follows :
  assert property (@(posedge clk) disable iff (!rst_n) read_lower |=> read_upper && hold_available);
  no_allocation_past_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_count == SlotIndexWidth'(SlotCount) && !shift |-> !read_lower);
  shift_after_whole_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      position_next < PositionWidth'(RegionDwords + WideDwords + HeaderDwords));
  payload_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      remaining <= RemainingWidth'(MaxPayloadDwords));
  arrival_into_allocated_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive_valid && !arrive_dropped |-> arrive_slot < SlotIndexWidth'(SlotCount));
  header_at_payload_end :
  assert property (@(posedge clk) disable iff (!rst_n) header_look |-> header_position == after_beat);
  frame_base_follows_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_base == base + (shift ? PositionWidth'(RegionDwords) : '0));
  for (genvar k = 0; k < HeaderDwords; k++) begin : g_header_check
    header_from_view :
    assert property (@(posedge clk) disable iff (!rst_n)
        header_look && header_present[k]
        |-> header_dwords[k] == view[header_position+PositionWidth'(k)]);
  end
  fifo_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(header_fill) <= FifoDepth && int'(beat_fill) <= FifoDepth);
`endif

endmodule
