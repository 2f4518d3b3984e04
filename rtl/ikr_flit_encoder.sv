// Adds CRC-64 and FEC parity to flits arriving one beat per cycle and stripes them onto PIPE.
// Each beat's CRC and parity contributions are computed in the first stage and folded into
// running state in the second. Beat 3 leaves last, so the CRC bytes and their share of the parity
// are added in the output stage while beats 0 to 2 are already on the wire.
module ikr_flit_encoder
  import ikr_pkg::*;
  import ikr_flit_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,

    input logic                 beat_valid,
    input logic                 beat_start,
    input logic [          1:0] beat_index,
    input logic [BeatWidth-1:0] beat_data,

    output logic [BeatWidth-1:0] pipe_data,
    output logic                 pipe_data_valid,
    output logic                 pipe_start_flit
);

  localparam int unsigned LastBeat = FlitBeats - 1;
  localparam int unsigned LastBeatFirst = LastBeat * BeatBytes;
  localparam int unsigned CrcBeatOffset = FlitCrcOffset - LastBeatFirst;
  localparam crc_t CrcAfterFirstBeatInit = crc64_update(CrcInit, '0, BeatBytes);

  // ---------------------------------------------------------------------------
  // Stage 1: contributions of one beat
  // ---------------------------------------------------------------------------
  logic part_valid;
  logic part_start;
  logic [1:0] part_index;
  logic [BeatWidth-1:0] part_data;
  crc_t part_crc;
  logic [SyndromeWidth-1:0] part_parity;

  crc_t beat_crc;
  logic [SyndromeWidth-1:0] beat_parity;

  always_comb begin
    if (beat_index == 2'(LastBeat)) begin
      beat_crc = crc64_update('0, FlitWidth'(beat_data), LastBeatCrcBytes);
    end else begin
      beat_crc = crc64_update('0, FlitWidth'(beat_data), BeatBytes);
    end

    unique case (beat_index)
      2'd0: beat_parity = rs_parity_part(beat_data, 0, BeatBytes);
      2'd1: beat_parity = rs_parity_part(beat_data, BeatBytes, BeatBytes);
      2'd2: beat_parity = rs_parity_part(beat_data, 2 * BeatBytes, BeatBytes);
      default: beat_parity = rs_parity_part(beat_data, LastBeatFirst, LastBeatCrcBytes);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
      part_start <= 1'b0;
      part_index <= '0;
    end else begin
      part_valid <= beat_valid;
      part_start <= beat_start;
      part_index <= beat_index;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      part_data   <= beat_data;
      part_crc    <= beat_crc;
      part_parity <= beat_parity;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: running CRC and parity
  // ---------------------------------------------------------------------------
  logic fold_valid;
  logic fold_start;
  logic [1:0] fold_index;
  logic [BeatWidth-1:0] fold_data;
  crc_t crc_state;
  logic [SyndromeWidth-1:0] parity_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid <= 1'b0;
      fold_start <= 1'b0;
      fold_index <= '0;
    end else begin
      fold_valid <= part_valid;
      fold_start <= part_start;
      fold_index <= part_index;
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid) begin
      fold_data <= part_data;
      if (part_index == '0) begin
        crc_state    <= CrcAfterFirstBeatInit ^ part_crc;
        parity_state <= part_parity;
      end else begin
        if (part_index == 2'(LastBeat)) begin
          crc_state <= crc64_update(crc_state, '0, LastBeatCrcBytes) ^ part_crc;
        end else begin
          crc_state <= crc64_update(crc_state, '0, BeatBytes) ^ part_crc;
        end
        parity_state <= parity_state ^ part_parity;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: CRC and parity bytes into beat 3, striping
  // ---------------------------------------------------------------------------
  logic [BeatWidth-1:0] crc_beat;
  logic [BeatWidth-1:0] wire_beat;
  logic [SyndromeWidth-1:0] parity;

  always_comb begin
    crc_beat = '0;
    for (int k = 0; k < FlitCrcBytes; k++) begin
      crc_beat[8*k+:8] = crc_state[8*(FlitCrcBytes-1-k)+:8];
    end
    parity = parity_state ^ rs_parity_part(crc_beat, FlitCrcOffset, FlitCrcBytes);

    wire_beat = fold_data;
    if (fold_index == 2'(LastBeat)) begin
      wire_beat[8*CrcBeatOffset+:8*FlitCrcBytes] = crc_beat[8*FlitCrcBytes-1:0];
      for (int codeword = 0; codeword < FecCodewords; codeword++) begin
        wire_beat[8*(rs_parity_position(codeword, 1)-LastBeatFirst)+:8] = Cfg.fec_enable ?
            parity[16*codeword+8+:8] : 8'h00;
        wire_beat[8*(rs_parity_position(codeword, 0)-LastBeatFirst)+:8] = Cfg.fec_enable ?
            parity[16*codeword+:8] : 8'h00;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_data_valid <= 1'b0;
      pipe_start_flit <= 1'b0;
    end else begin
      pipe_data_valid <= fold_valid;
      pipe_start_flit <= fold_start;
    end
  end

  // Idle cycles drive zero data so the lanes carry no stale flit bytes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_data <= '0;
    end else begin
      pipe_data <= fold_valid ? lane_stripe(wire_beat) : '0;
    end
  end

`ifndef SYNTHESIS
  beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_index != 2'(LastBeat) |=> beat_valid && beat_index == $past(
      beat_index
  ) + 2'd1);
  start_with_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_start == (beat_index == '0));
`endif

endmodule
