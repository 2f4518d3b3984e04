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

// A partner's restart just after it takes the watched MWr, or, if it has not, a little before the
// first LT1 of the port's recovery can reach it, with the cycles of what it did. Its flits are seen
// as they enter its lanes.
class ikr_restart_watch extends ikr_flit_arrival;
  localparam bit [7:0] KindTs1 = 8'h01;

  virtual ikr_pipe_if vif;
  int link;
  ikr_link_partner partner;
  ikr_partner_knobs knobs;
  ikr_channel upstream;
  ikr_channel downstream;
  ikr_completer completer;
  bit [AddrWidth-1:0] address;
  int unsigned lead;
  int unsigned taken_delay;
  bit port_left;  // set by the test once the port is on its way out of L0
  bit stop;

  longint unsigned armed;
  longint unsigned partner_l0;
  longint unsigned port_lt1;  // first LT1 at the port's PIPE after it left L0
  longint unsigned restart_cycle;
  ikr_partner_state_e restart_state;
  bit restart_in_test;
  int unsigned restart_recoveries;
  longint unsigned restart_ts1;  // first TS1 with from_detect after the restart
  longint unsigned arrivals[$];  // of the watched MWr

  function new(virtual ikr_pipe_if vif, int link, ikr_link_partner partner, ikr_partner_knobs knobs,
               ikr_channel upstream, ikr_channel downstream, ikr_completer completer,
               bit [AddrWidth-1:0] address, int unsigned lead, int unsigned taken_delay);
    this.vif = vif;
    this.link = link;
    this.partner = partner;
    this.knobs = knobs;
    this.upstream = upstream;
    this.downstream = downstream;
    this.completer = completer;
    this.address = address;
    this.lead = lead;
    this.taken_delay = taken_delay;
  endfunction

  task follow();
    int unsigned taken = completer.writes.size();
    while (!stop) begin
      longint unsigned   now;
      ikr_link_pipe_tx_t tx;
      @(posedge vif.clk);
      now = partner.now_cycle;
      tx  = vif.link_tx[link];

      // The port's first LT1 after it left L0 sets the latest restart
      if (port_left && port_lt1 == 0 && tx.data_valid === 1'b1 && tx.start_flit === 1'b1 &&
          tx.data[7:0] === LaneBlockLt1 && tx.data[15:8] === 8'h00) begin
        port_lt1 = now;
        if (partner.restarts == 0) arm(now + lane_delay(downstream) - longint'(lead));
      end

      if (partner.restarts == 0) begin
        restart_state = partner.state;
        restart_in_test = partner.in_lane_test();
        restart_recoveries = partner.recovery_entries;
        if (partner_l0 == 0 && partner.l0_entries != 0) partner_l0 = partner.l0_entered;
      end else if (restart_cycle == 0) begin
        restart_cycle = armed;
        upstream.lose_link_flits = 0;
      end

      while (completer.writes.size() > taken) begin
        ikr_tlp tlp = completer.writes[taken];
        taken++;
        if (tlp.address != address) continue;
        arrivals.push_back(now);
        if (partner.restarts == 0 && partner.link_up()) arm(now + longint'(taken_delay));
      end
    end
  endtask

  // Cycles from a flit's entry into the lanes to its first beat at the other end
  static function longint unsigned lane_delay(ikr_channel channel);
    return longint'(channel.latency_cycles()) - longint'(ikr_channel::FlitDwell);
  endfunction

  // The earlier restart wins
  function void arm(longint unsigned cycle);
    if (armed != 0 && armed <= cycle) return;
    armed = cycle;
    knobs.restart_at = cycle;
  endfunction

  virtual function void arrive(ref ikr_flit_t flit, input longint unsigned now);
    ikr_flit_t copy = flit;
    ikr_codeword_status_e status[FecCodewords];
    ikr_link_control_t control;
    if (partner.restarts == 0 || restart_ts1 != 0) return;
    if (!ikr_flit_codec::decode(copy, partner.fec_enable, status)) return;
    control = ikr_flit_codec::get_control(copy);
    if (control.flit_type == FlitTraining && copy[0] == KindTs1 && copy[3][7]) restart_ts1 = now;
  endfunction
endclass

// verilator lint_off UNUSEDSIGNAL
class ikr_tests_link_checks extends ikr_tests_bifurcation;
  localparam int unsigned WatchCycles = 3000;
  localparam int unsigned IdleCycles = 600;
  localparam int unsigned UnseenRestartDelay = 600;
  localparam int unsigned RestartCycles = 20000;
  localparam int unsigned TakenCycles = 4000;
  localparam int unsigned RestartWireFlits = 50;
  localparam int unsigned RetrainDelay = 63;
  localparam int unsigned RestartLead = 32;
  localparam int unsigned RestartTakenDelay = 2;
  localparam int unsigned LostLane = 1;
  localparam int unsigned RestartLimit = 40000;
  localparam int unsigned RestartSettle = 4000;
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

  // ---------------------------------------------------------------------------
  // Partner restart while the port is out of L0
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned cycle;
    bit [2:0] state;
    bit up;
    bit contained;
  } link_sample_t;

  link_sample_t samples[$];

  // LINK_STATUS of a link, kept when it changes, at the cycle its read began
  task sample_link(int t, output link_sample_t sample);
    bit [31:0] value;
    sample.cycle = env.link_partner(t).now_cycle;
    env.read_register(env.link_register(t, ikr_env::PortLinkStatus), value);
    sample.state = value[2:0];
    sample.up = value[4];
    sample.contained = (value & StatusContained) != 0;
    if (samples.size() == 0 || samples[$].state != sample.state || samples[$].up != sample.up ||
        samples[$].contained != sample.contained)
      samples.push_back(sample);
  endtask

  function bit [2:0] state_at(longint unsigned cycle);
    bit [2:0] state = 3'(LinkDetect);
    foreach (samples[i]) if (samples[i].cycle <= cycle) state = samples[i].state;
    return state;
  endfunction

  // Windows, identity and ENABLE of one link, every other field at its reset value
  task configure_link(int t);
    int p = port_of(t);
    bit link_a = link_of(t) == LinkA;
    bit [AddrWidth-1:0] base = ikr_env::link_mmio_base(t);
    env.write_wide(link_a ? ikr_env::RegMmioBase[p] : ikr_env::RegMmioBaseB[p], base);
    env.write_wide(link_a ? ikr_env::RegMmioLimit[p] : ikr_env::RegMmioLimitB[p],
                   base + ikr_env::MmioSize - 1);
    env.write_wide(env.link_register(t, ikr_env::PortDmaBase), ikr_env::DmaBase);
    env.write_wide(env.link_register(t, ikr_env::PortDmaLimit), ikr_env::DmaLimit);
    env.write_wide(env.link_register(t, ikr_env::PortMsiBase), ikr_env::MsiBase);
    env.write_wide(env.link_register(t, ikr_env::PortMsiLimit), ikr_env::MsiLimit);
    env.write_register(env.link_register(t, ikr_env::PortIdentity), {
                       8'd0, ikr_env::link_number(t), ikr_env::link_requester_id(t)});
    env.write_register(env.link_register(t, ikr_env::PortControl), ikr_env::ControlEnable);
  endtask

  // The port leaves L0 on its own, by RETRAIN or by a lost receive lane, 63 cycles after its L0
  // entry at the 100-flit round trip, so before any flit of the partner's L0 can reach it. The
  // partner loses every payload and NOP flit it sends in L0 and restarts from detect before the
  // port's LT1 reach it, just after it takes the host's one MWr if it takes it. The MWr must reach
  // the partner exactly once, and the port must return to L0 without an error.
  task partner_restart_out_of_l0(string variant);
    bit ok;
    int t = variant == "retrain_link_b" ? target_of(0, LinkB) : target_of(0, LinkA);
    int p = port_of(t);
    int link = link_of(t);
    ikr_link_partner partner = env.link_partner(t);
    ikr_partner_knobs knobs = env.link_knobs(t);
    ikr_channel upstream = env.link_upstream(t);
    ikr_channel downstream = env.link_downstream(t);
    ikr_completer completer = env.link_completer(t);
    bit [AddrWidth-1:0] address = ikr_env::link_mmio_base(t) + WriteRegion + 64'h40;
    ikr_bytes_t data = random_bytes(BeatBytes);
    // Without FEC the lost lane also fails the partner's TS2 that is arriving while the port is
    // still in L0, so the restart is a surprise link down. The MWr, held while the port has not
    // seen the partner in L0, then never reaches it.
    bit link_down = variant == "lane_loss" && !env.cfg.fec_enable;
    ikr_restart_watch watch;
    ikr_axi_transfer write;
    link_sample_t sample;
    longint unsigned start;
    longint unsigned port_l0;
    longint unsigned port_left;
    longint unsigned port_back;
    longint unsigned event_cycle;
    longint unsigned reach_port;
    longint unsigned lt1_arrival;
    longint unsigned ts1_arrival;
    bit [2:0] ts1_state;
    longint unsigned settle_until;
    int unsigned lanes = link == LinkB ? 4 : 8;
    int unsigned group;
    int unsigned port_lanes;
    int unsigned mismatches;
    bit [31:0] value;
    bit [31:0] expected_errors = '0;
    string arrivals;
    string event_name = "RETRAIN";
    string expected_arrivals = "exactly once";

    if (variant == "lane_loss") event_name = "receive lane lost";
    if (link_down) expected_arrivals = "never, because the port never saw the partner in L0";

    // 200 cycles each way, and the partner's payload and NOP flits lost until it restarts
    downstream.latency_flits = RestartWireFlits;
    upstream.latency_flits = RestartWireFlits;
    upstream.lose_link_flits = 1;
    watch = new(
        env.pipe_vif[p],
        link,
        partner,
        knobs,
        upstream,
        downstream,
        completer,
        address,
        RestartLead,
        RestartTakenDelay
    );
    upstream.arrival = watch;
    if (link == LinkB) begin
      env.set_board(p, BoardTwoX4);
      env.set_port_mode(p, ModeBifurcated, ok);
      if (!ok) begin
        error($sformatf("port %0d refused the mode command with both links disabled", p));
        return;
      end
    end
    configure_link(t);
    fork
      watch.follow();
    join_none

    // The MWr at the port's L0 entry
    start = partner.now_cycle;
    while (port_l0 == 0) begin
      sample_link(t, sample);
      if (sample.state == 3'(LinkL0) && sample.up) port_l0 = sample.cycle;
      else if (sample.cycle - start > longint'(RestartLimit)) begin
        error($sformatf("link %0d did not reach L0, LINK_STATE %0d", t, sample.state));
        watch.stop = 1;
        return;
      end
    end
    write = env.host.write(address, data, 8'h01);

    // RETRAIN or a lost receive lane
    while (partner.now_cycle < port_l0 + longint'(RetrainDelay)) env.wait_cycles(1);
    event_cycle = partner.now_cycle;
    watch.port_left = 1;
    if (variant == "lane_loss") begin
      fail_lane(p, ToPort, LostLane);
      expected_now(p, lanes, group);
      expected_errors[ErrWidthChanged] = 1;
    end else env.write_register(env.link_register(t, PortLaneCommand), 32'h1);
    if (link_down) expected_errors = 1 << ErrSurpriseLinkDown;

    // Back in L0 with the write answered, or down, then long enough for a resend to arrive
    forever begin
      sample_link(t, sample);
      if (port_left == 0 && sample.state != 3'(LinkL0)) port_left = sample.cycle;
      if (port_left != 0 && port_back == 0 && sample.state == 3'(LinkL0) && sample.up)
        port_back = sample.cycle;
      if (settle_until == 0 && (sample.state inside {3'(LinkDetect), 3'(LinkDisabled)} ||
                                (port_back != 0 && partner.link_up() && write.done)))
        settle_until = sample.cycle + longint'(RestartSettle);
      if ((settle_until != 0 && sample.cycle >= settle_until) ||
          sample.cycle - start > longint'(RestartLimit))
        break;
    end
    watch.stop = 1;

    // The cycles that show the case
    reach_port = watch.partner_l0 + longint'(upstream.latency_cycles());
    if (watch.port_lt1 != 0)
      lt1_arrival = watch.port_lt1 + ikr_restart_watch::lane_delay(downstream);
    if (watch.restart_ts1 != 0)
      ts1_arrival = watch.restart_ts1 + ikr_restart_watch::lane_delay(upstream);
    ts1_state = state_at(ts1_arrival);
    foreach (watch.arrivals[i]) arrivals = {arrivals, $sformatf(" %0d", watch.arrivals[i])};
    if (arrivals == "") arrivals = " none";
    $display(
        "link %0d: port L0 at %0d, %s at %0d, port out of L0 at %0d, its first LT1 at the partner at %0d, port back in L0 at %0d",
        t, port_l0, event_name, event_cycle, port_left, lt1_arrival, port_back);
    $display(
        "link %0d partner: L0 at %0d, its first L0 flit at the port at %0d or later, restart at %0d in %s, its first TS1 after it at the port at %0d with LINK_STATE %0d",
        t, watch.partner_l0, reach_port, watch.restart_cycle, watch.restart_state.name(),
        ts1_arrival, ts1_state);
    $display("link %0d: MWr at the partner at cycles%s", t, arrivals);

    // The case was reached
    if (watch.partner_l0 == 0) error($sformatf("link %0d partner never entered L0", t));
    if (partner.restarts != 1)
      error($sformatf("link %0d partner restarted %0d times, expected once", t, partner.restarts));
    else if (watch.restart_state != PartnerL0 || watch.restart_in_test ||
             watch.restart_recoveries != 0)
      error($sformatf(
            "link %0d partner restarted in %s, lane test %0d, %0d recoveries, so after the port's LT1 reached it",
            t,
            watch.restart_state.name(),
            watch.restart_in_test,
            watch.restart_recoveries
            ));
    if (port_left == 0 || port_left >= reach_port)
      error($sformatf(
            "link %0d left L0 at %0d, not before the partner's L0 flits could reach it at %0d",
            t,
            port_left,
            reach_port
            ));
    if (ts1_arrival == 0) error($sformatf("link %0d partner sent no TS1 after its restart", t));
    else if (ts1_state != 3'(LinkRecovery) || (port_back != 0 && port_back <= ts1_arrival))
      error($sformatf(
            "link %0d in LINK_STATE %0d when the restarted partner's first TS1 arrived at %0d, expected recovery",
            t,
            ts1_state,
            ts1_arrival
            ));

    // Exactly once with the host's data, or never after a surprise link down
    if (watch.arrivals.size() != (link_down ? 0 : 1))
      error($sformatf(
            "link %0d: the MWr reached the partner %0d times, expected %s",
            t,
            watch.arrivals.size(),
            expected_arrivals
            ));
    foreach (completer.writes[i]) begin
      ikr_tlp tlp = completer.writes[i];
      if (tlp.address != address) continue;
      if (tlp.payload.size() != data.size()) mismatches++;
      else foreach (data[k]) if (tlp.payload[k] != data[k]) mismatches++;
    end
    if (mismatches != 0)
      error($sformatf("link %0d: the MWr reached the partner with other data than written", t));
    if (!write.done || write.resp != AxiRespOkay)
      error($sformatf(
            "link %0d host write: done %0d, response %0d, expected OKAY", t, write.done, write.resp
            ));
    env.read_register(env.link_register(t, ikr_env::PortErrorStatus), value);
    if (value[16:0] != expected_errors[16:0])
      error($sformatf(
            "link %0d ERROR_STATUS %05h, expected %05h", t, value[16:0], expected_errors[16:0]));

    // Contained with the held write dropped and counted, or L0 at the width the lanes give
    env.read_register(env.link_register(t, ikr_env::PortLinkStatus), value);
    if (link_down) begin
      if ((value & StatusContained) == 0)
        error($sformatf("link %0d not contained after the restart, LINK_STATUS %08h", t, value));
      env.read_register(env.link_register(t, PortPostedDropped), value);
      if (value != 1)
        error($sformatf("link %0d POSTED_DROPPED %0d, expected 1 for the held MWr", t, value));
      return;
    end
    if ((value & StatusContained) != 0 || value[2:0] != 3'(LinkL0) || !value[4])
      error($sformatf(
            "link %0d LINK_STATUS %08h at the end, expected L0 and not contained", t, value));
    env.read_register(env.link_register(t, PortLaneStatus), value);
    port_lanes = lanes_of_code(value[1:0]);
    if (port_lanes != lanes || !partner.link_up() || partner.width() != lanes)
      error($sformatf(
            "link %0d at x%0d, partner %s at x%0d, expected L0 at x%0d",
            t,
            port_lanes,
            partner.state.name(),
            partner.width(),
            lanes
            ));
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
      "partner_restart_after_retrain": partner_restart_out_of_l0("retrain");
      "partner_restart_after_lane_loss": partner_restart_out_of_l0("lane_loss");
      "partner_restart_after_retrain_link_b": partner_restart_out_of_l0("retrain_link_b");
      default: found = 0;
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
