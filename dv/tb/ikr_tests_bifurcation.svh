// Bifurcated ports: link pairs under traffic, mode changes, mismatches, resets and sibling bounds

// Once armed, the next selective NAK a link sends is lost on the wire. Every NAK is counted.
class ikr_nak_loss extends ikr_flit_arrival;
  ikr_channel channel;
  bit fec_enable;
  bit armed;
  int unsigned lost;
  int unsigned selective;
  int unsigned repeats;
  int unsigned go_backs;
  bit [SeqWidth-1:0] lost_sequence;

  function new(ikr_channel channel, bit fec_enable);
    this.channel = channel;
    this.fec_enable = fec_enable;
  endfunction

  virtual function void arrive(ref ikr_flit_t flit, input longint unsigned now);
    ikr_flit_t copy = flit;
    ikr_codeword_status_e status[FecCodewords];
    ikr_link_control_t control;
    if (!ikr_flit_codec::decode(copy, fec_enable, status)) return;
    control = ikr_flit_codec::get_control(copy);
    if (control.flit_type == FlitTraining) return;
    case (control.nak_kind)
      NakSelective: begin
        selective++;
        if (armed) begin
          armed = 0;
          lost++;
          lost_sequence = control.ack + 1 + SeqWidth'(control.nak_offset);
          channel.corrupt_whole(flit);
        end
      end
      NakRepeat: repeats++;
      NakGoBackN: go_backs++;
      default: ;
    endcase
  endfunction
endclass

