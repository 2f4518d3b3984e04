// PIPE PHY model: lanes both ways, data valid gaps, lock, electrical idle and PHY status

class ikr_pipe_phy;
  virtual ikr_pipe_if vif;
  ikr_channel to_partner;
  ikr_channel from_partner;
  ikr_link_partner partner;
  string name;

  // Knobs
  int unsigned gap_rate = 0;  // receive data valid low cycles, per 1,000
  int unsigned lock_cycles = 16;
  int unsigned status_cycles = 8;
  bit link_down = 1'b0;  // lose lock and go to electrical idle on every lane

  // Lane faults per direction, to_port = 1 for the partner's transmit lanes
  int unsigned corrupted_bytes[2][LaneCount];

  // Design transmit checks
  int unsigned misaligned_beats;
  int unsigned transmit_gaps;
  int unsigned unknown_beats;

  // Receive side drive
  int unsigned status_count;
  logic last_phy_reset_n;
  logic [1:0] last_power_down;
  bit status_pulse;
  bit was_active;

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

  function ikr_channel lanes_of(bit to_port);
    return to_port ? from_partner : to_partner;
  endfunction

  function void set_lane_fault(bit to_port, int unsigned lane, ikr_lane_fault_e fault,
                               int unsigned bit_error_ppm = 0);
    lanes_of(to_port).set_lane_fault(lane, fault, bit_error_ppm);
  endfunction

  function void set_lane_bursts(bit to_port, int unsigned lane,
                                int unsigned bursts_per_10000_cycles, int unsigned burst_bytes);
    lanes_of(to_port).set_lane_bursts(lane, bursts_per_10000_cycles, burst_bytes);
  endfunction

  function void heal_lane(bit to_port, int unsigned lane);
    lanes_of(to_port).heal_lane(lane);
  endfunction

  function void clear_lane_counts();
    to_partner.clear_lane_counts();
    from_partner.clear_lane_counts();
    foreach (corrupted_bytes[d, lane]) corrupted_bytes[d][lane] = 0;
  endfunction

  // The design's transmit cycle, as the lanes carry it
  function ikr_lane_cycle_t sample_tx(bit active);
    ikr_pipe_tx_t tx = vif.tx;
    ikr_lane_cycle_t sent = ikr_lane_idle();
    if (!active || tx.data_valid !== 1'b1) return sent;
    if ($isunknown({tx.data, tx.start_flit})) begin
      unknown_beats++;
      if (unknown_beats <= 4)
        ikr_model_error($sformatf("%s: transmit beat with unknown bits", name));
    end
    sent.data = tx.data;
    sent.data_valid = 1;
    sent.start_flit = tx.start_flit === 1'b1;
    return sent;
  endfunction

  // PHY status: high in PHY reset, then a pulse on each power state change
  function void drive_status();
    ikr_pipe_tx_t tx;
    logic status;
    tx = vif.tx;
    status = 1'b0;
    if (tx.phy_reset_n !== 1'b1) status_count = 0;
    else if (status_count < status_cycles) status_count++;
    if (tx.phy_reset_n !== 1'b1 || status_count < status_cycles) status = 1'b1;
    if (tx.phy_reset_n === 1'b1 && last_phy_reset_n === 1'b1 && tx.power_down !== last_power_down)
      status_pulse = 1'b1;
    else if (status_pulse) begin
      status = 1'b1;
      status_pulse = 1'b0;
    end
    last_phy_reset_n = tx.phy_reset_n;
    last_power_down  = tx.power_down;
    vif.rx.phy_status <= status;
  endfunction

  // One clock of the model
  function void step();
    bit design_active;
    bit active;
    bit gap;
    ikr_lane_view_t view;
    ikr_lane_cycle_t sent;
    cycle++;

    // Design to partner
    design_active = vif.tx.phy_reset_n === 1'b1 && vif.tx.elec_idle === 1'b0 && !link_down;
    partner.now_cycle = cycle;
    partner.design_activity(design_active);
    to_partner.lock_cycles = lock_cycles;
    sent = sample_tx(design_active);
    to_partner.tap(sent, design_active, cycle);
    view = to_partner.carry(sent, design_active);
    partner.receive_cycle(view, cycle);
    partner.receive_due(cycle);
    drive_status();

    // Partner to design; a gap holds every lane back a cycle
    active = partner.transmitting() && !link_down && vif.tx.phy_reset_n === 1'b1;
    sent   = ikr_lane_idle();
    if (active) begin
      gap  = $urandom_range(999) < gap_rate;
      sent = partner.transmit_cycle(cycle, gap);
    end else if (was_active) partner.lanes.transmit_stopped();
    was_active = active;
    from_partner.lock_cycles = lock_cycles;
    view = from_partner.carry(sent, active);
    vif.rx.data <= view.data;
    vif.rx.data_valid <= view.data_valid;
    vif.rx.start_flit <= view.start_flit;
    vif.rx.valid <= view.valid;
    vif.rx.elec_idle <= view.elec_idle;

    misaligned_beats = partner.lanes.misaligned_cycles;
    transmit_gaps = partner.lanes.transmit_gaps;
    for (int lane = 0; lane < LaneCount; lane++) begin
      corrupted_bytes[0][lane] = to_partner.corrupted_bytes[lane];
      corrupted_bytes[1][lane] = from_partner.corrupted_bytes[lane];
    end
  endfunction

  function void drive_idle();
    vif.rx.data <= '0;
    vif.rx.data_valid <= 1'b0;
    vif.rx.start_flit <= 1'b0;
  endfunction

  task run();
    last_phy_reset_n = 1'b0;
    last_power_down  = PipePowerOff;
    vif.rx.elec_idle <= '1;
    vif.rx.valid <= '0;
    vif.rx.phy_status <= 1'b1;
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
