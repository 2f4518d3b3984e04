// Lane steering of one port. It holds the port's effective mode on rst_n and takes a mode command
// only while both links are quiet, pulsing both cores' port reset when it does. Unbifurcated, all
// eight lanes go to and from the x8 core, with identical framing and PHY controls on both groups
// and receive framing taken from the core's active group. Bifurcated, group 0 belongs to the x8
// core and group 1 to the x4 core's lanes 0 to 3. Both directions are registered once.
module ikr_lane_steering
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,

    // Mode
    input  ikr_mode_command_t mode_command,
    output ikr_port_mode_e    mode,
    output logic              mode_refused,
    output logic              mode_reset,

    // Link state per core, index LinkA (x8 core) and LinkB (x4 core)
    input logic            [LinkCount-1:0] core_in_reset,
    input ikr_link_state_e [LinkCount-1:0] link_state,
    input logic            [LinkCount-1:0] link_enable,
    input logic            [LinkCount-1:0] link_disable,
    input logic            [LinkCount-1:0] host_idle,
    input logic            [LinkCount-1:0] core_outstanding,

    // Lane choice of the x8 core
    input ikr_width_e                  wide_width,
    input logic       [GroupWidth-1:0] wide_group,

    // Cores
    input  ikr_link_pipe_tx_t [LinkCount-1:0] core_tx,
    output ikr_link_pipe_rx_t [LinkCount-1:0] core_rx,

    // PIPE
    output ikr_pipe_tx_t pipe_tx,
    input  ikr_pipe_rx_t pipe_rx
);

  localparam int unsigned HalfWidth = BeatWidth / GroupCount;

  // The reset synchronizers take a one-cycle hold, but we keep it up for four so that both
  // steering registers carry only lanes of the new mode before either core leaves reset.
  localparam int unsigned ModeResetCycles = 4;

  // A framing mismatch at x8 takes lanes 4 to 7 out of lock for eight cycles. The lane unit's loss
  // rule needs four in a row, and eight also cover a whole lane test block on every lane.
  localparam int unsigned MismatchHoldCycles = 2 * LaneLossCycles;

  localparam int unsigned ResetCountWidth = $clog2(ModeResetCycles + 1);
  localparam int unsigned HoldCountWidth = $clog2(MismatchHoldCycles);

  // ---------------------------------------------------------------------------
  // Mode command
  // ---------------------------------------------------------------------------
  logic [LinkCount-1:0] link_off;
  logic [LinkCount-1:0] link_quiet;
  logic links_quiet;
  logic command_taken;
  ikr_port_mode_e mode_q;
  logic [ResetCountWidth-1:0] reset_count;

  always_comb begin
    for (int link = 0; link < LinkCount; link++) begin
      link_off[link] = core_in_reset[link]
          || ((link_state[link] inside {LinkDetect, LinkDisabled})
              && (!link_enable[link] || link_disable[link]));
      link_quiet[link] = link_off[link] && host_idle[link] && !core_outstanding[link];
    end
  end

  assign links_quiet   = &link_quiet;
  assign command_taken = mode_command.valid && links_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q      <= ModeX8;
      reset_count <= '0;
    end else if (command_taken) begin
      mode_q      <= mode_command.mode;
      reset_count <= ResetCountWidth'(ModeResetCycles);
    end else if (reset_count != '0) begin
      reset_count <= reset_count - 1'b1;
    end
  end

  // The refusal leaves in the command's cycle, so that the register file flags it in the same
  // cycle as a taken command changes the mode, and a read right after the write sees either.
  assign mode = mode_q;
  assign mode_refused = mode_command.valid && !links_quiet;
  assign mode_reset = (reset_count != '0);

  // ---------------------------------------------------------------------------
  // Receive framing of the x8 core
  // ---------------------------------------------------------------------------
  logic active_group;
  logic [GroupCount-1:0] group_start;
  logic framing_mismatch;
  logic [HoldCountWidth-1:0] hold_count;
  logic hold_upper;

  // Group 1 carries x4 on lanes 4 to 7 and x2 on lanes 4-5 or 6-7
  assign active_group = ((wide_width == WidthX4) && wide_group[0])
      || ((wide_width == WidthX2) && wide_group[1]);

  assign group_start = pipe_rx.data_valid & pipe_rx.start_flit;

  assign framing_mismatch = (mode_q == ModeX8) && (wide_width == WidthX8)
      && ((pipe_rx.data_valid[0] != pipe_rx.data_valid[1]) || (group_start[0] != group_start[1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count <= '0;
    end else if (framing_mismatch) begin
      hold_count <= HoldCountWidth'(MismatchHoldCycles - 1);
    end else if (hold_count != '0) begin
      hold_count <= hold_count - 1'b1;
    end
  end

  assign hold_upper = framing_mismatch || (hold_count != '0);

  // ---------------------------------------------------------------------------
  // Receive lanes
  // ---------------------------------------------------------------------------
  logic [LinkCount-1:0] rx_data_valid_next;
  logic [LinkCount-1:0] rx_start_flit_next;
  ikr_lane_mask_t [LinkCount-1:0] rx_valid_next;
  ikr_lane_mask_t [LinkCount-1:0] rx_elec_idle_next;
  logic [LinkCount-1:0] rx_phy_status_next;
  logic [LinkCount-1:0] rx_data_valid_q;
  logic [LinkCount-1:0] rx_start_flit_q;
  ikr_lane_mask_t [LinkCount-1:0] rx_valid_q;
  ikr_lane_mask_t [LinkCount-1:0] rx_elec_idle_q;
  logic [LinkCount-1:0] rx_phy_status_q;
  logic [LinkCount-1:0][BeatWidth-1:0] rx_data_q;

  always_comb begin
    // x8 core
    if (mode_q == ModeX8) begin
      rx_data_valid_next[LinkA] = pipe_rx.data_valid[active_group];
      rx_start_flit_next[LinkA] = pipe_rx.start_flit[active_group];
      rx_valid_next[LinkA] = pipe_rx.valid & {{GroupLanes{!hold_upper}}, {GroupLanes{1'b1}}};
      rx_elec_idle_next[LinkA] = pipe_rx.elec_idle;
    end else begin
      rx_data_valid_next[LinkA] = pipe_rx.data_valid[0];
      rx_start_flit_next[LinkA] = pipe_rx.start_flit[0];
      rx_valid_next[LinkA] = {{GroupLanes{1'b0}}, pipe_rx.valid[GroupLanes-1:0]};
      rx_elec_idle_next[LinkA] = {{GroupLanes{1'b1}}, pipe_rx.elec_idle[GroupLanes-1:0]};
    end
    rx_phy_status_next[LinkA] = pipe_rx.phy_status[0];

    // x4 core, idle while it is held in reset
    if (mode_q == ModeBifurcated) begin
      rx_data_valid_next[LinkB] = pipe_rx.data_valid[1];
      rx_start_flit_next[LinkB] = pipe_rx.start_flit[1];
      rx_valid_next[LinkB] = {{GroupLanes{1'b0}}, pipe_rx.valid[LaneCount-1:GroupLanes]};
      rx_elec_idle_next[LinkB] = {{GroupLanes{1'b1}}, pipe_rx.elec_idle[LaneCount-1:GroupLanes]};
      rx_phy_status_next[LinkB] = pipe_rx.phy_status[1];
    end else begin
      rx_data_valid_next[LinkB] = 1'b0;
      rx_start_flit_next[LinkB] = 1'b0;
      rx_valid_next[LinkB] = '0;
      rx_elec_idle_next[LinkB] = '1;
      rx_phy_status_next[LinkB] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_data_valid_q <= '0;
      rx_start_flit_q <= '0;
      rx_valid_q      <= '0;
      rx_elec_idle_q  <= '1;
      rx_phy_status_q <= '0;
    end else begin
      rx_data_valid_q <= rx_data_valid_next;
      rx_start_flit_q <= rx_start_flit_next;
      rx_valid_q      <= rx_valid_next;
      rx_elec_idle_q  <= rx_elec_idle_next;
      rx_phy_status_q <= rx_phy_status_next;
    end
  end

  // The x8 core's lanes 4 to 7 keep group 1 data when bifurcated, since they are absent there
  always_ff @(posedge clk) begin
    rx_data_q[LinkA] <= pipe_rx.data;
    rx_data_q[LinkB] <= {{HalfWidth{1'b0}}, pipe_rx.data[BeatWidth-1:HalfWidth]};
  end

  for (genvar link = 0; link < LinkCount; link++) begin : g_core_rx
    assign core_rx[link].data = rx_data_q[link];
    assign core_rx[link].data_valid = rx_data_valid_q[link];
    assign core_rx[link].start_flit = rx_start_flit_q[link];
    assign core_rx[link].valid = rx_valid_q[link];
    assign core_rx[link].elec_idle = rx_elec_idle_q[link];
    assign core_rx[link].phy_status = rx_phy_status_q[link];
  end

  // ---------------------------------------------------------------------------
  // Transmit lanes
  // ---------------------------------------------------------------------------
  ikr_link_pipe_tx_t [GroupCount-1:0] group_source;
  logic [BeatWidth-1:0] tx_data_next;
  logic [GroupCount-1:0] tx_data_valid_q;
  logic [GroupCount-1:0] tx_start_flit_q;
  logic [GroupCount-1:0] tx_elec_idle_q;
  logic [GroupCount-1:0][1:0] tx_power_down_q;
  logic [GroupCount-1:0] tx_phy_reset_n_q;
  logic [BeatWidth-1:0] tx_data_q;

  assign group_source[0] = core_tx[LinkA];
  assign group_source[1] = (mode_q == ModeX8) ? core_tx[LinkA] : core_tx[LinkB];

  assign tx_data_next = (mode_q == ModeX8) ? core_tx[LinkA].data
      : {core_tx[LinkB].data[HalfWidth-1:0], core_tx[LinkA].data[HalfWidth-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_data_valid_q  <= '0;
      tx_start_flit_q  <= '0;
      tx_elec_idle_q   <= '1;
      tx_power_down_q  <= {GroupCount{PipePowerOff}};
      tx_phy_reset_n_q <= '0;
    end else begin
      for (int group = 0; group < GroupCount; group++) begin
        tx_data_valid_q[group]  <= group_source[group].data_valid;
        tx_start_flit_q[group]  <= group_source[group].start_flit;
        tx_elec_idle_q[group]   <= group_source[group].elec_idle;
        tx_power_down_q[group]  <= group_source[group].power_down;
        tx_phy_reset_n_q[group] <= group_source[group].phy_reset_n;
      end
    end
  end

  always_ff @(posedge clk) begin
    tx_data_q <= tx_data_next;
  end

  assign pipe_tx.data = tx_data_q;
  assign pipe_tx.data_valid = tx_data_valid_q;
  assign pipe_tx.start_flit = tx_start_flit_q;
  assign pipe_tx.elec_idle = tx_elec_idle_q;
  assign pipe_tx.power_down = tx_power_down_q;
  assign pipe_tx.phy_reset_n = tx_phy_reset_n_q;
  assign pipe_tx.mode = mode_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial assert (MismatchHoldCycles >= LaneLossCycles);
  initial assert (ModeResetCycles >= 2);

  logic mode_was_x8;
  logic tx_groups_equal;
  logic x4_core_idle;
  logic upper_lanes_out;
  logic upper_lanes_idle;

  // Both lane registers follow the mode of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_was_x8 <= 1'b1;
    end else begin
      mode_was_x8 <= (mode_q == ModeX8);
    end
  end

  assign tx_groups_equal = (pipe_tx.data_valid[0] == pipe_tx.data_valid[1])
      && (pipe_tx.start_flit[0] == pipe_tx.start_flit[1])
      && (pipe_tx.elec_idle[0] == pipe_tx.elec_idle[1])
      && (pipe_tx.power_down[0] == pipe_tx.power_down[1])
      && (pipe_tx.phy_reset_n[0] == pipe_tx.phy_reset_n[1]);
  assign x4_core_idle = !core_rx[LinkB].data_valid && (core_rx[LinkB].valid == '0);
  assign upper_lanes_out = (core_rx[LinkA].valid[LaneCount-1:GroupLanes] == '0);
  assign upper_lanes_idle = (core_rx[LinkA].elec_idle[LaneCount-1:GroupLanes] == '1);

  a_mode_changes_on_command :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(mode_q) |-> $past(command_taken));

  a_command_resets_cores :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_taken |=> mode_reset [* ModeResetCycles]);

  a_refused_keeps_mode :
  assert property (@(posedge clk) disable iff (!rst_n) mode_refused |=> $stable(mode_q));

  a_mismatch_holds_upper_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      framing_mismatch |=> upper_lanes_out [* MismatchHoldCycles]);

  a_groups_ganged :
  assert property (@(posedge clk) disable iff (!rst_n) mode_was_x8 |-> tx_groups_equal);

  a_x4_core_idle_unbifurcated :
  assert property (@(posedge clk) disable iff (!rst_n) mode_was_x8 |-> x4_core_idle);

  a_wide_upper_lanes_absent_bifurcated :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mode_was_x8 |-> upper_lanes_out && upper_lanes_idle);
`endif

endmodule
