// Random flits, lane tests and width changes through the gearbox harness, for the simulator
module ikr_lane_gearbox_sim;
  import ikr_pkg::*;
  import ikr_lane_pkg::*;

  parameter int unsigned Cycles = 200000;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic                             lane_test_active = 1'b0;
  ikr_lane_choice_t                 choice = '{width: WidthX8, group: '0};
  ikr_lane_block_t                  block;
  logic                             transmit = 1'b0;
  logic             [BeatWidth-1:0] beat_data;

  always #1 clk = ~clk;

  ikr_lane_gearbox_formal u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .lane_test_active(lane_test_active),
      .choice          (choice),
      .block           (block),
      .transmit        (transmit),
      .beat_data       (beat_data)
  );

  function automatic ikr_lane_choice_t random_choice();
    unique case ($urandom_range(
        2
    ))
      0: return '{width: WidthX8, group: 2'd0};
      1: return '{width: WidthX4, group: 2'($urandom_range(1))};
      default: return '{width: WidthX2, group: 2'($urandom_range(3))};
    endcase
  endfunction

  // Bytes 0 to 7 never carry a block kind
  function automatic logic [BeatWidth-1:0] random_beat();
    logic [BeatWidth-1:0] beat;
    for (int word = 0; word < BeatWidth / 32; word++) begin
      beat[32*word+:32] = $urandom;
    end
    for (int position = 0; position < LaneCount; position++) begin
      while (lane_kind_known(beat[8*position+:8])) begin beat[8*position+:8] = 8'($urandom);
          end
    end
    return beat;
  endfunction

  function automatic ikr_lane_block_t random_block();
    ikr_lane_block_t fields;
    fields = ikr_lane_block_t'({$urandom, 16'($urandom)});
    fields.kind = ikr_lane_block_kind_e'(8'hC0 + 8'($urandom_range(2)));
    return fields;
  endfunction

  // Inputs change on the falling edge, a new width only while blocks go out
  int unsigned phase_cycles;
  int unsigned width_changes;
  int unsigned lane_tests;
  int unsigned resets;
  int unsigned beats_sent;
  int unsigned beats_returned;
  int unsigned changes_followed;
  logic change_pending;
  logic changed;
  string summary;

  // A width change counts once a new flit has come back at the new width
  always @(posedge clk) begin
    if (rst_n && u_harness.tx_beat_valid) beats_sent++;
    if (rst_n && u_harness.u_gearbox_checker.returned) begin
      beats_returned++;
      if (changed && u_harness.rx_beat_start) begin
        changes_followed++;
        changed = 1'b0;
      end
    end
  end

  initial begin
    block = random_block();
    beat_data = random_beat();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    phase_cycles = $urandom_range(400, 40);
    change_pending = 1'b0;
    changed = 1'b0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      block = random_block();
      beat_data = random_beat();
      if ($urandom_range(31) == 0) transmit = !transmit;
      else if (!transmit && $urandom_range(3) == 0) transmit = 1'b1;
      if (change_pending && u_harness.last_blocks && ($urandom_range(3) == 0)) begin
        choice = random_choice();
        width_changes++;
        changed = 1'b1;
        change_pending = 1'b0;
        phase_cycles = $urandom_range(8, 1);
      end
      if (phase_cycles != 0) begin
        phase_cycles--;
      end else if (!lane_test_active) begin
        lane_test_active = 1'b1;
        lane_tests++;
        change_pending = $urandom_range(3) != 0;
        phase_cycles   = $urandom_range(300, 20);
      end else begin
        lane_test_active = 1'b0;
        change_pending = 1'b0;
        phase_cycles = $urandom_range(400, 40);
      end
      // A reset now and then, with a new width taken during it
      if ($urandom_range(9999) == 0) begin
        rst_n = 1'b0;
        resets++;
        lane_test_active = 1'b0;
        change_pending   = 1'b0;
        @(negedge clk);
        choice = random_choice();
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    summary = $sformatf(
        "gearbox: %0d beats sent, %0d returned, %0d lane tests, ",
        beats_sent,
        beats_returned,
        lane_tests
    );
    summary = {
      summary,
      $sformatf(
          "%0d width changes, %0d of them followed by a flit, %0d resets",
          width_changes,
          changes_followed,
          resets
      )
    };
    $display("%s", summary);
    if (beats_returned < Cycles / 16 || changes_followed < Cycles / 1000) begin
      $error("gearbox: too few beats or width changes");
    end
    $finish;
  end

endmodule
