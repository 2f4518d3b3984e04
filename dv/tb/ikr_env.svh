// Testbench environment: partners, PHYs, AXI and APB agents, bring-up tasks

class ikr_env;
  localparam bit [AddrWidth-1:0] MmioBase[PortCount] = '{
      64'h0000_0010_0000_0000,
      64'h0000_0020_0000_0000
  };
  localparam bit [AddrWidth-1:0] MmioSize = 64'h0000_0000_4000_0000;
  localparam bit [AddrWidth-1:0] ConfigBase = 64'h0000_0030_0000_0000;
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
  localparam bit [15:0] PortControl = 16'h000;
  localparam bit [15:0] PortIdentity = 16'h008;
  localparam bit [15:0] PortErrorStatus = 16'h030;
  localparam bit [15:0] PortLinkStatus = 16'h034;
  localparam bit [15:0] PortPartnerPosted = 16'h060;
  localparam bit [15:0] PortDmaBase = 16'h040;
  localparam bit [15:0] PortDmaLimit = 16'h048;
  localparam bit [15:0] PortMsiBase = 16'h050;
  localparam bit [15:0] PortMsiLimit = 16'h058;
  localparam bit [31:0] ControlEnable = 32'h0000_0221;
  localparam bit [IdWidth-1:0] RequesterId[PortCount] = '{16'h0010, 16'h0011};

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

  function new(ikr_cfg_t cfg, virtual ikr_pipe_if pipe0, virtual ikr_pipe_if pipe1,
               virtual ikr_apb_if apb_vif, virtual ikr_axi_if host_vif, virtual ikr_axi_if dma0,
               virtual ikr_axi_if dma1);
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
      partner[p].expected_credit[ClassPosted] = '{header: 8'd64, data: 12'd1856};
      partner[p].expected_credit[ClassNonPosted] = '{header: 8'd32, data: 12'd32};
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
    process::self().set_randstate(random_state);
    for (int p = 0; p < PortCount; p++) partner[p].observer = coverage;
  endfunction

  function void error(string what);
    errors++;
    $error("%s", what);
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
      if (partner[p].replay_tx.stale_acks != 0)
        error($sformatf(
              "port %0d sent %0d acks outside [A - 1, S - 1] in good flits",
              p,
              partner[p].replay_tx.stale_acks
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
    coverage.report();
  endfunction
endclass
