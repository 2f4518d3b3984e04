// TLPs held for a partner that is never seen in L0

// verilator lint_off UNUSEDSIGNAL
class ikr_tests_link_hold extends ikr_tests_bifurcation;
  localparam int unsigned HeldWrites = 3;
  localparam int unsigned StarvationUs = 10;
  // Cycles from the held TLP's B to its class waiting, and from the timer's run-out to irq
  localparam int unsigned ReportSlack = 16;
  localparam int unsigned UpLimit = 40000;
  localparam int unsigned LateCycles = 2 * CyclesPerMicrosecond;
  localparam int unsigned EarliestCycles = (StarvationUs - 1) * CyclesPerMicrosecond;
  localparam int unsigned LatestCycles = StarvationUs * CyclesPerMicrosecond + ReportSlack;
  localparam int unsigned WatchCycles = LatestCycles + LateCycles;
  localparam int unsigned HeldAddressStep = 64;

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // ---------------------------------------------------------------------------
  // Partner never seen
  // ---------------------------------------------------------------------------
  // Every payload and NOP flit of port 0's partner is lost from its L0 entry on, with RECOVERY_RUN
  // 0, so the port stays in L0 without ever seeing the partner and holds the host's posted writes
  // and read written at LINK_UP. The held TLPs keep the class's starvation timer running, which
  // reports credit starvation and contains the port within STARVATION_TIMEOUT_US of the first.
  task partner_never_seen();
    bit up;
    bit [31:0] status;
    bit [31:0] count;
    bit [2:0] state;
    bit [AddrWidth-1:0] write_base = ikr_env::MmioBase[Port] + WriteRegion;
    bit [AddrWidth-1:0] read_address = ikr_env::MmioBase[Port] + ReadRegion + 64'h80;
    ikr_link_partner partner = env.partner[Port];
    ikr_channel upstream = env.upstream[Port];
    ikr_axi_transfer writes[$];
    ikr_axi_transfer read;
    ikr_axi_transfer late_write;
    ikr_axi_transfer late_read;
    longint unsigned start;
    longint unsigned port_up;
    longint unsigned held_from;
    longint unsigned held_until;
    longint unsigned earliest;
    longint unsigned latest;
    longint unsigned irq_at;
    longint unsigned contained_seen;
    longint unsigned left_l0;
    int unsigned lost_at_up;
    int unsigned lost_at_irq;
    int unsigned partner_entries;
    int unsigned partner_restarts;
    bit partner_in_l0;
    int unsigned partner_tlps;
    int unsigned partner_flits;
    int unsigned samples;

    // Port 0 alone, RECOVERY_RUN 0, and the partner's L0 flits lost from the start
    env.host.ready_rate = 1000;
    env.configure(0);
    env.write_register(port_reg(Port, PortRecoveryRun), 0);
    upstream.lose_link_flits = 1;
    env.write_register(port_reg(Port, ikr_env::PortControl), ikr_env::ControlEnable);
    start = env.host.cycle;
    while (port_up == 0) begin
      env.link_state(Port, state, up);
      if (up && state == 3'(LinkL0)) port_up = env.host.cycle;
      else if (env.host.cycle - start > longint'(UpLimit)) begin
        error($sformatf("port %0d did not reach L0, LINK_STATE %0d", Port, state));
        return;
      end
    end
    lost_at_up = upstream.link_flits_lost;

    // Posted writes of one MWr each and a read, at LINK_UP
    for (int i = 0; i < HeldWrites; i++)
      writes.push_back(env.host.write(
                       write_base + AddrWidth'(HeldAddressStep * i), random_bytes(64), 8'h01));
    read = env.host.read(read_address, 64, 8'h02);
    fork
      begin
        while (ikr_irq[target_of(Port, LinkA)] !== 1'b1) @(posedge env.pipe_vif[0].clk);
        irq_at = env.host.cycle;
        lost_at_irq = upstream.link_flits_lost;
        partner_entries = partner.l0_entries;
        partner_restarts = partner.restarts;
        partner_in_l0 = partner.link_up();
      end
    join_none

    // L0 until containment, read back to back
    while (contained_seen == 0) begin
      longint unsigned read_start = env.host.cycle;
      read_port(Port, ikr_env::PortLinkStatus, status);
      samples++;
      if ((status & StatusContained) != 0) contained_seen = read_start;
      else if (left_l0 == 0 && (status[2:0] != 3'(LinkL0) || !status[4])) begin
        left_l0 = read_start;
        error($sformatf(
              "port %0d LINK_STATUS %08h at %0d, %0d cycles after LINK_UP, expected L0",
              Port,
              status,
              read_start,
              read_start - port_up
              ));
      end
      if (writes[0].done && env.host.cycle > writes[0].finished + longint'(WatchCycles)) break;
      if (!writes[0].done && env.host.cycle - port_up > longint'(UpLimit)) break;
    end
    held_from = writes[0].issued;
    held_until = writes[0].finished;

    // Starvation within the timeout of the first held TLP, counted in microsecond ticks
    earliest = held_from + longint'(EarliestCycles);
    latest = held_until + longint'(LatestCycles);
    $display(
        "port %0d: LINK_UP at %0d, first write AW %0d and B %0d, irq at %0d, contained by %0d, %0d LINK_STATUS reads",
        Port, port_up, held_from, held_until, irq_at, contained_seen, samples);
    $display(
        "port %0d partner: %0d L0 entries, %0d restarts, %0d of its L0 flits lost since LINK_UP",
        Port, partner.l0_entries, partner.restarts,
        (irq_at != 0 ? lost_at_irq : upstream.link_flits_lost) - lost_at_up);
    if (!writes[0].done) error("the first held write got no B");
    if (contained_seen == 0)
      error($sformatf(
            "port %0d not contained by %0d, %0d cycles after the first held write's B",
            Port,
            env.host.cycle,
            env.host.cycle - held_until
            ));
    if (irq_at == 0) error($sformatf("port %0d raised no interrupt", Port));
    else if (irq_at < earliest || irq_at > latest)
      error($sformatf(
            "port %0d irq at %0d, expected from %0d to %0d (STARVATION_TIMEOUT_US %0d)",
            Port,
            irq_at,
            earliest,
            latest,
            StarvationUs
            ));

    // The partner was in L0 all along and none of its payload or NOP flits got through
    if (irq_at != 0 && (partner_entries != 1 || partner_restarts != 0 || !partner_in_l0 ||
                        lost_at_irq == lost_at_up))
      error($sformatf(
            "port %0d partner at irq: %0d L0 entries, %0d restarts, in L0 %0d, %0d flits lost since LINK_UP",
            Port,
            partner_entries,
            partner_restarts,
            partner_in_l0,
            lost_at_irq - lost_at_up
            ));

    // Credit starvation alone, and the port contained
    read_port(Port, ikr_env::PortErrorStatus, status);
    if (status[16:0] != 17'(1 << ErrCreditStarvation))
      error($sformatf(
            "port %0d ERROR_STATUS %05h, expected credit starvation alone", Port, status[16:0]));
    read_port(Port, PortErrorCount + 16'(4 * ErrCreditStarvation), count);
    if (count[15:0] == 0)
      error($sformatf("port %0d ERROR_COUNT%0d is zero", Port, ErrCreditStarvation));
    read_port(Port, ikr_env::PortLinkStatus, status);
    if ((status & StatusContained) == 0)
      error($sformatf("port %0d LINK_STATUS %08h, expected contained", Port, status));

    // The read ends with SLVERR, the writes were answered as the port took their data
    wait_transfer(read, ResponseBound);
    if (!read.done || read.resp != AxiRespSlverr)
      error($sformatf(
            "held host read: done %0d, response %0d, expected SLVERR", read.done, read.resp));
    foreach (writes[i])
      if (!writes[i].done || writes[i].resp != AxiRespOkay)
        error($sformatf(
              "held host write %0d: done %0d, response %0d, expected OKAY",
              i,
              writes[i].done,
              writes[i].resp
              ));

    // New requests of the contained port get SLVERR and send nothing
    if (contained_seen != 0) begin
      late_write = env.host.write(write_base + AddrWidth'(HeldAddressStep * HeldWrites),
                                  random_bytes(64), 8'h01);
      late_read = env.host.read(read_address + 64'h40, 64, 8'h02);
      for (int unsigned i = 0; i < ResponseBound && !(late_write.done && late_read.done); i++)
      @(posedge env.pipe_vif[0].clk);
      if (!late_write.done || late_write.resp != AxiRespSlverr ||
          !late_read.done || late_read.resp != AxiRespSlverr)
        error($sformatf(
              "requests after containment: write done %0d response %0d, read done %0d response %0d, expected SLVERR",
              late_write.done,
              late_write.resp,
              late_read.done,
              late_read.resp
              ));
    end

    // Each held write dropped and counted once, and no TLP ever reached the partner
    env.wait_cycles(8);
    read_port(Port, PortPostedDropped, count);
    partner_tlps  = partner.received.size();
    partner_flits = partner.payload_flits_received;
    $display("port %0d: POSTED_DROPPED %0d, partner took %0d TLPs in %0d payload flits", Port,
             count, partner_tlps, partner_flits);
    if (count != HeldWrites)
      error($sformatf(
            "port %0d POSTED_DROPPED %0d, expected %0d for the held writes", Port, count, HeldWrites
            ));
    if (partner_tlps != 0 || partner_flits != 0)
      error($sformatf(
            "the partner took %0d TLPs in %0d payload flits, expected none from a port that never saw it",
            partner_tlps,
            partner_flits
            ));
  endtask

  // Only this class's tests, because the caller has already offered the name to the others
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "partner_never_seen": partner_never_seen();
      default: found = 0;
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
