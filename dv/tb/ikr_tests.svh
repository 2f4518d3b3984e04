// Directed and random tests of the first bring-up

class ikr_tests;
  ikr_env env;
  string  vectors;

  function new(ikr_env env);
    this.env = env;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "dv/tests/cases/crc_fec_vectors.txt";
  endfunction

  function void error(string what);
    env.error(what);
  endfunction

  task bring_up(output bit ok);
    bit [31:0] id;
    bit slverr;
    env.apb.read(ikr_env::RegId, id, slverr);
    ok = !slverr && id == 32'h494B_0100;
    if (!ok) begin
      error($sformatf("ID register reads %08h with PSLVERR %0d, expected 494b0100", id, slverr));
      return;
    end
    env.configure();
    env.wait_link_up(400, ok);
    if (!ok) error("links did not reach L0");
  endtask

  // Flit codec of the model against the independent vectors
  task codec_vectors();
    ikr_codec_vectors check = new();
    if (check.run(vectors) != 0) error("flit codec disagrees with the vector file");
  endtask

  // Both links train to L0, seen through LINK_STATUS and the partner credits
  task link_up();
    bit ok;
    bit [31:0] value;
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) begin
      if (!env.partner[p].link_up()) error($sformatf("partner %0d is not in L0", p));
      env.read_register(env.port_register(p, ikr_env::PortPartnerPosted), value);
      if (value[23:16] != env.knobs[p].own_credit[ClassPosted].header ||
          value[11:0] != env.knobs[p].own_credit[ClassPosted].data)
        error($sformatf(
              "port %0d PARTNER_POSTED %08h, partner offered %0d headers, %0d units",
              p,
              value,
              env.knobs[p].own_credit[ClassPosted].header,
              env.knobs[p].own_credit[ClassPosted].data
              ));
      if (env.partner[p].design_initial[ClassPosted] != ikr_credit_t
'{header: 8'd64, data: 12'd1856}
          || env.partner[p].design_initial[ClassNonPosted] != ikr_credit_t
'{header: 8'd32, data: 12'd32}
          || env.partner[p].design_initial[ClassCpl] != '0)
        error($sformatf(
              "port %0d advertised P %0d/%0d NP %0d/%0d Cpl %0d/%0d, flow control gives 64/1856 32/32 0/0",
              p,
              env.partner[p].design_initial[0].header,
              env.partner[p].design_initial[0].data,
              env.partner[p].design_initial[1].header,
              env.partner[p].design_initial[1].data,
              env.partner[p].design_initial[2].header,
              env.partner[p].design_initial[2].data
              ));
    end
    env.wait_cycles(2000);
    for (int p = 0; p < PortCount; p++)
      if (!env.partner[p].link_up()) error($sformatf("partner %0d left L0 on an idle link", p));
  endtask

  function automatic ikr_bytes_t random_bytes(int unsigned count);
    ikr_bytes_t bytes;
    for (int unsigned i = 0; i < count; i++) bytes.push_back(8'($urandom));
    return bytes;
  endfunction

  // Host posted writes reach the partner exactly once with their data
  task host_posted_write();
    bit ok;
    int unsigned count;
    ikr_axi_transfer transfers[$];
    bit [7:0] expected[bit [AddrWidth-1:0]];
    int unsigned delivered[bit [AddrWidth-1:0]];
    bring_up(ok);
    if (!ok) return;
    if (!$value$plusargs("count=%d", count)) count = 40;

    // Disjoint 1 KB slots, random offset and size inside each
    for (int p = 0; p < PortCount; p++)
      for (int unsigned i = 0; i < count; i++) begin
        bit [AddrWidth-1:0] address;
        int unsigned bytes;
        ikr_bytes_t data;
        bytes = $urandom_range(512, 1);
        address = ikr_env::MmioBase[p] + AddrWidth'(1024 * i) +
            AddrWidth'($urandom_range(1024 - bytes));
        data = random_bytes(bytes);
        foreach (data[k]) expected[address+AddrWidth'(k)] = data[k];
        transfers.push_back(env.host.write(address, data, 8'(p)));
      end
    env.wait_host_idle(200000, ok);
    if (!ok) error($sformatf("%0d host writes without B", env.host.outstanding));
    foreach (transfers[i])
      if (transfers[i].done && transfers[i].resp != AxiRespOkay)
        error($sformatf("write to %016h answered %0d", transfers[i].address, transfers[i].resp));
    env.wait_cycles(4000);

    // Every enabled byte of every received MWr, counted
    for (int p = 0; p < PortCount; p++)
      foreach (env.completer[p].writes[i]) begin
        ikr_tlp tlp = env.completer[p].writes[i];
        for (int k = 0; k < tlp.payload.size(); k++)
        if (ikr_completer::byte_enabled(tlp, k)) begin
          bit [AddrWidth-1:0] address = tlp.address + AddrWidth'(k);
          if (!delivered.exists(address)) delivered[address] = 0;
          delivered[address]++;
          if (!expected.exists(address))
            error($sformatf("port %0d MWr wrote unexpected byte %016h", p, address));
          else if (tlp.payload[k] != expected[address])
            error($sformatf(
                  "port %0d byte %016h is %02h, written %02h",
                  p,
                  address,
                  tlp.payload[k],
                  expected[address]
                  ));
          if (address < ikr_env::MmioBase[p] || address >= ikr_env::MmioBase[p] + ikr_env::MmioSize)
            error($sformatf("byte %016h arrived at port %0d", address, p));
        end
      end
    foreach (expected[address]) begin
      if (!delivered.exists(address)) begin
        error($sformatf("byte %016h never arrived", address));
        break;
      end
      if (delivered[address] != 1)
        error($sformatf("byte %016h arrived %0d times", address, delivered[address]));
    end
    $display("host_posted_write: %0d writes, %0d bytes, %0d MWr received", transfers.size(),
             expected.num(), env.completer[0].writes.size() + env.completer[1].writes.size());
  endtask

  // Partner DMA writes land in the port's AXI memory exactly once
  task dma_write();
    bit ok;
    int unsigned count;
    bit [7:0] expected[PortCount][bit [AddrWidth-1:0]];
    int unsigned written[bit [AddrWidth-1:0]];
    bit [7:0] port_expected[bit [AddrWidth-1:0]];
    bring_up(ok);
    if (!ok) return;
    if (!$value$plusargs("count=%d", count)) count = 40;
    for (int p = 0; p < PortCount; p++)
      for (int unsigned i = 0; i < count; i++) begin
        bit [AddrWidth-1:0] address;
        int unsigned bytes;
        ikr_tlp tlp;
        bytes = $urandom_range(512, 1);
        address = ikr_env::DmaBase + AddrWidth'(4096 * i) +
            AddrWidth'($urandom_range(4096 - bytes));
        tlp = env.requester[p].write(address, bytes, i, 1'($urandom_range(1)), 0);
        for (int k = 0; k < tlp.payload.size(); k++)
        if (ikr_completer::byte_enabled(tlp, k))
          expected[p][tlp.address+AddrWidth'(k)] = tlp.payload[k];
      end
    for (int unsigned i = 0; i < 20000; i++) begin
      if (env.memory[0].writes.size() >= expected[0].num() && env.memory[1].writes.size() >= expected[1].num())
        break;
      @(posedge env.pipe_vif[0].clk);
    end
    env.wait_cycles(500);
    for (int p = 0; p < PortCount; p++) begin
      written.delete();
      foreach (env.memory[p].writes[i]) begin
        bit [AddrWidth-1:0] address = env.memory[p].writes[i].address;
        if (!written.exists(address)) written[address] = 0;
        written[address]++;
        if (!expected[p].exists(address))
          error($sformatf("port %0d AXI wrote unexpected byte %016h", p, address));
        else if (env.memory[p].writes[i].data != expected[p][address])
          error($sformatf(
                "port %0d AXI byte %016h is %02h, partner wrote %02h",
                p,
                address,
                env.memory[p].writes[i].data,
                expected[p][address]
                ));
      end
      port_expected = expected[p];
      foreach (port_expected[address]) begin
        if (!written.exists(address)) begin
          error($sformatf(
                "port %0d byte %016h never written on AXI (%0d of %0d bytes arrived)",
                p,
                address,
                env.memory[p].writes.size(),
                expected[p].num()
                ));
          break;
        end
        if (written[address] != 1)
          error($sformatf("port %0d byte %016h written %0d times", p, address, written[address]));
      end
    end
  endtask

  // Host reads of the partner's memory, completions split at 64 bytes
  task host_read();
    bit ok;
    int unsigned count;
    ikr_axi_transfer transfers[$];
    int ports[$];
    bring_up(ok);
    if (!ok) return;
    if (!$value$plusargs("count=%d", count)) count = 24;
    for (int p = 0; p < PortCount; p++) env.completer[p].latency_max = 1600;
    for (int unsigned i = 0; i < count; i++)
      for (int p = 0; p < PortCount; p++) begin
        bit [AddrWidth-1:0] address;
        int unsigned bytes;
        bytes = $urandom_range(1024, 1);
        address = ikr_env::MmioBase[p] + AddrWidth'(8192 * i) +
            AddrWidth'($urandom_range(4096 - bytes));
        transfers.push_back(env.host.read(address, bytes, 8'(16 * p + i % 4)));
        ports.push_back(p);
      end
    env.wait_host_idle(400000, ok);
    if (!ok) error($sformatf("%0d host reads without R", env.host.outstanding));
    foreach (transfers[i]) begin
      ikr_axi_transfer transfer = transfers[i];
      if (!transfer.done) continue;
      if (transfer.resp != AxiRespOkay) begin
        error($sformatf("read of %016h answered %0d", transfer.address, transfer.resp));
        continue;
      end
      if (transfer.data.size() != transfer.bytes)
        error($sformatf(
              "read of %016h returned %0d of %0d bytes",
              transfer.address,
              transfer.data.size(),
              transfer.bytes
              ));
      foreach (transfer.data[k]) begin
        bit [7:0] want = env.completer[ports[i]].read_byte(transfer.address + AddrWidth'(k));
        if (transfer.data[k] != want) begin
          error($sformatf(
                "read of %016h byte %0d is %02h, memory holds %02h",
                transfer.address,
                k,
                transfer.data[k],
                want
                ));
          break;
        end
      end
    end
  endtask

  typedef enum int {
    LoopClean,
    LoopStaticFaults,
    LoopDegradeRepair,
    LoopMarkedLane,
    LoopLongTest
  } ikr_loop_lanes_e;

  // Two model partners back to back over noisy channels, no design. A width below x8 comes from
  // the cap of side 0 or from lanes that fail, and both sides must end at the width expected.
  task model_loopback(int unsigned max_width = 8, ikr_loop_lanes_e lanes = LoopClean);
    ikr_partner_knobs knobs[2];
    ikr_channel channel[2];
    ikr_completer completer[2];
    ikr_requester requester[2];
    ikr_link_partner partner[2];
    int unsigned count;
    longint unsigned now;
    bit clean;
    ikr_lane_cycle_t sent[2];
    ikr_lane_view_t view;
    int unsigned expected_width;
    int unsigned expected_group;
    int unsigned step;
    longint unsigned step_cycle;
    if (!$value$plusargs("count=%d", count)) count = 200;
    clean = $test$plusargs("clean") || lanes inside {LoopMarkedLane, LoopLongTest};
    for (int side = 0; side < 2; side++) begin
      knobs[side] = new();
      knobs[side].selective = env.cfg.selective_replay;
      knobs[side].own_credit[ClassPosted] = '{header: 8'd64, data: 12'h700};
      knobs[side].own_credit[ClassNonPosted] = '{header: 8'd32, data: 12'h010};
      knobs[side].max_width = side == 0 ? max_width : 8;
      channel[side] = new($sformatf("loop%0d", side));
      channel[side].fec_enable = env.cfg.fec_enable;
      if (!clean) channel[side].set_noisy();
      void'($value$plusargs("latency=%d", channel[side].latency_flits));
      completer[side] = new($sformatf("loop_completer%0d", side), knobs[side]);
      requester[side] = new($sformatf("loop_requester%0d", side));
    end
    for (int side = 0; side < 2; side++) begin
      partner[side] = new(
          $sformatf(
              "loop%0d", side
          ),
          side,
          knobs[side],
          channel[1-side],
          completer[side],
          requester[side]
      );
      partner[side].fec_enable = env.cfg.fec_enable;
      partner[side].set_tx_channel(channel[side]);
    end
    for (int side = 0; side < 2; side++) partner[side].design_activity(1);

    // Side 1 never receives lane 5 and side 0 gets noise on lane 1, which leaves x2 on lanes 2 and 3
    expected_width = max_width;
    expected_group = 0;
    if (lanes == LoopStaticFaults) begin
      channel[0].set_lane_fault(5, LaneIdle, 0);
      channel[1].set_lane_fault(1, LaneGarbage, 0);
      expected_width = 2;
      expected_group = 1;
    end

    // Lane 3 corrects a symbol in about every other flit, far above the limit of side 1
    if (lanes == LoopMarkedLane && !env.cfg.fec_enable)
      error("the marked lane needs the FEC of the default build");
    if (lanes == LoopMarkedLane) begin
      knobs[1].lane_error_limit = 20;
      knobs[1].lane_error_window_cycles = 4000;
      expected_width = 4;
      expected_group = 1;
    end
    // The side that starts the repair counts the unused lanes good a round trip before the active
    // ones, so the stable time must outlast the round trip or it freezes the unused lanes alone
    // Once traffic flows, bursts on lane 2 fail a flit now and then. The first failure starts a
    // recovery of side 1 whose lane test is long, and a burst in it leaves lane 2 out.
    if (lanes == LoopLongTest) begin
      knobs[1].recovery_run = 1;
      knobs[1].run_recovery_limit = 1;
      expected_width = 4;
      expected_group = 1;
    end
    if (lanes == LoopDegradeRepair)
      for (int side = 0; side < 2; side++) begin
        knobs[side].repair_time_cycles = 3000;
        knobs[side].stable_blocks = 48;
      end

    // Writes both ways, reads from side 0
    for (int unsigned i = 0; i < count; i++)
      for (int side = 0; side < 2; side++) begin
        int unsigned bytes = $urandom_range(512, 1);
        bit [AddrWidth-1:0] address = 64'h1000_0000 + AddrWidth'(4096 * i) + AddrWidth'($urandom_range(
            4096 - bytes
        ));
        if (side == 0 && i % 2 == 1) void'(requester[side].read(address, bytes, i));
        else void'(requester[side].write(address, bytes, i));
      end

    for (now = 1; now < 400000; now++) begin
      @(posedge env.pipe_vif[0].clk);
      loop_lane_step(lanes, partner, channel, now, step, step_cycle);
      for (int side = 0; side < 2; side++) sent[side] = partner[side].transmit_cycle(now, 0);
      for (int side = 0; side < 2; side++) begin
        view = channel[side].carry(sent[side], 1);
        partner[1-side].receive_cycle(view, now);
        partner[1-side].receive_due(now);
      end
      if (now > 1000 && partner[0].link_up() && partner[1].link_up() && step >= 4 && partner[0].idle() &&
          partner[1].idle() && requester[0].reads_outstanding() == 0 &&
          completer[0].pending.size() == 0 && completer[1].pending.size() == 0)
        break;
    end

    if (lanes == LoopDegradeRepair)
      for (int side = 0; side < 2; side++)
        if (partner[side].lanes.width_changes != 2)
          error($sformatf(
                "side %0d changed width %0d times, 2 expected",
                side,
                partner[side].lanes.width_changes
                ));
    if (lanes == LoopLongTest)
      for (int side = 0; side < 2; side++)
        if (partner[side].lanes.long_tests == 0)
          error($sformatf("side %0d ran no long lane test", side));
    if (lanes == LoopMarkedLane && partner[1].lanes.bad_lanes != 8'h08)
      error($sformatf("side 1 marked lanes %02h bad, lane 3 expected", partner[1].lanes.bad_lanes));
    for (int side = 0; side < 2; side++)
      if (partner[side].width() != expected_width || partner[side].group() != expected_group)
        error($sformatf(
              "side %0d ended at x%0d group %0d, x%0d group %0d expected",
              side,
              partner[side].width(),
              partner[side].group(),
              expected_width,
              expected_group
              ));

    // Writes arrive once and in order, reads return memory
    for (int side = 0; side < 2; side++) begin
      ikr_tlp sent[$] = requester[side].writes;
      ikr_tlp got [$] = completer[1-side].writes;
      if (got.size() != sent.size())
        error($sformatf("side %0d sent %0d writes, %0d arrived", side, sent.size(), got.size()));
      foreach (sent[i]) begin
        if (i >= got.size()) break;
        if (got[i].address != sent[i].address || got[i].payload != sent[i].payload) begin
          error($sformatf(
                "side %0d write %0d arrived as %s, sent %s",
                side,
                i,
                got[i].describe(),
                sent[i].describe()
                ));
          break;
        end
      end
    end
    foreach (requester[0].finished[i]) begin
      ikr_tlp request = requester[0].finished[i].request;
      int unsigned first;
      int unsigned bytes;
      ikr_completer::read_span(request, first, bytes);
      if (requester[0].finished[i].failed) continue;
      foreach (requester[0].finished[i].data[k])
      if (requester[0].finished[i].data[k] != completer[1].read_byte(
              request.address + AddrWidth'(first + k)
          )) begin
        error($sformatf("read %s byte %0d differs", request.describe(), k));
        break;
      end
    end
    if (requester[0].finished.size() != count / 2)
      error($sformatf("%0d of %0d reads finished", requester[0].finished.size(), count / 2));
    for (int side = 0; side < 2; side++)
      $display(
          "loop%0d: %0d cycles, state %s, %0d payload flits sent, %0d resent, %0d received, %0d uncorrectable, %0d corrected, NAKs %0d sent, %0d received, recovery %0d, x%0d after %0d lane tests",
          side,
          now,
          partner[side].state.name(),
          partner[side].payload_flits_sent,
          partner[side].resent_flits,
          partner[side].payload_flits_received,
          partner[side].uncorrectable_flits,
          partner[side].corrected_flits,
          partner[side].naks_sent,
          partner[side].naks_received,
          partner[side].recovery_entries,
          partner[side].width(),
          partner[side].lanes.lane_tests
      );
  endtask

  // Faults of the loopback once traffic flows: a lane that fails and heals, or a noisy lane
  function void loop_lane_step(ikr_loop_lanes_e lanes, ikr_link_partner partner[2],
                               ikr_channel channel[2], longint unsigned now, ref int unsigned step,
                               ref longint unsigned step_cycle);
    bit flowing = partner[0].link_up() && partner[1].link_up() &&
        partner[1].payload_flits_received > 40;
    case (lanes)
      LoopDegradeRepair:
      case (step)
        0:
        if (flowing) begin
          channel[1].set_lane_fault(6, LaneIdle, 0);
          step = 1;
        end
        1:
        if (partner[0].link_up() && partner[0].width() == 4) begin
          step_cycle = now;
          step = 2;
        end
        2:
        if (now - step_cycle > 500) begin
          channel[1].heal_lane(6);
          step = 3;
        end
        3:
        if (partner[0].width() == 8 && partner[1].width() == 8 && partner[0].link_up() &&
            partner[1].link_up())
          step = 4;
        default: ;
      endcase
      LoopMarkedLane:
      if (step == 0 && flowing) begin
        channel[0].set_lane_fault(3, LaneNoisy, 2000);
        step = 3;
      end else if (step == 3 && partner[1].lanes.bad_lanes != 0 && partner[1].link_up()) step = 4;
      LoopLongTest:
      if (step == 0 && flowing) begin
        channel[0].set_lane_bursts(2, 20, 8);
        step = 3;
      end else if (step == 3 && partner[1].lanes.long_tests != 0 && partner[0].link_up() &&
                   partner[1].link_up())
        step = 4;
      default: step = 4;
    endcase
  endfunction

  // Error status of a port per the error chapter; returns the status word
  task read_errors(int p, output bit [31:0] status, output bit contained,
                   output bit [31:0] header0);
    bit [31:0] link;
    env.read_register(env.port_register(p, ikr_env::PortErrorStatus), status);
    env.read_register(env.port_register(p, ikr_env::PortLinkStatus), link);
    env.read_register(env.port_register(p, 16'h070), header0);
    contained = link[5];
  endtask

  // One misbehaviour knob of the port 0 partner, seen in ERROR_STATUS; port 1 stays clean
  task knob(string which);
    bit ok;
    int error_bit;
    bit expect_contained;
    bit [31:0] status;
    bit contained;
    bit [31:0] header0;
    ikr_axi_transfer transfer;
    ikr_bytes_t data;
    bring_up(ok);
    if (!ok) return;
    expect_contained = 0;
    unique case (which)
      "malformed": begin
        error_bit = ErrMalformed;
        expect_contained = 1;
        env.knobs[0].malformed_rate = 10000;
        void'(env.requester[0].write(ikr_env::DmaBase, 64, 0));
      end
      "unexpected_cpl": begin
        error_bit = ErrUnexpectedCpl;
        env.knobs[0].unexpected_cpl_rate = 10000;
        transfer = env.host.read(ikr_env::MmioBase[0], 256, 8'd0);
      end
      "duplicate_cpl": begin
        error_bit = ErrUnexpectedCpl;
        env.knobs[0].duplicate_cpl_rate = 10000;
        transfer = env.host.read(ikr_env::MmioBase[0], 256, 8'd0);
      end
      "wrong_length": begin
        error_bit = ErrCplLength;
        env.knobs[0].wrong_length_cpl_rate = 10000;
        transfer = env.host.read(ikr_env::MmioBase[0], 256, 8'd0);
      end
      "credit_overflow": begin
        error_bit = ErrCreditOverflow;
        expect_contained = 1;
        env.knobs[0].ignore_credits = 1;
        env.memory[0].ready_rate = 0;
        for (int i = 0; i < 80; i++)
        void'(env.requester[0].write(ikr_env::DmaBase + 64'(64 * i), 64, i));
      end
      "cpl_timeout": begin
        error_bit = ErrCplTimeout;
        env.knobs[0].withhold_completions = 1;
        env.write_register(env.port_register(0, 16'h00C), 32'd50);
        transfer = env.host.read(ikr_env::MmioBase[0], 64, 8'd0);
      end
      "cpl_flood": begin
        error_bit = ErrCplFlood;
        expect_contained = 1;
        env.knobs[0].flood_requester_id = ikr_env::RequesterId[0];
        env.knobs[0].flood_completions = 200;
      end
      "frozen_acks": begin
        error_bit = ErrCreditStarvation;
        expect_contained = 1;
        env.knobs[0].freeze_acks = 1;
        for (int i = 0; i < 200; i++) begin
          data = random_bytes(512);
          void'(env.host.write(ikr_env::MmioBase[0] + 64'(512 * i), data, 8'd1));
        end
      end
      "withheld_credits": begin
        error_bit = ErrCreditStarvation;
        expect_contained = 1;
        env.knobs[0].withhold_credits = 1;
        for (int i = 0; i < 100; i++) begin
          data = random_bytes(64);
          void'(env.host.write(ikr_env::MmioBase[0] + 64'(64 * i), data, 8'd1));
        end
      end
      "link_down": begin
        error_bit = ErrSurpriseDown;
        expect_contained = 1;
        env.phy[0].link_down = 1;
      end
      default: begin
        error({"unknown knob ", which});
        return;
      end
    endcase

    // Completion timeout is 50 us, starvation 10 us; AXI resumes for the credit overflow
    env.wait_cycles(3000);
    env.memory[0].ready_rate = 800;
    env.wait_cycles(which == "cpl_timeout" ? 21000 : 5000);
    read_errors(0, status, contained, header0);
    if (!status[error_bit])
      error($sformatf(
            "knob %s: port 0 ERROR_STATUS %04h lacks bit %0d", which, status[15:0], error_bit));
    if (contained != expect_contained)
      error($sformatf(
            "knob %s: port 0 CONTAINED %0d, expected %0d", which, contained, expect_contained));
    $display(
        "knob %s: partner sent P headers %0d against the design limit %0d, %0d AXI bytes written",
        which, env.partner[0].header_consumed[ClassPosted],
        env.partner[0].design_header_limit[ClassPosted], env.memory[0].writes.size());
    if (which == "malformed" && header0[31:24] != 8'h7F)
      error($sformatf(
            "knob malformed: HEADER_LOG0 %08h, the failing TLP began with type 7f", header0));
    if (transfer != null) begin
      bit [1:0] want;
      want = which inside {"wrong_length", "cpl_timeout"} ? AxiRespSlverr : AxiRespOkay;
      if (!transfer.done) error($sformatf("knob %s: host read has no response", which));
      else if (transfer.resp != want)
        error($sformatf("knob %s: host read answered %0d, expected %0d", which, transfer.resp, want
              ));
    end
    read_errors(1, status, contained, header0);
    if (status[15:0] != 0 || contained)
      error($sformatf(
            "knob %s: port 1 ERROR_STATUS %04h, CONTAINED %0d", which, status[15:0], contained));
  endtask

  // MSIs after DMA writes: each arrives once, and its AW follows the B of every earlier write
  task msi();
    bit ok;
    int unsigned rounds;
    int unsigned msi_count[PortCount];
    bring_up(ok);
    if (!ok) return;
    if (!$value$plusargs("count=%d", rounds)) rounds = 12;
    for (int p = 0; p < PortCount; p++) begin
      env.memory[p].latency_max = 60;
      for (int unsigned r = 0; r < rounds; r++) begin
        for (int unsigned w = 0; w < $urandom_range(4, 1); w++) begin
          int unsigned bytes = $urandom_range(256, 4);
          void'(env.requester[p].write(
              ikr_env::DmaBase + AddrWidth'(4096 * (r * 4 + w)), bytes, w
          ));
        end
        void'(env.requester[p].msi(r, r));
      end
    end
    env.wait_cycles(20000);
    for (int p = 0; p < PortCount; p++) begin
      foreach (env.memory[p].bursts[i]) begin
        if (env.memory[p].bursts[i].address != ikr_env::MsiBase) continue;
        msi_count[p]++;
        for (int j = 0; j < i; j++)
        if (env.memory[p].bursts[j].b_cycle == 0 || env.memory[p].bursts[j].b_cycle >= env.memory[p].bursts[i].aw_cycle)
          error($sformatf(
                "port %0d MSI AW at cycle %0d before the B of write %016h (B at %0d)",
                p,
                env.memory[p].bursts[i].aw_cycle,
                env.memory[p].bursts[j].address,
                env.memory[p].bursts[j].b_cycle
                ));
      end
      if (msi_count[p] != rounds)
        error($sformatf("port %0d: %0d of %0d MSIs arrived", p, msi_count[p], rounds));
    end
  endtask

  // Configuration writes and reads through the configuration window, one DW each
  task host_config();
    bit ok;
    int unsigned count;
    ikr_axi_transfer writes[$];
    ikr_axi_transfer reads[$];
    bit [27:0] offsets[$];
    bit [31:0] values[$];
    int ports[$];
    bring_up(ok);
    if (!ok) return;
    if (!$value$plusargs("count=%d", count)) count = 8;
    for (int p = 0; p < PortCount; p++)
      for (int unsigned i = 0; i < count; i++) begin
        bit [27:0] offset;
        bit [31:0] value;
        bit [AddrWidth-1:0] address;
        ikr_bytes_t data;
        ikr_axi_transfer transfer;
        offset  = {8'd1, 5'(i), 3'(i % 8), 10'($urandom_range(1023)), 2'b00};
        value   = $urandom;
        address = ikr_env::ConfigBase | (AddrWidth'(p) << 28) | AddrWidth'(offset);
        for (int k = 0; k < 4; k++) data.push_back(value[8*k+:8]);
        transfer = env.host.write(address, data, 8'(32 + p));
        transfer.size = 3'd2;
        writes.push_back(transfer);
        offsets.push_back(offset);
        values.push_back(value);
        ports.push_back(p);
      end
    // AXI keeps no order between AW and AR, so the reads follow the last B
    env.wait_host_idle(100000, ok);
    foreach (offsets[i]) begin
      ikr_axi_transfer transfer;
      transfer = env.host.read(
          ikr_env::ConfigBase | (AddrWidth'(ports[i]) << 28) | AddrWidth'(offsets[i]),
          4,
          8'(32 + ports[i])
      );
      transfer.size = 3'd2;
      reads.push_back(transfer);
    end
    env.wait_host_idle(100000, ok);
    if (!ok)
      error($sformatf("%0d configuration accesses without a response", env.host.outstanding));
    foreach (writes[i]) begin
      bit [31:0] seen;
      if (!writes[i].done || !reads[i].done) continue;
      if (writes[i].resp != AxiRespOkay)
        error($sformatf("CfgWr %07h answered %0d", offsets[i], writes[i].resp));
      if (reads[i].resp != AxiRespOkay)
        error($sformatf("CfgRd %07h answered %0d", offsets[i], reads[i].resp));
      for (int k = 0; k < 4 && k < reads[i].data.size(); k++) seen[8*k+:8] = reads[i].data[k];
      if (seen != values[i])
        error($sformatf(
              "port %0d CfgRd %07h returned %08h after a write of %08h",
              ports[i],
              offsets[i],
              seen,
              values[i]
              ));
    end

    // Each CfgWr and CfgRd reached the partner once, with the port's requester ID
    for (int p = 0; p < PortCount; p++) begin
      int unsigned cfg_writes;
      int unsigned cfg_reads;
      foreach (env.completer[p].requests[i]) begin
        ikr_tlp tlp = env.completer[p].requests[i];
        if (tlp.requester_id != ikr_env::RequesterId[p])
          error($sformatf(
                "port %0d %s carries requester ID %04h", p, tlp.describe(), tlp.requester_id));
        if (tlp.kind == KindCfgWrite) cfg_writes++;
        if (tlp.kind == KindCfgRead) cfg_reads++;
      end
      if (cfg_writes != count || cfg_reads != count)
        error($sformatf(
              "port %0d partner saw %0d CfgWr and %0d CfgRd, host sent %0d of each",
              p,
              cfg_writes,
              cfg_reads,
              count
              ));
    end
  endtask

  // Partner DMA reads return the AXI memory, completions consistent and from the port's ID
  task dma_read();
    bit ok;
    int unsigned count;
    ikr_tlp requests[PortCount][$];
    bring_up(ok);
    if (!ok) return;
    if (!$value$plusargs("count=%d", count)) count = 40;
    for (int p = 0; p < PortCount; p++)
      for (int unsigned i = 0; i < count; i++) begin
        bit [AddrWidth-1:0] address;
        int unsigned bytes;
        bytes = $urandom_range(512, 1);
        address = ikr_env::DmaBase + AddrWidth'(4096 * i) +
            AddrWidth'($urandom_range(4096 - bytes));
        requests[p].push_back(env.requester[p].read(address, bytes, i, 1'($urandom_range(1)), 0));
      end
    for (int unsigned i = 0; i < 40000; i++) begin
      if (env.requester[0].reads_outstanding() == 0 && env.requester[1].reads_outstanding() == 0)
        break;
      @(posedge env.pipe_vif[0].clk);
    end
    for (int p = 0; p < PortCount; p++) begin
      if (env.requester[p].reads_outstanding() != 0)
        error($sformatf(
              "port %0d: %0d DMA reads without completion", p, env.requester[p].reads_outstanding()
              ));
      foreach (env.requester[p].finished[i]) begin
        ikr_tlp request = env.requester[p].finished[i].request;
        int unsigned first;
        int unsigned bytes;
        ikr_completer::read_span(request, first, bytes);
        if (env.requester[p].finished[i].failed) continue;
        foreach (env.requester[p].finished[i].data[k])
        if (env.requester[p].finished[i].data[k] != env.memory[p].read_byte(
                request.address + AddrWidth'(first + k)
            )) begin
          error($sformatf(
                "port %0d DMA read %s byte %0d is %02h, memory holds %02h",
                p,
                request.describe(),
                k,
                env.requester[p].finished[i].data[k],
                env.memory[p].read_byte(
                    request.address + AddrWidth'(first + k)
                )
                ));
          break;
        end
      end
      if (env.requester[p].finished.size() != count)
        error($sformatf(
              "port %0d: %0d of %0d DMA reads finished", p, env.requester[p].finished.size(), count
              ));
    end
  endtask

  task run(string name);
    // A name ending in _far puts the link at the round-trip budget of 1 us, 100 flits, 50 each way
    if (name.len() > 4 && name.substr(name.len() - 4, name.len() - 1) == "_far") begin
      for (int p = 0; p < PortCount; p++) begin
        env.downstream[p].latency_flits = 50;
        env.upstream[p].latency_flits   = 50;
      end
      name = name.substr(0, name.len() - 5);
    end

    // A name ending in _noisy runs the same test over noisy channels with receive gaps
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_noisy") begin
      for (int p = 0; p < PortCount; p++) begin
        env.downstream[p].set_noisy();
        env.upstream[p].set_noisy();
        env.phy[p].gap_rate = 100;
      end
      name = name.substr(0, name.len() - 7);
    end

    case (name)
      "codec_vectors": codec_vectors();
      "link_up": link_up();
      "host_posted_write": host_posted_write();
      "dma_write": dma_write();
      "host_read": host_read();
      "model_loopback": model_loopback();
      "model_loopback_x4": model_loopback(4);
      "model_loopback_x2": model_loopback(2);
      "model_loopback_lanes": model_loopback(8, LoopStaticFaults);
      "model_loopback_degrade": model_loopback(8, LoopDegradeRepair);
      "model_loopback_marked": model_loopback(8, LoopMarkedLane);
      "model_loopback_long": model_loopback(8, LoopLongTest);
      "host_config": host_config();
      "dma_read": dma_read();
      "msi": msi();
      default:
      if (name.len() > 5 && name.substr(0, 4) == "knob_") knob(name.substr(5, name.len() - 1));
      else error({"unknown test ", name});
    endcase
  endtask
endclass
