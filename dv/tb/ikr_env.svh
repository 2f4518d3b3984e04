// Testbench environment: partners, PHYs, AXI and APB agents, bring-up tasks

class ikr_env;
  localparam bit [AddrWidth-1:0] MmioBase[PortCount] = '{
      64'h0000_0010_0000_0000,
      64'h0000_0020_0000_0000
  };
  localparam bit [AddrWidth-1:0] MmioSize = 64'h0000_0000_4000_0000;
  localparam bit [AddrWidth-1:0] ConfigBase = 64'h0000_0030_0000_0000;
  localparam bit [AddrWidth-1:0] MmioBaseB[PortCount] = '{
      64'h0000_0050_0000_0000,
      64'h0000_0060_0000_0000
  };
  localparam bit [AddrWidth-1:0] ConfigBaseB = 64'h0000_0040_0000_0000;
  localparam bit [AddrWidth-1:0] DmaBase = 64'h0000_0000_4000_0000;
  localparam bit [AddrWidth-1:0] DmaLimit = 64'h0000_0000_7FFF_FFFF;
  // The MSI window lies inside the DMA window, as the DMA master chapter asks
  localparam bit [AddrWidth-1:0] MsiBase = 64'h0000_0000_7FFF_F000;
  localparam bit [AddrWidth-1:0] MsiLimit = 64'h0000_0000_7FFF_FFFF;

  // Register map, see the register chapter
  localparam bit [15:0] RegId = 16'h000;
  localparam bit [15:0] RegBuild = 16'h004;
  localparam bit [15:0] RegMmioBase[PortCount] = '{16'h010, 16'h020};
  localparam bit [15:0] RegMmioLimit[PortCount] = '{16'h018, 16'h028};
  localparam bit [15:0] RegConfigBase = 16'h030;
  localparam bit [15:0] RegMmioBaseB[PortCount] = '{16'h040, 16'h050};
  localparam bit [15:0] RegMmioLimitB[PortCount] = '{16'h048, 16'h058};
  localparam bit [15:0] RegConfigBaseB = 16'h060;
  localparam bit [AddrWidth-1:0] ConfigBEnable = 64'h1;  // bit 0 turns the second window on
  localparam bit [15:0] PortControl = 16'h000;
  localparam bit [15:0] PortIdentity = 16'h008;
  localparam bit [15:0] PortErrorStatus = 16'h030;
  localparam bit [15:0] PortLinkStatus = 16'h034;
  localparam bit [15:0] PortPartnerPosted = 16'h060;
  localparam bit [15:0] PortDmaBase = 16'h040;
  localparam bit [15:0] PortDmaLimit = 16'h048;
  localparam bit [15:0] PortMsiBase = 16'h050;
  localparam bit [15:0] PortMsiLimit = 16'h058;
  localparam bit [15:0] PortMode = 16'h0F0;
  localparam bit [31:0] ModeCommand = 32'h0000_0010;
  localparam bit [31:0] ModeRefusedClear = 32'h0000_0100;
  localparam bit [31:0] ControlDisableLink = 32'h0000_0004;
  localparam bit [31:0] ControlEnable = 32'h0000_0221;
  localparam bit [IdWidth-1:0] RequesterId[PortCount] = '{16'h0010, 16'h0011};
  localparam bit [IdWidth-1:0] RequesterIdB[PortCount] = '{16'h0012, 16'h0013};

  // Credits the design advertises: each class's buffer less 48 bytes a header, in 16-byte units.
  // The x4 core has half the posted payload buffer of the x8 core.
  localparam ikr_credit_t DesignPosted = '{header: 8'd64, data: 12'd1856};
  localparam ikr_credit_t DesignPostedB = '{header: 8'd64, data: 12'd832};
  localparam ikr_credit_t DesignNonPosted = '{header: 8'd32, data: 12'd32};

  ikr_cfg_t cfg;
  virtual ikr_pipe_if pipe_vif[PortCount];
  ikr_partner_knobs knobs[PortCount];
  ikr_channel downstream[PortCount];  // design to partner
  ikr_channel upstream[PortCount];  // partner to design
  ikr_completer completer[PortCount];
  ikr_requester requester[PortCount];
  ikr_link_partner partner[PortCount];
  ikr_pipe_phy phy[PortCount];
  ikr_apb_driver apb;
  ikr_axi_host host;
  ikr_axi_memory memory[PortCount];
  ikr_coverage coverage;
  int unsigned errors;

  // Link B of each port: the x4 partner on lanes 4 to 7 of a board of two x4 partners
  ikr_partner_knobs knobs_b[PortCount];
  ikr_channel downstream_b[PortCount];
  ikr_channel upstream_b[PortCount];
  ikr_completer completer_b[PortCount];
  ikr_requester requester_b[PortCount];
  ikr_link_partner partner_b[PortCount];
  int unsigned x8_max_width[PortCount];

  function new(ikr_cfg_t cfg, virtual ikr_pipe_if pipe0, virtual ikr_pipe_if pipe1,
               virtual ikr_apb_if apb_vif, virtual ikr_axi_if host_vif, virtual ikr_dma_if dma0,
               virtual ikr_dma_if dma1);
    string random_state;
    this.cfg = cfg;
    pipe_vif[0] = pipe0;
    pipe_vif[1] = pipe1;
    apb = new(apb_vif);
    host = new(host_vif);
    memory[0] = new("dma0", dma0);
    memory[1] = new("dma1", dma1);
    for (int p = 0; p < PortCount; p++) begin
      knobs[p] = new();
      knobs[p].selective = cfg.selective_replay;
      knobs[p].own_credit[ClassPosted] = '{header: 8'd64, data: 12'h700};
      knobs[p].own_credit[ClassNonPosted] = '{header: 8'd32, data: 12'h010};
      knobs[p].own_credit[ClassCpl] = '0;
      downstream[p] = new($sformatf("down%0d", p));
      upstream[p] = new($sformatf("up%0d", p));
      downstream[p].fec_enable = cfg.fec_enable;
      upstream[p].fec_enable = cfg.fec_enable;
      completer[p] = new($sformatf("completer%0d", p), knobs[p]);
      completer[p].completer_id = 16'h0100 + 16'(p << 8);
      requester[p] = new($sformatf("requester%0d", p));
      requester[p].bus = 8'(2 + p);
      requester[p].msi_address = MsiBase;
      partner[p] =
          new($sformatf("partner%0d", p), p, knobs[p], downstream[p], completer[p], requester[p]);
      partner[p].fec_enable = cfg.fec_enable;
      partner[p].expected_link_number = 8'(p);
      partner[p].check_credit = 1;
      partner[p].expected_credit[ClassPosted] = DesignPosted;
      partner[p].expected_credit[ClassNonPosted] = DesignNonPosted;
      partner[p].expected_credit[ClassCpl] = '0;
      requester[p].check_completer = 1;
      requester[p].expected_completer = RequesterId[p];
      phy[p] = new($sformatf("phy%0d", p), pipe_vif[p], downstream[p], upstream[p], partner[p]);

      // Channel and PHY knobs from the command line
      if ($test$plusargs("noisy")) begin
        downstream[p].set_noisy();
        upstream[p].set_noisy();
      end
      if ($value$plusargs("latency=%d", upstream[p].latency_flits))
        downstream[p].latency_flits = upstream[p].latency_flits;
      void'($value$plusargs("gaps=%d", phy[p].gap_rate));
    end

    // A new object draws a seed from the thread's random stream: restore the stream, so that the
    // test's stimulus stays as its seed gives it
    random_state = process::self().get_randstate();
    coverage = new(this);
    for (int p = 0; p < PortCount; p++) build_link_b(p);
    process::self().set_randstate(random_state);
    for (int p = 0; p < PortCount; p++) partner[p].observer = coverage;
  endfunction

  function void build_link_b(int p);
    knobs_b[p] = new();
    knobs_b[p].selective = cfg.selective_replay;
    knobs_b[p].own_credit[ClassPosted] = '{header: 8'd64, data: 12'h700};
    knobs_b[p].own_credit[ClassNonPosted] = '{header: 8'd32, data: 12'h010};
    knobs_b[p].own_credit[ClassCpl] = '0;
    knobs_b[p].max_width = 4;
    downstream_b[p] = new($sformatf("down%0d_b", p));
    upstream_b[p] = new($sformatf("up%0d_b", p));
    downstream_b[p].fec_enable = cfg.fec_enable;
    upstream_b[p].fec_enable = cfg.fec_enable;
    downstream_b[p].latency_flits = downstream[p].latency_flits;
    upstream_b[p].latency_flits = upstream[p].latency_flits;
    if ($test$plusargs("noisy")) begin
      downstream_b[p].set_noisy();
      upstream_b[p].set_noisy();
    end
    completer_b[p] = new($sformatf("completer%0d_b", p), knobs_b[p]);
    completer_b[p].completer_id = 16'h0300 + 16'(p << 8);
    requester_b[p] = new($sformatf("requester%0d_b", p));
    requester_b[p].bus = 8'(4 + p);
    requester_b[p].msi_address = MsiBase;
    partner_b[p] = new($sformatf("partner%0d_b", p), p, knobs_b[p], downstream_b[p], completer_b[p],
                       requester_b[p]);
    partner_b[p].fec_enable = cfg.fec_enable;
    partner_b[p].expected_link_number = link_number(2 * p + LinkB);
    partner_b[p].check_credit = 1;
    partner_b[p].expected_credit[ClassPosted] = DesignPostedB;
    partner_b[p].expected_credit[ClassNonPosted] = DesignNonPosted;
    partner_b[p].expected_credit[ClassCpl] = '0;
    requester_b[p].check_completer = 1;
    requester_b[p].expected_completer = RequesterIdB[p];
    phy[p].add_link_b(downstream_b[p], upstream_b[p], partner_b[p]);
  endfunction

  function void error(string what);
    errors++;
    $error("%s", what);
  endfunction

  // ---------------------------------------------------------------------------
  // Links as targets, 2 * port + link
  // ---------------------------------------------------------------------------
  static function int target_port(int target);
    return target / LinkCount;
  endfunction

  static function int target_link(int target);
    return target % LinkCount;
  endfunction

  function ikr_link_partner link_partner(int target);
    return target_link(target) == LinkA ? partner[target_port(target)] :
        partner_b[target_port(target)];
  endfunction

  function ikr_partner_knobs link_knobs(int target);
    return target_link(target) == LinkA ? knobs[target_port(target)] : knobs_b[target_port(target)];
  endfunction

  // Design to partner
  function ikr_channel link_downstream(int target);
    return target_link(target) == LinkA ? downstream[target_port(target)] :
        downstream_b[target_port(target)];
  endfunction

  function ikr_channel link_upstream(int target);
    return target_link(target) == LinkA ? upstream[target_port(target)] :
        upstream_b[target_port(target)];
  endfunction

  function ikr_completer link_completer(int target);
    return target_link(target) == LinkA ? completer[target_port(target)] :
        completer_b[target_port(target)];
  endfunction

  function ikr_requester link_requester(int target);
    return target_link(target) == LinkA ? requester[target_port(target)] :
        requester_b[target_port(target)];
  endfunction

  static function bit [AddrWidth-1:0] link_mmio_base(int target);
    return target_link(target) == LinkA ? MmioBase[target_port(target)] :
        MmioBaseB[target_port(target)];
  endfunction

  static function bit [AddrWidth-1:0] link_config_base(int target);
    return target_link(target) == LinkA ? ConfigBase : ConfigBaseB;
  endfunction

  static function bit [IdWidth-1:0] link_requester_id(int target);
    return target_link(target) == LinkA ? RequesterId[target_port(target)] :
        RequesterIdB[target_port(target)];
  endfunction

  static function bit [7:0] link_number(int target);
    return target_link(target) == LinkA ? 8'(target_port(target)) :
        8'(PortCount + target_port(target));
  endfunction

  // Partners on a port's lanes: one x8 partner, or an x4 partner for each link. The x8 partner's
  // width cap comes back when it returns.
  function void set_board(int p, ikr_board_e board);
    if (board == phy[p].board) return;
    if (board == BoardTwoX4) begin
      x8_max_width[p] = knobs[p].max_width;
      knobs[p].max_width = 4;
    end else knobs[p].max_width = x8_max_width[p];
    phy[p].set_board(board);
  endfunction

  task start();
    fork
      host.run();
      memory[0].run();
      memory[1].run();
      phy[0].run();
      phy[1].run();
    join_none
    apb.idle();
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  function bit [15:0] port_register(int p, bit [15:0] offset);
    return 16'(16'h100 * (p + 1)) + offset;
  endfunction

  // Register block of a link; link B blocks follow the two port blocks
  function bit [15:0] link_register(int target, bit [15:0] offset);
    if (target_link(target) == LinkA) return port_register(target_port(target), offset);
    return 16'(16'h300 + 16'h100 * target_port(target)) + offset;
  endfunction

  task write_register(bit [15:0] address, bit [31:0] value);
    bit slverr;
    apb.write(address, value, slverr);
    if (slverr) error($sformatf("APB write %04h = %08h answered with PSLVERR", address, value));
  endtask

  task read_register(bit [15:0] address, output bit [31:0] value);
    bit slverr;
    apb.read(address, value, slverr);
    if (slverr) error($sformatf("APB read %04h answered with PSLVERR", address));
  endtask

  task write_wide(bit [15:0] address, bit [63:0] value);
    write_register(address, value[31:0]);
    write_register(address + 16'd4, value[63:32]);
  endtask

  // Windows, identity and enable of both ports
  task configure(bit enable = 1);
    for (int p = 0; p < PortCount; p++) begin
      write_wide(RegMmioBase[p], MmioBase[p]);
      write_wide(RegMmioLimit[p], MmioBase[p] + MmioSize - 1);
      write_wide(port_register(p, PortDmaBase), DmaBase);
      write_wide(port_register(p, PortDmaLimit), DmaLimit);
      write_wide(port_register(p, PortMsiBase), MsiBase);
      write_wide(port_register(p, PortMsiLimit), MsiLimit);
      write_register(port_register(p, PortIdentity), {8'd0, 8'(p), RequesterId[p]});
    end
    write_wide(RegConfigBase, ConfigBase);
    if (enable)
      for (int p = 0; p < PortCount; p++)
        write_register(port_register(p, PortControl), ControlEnable);
  endtask

  task link_state(int p, output bit [2:0] state, output bit up);
    bit [31:0] value;
    read_register(port_register(p, PortLinkStatus), value);
    state = value[2:0];
    up = value[4];
  endtask

  task target_state(int target, output bit [2:0] state, output bit up);
    bit [31:0] value;
    read_register(link_register(target, PortLinkStatus), value);
    state = value[2:0];
    up = value[4];
  endtask

  // ---------------------------------------------------------------------------
  // Bifurcation
  // ---------------------------------------------------------------------------
  // Windows and identity of both link B targets, and the second configuration window
  task configure_b(bit enable = 1);
    for (int p = 0; p < PortCount; p++) begin
      int target = 2 * p + LinkB;
      write_wide(RegMmioBaseB[p], MmioBaseB[p]);
      write_wide(RegMmioLimitB[p], MmioBaseB[p] + MmioSize - 1);
      write_wide(link_register(target, PortDmaBase), DmaBase);
      write_wide(link_register(target, PortDmaLimit), DmaLimit);
      write_wide(link_register(target, PortMsiBase), MsiBase);
      write_wide(link_register(target, PortMsiLimit), MsiLimit);
      write_register(link_register(target, PortIdentity), {
                     8'd0, link_number(target), RequesterIdB[p]});
    end
    write_wide(RegConfigBaseB, ConfigBaseB | ConfigBEnable);
    if (enable)
      for (int p = 0; p < PortCount; p++)
        write_register(link_register(2 * p + LinkB, PortControl), ControlEnable);
  endtask

  // PORT_MODE of a link block: MODE, PRESENT and REFUSED
  task port_mode(int target, output bit mode, output bit present, output bit refused);
    bit [31:0] value;
    read_register(link_register(target, PortMode), value);
    mode = value[0];
    present = value[1];
    refused = value[8];
  endtask

  // Mode command through link A's block, then the mode read back. The command is taken only while
  // both links of the port are disabled with nothing outstanding, which is the caller's part.
  task set_port_mode(int p, ikr_port_mode_e mode, output bit ok);
    bit effective;
    bit present;
    bit refused;
    write_register(port_register(p, PortMode), ModeRefusedClear);
    write_register(port_register(p, PortMode), ModeCommand | 32'(mode));
    port_mode(2 * p + LinkA, effective, present, refused);
    ok = effective == bit'(mode) && present && !refused;
    if (!ok)
      $display(
          "port %0d: mode command %0d read back MODE %0d PRESENT %0d REFUSED %0d",
          p,
          mode,
          effective,
          present,
          refused
      );
  endtask

  // Both links of a port to disabled, for a mode change on a port that has trained
  task disable_port(int p, int unsigned max_polls, output bit ok);
    bit [2:0] state[LinkCount];
    bit up[LinkCount];
    for (int link = 0; link < LinkCount; link++)
      write_register(link_register(2 * p + link, PortControl), ControlDisableLink);
    ok = 0;
    for (int unsigned poll = 0; poll < max_polls && !ok; poll++) begin
      wait_cycles(64);
      for (int link = 0; link < LinkCount; link++)
      target_state(2 * p + link, state[link], up[link]);
      ok = 1;
      for (int link = 0; link < LinkCount; link++)
      if (!(state[link] inside {3'(LinkDetect), 3'(LinkDisabled)})) ok = 0;
    end
  endtask

  // Poll LINK_STATUS until every link of the mask reads LINK_UP in L0; returns 0 on timeout
  task wait_targets_up(bit [LinkTargetCount-1:0] targets, int unsigned max_polls, output bit ok);
    bit [2:0] state[LinkTargetCount];
    bit up[LinkTargetCount];
    ok = 0;
    for (int unsigned poll = 0; poll < max_polls; poll++) begin
      ok = 1;
      for (int t = 0; t < LinkTargetCount; t++)
      if (targets[t]) begin
        target_state(t, state[t], up[t]);
        if (!(up[t] && state[t] == 3'(LinkL0))) ok = 0;
      end
      if (ok) return;
      wait_cycles(64);
    end
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_link_partner model = link_partner(t);
      if (targets[t])
        $display(
            "link %0d: LINK_STATE %0d LINK_UP %0d, partner state %s, l0 entries %0d",
            t,
            state[t],
            up[t],
            model.state.name(),
            model.l0_entries
        );
    end
  endtask

  // The ports of the mask bifurcated with two x4 partners each, the others unbifurcated with
  // their x8 partner, and every link trained. The mode commands come before any ENABLE, while
  // every link is still disabled.
  task bring_up_bifurcated(bit [PortCount-1:0] ports, output bit ok);
    bit [LinkTargetCount-1:0] targets = '0;
    configure(0);
    configure_b(0);
    for (int p = 0; p < PortCount; p++) begin
      targets[2*p+LinkA] = 1;
      targets[2*p+LinkB] = ports[p];
      set_board(p, ports[p] ? BoardTwoX4 : BoardX8);
      if (!ports[p]) continue;
      set_port_mode(p, ModeBifurcated, ok);
      if (!ok) begin
        error($sformatf("port %0d refused the mode command with both links disabled", p));
        return;
      end
    end
    for (int t = 0; t < LinkTargetCount; t++)
      if (targets[t]) write_register(link_register(t, PortControl), ControlEnable);
    wait_targets_up(targets, 400, ok);
    if (!ok) error("links of the board did not reach L0");
  endtask

  // Poll LINK_STATUS until both ports read LINK_UP; returns 0 on timeout
  task wait_link_up(int unsigned max_polls, output bit ok);
    bit [2:0] state[PortCount];
    bit up[PortCount];
    ok = 0;
    for (int unsigned poll = 0; poll < max_polls; poll++) begin
      for (int p = 0; p < PortCount; p++) link_state(p, state[p], up[p]);
      if (up[0] && up[1] && state[0] == 3'd3 && state[1] == 3'd3) begin
        ok = 1;
        return;
      end
      repeat (64) @(posedge pipe_vif[0].clk);
    end
    for (int p = 0; p < PortCount; p++)
      $display(
          "port %0d: LINK_STATE %0d LINK_UP %0d, partner state %s, l0 entries %0d",
          p,
          state[p],
          up[p],
          partner[p].state.name(),
          partner[p].l0_entries
      );
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge pipe_vif[0].clk);
  endtask

  // Wait until the host has every response, or the cycle limit passes
  task wait_host_idle(int unsigned max_cycles, output bit ok);
    for (int unsigned i = 0; i < max_cycles; i++) begin
      if (host.outstanding == 0) begin
        ok = 1;
        return;
      end
      @(posedge pipe_vif[0].clk);
    end
    ok = 0;
  endtask

  // Model-side summary for the log; link-level faults of the design count as errors
  function void report();
    for (int p = 0; p < PortCount; p++) begin
      if (phy[p].misaligned_beats != 0)
        error($sformatf("port %0d sent %0d valid beats outside a flit", p, phy[p].misaligned_beats
              ));
      if (phy[p].gang_mismatches != 0)
        error($sformatf(
              "port %0d drove group 1 unlike group 0 in %0d unbifurcated cycles",
              p,
              phy[p].gang_mismatches
              ));
      if (partner[p].replay_tx.stale_acks != 0)
        error($sformatf(
              "port %0d sent %0d acks outside [A - 1, S - 1] in good flits",
              p,
              partner[p].replay_tx.stale_acks
              ));
      if (partner_b[p].replay_tx.stale_acks != 0)
        error($sformatf(
              "port %0d link B sent %0d acks outside [A - 1, S - 1] in good flits",
              p,
              partner_b[p].replay_tx.stale_acks
              ));
    end
    for (int p = 0; p < PortCount; p++)
    $display(
        "port %0d partner: state %s, sent %0d payload flits (%0d resent), received %0d (%0d duplicate, %0d uncorrectable, %0d corrected), NAKs %0d sent %0d received, %0d TLPs in",
        p,
        partner[p].state.name(),
        partner[p].payload_flits_sent,
        partner[p].resent_flits,
        partner[p].payload_flits_received,
        partner[p].duplicate_flits,
        partner[p].uncorrectable_flits,
        partner[p].corrected_flits,
        partner[p].naks_sent,
        partner[p].naks_received,
        partner[p].received.size()
    );
    for (int p = 0; p < PortCount; p++)
    if (partner_b[p].l0_entries != 0)
      $display(
          "port %0d link B partner: state %s, sent %0d payload flits (%0d resent), received %0d (%0d duplicate, %0d uncorrectable, %0d corrected), NAKs %0d sent %0d received, %0d TLPs in",
          p,
          partner_b[p].state.name(),
          partner_b[p].payload_flits_sent,
          partner_b[p].resent_flits,
          partner_b[p].payload_flits_received,
          partner_b[p].duplicate_flits,
          partner_b[p].uncorrectable_flits,
          partner_b[p].corrected_flits,
          partner_b[p].naks_sent,
          partner_b[p].naks_received,
          partner_b[p].received.size()
      );
    coverage.report();
  endfunction
endclass
