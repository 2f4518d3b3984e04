// Corrected symbols per lane and the marks they cause. Each corrected byte position of a flit is
// mapped to its lane at the width in use and counted in LANE_CORRECTED and in the lane's window
// count. A lane whose window count passes the limit in L0 is marked bad, and the mark ends after
// the lane has carried good LT0 for its hold-off. The lite build has no FEC and none of this.
module ikr_lane_errors
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input ikr_lane_mask_t lanes_present,
    input logic tick_us,
    input logic link_in_l0,
    input ikr_lane_choice_t choice,
    input ikr_fec_fix_t fec_fix,
    input ikr_lane_mask_t block_done,
    input ikr_lane_mask_t block_good,
    input ikr_lane_block_t [LaneCount-1:0] block_fields,
    input ikr_lane_mask_t lane_lost,
    output ikr_lane_mask_t bad_lanes,
    output logic lane_marked,
    output logic [LaneCount-1:0][15:0] lane_corrected
);

  localparam int unsigned LaneIndexWidth = $clog2(LaneCount);
  localparam int unsigned AddWidth = $clog2(FecCodewords + 1);
  localparam int unsigned CorrectedWidth = 16;
  // One bit over the limit field, so that a limit of 0xFFFF can still be passed
  localparam int unsigned WindowWidth = 17;
  localparam int unsigned MarkShiftMax = 4;
  localparam int unsigned MarkWidth = $clog2(MarkShiftMax + 2);
  localparam int unsigned HoldWidth = 16 + MarkShiftMax;

  function automatic logic [LaneIndexWidth-1:0] fix_lane(ikr_lane_choice_t in_use,
                                                         logic [LaneIndexWidth-1:0] position);
    unique case (in_use.width)
      WidthX4: return {in_use.group[0], position[1:0]};
      WidthX2: return {in_use.group, position[0]};
      default: return position;
    endcase
  endfunction

  if (Cfg.fec_enable) begin : g_counting
    // Corrections per lane
    logic [LaneCount-1:0][AddWidth-1:0] fix_count;
    logic [LaneCount-1:0][AddWidth-1:0] add_q;

    always_comb begin
      fix_count = '0;
      for (int fix = 0; fix < FecCodewords; fix++) begin
        if (fec_fix.valid[fix]) begin
          fix_count[fix_lane(choice, fec_fix.position[fix][LaneIndexWidth-1:0])] += 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        add_q <= '0;
      end else begin
        add_q <= fix_count;
      end
    end

    // Window timer
    logic [15:0] window_us_q;
    logic window_end;

    assign window_end = tick_us && ({1'b0, window_us_q} + 17'd1 >= {1'b0,
        control.lane_error_window_us});

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_us_q <= '0;
      end else if (window_end) begin
        window_us_q <= '0;
      end else if (tick_us) begin
        window_us_q <= window_us_q + 1'b1;
      end
    end

    // Counters and marks
    logic [LaneCount-1:0][CorrectedWidth-1:0] corrected_q;
    logic [LaneCount-1:0][WindowWidth-1:0] window_count_q;
    ikr_lane_mask_t over_q;
    ikr_lane_mask_t bad_q;
    ikr_lane_mask_t mark;
    logic marked_q;

    logic [LaneCount-1:0][CorrectedWidth:0] corrected_sum;
    logic [LaneCount-1:0][WindowWidth:0] window_sum;

    always_comb begin
      for (int lane = 0; lane < LaneCount; lane++) begin
        corrected_sum[lane] = {1'b0, corrected_q[lane]} + (CorrectedWidth + 1)'(add_q[lane]);
        window_sum[lane] = {1'b0, window_count_q[lane]} + (WindowWidth + 1)'(add_q[lane]);
        mark[lane] = over_q[lane] && !bad_q[lane] && link_in_l0 && (control.lane_error_limit != '0)
            && lanes_present[lane];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        corrected_q <= '0;
        window_count_q <= '0;
        over_q <= '0;
        marked_q <= 1'b0;
      end else begin
        marked_q <= mark != '0;
        for (int lane = 0; lane < LaneCount; lane++) begin
          if (control.lane_counts_clear) begin
            corrected_q[lane] <= '0;
          end else if (corrected_sum[lane][CorrectedWidth]) begin
            corrected_q[lane] <= '1;
          end else begin
            corrected_q[lane] <= corrected_sum[lane][CorrectedWidth-1:0];
          end

          // A marked lane starts its window again, so its old count cannot mark it twice
          if (window_end) begin
            window_count_q[lane] <= WindowWidth'(add_q[lane]);
          end else if (mark[lane]) begin
            window_count_q[lane] <= '0;
          end else if (window_sum[lane][WindowWidth]) begin
            window_count_q[lane] <= '1;
          end else begin
            window_count_q[lane] <= window_sum[lane][WindowWidth-1:0];
          end

          over_q[lane] <= !window_end && !mark[lane]
              && (window_count_q[lane] > WindowWidth'(control.lane_error_limit));
        end
      end
    end

    // Hold-off of a marked lane
    ikr_lane_mask_t lt0_run_q;
    logic [LaneCount-1:0][MarkWidth-1:0] marks_q;
    logic [LaneCount-1:0][HoldWidth-1:0] hold_us_q;
    ikr_lane_mask_t hold_done_q;
    ikr_lane_mask_t lane_event;
    logic [LaneCount-1:0][HoldWidth-1:0] hold_limit;

    always_comb begin
      for (int lane = 0; lane < LaneCount; lane++) begin
        lane_event[lane] = (block_done[lane] && !block_good[lane]) || lane_lost[lane];
        hold_limit[lane] = HoldWidth'(control.repair_time_us) << (marks_q[lane] - 1'b1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lt0_run_q <= '0;
        marks_q <= '0;
        hold_us_q <= '0;
        hold_done_q <= '0;
        bad_q <= '0;
      end else begin
        for (int lane = 0; lane < LaneCount; lane++) begin

          if (lane_event[lane]) begin
            lt0_run_q[lane] <= 1'b0;
          end else if (block_done[lane]) begin
            lt0_run_q[lane] <= (block_fields[lane].kind == LaneBlockLt0);
          end

          if (mark[lane]) begin
            bad_q[lane] <= 1'b1;
            if (marks_q[lane] != MarkWidth'(MarkShiftMax + 1)) begin
              marks_q[lane] <= marks_q[lane] + 1'b1;
            end
          end else if (bad_q[lane] && hold_done_q[lane] && lt0_run_q[lane] && !lane_event[lane]) begin
            bad_q[lane] <= 1'b0;
          end

          // Other good blocks pause the hold-off and a lane event starts it again. As with the
          // repair timer, one tick more than the limit is counted.
          if (!bad_q[lane] || mark[lane] || lane_event[lane]) begin
            hold_us_q[lane] <= '0;
          end else if (tick_us && lt0_run_q[lane] && hold_us_q[lane] != '1) begin
            hold_us_q[lane] <= hold_us_q[lane] + 1'b1;
          end
          hold_done_q[lane] <= bad_q[lane] && !mark[lane] && (hold_us_q[lane] > hold_limit[lane]);
        end
      end
    end

    assign bad_lanes = bad_q;
    assign lane_marked = marked_q;
    assign lane_corrected = corrected_q;

`ifndef SYNTHESIS
    for (genvar lane = 0; lane < LaneCount; lane++) begin : g_checks
      a_corrected_saturates :
      assert property (@(posedge clk) disable iff (!rst_n)
          corrected_q[lane] == '1 && !control.lane_counts_clear |=> corrected_q[lane] == '1);
      a_window_saturates :
      assert property (@(posedge clk) disable iff (!rst_n)
          window_count_q[lane] == '1 && !window_end && !mark[lane] |=> window_count_q[lane] == '1);
      a_marked_counted :
      assert property (@(posedge clk) disable iff (!rst_n) bad_q[lane] |-> marks_q[lane] != '0);
      a_marks_saturate :
      assert property (@(posedge clk) disable iff (!rst_n)
          marks_q[lane] <= MarkWidth'(MarkShiftMax + 1));
    end
    a_mark_in_l0 :
    assert property (@(posedge clk) disable iff (!rst_n) mark != '0 |-> link_in_l0);
`endif
  end else begin : g_lite
    assign bad_lanes = '0;
    assign lane_marked = 1'b0;
    assign lane_corrected = '0;

    logic unused_inputs;
    assign unused_inputs = ^{clk, rst_n, control, lanes_present, tick_us, link_in_l0, choice, fec_fix,
        block_done, block_good, block_fields, lane_lost};
  end

endmodule
