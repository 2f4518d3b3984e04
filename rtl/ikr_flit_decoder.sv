// Receive side flit decode. Beats from the lane unit are counted from their start mark, skipping
// cycles without a valid beat, and stored while the syndromes of the three codewords accumulate.
// One cycle after beat 3 every byte position compares S0 alpha^d with S1 and the matching byte is
// corrected. The next cycle checks the CRC over the corrected flit, and the flit leaves as a
// two-cycle burst, with the corrected positions for the lane unit's error counts.
module ikr_flit_decoder
  import ikr_pkg::*;
  import ikr_flit_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,

    input ikr_link_state_e                 link_state,
    input logic            [BeatWidth-1:0] rx_beat,
    input logic                            rx_beat_valid,
    input logic                            rx_beat_start,

    output logic                              flit_valid,
    output logic                              flit_half,
    output logic              [WideWidth-1:0] flit_data,
    output ikr_link_control_t                 flit_control,
    output logic                              flit_good,
    output logic                              training_valid,
    output ikr_training_set_t                 training_set,
    output logic                              fec_corrected,
    output ikr_fec_fix_t                      fec_fix,
    output logic                              flit_uncorrectable
);

  localparam int unsigned LastBeat = FlitBeats - 1;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic input_valid;
  logic input_start;
  logic [BeatWidth-1:0] input_data;
  logic receive_enable;

  assign receive_enable = !(link_state inside {LinkDetect, LinkDisabled});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_valid <= 1'b0;
      input_start <= 1'b0;
    end else begin
      input_valid <= rx_beat_valid && receive_enable;
      input_start <= rx_beat_start;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_beat_valid) begin
      input_data <= rx_beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Flit alignment
  // ---------------------------------------------------------------------------
  logic in_flit;
  logic [1:0] expected_beat;
  logic beat_accept;
  logic [1:0] beat_index;

  assign beat_accept = input_valid && (input_start || in_flit);
  assign beat_index  = input_start ? 2'd0 : expected_beat;

  // A start mark inside a flit drops the partial flit and begins a new one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flit       <= 1'b0;
      expected_beat <= '0;
    end else if (!receive_enable) begin
      in_flit <= 1'b0;
    end else if (beat_accept) begin
      in_flit       <= (beat_index != 2'(LastBeat));
      expected_beat <= beat_index + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat store and syndromes
  // ---------------------------------------------------------------------------
  logic [FlitBeats-1:0][BeatWidth-1:0] flit_store;
  logic [SyndromeWidth-1:0] syndrome;
  logic [FlitBeats-1:0][SyndromeWidth-1:0] syndrome_by_index;
  logic [SyndromeWidth-1:0] beat_syndrome;
  logic stored;

  for (genvar beat = 0; beat < FlitBeats; beat++) begin : g_syndrome
    ikr_rs_map #(
        .First   (beat * BeatBytes),
        .Count   (BeatBytes),
        .Syndrome(1'b1)
    ) u_syndrome (
        .data  (input_data),
        .result(syndrome_by_index[beat])
    );
  end

  assign beat_syndrome = syndrome_by_index[beat_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored <= 1'b0;
    end else begin
      stored <= beat_accept && (beat_index == 2'(LastBeat));
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      flit_store[beat_index] <= input_data;
      syndrome <= ((beat_index == '0) ? '0 : syndrome) ^ beat_syndrome;
    end
  end

  // ---------------------------------------------------------------------------
  // Locate and correct
  // ---------------------------------------------------------------------------
  logic [FlitWidth-1:0] received_flit;
  logic [FlitWidth-1:0] correction;
  logic [FlitWidth-1:0] corrected_flit;
  logic [FlitBytes-1:0] located;
  logic [FecCodewords-1:0] fixed_any;
  logic [FecCodewords-1:0][7:0] fixed_position;
  logic corrected;
  logic [FecCodewords-1:0] fixed;
  logic [FecCodewords-1:0][7:0] fixed_position_q;

  assign received_flit = flit_store;

  if (Cfg.fec_enable) begin : g_correct
    always_comb begin
      gf_t syndrome_zero;
      gf_t syndrome_one;
      for (int position = 0; position < FlitBytes; position++) begin
        syndrome_zero = syndrome[16*rs_codeword(position)+:8];
        syndrome_one = syndrome[16*rs_codeword(position)+8+:8];
        located[position] = (syndrome_zero != '0) &&
            (gf_mul(syndrome_zero, RsAlphaTable[position]) == syndrome_one);
        correction[8*position+:8] = located[position] ? syndrome_zero : '0;
      end
    end
  end else begin : g_no_correct
    assign located = '0;
    assign correction = '0;
  end

  // At most one position of a codeword matches, so an OR of the matching positions is its number
  always_comb begin
    fixed_any = '0;
    fixed_position = '0;
    for (int position = 0; position < FlitBytes; position++) begin
      if (located[position]) begin
        fixed_any[rs_codeword(position)] = 1'b1;
        fixed_position[rs_codeword(position)] |= 8'(position);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected <= 1'b0;
      fixed <= '0;
    end else if (stored) begin
      corrected <= |fixed_any;
      fixed <= fixed_any;
    end
  end

  always_ff @(posedge clk) begin
    if (stored) begin
      corrected_flit   <= received_flit ^ correction;
      fixed_position_q <= fixed_position;
    end
  end

  // ---------------------------------------------------------------------------
  // CRC check
  // ---------------------------------------------------------------------------
  logic checked;
  logic crc_good;
  crc_t crc_computed;
  crc_t crc_received;

  ikr_crc64_map #(
      .ByteCount(CrcDataBytes)
  ) u_crc (
      .state(CrcInit),
      .data (corrected_flit[8*CrcDataBytes-1:0]),
      .crc  (crc_computed)
  );
  always_comb begin
    for (int k = 0; k < FlitCrcBytes; k++) begin
      crc_received[8*(FlitCrcBytes-1-k)+:8] = corrected_flit[8*(FlitCrcOffset+k)+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked <= 1'b0;
    end else begin
      checked <= stored;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_good <= 1'b0;
    end else if (checked) begin
      crc_good <= (crc_computed == crc_received);
    end
  end

  // ---------------------------------------------------------------------------
  // Two-cycle burst
  // ---------------------------------------------------------------------------
  logic burst_first;
  logic burst_second;
  logic [ControlWidth-1:0] control_bytes;
  logic [$bits(ikr_training_set_t)-1:0] training_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_first  <= 1'b0;
      burst_second <= 1'b0;
    end else begin
      burst_first  <= checked;
      burst_second <= burst_first;
    end
  end

  always_comb begin
    for (int k = 0; k < FlitControlBytes; k++) begin
      control_bytes[8*(FlitControlBytes-1-k)+:8] = corrected_flit[8*(FlitControlOffset+k)+:8];
    end
    // Training set from byte 0 down, its last four bits padding
    for (int k = 0; k < $bits(ikr_training_set_t); k++) begin
      training_bytes[$bits(ikr_training_set_t)-1-k] = corrected_flit[8*(k/8)+7-k%8];
    end
  end

  assign flit_valid = burst_first || burst_second;
  assign flit_half = burst_second;
  assign flit_data = burst_second ? corrected_flit[FlitWidth-1:WideWidth] :
      corrected_flit[WideWidth-1:0];
  assign flit_control = ikr_link_control_t'(control_bytes);
  assign flit_good = crc_good;
  assign training_valid = burst_first && crc_good && (flit_control.flit_type == FlitTraining);
  assign training_set = ikr_training_set_t'(training_bytes);
  assign fec_corrected = burst_first && crc_good && corrected;
  assign fec_fix.valid = (burst_first && crc_good) ? fixed : '0;
  assign fec_fix.position = fixed_position_q;
  assign flit_uncorrectable = burst_first && !crc_good;

`ifndef SYNTHESIS
  burst_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_valid && !flit_half |=> flit_valid && flit_half);
  bursts_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_valid && flit_half |=> !flit_valid [* 2]);
  function automatic logic one_per_codeword(logic [FlitBytes-1:0] hits);
    int unsigned count[FecCodewords];
    count = '{default: 0};
    for (int position = 0; position < FlitBytes; position++) begin
      count[rs_codeword(position)] += int'(hits[position]);
    end
    for (int codeword = 0; codeword < FecCodewords; codeword++) begin
      if (count[codeword] > 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  one_fix_per_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) stored |-> one_per_codeword(located));
  fix_only_with_correction :
  assert property (@(posedge clk) disable iff (!rst_n) |fec_fix.valid |-> fec_corrected);
  beat_3_completes_flit :
  assert property (@(posedge clk) disable iff (!rst_n) stored |-> $past(
      beat_accept
  ) && $past(
      beat_index
  ) == 2'(LastBeat));
`endif

endmodule
