// Packs TLP headers and payload beats back to back into 59-DW TLP regions. An input stage turns a
// header into its wire form and may append it behind the last beat of the previous TLP, so up to
// 20 DW enter per cycle. The build buffer fills DW by DW and spills into the region register when
// full, so a TLP spans regions freely. On close_request the build buffer is also handed over early
// with zero padding, but only at a TLP boundary, so a region never has a hole inside a TLP.
module ikr_flit_region_builder
  import ikr_pkg::*;
  import ikr_flit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         tlp_hdr_valid,
    output logic         tlp_hdr_ready,
    input  ikr_tlp_hdr_t tlp_hdr,
    input  logic         tlp_beat_valid,
    output logic         tlp_beat_ready,
    input  ikr_beat_t    tlp_beat,

    input  logic                    close_request,
    input  logic                    region_done,
    output logic                    region_valid,
    output logic [FlitTlpWidth-1:0] region_data
);

  localparam int unsigned StageDwords = BeatDwords + HeaderDwords;
  localparam int unsigned StageCountWidth = $clog2(StageDwords + 1);
  localparam int unsigned FillWidth = $clog2(RegionDwords + StageDwords);
  localparam int unsigned OffsetWidth = $clog2(RegionDwords);

  // Input stage
  logic stage_valid;
  dword_t [StageDwords-1:0] stage_dwords;
  logic [StageCountWidth-1:0] stage_count;
  logic stage_open;
  logic [PayloadBeatsWidth-1:0] beats_left;

  // Build buffer and region
  dword_t [RegionDwords-1:0] build_dwords;
  logic [OffsetWidth-1:0] build_count;
  logic build_open;
  dword_t [RegionDwords-1:0] region_dwords;

  // The first flag is implied by the header handshake
  logic unused_beat_first;
  assign unused_beat_first = tlp_beat.first;

  logic stage_free;
  logic hdr_take;
  logic beat_take;
  logic stage_consumed;

  // ---------------------------------------------------------------------------
  // Input handshakes
  // ---------------------------------------------------------------------------
  assign stage_free = !stage_valid || stage_consumed;
  assign tlp_beat_ready = stage_free && (beats_left != '0);
  assign tlp_hdr_ready = stage_free
      && ((beats_left == '0) || ((beats_left == PayloadBeatsWidth'(1)) && tlp_beat_valid));
  assign beat_take = tlp_beat_valid && tlp_beat_ready;
  assign hdr_take = tlp_hdr_valid && tlp_hdr_ready;

  // ---------------------------------------------------------------------------
  // Stage contents: the beat first, then a header behind it
  // ---------------------------------------------------------------------------
  ikr_wire_header_t wire_header;
  logic [StageCountWidth-1:0] beat_dwords;
  logic [StageCountWidth-1:0] header_dwords;
  dword_t [StageDwords-1:0] stage_dwords_next;

  assign wire_header = tlp_wire_header(tlp_hdr);
  assign beat_dwords = beat_take ? StageCountWidth'(tlp_beat.bytes >> 2) : '0;
  assign header_dwords = hdr_take ? (wire_header.four_dwords ? StageCountWidth'(4) :
      StageCountWidth'(3)) : '0;

  always_comb begin
    for (int position = 0; position < StageDwords; position++) begin
      stage_dwords_next[position] = '0;
      if (position < BeatDwords && StageCountWidth'(position) < beat_dwords) begin
        stage_dwords_next[position] = tlp_beat.data[DwordWidth*position+:DwordWidth];
      end else begin
        for (int k = 0; k < HeaderDwords; k++) begin
          if (StageCountWidth'(position) == beat_dwords + StageCountWidth'(k)) begin
            stage_dwords_next[position] = swap_bytes(wire_header.dwords[k]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_count <= '0;
      stage_open  <= 1'b0;
      beats_left  <= '0;
    end else begin
      if (hdr_take || beat_take) begin
        stage_valid <= 1'b1;
        stage_count <= beat_dwords + header_dwords;
        stage_open  <= hdr_take ? (tlp_payload_beats(tlp_hdr) != '0) : !tlp_beat.last;
      end else if (stage_consumed) begin
        stage_valid <= 1'b0;
      end

      if (hdr_take) begin
        beats_left <= tlp_payload_beats(tlp_hdr);
      end else if (beat_take) begin
        beats_left <= beats_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_take || beat_take) begin
      stage_dwords <= stage_dwords_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Merge decision
  // ---------------------------------------------------------------------------
  logic [StageCountWidth-1:0] incoming;
  logic [FillWidth-1:0] total;
  logic region_free;
  logic open_after;
  logic close_merge;
  logic spill;
  logic close_alone;
  logic stall;

  assign incoming = stage_valid ? stage_count : '0;
  assign total = FillWidth'(build_count) + FillWidth'(incoming);
  assign region_free = !region_valid || region_done;
  assign open_after = stage_valid ? stage_open : build_open;

  assign close_merge = close_request && region_free && (total != '0)
      && (total <= FillWidth'(RegionDwords)) && !open_after;
  assign spill = !close_merge && (total >= FillWidth'(RegionDwords)) && region_free;
  assign close_alone = !close_merge && !spill && close_request && region_free
      && (build_count != '0) && !build_open;
  assign stall = (total >= FillWidth'(RegionDwords)) && !region_free;
  assign stage_consumed = stage_valid && !stall;

  // ---------------------------------------------------------------------------
  // Per-DW placement
  // ---------------------------------------------------------------------------
  localparam int unsigned StageIndexWidth = $clog2(StageDwords);
  localparam int unsigned StageSpan = 2 ** StageIndexWidth;

  dword_t [RegionDwords-1:0] build_next;
  dword_t [RegionDwords-1:0] region_next;
  dword_t [StageSpan-1:0] stage_span;

  // Padded to a power of two so every select value is defined
  assign stage_span = {(DwordWidth * (StageSpan - StageDwords))'(0), stage_dwords};

  always_comb begin
    logic [OffsetWidth-1:0] offset;
    logic hit;
    logic above;
    dword_t value;

    for (int position = 0; position < RegionDwords; position++) begin
      above = (OffsetWidth'(position) >= build_count);
      offset = above ? OffsetWidth'(position) - build_count :
          OffsetWidth'(position) + OffsetWidth'(RegionDwords) - build_count;
      hit = stage_valid && (StageCountWidth'(offset) < stage_count)
          && (offset < OffsetWidth'(StageDwords));
      value = stage_span[offset[StageIndexWidth-1:0]];

      region_next[position] = (above && hit && !close_alone) ? value : build_dwords[position];

      if (close_merge) begin
        build_next[position] = '0;
      end else if (spill) begin
        build_next[position] = (!above && hit) ? value : '0;
      end else if (close_alone) begin
        build_next[position] = (stage_valid && (StageCountWidth'(position) < stage_count)) ?
            stage_dwords[position%StageDwords] : '0;
      end else if (!stall && hit) begin
        build_next[position] = value;
      end else begin
        build_next[position] = build_dwords[position];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_count  <= '0;
      build_open   <= 1'b0;
      region_valid <= 1'b0;
    end else begin
      if (close_merge) begin
        build_count <= '0;
        build_open  <= 1'b0;
      end else if (spill) begin
        build_count <= OffsetWidth'(total - FillWidth'(RegionDwords));
        build_open  <= stage_open;
      end else if (close_alone) begin
        build_count <= OffsetWidth'(incoming);
        build_open  <= stage_valid && stage_open;
      end else if (!stall) begin
        build_count <= OffsetWidth'(total);
        build_open  <= open_after;
      end

      if (close_merge || spill || close_alone) begin
        region_valid <= 1'b1;
      end else if (region_done) begin
        region_valid <= 1'b0;
      end
    end
  end

  // Build buffer is reset so that padding is zero from the first flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_dwords <= '0;
    end else begin
      build_dwords <= build_next;
    end
  end

  always_ff @(posedge clk) begin
    if (close_merge || spill || close_alone) begin
      region_dwords <= region_next;
    end
  end

  assign region_data = region_dwords;

`ifndef SYNTHESIS
  beat_only_inside_tlp :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> beats_left != '0);
  last_beat_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take |-> tlp_beat.last == (beats_left == PayloadBeatsWidth'(1)));
  whole_dwords :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take |-> tlp_beat.bytes[1:0] == 2'b00 && tlp_beat.bytes != '0);
  fill_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) build_count < OffsetWidth'(RegionDwords));
  region_held_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      region_valid && !region_done |=> region_valid && $stable(
      region_dwords
  ));
  no_close_inside_tlp :
  assert property (@(posedge clk) disable iff (!rst_n) close_alone |-> !build_open);
`endif

endmodule
