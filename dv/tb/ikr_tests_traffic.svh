// Traffic, ordering and reset tests on both ports

// Resets held low by the reset tests, applied at the testbench top
bit ikr_hold_rst_n;
bit ikr_hold_presetn;

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_traffic;
  // Address regions inside each window
  localparam bit [AddrWidth-1:0] WriteRegion = 64'h0000_0000;
  localparam bit [AddrWidth-1:0] ReadRegion = 64'h1000_0000;
  localparam bit [AddrWidth-1:0] CheckRegion = 64'h2000_0000;
  localparam int unsigned RegionPages = 4096;
  localparam bit [AddrWidth-1:0] MsiBase = ikr_env::DmaBase + 64'h3000_0000;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PostedDrainCycles = 8000;
  localparam bit [15:0] PortCommand = 16'h004;
  localparam bit [15:0] PortSeverity = 16'h02C;
  localparam bit [15:0] PortMask = 16'h028;
  localparam bit [15:0] PortCplTimeout = 16'h00C;
  localparam bit [15:0] PortStarvation = 16'h010;
  localparam bit [15:0] PortRecoveryRun = 16'h020;
  localparam bit [15:0] PortHeaderLog = 16'h070;
  localparam bit [15:0] PortErrorCount = 16'h080;
  localparam bit [31:0] ControlSoftReset = 32'h0000_0002;
  localparam bit [31:0] StatusContained = 32'h0000_0020;
  localparam bit [31:0] StatusHeaderLogValid = 32'h0000_0080;

  ikr_env env;
  ikr_scoreboard sb;

  // Closed-loop traffic knobs, per port
  bit traffic_on;
  bit port_traffic[PortCount];
  int unsigned host_write_window[PortCount];
  int unsigned host_read_window[PortCount];
  int unsigned dma_write_window[PortCount];
  int unsigned dma_read_window[PortCount];
  int unsigned sparse_rate = 300;  // per 1,000 host writes
  int unsigned msi_rate = 50;  // per 1,000 DMA writes
  int unsigned ido_rate = 0;  // per 1,000 DMA reads and writes
  int unsigned ro_rate = 0;
  int unsigned config_rate = 20;  // per 1,000 host requests
  int unsigned write_bytes_max = 2048;
  int unsigned read_bytes_max = 2048;
  int unsigned fixed_write_bytes;  // nonzero: every host and DMA write is this size and aligned
  ikr_host_request config_written[PortCount][$];
  int unsigned check_sequence[PortCount];
  ikr_host_request check_writes[PortCount][$];
  ikr_host_request check_reads[PortCount][$];

  function new(ikr_env environment);
    env = environment;
    sb  = new(environment);
    for (int p = 0; p < PortCount; p++) begin
      port_traffic[p] = 1;
      host_write_window[p] = 8;
      host_read_window[p] = 4;
      dma_write_window[p] = 8;
      dma_read_window[p] = 4;
    end
  endfunction

  function void error(string what);
    env.error(what);
  endfunction

  // ---------------------------------------------------------------------------
  // Bring-up and common tasks
  // ---------------------------------------------------------------------------
  task bring_up(output bit ok, input bit [31:0] control = ikr_env::ControlEnable);
    bit [31:0] id;
    bit slverr;
    env.apb.read(ikr_env::RegId, id, slverr);
    if (slverr || id != 32'h494B_0100) begin
      error($sformatf("ID register reads %08h with PSLVERR %0d", id, slverr));
      ok = 0;
      return;
    end
    env.configure(0);

    configure_msi();
    for (int p = 0; p < PortCount; p++) begin
      env.write_register(env.port_register(p, ikr_env::PortControl), control);
      sb.max_payload[p] = 128 << (control[6:4] > 2 ? 2 : control[6:4]);
      sb.max_read[p] = 128 << (control[10:8] > 2 ? 2 : control[10:8]);
      sb.write_fence[p] = control[3];
    end
    env.wait_link_up(400, ok);
    if (!ok) begin
      error("links did not reach L0");
      return;
    end
    for (int p = 0; p < PortCount; p++) begin
      sb.restart(p);
      env.completer[p].completer_id = 16'h0100 + 16'(p << 8);
    end
    fork
      sb.run();
    join_none
  endtask

  // The MSI window lies inside the DMA window, or the checker refuses every MSI
  task configure_msi();
    sb.msi_base  = MsiBase;
    sb.msi_limit = MsiBase + 64'hFFF;
    for (int p = 0; p < PortCount; p++) begin
      env.write_wide(env.port_register(p, ikr_env::PortMsiBase), sb.msi_base);
      env.write_wide(env.port_register(p, ikr_env::PortMsiLimit), sb.msi_limit);
      env.requester[p].msi_address = sb.msi_base;
    end
  endtask

  // Backpressure on every AXI channel
  function void backpressure(int unsigned host_ready = 700, int unsigned memory_ready = 750,
                             int unsigned memory_latency = 40);
    env.host.ready_rate = host_ready;
    for (int p = 0; p < PortCount; p++) begin
      env.memory[p].ready_rate  = memory_ready;
      env.memory[p].latency_max = memory_latency;
    end
  endfunction

  static function ikr_bytes_t random_bytes(int unsigned count);
    ikr_bytes_t bytes;
    for (int unsigned i = 0; i < count; i++) bytes.push_back(8'($urandom));
    return bytes;
  endfunction

  function int unsigned random_size(int unsigned maximum);
    int unsigned draw = $urandom_range(99);
    if (draw < 40) return $urandom_range(64, 1);
    if (draw < 80) return $urandom_range(maximum < 512 ? maximum : 512, 1);
    return $urandom_range(maximum, 1);
  endfunction

  // Start inside a page so that the burst does not cross 4 KB
  function bit [AddrWidth-1:0] random_address(bit [AddrWidth-1:0] base, int unsigned bytes);
    return base + AddrWidth'(PageBytes * $urandom_range(RegionPages - 1)) +
        AddrWidth'($urandom_range(PageBytes - bytes));
  endfunction

  // Per-DW enables that the host bridge and the byte enable rules agree on: a partial DW opens
  // a run only with upper bytes, closes it only with lower bytes, or stands alone
  function void sparse_strobes(bit [AddrWidth-1:0] address, int unsigned bytes,
                               ref bit [BeatBytes-1:0] strobe[$]);
    longint unsigned first = longint'(address) & ~longint'(3);
    longint unsigned last = longint'(address) + longint'(bytes) - 1;
    int unsigned beats = int'((last >> 6) - (longint'(address) >> 6)) + 1;
    bit [3:0] previous = 4'h0;
    bit [3:0] enables;
    strobe.delete();
    for (int unsigned b = 0; b < beats; b++) strobe.push_back('0);
    for (longint unsigned dword = first; dword <= last; dword += 4) begin
      int unsigned draw = $urandom_range(99);
      int unsigned beat = int'((dword >> 6) - (longint'(address) >> 6));
      if (previous != 4'hF && previous != 4'h0) enables = 4'h0;
      else if (draw < 55) enables = 4'hF;
      else if (draw < 75) enables = 4'h0;
      else if (previous == 4'h0 && draw < 85) enables = 4'hF << $urandom_range(3, 1);
      else if (previous == 4'h0) enables = 4'($urandom_range(14, 1));
      else enables = 4'hF >> $urandom_range(3, 1);

      // A lone partial DW must not be followed by a run
      strobe[beat][6'(dword)+:4] = enables;
      previous = (previous == 4'h0 && enables != 4'hF && enables != 4'h0 &&
                  !(enables inside {4'hE, 4'hC, 4'h8})) ? 4'h1 : enables;
    end
  endfunction

  function bit [AxiIdWidth-1:0] port_id(int port);
    return {port[0], 3'd0, 4'($urandom_range(15))};
  endfunction

  // ---------------------------------------------------------------------------
  // Random requests
  // ---------------------------------------------------------------------------
  function ikr_host_request random_host_write(int port);
    int unsigned bytes = fixed_write_bytes != 0 ? fixed_write_bytes : random_size(write_bytes_max);
    bit [AddrWidth-1:0] address;
    bit [BeatBytes-1:0] strobe[$];
    if (fixed_write_bytes != 0)
      address = ikr_env::MmioBase[port] + WriteRegion +
          AddrWidth'(fixed_write_bytes * $urandom_range(
          RegionPages - 1
      ));
    else address = random_address(ikr_env::MmioBase[port] + WriteRegion, bytes);
    if (fixed_write_bytes == 0 && $urandom_range(999) < sparse_rate)
      sparse_strobes(address, bytes, strobe);
    return sb.host_write(port, address, random_bytes(bytes), port_id(port), strobe);
  endfunction

  function ikr_host_request random_host_read(int port);
    int unsigned bytes = random_size(read_bytes_max);
    return sb.host_read(
        port, random_address(ikr_env::MmioBase[port] + ReadRegion, bytes), bytes, port_id(port)
    );
  endfunction

  // Configuration write of a fresh register, or a read of one whose write has its B
  function ikr_host_request random_config(int port);
    bit [27:0] offset;
    ikr_host_request written[$];
    for (int i = 0; i < config_written[port].size(); i++)
    if (config_written[port][i].transfer.done) written.push_back(config_written[port][i]);
    if (written.size() != 0 && $urandom_range(1) != 0) begin
      ikr_host_request write = written[$urandom_range(written.size()-1)];
      offset = write.transfer.address[27:0];
      return sb.config_read(port, offset, port_id(port));
    end
    offset = {8'($urandom_range(3, 1)), 5'($urandom), 3'($urandom), 10'($urandom), 2'b00};
    written.delete();
    config_written[port].push_back(sb.config_write(
                                   port, offset, $urandom, 4'($urandom), port_id(port)));
    return config_written[port][$];
  endfunction

  function void random_dma_write(int port);
    int unsigned bytes;
    bit [AddrWidth-1:0] address;
    if ($urandom_range(999) < msi_rate) begin
      void'(env.requester[port].msi($urandom_range(31), $urandom_range(7)));
      return;
    end
    bytes = fixed_write_bytes != 0 ? fixed_write_bytes : $urandom_range(512, 1);
    if (fixed_write_bytes != 0)
      address = ikr_env::DmaBase + WriteRegion + AddrWidth'(fixed_write_bytes * $urandom_range(
          RegionPages - 1
      ));
    else address = random_address(ikr_env::DmaBase + WriteRegion, bytes);
    void'(sb.dma_write(
        port,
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

  // Reads of written and unwritten memory; IDO only where no write lands
  function void random_dma_read(int port);
    int unsigned bytes = $urandom_range(512, 1);
    bit ido = $urandom_range(999) < ido_rate;
    bit [AddrWidth-1:0] base = ikr_env::DmaBase + ((ido || 0 != $urandom_range(
        1
    )) ? ReadRegion : WriteRegion);
    void'(sb.dma_read(
        port,
        random_address(
            base, bytes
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

  // ---------------------------------------------------------------------------
  // Closed-loop traffic
  // ---------------------------------------------------------------------------
  // Every request ahead of the first open one is done, so counting starts there. The request just
  // ahead of it is kept, because a list emptied by a restart and filled again no longer holds it.
  int unsigned open_from[PortCount][4];
  ikr_host_request open_mark[PortCount][4];

  function int unsigned count_open(ref ikr_host_request requests[$], ref int unsigned first,
                                   ref ikr_host_request mark);
    int unsigned count;
    if (first > requests.size() || (first != 0 && requests[first-1] != mark)) first = 0;
    while (first < requests.size() && requests[first].transfer.done) first++;
    if (first != 0) mark = requests[first-1];
    for (int unsigned i = first; i < requests.size(); i++) if (!requests[i].transfer.done) count++;
    return count;
  endfunction

  function int unsigned host_pending(int port, bit write);
    if (write)
      return count_open(sb.host_writes[port], open_from[port][0], open_mark[port][0]) +
          count_open(sb.config_writes[port], open_from[port][1], open_mark[port][1]);
    return count_open(sb.host_reads[port], open_from[port][2], open_mark[port][2]) +
        count_open(sb.config_reads[port], open_from[port][3], open_mark[port][3]);
  endfunction

  function int unsigned dma_writes_pending(int port);
    return env.requester[port].writes.size() - sb.write_base[port] - sb.b_count[port];
  endfunction

  task traffic_loop(int port);
    int unsigned pass;
    while (traffic_on) begin
      if (port_traffic[port]) begin
        if (host_pending(port, 1) < host_write_window[port]) begin
          if ($urandom_range(999) < config_rate) void'(random_config(port));
          else void'(random_host_write(port));
        end
        if (host_read_window[port] != 0 && host_pending(port, 0) < host_read_window[port]) begin
          if ($urandom_range(999) < config_rate) void'(random_config(port));
          else void'(random_host_read(port));
        end
        if (dma_write_window[port] != 0 && dma_writes_pending(port) < dma_write_window[port])
          random_dma_write(port);
        if (dma_read_window[port] != 0 &&
            env.requester[port].reads_outstanding() < dma_read_window[port])
          random_dma_read(port);

        // Read back what was written, once its B is in
        pass++;
        if (pass % 64 == 0) check_write_then_read(port);
      end
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // A write to a fresh address, then after its B a read of the same bytes. The read keeps to the
  // port's read window, so that reads held up by the test cannot pile up past the read slots.
  function void check_write_then_read(int port);
    while (check_writes[port].size() != 0 && check_writes[port][0].transfer.done &&
           (host_read_window[port] == 0 || host_pending(port, 0) < host_read_window[port])) begin
      ikr_host_request write = check_writes[port].pop_front();
      if (write.transfer.resp == AxiRespOkay)
        check_reads[port].push_back(
            sb.host_read(port, write.transfer.address, write.transfer.bytes, port_id(port)));
    end
    if (check_writes[port].size() < 2) begin
      int unsigned bytes = $urandom_range(256, 1);
      bit [AddrWidth-1:0] address = ikr_env::MmioBase[port] + CheckRegion +
          AddrWidth'(PageBytes * check_sequence[port]) + AddrWidth'($urandom_range(
          PageBytes - bytes
      ));
      check_sequence[port] += 1;
      check_writes[port].push_back(sb.host_write(port, address, random_bytes(bytes), port_id(port)
                                   ));
    end
  endfunction

  task start_traffic();
    traffic_on = 1;
    for (int p = 0; p < PortCount; p++) begin
      automatic int port = p;
      fork
        traffic_loop(port);
      join_none
    end
  endtask

  // Stop issuing and wait until everything issued has been answered
  task stop_traffic(output bit ok, input int unsigned max_cycles = 200000);
    traffic_on = 0;
    ok = 0;
    for (int unsigned i = 0; i < max_cycles; i++) begin
      bit quiet = env.host.outstanding == 0;
      for (int p = 0; p < PortCount; p++)
      quiet &= env.partner[p].idle() && env.requester[p].reads_outstanding() == 0 &&
          env.completer[p].pending.size() == 0 && dma_writes_pending(
          p
      ) == 0;
      if (quiet) begin
        ok = 1;
        break;
      end
      @(posedge env.pipe_vif[0].clk);
    end
    if (!ok) begin
      error($sformatf(
            "traffic did not drain within %0d cycles: %0d host responses missing",
            max_cycles,
            env.host.outstanding
            ));
      for (int p = 0; p < PortCount; p++)
      $display(
          "port %0d: %0d DMA reads outstanding, %0d DMA writes without B, %0d completions queued",
          p,
          env.requester[p].reads_outstanding(),
          dma_writes_pending(
              p
          ),
          env.completer[p].pending.size()
      );
    end

    // A posted write's B can come before its MWr leaves, and a lost last flit is resent only
    // after the ack or NAK timer, so wait for the MWr at the partner too. Containment drops some
    // for good, and check_all judges those, so this wait ends quietly at its bound.
    for (int unsigned i = 0; i < PostedDrainCycles; i += 16) begin
      bit delivered = 1;
      for (int p = 0; p < PortCount; p++) delivered &= sb.posted_owed(p) == 0;
      if (delivered) break;
      env.wait_cycles(16);
    end
    env.wait_cycles(200);
  endtask

  // Every check of the scoreboard on both ports. DECERR is allowed where the windows were
  // emptied, drops where a port was contained or reset.
  task check_all(bit allow_drops = 0, bit allow_refused = 0);
    for (int p = 0; p < PortCount; p++) begin
      sb.check_host_requests(p, allow_drops, allow_refused);
      for (int i = 0; i < sb.host_reads[p].size(); i++)
      check_read(sb.host_reads[p][i], allow_drops || allow_refused, allow_refused);
      for (int i = 0; i < sb.config_reads[p].size(); i++)
      check_read(sb.config_reads[p][i], allow_drops || allow_refused, allow_refused);
      for (int i = 0; i < sb.config_writes[p].size(); i++) begin
        bit [1:0] resp = sb.config_writes[p][i].transfer.resp;
        if (!(resp == AxiRespOkay || (allow_drops && resp == AxiRespSlverr) ||
              (allow_refused && resp != AxiRespOkay)))
          error($sformatf("port %0d CfgWr answered %0d", p, resp));
      end
      sb.check_dma_writes(p, allow_drops);
      sb.check_dma_reads(p, allow_drops);
    end
    $display(
        "scoreboard: host %0d/%0d writes, %0d/%0d reads, %0d/%0d config; DMA %0d/%0d writes, %0d/%0d reads",
        sb.host_writes[0].size(), sb.host_writes[1].size(), sb.host_reads[0].size(),
        sb.host_reads[1].size(), sb.config_writes[0].size() + sb.config_reads[0].size(),
        sb.config_writes[1].size() + sb.config_reads[1].size(), sb.b_count[0], sb.b_count[1],
        sb.dma_reads[0].size(), sb.dma_reads[1].size());
  endtask

  function void check_read(ikr_host_request read, bit allow_slverr, bit allow_decerr);
    bit [1:0] resp = read.transfer.resp;
    if (read.transfer.done && allow_decerr && resp == AxiRespDecerr) return;
    if (read.transfer.done && allow_slverr && resp == AxiRespSlverr) return;
    sb.check_host_read(read);
  endfunction

  // Run the closed loop for a number of cycles, drain and check
  task traffic_run(int unsigned cycles, bit allow_drops = 0);
    bit ok;
    start_traffic();
    env.wait_cycles(cycles);
    stop_traffic(ok);
    if (!ok) $display("traffic did not drain; checking what arrived");
    check_all(allow_drops);
  endtask

  function bit [31:0] cycle_count();
    return 32'(sb.cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic tests
  // ---------------------------------------------------------------------------
  // Host MMIO and configuration traffic with random sizes, alignment and strobes
  task traffic_host();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    backpressure();
    for (int p = 0; p < PortCount; p++) begin
      dma_write_window[p] = 0;
      dma_read_window[p] = 0;
      config_rate = 60;
    end
    traffic_run(30000);
  endtask

  // The strobe examples of the host bridge chapter, then random sparse strobes
  task traffic_sparse_strobes();
    bit ok;
    bit [BeatBytes-1:0] strobe[$];
    ikr_host_request request;
    bring_up(ok);
    if (!ok) return;
    backpressure();
    for (int p = 0; p < PortCount; p++) begin
      bit [AddrWidth-1:0] base = ikr_env::MmioBase[p] + WriteRegion;

      // Bytes 0 to 3 and 8 to 11 must leave bytes 4 to 7 alone
      strobe = {64'h0000_0000_0000_0F0F};
      void'(sb.host_write(p, base + 64'h1000, random_bytes(64), port_id(p), strobe));
      strobe = {64'h0000_0000_0000_00F0};
      void'(sb.host_write(p, base + 64'h2000, random_bytes(64), port_id(p), strobe));
      strobe = {64'h0000_0000_0000_FF3F};
      void'(sb.host_write(p, base + 64'h3000, random_bytes(64), port_id(p), strobe));
      void'(sb.host_write(p, base + 64'h4000, random_bytes(512), port_id(p)));
      void'(sb.host_write(p, base + 64'h5010, random_bytes(512), port_id(p)));
      strobe = {64'h0, 64'hFFFF_0000_0000_FFFF};
      void'(sb.host_write(p, base + 64'h6000, random_bytes(128), port_id(p), strobe));
      strobe = {64'h0};
      void'(sb.host_write(p, base + 64'h7000, random_bytes(64), port_id(p), strobe));
    end
    for (int p = 0; p < PortCount; p++) begin
      for (int i = 0; i < sb.host_writes[p].size(); i++) begin
        request = sb.host_writes[p][i];
        $display("port %0d write %016h: %0d MWr expected", p, request.transfer.address,
                 request.expected.size());
      end
    end
    sparse_rate = 1000;
    config_rate = 0;
    for (int p = 0; p < PortCount; p++) begin
      host_read_window[p] = 0;
      dma_write_window[p] = 0;
      dma_read_window[p]  = 0;
    end
    traffic_run(20000);
  endtask

  // Partner DMA writes, MSIs behind them, and DMA reads with completions
  task traffic_dma();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    backpressure(1000, 700, 200);
    for (int p = 0; p < PortCount; p++) begin
      host_write_window[p] = 2;
      host_read_window[p]  = 2;
      dma_write_window[p]  = 24;
      dma_read_window[p]   = 16;
    end
    msi_rate = 100;
    traffic_run(30000);
  endtask

  // Host reads split into several MRd and several completions each
  task traffic_multi_cpl();
    bit ok;
    bring_up(ok, 32'h0000_0021);
    if (!ok) return;
    backpressure();
    for (int p = 0; p < PortCount; p++) begin
      env.completer[p].max_payload = 128;
      host_write_window[p] = 2;
      host_read_window[p] = 12;
      dma_write_window[p] = 4;
      dma_read_window[p] = 4;
    end
    read_bytes_max = 4096;
    traffic_run(30000);
  endtask

  // Every tag in use: 128-byte read requests, partner latency up to 4 us
  task traffic_tags_256();
    bit ok;
    int unsigned most[PortCount];
    bring_up(ok, 32'h0000_0021);
    if (!ok) return;
    backpressure(1000, 1000, 20);
    for (int p = 0; p < PortCount; p++) begin
      env.completer[p].latency_min = 1000;
      env.completer[p].latency_max = 1600;
    end

    // 32 reads of 1 KB per port are 512 beats and 256 MRd of 128 bytes
    for (int round = 0; round < 3; round++) begin
      for (int r = 0; r < 32; r++)
      for (int p = 0; p < PortCount; p++)
      void'(sb.host_read(
          p,
          ikr_env::MmioBase[p] + ReadRegion + AddrWidth'(PageBytes * unsigned'(32 * round + r)),
          1024,
          port_id(
              p)
      ));
      for (int unsigned i = 0; i < 4000; i++) begin
        for (int p = 0; p < PortCount; p++) begin
          int unsigned owed = 0;
          bit [255:0] tags = '0;
          for (int k = 0; k < env.completer[p].pending.size(); k++)
          tags[env.completer[p].pending[k].tlp.tag] = 1'b1;
          owed = $countones(tags);
          if (owed > most[p]) most[p] = owed;
        end
        @(posedge env.pipe_vif[0].clk);
      end
    end
    stop_traffic(ok);
    check_all();
    for (int p = 0; p < PortCount; p++) begin
      $display("MEASURE tags_outstanding_port%0d %0d tags 256", p, most[p]);
      if (most[p] != 256)
        error($sformatf("port %0d had at most %0d tags outstanding, expected 256", p, most[p]));
    end
  endtask

  // Ordering table: MRd and completions behind posted writes, RO and IDO, fences
  task traffic_ordering();
    bit ok;
    ikr_host_request read;
    ikr_tlp writes[$];
    bring_up(ok);
    if (!ok) return;
    backpressure(1000, 600, 400);

    // Completion for a host read waits for the partner writes sent ahead of it
    for (int p = 0; p < PortCount; p++) begin
      env.completer[p].latency_min = 300;
      env.completer[p].latency_max = 300;
      read = sb.host_read(p, ikr_env::MmioBase[p] + ReadRegion, 64, port_id(p));
      while (env.completer[p].requests.size() == sb.requests_base[p])
      @(posedge env.pipe_vif[0].clk);
      writes.delete();
      for (int i = 0; i < 8; i++)
      writes.push_back(sb.dma_write(p, ikr_env::DmaBase + WriteRegion + AddrWidth'(512 * i), 512, i
                       ));
      while (!read.transfer.done) @(posedge env.pipe_vif[0].clk);
      if (sb.b_count[p] < writes.size())
        error($sformatf(
              "port %0d host read answered with %0d of %0d earlier partner writes without B",
              p,
              writes.size() - sb.b_count[p],
              writes.size()
              ));
      env.completer[p].latency_min = 4;
      env.completer[p].latency_max = 400;
    end

    // Random mix with relaxed and ID-based ordering
    ro_rate  = 300;
    ido_rate = 300;
    for (int p = 0; p < PortCount; p++) begin
      dma_write_window[p] = 16;
      dma_read_window[p]  = 16;
    end
    traffic_run(30000);
  endtask

  // Write fence: every write without RO waits for the B of all earlier writes
  task traffic_write_fence();
    bit ok;
    bring_up(ok, ikr_env::ControlEnable | 32'h8);
    if (!ok) return;
    backpressure(1000, 700, 200);
    ro_rate = 300;
    for (int p = 0; p < PortCount; p++) begin
      dma_write_window[p]  = 16;
      host_write_window[p] = 2;
      host_read_window[p]  = 2;
    end
    traffic_run(20000);
  endtask

  // One ID for a CfgWr and then an MWr, on one port and across both ports
  task traffic_same_id();
    bit ok;
    ikr_host_request cfg_write;
    ikr_host_request write;
    ikr_host_request first;
    ikr_host_request second;
    longint unsigned arrived;
    longint unsigned write_arrived;
    longint unsigned read_arrived;
    int unsigned write_base;
    int unsigned read_base;
    bring_up(ok);
    if (!ok) return;
    backpressure(1000, 1000, 20);

    // CfgWr then MWr on ID 0x42, one port: the MWr goes at once, its B follows the CfgWr's B
    for (int p = 0; p < PortCount; p++) begin
      env.completer[p].latency_min = 1200;
      env.completer[p].latency_max = 1200;
      cfg_write = sb.config_write(p, 28'h010_0010, 32'h1234_5678, 4'hF, 8'h42);
      write =
          sb.host_write(p, ikr_env::MmioBase[p] + WriteRegion + 64'h40, random_bytes(64), 8'h42);
      while (!(cfg_write.transfer.done && write.transfer.done)) begin
        if (arrived == 0 && env.completer[p].writes.size() > sb.completer_base[p])
          arrived = env.host.cycle;
        @(posedge env.pipe_vif[0].clk);
      end
      if (arrived == 0 || arrived > cfg_write.transfer.finished)
        error($sformatf("port %0d MWr behind a CfgWr on one ID waited for the CfgWr's completion", p
              ));
      if (write.transfer.finished < cfg_write.transfer.finished)
        error($sformatf(
              "port %0d B of the MWr came %0d cycles before the CfgWr's B on one ID",
              p,
              cfg_write.transfer.finished - write.transfer.finished
              ));
      arrived = 0;
      env.completer[p].latency_min = 4;
      env.completer[p].latency_max = 400;
    end

    // The same ID on both ports: the second request goes to its port only after every
    // response of that ID from the first port
    for (int p = 0; p < PortCount; p++) env.completer[p].latency_min = 600;
    write_base = env.completer[1].writes.size();
    read_base = env.completer[1].requests.size();
    first = sb.config_write(0, 28'h010_0020, 32'hCAFE_0001, 4'hF, 8'h55);
    second = sb.host_write(1, ikr_env::MmioBase[1] + WriteRegion + 64'h80, random_bytes(64), 8'h55);
    void'(sb.host_read(0, ikr_env::MmioBase[0] + ReadRegion, 256, 8'h66));
    void'(sb.host_read(1, ikr_env::MmioBase[1] + ReadRegion + 64'h1000, 256, 8'h66));
    write_arrived = 0;
    read_arrived  = 0;
    for (int unsigned i = 0; i < 20000 && env.host.outstanding != 0; i++) begin
      if (write_arrived == 0 && env.completer[1].writes.size() > write_base)
        write_arrived = env.host.cycle;
      if (read_arrived == 0 && env.completer[1].requests.size() > read_base)
        read_arrived = env.host.cycle;
      @(posedge env.pipe_vif[0].clk);
    end
    if (env.host.outstanding != 0) error("same-ID requests on both ports did not finish");
    if (write_arrived != 0 && write_arrived <= first.transfer.finished)
      error($sformatf(
            "MWr on ID 55 reached port 1 at %0d, before the port 0 CfgWr's B at %0d",
            write_arrived,
            first.transfer.finished
            ));
    if (read_arrived != 0 && read_arrived <= sb.host_reads[0][$].transfer.finished)
      error($sformatf(
            "MRd on ID 66 reached port 1 at %0d, before the port 0 read's last R at %0d",
            read_arrived,
            sb.host_reads[0][$].transfer.finished
            ));
    for (int p = 0; p < PortCount; p++) env.completer[p].latency_min = 4;
    stop_traffic(ok);
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  // Forget every transaction the design lost to a reset of the whole datapath
  function void forget_all();
    env.host.aw_queue.delete();
    env.host.w_queue.delete();
    env.host.ar_queue.delete();
    env.host.b_wait.delete();
    env.host.r_wait.delete();
    env.host.r_beat.delete();
    env.host.w_beat = 0;
    env.host.outstanding = 0;
    for (int p = 0; p < PortCount; p++) forget_port(p);
  endfunction

  function void forget_port(int p);
    env.memory[p].aw_queue.delete();
    env.memory[p].w_queue.delete();
    env.memory[p].b_queue.delete();
    env.memory[p].r_queue.delete();
    drop_partner_requests(p);
  endfunction

  // Partner requests, completions and reads waiting for a tag
  function void drop_partner_requests(int p);
    env.completer[p].pending.delete();
    env.requester[p].outbound.delete();
    env.requester[p].outstanding.delete();
    env.requester[p].untagged.delete();
    for (int c = 0; c < 3; c++) env.partner[p].tx_queue[c].delete();
    env.partner[p].tx_stream.delete();
  endfunction

  // An MMIO write and read presented so that AW and AR are valid in the cycle after release
  function void first_cycle_requests(int port, ref ikr_host_request write,
                                     ref ikr_host_request read);
    write =
        sb.host_write(port, ikr_env::MmioBase[port] + WriteRegion, random_bytes(64), port_id(port));
    read = sb.host_read(port, ikr_env::MmioBase[port] + ReadRegion, 64, port_id(port));
  endfunction

  task wait_done(ikr_host_request request, int unsigned max_cycles);
    for (int unsigned i = 0; i < max_cycles && !request.transfer.done; i++)
      @(posedge env.pipe_vif[0].clk);
  endtask

  task wait_port_up(int port, int unsigned polls, output bit ok);
    bit [2:0] state;
    bit up;
    ok = 0;
    for (int unsigned i = 0; i < polls; i++) begin
      env.link_state(port, state, up);
      if (up && state == 3'd3) begin
        ok = 1;
        return;
      end
      env.wait_cycles(64);
    end
    error($sformatf("port %0d did not return to L0", port));
  endtask

  // rst_n alone in mid-traffic, then an access in the first cycle after release
  task reset_rst_n();
    bit ok;
    ikr_host_request write;
    ikr_host_request read;
    longint unsigned release_cycle;
    bring_up(ok);
    if (!ok) return;
    backpressure();
    start_traffic();
    env.wait_cycles(5000);
    traffic_on = 0;
    @(posedge env.pipe_vif[0].clk);

    // Hold, forget the lost transactions, queue the first accesses
    #1ps;
    ikr_hold_rst_n = 1;
    env.wait_cycles(2);
    sb.stopped = 1;
    forget_all();
    env.wait_cycles(20);
    for (int p = 0; p < PortCount; p++) sb.restart(p);
    first_cycle_requests(0, write, read);
    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_rst_n = 0;
    sb.stopped = 0;
    release_cycle = env.host.cycle;

    // Accepted at once, and refused because the port is not trained since its reset
    env.wait_host_idle(2000, ok);
    if (!ok) error("first accesses after rst_n were not answered");
    // The release lands between edges, so the first edge that sees it opens the first cycle, and
    // the handshake is taken at the edge that ends it
    if (write.transfer.issued != release_cycle + 2 || read.transfer.issued != release_cycle + 2)
      error($sformatf(
            "first AW or AR after rst_n accepted %0d and %0d cycles after release",
            write.transfer.issued - release_cycle,
            read.transfer.issued - release_cycle
            ));
    if (write.transfer.resp != AxiRespSlverr || read.transfer.resp != AxiRespSlverr)
      error($sformatf(
            "write and read to an untrained port answered %0d and %0d, expected SLVERR",
            write.transfer.resp,
            read.transfer.resp
            ));

    // The register file kept ENABLE, so both links train again
    env.wait_link_up(400, ok);
    if (!ok) begin
      error("links did not retrain after rst_n");
      return;
    end
    for (int p = 0; p < PortCount; p++) sb.restart(p);
    traffic_run(10000);
  endtask

  // presetn alone: ports keep L0, the windows empty, an APB access right after release
  task reset_presetn();
    bit ok;
    bit slverr;
    bit [31:0] value;
    ikr_host_request write;
    ikr_host_request read;
    bring_up(ok);
    if (!ok) return;
    backpressure();
    start_traffic();
    env.wait_cycles(3000);

    // Inbound DMA stops first, because an empty DMA window would refuse it
    for (int p = 0; p < PortCount; p++) begin
      dma_write_window[p] = 0;
      dma_read_window[p]  = 0;
    end
    while (env.requester[0].reads_outstanding() + env.requester[1].reads_outstanding() +
           dma_writes_pending(
        0
    ) + dma_writes_pending(
        1
    ) != 0)
      @(posedge env.pipe_vif[0].clk);

    // APB setup phase in the first cycle after release, host traffic still running
    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_presetn = 1;
    env.wait_cycles(8);
    fork
      begin
        @(posedge env.pipe_vif[0].clk);
        #1ps;
        ikr_hold_presetn = 0;
      end
      env.apb.read(ikr_env::RegId, value, slverr);
    join
    if (slverr || value != 32'h494B_0100)
      error($sformatf("APB read right after presetn: %08h, PSLVERR %0d", value, slverr));
    stop_traffic(ok);
    check_all(0, 1);

    // Links stay in L0, ENABLE is clear and the windows are empty
    for (int p = 0; p < PortCount; p++) begin
      env.read_register(env.port_register(p, ikr_env::PortControl), value);
      if (value[0]) error($sformatf("port %0d ENABLE survived presetn", p));
      env.read_register(env.port_register(p, ikr_env::PortLinkStatus), value);
      if (value[2:0] != 3'd3)
        error($sformatf("port %0d left L0 on presetn, state %0d", p, value[2:0]));
    end
    write = sb.host_write(0, ikr_env::MmioBase[0] + WriteRegion, random_bytes(64), port_id(0));
    read  = sb.host_read(1, ikr_env::MmioBase[1] + ReadRegion, 64, port_id(1));
    env.wait_host_idle(2000, ok);
    if (write.transfer.resp != AxiRespDecerr || read.transfer.resp != AxiRespDecerr)
      error($sformatf(
            "MMIO after presetn answered %0d and %0d, expected DECERR",
            write.transfer.resp,
            read.transfer.resp
            ));

    // Configure again; the links never went down, so traffic resumes
    env.configure(1);
    configure_msi();
    for (int p = 0; p < PortCount; p++) begin
      dma_write_window[p] = 8;
      dma_read_window[p]  = 4;
    end
    for (int p = 0; p < PortCount; p++) sb.restart(p);
    traffic_run(10000);
  endtask

  // presetn while an MRd waits for its tag grant. The partner keeps port 1's NP credits, so that
  // a second batch of MRds fills the transmit and bridge queues and the next one is held in front
  // of the grant. presetn returns REQUESTER_ID to zero meanwhile. Every read admitted before
  // presetn must still complete with its data.
  task reset_presetn_held_grant();
    int unsigned read_count = 24;
    int unsigned read_bytes = 1024;
    bit ok;
    bit slverr;
    bit [31:0] value;
    int unsigned credits;
    ikr_host_request reads[$];
    int unsigned open;
    bring_up(ok);
    if (!ok) return;

    // First batch takes every NP credit, and none comes back
    env.knobs[1].withhold_credits = 1;
    credits = env.knobs[1].own_credit[ClassNonPosted].header;
    for (int unsigned i = 0; i < credits / 2; i++)
      reads.push_back(sb.host_read(1, ikr_env::MmioBase[1] + ReadRegion + AddrWidth'(read_bytes * i),
                                   read_bytes, port_id(1)));
    foreach (reads[i]) wait_done(reads[i], 5000);
    foreach (reads[i]) sb.check_host_read(reads[i]);

    // Second batch waits for credit, well inside the starvation timeout
    for (int unsigned i = 0; i < read_count; i++)
      reads.push_back(sb.host_read(1, ikr_env::MmioBase[1] + ReadRegion +
                                   AddrWidth'(read_bytes * (i + 64)), read_bytes, port_id(1)));
    env.wait_cycles(600);
    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_presetn = 1;
    env.wait_cycles(8);
    fork
      begin
        @(posedge env.pipe_vif[0].clk);
        #1ps;
        ikr_hold_presetn = 0;
      end
      env.apb.read(ikr_env::RegId, value, slverr);
    join
    if (slverr || value != 32'h494B_0100)
      error($sformatf("APB read right after presetn: %08h, PSLVERR %0d", value, slverr));

    // The kept credits come back, and the held MRds leave
    env.knobs[1].withhold_credits = 0;
    env.partner[1].own_header_limit[ClassNonPosted] += HeaderCreditWidth'(credits);
    foreach (reads[i]) wait_done(reads[i], 20000);
    foreach (reads[i]) if (!reads[i].transfer.done) open++;
    if (open != 0) begin
      error($sformatf("%0d of %0d reads admitted before presetn not answered", open, reads.size()));
      return;
    end
    // A read still waiting for admission at presetn finds the port unavailable (SLVERR)
    foreach (reads[i]) sb.check_host_read(reads[i], 1);
    foreach (reads[i]) if (reads[i].transfer.resp != AxiRespOkay) open++;
    $display("%0d of %0d reads of the second batch refused after presetn", open, read_count);
    stop_traffic(ok);
    check_all(0, 1);
  endtask

  // Soft reset of port 0 with host traffic in flight; port 1 keeps running
  task reset_soft();
    bit ok;
    bit [31:0] control;
    ikr_host_request write;
    ikr_host_request read;
    int unsigned healthy_before;
    bring_up(ok);
    if (!ok) return;
    backpressure();
    dma_write_window[0] = 0;
    dma_read_window[0]  = 0;
    start_traffic();
    env.wait_cycles(5000);

    // Port 0 host side stops issuing, its outstanding requests end with SLVERR
    port_traffic[0] = 0;
    healthy_before = sb.b_count[1];
    control = ikr_env::ControlEnable | ControlSoftReset;
    env.write_register(env.port_register(0, ikr_env::PortControl), control);
    env.wait_cycles(500);
    for (int i = 0; i < sb.host_reads[0].size(); i++)
      if (!sb.host_reads[0][i].transfer.done)
        error("port 0 read still open 500 cycles into its soft reset");
    write = sb.host_write(0, ikr_env::MmioBase[0] + WriteRegion, random_bytes(64), port_id(0));
    wait_done(write, 5000);
    if (!write.transfer.done || write.transfer.resp != AxiRespSlverr)
      error($sformatf(
            "write to a port in soft reset answered %0d (done %0d), expected SLVERR",
            write.transfer.resp,
            write.transfer.done
            ));
    forget_port(0);

    // Release with an access in the first cycle the port is out of reset
    first_cycle_requests(0, write, read);
    env.write_register(env.port_register(0, ikr_env::PortControl), ikr_env::ControlEnable);
    wait_done(write, 5000);
    wait_done(read, 5000);
    if (!write.transfer.done || !read.transfer.done)
      error("accesses right after the soft reset were not answered");
    else if (write.transfer.resp != AxiRespSlverr || read.transfer.resp != AxiRespSlverr)
      error("accesses to the untrained port after soft reset not answered with SLVERR");
    if (sb.b_count[1] == healthy_before)
      error("port 1 DMA traffic stopped during port 0's soft reset");
    wait_port_up(0, 400, ok);
    if (!ok) return;
    stop_traffic(ok);
    sb.check_host_requests(0, 1);
    sb.restart(0);
    port_traffic[0] = 1;
    dma_write_window[0] = 8;
    dma_read_window[0] = 4;
    traffic_run(10000);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "traffic_host": traffic_host();
      "traffic_sparse_strobes": traffic_sparse_strobes();
      "traffic_dma": traffic_dma();
      "traffic_multi_cpl": traffic_multi_cpl();
      "traffic_tags_256": traffic_tags_256();
      "traffic_ordering": traffic_ordering();
      "traffic_write_fence": traffic_write_fence();
      "traffic_same_id": traffic_same_id();
      "reset_rst_n": reset_rst_n();
      "reset_presetn": reset_presetn();
      "reset_presetn_held_grant": reset_presetn_held_grant();
      "reset_soft": reset_soft();
      default: found = 0;
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
