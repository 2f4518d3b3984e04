// PIPE PHY model of one port: lanes both ways, data valid gaps, lock, electrical idle, PHY status

// Partners on the port's eight lanes
typedef enum int {
  BoardX8,    // one x8 partner on every lane, the link A side
  BoardTwoX4  // an x4 partner on lanes 0-3 (link A side) and one on lanes 4-7 (link B side)
} ikr_board_e;

class ikr_pipe_phy;
  localparam int unsigned SideCount = LinkCount;
  localparam ikr_lane_mask_t LowLanes = ikr_lane_mask_t'((1 << GroupLanes) - 1);
  localparam int unsigned GangSettleCycles = 4;

  virtual ikr_pipe_if vif;
  string name;
  ikr_board_e board = BoardX8;

  // Link A side, the whole board when it is one x8 partner
  ikr_channel to_partner;
  ikr_channel from_partner;
  ikr_link_partner partner;

  // Link B side, on a board of two x4 partners only
  ikr_channel to_partner_b;
  ikr_channel from_partner_b;
  ikr_link_partner partner_b;

  // Knobs
  int unsigned gap_rate = 0;  // receive data valid low cycles, per 1,000, on each side
  int unsigned lock_cycles = 16;
  int unsigned status_cycles = 8;
  bit link_down = 1'b0;  // the link A side, or the whole x8 board, loses lock and goes idle
  bit link_down_b = 1'b0;
  bit group_offset = 1'b0;  // unbifurcated, group 1 reaches the design a cycle after group 0

  // Lane faults per direction, to_port = 1 for the partner's transmit lanes, by port lane
  int unsigned corrupted_bytes[2][LaneCount];

  // Design transmit checks
  int unsigned misaligned_beats;
  int unsigned transmit_gaps;
  int unsigned unknown_beats;
  int unsigned gang_mismatches;  // unbifurcated cycles whose group 1 differs from group 0

  // Receive side drive, per group
  int unsigned status_count[GroupCount];
  logic last_phy_reset_n[GroupCount];
  logic [1:0] last_power_down[GroupCount];
  bit status_pulse[GroupCount];
  bit was_active[SideCount];
  int unsigned unbifurcated_cycles;
  ikr_pipe_rx_t held_rx;

  longint unsigned cycle;

  function new(string name, virtual ikr_pipe_if vif, ikr_channel to_partner,
               ikr_channel from_partner, ikr_link_partner partner);
    this.name = name;
    this.vif = vif;
    this.to_partner = to_partner;
    this.from_partner = from_partner;
    this.partner = partner;
    partner.set_tx_channel(from_partner);
    partner.lanes.rx_from_wire = 0;
  endfunction

  function void add_link_b(ikr_channel to_partner_b, ikr_channel from_partner_b,
                           ikr_link_partner partner_b);
    this.to_partner_b = to_partner_b;
    this.from_partner_b = from_partner_b;
    this.partner_b = partner_b;
    partner_b.set_tx_channel(from_partner_b);
    partner_b.lanes.rx_from_wire = 0;
  endfunction

  // An x4 partner has no wire on its lanes 4 to 7
  function void set_board(ikr_board_e board);
    ikr_lane_mask_t present = board == BoardX8 ? '1 : LowLanes;
    this.board = board;
    to_partner.lanes_present = present;
    from_partner.lanes_present = present;
    if (partner_b != null) begin
      to_partner_b.lanes_present   = LowLanes;
      from_partner_b.lanes_present = LowLanes;
    end
  endfunction

  function int unsigned side_count();
    return board == BoardTwoX4 && partner_b != null ? 2 : 1;
  endfunction

  function ikr_link_partner side_partner(int side);
    return side == LinkA ? partner : partner_b;
  endfunction

  function ikr_channel side_channel(int side, bit to_port);
    if (side == LinkA) return to_port ? from_partner : to_partner;
    return to_port ? from_partner_b : to_partner_b;
  endfunction

  function bit side_down(int side);
    return side == LinkA ? link_down : link_down_b;
  endfunction

  // Port lane to the side that owns it and the side's own lane number
  function void lane_side(int unsigned lane, output int side, output int unsigned side_lane);
    side = LinkA;
    side_lane = lane;
    if (side_count() == 2 && lane >= GroupLanes) begin
      side = LinkB;
      side_lane = lane - GroupLanes;
    end
  endfunction

  function ikr_channel lanes_of(bit to_port);
    return side_channel(LinkA, to_port);
  endfunction

  function void set_lane_fault(bit to_port, int unsigned lane, ikr_lane_fault_e fault,
                               int unsigned bit_error_ppm = 0);
    int side;
    int unsigned side_lane;
    lane_side(lane, side, side_lane);
    side_channel(side, to_port).set_lane_fault(side_lane, fault, bit_error_ppm);
  endfunction

  function void set_lane_bursts(bit to_port, int unsigned lane,
                                int unsigned bursts_per_10000_cycles, int unsigned burst_bytes);
    int side;
    int unsigned side_lane;
    lane_side(lane, side, side_lane);
    side_channel(side, to_port).set_lane_bursts(side_lane, bursts_per_10000_cycles, burst_bytes);
  endfunction

  function void heal_lane(bit to_port, int unsigned lane);
    int side;
    int unsigned side_lane;
    lane_side(lane, side, side_lane);
    side_channel(side, to_port).heal_lane(side_lane);
  endfunction

  function void clear_lane_counts();
    for (int side = 0; side < SideCount; side++) begin
      if (side_partner(side) == null) continue;
      side_channel(side, 0).clear_lane_counts();
      side_channel(side, 1).clear_lane_counts();
    end
    foreach (corrupted_bytes[d, lane]) corrupted_bytes[d][lane] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Groups and sides
  // ---------------------------------------------------------------------------
  function ikr_port_mode_e mode();
    return vif.port_tx.mode === ModeBifurcated ? ModeBifurcated : ModeX8;
  endfunction

  // Group whose framing and PHY controls a side takes from the design: one ganged group
  // unbifurcated, else its own. An x8 partner on a bifurcated port frames on link A's group.
  function int unsigned side_group(int side);
    return mode() == ModeBifurcated && side_count() == 2 ? side : 0;
  endfunction

  // Port lanes of a side, moved to its own lanes
  function bit [BeatWidth-1:0] side_lanes(int side, bit [BeatWidth-1:0] data);
    if (side_count() == 1) return data;
    if (side == LinkA) return data & {{(BeatWidth / 2) {1'b0}}, {(BeatWidth / 2) {1'b1}}};
    return data >> (BeatWidth / 2);
  endfunction

  // Lanes of the side whose transmitter in the design is out of reset and electrical idle. Only an
  // x8 board on a bifurcated port spans two groups.
  function ikr_lane_mask_t live_lanes(int side);
    ikr_pipe_tx_t   tx = vif.port_tx;
    ikr_lane_mask_t live = '1;
    if (side_count() == 1 && mode() == ModeBifurcated &&
        !(tx.phy_reset_n[1] === 1'b1 && tx.elec_idle[1] === 1'b0))
      live = LowLanes;
    return live;
  endfunction

  // The design's transmit cycle, as the side's lanes carry it
  function ikr_lane_cycle_t sample_tx(int side, bit active);
    ikr_pipe_tx_t tx = vif.port_tx;
    int unsigned group = side_group(side);
    ikr_lane_cycle_t sent = ikr_lane_idle();
    if (!active || tx.data_valid[group] !== 1'b1) return sent;
    if ($isunknown({tx.data, tx.start_flit[group]})) begin
      unknown_beats++;
      if (unknown_beats <= 4)
        ikr_model_error($sformatf("%s: transmit beat with unknown bits", name));
    end
    sent.data = side_lanes(side, tx.data);
    sent.data_valid = 1;
    sent.start_flit = tx.start_flit[group] === 1'b1;
    return sent;
  endfunction

  // Unbifurcated, both groups carry the same framing and PHY controls
  function void check_gang();
    ikr_pipe_tx_t tx = vif.port_tx;
    if (mode() != ModeX8) begin
      unbifurcated_cycles = 0;
      return;
    end
    if (unbifurcated_cycles < GangSettleCycles) begin
      unbifurcated_cycles++;
      return;
    end
    if ($isunknown({tx.data_valid, tx.start_flit, tx.elec_idle, tx.power_down, tx.phy_reset_n}))
      return;
    if (tx.data_valid[0] != tx.data_valid[1] || tx.elec_idle[0] != tx.elec_idle[1] ||
        tx.power_down[0] != tx.power_down[1] || tx.phy_reset_n[0] != tx.phy_reset_n[1] ||
        (tx.data_valid[0] && tx.start_flit[0] != tx.start_flit[1])) begin
      gang_mismatches++;
      if (gang_mismatches <= 4)
        ikr_model_error($sformatf(
                        "%s: unbifurcated groups differ, valid %b start %b idle %b power %b reset %b",
                        name,
                        tx.data_valid,
                        tx.start_flit,
                        tx.elec_idle,
                        tx.power_down,
                        tx.phy_reset_n
                        ));
    end
  endfunction

  // PHY status of a group: high in PHY reset, then a pulse on each power state change
  function logic group_status(int unsigned group);
    ikr_pipe_tx_t tx = vif.port_tx;
    logic status = 1'b0;
    if (tx.phy_reset_n[group] !== 1'b1) status_count[group] = 0;
    else if (status_count[group] < status_cycles) status_count[group]++;
    if (tx.phy_reset_n[group] !== 1'b1 || status_count[group] < status_cycles) status = 1'b1;
    if (tx.phy_reset_n[group] === 1'b1 && last_phy_reset_n[group] === 1'b1 &&
        tx.power_down[group] !== last_power_down[group])
      status_pulse[group] = 1'b1;
    else if (status_pulse[group]) begin
      status = 1'b1;
      status_pulse[group] = 1'b0;
    end
    last_phy_reset_n[group] = tx.phy_reset_n[group];
    last_power_down[group]  = tx.power_down[group];
    return status;
  endfunction

  // ---------------------------------------------------------------------------
  // One clock of the model
  // ---------------------------------------------------------------------------
  function void step();
    ikr_lane_view_t view[SideCount];
    ikr_pipe_tx_t tx = vif.port_tx;
    ikr_pipe_rx_t rx;
    int unsigned sides = side_count();
    cycle++;
    check_gang();

    // Design to partner
    for (int side = 0; side < sides; side++) begin
      ikr_link_partner side_model = side_partner(side);
      ikr_channel channel = side_channel(side, 0);
      int unsigned group = side_group(side);
      bit design_active = tx.phy_reset_n[group] === 1'b1 && tx.elec_idle[group] === 1'b0 &&
          !side_down(
          side
      );
      ikr_lane_cycle_t sent;
      ikr_lane_view_t down_view;
      side_model.now_cycle = cycle;
      side_model.design_activity(design_active);
      channel.lock_cycles = lock_cycles;
      sent = sample_tx(side, design_active);
      channel.tap(sent, design_active, cycle);
      down_view = channel.carry(sent, design_active, live_lanes(side));
      side_model.receive_cycle(down_view, cycle);
      side_model.receive_due(cycle);
    end
    for (int g = 0; g < GroupCount; g++) rx.phy_status[g] = group_status(g);

    // Partner to design; a gap holds every lane of the side back a cycle
    for (int side = 0; side < sides; side++) begin
      ikr_link_partner side_model = side_partner(side);
      ikr_channel channel = side_channel(side, 1);
      bit active = side_model.transmitting() && !side_down(
          side
      ) && tx.phy_reset_n[side_group(
          side
      )] === 1'b1;
      ikr_lane_cycle_t sent = ikr_lane_idle();
      if (active) sent = side_model.transmit_cycle(cycle, $urandom_range(999) < gap_rate);
      else if (was_active[side]) side_model.lanes.transmit_stopped();
      was_active[side] = active;
      channel.lock_cycles = lock_cycles;
      view[side] = channel.carry(sent, active);
    end
    compose_rx(view, rx);
    drive_rx(rx);

    misaligned_beats = 0;
    transmit_gaps = 0;
    for (int side = 0; side < sides; side++) begin
      misaligned_beats += side_partner(side).lanes.misaligned_cycles;
      transmit_gaps += side_partner(side).lanes.transmit_gaps;
    end
    for (int lane = 0; lane < LaneCount; lane++) begin
      int side;
      int unsigned side_lane;
      lane_side(lane, side, side_lane);
      for (int d = 0; d < 2; d++) begin
        ikr_channel channel = side_channel(side, d);
        corrupted_bytes[d][lane] = channel.corrupted_bytes[side_lane];
      end
    end
  endfunction

  // Lanes 4 to 7 come from link B's side, framing per group from the side that owns it
  function void compose_rx(const ref ikr_lane_view_t view[SideCount], ref ikr_pipe_rx_t rx);
    int high = side_count() == 2 ? LinkB : LinkA;
    int high_framing = mode() == ModeBifurcated ? high : LinkA;
    rx.data = view[LinkA].data;
    rx.valid = view[LinkA].valid;
    rx.elec_idle = view[LinkA].elec_idle;
    if (high == LinkB) begin
      rx.data[BeatWidth-1-:BeatWidth/2] = view[LinkB].data[BeatWidth/2-1:0];
      rx.valid[LaneCount-1-:GroupLanes] = view[LinkB].valid[GroupLanes-1:0];
      rx.elec_idle[LaneCount-1-:GroupLanes] = view[LinkB].elec_idle[GroupLanes-1:0];
    end
    rx.data_valid[0] = view[LinkA].data_valid;
    rx.start_flit[0] = view[LinkA].start_flit;
    rx.data_valid[1] = view[high_framing].data_valid;
    rx.start_flit[1] = view[high_framing].start_flit;
  endfunction

  // Group 1 of an unbifurcated port a cycle late, as from a PHY that deskews each group alone
  function void drive_rx(ikr_pipe_rx_t rx);
    ikr_pipe_rx_t late = rx;
    if (group_offset && mode() == ModeX8) begin
      late.data[BeatWidth-1-:BeatWidth/2] = held_rx.data[BeatWidth-1-:BeatWidth/2];
      late.valid[LaneCount-1-:GroupLanes] = held_rx.valid[LaneCount-1-:GroupLanes];
      late.elec_idle[LaneCount-1-:GroupLanes] = held_rx.elec_idle[LaneCount-1-:GroupLanes];
      late.data_valid[1] = held_rx.data_valid[1];
      late.start_flit[1] = held_rx.start_flit[1];
    end
    held_rx = rx;
    vif.port_rx <= late;
  endfunction

  function void drive_idle();
    ikr_pipe_rx_t rx;
    rx.data = '0;
    rx.data_valid = '0;
    rx.start_flit = '0;
    rx.elec_idle = '1;
    rx.valid = '0;
    rx.phy_status = '1;
    held_rx = rx;
    vif.port_rx <= rx;
  endfunction

  task run();
    for (int g = 0; g < GroupCount; g++) begin
      last_phy_reset_n[g] = 1'b0;
      last_power_down[g]  = PipePowerOff;
    end
    drive_idle();

    // A reset derived inside the design that starts at 0 from a random start state makes no edge,
    // so its flops hold their random values until the first clock edge. We sample the transmit
    // pins only after that edge, as the testbench does for its assertions.
    @(posedge vif.clk);
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask
endclass
