// Bifurcated ports

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_bif extends ikr_tests_lane_long;
  // Link B's DMA addresses lie beside link A's in the port's one memory
  localparam bit [AddrWidth-1:0] LinkBDmaOffset = 64'h0800_0000;
  localparam int unsigned SmokeCycles = 10000;
  localparam int unsigned SmokePages = 256;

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

  task link_traffic(int target, int unsigned cycles);
    int p = ikr_env::target_port(target);
    ikr_scoreboard link_board = board[ikr_env::target_link(target)];
    ikr_requester requester = env.link_requester(target);
    bit [AddrWidth-1:0] mmio = ikr_env::link_mmio_base(target);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (open_requests(link_board.host_writes[p]) < 8) begin
        int unsigned bytes = random_size(1024);
        void'(link_board.host_write(
            p, link_address(mmio + WriteRegion, bytes), random_bytes(bytes), link_id(target)
        ));
      end
      if (open_requests(link_board.host_reads[p]) < 4) begin
        int unsigned bytes = random_size(1024);
        void'(link_board.host_read(
            p, link_address(mmio + ReadRegion, bytes), bytes, link_id(target)
        ));
      end
      if (requester.writes.size() - link_board.write_base[p] - link_board.b_count[p] < 8) begin
        int unsigned bytes = $urandom_range(512, 1);
        void'(link_board.dma_write(
            p,
            link_address(
                link_dma_base(target, WriteRegion), bytes
            ),
            bytes,
            $urandom_range(
                7
            ),
            $urandom_range(
                1)
        ));
      end
      if (requester.reads_outstanding() < 4) begin
        int unsigned bytes = $urandom_range(512, 1);
        bit [AddrWidth-1:0] region = $urandom_range(1) ? ReadRegion : WriteRegion;
        void'(link_board.dma_read(
            p, link_address(link_dma_base(target, region), bytes), bytes, $urandom_range(7)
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
      if (!targets[t]) continue;
      link_board.check_host_requests(p);
      foreach (link_board.host_reads[p][i]) link_board.check_host_read(link_board.host_reads[p][i]);
      link_board.check_dma_writes(p);
      link_board.check_dma_reads(p);
      $display("link %0d: %0d host writes, %0d host reads, %0d DMA writes, %0d DMA reads", t,
               link_board.host_writes[p].size(), link_board.host_reads[p].size(),
               link_board.b_count[p], link_board.dma_reads[p].size());
    end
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

  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "bif_smoke": bif_smoke();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
