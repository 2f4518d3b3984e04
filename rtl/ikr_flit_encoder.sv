// Adds CRC-64 and FEC parity to flits that arrive one beat at a time, with idle cycles between
// beats at x4 and x2. Each beat's CRC and parity contributions are computed in the first stage and
// folded into running state in the second, and both stages move only on a valid beat. Beat 3
// leaves last, so the CRC bytes and their share of the parity are added in the output stage while
// beats 0 to 2 have already gone to the lane unit.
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

    output logic [BeatWidth-1:0] tx_beat,
    output logic                 tx_beat_valid,
    output logic                 tx_beat_start,
    output logic                 busy
);

  localparam int unsigned LastBeat = FlitBeats - 1;
  localparam int unsigned LastBeatFirst = LastBeat * BeatBytes;
  localparam int unsigned CrcBeatOffset = FlitCrcOffset - LastBeatFirst;
  localparam crc_t CrcInitShifted = crc64_shift_bytes(CrcInit, BeatBytes);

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
  crc_t full_beat_crc;
  crc_t last_beat_crc;
  logic [FlitBeats-1:0][SyndromeWidth-1:0] beat_parity_by_index;
  logic [SyndromeWidth-1:0] beat_parity;

  ikr_crc64_map #(
      .ByteCount(BeatBytes)
  ) u_beat_crc (
      .state('0),
      .data (beat_data),
      .crc  (full_beat_crc)
  );

  ikr_crc64_map #(
      .ByteCount(LastBeatCrcBytes)
  ) u_last_beat_crc (
      .state('0),
      .data (beat_data[8*LastBeatCrcBytes-1:0]),
      .crc  (last_beat_crc)
  );

  for (genvar beat = 0; beat < FlitBeats; beat++) begin : g_parity
    ikr_rs_map #(
        .First   (beat * BeatBytes),
        .Count   (beat == LastBeat ? LastBeatCrcBytes : BeatBytes),
        .Syndrome(1'b0)
    ) u_parity (
        .data  (beat_data),
        .result(beat_parity_by_index[beat])
    );
  end

  assign beat_crc = (beat_index == 2'(LastBeat)) ? last_beat_crc : full_beat_crc;
  assign beat_parity = beat_parity_by_index[beat_index];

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
  crc_t crc_shifted_beat;
  crc_t crc_shifted_last;
  logic [SyndromeWidth-1:0] parity_state;

  ikr_crc64_map #(
      .ByteCount(BeatBytes)
  ) u_shift_beat (
      .state(crc_state),
      .data ('0),
      .crc  (crc_shifted_beat)
  );

  ikr_crc64_map #(
      .ByteCount(LastBeatCrcBytes)
  ) u_shift_last (
      .state(crc_state),
      .data ('0),
      .crc  (crc_shifted_last)
  );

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
        crc_state    <= CrcInitShifted ^ part_crc;
        parity_state <= part_parity;
      end else begin
        if (part_index == 2'(LastBeat)) begin
          crc_state <= crc_shifted_last ^ part_crc;
        end else begin
          crc_state <= crc_shifted_beat ^ part_crc;
        end
        parity_state <= parity_state ^ part_parity;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: CRC and parity bytes into beat 3
  // ---------------------------------------------------------------------------
  logic [BeatWidth-1:0] crc_beat;
  logic [BeatWidth-1:0] wire_beat;
  logic [SyndromeWidth-1:0] crc_parity;
  logic [SyndromeWidth-1:0] parity;

  ikr_rs_map #(
      .First   (FlitCrcOffset),
      .Count   (FlitCrcBytes),
      .Syndrome(1'b0)
  ) u_crc_parity (
      .data  (crc_beat),
      .result(crc_parity)
  );

  always_comb begin
    crc_beat = '0;
    for (int k = 0; k < FlitCrcBytes; k++) begin
      crc_beat[8*k+:8] = crc_state[8*(FlitCrcBytes-1-k)+:8];
    end
    parity = parity_state ^ crc_parity;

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
      tx_beat_valid <= 1'b0;
      tx_beat_start <= 1'b0;
    end else begin
      tx_beat_valid <= fold_valid;
      tx_beat_start <= fold_valid && fold_start;
    end
  end

  // Idle cycles drive zero data so the lanes carry no stale flit bytes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_beat <= '0;
    end else begin
      tx_beat <= fold_valid ? wire_beat : '0;
    end
  end

  // Beats in any stage
  assign busy = part_valid || fold_valid || tx_beat_valid;

`ifndef SYNTHESIS
  logic [1:0] last_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_index <= 2'(LastBeat);
    end else if (beat_valid) begin
      last_index <= beat_index;
    end
  end

  beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_index == last_index + 2'd1);
  start_with_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_start == (beat_index == '0));
  empty_stays_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !beat_valid |=> !busy);
  beat_makes_busy :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |=> busy [* 3]);
`endif

endmodule
