// Bifurcated ports

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_bif extends ikr_tests_lane_long;
  // Link B's DMA addresses lie beside link A's in the port's one memory
  localparam bit [AddrWidth-1:0] LinkBDmaOffset = 64'h0800_0000;
  localparam int unsigned SmokeCycles = 10000;
  localparam int unsigned SmokePages = 256;
  localparam int unsigned ShortEpochs = 3;

  ikr_scoreboard board[LinkCount];

  function new(ikr_env environment);
    super.new(environment);
    board[LinkA] = sb;
  endfunction

  // ---------------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------------
  // The ports of the mask bifurcated, each link's scoreboard started
  task bring_up_links(bit [PortCount-1:0] ports, output bit ok);
    bit mode;
    bit present;
    bit refused;
    env.bring_up_bifurcated(ports, ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) begin
      env.port_mode(2 * p + LinkB, mode, present, refused);
      if (mode != ports[p] || present != ports[p] || refused)
        error($sformatf(
              "link B block of port %0d reads MODE %0d PRESENT %0d REFUSED %0d, bifurcated %0d",
              p,
              mode,
              present,
              refused,
              ports[p]
              ));
      for (int link = 0; link < LinkCount; link++) begin
        ikr_link_partner partner = env.link_partner(2 * p + link);
        int unsigned lanes = ports[p] ? 4 : 8;
        if ((link == LinkA || ports[p]) && partner.width() != lanes)
          error($sformatf(
                "link %0d trained at x%0d, expected x%0d", 2 * p + link, partner.width(), lanes));
      end
    end

    board[LinkB] = new(env, LinkB);
    for (int link = 0; link < LinkCount; link++)
      for (int p = 0; p < PortCount; p++) board[link].restart(p);
    for (int link = 0; link < LinkCount; link++) begin
      automatic int which = link;
      fork
        board[which].run();
      join_none
    end
  endtask

  // ---------------------------------------------------------------------------
  // Traffic on one link
  // ---------------------------------------------------------------------------
  // Host IDs differ between the links, so that the AXI ID rule never holds one behind the other
  function bit [AxiIdWidth-1:0] link_id(int target);
    return {target[1:0], 2'd0, 4'($urandom_range(15))};
  endfunction

  function bit [AddrWidth-1:0] link_address(bit [AddrWidth-1:0] base, int unsigned bytes);
    return base + AddrWidth'(PageBytes * $urandom_range(SmokePages - 1)) +
        AddrWidth'($urandom_range(PageBytes - bytes));
  endfunction

  function bit [AddrWidth-1:0] link_dma_base(int target, bit [AddrWidth-1:0] region);
    return ikr_env::DmaBase + region + (ikr_env::target_link(target) == LinkB ? LinkBDmaOffset : 0);
  endfunction

  function int unsigned open_requests(ikr_host_request requests[$]);
    int unsigned count;
    foreach (requests[i]) if (!requests[i].transfer.done) count++;
    return count;
  endfunction

  // A configuration write of a fresh register, or a read of one whose write was answered
  function void link_config(int target);
    int p = ikr_env::target_port(target);
    ikr_scoreboard link_board = board[ikr_env::target_link(target)];
    ikr_host_request written[$];
    bit [27:0] offset;
    ikr_host_request writes[$] = link_board.config_writes[p];
    foreach (writes[i]) if (writes[i].transfer.done) written.push_back(writes[i]);
    if (written.size() != 0 && $urandom_range(1) != 0) begin
      offset = written[$urandom_range(written.size()-1)].transfer.address[27:0];
      void'(link_board.config_read(p, offset, link_id(target)));
      return;
    end
    offset = {8'($urandom_range(3, 1)), 5'($urandom), 3'($urandom), 10'($urandom), 2'b00};
    void'(link_board.config_write(p, offset, $urandom, 4'($urandom), link_id(target)));
  endfunction

  // Closed-loop host and partner traffic on one link, in the windows of the traffic tests
  task link_traffic(int target, int unsigned cycles);
    int p = ikr_env::target_port(target);
    ikr_scoreboard link_board = board[ikr_env::target_link(target)];
    ikr_requester requester = env.link_requester(target);
    bit [AddrWidth-1:0] mmio = ikr_env::link_mmio_base(target);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      int unsigned bytes;
      int unsigned function_number;
      bit [AddrWidth-1:0] address;
      bit [AddrWidth-1:0] region;

      // Host requests
      if (open_requests(
              link_board.host_writes[p]
          ) + open_requests(
              link_board.config_writes[p]
          ) < host_write_window[p]) begin
        bytes   = random_size(write_bytes_max);
        address = link_address(mmio + WriteRegion, bytes);
        if ($urandom_range(999) < config_rate) link_config(target);
        else void'(link_board.host_write(p, address, random_bytes(bytes), link_id(target)));
      end
      if (open_requests(
              link_board.host_reads[p]
          ) + open_requests(
              link_board.config_reads[p]
          ) < host_read_window[p]) begin
        bytes   = random_size(read_bytes_max);
        address = link_address(mmio + ReadRegion, bytes);
        if ($urandom_range(999) < config_rate) link_config(target);
        else void'(link_board.host_read(p, address, bytes, link_id(target)));
      end

      // Partner requests
      function_number = $urandom_range(7);
      if (requester.writes.size() - link_board.write_base[p] - link_board.b_count[p] <
          dma_write_window[p]) begin
        bytes   = $urandom_range(512, 1);
        address = link_address(link_dma_base(target, WriteRegion), bytes);
        void'(link_board.dma_write(
            p, address, bytes, function_number, $urandom_range(999) < ro_rate
        ));
      end
      if (requester.reads_outstanding() < dma_read_window[p]) begin
        bytes   = $urandom_range(512, 1);
        region  = $urandom_range(1) != 0 ? ReadRegion : WriteRegion;
        address = link_address(link_dma_base(target, region), bytes);
        void'(link_board.dma_read(
            p, address, bytes, function_number, $urandom_range(999) < ro_rate
        ));
      end
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // Everything issued on the links of the mask answered, and the posted writes delivered
  task drain_links(bit [LinkTargetCount-1:0] targets, output bit ok);
    ok = 0;
    for (int unsigned i = 0; i < 200000 && !ok; i++) begin
      ok = env.host.outstanding == 0;
      for (int t = 0; t < LinkTargetCount; t++) begin
        int p = ikr_env::target_port(t);
        ikr_scoreboard link_board = board[ikr_env::target_link(t)];
        if (!targets[t]) continue;
        ok &= env.link_partner(
            t
        ).idle() && env.link_requester(
            t
        ).reads_outstanding() == 0 && env.link_completer(
            t
        ).pending.size() == 0 && link_board.posted_owed(
            p
        ) == 0 && env.link_requester(
            t
        ).writes.size() - link_board.write_base[p] == link_board.b_count[p];
      end
      @(posedge env.pipe_vif[0].clk);
    end
    if (!ok)
      error($sformatf("links did not drain, %0d host responses missing", env.host.outstanding));
    env.wait_cycles(200);
  endtask

  function void check_links(bit [LinkTargetCount-1:0] targets);
    for (int t = 0; t < LinkTargetCount; t++) begin
      int p = ikr_env::target_port(t);
      ikr_scoreboard link_board = board[ikr_env::target_link(t)];
      ikr_host_request reads[$];
      ikr_host_request writes[$];
      if (!targets[t]) continue;
      reads  = {link_board.host_reads[p], link_board.config_reads[p]};
      writes = link_board.config_writes[p];
      link_board.check_host_requests(p);
      foreach (reads[i]) link_board.check_host_read(reads[i]);
      foreach (writes[i])
      if (writes[i].transfer.resp != AxiRespOkay)
        error($sformatf("link %0d CfgWr answered %0d", t, writes[i].transfer.resp));
      link_board.check_dma_writes(p);
      link_board.check_dma_reads(p);
      $display(
          "link %0d: %0d host writes, %0d host reads, %0d configuration, %0d DMA writes, %0d DMA reads",
          t, link_board.host_writes[p].size(), link_board.host_reads[p].size(),
          link_board.config_writes[p].size() + link_board.config_reads[p].size(),
          link_board.b_count[p], link_board.dma_reads[p].size());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Use case 1 on links
  // ---------------------------------------------------------------------------
  // About one flit in 100 uncorrectable with bursts on both channels of each link of the mask,
  // and receive gaps on their ports. Without FEC every byte error fails the CRC, so the lite
  // build gets no correctable errors and keeps that rate.
  function void noisy_links(bit [LinkTargetCount-1:0] targets);
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_channel channels[2];
      if (!targets[t]) continue;
      channels[0] = env.link_downstream(t);
      channels[1] = env.link_upstream(t);
      foreach (channels[d]) begin
        channels[d].set_noisy();
        if (!env.cfg.fec_enable) channels[d].correctable_rate = 0;
      end
      env.phy[ikr_env::target_port(t)].gap_rate = 50;
    end
  endfunction

  // The logs of a checked epoch go, and the link's scoreboard starts again. The port's memory log
  // goes only with both of its links.
  function void forget_link(int target);
    int p = ikr_env::target_port(target);
    ikr_scoreboard link_board = board[ikr_env::target_link(target)];
    ikr_requester requester = env.link_requester(target);
    ikr_completer completer = env.link_completer(target);
    ikr_link_partner partner = env.link_partner(target);
    requester.writes.delete();
    requester.finished.delete();
    completer.writes.delete();
    completer.requests.delete();
    partner.received.delete();
    link_board.received_seen[p] = 0;
    link_board.restart(p);
  endfunction

  function void forget_memory(int p);
    env.memory[p].writes.delete();
    env.memory[p].reads.delete();
    env.memory[p].bursts.delete();
    env.memory[p].b_logged = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Port 0 bifurcated beside an unbifurcated port 1, host and DMA traffic on both of port 0's
  // links under backpressure
  task bif_smoke();
    bit ok;
    bring_up_links(2'b01, ok);
    if (!ok) return;
    backpressure();
    fork
      link_traffic(2 * 0 + LinkA, SmokeCycles);
      link_traffic(2 * 0 + LinkB, SmokeCycles);
    join
    drain_links(4'b0011, ok);
    check_links(4'b0011);
    if (env.memory[0].interleaved_beats == 0)
      $display("port 0 DMA memory interleaved no R beats of the two links");
    for (int t = 0; t < 3; t++)
      if (env.link_partner(t).l0_entries != 1)
        error($sformatf("link %0d entered L0 %0d times", t, env.link_partner(t).l0_entries));
  endtask



  // Use case 1 on four links at once: both ports bifurcated, mixed traffic through noisy channels
  // on every link, and each epoch drained and checked by the links' scoreboards
  task bif_uc1_short();
    bit ok;
    bring_up_links('1, ok);
    if (!ok) return;
    backpressure();
    ro_rate = 250;
    noisy_links('1);
    for (int epoch = 0; epoch < ShortEpochs; epoch++) begin
      fork
        link_traffic(2 * 0 + LinkA, ShortEpochCycles);
        link_traffic(2 * 0 + LinkB, ShortEpochCycles);
        link_traffic(2 * 1 + LinkA, ShortEpochCycles);
        link_traffic(2 * 1 + LinkB, ShortEpochCycles);
      join
      drain_links('1, ok);
      check_links('1);
      $display("EPOCH %0d errors %0d", epoch + 1, env.errors);
      if (env.errors != 0) break;
      for (int t = 0; t < LinkTargetCount; t++) forget_link(t);
      for (int p = 0; p < PortCount; p++) forget_memory(p);
    end
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_link_partner partner = env.link_partner(t);
      $display("link %0d payload flits to partner %0d from partner %0d, uncorrectable %0d %0d", t,
               partner.payload_flits_received, partner.payload_flits_sent, env.link_downstream(t
               ).uncorrectable_flits, env.link_upstream(t).uncorrectable_flits);
    end
  endtask

  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "bif_smoke": bif_smoke();
      "bif_uc1_short": bif_uc1_short();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
