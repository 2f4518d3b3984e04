// Transmit side of the lane unit. We pace the packer with one strobe every one, two or four cycles
// and spread each beat that comes back from the encoder over as many cycles on the active group,
// while the other lanes carry LT0 blocks from each flit start. When a lane test begins, strobes stop
// at the next flit slot, the flits in flight drain, and after a short gap every lane carries lane
// test blocks until the test ends, when a gap again precedes the flits at the new width.
module ikr_lane_tx
  import ikr_pkg::*;
  import ikr_lane_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    // Cycles from a strobe to its beat on tx_beat, through the packer and encoder
    parameter int unsigned BeatLatency = 4
) (
    input logic clk,
    input logic rst_n,

    input  ikr_lane_mask_t   lanes_present,
    input  ikr_lane_choice_t choice,
    input  logic             lane_test_active,
    input  ikr_lane_block_t  block,
    output logic             block_sent,
    output logic             blocks_on,

    output logic                 beat_strobe,
    output logic                 strobe_first,
    input  logic [BeatWidth-1:0] tx_beat,
    input  logic                 tx_beat_valid,
    input  logic                 tx_beat_start,

    output logic [BeatWidth-1:0] pipe_tx_data,
    output logic                 pipe_tx_data_valid,
    output logic                 pipe_tx_start_flit,
    output logic                 transmit_busy
);

  localparam block_cycle_t LastCycle = block_cycle_t'(LaneBlockCycles - 1);
  localparam int unsigned GapCycles = 2;
  localparam int unsigned FlightWidth = $clog2(BeatLatency + 1);
  localparam int unsigned GapWidth = $clog2(GapCycles);

  typedef enum logic [1:0] {
    ModeFlits,
    ModeDrain,
    ModeGap,
    ModeBlocks
  } mode_e;

  mode_e mode;
  ikr_lane_choice_t active;
  logic [2:0] beat_cycles;
  logic [1:0] part_mask;
  logic [3:0] phase_last;

  always_comb begin
    beat_cycles = 3'(lane_beat_cycles(active.width));
    part_mask   = 2'(beat_cycles - 1);
    phase_last  = 4'(ikr_flit_cycles(active.width) - 1);
  end

  // ---------------------------------------------------------------------------
  // Gearbox hold register
  // ---------------------------------------------------------------------------
  // The part going out is always at the bottom, and the rest shifts down behind it
  logic [BeatWidth-1:0] hold;
  logic [2:0] hold_left;
  logic hold_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_left  <= '0;
      hold_start <= 1'b0;
    end else if (tx_beat_valid) begin
      hold_left  <= beat_cycles;
      hold_start <= tx_beat_start;
    end else if (hold_left != '0) begin
      hold_left  <= hold_left - 1'b1;
      hold_start <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tx_beat_valid) begin
      hold <= tx_beat;
    end else if (hold_left > 3'd1) begin
      unique case (active.width)
        WidthX4: hold <= hold >> (BeatWidth / 2);
        WidthX2: hold <= hold >> (BeatWidth / 4);
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Strobes and switching
  // ---------------------------------------------------------------------------
  logic [3:0] phase;
  logic [FlightWidth-1:0] flight;
  logic [GapWidth-1:0] gap_count;
  logic drained;
  logic block_now;
  logic block_last;

  assign drained = (flight == '0) && (hold_left <= 3'd1) && !tx_beat_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode         <= ModeFlits;
      active       <= '{width: WidthNone, group: '0};
      phase        <= '0;
      flight       <= '0;
      gap_count    <= '0;
      beat_strobe  <= 1'b0;
      strobe_first <= 1'b0;
    end else begin
      beat_strobe  <= 1'b0;
      strobe_first <= 1'b0;

      if (beat_strobe) begin
        flight <= FlightWidth'(BeatLatency);
      end else if (flight != '0) begin
        flight <= flight - 1'b1;
      end

      unique case (mode)
        ModeFlits: begin
          if (lane_test_active && phase == '0) begin
            mode <= ModeDrain;
          end else if (active.width != WidthNone) begin
            beat_strobe  <= (phase[1:0] & part_mask) == '0;
            strobe_first <= (phase == '0);
            phase        <= (phase == phase_last) ? '0 : phase + 1'b1;
          end else begin
            // Without a width nothing is in flight, so a width can be taken at once
            active <= choice;
          end
        end

        ModeDrain: begin
          if (drained) begin
            mode      <= ModeGap;
            gap_count <= GapWidth'(GapCycles - 1);
          end
        end

        ModeGap: begin
          if (gap_count != '0) begin
            gap_count <= gap_count - 1'b1;
          end else if (lane_test_active) begin
            mode <= ModeBlocks;
          end else begin
            mode   <= ModeFlits;
            active <= choice;
            phase  <= '0;
          end
        end

        default: begin
          if (block_last && !lane_test_active) begin
            mode      <= ModeGap;
            gap_count <= GapWidth'(GapCycles - 1);
          end
        end
      endcase
    end
  end

  assign blocks_on = (mode == ModeBlocks);

  // ---------------------------------------------------------------------------
  // Block position and fields
  // ---------------------------------------------------------------------------
  // Blocks on unused lanes restart with every flit, and lane test blocks follow each other
  logic flit_now;
  block_cycle_t block_cycle;
  block_cycle_t out_cycle;
  logic take_block;
  ikr_lane_block_t fields;
  lane_crc_t [LaneCount-1:0] crc;

  assign flit_now   = (hold_left != '0);
  assign block_now  = (mode == ModeBlocks);
  assign out_cycle  = (flit_now && hold_start) ? '0 : block_cycle;
  assign block_last = (block_cycle == LastCycle);
  assign take_block = (out_cycle == '0) && (block_now || (flit_now && active.width != WidthX8));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_cycle <= '0;
      block_sent  <= 1'b0;
    end else begin
      block_sent <= take_block;
      if (block_now || flit_now) begin
        block_cycle <= out_cycle + 1'b1;
      end else if (mode == ModeGap) begin
        block_cycle <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_block) begin
      fields <= block;
    end
    for (int lane = 0; lane < LaneCount; lane++) begin
      crc[lane] <= lane_block_crc(lane_block_for(fields, 8'(lane)));
    end
  end

  // ---------------------------------------------------------------------------
  // Lane words and output register
  // ---------------------------------------------------------------------------
  ikr_lane_mask_t group_lanes;
  lane_word_t [LaneCount-1:0] flit_word;
  lane_word_t [LaneCount-1:0] block_word;
  lane_word_t [LaneCount-1:0] out_word;

  assign group_lanes = ikr_group_mask(active);

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      for (int j = 0; j < LaneBytes; j++) begin
        unique case (active.width)
          WidthX4: flit_word[lane][8*j+:8] = hold[8*(4*j+lane%4)+:8];
          WidthX2: flit_word[lane][8*j+:8] = hold[8*(2*j+lane%2)+:8];
          default: flit_word[lane][8*j+:8] = hold[8*(LaneCount*j+lane)+:8];
        endcase
      end

      if (out_cycle == '0) begin
        block_word[lane] = lane_first_word(lane_block_for(block, 8'(lane)));
      end else if (out_cycle == LastCycle) begin
        block_word[lane] = lane_last_word(crc[lane]);
      end else begin
        block_word[lane] = '0;
      end

      if (!lanes_present[lane]) begin
        out_word[lane] = '0;
      end else if (flit_now && group_lanes[lane]) begin
        out_word[lane] = flit_word[lane];
      end else if (flit_now || block_now) begin
        out_word[lane] = block_word[lane];
      end else begin
        out_word[lane] = '0;
      end
    end
  end

  // A beat or block on its way to the output register
  assign transmit_busy = tx_beat_valid || flit_now || block_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_tx_data       <= '0;
      pipe_tx_data_valid <= 1'b0;
      pipe_tx_start_flit <= 1'b0;
    end else begin
      pipe_tx_data <= out_word;
      pipe_tx_data_valid <= flit_now || block_now;
      pipe_tx_start_flit <= (flit_now && hold_start) || (block_now && block_cycle == '0);
    end
  end

`ifndef SYNTHESIS
  // Strobe spacing and count within a flit slot, and valid cycles since the last start on PIPE
  int unsigned since_strobe;
  int unsigned slot_strobes;
  int unsigned since_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_strobe <= 4;
      slot_strobes <= 0;
      since_start  <= 0;
    end else begin
      since_strobe <= beat_strobe ? 1 : since_strobe + 1;
      if (beat_strobe) begin
        slot_strobes <= strobe_first ? 1 : slot_strobes + 1;
      end
      if (pipe_tx_data_valid) begin
        since_start <= pipe_tx_start_flit ? 1 : since_start + 1;
      end
    end
  end

  first_is_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) strobe_first |-> beat_strobe);
  strobe_cadence :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_strobe && !strobe_first |-> since_strobe == int'(beat_cycles));
  slot_strobes_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      strobe_first |-> slot_strobes == 0 || slot_strobes == FlitBeats);
  strobes_stop_at_slot_end :
  assert property (@(posedge clk) disable iff (!rst_n) mode == ModeDrain && $past(
      mode
  ) == ModeFlits |-> slot_strobes == 0 || slot_strobes == FlitBeats);
  beat_follows_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) tx_beat_valid |-> $past(
      beat_strobe, BeatLatency
  ));
  beat_start_follows_first :
  assert property (@(posedge clk) disable iff (!rst_n) tx_beat_valid && tx_beat_start |-> $past(
      strobe_first, BeatLatency
  ));
  no_beat_lost :
  assert property (@(posedge clk) disable iff (!rst_n) tx_beat_valid |-> hold_left <= 3'd1);
  no_flit_among_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode inside {ModeGap, ModeBlocks} |-> hold_left == '0 && !tx_beat_valid);
  idle_output_follows :
  assert property (@(posedge clk) disable iff (!rst_n) !transmit_busy |=> !pipe_tx_data_valid);
  start_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_tx_start_flit |-> pipe_tx_data_valid);
  block_four_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_tx_start_flit |=> (pipe_tx_data_valid && !pipe_tx_start_flit) [* 3]);
  start_on_block_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_tx_start_flit |-> since_start % LaneBlockCycles == 0);
  valid_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_tx_data_valid && !pipe_tx_start_flit |-> since_start != 0
      && since_start < ikr_flit_cycles(
      WidthX2
  ));
  gap_before_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(blocks_on) |-> !pipe_tx_data_valid);
  gap_after_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(blocks_on) |=> !pipe_tx_data_valid);
`endif

endmodule
