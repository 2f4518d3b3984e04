// Error injection, containment and recovery tests

// Port numbers and status words are read only in part.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_errors extends ikr_tests_traffic;
  // Error numbers of the errors chapter, kept apart from the design's package on purpose
  // verilator lint_off VARHIDDEN
  localparam int unsigned ErrMalformed = 0;
  localparam int unsigned ErrUnexpectedCpl = 1;
  localparam int unsigned ErrCplLength = 2;
  localparam int unsigned ErrCplTimeout = 4;
  localparam int unsigned ErrCreditOverflow = 5;
  localparam int unsigned ErrCreditStarvation = 6;
  localparam int unsigned ErrCplFlood = 7;
  localparam int unsigned ErrAdmissionTimeout = 8;
  localparam int unsigned ErrSurpriseLinkDown = 10;
  localparam int unsigned ErrRecovery = 14;
  // verilator lint_on VARHIDDEN
  localparam int unsigned ResponseBound = 2000;
  localparam int unsigned WindowCycles = 12000;
  localparam int unsigned LongWindowCycles = 74000;
  localparam int unsigned FaultyPort = 0;
  localparam int unsigned HealthyPort = 1;
  localparam bit [IdWidth-1:0] StrangerId = 16'h00F0;

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  function bit [15:0] port_reg(int port, bit [15:0] offset);
    return env.port_register(port, offset);
  endfunction

  task read_port(int port, bit [15:0] offset, output bit [31:0] value);
    env.read_register(port_reg(port, offset), value);
  endtask

  // Make one error uncorrectable, so that it contains the port
  task make_uncorrectable(int port, int unsigned error_number);
    bit [31:0] severity;
    read_port(port, PortSeverity, severity);
    severity[2*error_number+:2] = 2'd3;
    env.write_register(port_reg(port, PortSeverity), severity);
  endtask

  longint unsigned contained_at;

  // Poll LINK_STATUS until CONTAINED. Returns the cycle the last poll that still read it clear
  // began, which is no later than the containment, so bounds counted from it are not flattered
  // by the poll time.
  task wait_contained(int port, int unsigned max_cycles, output bit ok,
                      output longint unsigned seen);
    bit [31:0] status;
    longint unsigned start = env.host.cycle;
    longint unsigned clear_read = start;
    ok = 0;
    contained_at = 0;
    while (env.host.cycle - start < longint'(max_cycles)) begin
      longint unsigned read_start = env.host.cycle;
      read_port(port, ikr_env::PortLinkStatus, status);
      if ((status & StatusContained) != 0) begin
        ok = 1;
        seen = clear_read;
        contained_at = clear_read;
        return;
      end
      clear_read = read_start;
    end
    error($sformatf("port %0d not contained within %0d cycles", port, max_cycles));
  endtask

  // Status bit, counter and header log of the first failing TLP
  task check_logged(int port, int unsigned error_number, ikr_tlp header);
    bit [31:0] value;
    bit [HeaderWidth-1:0] logged;
    read_port(port, ikr_env::PortErrorStatus, value);
    if (!value[error_number])
      error($sformatf("port %0d ERROR_STATUS %04h lacks error %0d", port, value[15:0], error_number
            ));
    read_port(port, PortErrorCount + 16'(4 * error_number), value);
    if (value[15:0] == 0) error($sformatf("port %0d ERROR_COUNT%0d is zero", port, error_number));
    read_port(port, ikr_env::PortLinkStatus, value);
    if (header == null) begin
      if ((value & StatusHeaderLogValid) != 0) begin
        bit [31:0] status;
        read_port(port, ikr_env::PortErrorStatus, status);
        for (int d = 0; d < 4; d++) begin
          read_port(port, PortHeaderLog + 16'(4 * d), value);
          logged[HeaderWidth-1-32*d-:32] = value;
        end
        // A completion already on its way when the flush ran is dropped as unexpected and logged
        // (Tags and completions, "Containment and link loss")
        if (status[ErrUnexpectedCpl] && logged[HeaderWidth-1-:8] inside {TlpCpl, TlpCplD}) return;
        error($sformatf(
              "port %0d header log filled after error %0d, which carries no header: ERROR_STATUS %04h, log %032h",
              port,
              error_number,
              status[15:0],
              logged
              ));
      end
      return;
    end
    if ((value & StatusHeaderLogValid) == 0) begin
      error($sformatf("port %0d HEADER_LOG_VALID clear after error %0d", port, error_number));
      return;
    end
    for (int d = 0; d < 4; d++) begin
      read_port(port, PortHeaderLog + 16'(4 * d), value);
      logged[HeaderWidth-1-32*d-:32] = value;
    end
    if (logged != header.header_log())
      error($sformatf(
            "port %0d header log %032h, first failing TLP %032h (%s)",
            port,
            logged,
            header.header_log(),
            header.describe()
            ));
  endtask

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------
  // Payload moved by a port: host writes at the partner, DMA writes on AXI, host reads returned
  function longint unsigned port_bytes(int port, longint unsigned from, longint unsigned to);
    longint unsigned bytes = sb.tx_payload_bytes[port] + sb.rx_payload_bytes[port];
    for (int i = 0; i < sb.host_reads[port].size(); i++) begin
      ikr_axi_transfer read = sb.host_reads[port][i].transfer;
      if (read.done && read.finished >= from && read.finished < to) bytes += longint'(read.bytes);
    end
    return bytes;
  endfunction

  // Steady load on the healthy port for the containment tests: 512-byte host writes and reads
  // and partner writes at the windows of the random traffic. Random sizes made two error-free
  // windows differ by up to 8.7%, as much as the 95% bound.
  int unsigned steady_writes = 12;
  int unsigned steady_reads = 4;
  int unsigned steady_dma_writes = 12;
  int unsigned steady_slot;

  task steady_loop(int port);
    while (traffic_on) begin
      bit [AddrWidth-1:0] offset = AddrWidth'(512 * (steady_slot % (8 * RegionPages)));
      if (host_pending(port, 1) < steady_writes)
        void'(sb.host_write(
            port, ikr_env::MmioBase[port] + WriteRegion + offset, random_bytes(512), port_id(port)
        ));
      if (host_pending(port, 0) < steady_reads)
        void'(sb.host_read(
            port, ikr_env::MmioBase[port] + ReadRegion + offset, 512, port_id(port)
        ));
      if (dma_writes_pending(port) < steady_dma_writes)
        void'(sb.dma_write(port, ikr_env::DmaBase + WriteRegion + offset, 512, 0));
      steady_slot++;
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // Closed-loop traffic with the steady load in place of the random one on a port
  task start_steady_traffic(int port);
    port_traffic[port] = 0;
    start_traffic();
    fork
      steady_loop(port);
    join_none
  endtask

  // Stationary load of the port that will be contained: 512-byte host writes and reads issued on
  // a fixed period whatever their latency, and 512-byte partner writes and reads. The host slave's
  // channels are shared, so port 0 must ask the same of them in every window. A closed loop would
  // ask far more once containment answers its requests at once.
  int unsigned paced_write_period = 40;
  int unsigned paced_read_period = 80;
  bit paced_on[PortCount];
  bit paced_dma[PortCount];

  task paced_loop(int port);
    int unsigned tick;
    while (traffic_on && paced_on[port]) begin
      bit [AddrWidth-1:0] offset = AddrWidth'(512 * (tick % (8 * RegionPages)));
      if (tick % paced_write_period == 0 && host_pending(port, 1) < host_write_window[port])
        void'(sb.host_write(
            port, ikr_env::MmioBase[port] + WriteRegion + offset, random_bytes(512), port_id(port)
        ));
      if (tick % paced_read_period == 0 && host_pending(port, 0) < host_read_window[port])
        void'(sb.host_read(
            port, ikr_env::MmioBase[port] + ReadRegion + offset, 512, port_id(port)
        ));
      if (paced_dma[port] && dma_writes_pending(port) < dma_write_window[port])
        void'(sb.dma_write(port, ikr_env::DmaBase + WriteRegion + offset, 512, 0));
      if (paced_dma[port] && env.requester[port].reads_outstanding() < dma_read_window[port])
        void'(sb.dma_read(port, ikr_env::DmaBase + ReadRegion + offset, 512, 0));
      tick++;
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // The paced load in place of the random traffic on a port
  task start_paced_load(int port);
    port_traffic[port] = 0;
    paced_on[port] = 1;
    paced_dma[port] = 1;
    fork
      paced_loop(port);
    join_none
  endtask

  // Link payload of a port, one entry a cycle, so that a window can be placed after the fact
  longint unsigned link_history[$];
  longint unsigned history_start;
  bit history_on;

  task record_link_bytes(int port);
    link_history.delete();
    history_start = env.host.cycle;
    history_on = 1;
    while (history_on) begin
      link_history.push_back(sb.tx_payload_bytes[port] + sb.rx_payload_bytes[port]);
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  function longint unsigned link_bytes_at(longint unsigned cycle);
    longint unsigned index = cycle - history_start;
    if (index >= longint'(link_history.size())) index = longint'(link_history.size()) - 1;
    return link_history[index];
  endfunction

  // Bytes a cycle, both directions: host writes at the partner, host reads returned and DMA
  // writes taken on AXI
  function real window_rate(int port, longint unsigned from, longint unsigned to);
    longint unsigned link_now = sb.tx_payload_bytes[port] + sb.rx_payload_bytes[port];
    longint unsigned bytes = port_bytes(port, from, to) - link_now;
    bytes += link_bytes_at(to) - link_bytes_at(from);
    return real'(bytes) / real'(to - from);
  endfunction

  // Rate over a window that starts at the containment, or at the injection for the long window.
  // The containment cycle is the one wait_contained reports, so this waits for it.
  task measure_after(int port, longint unsigned injected, bit from_injection, int unsigned cycles,
                     output real rate);
    longint unsigned from;
    if (from_injection) from = injected;
    else begin
      wait (contained_at != 0);
      from = contained_at;
    end
    while (env.host.cycle < from + longint'(cycles)) @(posedge env.pipe_vif[0].clk);
    rate = window_rate(port, from, from + longint'(cycles));
  endtask

  task measure_port(int port, int unsigned cycles, output real rate);
    longint unsigned from = env.host.cycle;
    longint unsigned link_bytes = sb.tx_payload_bytes[port] + sb.rx_payload_bytes[port];
    longint unsigned total;
    env.wait_cycles(cycles);
    total = port_bytes(port, from, env.host.cycle) - link_bytes;
    rate  = real'(total) / real'(cycles);
  endtask

  // A posted write has its B before its MWr reaches the partner, so after the last B wait until
  // the partner has received nothing new for a while
  task wait_writes_delivered(int port);
    int unsigned still;
    int unsigned seen = env.completer[port].writes.size();
    for (int unsigned i = 0; i < 20000 && still < 1000; i++) begin
      @(posedge env.pipe_vif[0].clk);
      if (env.completer[port].writes.size() == seen) still++;
      else still = 0;
      seen = env.completer[port].writes.size();
    end
  endtask

  // Host requests of a port still open
  function void open_requests(int port, ref ikr_axi_transfer open[$]);
    open.delete();
    for (int i = 0; i < sb.host_writes[port].size(); i++)
    if (!sb.host_writes[port][i].transfer.done) open.push_back(sb.host_writes[port][i].transfer);
    for (int i = 0; i < sb.host_reads[port].size(); i++)
    if (!sb.host_reads[port][i].transfer.done) open.push_back(sb.host_reads[port][i].transfer);
    for (int i = 0; i < sb.config_writes[port].size(); i++)
    if (!sb.config_writes[port][i].transfer.done)
      open.push_back(sb.config_writes[port][i].transfer);
    for (int i = 0; i < sb.config_reads[port].size(); i++)
    if (!sb.config_reads[port][i].transfer.done) open.push_back(sb.config_reads[port][i].transfer);
  endfunction

  // Every response open at containment returns within the bound
  task check_responses(int port, longint unsigned contained);
    ikr_axi_transfer open [$];
    longint unsigned last;
    open_requests(port, open);
    for (int unsigned i = 0; i < 4 * ResponseBound; i++) begin
      bit all_done = 1;
      foreach (open[k]) all_done &= open[k].done;
      if (all_done) break;
      @(posedge env.pipe_vif[0].clk);
    end
    foreach (open[k]) begin
      if (!open[k].done) begin
        error($sformatf(
              "port %0d request to %016h still open %0d cycles after containment",
              port,
              open[k].address,
              4 * ResponseBound
              ));
        continue;
      end
      if (open[k].finished > last) last = open[k].finished;
    end
    $display("MEASURE containment_responses_port%0d %0d cycles %0d", port,
             last > contained ? last - contained : 0, ResponseBound);
    if (last > contained + longint'(ResponseBound))
      error($sformatf(
            "port %0d: last of %0d open responses came %0d cycles after containment",
            port,
            open.size(),
            last - contained
            ));
  endtask

  task report_port(int port);
    bit [31:0] link;
    bit [31:0] status;
    read_port(port, ikr_env::PortLinkStatus, link);
    read_port(port, ikr_env::PortErrorStatus, status);
    $display("port %0d: LINK_STATUS %08h ERROR_STATUS %04h, partner %s, %0d L0 entries", port,
             link, status[15:0], env.partner[port].state.name(), env.partner[port].l0_entries);
  endtask

  // ---------------------------------------------------------------------------
  // Partner state after containment
  // ---------------------------------------------------------------------------
  function void restore_partner(int port);
    env.knobs[port].malformed_rate = 0;
    env.knobs[port].ignore_credits = 0;
    env.partner[port].first_overflow = null;
    env.knobs[port].withhold_completions = 0;
    env.knobs[port].withhold_credits = 0;
    env.knobs[port].freeze_acks = 0;
    env.knobs[port].duplicate_cpl_rate = 0;
    env.phy[port].link_down = 0;
    env.upstream[port].set_clean();
    drop_partner_requests(port);
  endfunction

  // Clear status and log, release, and wait for the port to train again
  task release_port(int port, output bit ok);
    bit [31:0] status;
    env.write_register(port_reg(port, ikr_env::PortErrorStatus), 32'h0000_FFFF);
    env.write_register(port_reg(port, PortCommand), 32'h2);
    env.write_register(port_reg(port, PortCommand), 32'h1);
    ok = 0;
    for (int i = 0; i < 400; i++) begin
      read_port(port, ikr_env::PortLinkStatus, status);
      if ((status & StatusContained) == 0) begin
        ok = 1;
        break;
      end
      env.wait_cycles(32);
    end
    if (!ok) begin
      read_port(port, ikr_env::PortLinkStatus, status);
      error($sformatf("port %0d still contained after RELEASE, LINK_STATUS %08h", port, status));
      return;
    end
    wait_port_up(port, 400, ok);
  endtask

  // ---------------------------------------------------------------------------
  // One error under full traffic on the faulty port
  // ---------------------------------------------------------------------------
  // Inject the named error; returns the TLP whose header the log must hold, or null
  task inject(string kind, output ikr_tlp header);
    int port = FaultyPort;
    header = null;
    case (kind)
      "malformed": begin
        header = malformed_write();
        env.partner[port].send(header);
      end
      "unexpected_cpl": begin
        header = stray_completion(8'h11);
        env.partner[port].send(header);
      end
      "cpl_flood": begin
        header = stray_completion(8'h00);
        env.partner[port].send(header);
        for (int i = 1; i < 200; i++) env.partner[port].send(stray_completion(8'(i)));
      end
      "duplicate_cpl": duplicate_final_completion(port, header);
      "wrong_length_cpl": shorten_completion(port, header);
      "credit_overflow": begin
        env.memory[port].ready_rate = 0;
        for (int i = 0; i < 120; i++)
        void'(sb.dma_write(port, ikr_env::DmaBase + WriteRegion + AddrWidth'(512 * i), 16, i));
        wait_posted_blocked(port);
        env.knobs[port].ignore_credits = 1;
      end
      "cpl_timeout", "silent_partner": env.knobs[port].withhold_completions = 1;
      "link_down": env.phy[port].link_down = 1;
      "frozen_ack": env.knobs[port].freeze_acks = 1;
      "withheld_credit": env.knobs[port].withhold_credits = 1;
      default: error({"unknown error kind ", kind});
    endcase
  endtask

  // Wait until the partner's next posted write lacks credit and the design's limits as the
  // partner sees them have been still for a while, so that the first TLP it then sends past its
  // credit is also the first the design finds beyond the limit it sent
  task wait_posted_blocked(int port);
    ikr_link_partner partner = env.partner[port];
    int unsigned still = 0;
    bit [HeaderCreditWidth-1:0] header_limit = partner.design_header_limit[ClassPosted];
    bit [DataCreditWidth-1:0] data_limit = partner.design_data_limit[ClassPosted];
    for (int unsigned i = 0; i < 20000 && still < 400; i++) begin
      @(posedge env.pipe_vif[0].clk);
      if (partner.tx_queue[ClassPosted].size() != 0 &&
          !partner.within_credit(partner.tx_queue[ClassPosted][0]) &&
          partner.design_header_limit[ClassPosted] == header_limit &&
          partner.design_data_limit[ClassPosted] == data_limit)
        still++;
      else still = 0;
      header_limit = partner.design_header_limit[ClassPosted];
      data_limit = partner.design_data_limit[ClassPosted];
    end
    if (still < 400) error($sformatf("port %0d partner never ran out of posted credit", port));
  endtask

  // Length 1 with last byte enables set breaks rule M7
  function ikr_tlp malformed_write();
    ikr_tlp tlp = new();
    tlp.kind = KindMemWrite;
    tlp.requester_id = env.requester[FaultyPort].function_id(0);
    tlp.address = ikr_env::DmaBase + ReadRegion;
    tlp.length = 1;
    tlp.first_be = 4'hF;
    tlp.last_be = 4'hF;
    tlp.fill_payload();
    return tlp;
  endfunction

  function ikr_tlp stray_completion(bit [TagWidth-1:0] tag);
    ikr_tlp cpl = new();
    cpl.kind = KindCpl;
    cpl.requester_id = StrangerId;
    cpl.completer_id = env.completer[FaultyPort].completer_id;
    cpl.tag = tag;
    cpl.status = CplSuccess;
    cpl.byte_count = 4;
    cpl.length = 0;
    return cpl;
  endfunction

  // Final completion of a host read, sent a second time right behind the first
  task automatic duplicate_final_completion(int port, output ikr_tlp header);
    header = null;
    while (header == null) begin
      for (int i = 0; i < env.completer[port].pending.size(); i++) begin
        ikr_tlp cpl = env.completer[port].pending[i].tlp;
        if (cpl.kind == KindCplData && cpl.requester_id == sb.design_id(
                port
            ) && 4 * int'(cpl.length) - int'(cpl.lower_address[1:0]) >= int'(cpl.byte_count)) begin
          ikr_completer::timed_t copy = env.completer[port].pending[i];
          copy.tlp = cpl.copy();
          env.completer[port].pending.insert(i + 1, copy);
          header = copy.tlp;
          break;
        end
      end
      if (header == null) @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // A middle completion of a multi-completion read with a byte count four short
  task automatic shorten_completion(int port, output ikr_tlp header);
    header = null;
    while (header == null) begin
      for (int i = 0; i < env.completer[port].pending.size(); i++) begin
        ikr_tlp cpl = env.completer[port].pending[i].tlp;
        if (cpl.kind == KindCplData && cpl.requester_id == sb.design_id(
                port
            ) && int'(cpl.byte_count) >= 4 * int'(cpl.length) + 64) begin
          cpl.byte_count -= 4;
          header = cpl;
          break;
        end
      end
      if (header == null) @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // Full traffic on both ports, the error on port 0, containment, release, traffic again
  task error_case(string kind, int unsigned error_number, int unsigned detect_cycles, bit raise = 0,
                  bit long_window = 0);
    bit ok;
    real rate_before;
    real after;
    longint unsigned contained;
    longint unsigned injected;
    longint unsigned released;
    ikr_tlp header;
    int unsigned window = long_window ? LongWindowCycles : WindowCycles;
    int unsigned traffic_weight;
    bit measured;
    bring_up(ok);
    if (!ok) return;
    backpressure();
    if (raise) make_uncorrectable(FaultyPort, error_number);
    if (kind == "cpl_timeout") begin
      env.write_register(port_reg(FaultyPort, PortCplTimeout), 50);
      host_read_window[FaultyPort] = 8;
    end
    if (kind == "silent_partner") host_read_window[FaultyPort] = 40;
    traffic_weight = long_window ? 4 : 12;
    if (kind == "wrong_length_cpl") read_bytes_max = 4096;
    host_write_window[FaultyPort] = traffic_weight;
    dma_write_window[FaultyPort]  = traffic_weight;

    // Paced load on port 0 and the steady load on port 1, whose rate is compared
    paced_write_period = long_window ? 120 : 40;
    paced_read_period = long_window ? 120 : 80;
    steady_writes = traffic_weight;
    steady_reads = host_read_window[HealthyPort];
    steady_dma_writes = traffic_weight;
    start_steady_traffic(HealthyPort);
    start_paced_load(FaultyPort);
    fork
      record_link_bytes(HealthyPort);
    join_none
    env.wait_cycles(3000);
    measure_port(HealthyPort, WindowCycles, rate_before);

    // Spread of two error-free windows, only on request because it delays the error
    if ($test$plusargs("spread_window")) begin
      real rate_again;
      measure_port(HealthyPort, WindowCycles, rate_again);
      $display("MEASURE %s_healthy_port_error_free %.1f percent_of_first", kind,
               rate_before > 0 ? 100.0 * rate_again / rate_before : 0.0);
    end

    // Error, containment and the response bound. The other port's window starts at the
    // containment and covers the flush. The long window starts at the injection, because the
    // admission timeout costs the other port its AR channel before containment.
    injected = env.host.cycle;
    inject(kind, header);
    measured = 0;
    fork
      begin
        measure_after(HealthyPort, injected, long_window, window, after);
        measured = 1;
      end
    join_none
    wait_contained(FaultyPort, detect_cycles, ok, contained);
    if (!ok) begin
      traffic_on = 0;
      return;
    end
    check_responses(FaultyPort, contained);
    if (kind == "credit_overflow") begin
      header = env.partner[FaultyPort].first_overflow;
      if (header == null) error("the partner sent nothing past its credit");
    end
    wait (measured);
    $display("MEASURE %s_healthy_port_rate %.1f percent_of_before 95", kind,
             rate_before > 0 ? 100.0 * after / rate_before : 0.0);
    if (after < 0.95 * rate_before)
      error($sformatf(
            "port %0d moved %.1f bytes a cycle after the error, %.1f before",
            HealthyPort,
            after,
            rate_before
            ));
    check_logged(FaultyPort, error_number, header);

    // Port 0 released while its paced host requests go on, and port 1's rate over the release
    // and the retraining. Partner requests stop first, because the partner's queues are cleared.
    paced_dma[FaultyPort] = 0;
    if (kind == "credit_overflow") env.memory[FaultyPort].ready_rate = 750;
    restore_partner(FaultyPort);
    released = env.host.cycle;
    release_port(FaultyPort, ok);
    if (!ok) begin
      traffic_on = 0;
      return;
    end
    while (env.host.cycle < released + longint'(WindowCycles)) @(posedge env.pipe_vif[0].clk);
    after = window_rate(HealthyPort, released, released + longint'(WindowCycles));
    $display("MEASURE %s_healthy_port_rate_release %.1f percent_of_before 95", kind,
             rate_before > 0 ? 100.0 * after / rate_before : 0.0);
    if (after < 0.95 * rate_before)
      error($sformatf(
            "port %0d moved %.1f bytes a cycle after the release, %.1f before",
            HealthyPort,
            after,
            rate_before
            ));

    // Port 0 quiet and its epoch checked with drops allowed
    history_on = 0;
    paced_on[FaultyPort] = 0;
    for (
        int unsigned i = 0;
        i < 20000 && host_pending(FaultyPort, 1) + host_pending(FaultyPort, 0) != 0;
        i++
    )
      @(posedge env.pipe_vif[0].clk);
    wait_writes_delivered(FaultyPort);
    sb.check_host_requests(FaultyPort, 1);

    // Traffic again on the released port; port 1 was checked throughout
    sb.restart(FaultyPort);
    port_traffic[FaultyPort] = 1;
    env.wait_cycles(10000);
    stop_traffic(ok);
    report_port(FaultyPort);
    check_all();
  endtask

  // A completion of the wrong length ends its read with SLVERR, and the old request's remaining
  // completions are dropped instead of filling a later read that reuses the tag
  task err_wrong_length_cpl();
    bit ok;
    bit [31:0] value;
    ikr_tlp header;
    int unsigned failed;
    bring_up(ok, 32'h0000_0021);
    if (!ok) return;
    backpressure();
    for (int p = 0; p < PortCount; p++) env.completer[p].max_payload = 128;
    read_bytes_max = 4096;
    start_traffic();
    env.wait_cycles(3000);
    inject("wrong_length_cpl", header);
    env.wait_cycles(6000);
    stop_traffic(ok);

    check_logged(FaultyPort, ErrCplLength, header);
    read_port(FaultyPort, PortErrorCount + 16'(4 * ErrUnexpectedCpl), value);
    $display("port %0d: %0d unexpected completions after the short one", FaultyPort, value[15:0]);
    read_port(FaultyPort, ikr_env::PortLinkStatus, value);
    if ((value & StatusContained) != 0) error("a completion length error contained the port");

    // Exactly one read failed; every other read returned its data
    for (int i = 0; i < sb.host_reads[FaultyPort].size(); i++)
      if (sb.host_reads[FaultyPort][i].transfer.resp == AxiRespSlverr) failed++;
    if (failed != 1) error($sformatf("%0d reads answered SLVERR, expected the one read", failed));
    for (int p = 0; p < PortCount; p++) begin
      sb.check_host_requests(p);
      for (int i = 0; i < sb.host_reads[p].size(); i++)
      check_read(sb.host_reads[p][i], p == FaultyPort, 0);
      for (int i = 0; i < sb.config_reads[p].size(); i++) check_read(sb.config_reads[p][i], 0, 0);
      sb.check_dma_writes(p);
      sb.check_dma_reads(p);
    end
  endtask

  // Recovery forced twice under traffic; requests meanwhile are queued, not refused
  task recovery_traffic();
    bit ok;
    bit [31:0] count_before;
    bit [31:0] count_after;
    bit [31:0] status;
    bring_up(ok);
    if (!ok) return;
    backpressure();
    read_port(FaultyPort, PortErrorCount + 16'(4 * ErrRecovery), count_before);
    start_traffic();
    env.wait_cycles(4000);

    // The partner enters recovery
    env.knobs[FaultyPort].send_training_in_l0 = 1;
    env.wait_cycles(6000);

    // A run of uncorrectable flits at the design's receiver
    env.upstream[FaultyPort].uncorrectable_rate = 10000;
    env.wait_cycles(48);
    env.upstream[FaultyPort].uncorrectable_rate = 0;
    env.wait_cycles(6000);
    stop_traffic(ok);
    read_port(FaultyPort, PortErrorCount + 16'(4 * ErrRecovery), count_after);
    read_port(FaultyPort, ikr_env::PortLinkStatus, status);
    $display("port %0d: %0d recoveries", FaultyPort, count_after[15:0] - count_before[15:0]);
    if (count_after[15:0] - count_before[15:0] < 2)
      error($sformatf(
            "port %0d counted %0d recoveries, expected 2",
            FaultyPort,
            count_after[15:0] - count_before[15:0]
            ));
    if ((status & StatusContained) != 0) error("recovery contained the port");
    check_all();
  endtask

  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "err_malformed": error_case("malformed", ErrMalformed, 4000);
      "err_unexpected_cpl": error_case("unexpected_cpl", ErrUnexpectedCpl, 4000, 1);
      "err_duplicate_cpl": error_case("duplicate_cpl", ErrUnexpectedCpl, 4000, 1);
      "err_wrong_length_cpl": err_wrong_length_cpl();
      "err_credit_overflow": error_case("credit_overflow", ErrCreditOverflow, 8000);
      "err_cpl_flood": error_case("cpl_flood", ErrCplFlood, 4000);
      "err_cpl_timeout": error_case("cpl_timeout", ErrCplTimeout, 30000, 1);
      "err_link_down": error_case("link_down", ErrSurpriseLinkDown, 4000);
      "err_frozen_ack": error_case("frozen_ack", ErrCreditStarvation, 12000);
      "err_withheld_credit": error_case("withheld_credit", ErrCreditStarvation, 12000);
      "err_silent_partner": error_case("silent_partner", ErrAdmissionTimeout, 12000, 0, 1);
      "recovery_traffic": recovery_traffic();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
