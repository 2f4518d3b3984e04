// Proof harness of the lane gearboxes, the transmitter's lanes wired to the receiver's lane by lane
module ikr_lane_gearbox_formal
  import ikr_pkg::*;
  import ikr_lane_pkg::*;
#(
    parameter int unsigned BeatLatency = 4,
    parameter bit TaggedData = 1'b0,
    parameter bit ChangeCover = 1'b0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             lane_test_active,
    input ikr_lane_choice_t                 choice,
    input ikr_lane_block_t                  block,
    input logic                             transmit,
    input logic             [BeatWidth-1:0] beat_data
);

  localparam ikr_cfg_t Cfg = IkrDefaultCfg;

  logic                            block_sent;
  logic                            blocks_on;
  logic                            beat_strobe;
  logic                            strobe_first;
  logic            [BeatWidth-1:0] tx_beat;
  logic                            tx_beat_valid;
  logic                            tx_beat_start;
  logic            [BeatWidth-1:0] pipe_data;
  logic                            pipe_data_valid;
  logic                            pipe_start_flit;
  logic            [BeatWidth-1:0] rx_beat;
  logic                            rx_beat_valid;
  logic                            rx_beat_start;
  logic            [LaneCount-1:0] block_done;
  logic            [LaneCount-1:0] block_good;
  ikr_lane_block_t [LaneCount-1:0] block_fields;
  logic            [LaneCount-1:0] lane_lost;

  // Start in reset
  logic                            first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Packer and encoder: a flit starts at a first strobe while transmitting, and each beat of it
  // comes back exactly BeatLatency cycles after its strobe
  logic flit_on;
  logic [BeatLatency-1:0] valid_pipe;
  logic [BeatLatency-1:0] start_pipe;
  logic strobe_valid;

  assign strobe_valid = beat_strobe && (strobe_first ? transmit : flit_on);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_on <= 1'b0;
      valid_pipe <= '0;
      start_pipe <= '0;
    end else begin
      if (beat_strobe && strobe_first) begin
        flit_on <= transmit;
      end
      valid_pipe <= {valid_pipe[BeatLatency-2:0], strobe_valid};
      start_pipe <= {start_pipe[BeatLatency-2:0], strobe_valid && strobe_first};
    end
  end

  assign tx_beat_valid = valid_pipe[BeatLatency-1];
  assign tx_beat_start = start_pipe[BeatLatency-1];

  // Tagged data carry in each byte its position in bits 7:2 and the beat's number in bits 1:0,
  // which tells every misplaced, lost or repeated byte apart at a fraction of the prover's work
  logic [1:0] beat_number;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_number <= '0;
    end else if (tx_beat_valid) begin
      beat_number <= beat_number + 1'b1;
    end
  end

  always_comb begin
    tx_beat = beat_data;
    if (TaggedData) begin
      for (int position = 0; position < BeatBytes; position++) begin
        tx_beat[8*position+:8] = {6'(position), beat_number};
      end
    end
  end

  // The width and group change only in reset or in a lane test while every lane carries blocks.
  // The lane unit switches some cycles after a block ends, and the partner's blocks reach the
  // receiver at any phase, so any cycle of a block will do.
  ikr_lane_choice_t last_choice;
  logic last_blocks;

  always_ff @(posedge clk) begin
    last_choice <= choice;
    last_blocks <= !rst_n || (lane_test_active && blocks_on);
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (choice.width != WidthNone);
    assume ((choice.width != WidthX8) || (choice.group == 2'd0));
    assume ((choice.width != WidthX4) || (choice.group < 2'd2));
    if (!first_cycle && (choice != last_choice)) begin
      assume (last_blocks);
    end
    assume (lane_kind_known(block.kind));
  end

  // A flit whose lanes look like lane test blocks is dropped by the receiver, so no beat of the
  // packer carries a block kind where a lane starts a block, in bytes 0 to 7
  always_comb begin
    if (tx_beat_valid) begin
      for (int position = 0; position < LaneCount; position++) begin
        assume (!lane_kind_known(tx_beat[8*position+:8]));
      end
    end
  end

  ikr_lane_tx #(
      .Cfg        (Cfg),
      .BeatLatency(BeatLatency)
  ) u_tx (
      .clk               (clk),
      .rst_n             (rst_n),
      .lanes_present     ('1),
      .choice            (choice),
      .lane_test_active  (lane_test_active),
      .block             (block),
      .block_sent        (block_sent),
      .blocks_on         (blocks_on),
      .beat_strobe       (beat_strobe),
      .strobe_first      (strobe_first),
      .tx_beat           (tx_beat),
      .tx_beat_valid     (tx_beat_valid),
      .tx_beat_start     (tx_beat_start),
      .pipe_tx_data      (pipe_data),
      .pipe_tx_data_valid(pipe_data_valid),
      .pipe_tx_start_flit(pipe_start_flit)
  );

  ikr_lane_rx #(
      .Cfg(Cfg)
  ) u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .choice            (choice),
      .pipe_rx_data      (pipe_data),
      .pipe_rx_data_valid(pipe_data_valid),
      .pipe_rx_start_flit(pipe_start_flit),
      .pipe_rx_valid     ('1),
      .pipe_rx_elec_idle ('0),
      .rx_beat           (rx_beat),
      .rx_beat_valid     (rx_beat_valid),
      .rx_beat_start     (rx_beat_start),
      .block_done        (block_done),
      .block_good        (block_good),
      .block_fields      (block_fields),
      .lane_lost         (lane_lost)
  );

  // A flit back at a new width, which takes longer than the other covers
  if (ChangeCover) begin : g_change_cover
    ikr_lane_choice_t first_choice;
    logic running;
    logic changed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_choice <= '0;
        running <= 1'b0;
        changed <= 1'b0;
      end else begin
        running <= 1'b1;
        if (!running) begin
          first_choice <= choice;
        end else if (choice != first_choice) begin
          changed <= 1'b1;
        end
      end
    end

    returned_after_width_change :
    cover property (@(posedge clk) rst_n && changed && rx_beat_valid && rx_beat_start
        && !lane_kind_known(
        rx_beat[7:0]
    ));
  end

endmodule
