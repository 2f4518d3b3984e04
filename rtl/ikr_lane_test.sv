// Lane test handshake of one port. We count good blocks per lane to build the receive mask, send
// it in LT1, freeze it with our cap once it has been stable or the partner's LT2 shows up, and
// then send LT2 until every frozen lane has brought 8 matching LT2 and we have sent 16. The width
// decision over both frozen masks and caps is registered at the end.
module ikr_lane_test
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic lane_test_start,
    input logic lane_test_active,
    input logic long_request,
    input ikr_lane_mask_t bad_lanes,
    input ikr_lane_mask_t block_done,
    input ikr_lane_mask_t block_good,
    input ikr_lane_block_t [LaneCount-1:0] block_fields,
    input logic block_sent,
    input logic blocks_on,
    output ikr_lane_block_t block,
    output ikr_lane_mask_t lane_good,
    output ikr_lane_mask_t receive_live,
    output logic test_end,
    output ikr_lane_choice_t decision,
    output ikr_lane_mask_t frozen_mask,
    output ikr_lane_mask_t partner_mask,
    output logic long_test
);

  localparam int unsigned GoodWidth = $clog2(LaneGoodBlocks + 1);
  localparam int unsigned LongBlocks = 1024;
  localparam int unsigned StableWidth = $clog2(LongBlocks + 1);
  localparam int unsigned SentTarget = 16;
  localparam int unsigned SentWidth = $clog2(SentTarget + 1);

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseLt1,
    PhaseLt2,
    PhaseEnded
  } phase_e;

  // Fields an LT2 must repeat to count
  typedef struct packed {
    ikr_lane_mask_t mask;
    logic [7:0]     width_cap;
    logic           long_test;
  } partner_values_t;

  phase_e phase_q;
  logic   start_q;
  logic   clear;
  logic   long_q;

  // A block finished in the start cycle was received before the lane test, so the cycle after
  // the start clears the counts again
  assign clear = lane_test_start || start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= lane_test_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Received blocks
  // ---------------------------------------------------------------------------
  ikr_lane_mask_t seen_good;
  ikr_lane_mask_t seen_event;
  ikr_lane_mask_t seen_lt2;
  ikr_lane_mask_t seen_long_lt1;
  partner_values_t [LaneCount-1:0] seen_values;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      seen_good[lane] = block_done[lane] && block_good[lane];
      seen_event[lane] = block_done[lane] && !block_good[lane];
      seen_lt2[lane] = seen_good[lane] && (block_fields[lane].kind == LaneBlockLt2);
      seen_long_lt1[lane] = seen_good[lane] && (block_fields[lane].kind == LaneBlockLt1)
          && block_fields[lane].long_test;
      seen_values[lane] = '{
          mask: block_fields[lane].mask,
          width_cap: block_fields[lane].width_cap,
          long_test: block_fields[lane].long_test
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Good counts and receive mask
  // ---------------------------------------------------------------------------
  logic [LaneCount-1:0][GoodWidth-1:0] good_count_q;
  ikr_lane_mask_t dropped_q;
  ikr_lane_mask_t mask_last_q;
  logic mask_changed;
  logic in_test;

  assign in_test = phase_q inside {PhaseLt1, PhaseLt2};

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      lane_good[lane] = (good_count_q[lane] == GoodWidth'(LaneGoodBlocks));
    end
  end

  // The partner's LT0 keep arriving for a round trip after our entry, so in the lane test they
  // count for nothing, or we would freeze a mask before its LT1 arrive
  ikr_lane_mask_t stale_lt0;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      stale_lt0[lane] = in_test && (block_fields[lane].kind == LaneBlockLt0);
    end
  end

  assign receive_live = lane_good & ~bad_lanes & ~dropped_q;
  assign mask_changed = (receive_live != mask_last_q);

  // Counts run outside the lane test too, where the repair view reads them on LT0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_count_q <= '0;
      dropped_q <= '0;
      mask_last_q <= '0;
    end else begin
      mask_last_q <= receive_live;
      if (clear) begin
        good_count_q <= '0;
        dropped_q <= '0;
      end else begin
        for (int lane = 0; lane < LaneCount; lane++) begin
          if (seen_event[lane]) begin
            good_count_q[lane] <= '0;
          end else if (seen_good[lane] && !lane_good[lane] && !stale_lt0[lane]) begin
            good_count_q[lane] <= good_count_q[lane] + 1'b1;
          end
        end
        // A long test drops a lane that fails once it has been good. Lanes still counting up
        // are not dropped, because every lane fails blocks while the partner switches over.
        if (long_q && in_test) begin
          dropped_q <= dropped_q | (seen_event & lane_good);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Freeze
  // ---------------------------------------------------------------------------
  logic [StableWidth-1:0] stable_count_q;
  logic [StableWidth-1:0] stable_limit;
  logic stable_q;
  logic freeze;

  assign stable_limit = long_q ? StableWidth'(LongBlocks) : StableWidth'(control.stable_blocks);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stable_count_q <= '0;
      stable_q <= 1'b0;
    end else begin
      if (clear || mask_changed || phase_q != PhaseLt1) begin
        stable_count_q <= '0;
      end else if (block_sent && blocks_on && stable_count_q != '1) begin
        stable_count_q <= stable_count_q + 1'b1;
      end
      stable_q <= !clear && !mask_changed && (phase_q == PhaseLt1)
          && (stable_count_q >= stable_limit);
    end
  end

  // After an unfreeze only the stable count freezes again. A partner LT2 would refreeze us at
  // once on the old values, which the partner may already have counted toward its end.
  logic refreezing_q;

  assign freeze = (phase_q == PhaseLt1) && !clear && (receive_live != '0)
      && ((stable_q && !mask_changed) || (!long_q && !refreezing_q && (seen_lt2 != '0)));

  // ---------------------------------------------------------------------------
  // LT2 from the partner
  // ---------------------------------------------------------------------------
  // Blocks are compared with the kept values one cycle after they arrive and counted in the
  // next. Blocks come at least four cycles apart, so the kept values are settled by then.
  ikr_lane_mask_t frozen_q;
  ikr_width_e frozen_cap_q;
  partner_values_t kept_q;
  logic kept_valid_q;
  logic [LaneCount-1:0][GoodWidth-1:0] lt2_count_q;
  ikr_lane_mask_t lt2_full;
  logic lt2_seen_q;
  logic [SentWidth-1:0] sent_q;
  logic sent_full;

  ikr_lane_mask_t repeated;
  ikr_lane_mask_t newcomers;
  partner_values_t replacement;

  always_comb begin
    replacement = '0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      repeated[lane]  = seen_lt2[lane] && kept_valid_q && (seen_values[lane] == kept_q);
      newcomers[lane] = seen_lt2[lane] && frozen_q[lane] && !repeated[lane];
    end
    for (int lane = LaneCount - 1; lane >= 0; lane--) begin
      if (newcomers[lane]) begin
        replacement = seen_values[lane];
      end
    end
  end

  logic check_valid_q;
  ikr_lane_mask_t check_done_q;
  ikr_lane_mask_t check_match_q;
  logic check_event_q;
  logic check_new_q;
  partner_values_t check_values_q;
  logic unfreeze;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      check_done_q <= '0;
      check_match_q <= '0;
      check_event_q <= 1'b0;
      check_new_q <= 1'b0;
      check_values_q <= '0;
    end else begin
      check_valid_q <= (phase_q == PhaseLt2) && !clear && !unfreeze && (block_done != '0);
      check_done_q <= block_done & frozen_q;
      check_match_q <= repeated;
      check_event_q <= (seen_event & frozen_q) != '0;
      check_new_q <= newcomers != '0;
      check_values_q <= replacement;
    end
  end

  // Once every frozen lane has its run of LT2 the run stays reached, as the TS2 run of config
  // does, because the partner's flits can follow its last LT2 within the same block time
  logic run_reached_q;

  assign unfreeze = check_valid_q && (phase_q == PhaseLt2) && check_event_q && !run_reached_q;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      lt2_full[lane] = (lt2_count_q[lane] == GoodWidth'(LaneGoodBlocks));
    end
  end

  assign sent_full = (sent_q == SentWidth'(SentTarget));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q <= '0;
      kept_valid_q <= 1'b0;
      lt2_count_q <= '0;
      lt2_seen_q <= 1'b0;
      sent_q <= '0;
    end else if (clear || unfreeze || freeze || !lane_test_active) begin
      kept_q <= '0;
      kept_valid_q <= 1'b0;
      lt2_count_q <= '0;
      lt2_seen_q <= freeze && (seen_lt2 != '0);
      sent_q <= '0;
    end else if (phase_q == PhaseLt2) begin
      if (seen_lt2 != '0) begin
        lt2_seen_q <= 1'b1;
      end
      if (lt2_seen_q && block_sent && blocks_on && !sent_full) begin
        sent_q <= sent_q + 1'b1;
      end

      if (!run_reached_q && check_valid_q && check_new_q) begin
        kept_q <= check_values_q;
        kept_valid_q <= 1'b1;
        lt2_count_q <= '0;
      end else if (!run_reached_q && check_valid_q) begin
        for (int lane = 0; lane < LaneCount; lane++) begin
          if (check_done_q[lane] && !check_match_q[lane]) begin
            lt2_count_q[lane] <= '0;
          end else if (check_done_q[lane] && !lt2_full[lane]) begin
            lt2_count_q[lane] <= lt2_count_q[lane] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase, end and decision
  // ---------------------------------------------------------------------------
  logic all_counted;
  logic finish;
  logic end_q;
  ikr_lane_choice_t decision_q;
  ikr_lane_mask_t frozen_status_q;
  ikr_lane_mask_t partner_status_q;

  assign all_counted = ((lt2_full | ~frozen_q) == '1);
  assign finish = (phase_q == PhaseLt2) && !clear && !unfreeze && (all_counted || run_reached_q)
      && sent_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_reached_q <= 1'b0;
      refreezing_q  <= 1'b0;
    end else begin
      if (clear || !lane_test_active || phase_q != PhaseLt2) begin
        run_reached_q <= 1'b0;
      end else if (all_counted && kept_valid_q) begin
        run_reached_q <= 1'b1;
      end

      if (clear || !lane_test_active) begin
        refreezing_q <= 1'b0;
      end else if (unfreeze) begin
        refreezing_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PhaseIdle;
      frozen_q <= '0;
      frozen_cap_q <= WidthX8;
      long_q <= 1'b0;
      end_q <= 1'b0;
      decision_q <= '{width: WidthNone, group: '0};
      frozen_status_q <= '0;
      partner_status_q <= '0;
    end else begin
      end_q <= 1'b0;

      if (lane_test_start) begin
        long_q <= long_request;
      end else if (phase_q == PhaseLt1 && seen_long_lt1 != '0) begin
        long_q <= 1'b1;
      end

      if (!lane_test_active) begin
        phase_q  <= PhaseIdle;
        frozen_q <= '0;
      end else if (lane_test_start) begin
        phase_q  <= PhaseLt1;
        frozen_q <= '0;
      end else if (freeze) begin
        phase_q <= PhaseLt2;
        frozen_q <= receive_live;
        frozen_cap_q <= control.max_width;
      end else if (unfreeze) begin
        phase_q  <= PhaseLt1;
        frozen_q <= '0;
      end else if (finish) begin
        phase_q <= PhaseEnded;
        end_q <= 1'b1;
        decision_q <= ikr_width_decision(
            frozen_q, frozen_cap_q, kept_q.mask, ikr_lanes_width(kept_q.width_cap)
        );
        frozen_status_q <= frozen_q;
        partner_status_q <= kept_q.mask;
      end
    end
  end

  assign test_end = end_q;
  assign decision = decision_q;
  assign frozen_mask = frozen_status_q;
  assign partner_mask = partner_status_q;
  assign long_test = long_q;

  // ---------------------------------------------------------------------------
  // Block to send
  // ---------------------------------------------------------------------------
  logic send_lt2;

  assign send_lt2 = (phase_q inside {PhaseLt2, PhaseEnded}) && !lane_test_start;

  always_comb begin
    block = '0;
    block.kind = send_lt2 ? LaneBlockLt2 : LaneBlockLt1;
    block.link_number = control.link_number;
    if (send_lt2) begin
      block.mask = frozen_q;
      block.width_cap = 8'(ikr_width_lanes(frozen_cap_q));
    end else begin
      block.mask = lane_test_start ? '0 : receive_live;
      block.width_cap = 8'(ikr_width_lanes(control.max_width));
    end
    block.long_test = lane_test_start ? long_request : long_q;
  end

`ifndef SYNTHESIS
  a_frozen_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_q inside {PhaseLt2, PhaseEnded} |-> frozen_q != '0);
  a_end_counted :
  assert property (@(posedge clk) disable iff (!rst_n) end_q |-> $past(
      (all_counted || run_reached_q) && sent_full && phase_q == PhaseLt2
  ));
  a_reached_was_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      run_reached_q
  ) |-> $past(
      all_counted && kept_valid_q
  ));
  a_choice_inside_masks :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_q && decision_q.width != WidthNone
      |-> (ikr_group_mask(
      decision_q
  ) & ~(frozen_q & kept_q.mask)) == '0);
  a_choice_inside_caps :
  assert property (@(posedge clk) disable iff (!rst_n) end_q |-> decision_q.width <= frozen_cap_q);
  a_bad_lanes_out :
  assert property (@(posedge clk) disable iff (!rst_n) (receive_live & bad_lanes) == '0);
  a_frozen_inside_live :
  assert property (@(posedge clk) disable iff (!rst_n) freeze |-> receive_live != '0);
  a_lt2_only_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) (lt2_count_q != '0) |-> kept_valid_q);
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_saturate
    a_good_count_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        good_count_q[lane] <= GoodWidth'(LaneGoodBlocks));
    a_lt2_count_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        lt2_count_q[lane] <= GoodWidth'(LaneGoodBlocks));
    a_lt2_count_frozen :
    assert property (@(posedge clk) disable iff (!rst_n)
        !frozen_q[lane] |-> lt2_count_q[lane] == '0);
  end
  a_sent_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) sent_q <= SentWidth'(SentTarget));
`endif

endmodule
