// Lane unit of one link core, between the flit layer and PIPE. The transmit and receive halves
// spread flits over the active group and send and check the lane blocks, while the lane test, the
// error counters and the repair watch decide which lanes to use. The width and group in use change
// only at the end of a lane test. An absent lane is dropped from the received blocks and losses as
// they are registered, so nothing downstream ever sees it, and it sends nothing.
module ikr_lane_unit
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input ikr_lane_mask_t lanes_present,
    input logic tick_us,

    // Link state machine
    input logic lane_test_start,
    input logic lane_test_active,
    input logic long_request,
    input logic link_in_l0,
    output logic lane_test_done,
    output logic lane_test_failed,
    output ikr_lane_choice_t choice,
    output logic lt1_seen,
    output logic lanes_some_lost,
    output logic lanes_all_lost,
    output logic lane_marked,
    output logic repair_due,
    output logic long_test,
    output ikr_lane_mask_t receive_mask,
    output ikr_lane_mask_t partner_mask,
    output ikr_lane_mask_t bad_lanes,
    output logic [LaneCount-1:0][15:0] lane_corrected,

    // Flit packer
    output logic beat_strobe,
    output logic strobe_first,
    input logic [BeatWidth-1:0] tx_beat,
    input logic tx_beat_valid,
    input logic tx_beat_start,

    // Flit receiver
    output logic [BeatWidth-1:0] rx_beat,
    output logic rx_beat_valid,
    output logic rx_beat_start,
    input ikr_fec_fix_t fec_fix,

    // PIPE
    output logic [BeatWidth-1:0] pipe_tx_data,
    output logic pipe_tx_data_valid,
    output logic pipe_tx_start_flit,
    output logic transmit_busy,
    input logic [BeatWidth-1:0] pipe_rx_data,
    input logic pipe_rx_data_valid,
    input logic pipe_rx_start_flit,
    input logic [LaneCount-1:0] pipe_rx_valid,
    input logic [LaneCount-1:0] pipe_rx_elec_idle
);

  ikr_lane_choice_t choice_q;
  ikr_lane_block_t tx_block;
  ikr_lane_block_t test_block;
  ikr_lane_block_t repair_block;
  logic block_sent;
  logic blocks_on;
  ikr_lane_mask_t block_done;
  ikr_lane_mask_t block_good;
  ikr_lane_block_t [LaneCount-1:0] block_fields;
  ikr_lane_mask_t lane_lost;

  // ---------------------------------------------------------------------------
  // Lanes present and width cap
  // ---------------------------------------------------------------------------
  // A core without lanes 4 to 7 caps its width at x4 in the control every lane block carries, so
  // the partner takes the same cap
  ikr_lane_mask_t present;
  ikr_port_control_t lane_control;

  assign present = Cfg.lanes_present & lanes_present;

  always_comb begin
    lane_control = control;
    if (present[LaneCount-1:GroupLanes] != '1 && control.max_width > WidthX4) begin
      lane_control.max_width = WidthX4;
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  // Unused lanes keep sending LT0 while the last flits drain at the start of a lane test
  assign tx_block = blocks_on ? test_block : repair_block;

  ikr_lane_tx #(
      .Cfg(Cfg)
  ) u_tx (
      .clk               (clk),
      .rst_n             (rst_n),
      .lanes_present     (present),
      .choice            (choice_q),
      .lane_test_active  (lane_test_active),
      .block             (tx_block),
      .block_sent        (block_sent),
      .blocks_on         (blocks_on),
      .beat_strobe       (beat_strobe),
      .strobe_first      (strobe_first),
      .tx_beat           (tx_beat),
      .tx_beat_valid     (tx_beat_valid),
      .tx_beat_start     (tx_beat_start),
      .pipe_tx_data      (pipe_tx_data),
      .pipe_tx_data_valid(pipe_tx_data_valid),
      .pipe_tx_start_flit(pipe_tx_start_flit),
      .transmit_busy     (transmit_busy)
  );

  ikr_lane_rx #(
      .Cfg(Cfg)
  ) u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .choice            (choice_q),
      .pipe_rx_data      (pipe_rx_data),
      .pipe_rx_data_valid(pipe_rx_data_valid),
      .pipe_rx_start_flit(pipe_rx_start_flit),
      .pipe_rx_valid     (pipe_rx_valid),
      .pipe_rx_elec_idle (pipe_rx_elec_idle),
      .rx_beat           (rx_beat),
      .rx_beat_valid     (rx_beat_valid),
      .rx_beat_start     (rx_beat_start),
      .block_done        (block_done),
      .block_good        (block_good),
      .block_fields      (block_fields),
      .lane_lost         (lane_lost)
  );

  // Received blocks
  //
  // The checkers end in the CRC compare, so their results are registered once here before the
  // control logic fans them out.
  ikr_lane_mask_t block_done_q;
  ikr_lane_mask_t block_good_q;
  ikr_lane_block_t [LaneCount-1:0] block_fields_q;
  ikr_lane_mask_t lane_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_done_q <= '0;
      block_good_q <= '0;
      block_fields_q <= '0;
      lane_lost_q <= '0;
    end else begin
      block_done_q <= block_done & present;
      block_good_q <= block_good & present;
      block_fields_q <= block_fields;
      lane_lost_q <= lane_lost & present;
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  ikr_lane_mask_t lane_good;
  ikr_lane_mask_t receive_live;
  logic test_end;
  ikr_lane_choice_t decision;

  ikr_lane_test #(
      .Cfg(Cfg)
  ) u_test (
      .clk             (clk),
      .rst_n           (rst_n),
      .control         (lane_control),
      .lane_test_start (lane_test_start),
      .lane_test_active(lane_test_active),
      .long_request    (long_request),
      .bad_lanes       (bad_lanes),
      .block_done      (block_done_q),
      .block_good      (block_good_q),
      .block_fields    (block_fields_q),
      .block_sent      (block_sent),
      .blocks_on       (blocks_on),
      .block           (test_block),
      .lane_good       (lane_good),
      .receive_live    (receive_live),
      .test_end        (test_end),
      .decision        (decision),
      .frozen_mask     (receive_mask),
      .partner_mask    (partner_mask),
      .long_test       (long_test)
  );

  ikr_lane_errors #(
      .Cfg(Cfg)
  ) u_errors (
      .clk           (clk),
      .rst_n         (rst_n),
      .control       (lane_control),
      .lanes_present (present),
      .tick_us       (tick_us),
      .link_in_l0    (link_in_l0),
      .choice        (choice_q),
      .fec_fix       (fec_fix),
      .block_done    (block_done_q),
      .block_good    (block_good_q),
      .block_fields  (block_fields_q),
      .lane_lost     (lane_lost_q),
      .bad_lanes     (bad_lanes),
      .lane_marked   (lane_marked),
      .lane_corrected(lane_corrected)
  );

  ikr_lane_repair #(
      .Cfg(Cfg)
  ) u_repair (
      .clk         (clk),
      .rst_n       (rst_n),
      .control     (lane_control),
      .tick_us     (tick_us),
      .link_in_l0  (link_in_l0),
      .choice      (choice_q),
      .lane_good   (lane_good),
      .bad_lanes   (bad_lanes),
      .block_done  (block_done_q),
      .block_good  (block_good_q),
      .block_fields(block_fields_q),
      .block       (repair_block),
      .repair_due  (repair_due)
  );

  // ---------------------------------------------------------------------------
  // Width in use
  // ---------------------------------------------------------------------------
  logic done_q;
  logic failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_q <= '{width: WidthNone, group: '0};
      done_q   <= 1'b0;
      failed_q <= 1'b0;
    end else begin
      done_q   <= test_end && (decision.width != WidthNone);
      failed_q <= test_end && (decision.width == WidthNone);
      if (test_end && decision.width != WidthNone) begin
        choice_q <= decision;
      end
    end
  end

  assign choice = choice_q;
  assign lane_test_done = done_q;
  assign lane_test_failed = failed_q;

  // ---------------------------------------------------------------------------
  // Lane monitors
  // ---------------------------------------------------------------------------
  ikr_lane_mask_t active;
  ikr_lane_mask_t active_lost;
  logic some_lost_q;
  logic all_lost_q;
  logic lt1_seen_q;
  ikr_lane_mask_t seen_lt1;

  // Before the first lane test ends every lane present is active
  assign active = ((choice_q.width == WidthNone) ? '1 : ikr_group_mask(choice_q)) & present;
  assign active_lost = lane_lost_q & active;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      seen_lt1[lane] = block_done_q[lane] && block_good_q[lane]
          && (block_fields_q[lane].kind == LaneBlockLt1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      some_lost_q <= 1'b0;
      all_lost_q  <= 1'b0;
      lt1_seen_q  <= 1'b0;
    end else begin
      some_lost_q <= (active_lost != '0) && (active_lost != active);
      all_lost_q  <= (active_lost == active);
      lt1_seen_q  <= !lane_test_active && ((seen_lt1 & active) != '0);
    end
  end

  assign lanes_some_lost = some_lost_q;
  assign lanes_all_lost = all_lost_q;
  assign lt1_seen = lt1_seen_q;

`ifndef SYNTHESIS
  a_choice_changes_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(choice_q) |-> lane_test_done);
  a_done_or_failed :
  assert property (@(posedge clk) disable iff (!rst_n) !(lane_test_done && lane_test_failed));
  a_lost_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(lanes_some_lost && lanes_all_lost));
  a_bad_lanes_out :
  assert property (@(posedge clk) disable iff (!rst_n) (receive_live & bad_lanes) == '0);
  // The lanes present change only with a port reset, which may follow them by a cycle
  a_choice_present :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      present
  ) |-> (ikr_group_mask(
      choice_q
  ) & ~present) == '0);
  a_absent_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      present
  ) |-> ((block_done_q | lane_lost_q | receive_live | bad_lanes) & ~present) == '0);
  a_width_capped :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      present
  ) && present[LaneCount-1:GroupLanes] != '1 |-> choice_q.width <= WidthX4);
  a_no_lt1_in_test :
  assert property (@(posedge clk) disable iff (!rst_n) lt1_seen |-> $past(!lane_test_active));
`endif

endmodule
