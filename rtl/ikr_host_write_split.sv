// W intake and MWr formation.
// Each W beat of a posted write is masked to its byte lanes, written into the beat ring and then
// scanned for TLP boundaries. A TLP ends before a DW without strobes, at a maximum payload
// boundary and at the end of the write. A DW whose enabled bytes are not one run up to byte 3
// ends its TLP, and one whose enabled bytes are not one run from byte 0 starts a new TLP, so the
// bytes of a TLP longer than one DW are contiguous. A header is formed once its TLP's last DW is
// known; the payload is read from the ring later.
module ikr_host_write_split
  import ikr_pkg::*;
  import ikr_host_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t [LinkTargetCount-1:0] port_control,

    input  logic            write_valid,
    output logic            write_ready,
    input  ikr_host_write_t write,

    input  logic                 w_valid,
    output logic                 w_ready,
    input  logic [BeatWidth-1:0] w_data,
    input  logic [BeatBytes-1:0] w_strb,
    input  logic                 w_last,

    // Beat ring
    output logic                        ring_write_enable,
    output logic [  RingIndexWidth-1:0] ring_write_address,
    output logic [       BeatWidth-1:0] ring_write_data,
    input  logic [RingPointerWidth-1:0] ring_free_pointer,

    // MWr headers and payload jobs
    output logic          [LinkTargetCount-1:0] header_valid,
    input  logic          [LinkTargetCount-1:0] header_ready,
    output ikr_tlp_hdr_t                        header,
    output logic                                job_valid,
    input  logic                                job_ready,
    output ikr_host_job_t                       job,

    // Configuration writes and bridge-answered writes
    output logic                [LinkTargetCount-1:0] cfg_write_valid,
    input  logic                [LinkTargetCount-1:0] cfg_write_ready,
    output ikr_host_cfg_write_t                       cfg_write,
    output logic                                      local_b_valid,
    input  logic                                      local_b_ready,
    output ikr_host_local_b_t                         local_b
);

  localparam int unsigned DwordCount = BeatDwords;
  localparam int unsigned LastDword = DwordCount - 1;
  localparam int unsigned ChunkBits = ChunkOffsetWidth;
  localparam int unsigned PayloadChunkBits = 3;  // 512-byte payload holds eight chunks

  typedef struct packed {
    logic [DwordCount-1:0][3:0] byte_enable;
    logic [RingPointerWidth-1:0] ring;
    logic [AddrWidth-1:0] chunk_address;
    logic payload_end;
    logic last;
    logic [TargetWidth-1:0] target;
    logic [AxiIdWidth-1:0] id;
    logic [TicketWidth-1:0] ticket;
  } beat_t;

  logic running;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  logic [AxiLenWidth-1:0] beat_count;
  logic [PageWidth-1:0] beat_offset;
  logic [RingPointerWidth-1:0] ring_write_pointer;
  logic ring_room;
  logic scan_valid;
  logic scan_release;
  logic intake_room;
  logic w_accept;
  logic beat_last;
  beat_t beat;
  logic [PageWidth-1:0] next_offset;
  logic [BeatBytes-1:0] lane_mask;
  logic [TargetWidth-1:0] write_target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign write_target = link_target(write.port, write.link);
  assign ring_room = RingPointerWidth'(ring_write_pointer - ring_free_pointer)
      != RingPointerWidth'(RingDepth);

  always_comb begin
    unique case (write.kind)
      WritePosted: intake_room = ring_room && (!scan_valid || scan_release);
      WriteConfig: intake_room = cfg_write_ready[write_target];
      default: intake_room = local_b_ready;
    endcase
  end

  assign w_ready = running && write_valid && intake_room;
  assign w_accept = w_valid && w_ready;
  assign beat_last = beat_count == write.len;
  assign write_ready = w_accept && beat_last;

  // Byte lanes of this beat
  always_comb begin
    logic [PageWidth-1:0] offset;
    logic [PageWidth-1:0] size_mask;
    logic [PageWidth-1:0] size_bytes;
    logic [ChunkBits-1:0] lane_low;
    logic [ChunkBits-1:0] lane_high;
    logic [2:0] payload_mask;
    offset = (beat_count == '0) ? write.addr[PageWidth-1:0] : beat_offset;
    size_bytes = PageWidth'(1) << write.size;
    size_mask = size_bytes - 1'b1;
    lane_low = offset[ChunkBits-1:0];
    lane_high = ChunkBits'((offset & ~size_mask) + size_mask);
    lane_mask = ({BeatBytes{1'b1}} << lane_low)
        & ({BeatBytes{1'b1}} >> (ChunkBits'(BeatBytes - 1) - lane_high));
    next_offset = (offset & ~size_mask) + size_bytes;

    unique case (port_control[write_target].max_payload)
      3'd0: payload_mask = 3'b001;
      3'd1: payload_mask = 3'b011;
      default: payload_mask = 3'b111;
    endcase

    beat = '0;
    beat.byte_enable = w_strb & lane_mask;
    beat.ring = ring_write_pointer;
    beat.chunk_address = {
      write.addr[AddrWidth-1:PageWidth], offset[PageWidth-1:ChunkBits], ChunkBits'(0)
    };
    beat.payload_end = (offset[ChunkBits+:PayloadChunkBits] & payload_mask) == payload_mask;
    beat.last = beat_last;
    beat.target = write_target;
    beat.id = write.id;
    beat.ticket = write.ticket;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
      beat_offset <= '0;
      ring_write_pointer <= '0;
    end else if (w_accept) begin
      beat_count  <= beat_last ? '0 : beat_count + 1'b1;
      beat_offset <= next_offset;
      if (write.kind == WritePosted) begin
        ring_write_pointer <= ring_write_pointer + 1'b1;
      end
    end
  end

  assign ring_write_enable = w_accept && write.kind == WritePosted;
  assign ring_write_address = ring_write_pointer[RingIndexWidth-1:0];
  assign ring_write_data = w_data;

  // Configuration write data
  always_comb begin
    logic [DwordIndexWidth-1:0] dword;
    logic [BeatBytes-1:0] strobes;
    dword = write.addr[2+:DwordIndexWidth];
    strobes = w_strb & lane_mask;
    cfg_write = '0;
    cfg_write.id = write.id;
    cfg_write.ticket = write.ticket;
    cfg_write.offset = {write.addr[27:2], 2'b00};
    cfg_write.byte_enable = strobes[4*dword+:4];
    cfg_write.data = w_data[32*dword+:32];
    for (int index = 0; index < LinkTargetCount; index++) begin
      cfg_write_valid[index] = w_accept && write.kind == WriteConfig
          && write_target == TargetWidth'(index);
    end
  end

  // Writes answered by the bridge
  assign local_b_valid = w_accept && beat_last && write.kind == WriteDrain;
  assign local_b = '{
          b: '{id: write.id, ticket: write.ticket, resp: write.resp},
          owned: write.owned,
          port: write.port,
          link: write.link
      };

  // ---------------------------------------------------------------------------
  // TLP boundaries
  // ---------------------------------------------------------------------------
  beat_t scan_beat;
  logic [DwordIndexWidth:0] scan_position;
  logic open;
  logic [AddrWidth-1:0] open_address;
  logic [RingPointerWidth-1:0] open_ring;
  logic [DwordIndexWidth-1:0] open_offset;
  logic [3:0] open_first_be;
  logic [3:0] open_last_be;
  logic [LengthWidth-1:0] open_length;

  logic step;
  logic [DwordCount-1:0] nonzero;
  logic [DwordCount-1:0] partial;
  logic [DwordCount-1:0] top_filled;
  logic [DwordCount-1:0] bottom_filled;
  logic close_previous;
  logic start_found;
  logic [DwordIndexWidth-1:0] start;
  logic [DwordIndexWidth-1:0] begin_at;
  logic end_found;
  logic [DwordIndexWidth-1:0] end_at;
  logic later_data;
  logic emit;
  logic beat_done;
  logic [LengthWidth-1:0] emit_length;

  assign step = scan_valid && job_ready && header_ready[scan_beat.target];

  always_comb begin
    logic [DwordCount-1:0] candidates;
    logic [DwordCount-1:0] ends;
    for (int dword = 0; dword < DwordCount; dword++) begin
      nonzero[dword] = scan_beat.byte_enable[dword] != 4'b0000;
      partial[dword] = nonzero[dword] && scan_beat.byte_enable[dword] != 4'b1111;
      top_filled[dword] = scan_beat.byte_enable[dword] inside {4'b1111, 4'b1110, 4'b1100, 4'b1000};
      bottom_filled[dword] = scan_beat.byte_enable[dword]
          inside {4'b0001, 4'b0011, 4'b0111, 4'b1111};
    end
    close_previous = open && !bottom_filled[0];

    // First DW with data at or after the scan position
    start_found = 1'b0;
    start = '0;
    for (int dword = LastDword; dword >= 0; dword--) begin
      if (nonzero[dword] && dword >= scan_position) begin
        start_found = 1'b1;
        start = DwordIndexWidth'(dword);
      end
    end
    begin_at = open ? '0 : start;

    // First DW that must end the TLP
    for (int dword = 0; dword < DwordCount; dword++) begin
      ends[dword] = !top_filled[dword];
      if (dword < LastDword) begin
        ends[dword] = ends[dword] || !bottom_filled[dword+1];
      end
    end
    candidates = ends & ({DwordCount{1'b1}} << begin_at);
    end_found = 1'b0;
    end_at = DwordIndexWidth'(LastDword);
    for (int dword = LastDword; dword >= 0; dword--) begin
      if (candidates[dword]) begin
        end_found = 1'b1;
        end_at = DwordIndexWidth'(dword);
      end
    end
    if (scan_beat.last || scan_beat.payload_end) begin
      end_found = 1'b1;
    end
    later_data = (nonzero & ~({DwordCount{1'b1}} >> (DwordIndexWidth'(LastDword) - end_at))) != '0;
  end

  // Step outcome
  always_comb begin
    header = '0;
    job = '0;
    emit = 1'b0;
    beat_done = 1'b0;
    emit_length = '0;
    job.target = scan_beat.target;
    job.id = scan_beat.id;
    job.ticket = scan_beat.ticket;
    header.kind = KindMemWrite;
    header.requester_id = port_control[scan_beat.target].requester_id;

    if (close_previous) begin
      emit = 1'b1;
      emit_length = open_length;
      header.address = open_address;
      header.first_be = open_first_be;
      header.last_be = (open_length == LengthWidth'(1)) ? 4'b0000 : open_last_be;
      job.ring_start = open_ring;
      job.dword_offset = open_offset;
      job.ring_beats = 4'(scan_beat.ring - open_ring);
      job.free_before = scan_beat.ring;
    end else if (!open && !start_found) begin
      beat_done = 1'b1;
      job.marker = 1'b1;
      job.write_done = 1'b1;
      job.free_before = scan_beat.ring + 1'b1;
    end else if (end_found) begin
      emit = 1'b1;
      beat_done = (end_at == DwordIndexWidth'(LastDword)) || !later_data;
      emit_length = (open ? open_length : '0) + LengthWidth'(end_at - begin_at) + 1'b1;
      header.address = open ? open_address : scan_beat.chunk_address | AddrWidth'({start, 2'b00});
      header.first_be = open ? open_first_be : scan_beat.byte_enable[start];
      header.last_be = (emit_length == LengthWidth'(1)) ? 4'b0000 : scan_beat.byte_enable[end_at];
      job.ring_start = open ? open_ring : scan_beat.ring;
      job.dword_offset = open ? open_offset : start;
      job.ring_beats = 4'(scan_beat.ring - (open ? open_ring : scan_beat.ring)) + 1'b1;
      job.write_done = beat_done && scan_beat.last;
      job.free_before = beat_done ? scan_beat.ring + 1'b1 : scan_beat.ring;
    end else begin
      beat_done = 1'b1;
    end
    header.length = emit_length;
    job.length = emit_length;
  end

  assign scan_release = step && beat_done;
  assign job_valid = step && (emit || (job.marker && scan_beat.last));
  for (genvar index = 0; index < LinkTargetCount; index++) begin : g_header
    assign header_valid[index] = step && emit && scan_beat.target == TargetWidth'(index);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
      scan_position <= '0;
      open <= 1'b0;
      open_address <= '0;
      open_ring <= '0;
      open_offset <= '0;
      open_first_be <= '0;
      open_last_be <= '0;
      open_length <= '0;
    end else begin
      if (scan_release || !scan_valid) begin
        scan_valid <= w_accept && write.kind == WritePosted;
      end
      if (step) begin
        if (close_previous) begin
          open <= 1'b0;
        end else if (!emit && (open || start_found)) begin
          // TLP runs on into the next beat
          if (!open) begin
            open_address <= scan_beat.chunk_address | AddrWidth'({start, 2'b00});
            open_ring <= scan_beat.ring;
            open_offset <= start;
            open_first_be <= scan_beat.byte_enable[start];
            open_length <= LengthWidth'(DwordCount) - LengthWidth'(start);
          end else begin
            open_length <= open_length + LengthWidth'(DwordCount);
          end
          open <= 1'b1;
          open_last_be <= scan_beat.byte_enable[LastDword];
        end else if (emit) begin
          open <= 1'b0;
        end
        if (scan_release) begin
          scan_position <= '0;
        end else if (!close_previous) begin
          scan_position <= {1'b0, end_at} + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_accept && write.kind == WritePosted && (scan_release || !scan_valid)) begin
      scan_beat <= beat;
    end
  end

`ifndef SYNTHESIS
  w_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n) w_accept |-> w_last == beat_last);
  open_only_at_beat_start :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> scan_position == '0);
  length_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit && step |-> emit_length != '0 && emit_length <= LengthWidth'(MaxPayloadBytes / 4));
  ring_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) ring_write_enable |-> ring_room);
  middle_dwords_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && emit && !close_previous && {1'b0, end_at} > {1'b0, begin_at} + 1'b1
      |-> (partial & ~({DwordCount{1'b1}} << end_at) & ({DwordCount{1'b1}} << begin_at)
      & ~(DwordCount'(1) << begin_at)) == '0);
  long_mwr_enables_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && emit && emit_length > LengthWidth'(2)
      |-> header.first_be inside {4'b1111, 4'b1110, 4'b1100, 4'b1000}
      && header.last_be inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
`endif

endmodule