// Link targets are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_bifurcation extends ikr_tests_bif;
  typedef enum int {
    LoadOff,
    LoadRandom,
    LoadSteady,
    LoadPaced,
    LoadDmaWrites,
    LoadDmaReads
  } load_e;

  // A write burst on a port's DMA master, as W meets it
  typedef struct {
    int core;
    int unsigned beats;
    int unsigned sent;
    int unsigned serial;
    bit drain;  // owed by a core in reset when W was stopped, so every later beat is empty
  } w_burst_t;

  localparam bit [AddrWidth-1:0] LinkDmaStride = 64'h0800_0000;
  localparam bit [31:0] ConfigBEnable = 32'h0000_0001;
  localparam bit [31:0] ModeRefused = 32'h0000_0100;
  localparam int unsigned UpPolls = 400;
  localparam int unsigned ModeSettleCycles = 16;
  localparam int unsigned SiblingCycles = 600;
  localparam int unsigned LongFlitGoal = 10000;
  localparam int unsigned LongEpochCycles = 20000;
  localparam int unsigned LongEpochLimit = 40;
  localparam int unsigned DrainCycles = 200000;
  localparam int unsigned HeldDue = 32'h7FFF_FFFF;
  localparam int unsigned BurstBeats = 8;
  localparam int unsigned StarvedCreditCycles = 9 * CyclesPerMicrosecond;
  localparam int unsigned OtherPort = 1;
  localparam int OtherTarget = 2;
  localparam int unsigned HostQuietCycles = 5000;
  localparam int unsigned ReleaseCycles = 8;

  ikr_port_mode_e mode_of[PortCount];
  ikr_board_e board_kind[PortCount];
  bit boards_running;

  // Per-link load, windows and request bookkeeping
  load_e load[LinkTargetCount];
  bit links_on;
  int unsigned generation;
  int unsigned win_write[LinkTargetCount];
  int unsigned win_read[LinkTargetCount];
  int unsigned paused_write[LinkTargetCount];
  int unsigned paused_read[LinkTargetCount];
  int unsigned win_dma_write[LinkTargetCount];
  int unsigned win_dma_read[LinkTargetCount];
  int unsigned pace_write[LinkTargetCount];
  int unsigned pace_read[LinkTargetCount];
  bit pace_dma[LinkTargetCount];
  int unsigned link_open[LinkTargetCount][4];
  ikr_host_request link_open_mark[LinkTargetCount][4];
  ikr_host_request link_configs[LinkTargetCount][$];
  ikr_host_request link_check_writes[LinkTargetCount][$];
  ikr_host_request link_check_reads[LinkTargetCount][$];
  int unsigned link_check_page[LinkTargetCount];
  int unsigned link_slot[LinkTargetCount];
  int unsigned link_tick[LinkTargetCount];

  // Byte histories per link, one entry a cycle
  longint unsigned hist_to_link[LinkTargetCount][$];
  longint unsigned hist_to_host[LinkTargetCount][$];
  longint unsigned hist_dma_read[LinkTargetCount][$];
  longint unsigned dma_read_bytes[LinkTargetCount];
  int unsigned dma_read_seen[LinkTargetCount];
  longint unsigned hist_start;
  bit hist_on;
  longint unsigned link_contained_at;

  // W order on each port's DMA master and a stop of W at one beat of one core's burst
  w_burst_t w_order[PortCount][$];
  int unsigned w_serial[PortCount];
  bit w_armed[PortCount];
  int w_arm_core[PortCount];
  int unsigned w_arm_beat[PortCount];
  bit w_stopped[PortCount];
  int unsigned w_watched[PortCount];
  bit w_watched_done[PortCount];
  int unsigned w_drained_beats[PortCount];
  int unsigned w_kept[PortCount];  // beats after a reset that may still carry their data
  int unsigned w_drain_errors[PortCount];
  bit w_watching;
  bit r_held[PortCount][LinkCount];
  bit r_hold_on;

  // Lanes of each link in its own numbers, index ToPort or ToPartner
  bit [3:0] link_lanes[LinkTargetCount][2];

  function new(ikr_env environment);
    super.new(environment);
    for (int t = 0; t < LinkTargetCount; t++) begin
      load[t] = LoadRandom;
      win_write[t] = 8;
      win_read[t] = 4;
      win_dma_write[t] = 8;
      win_dma_read[t] = 4;
      pace_write[t] = 40;
      pace_read[t] = 80;
      pace_dma[t] = 1;
      link_lanes[t] = '{4'hF, 4'hF};
    end
    for (int p = 0; p < PortCount; p++) begin
      mode_of[p] = ModeX8;
      board_kind[p] = BoardX8;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Links as targets
  // ---------------------------------------------------------------------------
  static function int port_of(int t);
    return t / LinkCount;
  endfunction

  static function int link_of(int t);
    return t % LinkCount;
  endfunction

  static function int target_of(int p, int link);
    return LinkCount * p + link;
  endfunction

  static function int sibling_of(int t);
    return t ^ 1;
  endfunction

  function ikr_scoreboard link_sb(int t);
    return board[link_of(t)];
  endfunction

  function bit present(int t);
    return link_of(t) == LinkA || mode_of[port_of(t)] == ModeBifurcated;
  endfunction

  // Links that train with the modes and boards set: an x8 board on a bifurcated port and two x4
  // partners on an unbifurcated one leave only link A
  function bit [LinkTargetCount-1:0] trained_links();
    bit [LinkTargetCount-1:0] links = '0;
    for (int p = 0; p < PortCount; p++) begin
      links[target_of(p, LinkA)] = 1'b1;
      links[target_of(p, LinkB)] = mode_of[p] == ModeBifurcated && board_kind[p] == BoardTwoX4;
    end
    return links;
  endfunction

  function bit trained(int t);
    bit [LinkTargetCount-1:0] links = trained_links();
    return links[t];
  endfunction

  // Partner writes of a link that have their B, and TLPs its partner took
  function int unsigned b_count_of(int t);
    ikr_scoreboard link_board = link_sb(t);
    return link_board.b_count[port_of(t)];
  endfunction

  function int unsigned moved(int t);
    ikr_link_partner partner = env.link_partner(t);
    return partner.received.size() + b_count_of(t);
  endfunction

  function bit [AddrWidth-1:0] dma_region(int t, bit [AddrWidth-1:0] region);
    return ikr_env::DmaBase + LinkDmaStride * AddrWidth'(link_of(t)) + region;
  endfunction

  function bit [AddrWidth-1:0] mmio_region(int t, bit [AddrWidth-1:0] region);
    return ikr_env::link_mmio_base(t) + region;
  endfunction

  task read_link(int t, bit [15:0] offset, output bit [31:0] value);
    env.read_register(env.link_register(t, offset), value);
  endtask

  task write_link(int t, bit [15:0] offset, bit [31:0] value);
    env.write_register(env.link_register(t, offset), value);
  endtask

  function void drop_link_requests(int t);
    ikr_requester requester = env.link_requester(t);
    ikr_link_partner partner = env.link_partner(t);
    ikr_completer completer = env.link_completer(t);
    completer.pending.delete();
    requester.outbound.delete();
    requester.outstanding.delete();
    requester.untagged.delete();
    for (int c = 0; c < 3; c++) partner.tx_queue[c].delete();
    partner.tx_stream.delete();
  endfunction

  function void set_link_down(int t, bit down);
    if (link_of(t) == LinkA) env.phy[port_of(t)].link_down = down;
    else env.phy[port_of(t)].link_down_b = down;
  endfunction

  // ---------------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------------
  task configure_links_msi();
    sb.msi_base = MsiBase;
    sb.msi_limit = MsiBase + 64'hFFF;
    board[LinkB].msi_base = MsiBase;
    board[LinkB].msi_limit = MsiBase + 64'hFFF;
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_requester requester = env.link_requester(t);
      env.write_wide(env.link_register(t, ikr_env::PortMsiBase), MsiBase);
      env.write_wide(env.link_register(t, ikr_env::PortMsiLimit), MsiBase + 64'hFFF);
      requester.msi_address = MsiBase;
    end
  endtask

  // Second configuration window on, at its base
  task enable_config_b();
    env.write_register(ikr_env::RegConfigBaseB, ikr_env::ConfigBaseB[31:0] | ConfigBEnable);
    env.write_register(ikr_env::RegConfigBaseB + 16'd4, ikr_env::ConfigBaseB[63:32]);
  endtask

  task set_control(int t, bit [31:0] control);
    int p = port_of(t);
    ikr_scoreboard link_board = link_sb(t);
    link_board.max_payload[p] = 128 << (control[6:4] > 2 ? 2 : control[6:4]);
    link_board.max_read[p] = 128 << (control[10:8] > 2 ? 2 : control[10:8]);
    link_board.write_fence[p] = control[3];
    write_link(t, ikr_env::PortControl, control);
  endtask

  task start_boards();
    if (boards_running) return;
    boards_running = 1;
    for (int link = 0; link < LinkCount; link++) begin
      automatic int which = link;
      fork
        board[which].run();
      join_none
    end
  endtask

  // Modes and boards of both ports, windows of all four links, enable, and every link that the
  // boards allow in L0
  task bif_start(output bit ok, input ikr_port_mode_e mode0 = ModeBifurcated,
                 input ikr_port_mode_e mode1 = ModeX8, input ikr_board_e board0 = BoardTwoX4,
                 input ikr_board_e board1 = BoardX8,
                 input bit [31:0] control = ikr_env::ControlEnable);
    bit [31:0] id;
    bit slverr;
    if (board[LinkB] == null) board[LinkB] = new(env, LinkB);
    mode_of[0] = mode0;
    mode_of[1] = mode1;
    board_kind[0] = board0;
    board_kind[1] = board1;
    env.apb.read(ikr_env::RegId, id, slverr);
    if (slverr || id != 32'h494B_0100) begin
      error($sformatf("ID register reads %08h with PSLVERR %0d", id, slverr));
      ok = 0;
      return;
    end
    env.configure(0);
    env.configure_b(0);
    enable_config_b();
    configure_links_msi();
    for (int p = 0; p < PortCount; p++) begin
      env.set_board(p, board_kind[p]);
      if (mode_of[p] == ModeBifurcated) begin
        env.set_port_mode(p, ModeBifurcated, ok);
        if (!ok) begin
          error($sformatf("port %0d refused the mode command after reset", p));
          return;
        end
      end
    end
    for (int t = 0; t < LinkTargetCount; t++) begin
      if (present(t)) set_control(t, control);
      if (!trained(t)) load[t] = LoadOff;
    end
    env.wait_targets_up(trained_links(), UpPolls, ok);
    if (!ok) begin
      error($sformatf("links %04b did not reach L0", trained_links()));
      return;
    end
    for (int t = 0; t < LinkTargetCount; t++) link_sb(t).restart(port_of(t));
    start_boards();
  endtask

  // ---------------------------------------------------------------------------
  // Requests of one link
  // ---------------------------------------------------------------------------
  function ikr_host_request link_host_write(int t);
    int unsigned bytes = random_size(write_bytes_max);
    bit [AddrWidth-1:0] address = random_address(mmio_region(t, WriteRegion), bytes);
    bit [BeatBytes-1:0] strobe[$];
    if ($urandom_range(999) < sparse_rate) sparse_strobes(address, bytes, strobe);
    return link_sb(t).host_write(port_of(t), address, random_bytes(bytes), link_id(t), strobe);
  endfunction

  function ikr_host_request link_host_read(int t);
    int unsigned bytes = random_size(read_bytes_max);
    return link_sb(
        t
    ).host_read(
        port_of(t), random_address(mmio_region(t, ReadRegion), bytes), bytes, link_id(t)
    );
  endfunction

  // Configuration write of a fresh register, or a read of one whose write has its B
  function ikr_host_request link_config_request(int t);
    int p = port_of(t);
    bit [27:0] offset;
    ikr_host_request written[$];
    foreach (link_configs[t][i])
    if (link_configs[t][i].transfer.done) written.push_back(link_configs[t][i]);
    if (written.size() != 0 && $urandom_range(1) != 0) begin
      ikr_host_request write = written[$urandom_range(written.size()-1)];
      return link_sb(t).config_read(p, write.expected[0].address[27:0], link_id(t));
    end
    offset = {8'($urandom_range(3, 1)), 5'($urandom), 3'($urandom), 10'($urandom), 2'b00};
    link_configs[t].push_back(link_sb(t).config_write(p, offset, $urandom, 4'($urandom), link_id(t)
                              ));
    return link_configs[t][$];
  endfunction

  function void link_dma_write(int t);
    int unsigned bytes;
    bit [AddrWidth-1:0] address;
    if (fixed_write_bytes == 0 && $urandom_range(999) < msi_rate) begin
      void'(env.link_requester(t).msi($urandom_range(31), $urandom_range(7)));
      return;
    end
    bytes = fixed_write_bytes != 0 ? fixed_write_bytes : $urandom_range(512, 1);
    if (fixed_write_bytes != 0)
      address = dma_region(
          t, WriteRegion
      ) + AddrWidth'(fixed_write_bytes * $urandom_range(
          RegionPages - 1
      ));
    else address = random_address(dma_region(t, WriteRegion), bytes);
    void'(link_sb(
        t
    ).dma_write(
        port_of(
            t
        ),
        address,
        bytes,
        $urandom_range(
            7
        ),
        $urandom_range(
            999
        ) < ro_rate,
        $urandom_range(
            999) < ido_rate
    ));
  endfunction

  // IDO only where no write lands
  function void link_dma_read(int t, int unsigned bytes = 0);
    bit ido = $urandom_range(999) < ido_rate;
    bit [AddrWidth-1:0] region = (ido || $urandom_range(1) != 0) ? ReadRegion : WriteRegion;
    if (bytes == 0) bytes = $urandom_range(512, 1);
    void'(link_sb(
        t
    ).dma_read(
        port_of(
            t
        ),
        random_address(
            dma_region(t, region), bytes
        ),
        bytes,
        $urandom_range(
            7
        ),
        $urandom_range(
            999
        ) < ro_rate,
        ido
    ));
  endfunction

  function int unsigned link_host_pending(int t, bit write);
    ikr_scoreboard board = link_sb(t);
    int p = port_of(t);
    if (write)
      return count_open(
          board.host_writes[p], link_open[t][0], link_open_mark[t][0]
      ) + count_open(
          board.config_writes[p], link_open[t][1], link_open_mark[t][1]
      );
    return count_open(
        board.host_reads[p], link_open[t][2], link_open_mark[t][2]
    ) + count_open(
        board.config_reads[p], link_open[t][3], link_open_mark[t][3]
    );
  endfunction

  function int unsigned link_dma_pending(int t);
    ikr_scoreboard board = link_sb(t);
    int p = port_of(t);
    return env.link_requester(t).writes.size() - board.write_base[p] - board.b_count[p];
  endfunction

  function int unsigned link_reads_pending(int t);
    return env.link_requester(t).reads_outstanding();
  endfunction

  // A write to a fresh address, then after its B a read of the same bytes
  function void link_write_then_read(int t);
    int p = port_of(t);
    while (link_check_writes[t].size() != 0 && link_check_writes[t][0].transfer.done &&
           (win_read[t] == 0 || link_host_pending(
        t, 0
    ) < win_read[t])) begin
      ikr_host_request write = link_check_writes[t].pop_front();
      if (write.transfer.resp == AxiRespOkay)
        link_check_reads[t].push_back(link_sb(t).host_read(
                                      p, write.transfer.address, write.transfer.bytes, link_id(t)));
    end
    if (link_check_writes[t].size() < 2) begin
      int unsigned bytes = $urandom_range(256, 1);
      bit [AddrWidth-1:0] address = mmio_region(
          t, CheckRegion
      ) + AddrWidth'(PageBytes * (link_check_page[t] % RegionPages)) + AddrWidth'($urandom_range(
          PageBytes - bytes
      ));
      link_check_page[t]++;
      link_check_writes[t].push_back(link_sb(t).host_write(
                                     p, address, random_bytes(bytes), link_id(t)));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------
  function void random_step(int t, ref int unsigned pass);
    if (win_write[t] != 0 && link_host_pending(t, 1) < win_write[t]) begin
      if ($urandom_range(999) < config_rate) void'(link_config_request(t));
      else void'(link_host_write(t));
    end
    if (win_read[t] != 0 && link_host_pending(t, 0) < win_read[t]) begin
      if ($urandom_range(999) < config_rate) void'(link_config_request(t));
      else void'(link_host_read(t));
    end
    if (win_dma_write[t] != 0 && link_dma_pending(t) < win_dma_write[t]) link_dma_write(t);
    if (win_dma_read[t] != 0 && link_reads_pending(t) < win_dma_read[t]) link_dma_read(t);
    pass++;
    if (win_write[t] != 0 && pass % 64 == 0) link_write_then_read(t);
  endfunction

  // 512-byte host writes and reads and partner writes, closed loop at the windows
  function void steady_step(int t);
    int p = port_of(t);
    bit [AddrWidth-1:0] offset = AddrWidth'(512 * (link_slot[t] % (8 * RegionPages)));
    if (win_write[t] != 0 && link_host_pending(t, 1) < win_write[t])
      void'(link_sb(
          t
      ).host_write(
          p, mmio_region(t, WriteRegion) + offset, random_bytes(512), link_id(t)
      ));
    if (win_read[t] != 0 && link_host_pending(t, 0) < win_read[t])
      void'(link_sb(t).host_read(p, mmio_region(t, ReadRegion) + offset, 512, link_id(t)));
    if (win_dma_write[t] != 0 && link_dma_pending(t) < win_dma_write[t])
      void'(link_sb(t).dma_write(p, dma_region(t, WriteRegion) + offset, 512, 0));
    if (win_dma_read[t] != 0 && link_reads_pending(t) < win_dma_read[t])
      void'(link_sb(t).dma_read(p, dma_region(t, ReadRegion) + offset, 512, 0));
    link_slot[t]++;
  endfunction

  // Host requests on a fixed period whatever their latency, so that the link asks the same of
  // the shared host slave before and after it is contained
  function void paced_step(int t);
    int p = port_of(t);
    bit [AddrWidth-1:0] offset = AddrWidth'(512 * (link_tick[t] % (8 * RegionPages)));
    if (link_tick[t] % pace_write[t] == 0 && link_host_pending(t, 1) < win_write[t])
      void'(link_sb(
          t
      ).host_write(
          p, mmio_region(t, WriteRegion) + offset, random_bytes(512), link_id(t)
      ));
    if (link_tick[t] % pace_read[t] == 0 && link_host_pending(t, 0) < win_read[t])
      void'(link_sb(t).host_read(p, mmio_region(t, ReadRegion) + offset, 512, link_id(t)));
    if (pace_dma[t] && link_dma_pending(t) < win_dma_write[t])
      void'(link_sb(t).dma_write(p, dma_region(t, WriteRegion) + offset, 512, 0));
    if (pace_dma[t] && link_reads_pending(t) < win_dma_read[t])
      void'(link_sb(t).dma_read(p, dma_region(t, ReadRegion) + offset, 512, 0));
    link_tick[t]++;
  endfunction

  // 512-byte aligned partner writes, every one an eight-beat burst, beside light host traffic
  function void dma_writes_step(int t, ref int unsigned pass);
    int p = port_of(t);
    if (link_dma_pending(t) < win_dma_write[t])
      void'(link_sb(
          t
      ).dma_write(
          p,
          dma_region(
              t, WriteRegion
          ) + AddrWidth'(512 * (
          link_slot[t]++
          % (8 * RegionPages))),
          512,
          $urandom_range(
              7)
      ));
    if (win_write[t] != 0 && link_host_pending(t, 1) < win_write[t]) void'(link_host_write(t));
    if (win_read[t] != 0 && link_host_pending(t, 0) < win_read[t]) void'(link_host_read(t));
    pass++;
  endfunction

  // 512-byte partner reads at the window, nothing else
  function void dma_reads_step(int t);
    int p = port_of(t);
    if (link_reads_pending(t) < win_dma_read[t])
      void'(link_sb(
          t
      ).dma_read(
          p,
          dma_region(
              t, ReadRegion
          ) + AddrWidth'(512 * (
          link_slot[t]++
          % (8 * RegionPages))),
          512,
          0
      ));
  endfunction

  task link_loop(int t, int unsigned run);
    int unsigned pass;
    while (links_on && run == generation) begin
      // A link without a partner to train with carries nothing, whatever its load says
      if (trained(t))
        case (load[t])
          LoadRandom: random_step(t, pass);
          LoadSteady: steady_step(t);
          LoadPaced: paced_step(t);
          LoadDmaWrites: dma_writes_step(t, pass);
          LoadDmaReads: dma_reads_step(t);
          default: ;
        endcase
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  task start_links();
    links_on = 1;
    generation++;
    for (int t = 0; t < LinkTargetCount; t++) begin
      automatic int target = t;
      automatic int unsigned run = generation;
      fork
        link_loop(target, run);
      join_none
    end
  endtask

  // Nothing left on any link: host responses, partner queues, reads, writes and posted MWr
  function bit links_quiet();
    bit quiet = env.host.outstanding == 0;
    for (int t = 0; t < LinkTargetCount; t++)
    quiet &= env.link_partner(
        t
    ).idle() && link_reads_pending(
        t
    ) == 0 && env.link_completer(
        t
    ).pending.size() == 0 && link_dma_pending(
        t
    ) == 0;
    return quiet;
  endfunction

  task stop_links(output bit ok, input int unsigned max_cycles = DrainCycles);
    links_on = 0;
    ok = 0;
    for (int unsigned i = 0; i < max_cycles; i++) begin
      if (links_quiet()) begin
        ok = 1;
        break;
      end
      @(posedge env.pipe_vif[0].clk);
    end
    if (!ok) begin
      error($sformatf(
            "links did not drain within %0d cycles: %0d host responses missing",
            max_cycles,
            env.host.outstanding
            ));
      for (int t = 0; t < LinkTargetCount; t++)
      $display(
          "link %0d: %0d DMA reads outstanding, %0d DMA writes without B, %0d completions queued, partner %s",
          t,
          link_reads_pending(
              t
          ),
          link_dma_pending(
              t
          ),
          env.link_completer(
              t
          ).pending.size(),
          env.link_partner(
              t
          ).state.name()
      );
    end
    for (int unsigned i = 0; i < PostedDrainCycles; i += 16) begin
      bit delivered = 1;
      for (int t = 0; t < LinkTargetCount; t++)
      delivered &= link_sb(t).posted_owed(port_of(t)) == 0;
      if (delivered) break;
      env.wait_cycles(16);
    end
    env.wait_cycles(200);
  endtask

  // Every scoreboard check of the links given. DECERR is allowed where windows were emptied,
  // drops where a link was contained or reset.
  task check_link_set(bit [LinkTargetCount-1:0] links = '1, bit allow_drops = 0,
                      bit allow_refused = 0);
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_scoreboard board = link_sb(t);
      int p = port_of(t);
      if (!links[t]) continue;
      board.check_host_requests(p, allow_drops, allow_refused);
      foreach (board.host_reads[p][i])
      check_link_read(board, board.host_reads[p][i], allow_drops || allow_refused, allow_refused);
      foreach (board.config_reads[p][i])
      check_link_read(board, board.config_reads[p][i], allow_drops || allow_refused, allow_refused);
      foreach (board.config_writes[p][i]) begin
        bit [1:0] resp = board.config_writes[p][i].transfer.resp;
        if (!(resp == AxiRespOkay || (allow_drops && resp == AxiRespSlverr) ||
              (allow_refused && resp != AxiRespOkay)))
          error($sformatf("link %0d CfgWr answered %0d", t, resp));
      end
      board.check_dma_writes(p, allow_drops);
      board.check_dma_reads(p, allow_drops);
      $display(
          "scoreboard: link %0d host %0d writes, %0d reads, %0d config; DMA %0d writes, %0d reads",
          t, board.host_writes[p].size(), board.host_reads[p].size(),
          board.config_writes[p].size() + board.config_reads[p].size(), board.b_count[p],
          board.dma_reads[p].size());
    end
  endtask

  function void check_link_read(ikr_scoreboard board, ikr_host_request read, bit allow_slverr,
                                bit allow_decerr);
    bit [1:0] resp = read.transfer.resp;
    if (read.transfer.done && allow_decerr && resp == AxiRespDecerr) return;
    if (read.transfer.done && allow_slverr && resp == AxiRespSlverr) return;
    board.check_host_read(read);
  endfunction

  // Stop, drain and check every link, and no link went down on its own
  task finish_links(bit [LinkTargetCount-1:0] links = '1);
    bit ok;
    stop_links(ok);
    check_link_set(links);
    for (int t = 0; t < LinkTargetCount; t++)
      if (links[t] && env.link_partner(t).link_downs != 0)
        error($sformatf(
              "link %0d partner took the link down %0d times", t, env.link_partner(t).link_downs));
  endtask

  // Bursts a link owes when its core goes into reset may end in empty beats from the drain. The
  // reset reaches the core a few cycles after the register write, so bursts issued meanwhile are
  // marked as well.
  task mark_link_reset(int t, int unsigned cycles = 64);
    automatic int target = t;
    fork
      repeat (cycles) begin
        link_sb(target).link_reset(port_of(target));
        @(posedge env.pipe_vif[0].clk);
      end
    join_none
  endtask

  // Forget a link's epoch after a reset or containment and start the next one
  task restart_link(int t);
    drop_link_requests(t);
    link_sb(t).restart(port_of(t));
    link_configs[t].delete();
    link_check_writes[t].delete();
    link_check_reads[t].delete();
    for (int k = 0; k < 4; k++) link_open[t][k] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Link state and registers
  // ---------------------------------------------------------------------------
  task wait_link_l0(int t, int unsigned polls, output bit ok);
    env.wait_targets_up(LinkTargetCount'(1) << t, polls, ok);
    if (!ok) error($sformatf("link %0d did not reach L0", t));
  endtask

  task read_mode(int t, output bit mode, output bit is_present, output bit refused);
    env.port_mode(t, mode, is_present, refused);
  endtask

  task check_mode(string label, int t, bit mode, bit is_present, bit refused);
    bit got_mode;
    bit got_present;
    bit got_refused;
    read_mode(t, got_mode, got_present, got_refused);
    if (got_mode != mode || got_present != is_present || got_refused != refused)
      error($sformatf(
            "%s: link %0d PORT_MODE MODE %0d PRESENT %0d REFUSED %0d, expected %0d %0d %0d",
            label,
            t,
            got_mode,
            got_present,
            got_refused,
            mode,
            is_present,
            refused
            ));
    if (env.pipe_vif[port_of(t)].port_tx.mode !== ikr_port_mode_e'(got_mode))
      error($sformatf(
            "%s: port %0d PIPE mode %0d, PORT_MODE reads %0d",
            label,
            port_of(
                t
            ),
            env.pipe_vif[port_of(
                t
            )].port_tx.mode,
            got_mode
            ));
  endtask

  // Mode command through the link A block, REFUSED cleared in the same write. The steering's
  // answer reaches PORT_MODE a few cycles after the write, so it is read only after a wait.
  task mode_command(int p, ikr_port_mode_e mode);
    env.write_register(env.port_register(p, ikr_env::PortMode),
                       ikr_env::ModeCommand | ModeRefused | 32'(mode));
    env.wait_cycles(ModeSettleCycles);
  endtask

  task link_state_of(int t, output bit [2:0] state, output bit up);
    env.target_state(t, state, up);
  endtask

  function void link_width_expected(int t, output int unsigned lanes, output int unsigned group);
    bit [7:0] usable = 8'(link_lanes[t][ToPort] & link_lanes[t][ToPartner]);
    expected_width(usable, 4, lanes, group);
  endfunction

  // Wait until a link and its partner are in L0 at the width its lanes give
  task wait_link_width(int t, int unsigned max_cycles, output bit ok);
    int unsigned lanes;
    int unsigned group;
    bit [31:0] link;
    lane_status_t status;
    longint unsigned start = env.host.cycle;
    ikr_link_partner partner = env.link_partner(t);
    link_width_expected(t, lanes, group);
    ok = 0;
    while (env.host.cycle - start < longint'(max_cycles)) begin
      read_link(t, ikr_env::PortLinkStatus, link);
      read_link_lanes(t, status);
      if (link[2:0] == 3'd3 && !status.lane_test && status.lanes == lanes &&
          status.group == group && partner.link_up() && partner.width() == lanes &&
          (lanes == 4 || partner.group() == group)) begin
        ok = 1;
        return;
      end
      env.wait_cycles(StatusPollCycles);
    end
    error($sformatf(
          "link %0d not in L0 at x%0d group %0d within %0d cycles: LINK_STATE %0d, x%0d group %0d, lane test %0d, partner %s at x%0d group %0d",
          t,
          lanes,
          group,
          max_cycles,
          link[2:0],
          status.lanes,
          status.group,
          status.lane_test,
          partner.state.name(),
          partner.width(),
          partner.group()
          ));
  endtask

  task read_link_lanes(int t, output lane_status_t status);
    bit [31:0] value;
    read_link(t, PortLaneStatus, value);
    status.lanes = lanes_of_code(value[1:0]);
    status.group = value[3:2];
    status.old_lanes = lanes_of_code(value[5:4]);
    status.lane_test = value[6];
    status.long_test = value[7];
    status.receive_mask = value[15:8];
    status.partner_mask = value[23:16];
    status.bad_lanes = value[31:24];
  endtask

  // LANE_STATUS of a link against its lanes, in the link's own numbers
  task check_link_lanes(string label, int t);
    int unsigned  lanes;
    int unsigned  group;
    lane_status_t status;
    link_width_expected(t, lanes, group);
    read_link_lanes(t, status);
    $display("%s: link %0d at x%0d group %0d, masks %02h %02h", label, t, status.lanes,
             status.group, status.receive_mask, status.partner_mask);
    if (status.lanes != lanes || status.group != group)
      error($sformatf(
            "%s: link %0d at x%0d group %0d, expected x%0d group %0d",
            label,
            t,
            status.lanes,
            status.group,
            lanes,
            group
            ));
    if (status.receive_mask != 8'(link_lanes[t][ToPort]) ||
        status.partner_mask != 8'(link_lanes[t][ToPartner]))
      error($sformatf(
            "%s: link %0d RECEIVE_MASK %02h PARTNER_MASK %02h, expected %02h %02h",
            label,
            t,
            status.receive_mask,
            status.partner_mask,
            link_lanes[t][ToPort],
            link_lanes[t][ToPartner]
            ));
  endtask

  // A lane of a link, in its own numbers, fails or heals on a board of two x4 partners
  function void fail_link_lane(int t, bit to_port, int unsigned lane);
    env.phy[port_of(t)].set_lane_fault(to_port, GroupLanes * link_of(t) + lane, LaneIdle, 0);
    link_lanes[t][to_port][lane] = 1'b0;
  endfunction

  function void heal_link_lane(int t, bit to_port, int unsigned lane);
    env.phy[port_of(t)].heal_lane(to_port, GroupLanes * link_of(t) + lane);
    link_lanes[t][to_port][lane] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Rates
  // ---------------------------------------------------------------------------
  task record_links();
    for (int t = 0; t < LinkTargetCount; t++) begin
      hist_to_link[t].delete();
      hist_to_host[t].delete();
      hist_dma_read[t].delete();
      dma_read_bytes[t] = 0;
      dma_read_seen[t]  = env.link_requester(t).finished.size();
    end
    hist_start = env.host.cycle;
    hist_on = 1;
    while (hist_on) begin
      for (int t = 0; t < LinkTargetCount; t++) begin
        ikr_requester requester = env.link_requester(t);
        ikr_scoreboard link_board = link_sb(t);
        int p = port_of(t);
        while (dma_read_seen[t] < requester.finished.size())
        dma_read_bytes[t] += longint'(requester.finished[dma_read_seen[t]++].data.size());
        hist_to_link[t].push_back(link_board.tx_payload_bytes[p]);
        hist_to_host[t].push_back(link_board.rx_payload_bytes[p]);
        hist_dma_read[t].push_back(dma_read_bytes[t]);
      end
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  function longint unsigned hist_at(ref longint unsigned history[$], input longint unsigned cycle);
    longint unsigned index = cycle - hist_start;
    if (history.size() == 0) return 0;
    if (index >= longint'(history.size())) index = longint'(history.size()) - 1;
    return history[index];
  endfunction

  // Host read payload a link returned within a window
  function longint unsigned read_returns(int t, longint unsigned from, longint unsigned to);
    ikr_scoreboard board = link_sb(t);
    int p = port_of(t);
    longint unsigned bytes;
    foreach (board.host_reads[p][i]) begin
      ikr_axi_transfer read = board.host_reads[p][i].transfer;
      if (read.done && read.resp == AxiRespOkay && read.finished >= from && read.finished < to)
        bytes += longint'(read.bytes);
    end
    return bytes;
  endfunction

  // Bytes a cycle of one direction: link to host is partner writes on AXI and host read data,
  // host to link is host writes at the partner and partner read data
  function real link_rate(int t, bit to_host, longint unsigned from, longint unsigned to);
    longint unsigned bytes;
    if (to_host)
      bytes = hist_at(
          hist_to_host[t], to
      ) - hist_at(
          hist_to_host[t], from
      ) + read_returns(
          t, from, to
      );
    else
      bytes = hist_at(
          hist_to_link[t], to
      ) - hist_at(
          hist_to_link[t], from
      ) + hist_at(
          hist_dma_read[t], to
      ) - hist_at(
          hist_dma_read[t], from
      );
    return real'(bytes) / real'(to - from);
  endfunction

  function real both_ways(int t, longint unsigned from, longint unsigned to);
    return link_rate(t, 1, from, to) + link_rate(t, 0, from, to);
  endfunction

  task wait_until(longint unsigned cycle);
    while (env.host.cycle < cycle) @(posedge env.pipe_vif[0].clk);
  endtask

  // One figure against its rate before, at 95%. A listed limit is printed and never fails.
  function void check_kept(string figure, real rate_before, real rate_after, bit limit = 0);
    real percent = rate_before > 0 ? 100.0 * rate_after / rate_before : 0.0;
    $display("MEASURE %s %.1f percent_of_before %s", figure, percent, limit ? "limit" : "95");
    if (!limit && rate_after < 0.95 * rate_before)
      error($sformatf("%s: %.2f bytes a cycle, %.2f before", figure, rate_after, rate_before));
  endfunction

  // ---------------------------------------------------------------------------
  // Errors and containment of one link
  // ---------------------------------------------------------------------------
  task make_link_uncorrectable(int t, int unsigned error_number);
    bit [31:0] severity;
    read_link(t, PortSeverity, severity);
    severity[2*error_number+:2] = 2'd3;
    write_link(t, PortSeverity, severity);
  endtask

  // Poll until CONTAINED. The cycle returned is the start of the last poll that read it clear.
  task wait_link_contained(int t, int unsigned max_cycles, output bit ok,
                           output longint unsigned seen);
    bit [31:0] status;
    longint unsigned start = env.host.cycle;
    longint unsigned clear_read = start;
    ok = 0;
    link_contained_at = 0;
    while (env.host.cycle - start < longint'(max_cycles)) begin
      longint unsigned read_start = env.host.cycle;
      read_link(t, ikr_env::PortLinkStatus, status);
      if ((status & StatusContained) != 0) begin
        ok = 1;
        seen = clear_read;
        link_contained_at = clear_read;
        return;
      end
      clear_read = read_start;
    end
    error($sformatf("link %0d not contained within %0d cycles", t, max_cycles));
  endtask

  task check_link_logged(int t, int unsigned error_number, ikr_tlp header);
    bit [31:0] value;
    bit [31:0] status;
    bit [HeaderWidth-1:0] logged;
    read_link(t, ikr_env::PortErrorStatus, status);
    if (!status[error_number])
      error($sformatf("link %0d ERROR_STATUS %05h lacks error %0d", t, status[16:0], error_number));
    read_link(t, PortErrorCount + 16'(4 * error_number), value);
    if (value[15:0] == 0) error($sformatf("link %0d ERROR_COUNT%0d is zero", t, error_number));
    read_link(t, ikr_env::PortLinkStatus, value);
    if ((value & StatusHeaderLogValid) == 0) begin
      if (header != null)
        error($sformatf("link %0d HEADER_LOG_VALID clear after error %0d", t, error_number));
      return;
    end
    for (int d = 0; d < 4; d++) begin
      read_link(t, PortHeaderLog + 16'(4 * d), value);
      logged[HeaderWidth-1-32*d-:32] = value;
    end
    if (header == null) begin
      // A completion on its way at the flush is dropped as unexpected and logged
      if (status[ErrUnexpectedCpl] && logged[HeaderWidth-1-:8] inside {TlpCpl, TlpCplD}) return;
      error($sformatf(
            "link %0d header log %032h filled after error %0d, which carries none",
            t,
            logged,
            error_number
            ));
    end else if (logged != header.header_log())
      error($sformatf(
            "link %0d header log %032h, first failing TLP %032h (%s)",
            t,
            logged,
            header.header_log(),
            header.describe()
            ));
  endtask

  function void open_link_requests(int t, ref ikr_axi_transfer open[$]);
    ikr_scoreboard board = link_sb(t);
    int p = port_of(t);
    open.delete();
    foreach (board.host_writes[p][i])
    if (!board.host_writes[p][i].transfer.done) open.push_back(board.host_writes[p][i].transfer);
    foreach (board.host_reads[p][i])
    if (!board.host_reads[p][i].transfer.done) open.push_back(board.host_reads[p][i].transfer);
    foreach (board.config_writes[p][i])
    if (!board.config_writes[p][i].transfer.done)
      open.push_back(board.config_writes[p][i].transfer);
    foreach (board.config_reads[p][i])
    if (!board.config_reads[p][i].transfer.done) open.push_back(board.config_reads[p][i].transfer);
  endfunction

  // Every host request of the link open at the event is answered within the bound
  task check_link_responses(string label, ref ikr_axi_transfer open[$],
                            input longint unsigned from);
    longint unsigned last;
    for (int unsigned i = 0; i < 4 * ResponseBound; i++) begin
      bit all_done = 1;
      foreach (open[k]) all_done &= open[k].done;
      if (all_done) break;
      @(posedge env.pipe_vif[0].clk);
    end
    foreach (open[k]) begin
      if (!open[k].done) begin
        error($sformatf(
              "%s: request to %016h still open %0d cycles after the event",
              label,
              open[k].address,
              4 * ResponseBound
              ));
        continue;
      end
      if (open[k].finished > last) last = open[k].finished;
    end
    $display("MEASURE %s_responses %0d cycles %0d (%0d open)", label,
             last > from ? last - from : 0, ResponseBound, open.size());
    if (last > from + longint'(ResponseBound))
      error($sformatf(
            "%s: last of %0d open responses came %0d cycles after the event",
            label,
            open.size(),
            last - from
            ));
  endtask

  function void restore_link_partner(int t);
    ikr_partner_knobs knobs = env.link_knobs(t);
    ikr_link_partner  partner = env.link_partner(t);
    knobs.malformed_rate = 0;
    knobs.ignore_credits = 0;
    knobs.withhold_completions = 0;
    knobs.withhold_credits = 0;
    knobs.freeze_acks = 0;
    knobs.duplicate_cpl_rate = 0;
    partner.first_overflow = null;
    set_link_down(t, 0);
    env.link_upstream(t).set_clean();
    drop_link_requests(t);
  endfunction

  task release_link(int t, output bit ok);
    bit [31:0] status;
    write_link(t, ikr_env::PortErrorStatus, 32'h0001_FFFF);
    write_link(t, PortCommand, 32'h2);
    write_link(t, PortCommand, 32'h1);
    ok = 0;
    for (int i = 0; i < 400 && !ok; i++) begin
      read_link(t, ikr_env::PortLinkStatus, status);
      ok = (status & StatusContained) == 0;
      if (!ok) env.wait_cycles(32);
    end
    if (!ok) begin
      error($sformatf("link %0d still contained after RELEASE, LINK_STATUS %08h", t, status));
      return;
    end
    wait_link_l0(t, UpPolls, ok);
  endtask

  function ikr_tlp link_malformed(int t);
    ikr_tlp tlp = new();
    tlp.kind = KindMemWrite;
    tlp.requester_id = env.link_requester(t).function_id(0);
    tlp.address = dma_region(t, ReadRegion);
    tlp.length = 1;
    tlp.first_be = 4'hF;
    tlp.last_be = 4'hF;
    tlp.fill_payload();
    return tlp;
  endfunction

  function ikr_tlp link_stray_completion(int t, bit [TagWidth-1:0] tag);
    ikr_tlp cpl = new();
    cpl.kind = KindCpl;
    cpl.requester_id = StrangerId;
    cpl.completer_id = env.link_completer(t).completer_id;
    cpl.tag = tag;
    cpl.status = CplSuccess;
    cpl.byte_count = 4;
    cpl.length = 0;
    return cpl;
  endfunction

  task automatic link_duplicate_completion(int t, output ikr_tlp header);
    ikr_completer completer = env.link_completer(t);
    bit [IdWidth-1:0] our_id = link_sb(t).design_id(port_of(t));
    header = null;
    while (header == null) begin
      for (int i = 0; i < completer.pending.size(); i++) begin
        ikr_tlp cpl = completer.pending[i].tlp;
        if (cpl.kind == KindCplData && cpl.requester_id == our_id &&
            4 * int'(cpl.length) - int'(cpl.lower_address[1:0]) >= int'(cpl.byte_count)) begin
          ikr_completer::timed_t copy = completer.pending[i];
          copy.tlp = cpl.copy();
          completer.pending.insert(i + 1, copy);
          header = copy.tlp;
          break;
        end
      end
      if (header == null) @(posedge env.pipe_vif[0].clk);
    end
  endtask

  task automatic link_shorten_completion(int t, output ikr_tlp header);
    ikr_completer completer = env.link_completer(t);
    bit [IdWidth-1:0] our_id = link_sb(t).design_id(port_of(t));
    header = null;
    while (header == null) begin
      for (int i = 0; i < completer.pending.size(); i++) begin
        ikr_tlp cpl = completer.pending[i].tlp;
        if (cpl.kind == KindCplData && cpl.requester_id == our_id &&
            int'(cpl.byte_count) >= 4 * int'(cpl.length) + 64) begin
          cpl.byte_count -= 4;
          header = cpl;
          break;
        end
      end
      if (header == null) @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // The partner's next posted write lacks credit and the design's limits stand still, so that the
  // first TLP past the partner's view of the credit is also the first past the design's
  task wait_link_posted_blocked(int t);
    ikr_link_partner partner = env.link_partner(t);
    int unsigned still = 0;
    bit [HeaderCreditWidth-1:0] header_limit = partner.design_header_limit[ClassPosted];
    bit [DataCreditWidth-1:0] data_limit = partner.design_data_limit[ClassPosted];
    for (int unsigned i = 0; i < 20000 && still < 400; i++) begin
      @(posedge env.pipe_vif[0].clk);
      if (partner.tx_queue[ClassPosted].size() != 0 && !partner.within_credit(
              partner.tx_queue[ClassPosted][0]
          ) && partner.design_header_limit[ClassPosted] == header_limit &&
              partner.design_data_limit[ClassPosted] == data_limit)
        still++;
      else still = 0;
      header_limit = partner.design_header_limit[ClassPosted];
      data_limit   = partner.design_data_limit[ClassPosted];
    end
    if (still < 400) error($sformatf("link %0d partner never ran out of posted credit", t));
  endtask

  task inject_link(int t, string kind, output ikr_tlp header);
    ikr_link_partner partner = env.link_partner(t);
    ikr_partner_knobs knobs = env.link_knobs(t);
    int p = port_of(t);
    header = null;
    case (kind)
      "malformed": begin
        header = link_malformed(t);
        partner.send(header);
      end
      "unexpected_cpl": begin
        header = link_stray_completion(t, 8'h11);
        partner.send(header);
      end
      "cpl_flood": begin
        header = link_stray_completion(t, 8'h00);
        partner.send(header);
        for (int i = 1; i < 200; i++) partner.send(link_stray_completion(t, 8'(i)));
      end
      "duplicate_cpl": link_duplicate_completion(t, header);
      "wrong_length_cpl": link_shorten_completion(t, header);
      "credit_overflow": begin
        // The memory belongs to the port, so the sibling's writes wait with it until the overflow
        env.memory[p].aw_ready_rate = 0;
        pace_dma[t] = 0;
        for (int i = 0; i < 120; i++)
        void'(link_sb(t).dma_write(p, dma_region(t, WriteRegion) + AddrWidth'(512 * i), 16, i));
        wait_link_posted_blocked(t);
        knobs.ignore_credits = 1;
      end
      "cpl_timeout": knobs.withhold_completions = 1;
      "link_down": set_link_down(t, 1);
      default: error({"unknown error kind ", kind});
    endcase
  endtask

  // Use case 2 on one link of bifurcated port 0, with port 1 at x8. The faulty link carries a
  // paced load, its sibling and the other port a steady one. Both are measured in each direction
  // over a window that starts at the containment and covers the flush, release and retraining.
  task bif_error(string kind, int faulty, int unsigned error_number, int unsigned detect_cycles,
                 bit raise = 0);
    bit ok;
    int p = port_of(faulty);
    int sibling = sibling_of(faulty);
    real rate_before[3];
    real rate_after[3];
    longint unsigned start;
    longint unsigned contained;
    longint unsigned released;
    ikr_tlp header;
    ikr_axi_transfer open[$];
    bit measured;
    string figure = $sformatf("bif_err_%s_link%0d", kind, faulty);

    bif_start(ok);
    if (!ok) return;
    backpressure();
    if (raise) make_link_uncorrectable(faulty, error_number);
    if (kind == "cpl_timeout") begin
      write_link(faulty, PortCplTimeout, 50);
      win_read[faulty] = 8;
    end
    if (kind == "wrong_length_cpl") begin
      ikr_completer completer = env.link_completer(faulty);
      completer.max_payload = 128;
    end
    win_write[faulty] = 12;
    win_dma_write[faulty] = 12;
    win_write[sibling] = 12;
    win_dma_write[sibling] = 12;
    win_write[OtherTarget] = 8;
    win_dma_write[OtherTarget] = 8;
    load[faulty] = LoadPaced;
    load[sibling] = LoadSteady;
    load[OtherTarget] = LoadSteady;
    start_links();
    fork
      record_links();
    join_none
    env.wait_cycles(3000);
    start = env.host.cycle;
    env.wait_cycles(WindowCycles);
    rate_before[0] = link_rate(sibling, 1, start, start + WindowCycles);
    rate_before[1] = link_rate(sibling, 0, start, start + WindowCycles);
    rate_before[2] = both_ways(OtherTarget, start, start + WindowCycles);

    // Error, containment and responses
    inject_link(faulty, kind, header);
    measured = 0;
    fork
      begin
        wait (link_contained_at != 0);
        wait_until(link_contained_at + WindowCycles);
        rate_after[0] = link_rate(sibling, 1, link_contained_at, link_contained_at + WindowCycles);
        rate_after[1] = link_rate(sibling, 0, link_contained_at, link_contained_at + WindowCycles);
        rate_after[2] = both_ways(OtherTarget, link_contained_at, link_contained_at + WindowCycles);
        measured = 1;
      end
    join_none
    wait_link_contained(faulty, detect_cycles, ok, contained);
    if (!ok) begin
      links_on = 0;
      hist_on  = 0;
      return;
    end
    if (kind == "credit_overflow") env.memory[p].aw_ready_rate = -1;
    open_link_requests(faulty, open);
    check_link_responses(figure, open, contained);
    if (kind == "credit_overflow") begin
      header = env.link_partner(faulty).first_overflow;
      if (header == null) error("the partner sent nothing past its credit");
    end
    check_link_logged(faulty, error_number, header);

    // Release under the paced host load while the window still runs, so that it covers the
    // flush, the release and the retraining
    pace_dma[faulty] = 0;
    restore_link_partner(faulty);
    mark_link_reset(faulty, 400);
    released = env.host.cycle;
    release_link(faulty, ok);
    wait (measured);
    check_kept({figure, "_sibling_to_host"}, rate_before[0], rate_after[0]);
    check_kept({figure, "_sibling_to_link"}, rate_before[1], rate_after[1]);
    check_kept({figure, "_other_port"}, rate_before[2], rate_after[2]);
    $display("%s: contained at %0d, released at %0d, window %0d cycles", figure, contained,
             released, WindowCycles);
    if (!ok) begin
      links_on = 0;
      hist_on  = 0;
      return;
    end

    // The faulty link's epoch with drops allowed, then mixed traffic everywhere
    hist_on = 0;
    load[faulty] = LoadOff;
    for (
        int unsigned i = 0;
        i < 20000 && link_host_pending(faulty, 1) + link_host_pending(faulty, 0) != 0;
        i++
    )
      @(posedge env.pipe_vif[0].clk);
    wait_writes_delivered_link(faulty);
    link_sb(faulty).check_host_requests(p, 1);
    restart_link(faulty);
    load[faulty] = LoadRandom;
    env.wait_cycles(3000);
    finish_links(trained_links());
  endtask

  task wait_writes_delivered_link(int t);
    int unsigned still;
    int unsigned seen = env.link_completer(t).writes.size();
    for (int unsigned i = 0; i < 20000 && still < 1000; i++) begin
      @(posedge env.pipe_vif[0].clk);
      if (env.link_completer(t).writes.size() == seen) still++;
      else still = 0;
      seen = env.link_completer(t).writes.size();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Use case 1 on bifurcated links
  // ---------------------------------------------------------------------------
  function void uc1_links_setup();
    backpressure();
    ro_rate  = 250;
    ido_rate = 250;
    msi_rate = 50;
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_channel down = env.link_downstream(t);
      ikr_channel up = env.link_upstream(t);
      down.set_noisy();
      up.set_noisy();
      // Without FEC every byte error fails the CRC, so the lite build keeps about one in 100
      if (!env.cfg.fec_enable) begin
        down.correctable_rate = 0;
        up.correctable_rate   = 0;
      end
      win_write[t] = 8;
      win_read[t] = 6;
      win_dma_write[t] = 12;
      win_dma_read[t] = 8;
    end
    for (int p = 0; p < PortCount; p++) env.phy[p].gap_rate = 50;
  endfunction

  function void report_noise(string figure);
    for (int t = 0; t < LinkTargetCount; t++)
    if (env.link_partner(t).l0_entries != 0)
      $display(
          "MEASURE %s_link%0d payload_flits to_partner %0d from_partner %0d uncorrectable %0d %0d",
          figure,
          t,
          env.link_partner(
              t
          ).payload_flits_received,
          env.link_partner(
              t
          ).payload_flits_sent,
          env.link_downstream(
              t
          ).uncorrectable_flits,
          env.link_upstream(
              t
          ).uncorrectable_flits
      );
  endfunction

  function void quiet_partner_timers();
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_partner_knobs knobs = env.link_knobs(t);
      knobs.ack_timeout = PartnerAckTimeout;
    end
  endfunction

  // Design review B10: the use case 1 channel on both links of bifurcated port 0 in L0, port 1 at
  // x8
  task bif_uc1_noisy(int unsigned cycles);
    bit ok;
    quiet_partner_timers();
    bif_start(ok);
    if (!ok) return;
    uc1_links_setup();
    start_links();
    env.wait_cycles(cycles);
    finish_links(trained_links());
    report_noise("bif_uc1_noisy");
  endtask

  // Bifurcation targets: four partners on noisy channels at once, both ports bifurcated
  task bif_four_links(int unsigned cycles);
    bit ok;
    quiet_partner_timers();
    bif_start(ok, ModeBifurcated, ModeBifurcated, BoardTwoX4, BoardTwoX4);
    if (!ok) return;
    uc1_links_setup();
    start_links();
    env.wait_cycles(cycles);
    finish_links('1);
    report_noise("bif_four_links");
  endtask

  function int unsigned fewest_link_flits();
    int unsigned fewest = 32'hFFFF_FFFF;
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_link_partner partner = env.link_partner(t);
      if (partner.payload_flits_received < fewest) fewest = partner.payload_flits_received;
      if (partner.payload_flits_sent < fewest) fewest = partner.payload_flits_sent;
    end
    return fewest;
  endfunction

  // The four noisy links of bif_four_links in epochs until every direction of every link has
  // carried the goal in payload flits. Each epoch drains, is checked and is forgotten, so that the
  // models' logs stay small.
  task bif_four_links_long();
    bit ok;
    int unsigned goal;
    int unsigned epoch;
    if (!$value$plusargs("flits=%d", goal)) goal = LongFlitGoal;
    quiet_partner_timers();
    bif_start(ok, ModeBifurcated, ModeBifurcated, BoardTwoX4, BoardTwoX4);
    if (!ok) return;
    uc1_links_setup();
    while (fewest_link_flits() < goal && epoch < LongEpochLimit) begin
      start_links();
      env.wait_cycles(LongEpochCycles);
      finish_links('1);
      epoch++;
      $display("EPOCH %0d cycle %0d fewest flits %0d errors %0d", epoch, env.host.cycle,
               fewest_link_flits(), env.errors);
      if (env.errors != 0) break;
      for (int t = 0; t < LinkTargetCount; t++) begin
        forget_link(t);
        restart_link(t);
      end
      for (int p = 0; p < PortCount; p++) forget_memory(p);
    end
    if (fewest_link_flits() < goal)
      error($sformatf(
            "%0d payload flits after %0d epochs, goal %0d", fewest_link_flits(), epoch, goal));
    report_noise("bif_four_links_long");
  endtask

  // ---------------------------------------------------------------------------
  // Mode changes
  // ---------------------------------------------------------------------------
  // Host traffic of a port's links answered and partner requests drained, then both links
  // disabled and PORT_MODE asked for a mode
  task quiesce_port(int p, output bit ok);
    load[target_of(p, LinkA)] = LoadOff;
    load[target_of(p, LinkB)] = LoadOff;
    ok = 0;
    for (int unsigned i = 0; i < DrainCycles && !ok; i++) begin
      ok = 1;
      for (int link = 0; link < LinkCount; link++) begin
        int t = target_of(p, link);
        ok &= link_host_pending(
            t, 1
        ) + link_host_pending(
            t, 0
        ) == 0 && env.link_partner(
            t
        ).idle() && link_reads_pending(
            t
        ) == 0 && env.link_completer(
            t
        ).pending.size() == 0 && link_dma_pending(
            t
        ) == 0 && link_sb(
            t
        ).posted_owed(
            p
        ) == 0;
      end
      if (!ok) @(posedge env.pipe_vif[0].clk);
    end
    if (!ok) error($sformatf("port %0d traffic did not drain", p));
  endtask

  task change_mode(int p, ikr_port_mode_e mode, ikr_board_e board, output bit ok);
    bit [LinkTargetCount-1:0] wanted;
    quiesce_port(p, ok);
    if (!ok) return;
    for (int link = 0; link < LinkCount; link++)
      check_link_set(LinkTargetCount'(1) << target_of(p, link));
    env.disable_port(p, UpPolls, ok);
    if (!ok) begin
      error($sformatf("port %0d links did not reach disabled", p));
      return;
    end
    env.set_board(p, board);
    board_kind[p] = board;
    env.set_port_mode(p, mode, ok);
    if (!ok) begin
      error($sformatf("port %0d refused the mode command %0d with both links disabled", p, mode));
      return;
    end
    mode_of[p] = mode;
    check_mode("mode taken", target_of(p, LinkA), mode, 1, 0);
    check_mode("mode taken", target_of(p, LinkB), mode, mode == ModeBifurcated, 0);
    for (int link = 0; link < LinkCount; link++) begin
      int t = target_of(p, link);
      restart_link(t);
      if (present(t)) set_control(t, ikr_env::ControlEnable);
      else write_link(t, ikr_env::PortControl, 0);
    end
    wanted = trained_links() & (LinkTargetCount'(3) << (LinkCount * p));
    env.wait_targets_up(wanted, UpPolls, ok);
    if (!ok) error($sformatf("port %0d links %04b did not train after the mode change", p, wanted));
  endtask

  // Design review B8: x8 to bifurcated and back under the use case 1 scoreboard, the board swapped
  // while both links are disabled
  task bif_mode_change();
    bit ok;
    bif_start(ok, ModeX8, ModeX8, BoardX8, BoardX8);
    if (!ok) return;
    uc1_links_setup();
    start_links();
    env.wait_cycles(4000);

    change_mode(0, ModeBifurcated, BoardTwoX4, ok);
    if (!ok) begin
      links_on = 0;
      return;
    end
    for (int link = 0; link < LinkCount; link++) load[target_of(0, link)] = LoadRandom;
    env.wait_cycles(6000);
    check_link_lanes("bifurcated, link A", 0);
    check_link_lanes("bifurcated, link B", 1);

    change_mode(0, ModeX8, BoardX8, ok);
    if (!ok) begin
      links_on = 0;
      return;
    end
    load[0] = LoadRandom;
    env.wait_cycles(4000);
    if (env.link_partner(0).width() != 8)
      error($sformatf("port 0 back at x%0d after the return to x8", env.link_partner(0).width()));
    finish_links(trained_links());
  endtask

  // Design review B8: commands refused under traffic, with one link disabled, and with DMA reads
  // outstanding on the port's master after both links were disabled
  task bif_mode_refused();
    bit ok;
    bit [2:0] state;
    bit up;
    int unsigned entries[LinkCount];
    bif_start(ok);
    if (!ok) return;
    backpressure();
    start_links();
    env.wait_cycles(3000);
    for (int link = 0; link < LinkCount; link++) entries[link] = env.link_partner(link).l0_entries;

    // Both links up and busy
    mode_command(0, ModeX8);
    check_mode("command under traffic", 0, 1, 1, 1);
    check_mode("command under traffic", 1, 1, 1, 1);
    env.write_register(env.port_register(0, ikr_env::PortMode), ModeRefused);
    check_mode("REFUSED cleared", 0, 1, 1, 0);

    // A write to link B's PORT_MODE is ignored
    env.write_register(env.link_register(1, ikr_env::PortMode), ikr_env::ModeCommand);
    env.wait_cycles(ModeSettleCycles);
    check_mode("link B block written", 0, 1, 1, 0);
    env.wait_cycles(3000);
    for (int link = 0; link < LinkCount; link++)
      if (env.link_partner(link).l0_entries != entries[link] || !env.link_partner(link).link_up())
        error($sformatf("link %0d left L0 after a refused command", link));

    // ENABLE clear with both links idle in L0, which is no disabled link (Bifurcation, section
    // Port mode), so the command is refused
    quiesce_port(0, ok);
    for (int link = 0; link < LinkCount; link++)
      write_link(link, ikr_env::PortControl, ikr_env::ControlEnable & ~32'h1);
    env.wait_cycles(ModeSettleCycles);
    mode_command(0, ModeX8);
    check_mode("command with ENABLE clear in L0", 0, 1, 1, 1);
    env.write_register(env.port_register(0, ikr_env::PortMode), ModeRefused);
    for (int link = 0; link < LinkCount; link++)
      write_link(link, ikr_env::PortControl, ikr_env::ControlEnable);

    // Link B disabled, link A still up
    write_link(1, ikr_env::PortControl, ikr_env::ControlDisableLink);
    for (int i = 0; i < UpPolls; i++) begin
      link_state_of(1, state, up);
      if (state == 3'(LinkDisabled)) break;
      env.wait_cycles(64);
    end
    mode_command(0, ModeX8);
    check_mode("command with link A up", 0, 1, 1, 1);

    // Both disabled, with link A's partner reads held at the memory
    load[0] = LoadDmaReads;
    win_dma_read[0] = 8;
    hold_reads(0, LinkA, 1);
    for (int unsigned i = 0; i < 20000 && held_reads(0, LinkA) < 8; i++)
      @(posedge env.pipe_vif[0].clk);
    load[0] = LoadOff;
    if (held_reads(0, LinkA) == 0) error("no partner read of link A reached the memory");
    write_link(0, ikr_env::PortControl, ikr_env::ControlDisableLink);
    for (int i = 0; i < UpPolls; i++) begin
      link_state_of(0, state, up);
      if (state == 3'(LinkDisabled)) break;
      env.wait_cycles(64);
    end
    mode_command(0, ModeX8);
    check_mode("command with reads outstanding", 0, 1, 1, 1);
    hold_reads(0, LinkA, 0);
    for (int unsigned i = 0; i < 20000 && held_reads(0, LinkA) + memory_reads(0, LinkA) != 0; i++)
      @(posedge env.pipe_vif[0].clk);
    env.wait_cycles(100);

    // Nothing outstanding: taken, and back to bifurcated for the traffic check
    mode_command(0, ModeX8);
    check_mode("command once idle", 0, 0, 1, 0);
    check_mode("command once idle", 1, 0, 0, 0);
    mode_command(0, ModeBifurcated);
    check_mode("command back", 0, 1, 1, 0);
    for (int link = 0; link < LinkCount; link++) begin
      restart_link(link);
      set_control(link, ikr_env::ControlEnable);
    end
    env.wait_targets_up(4'b0011, UpPolls, ok);
    if (!ok) error("port 0 links did not train after the command was taken");
    load[0] = LoadRandom;
    load[1] = LoadRandom;
    env.wait_cycles(4000);
    finish_links(trained_links());
  endtask

  // ---------------------------------------------------------------------------
  // Mode and board mismatches
  // ---------------------------------------------------------------------------
  // Mismatch between mode and board: an x8 partner on a bifurcated port trains link A at x4 on
  // lanes 0 to 3, link B finds no partner and its host requests get SLVERR
  task bif_x8_partner();
    bit ok;
    bit [2:0] state;
    bit up;
    ikr_host_request write;
    ikr_host_request read;
    bif_start(ok, ModeBifurcated, ModeX8, BoardX8, BoardX8);
    if (!ok) return;
    backpressure();
    load[1] = LoadOff;
    start_links();
    env.wait_cycles(16000);
    link_state_of(1, state, up);
    if (up || state == 3'd3)
      error($sformatf("link B reached L0 with no partner, state %0d", state));
    if (env.link_partner(0).width() != 4 || env.link_partner(0).group() != 0)
      error($sformatf(
            "x8 partner at x%0d group %0d, expected x4 on lanes 0 to 3",
            env.link_partner(
                0
            ).width(),
            env.link_partner(
                0
            ).group()
            ));
    link_lanes[0] = '{4'hF, 4'hF};
    check_link_lanes("x8 partner on a bifurcated port", 0);
    write = board[LinkB].host_write(0, mmio_region(1, WriteRegion), random_bytes(64), link_id(1));
    read  = board[LinkB].host_read(0, mmio_region(1, ReadRegion), 64, link_id(1));
    wait_done(write, 4000);
    wait_done(read, 4000);
    if (write.transfer.resp != AxiRespSlverr || read.transfer.resp != AxiRespSlverr)
      error($sformatf(
            "link B without a partner answered %0d and %0d, expected SLVERR",
            write.transfer.resp,
            read.transfer.resp
            ));
    restart_link(1);
    finish_links(4'b0101);
  endtask

  // Mismatch between mode and board: two x4 partners on an unbifurcated port give one x4 link on
  // lanes 0 to 3, the second partner never trains and link B's targets decode to nothing
  task bif_two_x4_unbifurcated();
    bit ok;
    ikr_host_request write;
    ikr_host_request read;
    bif_start(ok, ModeX8, ModeX8, BoardTwoX4, BoardX8);
    if (!ok) return;
    backpressure();
    start_links();
    env.wait_cycles(12000);
    if (env.link_partner(0).width() != 4 || env.link_partner(0).group() != 0)
      error($sformatf(
            "first x4 partner at x%0d group %0d, expected x4 on lanes 0 to 3",
            env.link_partner(
                0
            ).width(),
            env.link_partner(
                0
            ).group()
            ));
    if (env.link_partner(1).l0_entries != 0)
      error($sformatf("second x4 partner reached L0 %0d times", env.link_partner(1).l0_entries));
    check_mode("unbifurcated", 1, 0, 0, 0);
    write = board[LinkB].host_write(0, mmio_region(1, WriteRegion), random_bytes(64), link_id(1));
    read  = board[LinkB].config_read(0, 28'h010_0000, link_id(1));
    wait_done(write, 4000);
    wait_done(read, 4000);
    if (write.transfer.resp != AxiRespDecerr || read.transfer.resp != AxiRespDecerr)
      error($sformatf(
            "link B targets of an unbifurcated port answered %0d and %0d, expected DECERR",
            write.transfer.resp,
            read.transfer.resp
            ));
    restart_link(1);
    finish_links(4'b0101);
  endtask

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Lanes within a link: a bifurcated link degrades to x2 on its own pair and repairs to x4. Link
  // A loses its receive lane 1 and ends on lanes 2 and 3, link B loses its partner's receive lane
  // 2 and ends on its lanes 0 and 1.
  task bif_lane_loss();
    bit ok;
    bit [31:0] count;
    bif_start(ok);
    if (!ok) return;
    backpressure();
    for (int t = 0; t < LinkCount; t++) begin
      ikr_partner_knobs knobs = env.link_knobs(t);
      knobs.repair_time_cycles = RepairCycles;
      write_link(t, PortRepairTime, RepairUs);
    end
    start_links();
    env.wait_cycles(2000);
    fail_link_lane(0, ToPort, 1);
    fail_link_lane(1, ToPartner, 2);
    for (int t = 0; t < LinkCount; t++) wait_link_width(t, DegradeCycles, ok);
    check_link_lanes("lane 1 lost", 0);
    check_link_lanes("lane 2 lost", 1);
    env.wait_cycles(SettleCycles);

    heal_link_lane(0, ToPort, 1);
    heal_link_lane(1, ToPartner, 2);
    for (int t = 0; t < LinkCount; t++) wait_link_width(t, 4 * RepairCycles + DegradeCycles, ok);
    check_link_lanes("repaired", 0);
    check_link_lanes("repaired", 1);
    for (int t = 0; t < LinkCount; t++) begin
      read_link(t, PortErrorCount + 16'(4 * ErrWidthChanged), count);
      if (count[15:0] != 2)
        error($sformatf("link %0d counted %0d width changes, expected 2", t, count[15:0]));
    end
    finish_links(trained_links());
  endtask

  // Design review B3: an unbifurcated x8 port whose PHY frames group 1 a cycle late ends at x4 on
  // lanes 0 to 3 and stays there past the repair time
  task bif_x8_group1_offset();
    bit ok;
    bring_up_x8(ok);
    if (!ok) return;
    env.knobs[Port].repair_time_cycles = RepairCycles;
    env.write_register(port_reg(Port, PortRepairTime), RepairUs);
    start_links();
    env.wait_cycles(2000);
    baseline();
    env.phy[Port].group_offset = 1;
    working[Port][ToPort] = 8'h0F;
    wait_width(Port, DegradeCycles, ok);
    env.wait_cycles(3 * RepairCycles);
    wait_width(Port, 1000, ok);
    check_lanes("group 1 a cycle late", Port, 1, 8);
    finish_links(trained_links());
  endtask

  // Design review B3: lanes 0 to 3 lost at x8 leave the unbifurcated port at x4 on lanes 4 to 7
  task bif_x8_lanes_low_lost();
    bit ok;
    bring_up_x8(ok);
    if (!ok) return;
    start_links();
    env.wait_cycles(2000);
    baseline();
    for (int lane = 0; lane < GroupLanes; lane++) fail_lane(Port, ToPort, lane);
    wait_width(Port, DegradeCycles, ok);
    check_lanes("lanes 0 to 3 lost", Port, 1, 8);
    finish_links(trained_links());
  endtask

  task bring_up_x8(output bit ok);
    bif_start(ok, ModeX8, ModeX8, BoardX8, BoardX8);
    if (!ok) return;
    backpressure();
  endtask

  // ---------------------------------------------------------------------------
  // DMA master: W order, held reads
  // ---------------------------------------------------------------------------
  // W of a port's master in AW order. Armed, it stops W once the head burst of one core has sent
  // the given number of beats. The memory's ready for the next cycle is also driven low here,
  // because its own thread may have drawn it already at this edge. A beat taken before its AW is
  // kept until the AW comes, so that such a fault of the master leaves the order intact.
  task watch_w(int p);
    ikr_axi_w_t early[$];
    forever begin
      ikr_dma_req_t  req;
      ikr_dma_resp_t resp;
      @(posedge env.pipe_vif[0].clk);
      req  = env.memory[p].vif.req;
      resp = env.memory[p].vif.resp;
      if (env.memory[p].vif.rst_n !== 1'b1) begin
        w_order[p].delete();
        early.delete();
        continue;
      end
      if (req.aw_valid && resp.aw_ready)
        w_order[p].push_back('{core: int'(req.aw.id[DmaIdWidth-1]), beats: int'(req.aw.len) + 1,
                             sent: 0, serial: w_serial[p]++, drain: 0});
      if (req.w_valid && resp.w_ready) early.push_back(req.w);
      while (early.size() != 0 && w_order[p].size() != 0) w_beat_taken(p, early.pop_front());
      if (w_armed[p] && early.size() == 0 && w_order[p].size() != 0 &&
          w_order[p][0].core == w_arm_core[p] && w_order[p][0].beats == BurstBeats &&
          w_order[p][0].sent == w_arm_beat[p]) begin
        env.memory[p].w_ready_rate = 0;
        env.memory[p].vif.resp.w_ready <= 1'b0;
        w_armed[p] = 0;
        w_stopped[p] = 1;
        w_watched[p] = w_order[p][0].serial;
        w_watched_done[p] = 0;
        w_drained_beats[p] = 0;
      end
    end
  endtask

  function void w_beat_taken(int p, ikr_axi_w_t w);
    if (w_kept[p] != 0) begin
      w_kept[p]--;
      if (w.strb == '0 && w_order[p][0].drain && w_order[p][0].serial == w_watched[p])
        w_drained_beats[p]++;
    end else if (w_order[p][0].drain) begin
      if (w.strb != '0) begin
        w_drain_errors[p]++;
        error($sformatf(
              "port %0d core %0d W beat %0d of a drained burst has strobes %016h",
              p,
              w_order[p][0].core,
              w_order[p][0].sent,
              w.strb
              ));
      end else if (w_order[p][0].serial == w_watched[p]) w_drained_beats[p]++;
    end
    w_order[p][0].sent++;
    if (w.last != (w_order[p][0].sent == w_order[p][0].beats))
      error($sformatf(
            "port %0d W last on beat %0d of %0d", p, w_order[p][0].sent, w_order[p][0].beats));
    if (w.last) begin
      if (w_order[p][0].serial == w_watched[p]) w_watched_done[p] = 1;
      void'(w_order[p].pop_front());
    end
  endfunction

  task start_w_watch();
    if (w_watching) return;
    w_watching = 1;
    for (int p = 0; p < PortCount; p++) begin
      automatic int port = p;
      w_watched[p] = 32'hFFFF_FFFF;
      fork
        watch_w(port);
      join_none
    end
  endtask

  // Every burst a core still owes now ends in empty beats
  function void mark_drain(int p, int core);
    foreach (w_order[p][i]) if (w_order[p][i].core == core) w_order[p][i].drain = 1;
  endfunction

  // The head burst's next beat is on W while W is held, so it goes with its data
  // The merge's W slice holds at most two beats taken from the core before its reset, the one on
  // offer among them, and those leave with their data (Bifurcation, section Drain)
  function void mark_offered(int p);
    w_kept[p] = (w_order[p].size() != 0 && env.memory[p].vif.req.w_valid === 1'b1) ? 2 : 0;
  endfunction

  // Reads of one core that reach the memory are held there until released
  task hold_monitor();
    forever begin
      @(posedge env.pipe_vif[0].clk);
      for (int p = 0; p < PortCount; p++)
      for (int core = 0; core < LinkCount; core++)
      if (r_held[p][core])
        foreach (env.memory[p].r_queue[i])
        if (int'(env.memory[p].r_queue[i].ax.id[DmaIdWidth-1]) == core)
          env.memory[p].r_queue[i].due = longint'(HeldDue);
    end
  endtask

  task hold_reads(int p, int core, bit hold);
    if (!r_hold_on) begin
      r_hold_on = 1;
      fork
        hold_monitor();
      join_none
    end
    r_held[p][core] = hold;
    if (!hold)
      foreach (env.memory[p].r_queue[i])
        if (int'(env.memory[p].r_queue[i].ax.id[DmaIdWidth-1]) == core &&
          env.memory[p].r_queue[i].due == longint'(HeldDue))
          env.memory[p].r_queue[i].due = env.memory[p].cycle;
  endtask

  function int unsigned held_reads(int p, int core);
    int unsigned count;
    foreach (env.memory[p].r_queue[i])
    if (int'(env.memory[p].r_queue[i].ax.id[DmaIdWidth-1]) == core &&
        env.memory[p].r_queue[i].due == longint'(HeldDue))
      count++;
    return count;
  endfunction

  function int unsigned memory_reads(int p, int core);
    int unsigned count;
    foreach (env.memory[p].r_queue[i])
    if (int'(env.memory[p].r_queue[i].ax.id[DmaIdWidth-1]) == core) count++;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Soft resets under DMA traffic
  // ---------------------------------------------------------------------------
  // Soft reset of a link with W stopped after the given beat of one of its eight-beat bursts.
  // The rest of that burst and every later burst the core owes must come as empty beats, the
  // link's open host requests are answered within the bound, and the sibling's writes go on.
  task reset_at_beat(int p, int core, int unsigned beat, output bit ok);
    int t = target_of(p, core);
    int sibling = sibling_of(t);
    bit sibling_up = trained(sibling);
    int unsigned sibling_before;
    ikr_axi_transfer open[$];
    longint unsigned reset_at;
    string label = $sformatf("soft_reset_link%0d_beat%0d", t, beat);
    bit offered;
    ok = 0;
    w_arm_core[p] = core;
    w_arm_beat[p] = beat;
    w_stopped[p] = 0;
    w_armed[p] = 1;
    for (int unsigned i = 0; i < 20000 && !w_stopped[p]; i++) @(posedge env.pipe_vif[0].clk);
    if (!w_stopped[p]) begin
      w_armed[p] = 0;
      error($sformatf("%s: no burst of link %0d reached beat %0d", label, t, beat));
      return;
    end

    load[t] = LoadOff;
    open_link_requests(t, open);
    env.wait_cycles(2);
    offered = env.memory[p].vif.req.w_valid === 1'b1;
    mark_offered(p);
    write_link(t, ikr_env::PortControl, ikr_env::ControlEnable | ControlSoftReset);
    reset_at = env.host.cycle;
    mark_drain(p, core);
    mark_link_reset(t);
    env.wait_cycles(16);
    mark_drain(p, core);
    if (sibling_up) sibling_before = b_count_of(sibling);
    env.memory[p].w_ready_rate = -1;
    w_stopped[p] = 0;
    for (int unsigned i = 0; i < ResponseBound && !w_watched_done[p]; i++)
      @(posedge env.pipe_vif[0].clk);
    if (!w_watched_done[p]) error($sformatf("%s: the stopped burst never ended", label));
    else if (w_drained_beats[p] > BurstBeats - beat - int'(offered)
             || w_drained_beats[p] + 2 * int'(offered) < BurstBeats - beat)
      error($sformatf(
            "%s: %0d empty beats ended the burst, expected %0d to %0d",
            label,
            w_drained_beats[p],
            BurstBeats - beat - 2 * int'(offered),
            BurstBeats - beat - int'(offered)
            ));
    check_link_responses(label, open, reset_at);
    env.wait_cycles(SiblingCycles);
    if (sibling_up && b_count_of(sibling) == sibling_before)
      error($sformatf(
            "%s: link %0d wrote nothing in the %0d cycles after", label, sibling, SiblingCycles));

    // The link's epoch with drops allowed, then out of reset into an epoch of its own
    link_sb(t).check_host_requests(p, 1);
    link_sb(t).check_dma_writes(p, 1);
    restart_link(t);
    write_link(t, ikr_env::PortControl, ikr_env::ControlEnable);
    wait_link_l0(t, UpPolls, ok);
    $display("%s: reset at %0d, back in L0 %0d cycles later", label, reset_at,
             env.host.cycle - reset_at);
    load[t] = LoadDmaWrites;
    env.wait_cycles(300);
  endtask

  // Design review B1: a soft reset at every beat position of an eight-beat DMA write burst on link
  // B of bifurcated port 0 and on unbifurcated port 1, and at two positions on link A of port 0,
  // the sibling streaming throughout
  task bif_soft_reset_write_beats();
    bit ok;
    bif_start(ok);
    if (!ok) return;
    backpressure(1000, 900, 40);
    for (int t = 0; t < LinkTargetCount; t++) begin
      load[t] = LoadDmaWrites;
      win_dma_write[t] = 16;
      win_write[t] = 2;
      win_read[t] = 2;
    end
    start_w_watch();
    start_links();
    env.wait_cycles(2000);
    fork
      for (int unsigned beat = 0; beat < BurstBeats; beat++) begin
        reset_at_beat(0, LinkB, beat, ok);
        if (beat inside {1, 6}) reset_at_beat(0, LinkA, beat, ok);
      end
      for (int unsigned beat = 0; beat < BurstBeats; beat++) reset_at_beat(1, LinkA, beat, ok);
    join
    for (int p = 0; p < PortCount; p++)
      $display("port %0d: %0d drain errors", p, w_drain_errors[p]);
    finish_links(trained_links());
  endtask

  // Soft reset of a link whose partner reads are held at the memory. The core stays in reset
  // until the held reads have returned, and its sibling's reads go on meanwhile.
  task reset_with_reads(int p, int core, output bit ok);
    int t = target_of(p, core);
    int sibling = sibling_of(t);
    bit sibling_up = trained(sibling);
    int unsigned entries = env.link_partner(t).l0_entries;
    int unsigned sibling_before;
    int unsigned held;
    bit [2:0] state;
    bit up;
    ikr_axi_transfer open[$];
    longint unsigned reset_at;
    string label = $sformatf("soft_reset_reads_link%0d", t);
    hold_reads(p, core, 1);
    for (int unsigned i = 0; i < 20000 && held_reads(p, core) < 8; i++)
      @(posedge env.pipe_vif[0].clk);
    held = held_reads(p, core);
    if (held == 0) error($sformatf("%s: no read of link %0d reached the memory", label, t));

    load[t] = LoadOff;
    open_link_requests(t, open);
    write_link(t, ikr_env::PortControl, ikr_env::ControlEnable | ControlSoftReset);
    reset_at = env.host.cycle;
    if (sibling_up) sibling_before = env.link_requester(sibling).finished.size();
    check_link_responses(label, open, reset_at);
    write_link(t, ikr_env::PortControl, ikr_env::ControlEnable);
    env.wait_cycles(3000);
    link_state_of(t, state, up);
    if (up || env.link_partner(t).l0_entries != entries)
      error($sformatf(
            "%s: link left reset with %0d reads still held, LINK_STATE %0d",
            label,
            held_reads(
                p, core
            ),
            state
            ));
    if (sibling_up && env.link_requester(sibling).finished.size() == sibling_before)
      error($sformatf("%s: link %0d finished no read while the reads were held", label, sibling));
    $display("%s: %0d reads held, sibling finished %0d reads meanwhile", label, held,
             sibling_up ? env.link_requester(sibling).finished.size() - sibling_before : 0);

    hold_reads(p, core, 0);
    for (int unsigned i = 0; i < ResponseBound && memory_reads(p, core) != 0; i++)
      @(posedge env.pipe_vif[0].clk);
    if (memory_reads(p, core) != 0)
      error($sformatf(
            "%s: %0d reads still at the memory after release", label, memory_reads(p, core)));
    link_sb(t).check_host_requests(p, 1);
    restart_link(t);
    wait_link_l0(t, UpPolls, ok);
    load[t] = LoadDmaReads;
  endtask

  // Design review B1: soft resets with partner reads outstanding on the master, link B and link A
  // of bifurcated port 0 and unbifurcated port 1
  task bif_soft_reset_reads();
    bit ok;
    bif_start(ok);
    if (!ok) return;
    backpressure(1000, 900, 40);
    for (int t = 0; t < LinkTargetCount; t++) begin
      load[t] = LoadDmaReads;
      win_dma_read[t] = 16;
      win_write[t] = 2;
      win_read[t] = 2;
    end
    start_links();
    env.wait_cycles(2000);
    fork
      begin
        reset_with_reads(0, LinkB, ok);
        env.wait_cycles(1000);
        reset_with_reads(0, LinkA, ok);
      end
      reset_with_reads(1, LinkA, ok);
    join
    for (int t = 0; t < LinkTargetCount; t++) if (load[t] == LoadDmaReads) load[t] = LoadRandom;
    env.wait_cycles(3000);
    finish_links(trained_links());
  endtask

  // ---------------------------------------------------------------------------
  // Sibling bounds
  // ---------------------------------------------------------------------------
  // Completion header room the partner of a link still gives the design
  function int unsigned cpl_room(int t);
    ikr_link_partner partner = env.link_partner(t);
    ikr_scoreboard link_board = link_sb(t);
    bit [HeaderCreditWidth-1:0] room = partner.own_header_limit[ClassCpl] -
        HeaderCreditWidth'(link_board.header_used[port_of(
        t
    )][ClassCpl]);
    return int'(room);
  endfunction

  // One completion header credit every 9 us while the room is empty
  bit starving;

  task drip_credits(int t, int unsigned initial_room);
    ikr_link_partner partner = env.link_partner(t);
    longint unsigned next = env.host.cycle + StarvedCreditCycles;
    while (starving) begin
      @(posedge env.pipe_vif[0].clk);
      if (env.host.cycle < next) continue;
      next = env.host.cycle + StarvedCreditCycles;
      if (cpl_room(t) < initial_room) partner.own_header_limit[ClassCpl] += 1;
    end
  endtask

  // Design review B2: link B's partner gives four completion headers and returns one every 9 us
  // while it reads, and link A's partner reads at full rate beside it
  task bif_cpl_credit_starved_sibling();
    bit ok;
    real rate_before;
    real rate_after;
    bit [31:0] status;
    longint unsigned start;
    int unsigned completions;
    ikr_partner_knobs knobs = env.link_knobs(1);
    ikr_link_partner partner = env.link_partner(1);
    knobs.own_credit[ClassCpl] = '{header: 8'd4, data: 12'd0};
    partner.reset_link();
    bif_start(ok);
    if (!ok) return;
    backpressure(1000, 1000, 20);
    load[0] = LoadDmaReads;
    win_dma_read[0] = 32;
    win_write[0] = 0;
    win_read[0] = 0;
    load[1] = LoadOff;
    win_dma_read[1] = 32;
    win_write[1] = 0;
    win_read[1] = 0;
    for (int t = 2; t < LinkTargetCount; t++) begin
      win_write[t] = 2;
      win_read[t]  = 2;
    end
    start_links();
    fork
      record_links();
    join_none
    env.wait_cycles(3000);
    start = env.host.cycle;
    env.wait_cycles(WindowCycles);
    rate_before = link_rate(0, 0, start, start + WindowCycles);

    // Link B's partner keeps its credits and reads
    knobs.withhold_credits = 1;
    starving = 1;
    fork
      drip_credits(1, 4);
    join_none
    load[1] = LoadDmaReads;
    completions = env.link_partner(1).received.size();
    env.wait_cycles(3000);
    start = env.host.cycle;
    env.wait_cycles(3 * WindowCycles / 2);
    rate_after = link_rate(0, 0, start, start + 3 * WindowCycles / 2);
    check_kept("bif_cpl_credit_starved_sibling_reads", rate_before, rate_after);
    $display("link 1 partner took %0d TLPs while starving, %0d reads outstanding",
             env.link_partner(1).received.size() - completions, link_reads_pending(1));
    for (int t = 0; t < LinkCount; t++) begin
      read_link(t, ikr_env::PortErrorStatus, status);
      if (status[16:0] != 0) error($sformatf("link %0d logged ERROR_STATUS %05h", t, status[16:0]));
    end

    // Credits back at the full room, and every read of both links finishes
    starving = 0;
    load[1] = LoadOff;
    knobs.withhold_credits = 0;
    partner.own_header_limit[ClassCpl] += HeaderCreditWidth'(4 - cpl_room(1));
    hist_on = 0;
    finish_links(trained_links());
  endtask

  // Design review B5: link A's rates in both directions while link B degrades to x2 and repairs, or
  // while it retrains. Link to host keeps 95%. Host to link is the listed limit and is printed.
  task bif_sibling(bit degrade);
    bit ok;
    real rate_before[2];
    longint unsigned start;
    longint unsigned event_at;
    string figure = degrade ? "bif_sibling_degrade" : "bif_sibling_recovery";
    ikr_partner_knobs knobs = env.link_knobs(1);
    bif_start(ok);
    if (!ok) return;
    backpressure();
    knobs.repair_time_cycles = RepairCycles;
    write_link(1, PortRepairTime, RepairUs);
    for (int t = 0; t < LinkCount; t++) begin
      load[t] = LoadSteady;
      win_write[t] = 12;
      win_read[t] = 4;
      win_dma_write[t] = 12;
      win_dma_read[t] = 0;
    end
    win_write[OtherTarget] = 2;
    win_read[OtherTarget] = 2;
    win_dma_write[OtherTarget] = 2;
    win_dma_read[OtherTarget] = 2;
    start_links();
    fork
      record_links();
    join_none
    env.wait_cycles(3000);
    start = env.host.cycle;
    env.wait_cycles(WindowCycles);
    for (int d = 0; d < 2; d++)
      rate_before[d] = link_rate(0, 1'(1 - d), start, start + WindowCycles);

    event_at = env.host.cycle;
    if (degrade) fail_link_lane(1, ToPort, 2);
    else write_link(1, PortLaneCommand, 32'h1);
    wait_until(event_at + WindowCycles);
    check_kept({figure, "_to_host"}, rate_before[0], link_rate(
               0, 1, event_at, event_at + WindowCycles));
    check_kept({figure, "_to_link"}, rate_before[1], link_rate(
               0, 0, event_at, event_at + WindowCycles), 1);
    wait_link_width(1, DegradeCycles, ok);
    check_link_lanes(degrade ? "link B lane 2 lost" : "link B retrained", 1);

    if (degrade) begin
      event_at = env.host.cycle;
      heal_link_lane(1, ToPort, 2);
      wait_until(event_at + RepairCycles + WindowCycles);
      check_kept({figure, "_repair_to_host"}, rate_before[0], link_rate(
                 0, 1, event_at, event_at + RepairCycles + WindowCycles));
      check_kept({figure, "_repair_to_link"}, rate_before[1], link_rate(
                 0, 0, event_at, event_at + RepairCycles + WindowCycles), 1);
      wait_link_width(1, 4 * RepairCycles + DegradeCycles, ok);
      check_link_lanes("link B repaired", 1);
    end
    hist_on = 0;
    finish_links(trained_links());
  endtask

  // Design review B6: unbifurcated port 1 contained with its full read budget outstanding while
  // both links of bifurcated port 0 read at full rate. The last of port 1's reads is answered
  // within 2,000 cycles of the error's arrival, and port 0 keeps 95% of its rate.
  task bif_flush_beside_bifurcated();
    bit ok;
    ikr_host_request reads[$];
    ikr_tlp header;
    real rate_before;
    real rate_after;
    longint unsigned start;
    longint unsigned arrival;
    longint unsigned contained;
    longint unsigned last;
    int unsigned beats;
    int unsigned first_mrd;
    ikr_partner_knobs knobs = env.link_knobs(OtherTarget);
    ikr_link_partner other = env.link_partner(OtherTarget);
    bif_start(ok);
    if (!ok) return;
    backpressure(1000, 1000, 20);
    config_rate = 0;
    knobs.withhold_completions = 1;
    first_mrd = env.link_completer(OtherTarget).requests.size();

    // Port 0's partners answer every read after the same 200 cycles, so that both windows carry
    // the same load and their ratio shows the flush. With latencies of 4 to 400 cycles, two
    // error-free windows of this load differ by up to 4%, most of the 5% margin.
    for (int t = 0; t < LinkCount; t++) begin
      env.link_completer(t).latency_min = 200;
      env.link_completer(t).latency_max = 200;
    end

    load[OtherTarget] = LoadOff;
    for (int i = 0; i < 32; i++) begin
      reads.push_back(sb.host_read(
                      OtherPort,
                      mmio_region(
                          OtherTarget, ReadRegion
                      ) + AddrWidth'(PageBytes * i),
                      1024,
                      link_id(
                          OtherTarget)
                      ));
      beats += reads[$].transfer.beats();
    end
    for (int t = 0; t < LinkCount; t++) begin
      load[t] = LoadSteady;
      win_write[t] = 0;
      win_read[t] = 16;
      win_dma_write[t] = 0;
      win_dma_read[t] = 0;
    end
    start_links();
    fork
      record_links();
    join_none
    for (
        int unsigned i = 0;
        i < 10000 && env.link_completer(OtherTarget).requests.size() - first_mrd < 64;
        i++
    )
      @(posedge env.pipe_vif[0].clk);
    env.wait_cycles(3000);
    foreach (reads[i])
      if (reads[i].transfer.done)
        error($sformatf("port 1 read %0d answered before containment", i));
    $display("MEASURE bif_flush_outstanding reads %0d beats %0d MRd %0d", reads.size(), beats,
             env.link_completer(OtherTarget).requests.size() - first_mrd);
    start = env.host.cycle;
    env.wait_cycles(WindowCycles);
    rate_before = link_rate(0, 1, start, start + WindowCycles) +
        link_rate(1, 1, start, start + WindowCycles);

    header = link_malformed(OtherTarget);
    env.link_partner(OtherTarget).send(header);
    start = env.host.cycle;
    while (other.tx_queue[ClassPosted].size() != 0) @(posedge env.pipe_vif[0].clk);
    arrival = env.host.cycle + longint'(FlitBeats * env.link_upstream(OtherTarget).latency_flits);
    wait_link_contained(OtherTarget, 4000, ok, contained);
    if (!ok) begin
      links_on = 0;
      hist_on  = 0;
      return;
    end
    for (int unsigned i = 0; i < 4 * ResponseBound; i++) begin
      bit all_done = 1;
      foreach (reads[k]) all_done &= reads[k].transfer.done;
      if (all_done) break;
      @(posedge env.pipe_vif[0].clk);
    end
    foreach (reads[k]) begin
      if (!reads[k].transfer.done) error($sformatf("port 1 read %0d has no response", k));
      else begin
        if (reads[k].transfer.finished > last) last = reads[k].transfer.finished;
        if (reads[k].transfer.resp != AxiRespSlverr)
          error(
              $sformatf(
              "port 1 read %0d answered %0d, its completions never came", k, reads[k].transfer.resp
              ));
      end
    end
    $display("MEASURE bif_flush_last_response %0d cycles 2000", last - arrival);
    if (last > arrival + longint'(ResponseBound))
      error($sformatf(
            "port 1: last of 32 reads answered %0d cycles after the error arrived", last - arrival
            ));
    wait_until(start + WindowCycles);
    rate_after = link_rate(0, 1, start, start + WindowCycles) +
        link_rate(1, 1, start, start + WindowCycles);
    check_kept("bif_flush_bifurcated_port_reads", rate_before, rate_after);
    hist_on = 0;

    stop_links(ok);
    sb.check_host_requests(OtherPort, 1);
    check_link_set(4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // Host decode
  // ---------------------------------------------------------------------------
  task wait_requests(ref ikr_host_request requests[$], input int unsigned max_cycles);
    for (int unsigned i = 0; i < max_cycles; i++) begin
      bit all_done = 1;
      foreach (requests[k]) all_done &= requests[k].transfer.done;
      if (all_done) return;
      @(posedge env.pipe_vif[0].clk);
    end
    error($sformatf("requests not answered within %0d cycles", max_cycles));
  endtask

  function void expect_resp(string label, ikr_host_request request, bit [1:0] resp);
    if (!request.transfer.done || request.transfer.resp != resp)
      error($sformatf(
            "%s: %s of %016h answered %0d (done %0d), expected %0d",
            label,
            request.transfer.write ? "write" : "read",
            request.transfer.address,
            request.transfer.resp,
            request.transfer.done,
            resp
            ));
  endfunction

  // Plain AXI requests outside the scoreboards, for addresses that must decode to nothing
  function ikr_host_request raw_write(bit [AddrWidth-1:0] address, int unsigned bytes,
                                      bit [AxiIdWidth-1:0] id, bit [2:0] size = 3'd6);
    ikr_host_request request = new();
    request.transfer = env.host.write(address, random_bytes(bytes), id);
    request.transfer.size = size;
    return request;
  endfunction

  function ikr_host_request raw_read(bit [AddrWidth-1:0] address, int unsigned bytes,
                                     bit [AxiIdWidth-1:0] id, bit [2:0] size = 3'd6);
    ikr_host_request request = new();
    request.transfer = env.host.read(address, bytes, id);
    request.transfer.size = size;
    return request;
  endfunction

  // Registers of a round never meet those of another, whose reads are checked at the end
  int unsigned touch_round;

  function bit [27:0] config_offset(int t, int i);
    return {8'(2 + t), 5'(i), 3'(touch_round), 10'(16 * i), 2'b00};
  endfunction

  // Configuration and MMIO requests to every link, checked by its own scoreboard
  function void set_latency(int t, int unsigned least, int unsigned most);
    ikr_completer completer = env.link_completer(t);
    completer.latency_min = least;
    completer.latency_max = most;
  endfunction

  task touch_links(bit [LinkTargetCount-1:0] links);
    ikr_host_request requests[$];
    for (int t = 0; t < LinkTargetCount; t++) begin
      int p = port_of(t);
      if (!links[t]) continue;
      for (int i = 0; i < 4; i++)
      requests.push_back(link_sb(t).config_write(p, config_offset(t, i), $urandom, 4'hF, link_id(t)
                         ));
      requests.push_back(link_sb(t).host_write(
                         p, mmio_region(t, WriteRegion) + 64'h40, random_bytes(200), link_id(t)));
      requests.push_back(link_sb(t).host_read(
                         p, mmio_region(t, ReadRegion) + 64'h80, 300, link_id(t)));
    end
    wait_requests(requests, 20000);

    // Reads of the registers just written, each after its write's B
    requests.delete();
    for (int t = 0; t < LinkTargetCount; t++)
      if (links[t])
        for (int i = 0; i < 4; i++)
          requests.push_back(link_sb(t).config_read(port_of(t), config_offset(t, i), link_id(t)));
    wait_requests(requests, 20000);
    touch_round++;
  endtask

  // Design review B9: configuration and MMIO requests to all four links through both configuration
  // windows, one ID on two links, DECERR for the x4 core of an unbifurcated port and for the second
  // window while it is off, and an unbifurcated system that decodes as in release 1.1
  task bif_config_four_links();
    bit ok;
    ikr_host_request first;
    ikr_host_request second;
    ikr_host_request refused[$];
    longint unsigned arrived;
    int unsigned base;
    bit [31:0] value;
    bif_start(ok, ModeBifurcated, ModeBifurcated, BoardTwoX4, BoardTwoX4);
    if (!ok) return;
    backpressure(1000, 1000, 20);
    touch_links('1);

    // One ID on both links of port 0: the MWr to link B waits for the CfgWr's B on link A
    set_latency(0, 1200, 1200);
    base = env.link_completer(1).writes.size();
    first = sb.config_write(0, 28'h010_0040, 32'hCAFE_0001, 4'hF, 8'h55);
    second =
        board[LinkB].host_write(0, mmio_region(1, WriteRegion) + 64'h1000, random_bytes(64), 8'h55);
    arrived = 0;
    for (int unsigned i = 0; i < 20000 && !(first.transfer.done && second.transfer.done); i++) begin
      if (arrived == 0 && env.link_completer(1).writes.size() > base) arrived = env.host.cycle;
      @(posedge env.pipe_vif[0].clk);
    end
    if (!first.transfer.done || !second.transfer.done)
      error("same-ID requests on two links did not finish");
    else if (arrived != 0 && arrived <= first.transfer.finished)
      error($sformatf(
            "MWr on ID 55 reached link 1 at %0d, before link 0's CfgWr B at %0d",
            arrived,
            first.transfer.finished
            ));

    // One ID on links of both ports: the MRd to link 3 waits for link 2's last R
    set_latency(2, 800, 800);
    base = env.link_completer(3).requests.size();
    first = sb.host_read(1, mmio_region(2, ReadRegion) + 64'h2000, 256, 8'h66);
    second = board[LinkB].host_read(1, mmio_region(3, ReadRegion) + 64'h2000, 256, 8'h66);
    arrived = 0;
    for (int unsigned i = 0; i < 20000 && !(first.transfer.done && second.transfer.done); i++) begin
      if (arrived == 0 && env.link_completer(3).requests.size() > base) arrived = env.host.cycle;
      @(posedge env.pipe_vif[0].clk);
    end
    if (!first.transfer.done || !second.transfer.done)
      error("same-ID reads on two links did not finish");
    else if (arrived != 0 && arrived <= first.transfer.finished)
      error($sformatf(
            "MRd on ID 66 reached link 3 at %0d, before link 2's last R at %0d",
            arrived,
            first.transfer.finished
            ));
    for (int t = 0; t < LinkTargetCount; t++) set_latency(t, 4, 400);

    // Port 1 unbifurcated: its link B targets decode to nothing, port 0's still work
    change_mode(1, ModeX8, BoardX8, ok);
    if (!ok) return;
    check_mode("port 1 unbifurcated", 3, 0, 0, 0);
    refused.push_back(raw_write(mmio_region(3, WriteRegion), 64, 8'h31));
    refused.push_back(raw_read(mmio_region(3, ReadRegion), 64, 8'h32));
    refused.push_back(raw_read(ikr_env::ConfigBaseB + 64'h1010_0000, 4, 8'h33, 3'd2));
    refused.push_back(raw_write(ikr_env::ConfigBaseB + 64'h1010_0000, 4, 8'h34, 3'd2));
    wait_requests(refused, 4000);
    foreach (refused[i]) expect_resp("absent x4 core", refused[i], AxiRespDecerr);
    touch_links(4'b0111);

    // Second window off: link B of port 0 is out of reach through it
    env.write_register(ikr_env::RegConfigBaseB, ikr_env::ConfigBaseB[31:0]);
    env.read_register(ikr_env::RegConfigBaseB, value);
    if (value[0]) error($sformatf("CONFIG_B_BASE_LO reads %08h after ENABLE was cleared", value));
    refused.delete();
    refused.push_back(raw_read(ikr_env::ConfigBaseB + 64'h0010_0000, 4, 8'h35, 3'd2));
    wait_requests(refused, 4000);
    expect_resp("second window off", refused[0], AxiRespDecerr);

    // Both ports unbifurcated, link B windows at their reset values: the decode of release 1.1
    change_mode(0, ModeX8, BoardX8, ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) begin
      env.write_wide(ikr_env::RegMmioBaseB[p], '1);
      env.write_wide(ikr_env::RegMmioLimitB[p], '0);
    end
    env.write_register(ikr_env::RegConfigBaseB, 32'hE000_0000);
    env.write_register(ikr_env::RegConfigBaseB + 16'd4, 32'hFFFF_FFFF);
    refused.delete();
    refused.push_back(raw_read(64'hFFFF_FFFF_E010_0000, 4, 8'h36, 3'd2));
    refused.push_back(raw_write(64'hFFFF_FFFF_F010_0000, 4, 8'h37, 3'd2));
    refused.push_back(raw_read(ikr_env::MmioBaseB[0], 64, 8'h38));
    refused.push_back(raw_write(ikr_env::MmioBaseB[1], 64, 8'h39));
    refused.push_back(raw_read(ikr_env::ConfigBase - 64'h40, 64, 8'h3A));
    wait_requests(refused, 4000);
    foreach (refused[i]) expect_resp("unbifurcated decode", refused[i], AxiRespDecerr);
    touch_links(4'b0101);
    finish_links(4'b0101);
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  // presetn pulse with an APB read in the first cycle after its release
  task presetn_pulse(bit [15:0] address, output bit [31:0] value, output bit slverr,
                     output longint unsigned released);
    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_presetn = 1;
    env.wait_cycles(8);
    fork
      begin
        @(posedge env.pipe_vif[0].clk);
        #1ps;
        ikr_hold_presetn = 0;
        released = env.host.cycle;
      end
      env.apb.read(address, value, slverr);
    join
  endtask

  // Every link back to its windows and enable after presetn
  task reconfigure(bit [LinkTargetCount-1:0] enable);
    env.configure(0);
    env.configure_b(0);
    enable_config_b();
    configure_links_msi();
    for (int t = 0; t < LinkTargetCount; t++) if (enable[t]) set_control(t, ikr_env::ControlEnable);
  endtask

  // PORT_MODE of each link block against the modes, and the PIPE mode of each port
  task check_modes(string label);
    for (int t = 0; t < LinkTargetCount; t++)
      check_mode(label, t, mode_of[port_of(t)], present(t), 0);
  endtask

  // The PIPE mode of a port does not change over a number of cycles
  task hold_mode(int p, int unsigned cycles);
    ikr_port_mode_e mode = env.pipe_vif[p].port_tx.mode;
    for (int unsigned i = 0; i < cycles; i++) begin
      @(posedge env.pipe_vif[0].clk);
      if (env.pipe_vif[p].port_tx.mode !== mode) begin
        error($sformatf(
              "port %0d mode changed to %0d %0d cycles after presetn, nothing was asked",
              p,
              env.pipe_vif[p].port_tx.mode,
              i
              ));
        return;
      end
    end
  endtask

  // Design review B4: presetn alone under traffic with port 0 bifurcated and port 1 at x8. Both
  // keep their mode and their links, PORT_MODE reads the mode in the first cycle after, and nothing
  // is left to change it later.
  task bif_presetn_modes();
    bit ok;
    bit slverr;
    bit [31:0] value;
    bit [2:0] state;
    bit up;
    longint unsigned released;
    ikr_host_request refused[$];
    bif_start(ok);
    if (!ok) return;
    backpressure();
    start_links();
    env.wait_cycles(3000);

    stop_dma();
    presetn_pulse(env.port_register(0, ikr_env::PortMode), value, slverr, released);
    if (slverr || value[8:0] != 9'h003)
      error($sformatf(
            "PORT_MODE of port 0 in the first cycle after presetn: %08h, PSLVERR %0d", value, slverr
            ));
    stop_links(ok);
    check_link_set(trained_links(), 0, 1);
    check_modes("after presetn");
    for (int t = 0; t < LinkTargetCount; t++) begin
      read_link(t, ikr_env::PortControl, value);
      if (value[0]) error($sformatf("link %0d ENABLE survived presetn", t));
      if (!trained(t)) continue;
      link_state_of(t, state, up);
      if (!up || state != 3'd3)
        error($sformatf("link %0d left L0 on presetn, state %0d", t, state));
      refused.push_back(raw_write(mmio_region(t, WriteRegion), 64, link_id(t)));
      refused.push_back(raw_read(mmio_region(t, ReadRegion), 64, link_id(t)));
    end
    refused.push_back(raw_read(ikr_env::ConfigBaseB + 64'h0010_0000, 4, 8'h35, 3'd2));
    wait_requests(refused, 4000);
    foreach (refused[i]) expect_resp("windows after presetn", refused[i], AxiRespDecerr);
    fork
      hold_mode(0, 4000);
      hold_mode(1, 4000);
    join
    check_modes("4,000 cycles after presetn");

    // Configured again. The links never left L0, so traffic resumes.
    resume_after_presetn('0);
    env.wait_cycles(6000);
    finish_links(trained_links());
  endtask

  // Partner DMA stops first, because presetn empties the DMA windows and they would refuse it
  task stop_dma();
    for (int t = 0; t < LinkTargetCount; t++) begin
      win_dma_write[t] = 0;
      win_dma_read[t]  = 0;
    end
    for (int unsigned i = 0; i < 20000; i++) begin
      int unsigned open = 0;
      for (int t = 0; t < LinkTargetCount; t++) open += link_reads_pending(t) + link_dma_pending(t);
      if (open == 0) break;
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // After presetn: the epochs so far checked with DECERR allowed for the emptied windows, the
  // registers written again, and traffic started afresh on every trained link
  task resume_after_presetn(bit [LinkTargetCount-1:0] checked);
    bit ok;
    stop_links(ok);
    check_link_set(checked, 0, 1);
    reconfigure(trained_links());
    for (int t = 0; t < LinkTargetCount; t++) begin
      win_dma_write[t] = 8;
      win_dma_read[t] = 4;
      load[t] = LoadRandom;
      restart_link(t);
    end
    env.wait_targets_up(trained_links(), UpPolls, ok);
    if (!ok) error($sformatf("links %04b not in L0 after presetn", trained_links()));
    start_links();
  endtask

  // Design review B4: presetn during mode changes of port 0, with port 1's host traffic running. A
  // command whose write completed before presetn is carried out, a command cut by presetn is
  // carried out at once or never, and in neither case does the mode change later.
  task bif_presetn_mode_change();
    bit ok;
    bit slverr;
    bit [31:0] value;
    longint unsigned released;
    ikr_port_mode_e mode;
    bif_start(ok);
    if (!ok) return;
    backpressure();
    start_links();
    env.wait_cycles(2000);

    // Command to x8 taken, presetn right after its write
    quiesce_port(0, ok);
    check_link_set(4'b0011);
    env.disable_port(0, UpPolls, ok);
    if (!ok) error("port 0 links did not reach disabled");
    stop_dma();
    env.set_board(0, BoardX8);
    board_kind[0] = BoardX8;
    env.write_register(env.port_register(0, ikr_env::PortMode),
                       ikr_env::ModeCommand | ModeRefused | 32'(ModeX8));
    presetn_pulse(env.port_register(0, ikr_env::PortMode), value, slverr, released);
    mode_of[0] = ModeX8;
    if (slverr || value[8:0] != 9'h002)
      error($sformatf(
            "PORT_MODE of port 0 in the first cycle after presetn: %08h, expected x8", value));
    hold_mode(0, 2000);
    check_modes("command before presetn");
    resume_after_presetn(4'b0100);
    env.wait_cycles(2000);
    if (env.link_partner(0).width() != 8)
      error($sformatf("port 0 at x%0d after the command to x8", env.link_partner(0).width()));

    // Command to bifurcated cut by presetn in its access phase
    quiesce_port(0, ok);
    check_link_set(4'b0001);
    env.disable_port(0, UpPolls, ok);
    stop_dma();
    env.set_board(0, BoardTwoX4);
    board_kind[0] = BoardTwoX4;
    fork
      env.write_register(env.port_register(0, ikr_env::PortMode),
                         ikr_env::ModeCommand | ModeRefused | 32'(ModeBifurcated));
      begin
        while (!(env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1))
        @(posedge env.pipe_vif[0].clk);
        #1ps;
        ikr_hold_presetn = 1;
        env.wait_cycles(8);
        @(posedge env.pipe_vif[0].clk);
        #1ps;
        ikr_hold_presetn = 0;
      end
    join
    env.wait_cycles(4);
    mode = ikr_port_mode_e'(env.pipe_vif[0].port_tx.mode);
    $display("command cut by presetn: port 0 mode %0d", mode);
    mode_of[0] = mode;
    hold_mode(0, 2000);
    check_modes("command cut by presetn");

    // A command of its own brings port 0 to two x4 links if the cut one was not taken
    if (mode != ModeBifurcated) begin
      env.set_port_mode(0, ModeBifurcated, ok);
      if (!ok) error("port 0 refused the command after presetn with both links disabled");
      mode_of[0] = ModeBifurcated;
    end
    resume_after_presetn(4'b0100);
    env.wait_cycles(3000);
    finish_links(trained_links());
  endtask

  // Host requests of every link but t stop until the host has no write open and nothing waiting
  // on AW or AR. The host's AW queue is in order and a write held at admission holds AW for every
  // link, so a request queued next is taken at once.
  task pause_other_host_requests(int t, output bit ok);
    for (int o = 0; o < LinkTargetCount; o++)
    if (o != t) begin
      paused_write[o] = win_write[o];
      paused_read[o]  = win_read[o];
      win_write[o] = 0;
      win_read[o] = 0;
    end
    ok = 0;
    for (int unsigned i = 0; i < HostQuietCycles && !ok; i++) begin
      int unsigned requests_open = env.host.aw_queue.size() + env.host.ar_queue.size();
      foreach (env.host.b_wait[id]) requests_open += env.host.b_wait[id].size();
      ok = requests_open == 0;
      if (!ok) @(posedge env.pipe_vif[0].clk);
    end
    if (!ok) error($sformatf("host AW and AR still busy %0d cycles after other links paused",
                             HostQuietCycles));
  endtask

  function void resume_other_host_requests(int t);
    for (int o = 0; o < LinkTargetCount; o++)
    if (o != t) begin
      win_write[o] = paused_write[o];
      win_read[o]  = paused_read[o];
    end
  endfunction

  // Design review B4: each link's soft reset alone under traffic on the others, with a write and a
  // read presented in the first cycle after, and link B's SOFT_RESET of an unbifurcated port
  task bif_link_soft_reset();
    bit ok;
    int order[3] = '{1, 0, 2};
    ikr_host_request write;
    ikr_host_request read;
    ikr_axi_transfer open[$];
    longint unsigned reset_at;
    longint unsigned released;
    int unsigned others_before[LinkTargetCount];
    int unsigned entries;
    bit [2:0] state;
    bit up;
    bif_start(ok);
    if (!ok) return;
    backpressure();
    start_links();
    env.wait_cycles(3000);

    foreach (order[k]) begin
      int t = order[k];
      int p = port_of(t);
      string label = $sformatf("link%0d_soft_reset", t);
      load[t] = LoadOff;
      open_link_requests(t, open);
      for (int o = 0; o < LinkTargetCount; o++) others_before[o] = moved(o);
      write_link(t, ikr_env::PortControl, ikr_env::ControlEnable | ControlSoftReset);
      reset_at = env.host.cycle;
      mark_link_reset(t);
      check_link_responses(label, open, reset_at);
      write = link_sb(t).host_write(p, mmio_region(t, WriteRegion), random_bytes(64), link_id(t));
      wait_done(write, 5000);
      expect_resp({label, ", request in reset"}, write, AxiRespSlverr);
      for (int o = 0; o < LinkTargetCount; o++)
      if (o != t && trained(o) && moved(o) == others_before[o])
        error($sformatf("%s: link %0d moved nothing during the reset", label, o));
      env.wait_cycles(500);
      link_sb(t).check_host_requests(p, 1);
      restart_link(t);

      // Write and read on AW and AR as SOFT_RESET is cleared
      pause_other_host_requests(t, ok);
      write_link(t, ikr_env::PortControl, ikr_env::ControlEnable);
      released = env.host.cycle;
      write = link_sb(t).host_write(p, mmio_region(t, WriteRegion), random_bytes(64), link_id(t));
      read  = link_sb(t).host_read(p, mmio_region(t, ReadRegion), 64, link_id(t));
      resume_other_host_requests(t);
      wait_done(write, 5000);
      wait_done(read, 5000);
      env.target_state(t, state, up);
      $display("%s: AW %0d and AR %0d cycles after SOFT_RESET was cleared", label,
               longint'(write.transfer.issued) - longint'(released),
               longint'(read.transfer.issued) - longint'(released));

      // SLVERR holds only for a handshake before the link has trained again
      if (write.transfer.issued > released + ReleaseCycles
          || read.transfer.issued > released + ReleaseCycles)
        error($sformatf("%s: AW or AR taken later than %0d cycles after the release", label,
                        ReleaseCycles));
      if (up) error($sformatf("%s: link %0d already up when the pair was answered", label, t));
      expect_resp({label, ", first cycle after"}, write, AxiRespSlverr);
      expect_resp({label, ", first cycle after"}, read, AxiRespSlverr);
      wait_link_l0(t, UpPolls, ok);
      link_sb(t).check_host_requests(p, 1, 1);
      restart_link(t);
      load[t] = LoadRandom;
      env.wait_cycles(2000);
    end

    // Link B of unbifurcated port 1: no effect on link A
    entries = env.link_partner(OtherTarget).l0_entries;
    others_before[OtherTarget] = moved(OtherTarget);
    write_link(3, ikr_env::PortControl, ControlSoftReset);
    env.wait_cycles(2000);
    if (env.link_partner(
            OtherTarget
        ).l0_entries != entries || !env.link_partner(
            OtherTarget
        ).link_up() || moved(
            OtherTarget
        ) == others_before[OtherTarget])
      error("link B's soft reset of unbifurcated port 1 touched its link A");
    write_link(3, ikr_env::PortControl, 0);
    finish_links(trained_links());
  endtask

  // ---------------------------------------------------------------------------
  // Tags and replay of the x4 core
  // ---------------------------------------------------------------------------
  // Design review B7: 16 reads of 1 KB in 128-byte MRd on each link of bifurcated port 0 hold 128
  // tags on each at once
  task bif_tag_fill();
    bit ok;
    int unsigned most[LinkCount];
    bif_start(ok, ModeBifurcated, ModeX8, BoardTwoX4, BoardX8, 32'h0000_0021);
    if (!ok) return;
    backpressure(1000, 1000, 20);
    for (int t = 0; t < LinkTargetCount; t++) load[t] = LoadOff;
    for (int t = 0; t < LinkCount; t++) set_latency(t, 1000, 1600);
    for (int round = 0; round < 2; round++) begin
      for (int r = 0; r < 16; r++)
      for (int t = 0; t < LinkCount; t++)
      void'(link_sb(
          t
      ).host_read(
          0,
          mmio_region(
              t, ReadRegion
          ) + AddrWidth'(PageBytes * unsigned'(16 * round + r)),
          1024,
          link_id(
              t)
      ));
      for (int unsigned i = 0; i < 4000; i++) begin
        for (int t = 0; t < LinkCount; t++) begin
          ikr_completer completer = env.link_completer(t);
          bit [IdWidth-1:0] our_id = link_sb(t).design_id(0);
          bit [255:0] tags = '0;
          foreach (completer.pending[k])
          if (completer.pending[k].tlp.requester_id == our_id)
            tags[completer.pending[k].tlp.tag] = 1'b1;
          if ($countones(tags) > most[t]) most[t] = $countones(tags);
        end
        @(posedge env.pipe_vif[0].clk);
      end
    end
    for (int t = 0; t < LinkCount; t++) begin
      $display("MEASURE bif_tags_outstanding_link%0d %0d tags 128", t, most[t]);
      if (most[t] != 128)
        error($sformatf("link %0d had at most %0d tags outstanding, expected 128", t, most[t]));
    end
    finish_links(trained_links());
  endtask

  // Design review B10: a payload flit from link B's partner is lost and so is the x4 core's NAK of
  // it. The core's repeat NAK gets the one resend, with no go-back-N.
  task bif_lost_nak_x4();
    bit ok;
    ikr_nak_loss loss = new(env.link_downstream(1), env.cfg.fec_enable);
    int unsigned resent;
    ikr_channel down = env.link_downstream(1);
    quiet_partner_timers();
    down.arrival = loss;
    bif_start(ok);
    if (!ok) return;
    backpressure(1000, 1000, 20);
    load[1] = LoadSteady;
    win_write[1] = 2;
    win_read[1] = 2;
    win_dma_write[1] = 16;
    win_dma_read[1] = 0;
    start_links();
    env.wait_cycles(3000);
    resent = env.link_partner(1).resent_flits;
    loss.selective = 0;
    loss.repeats = 0;
    loss.go_backs = 0;
    loss.armed = 1;
    env.link_upstream(1).lose_flit(1);
    env.wait_cycles(4000);
    $display(
        "link 1: NAK of %0d lost, %0d selective and %0d repeat NAKs, %0d go-back-N, %0d resends",
        loss.lost_sequence, loss.selective, loss.repeats, loss.go_backs, env.link_partner(1
        ).resent_flits - resent);
    if (loss.lost != 1)
      error($sformatf("%0d selective NAKs of link 1 were lost, expected 1", loss.lost));
    if (loss.repeats == 0) error("link 1 sent no repeat NAK after its NAK was lost");
    if (loss.go_backs != 0)
      error($sformatf("link 1 fell back to go-back-N %0d times", loss.go_backs));
    if (env.link_partner(1).resent_flits - resent != 1)
      error($sformatf(
            "link 1's partner resent %0d flits, expected the lost one",
            env.link_partner(
                1
            ).resent_flits - resent
            ));
    finish_links(trained_links());
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "bif_uc1_noisy": bif_uc1_noisy(12000);
      "bif_four_links": bif_four_links(10000);
      "bif_four_links_long": bif_four_links_long();
      "bif_mode_change": bif_mode_change();
      "bif_mode_refused": bif_mode_refused();
      "bif_x8_partner": bif_x8_partner();
      "bif_two_x4_unbifurcated": bif_two_x4_unbifurcated();
      "bif_lane_loss": bif_lane_loss();
      "bif_x8_group1_offset": bif_x8_group1_offset();
      "bif_x8_lanes_low_lost": bif_x8_lanes_low_lost();
      "bif_err_malformed": bif_error("malformed", 1, ErrMalformed, 4000);
      "bif_err_unexpected_cpl": bif_error("unexpected_cpl", 0, ErrUnexpectedCpl, 4000, 1);
      "bif_err_duplicate_cpl": bif_error("duplicate_cpl", 1, ErrUnexpectedCpl, 4000, 1);
      "bif_err_wrong_length_cpl": bif_error("wrong_length_cpl", 0, ErrCplLength, 4000, 1);
      "bif_err_credit_overflow": bif_error("credit_overflow", 1, ErrCreditOverflow, 8000);
      "bif_err_cpl_flood": bif_error("cpl_flood", 0, ErrCplFlood, 4000);
      "bif_err_cpl_timeout": bif_error("cpl_timeout", 1, ErrCplTimeout, 30000, 1);
      "bif_err_link_down": bif_error("link_down", 1, ErrSurpriseLinkDown, 4000);
      "bif_soft_reset_write_beats": bif_soft_reset_write_beats();
      "bif_soft_reset_reads": bif_soft_reset_reads();
      "bif_cpl_credit_starved_sibling": bif_cpl_credit_starved_sibling();
      "bif_sibling_degrade": bif_sibling(1);
      "bif_sibling_recovery": bif_sibling(0);
      "bif_flush_beside_bifurcated": bif_flush_beside_bifurcated();
      "bif_config_four_links": bif_config_four_links();
      "bif_presetn_modes": bif_presetn_modes();
      "bif_presetn_mode_change": bif_presetn_mode_change();
      "bif_link_soft_reset": bif_link_soft_reset();
      "bif_tag_fill": bif_tag_fill();
      "bif_lost_nak_x4": bif_lost_nak_x4();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
