// Long use case 1 run

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_long extends ikr_tests_coverage;
  localparam int unsigned FlitGoal = 100000;  // payload flits per port and direction
  localparam int unsigned EpochCycles = 20000;
  localparam int unsigned EpochLimit = 400;

  // Regions of 64 pages keep the byte memories of the models small over a long run and make
  // reads meet earlier writes far more often than the full 4,096 pages would.
  localparam int unsigned LongPages = 64;

  function new(ikr_env env);
    super.new(env);
  endfunction

  function bit [AddrWidth-1:0] long_address(bit [AddrWidth-1:0] base, int unsigned bytes);
    return base + AddrWidth'(PageBytes * $urandom_range(LongPages - 1)) +
        AddrWidth'($urandom_range(PageBytes - bytes));
  endfunction

  // ---------------------------------------------------------------------------
  // Mixed traffic over the narrow regions
  // ---------------------------------------------------------------------------
  function void long_host_write(int port);
    int unsigned bytes = random_size(write_bytes_max);
    bit [AddrWidth-1:0] address = long_address(ikr_env::MmioBase[port] + WriteRegion, bytes);
    bit [BeatBytes-1:0] strobe[$];
    if ($urandom_range(999) < sparse_rate) sparse_strobes(address, bytes, strobe);
    void'(sb.host_write(port, address, random_bytes(bytes), port_id(port), strobe));
  endfunction

  function void long_host_read(int port);
    int unsigned bytes = random_size(read_bytes_max);
    void'(sb.host_read(
        port, long_address(ikr_env::MmioBase[port] + ReadRegion, bytes), bytes, port_id(port)
    ));
  endfunction

  function void long_dma_write(int port);
    int unsigned bytes = $urandom_range(512, 1);
    if ($urandom_range(999) < msi_rate) begin
      void'(env.requester[port].msi($urandom_range(31), $urandom_range(7)));
      return;
    end
    void'(sb.dma_write(
        port,
        long_address(
            ikr_env::DmaBase + WriteRegion, bytes
        ),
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

  // IDO only where no write lands, as in the shorter traffic tests
  function void long_dma_read(int port);
    int unsigned bytes = $urandom_range(512, 1);
    bit ido = $urandom_range(999) < ido_rate;
    bit [AddrWidth-1:0] base = ikr_env::DmaBase + ((ido || 0 != $urandom_range(
        1
    )) ? ReadRegion : WriteRegion);
    void'(sb.dma_read(
        port,
        long_address(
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

  task long_loop(int port);
    int unsigned pass;
    while (traffic_on) begin
      if (host_pending(port, 1) < host_write_window[port]) begin
        if ($urandom_range(999) < config_rate) void'(random_config(port));
        else long_host_write(port);
      end
      if (host_pending(port, 0) < host_read_window[port]) begin
        if ($urandom_range(999) < config_rate) void'(random_config(port));
        else long_host_read(port);
      end
      if (dma_writes_pending(port) < dma_write_window[port]) long_dma_write(port);
      if (env.requester[port].reads_outstanding() < dma_read_window[port]) long_dma_read(port);

      // Write then read back, on a fresh page of the epoch
      pass++;
      if (pass % 64 == 0) check_write_then_read(port);
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  task start_long_traffic();
    traffic_on = 1;
    for (int p = 0; p < PortCount; p++) begin
      automatic int port = p;
      fork
        long_loop(port);
      join_none
    end
  endtask

  // ---------------------------------------------------------------------------
  // The run
  // ---------------------------------------------------------------------------
  function int unsigned fewest_flits();
    int unsigned fewest = 32'hFFFF_FFFF;
    for (int p = 0; p < PortCount; p++) begin
      if (env.partner[p].payload_flits_received < fewest)
        fewest = env.partner[p].payload_flits_received;
      if (env.partner[p].payload_flits_sent < fewest) fewest = env.partner[p].payload_flits_sent;
    end
    return fewest;
  endfunction

  // Traffic mix, backpressure and noisy channels of use case 1
  function void use_case_1_setup();
    backpressure();
    ro_rate  = 250;
    ido_rate = 250;
    msi_rate = 50;
    for (int p = 0; p < PortCount; p++) begin
      env.downstream[p].set_noisy();
      env.upstream[p].set_noisy();

      // Without FEC every byte error fails the CRC, so the lite build gets no correctable
      // errors and keeps the rate of about one flit in 100
      if (!env.cfg.fec_enable) begin
        env.downstream[p].correctable_rate = 0;
        env.upstream[p].correctable_rate   = 0;
      end
      env.phy[p].gap_rate  = 50;
      host_write_window[p] = 8;
      host_read_window[p]  = 6;
      dma_write_window[p]  = 12;
      dma_read_window[p]   = 8;
    end
  endfunction

  // The model's logs of a checked epoch go, or memory grows by about 60 MB an epoch. The credit
  // monitor's index into the partner's log and the memory's B index go with them.
  function void forget_epoch();
    for (int p = 0; p < PortCount; p++) begin
      env.requester[p].writes.delete();
      env.requester[p].finished.delete();
      env.completer[p].writes.delete();
      env.completer[p].requests.delete();
      env.partner[p].received.delete();
      sb.received_seen[p] = 0;
      env.memory[p].writes.delete();
      env.memory[p].reads.delete();
      env.memory[p].bursts.delete();
      env.memory[p].b_logged = 0;
      sb.restart(p);
      check_writes[p].delete();
      check_reads[p].delete();
      for (int d = 0; d < 2; d++) trace[p][d].delete();
    end
  endfunction

  // Both ports carry every kind of request through the noisy channel. Each epoch drains, runs
  // the full scoreboard and the wire checks, and starts the next from a clean slate, because
  // the end-of-test checks grow with the square of the traffic they look at.
  task uc1_long();
    bit ok;
    int unsigned goal;
    int unsigned epoch;
    longint unsigned started;
    if (!$value$plusargs("flits=%d", goal)) goal = FlitGoal;
    start_replay(ok);
    if (!ok) return;
    use_case_1_setup();
    started = env.host.cycle;

    while (fewest_flits() < goal) begin
      if (epoch == EpochLimit) begin
        error($sformatf("%0d payload flits after %0d epochs, goal %0d", fewest_flits(), epoch, goal
              ));
        break;
      end
      for (int p = 0; p < PortCount; p++) check_sequence[p] = 0;
      start_long_traffic();
      env.wait_cycles(EpochCycles);
      stop_traffic(ok);
      wait_posted_delivered();
      finish_replay();
      epoch++;
      $display("EPOCH %0d cycle %0d flits %0d %0d %0d %0d errors %0d", epoch,
               env.host.cycle - started, env.partner[0].payload_flits_received,
               env.partner[0].payload_flits_sent, env.partner[1].payload_flits_received,
               env.partner[1].payload_flits_sent, env.errors);
      if (env.errors != 0) break;
      forget_epoch();
    end

    for (int p = 0; p < PortCount; p++)
      $display(
          "MEASURE uc1_long_port%0d payload_flits to_partner %0d from_partner %0d uncorrectable %0d %0d flits %0d",
          p,
          env.partner[p].payload_flits_received,
          env.partner[p].payload_flits_sent,
          env.downstream[p].uncorrectable_flits,
          env.upstream[p].uncorrectable_flits,
          goal
      );
  endtask

  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "uc1_long": uc1_long();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
