// Receive side of the lane unit. The PIPE is registered first, and from there every lane has its
// own block checker and loss counter. The gearbox writes each valid cycle of the active group into
// its part of the beat register, so a beat leaves after one, two or four valid cycles in flit byte
// order. A start_flit restarts the flit, and a flit ends after its last cycle at the width in use.
module ikr_lane_rx
  import ikr_pkg::*;
  import ikr_lane_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,

    input ikr_lane_choice_t choice,

    input logic [BeatWidth-1:0] pipe_rx_data,
    input logic                 pipe_rx_data_valid,
    input logic                 pipe_rx_start_flit,
    input logic [LaneCount-1:0] pipe_rx_valid,
    input logic [LaneCount-1:0] pipe_rx_elec_idle,

    output logic [BeatWidth-1:0] rx_beat,
    output logic                 rx_beat_valid,
    output logic                 rx_beat_start,

    output logic            [LaneCount-1:0] block_done,
    output logic            [LaneCount-1:0] block_good,
    output ikr_lane_block_t [LaneCount-1:0] block_fields,
    output logic            [LaneCount-1:0] lane_lost
);

  localparam int unsigned LossWidth = $clog2(LaneLossCycles + 1);

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic [LaneCount-1:0][LaneWidth-1:0] in_data;
  logic in_valid;
  logic in_start;
  logic [LaneCount-1:0] in_lane_valid;
  logic [LaneCount-1:0] in_elec_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid      <= 1'b0;
      in_start      <= 1'b0;
      in_lane_valid <= '0;
      in_elec_idle  <= '1;
    end else begin
      in_valid      <= pipe_rx_data_valid;
      in_start      <= pipe_rx_data_valid && pipe_rx_start_flit;
      in_lane_valid <= pipe_rx_valid;
      in_elec_idle  <= pipe_rx_elec_idle;
    end
  end

  always_ff @(posedge clk) begin
    in_data <= pipe_rx_data;
  end

  // ---------------------------------------------------------------------------
  // Block checkers and lane loss
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    logic [LossWidth-1:0] loss_count;

    ikr_lane_block_check #(
        .Lane(lane)
    ) u_check (
        .clk           (clk),
        .rst_n         (rst_n),
        .data_valid    (in_valid),
        .start_flit    (in_start),
        .data          (in_data[lane]),
        .lane_valid    (in_lane_valid[lane]),
        .lane_elec_idle(in_elec_idle[lane]),
        .done          (block_done[lane]),
        .good          (block_good[lane]),
        .fields        (block_fields[lane])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loss_count <= '0;
      end else if (in_lane_valid[lane] && !in_elec_idle[lane]) begin
        loss_count <= '0;
      end else if (loss_count != LossWidth'(LaneLossCycles)) begin
        loss_count <= loss_count + 1'b1;
      end
    end

    assign lane_lost[lane] = (loss_count == LossWidth'(LaneLossCycles));
  end

  // ---------------------------------------------------------------------------
  // Gearbox position
  // ---------------------------------------------------------------------------
  // Flit cycle c goes to part c mod (cycles a beat) of beat c div (cycles a beat)
  ikr_lane_choice_t active;
  logic in_flit;
  logic [3:0] next_cycle;
  logic [3:0] cycle;
  logic [1:0] part;
  logic [1:0] last_part;
  logic [3:0] last_cycle;
  logic accept;

  assign accept = in_valid && (in_start || in_flit) && (active.width != WidthNone);
  assign cycle  = in_start ? '0 : next_cycle;

  always_comb begin
    unique case (active.width)
      WidthX4: begin
        part = {1'b0, cycle[0]};
        last_part = 2'd1;
      end
      WidthX2: begin
        part = cycle[1:0];
        last_part = 2'd3;
      end
      default: begin
        part = '0;
        last_part = '0;
      end
    endcase
    last_cycle = 4'(ikr_flit_cycles(active.width) - 1);
  end

  // A new width or group drops the flit in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= '{width: WidthNone, group: '0};
      in_flit    <= 1'b0;
      next_cycle <= '0;
    end else if (choice != active) begin
      active  <= choice;
      in_flit <= 1'b0;
    end else if (accept) begin
      in_flit    <= (cycle != last_cycle);
      next_cycle <= cycle + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Gearbox data
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (accept) begin
      for (int position = 0; position < BeatBytes; position++) begin
        unique case (active.width)
          WidthX4: begin
            if (part[0] == position[5]) begin
              rx_beat[8*position+:8] <= in_data[4*active.group[0]+position%4][8*((position%32)/4)+:8];
            end
          end
          WidthX2: begin
            if (part == position[5:4]) begin
              rx_beat[8*position+:8] <= in_data[2*active.group+position%2][8*((position%16)/2)+:8];
            end
          end
          default: begin
            rx_beat[8*position+:8] <= in_data[position%8][8*(position/8)+:8];
          end
        endcase
      end
    end
  end

  // At x8 a lane test block has the shape of a whole flit, and the flit receiver would count each
  // one as uncorrectable. We drop the beat that completes a flit when an active lane ended a good
  // block with it. A real flit passes that check on a lane about once in 2^32, and replay resends it.
  logic beat_ready;
  logic flit_end;
  ikr_lane_mask_t active_lanes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_ready    <= 1'b0;
      flit_end      <= 1'b0;
      rx_beat_start <= 1'b0;
      active_lanes  <= '0;
    end else begin
      beat_ready    <= accept && (part == last_part);
      flit_end      <= accept && (cycle == last_cycle);
      rx_beat_start <= accept && (part == last_part) && (cycle <= 4'(last_part));
      active_lanes  <= ikr_group_mask(active);
    end
  end

  assign rx_beat_valid = beat_ready && !(flit_end && |(block_good & active_lanes));

`ifndef SYNTHESIS
  // Cycles since the last beat, and beats of the flit so far
  int unsigned beat_cycles;
  int unsigned since_beat;
  int unsigned flit_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_beat <= 0;
      flit_beats <= 0;
    end else begin
      since_beat <= rx_beat_valid ? 1 : since_beat + 1;
      if (rx_beat_valid) begin
        flit_beats <= rx_beat_start ? 1 : flit_beats + 1;
      end
    end
  end

  assign beat_cycles = lane_beat_cycles(active.width);



  start_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_beat_start |-> rx_beat_valid);
  beats_apart :
  assert property (@(posedge clk) disable iff (!rst_n) rx_beat_valid |-> since_beat >= $past(
      beat_cycles
  ));
  four_beats_a_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_beat_valid && !rx_beat_start |-> flit_beats < FlitBeats);
  flit_ends_with_beat_3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && cycle == last_cycle && choice == active |=> beat_ready && flit_beats == FlitBeats - 1);
  blocks_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) block_done == '0 || block_done == '1);
  block_not_a_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_ready && !rx_beat_valid |-> flit_end && block_done != '0);
  results_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) block_done == '0 |-> block_good == '0);
`endif

endmodule
