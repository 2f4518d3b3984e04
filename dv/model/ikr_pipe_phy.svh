// PIPE PHY model: striping, data valid gaps, lock, electrical idle and PHY status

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

  // Transmit side capture
  ikr_flit_t capture;
  int capture_beat = -1;
  int unsigned misaligned_beats;
  int unsigned transmit_gaps;
  int unsigned unknown_beats;

  // Receive side drive
  ikr_flit_t driving;
  int drive_beat = -1;
  int unsigned slot_beats;
  int unsigned lock_count;
  int unsigned status_count;
  logic last_phy_reset_n;
  logic [1:0] last_power_down;
  bit status_pulse;

  longint unsigned cycle;

  function new(string name, virtual ikr_pipe_if vif, ikr_channel to_partner,
               ikr_channel from_partner, ikr_link_partner partner);
    this.name = name;
    this.vif = vif;
    this.to_partner = to_partner;
    this.from_partner = from_partner;
    this.partner = partner;
  endfunction

  function void drive_idle();
    vif.rx.data <= '0;
    vif.rx.data_valid <= 1'b0;
    vif.rx.start_flit <= 1'b0;
  endfunction

  // Sample the design's transmit beat
  function void sample_tx();
    ikr_pipe_tx_t tx;
    tx = vif.tx;
    // PHY reset or electrical idle ends the transmit stream, so a flit it cut is dropped
    if (tx.phy_reset_n !== 1'b1 || tx.elec_idle === 1'b1) capture_beat = -1;
    if (tx.phy_reset_n === 1'b1 && tx.elec_idle === 1'b0 && tx.data_valid !== 1'b1 && capture_beat > 0) begin
      transmit_gaps++;
      if (transmit_gaps <= 4)
        ikr_model_error($sformatf(
                        "%s: transmit data valid low inside a flit, beat %0d", name, capture_beat));
    end
    if (tx.phy_reset_n !== 1'b1 || tx.elec_idle === 1'b1 || tx.data_valid !== 1'b1) return;
    if ($isunknown({tx.data, tx.start_flit})) begin
      unknown_beats++;
      if (unknown_beats <= 4)
        ikr_model_error($sformatf("%s: transmit beat with unknown bits", name));
    end
    if (tx.start_flit === 1'b1) begin
      if (capture_beat > 0) misaligned_beats++;
      capture_beat = 0;
    end
    if (capture_beat < 0) begin
      misaligned_beats++;
      return;
    end
    ikr_flit_codec::unstripe(capture, capture_beat, tx.data);
    capture_beat++;
    if (capture_beat == FlitBeats) begin
      capture_beat = -1;
      to_partner.push(capture, cycle);
    end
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
    bit active;
    bit gap;
    ikr_flit_t built;
    cycle++;
    partner.design_activity(vif.tx.phy_reset_n === 1'b1 && vif.tx.elec_idle === 1'b0 && !link_down);
    sample_tx();
    drive_status();
    partner.receive_due(cycle);

    active = partner.transmitting() && !link_down && vif.tx.phy_reset_n === 1'b1;
    if (!active) begin
      lock_count = 0;
      drive_beat = -1;
      vif.rx.elec_idle <= '1;
      vif.rx.valid <= '0;
      drive_idle();
      return;
    end
    vif.rx.elec_idle <= '0;
    if (lock_count < lock_cycles) lock_count++;
    vif.rx.valid <= (lock_count >= lock_cycles) ? '1 : '0;

    // The partner makes one flit per four beats that are not gaps
    gap = $urandom_range(999) < gap_rate;
    if (gap) begin
      drive_idle();
      return;
    end
    if (slot_beats == 0) begin
      built = partner.build_flit(cycle);
      from_partner.push(built, cycle, int'(partner.built_cause));
    end
    slot_beats = (slot_beats + 1) % FlitBeats;

    if (drive_beat < 0 && from_partner.pop(cycle, driving)) drive_beat = 0;
    if (drive_beat < 0) begin
      drive_idle();
      return;
    end
    vif.rx.data <= ikr_flit_codec::stripe(driving, drive_beat);
    vif.rx.data_valid <= 1'b1;
    vif.rx.start_flit <= drive_beat == 0;
    drive_beat = (drive_beat + 1) % FlitBeats;
    if (drive_beat == 0) drive_beat = -1;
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
