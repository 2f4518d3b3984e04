// Disable flits at the PIPE and partner restarts

// Transmit lanes and PHY controls of one link, recorded cycle by cycle and cut into flits at the
// width in use. Link B's lanes are read in its own numbers.
class ikr_disable_watch;
  localparam int unsigned DisableFlits = 16;
  localparam bit [7:0] KindTs1 = 8'h01;

  typedef struct {
    bit [BeatWidth-1:0] data;
    bit valid;
    bit start;
    bit idle;
    bit [1:0] power;
    bit reset_n;
  } cycle_t;

  typedef struct {
    int unsigned first;
    int unsigned last;
    bit complete;
    bit good;
    bit disable_start;  // its first cycle names a TS1 with the disable bit
    bit disable_ts1;  // complete, passes CRC, a TS1 with the disable bit
    bit [7:0] link_number;
    bit [7:0] lane_count;
    bit [7:0] control;
  } flit_t;

  virtual ikr_pipe_if vif;
  int link;
  bit fec_enable;
  cycle_t cycles[$];
  flit_t flits[$];
  bit done;
  int unsigned errors;
  string label;

  function new(string label, virtual ikr_pipe_if vif, int link, bit fec_enable);
    this.label = label;
    this.vif = vif;
    this.link = link;
    this.fec_enable = fec_enable;
  endfunction

  function void error(string what);
    errors++;
    $error("%s: %s", label, what);
  endfunction

  task record(int unsigned count);
    done = 0;
    cycles.delete();
    repeat (count) begin
      ikr_link_pipe_tx_t tx;
      cycle_t sample;
      @(posedge vif.clk);
      tx = vif.link_tx[link];
      sample.data = tx.data;
      sample.valid = tx.data_valid === 1'b1;
      sample.start = tx.start_flit === 1'b1;
      sample.idle = tx.elec_idle !== 1'b0;
      sample.power = tx.power_down;
      sample.reset_n = tx.phy_reset_n === 1'b1;
      cycles.push_back(sample);
    end
    done = 1;
  endtask

  // Flit byte i at width w on group g: lane w*g + (i mod w), byte (i div w) mod 8 of it, in cycle
  // i div 8w of the flit
  static function bit [7:0] flit_byte(const ref bit [BeatWidth-1:0] beats[$],
                                      input int unsigned lanes, input int unsigned group,
                                      input int unsigned index);
    int unsigned lane = lanes * group + index % lanes;
    return beats[index/(LaneBytes*lanes)][LaneWidth*lane+8*((index/lanes)%LaneBytes)+:8];
  endfunction

  function void close(const ref bit [BeatWidth-1:0] beats[$], input int unsigned first,
                      input int unsigned last, input int unsigned lanes, input int unsigned group);
    flit_t flit;
    ikr_flit_t bytes;
    ikr_codeword_status_e status[FecCodewords];
    ikr_link_control_t control;
    bit [7:0] control_byte;
    flit.first = first;
    flit.last = last;
    flit.complete = beats.size() == FlitBytes / (LaneBytes * lanes);
    if (beats.size() != 0) begin
      control_byte = flit_byte(beats, lanes, group, 3);
      flit.disable_start = flit_byte(beats, lanes, group, 0) == KindTs1 && control_byte[6];
    end
    if (flit.complete) begin
      for (int unsigned i = 0; i < FlitBytes; i++) bytes[i] = flit_byte(beats, lanes, group, i);
      flit.good = ikr_flit_codec::decode(bytes, fec_enable, status);
      control = ikr_flit_codec::get_control(bytes);
      flit.link_number = bytes[1];
      flit.lane_count = bytes[2];
      flit.control = bytes[3];
      flit.disable_ts1 = flit.good && control.flit_type == FlitTraining && bytes[0] == KindTs1 &&
          bytes[3][6];
    end
    flits.push_back(flit);
  endfunction

  // Flits and partial flits of the record; a valid cycle outside any flit is a partial flit too
  function void assemble(int unsigned lanes, int unsigned group);
    int unsigned flit_cycles = FlitBytes / (LaneBytes * lanes);
    bit [BeatWidth-1:0] beats[$];
    bit open;
    int unsigned first;
    flits.delete();
    foreach (cycles[c]) begin
      if (!cycles[c].valid) continue;
      if (cycles[c].start) begin
        if (open) close(beats, first, c - 1, lanes, group);
        open  = 1;
        first = c;
        beats.delete();
      end else if (!open) begin
        beats.delete();
        close(beats, c, c, lanes, group);
        continue;
      end
      beats.push_back(cycles[c].data);
      if (beats.size() == flit_cycles) begin
        close(beats, first, c, lanes, group);
        open = 0;
      end
    end
    if (open) close(beats, first, cycles.size() - 1, lanes, group);
  endfunction

  // From the first disable flit on: exactly 16 whole TS1 with the disable bit at the width in use,
  // sent at P0 without electrical idle, then electrical idle with data valid low, then power off
  function void check(int unsigned lanes, int unsigned group, bit [7:0] link_number);
    int first = -1;
    int unsigned started;
    int unsigned whole;
    int unsigned other;
    int unsigned last;
    int idle_rise = -1;
    int power_off = -1;
    int unsigned valid_after;
    int unsigned valid_idle;
    int unsigned kept;
    assemble(lanes, group);
    foreach (flits[f])
    if (flits[f].disable_start) begin
      first = f;
      break;
    end
    if (first < 0) begin
      error($sformatf("no TS1 with the disable bit left the PIPE in %0d cycles", cycles.size()));
      return;
    end

    // Flits from the first disable flit on
    for (int f = first; f < flits.size(); f++) begin
      if (flits[f].disable_start) started++;
      if (!flits[f].disable_ts1) begin
        other++;
        continue;
      end
      whole++;
      if (whole > DisableFlits) continue;
      last = flits[f].last;
      check_fields(whole, flits[f], lanes, link_number);
      for (int unsigned c = flits[f].first; c <= flits[f].last; c++)
      if (cycles[c].idle || cycles[c].power != PipePowerOn || !cycles[c].reset_n) begin
        error($sformatf(
              "disable flit %0d: cycle %0d of it has electrical idle %0d, power down %0d, PHY reset_n %0d, expected 0, P0 and 1",
              whole,
              c - flits[f].first,
              cycles[c].idle,
              cycles[c].power,
              cycles[c].reset_n
              ));
        break;
      end
    end
    for (int unsigned c = flits[first].first; c < cycles.size(); c++) begin
      if (idle_rise < 0 && cycles[c].idle) idle_rise = c;
      if (power_off < 0 && cycles[c].power == PipePowerOff) power_off = c;
      if (cycles[c].valid && c > last && whole != 0) valid_after++;
      if (cycles[c].valid && cycles[c].idle) valid_idle++;
    end
    $display(
        "%s: %0d disable flits started, %0d whole, %0d other or partial flits after the first, last cycle of the 16th at %0d, electrical idle at %0d, power off at %0d",
        label, started, whole, other, whole >= DisableFlits ? int'(last) : -1, idle_rise,
        power_off);

    if (started != DisableFlits || whole != DisableFlits)
      error($sformatf(
            "%0d TS1 with the disable bit started and %0d whole ones left, expected exactly %0d",
            started,
            whole,
            DisableFlits
            ));
    if (other != 0)
      error($sformatf("%0d other or partial flits followed the first disable flit", other));
    kept = whole > DisableFlits ? DisableFlits : whole;
    if (idle_rise < 0) error("electrical idle never rose after the disable flits");
    else if (whole != 0 && idle_rise <= int'(last))
      error($sformatf(
            "electrical idle rose %0d cycles before the end of disable flit %0d",
            last - idle_rise + 1,
            kept
            ));
    if (valid_idle != 0)
      error($sformatf("data valid high in %0d cycles with electrical idle", valid_idle));
    if (valid_after != 0)
      error($sformatf("data valid high in %0d cycles after disable flit %0d", valid_after, kept));
    if (power_off < 0) error("power down never went off after the disable flits");
    else if (idle_rise < 0 || power_off < idle_rise)
      error($sformatf(
            "power down went off at cycle %0d, before electrical idle rose at %0d",
            power_off,
            idle_rise
            ));
    else
      for (int unsigned c = idle_rise; c < cycles.size(); c++)
      if (!cycles[c].idle) begin
        error($sformatf("electrical idle fell again %0d cycles after it rose", c - idle_rise));
        break;
      end
  endfunction

  // Training set of a disabled link: lane count of the width, the link number, only disable set
  function void check_fields(int unsigned number, flit_t flit, int unsigned lanes,
                             bit [7:0] link_number);
    if (flit.lane_count != 8'(lanes) || flit.link_number != link_number || flit.control != 8'h40)
      error($sformatf(
            "disable flit %0d: lane count %0d, link number %0d, control %02h, expected %0d, %0d and 40",
            number,
            flit.lane_count,
            flit.link_number,
            flit.control,
            lanes,
            link_number
            ));
  endfunction
endclass

// verilator lint_off UNUSEDSIGNAL
class ikr_tests_link_checks extends ikr_tests_bifurcation;
  localparam int unsigned WatchCycles = 3000;
  localparam int unsigned IdleCycles = 600;
  localparam int unsigned UnseenRestartDelay = 600;
  localparam int unsigned RestartCycles = 20000;
  localparam int unsigned TakenCycles = 4000;
  localparam bit [31:0] ControlDisabled = ikr_env::ControlEnable | ikr_env::ControlDisableLink;

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // ---------------------------------------------------------------------------
  // Disable flits
  // ---------------------------------------------------------------------------
  // The link to disabled from idle L0, by DISABLE_LINK or by containment, at the width the
  // partner model trained
  task disable_flits(string variant);
    bit ok;
    int t = variant == "link_b" ? target_of(0, LinkB) : target_of(0, LinkA);
    ikr_link_partner partner;
    ikr_disable_watch watch;
    string label;
    bit [2:0] state;
    bit up;
    case (variant)
      "link_b": bring_up_links(2'b01, ok);
      default:  bring_up(ok);
    endcase
    if (!ok) return;
    if (variant == "x4") begin
      fail_lane(Port, ToPort, 1);
      wait_width(Port, DegradeCycles, ok);
      if (!ok) return;
    end
    env.wait_cycles(IdleCycles);
    partner = env.link_partner(t);
    $display("link %0d idle in L0 at x%0d group %0d", t, partner.width(), partner.group());

    label = $sformatf("link %0d disable flits", t);
    watch = new(label, env.pipe_vif[port_of(t)], link_of(t), env.cfg.fec_enable);
    fork
      watch.record(WatchCycles);
    join_none
    env.wait_cycles(4);
    if (variant == "contained") env.partner[Port].send(malformed_write());
    else env.write_register(env.link_register(t, ikr_env::PortControl), ControlDisabled);
    wait (watch.done);
    watch.check(partner.width(), partner.group(), ikr_env::link_number(t));
    env.errors += watch.errors;

    env.target_state(t, state, up);
    if (state != 3'(LinkDisabled))
      error($sformatf("link %0d LINK_STATE %0d, expected disabled", t, state));
    if (variant == "link_b") begin
      env.target_state(target_of(0, LinkA), state, up);
      if (state != 3'(LinkL0) || !up)
        error($sformatf("link A left L0 with link B, LINK_STATE %0d LINK_UP %0d", state, up));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Partner restart
  // ---------------------------------------------------------------------------
  // The partner loses every payload and NOP flit it sends in L0 and restarts from detect at a fixed
  // point after its L0 entry, with RECOVERY_RUN 0 on the port. The port never sees it in L0, so it
  // holds the host's MWr and MRd. The partner's LT1 reach the port in L0, which makes the restart a
  // surprise link down that contains the port: the MWr never reaches the partner, the write waiting
  // in the port is dropped and counted, and the read ends with SLVERR.
  task partner_restart_unseen();
    bit ok;
    bit [31:0] status;
    bit [AddrWidth-1:0] write_address = ikr_env::MmioBase[Port] + WriteRegion + 64'h40;
    bit [AddrWidth-1:0] read_address = ikr_env::MmioBase[Port] + ReadRegion + 64'h80;
    ikr_link_partner partner = env.partner[Port];
    ikr_axi_transfer write;
    ikr_axi_transfer read;
    longint unsigned restart_cycle;
    int unsigned taken;
    int unsigned taken_before_restart;

    // Training with RECOVERY_RUN 0, and the partner's L0 flits lost from the start
    env.configure(0);
    env.write_register(port_reg(Port, PortRecoveryRun), 0);
    env.upstream[Port].lose_link_flits = 1;
    for (int p = 0; p < PortCount; p++)
      env.write_register(env.port_register(p, ikr_env::PortControl), ikr_env::ControlEnable);
    env.wait_link_up(400, ok);
    for (int unsigned i = 0; i < TakenCycles && !partner.link_up(); i++) env.wait_cycles(1);
    if (!ok || !partner.link_up()) begin
      error($sformatf(
            "port %0d and its partner did not reach L0, partner %s", Port, partner.state.name()));
      return;
    end

    // One MWr and one MRd, then the restart at its fixed point
    restart_cycle = partner.l0_entered + longint'(UnseenRestartDelay);
    if (partner.now_cycle >= restart_cycle) begin
      error($sformatf(
            "partner L0 entry at %0d seen only at %0d, past the restart point",
            partner.l0_entered,
            partner.now_cycle
            ));
      return;
    end
    env.knobs[Port].restart_at = restart_cycle;
    write = env.host.write(write_address, random_bytes(64), 8'h01);
    read = env.host.read(read_address, 64, 8'h02);
    wait (partner.restarts != 0);
    env.upstream[Port].lose_link_flits = 0;
    foreach (env.completer[Port].writes[i])
      if (env.completer[Port].writes[i].address == write_address) taken_before_restart++;
    $display(
        "partner L0 at %0d, restart at %0d, MWr taken %0d times before it, %0d of its flits lost",
        partner.l0_entered, restart_cycle, taken_before_restart,
        env.upstream[Port].link_flits_lost);

    // Containment, or the partner back in L0 and whatever the port sends delivered
    for (int unsigned i = 0; i < RestartCycles; i += 32) begin
      read_port(Port, ikr_env::PortLinkStatus, status);
      if ((status & StatusContained) != 0 || partner.link_up()) break;
      env.wait_cycles(32);
    end
    env.wait_cycles(TakenCycles);

    foreach (env.completer[Port].writes[i])
      if (env.completer[Port].writes[i].address == write_address) taken++;
    if (taken != 0)
      error($sformatf(
            "the MWr reached the partner %0d times, expected never, because the port never saw the partner in L0",
            taken
            ));
    read_port(Port, ikr_env::PortErrorStatus, status);
    if (!status[ErrSurpriseLinkDown])
      error($sformatf(
            "port %0d ERROR_STATUS %05h lacks surprise link down after the restart",
            Port,
            status[16:0]
            ));
    read_port(Port, ikr_env::PortLinkStatus, status);
    if ((status & StatusContained) == 0)
      error($sformatf("port %0d not contained after the restart, LINK_STATUS %08h", Port, status));
    if (!read.done || read.resp != AxiRespSlverr)
      error($sformatf(
            "host read outstanding at the restart: done %0d, response %0d, expected SLVERR",
            read.done,
            read.resp
            ));

    // The write was answered when the port took its data, and containment dropped it from the queue
    if (!write.done || write.resp != AxiRespOkay)
      error($sformatf(
            "host write taken before the restart: done %0d, response %0d, expected OKAY",
            write.done,
            write.resp
            ));
    read_port(Port, PortPostedDropped, status);
    if (status != 1)
      error($sformatf("port %0d POSTED_DROPPED %0d, expected 1 for the held MWr", Port, status));
    $display("port %0d: MWr taken %0d times, partner %0d L0 entries, write response %0d", Port,
             taken, partner.l0_entries, write.resp);
  endtask

  // Only this class's tests, because the caller has already offered the name to the others
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "disable_flits_x8": disable_flits("x8");
      "disable_flits_contained": disable_flits("contained");
      "disable_flits_x4": disable_flits("x4");
      "disable_flits_link_b": disable_flits("link_b");
      "partner_restart_unseen": partner_restart_unseen();
      default: found = 0;
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
