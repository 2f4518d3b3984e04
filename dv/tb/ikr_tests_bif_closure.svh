// Use case 3 per link, sibling bounds and the long use case 1 run on bifurcated ports

// Port numbers are ints used as indices, and flit snapshots are read only in part.
// verilator lint_off UNUSEDSIGNAL

// Tags of one link as its partner sees them. The partner model numbers both links of a port
// alike, so each link gets an observer of its own and only the link's completions count.
class ikr_link_tag_observer extends ikr_tag_observer;
  bit [IdWidth-1:0] design_id;
  ikr_channel upstream;

  function new(ikr_env env, bit [IdWidth-1:0] design_id, ikr_channel upstream);
    super.new(env);
    this.design_id = design_id;
    this.upstream  = upstream;
  endfunction

  function void tlp_sent(int unsigned port, ikr_tlp tlp);
    if (next != null) next.tlp_sent(port, tlp);
    if (!(tlp.kind inside {KindCpl, KindCplData}) || tlp.requester_id != design_id) return;
    cpl_count[port]++;
    cpl_bytes[port] += tlp.wire_bytes();
    if (held[port][tlp.tag] && final_completion(tlp)) begin
      arrival[port].push_back(env.host.cycle + FlitBeats * upstream.latency_flits);
      arriving_tag[port].push_back(tlp.tag);
    end
  endfunction
endclass

class ikr_tests_bif_closure extends ikr_tests_bifurcation;
  localparam int unsigned LinkTags = 128;
  localparam int unsigned LinkRawBytes = BeatBytes / 2;
  localparam int unsigned LinkFlitBeats = 2 * FlitBeats;
  localparam int unsigned LinkStallReads = 16;
  localparam int unsigned LinkHostWriteWindow = 48;
  localparam int unsigned LinkDmaWriteWindow = 96;
  localparam int unsigned ResetHoldCycles = 1000;
  localparam int unsigned ShortFlitGoal = 1500;
  localparam int Idle = 0;
  localparam int Loaded = 1;

  // Tag state of port 0's links
  ikr_link_tag_observer link_tags[LinkCount];
  ikr_host_request link_bursts[LinkCount][$];
  int unsigned link_page[LinkCount];
  longint unsigned link_mrd_base[LinkCount];
  int unsigned link_peak[LinkCount];
  longint unsigned link_waiting[LinkCount];
  bit link_stalled[LinkCount];
  bit link_stall_broken[LinkCount];
  bit tags_measuring;
  longint unsigned tags_window;

  // Write latency samples, idle and loaded
  int unsigned sample_index;
  int unsigned samples[2][LinkCount];
  int unsigned worst_tx[2][LinkCount];
  int unsigned worst_rx[2][LinkCount];

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // ---------------------------------------------------------------------------
  // Tags of port 0's links
  // ---------------------------------------------------------------------------
  task watch_link_tags();
    string random_state = process::self().get_randstate();
    for (int link = 0; link < LinkCount; link++) begin
      ikr_link_partner partner = env.link_partner(link);
      link_tags[link] = new(env, ikr_env::link_requester_id(link), env.link_upstream(link));
      link_tags[link].next = partner.observer;
      partner.observer = link_tags[link];
    end
    fork
      link_stall_monitor();
      link_write_monitor();
    join_none
    process::self().set_randstate(random_state);
  endtask

  // 16 reads of 16 beats per link take the link's host reads and R beats. Each starts 4 bytes
  // short of a 128-byte boundary, so it needs nine MRd: 144 MRd for 128 tags.
  function void issue_link_bursts();
    for (int link = 0; link < LinkCount; link++) begin
      link_bursts[link].delete();
      link_mrd_base[link] = link_tags[link].mrd_count[0];
    end
    for (int unsigned r = 0; r < LinkStallReads; r++)
    for (int link = 0; link < LinkCount; link++) begin
      bit [AddrWidth-1:0] address = mmio_region(
          link, ReadRegion
      ) + AddrWidth'(PageBytes * link_page[link]) + AddrWidth'(StallReadOffset);
      link_page[link] = (link_page[link] + 1) % RegionPages;
      link_bursts[link].push_back(link_sb(link).host_read(0, address, StallReadBytes, link_id(link)
                                  ));
    end
  endfunction

  function bit link_burst_done(int link);
    foreach (link_bursts[link][i]) if (!link_bursts[link][i].transfer.done) return 1'b0;
    return 1'b1;
  endfunction

  task wait_link_bursts(int unsigned max_cycles);
    for (int unsigned i = 0; i < max_cycles; i++) begin
      if (link_burst_done(0) && link_burst_done(1)) return;
      @(posedge env.pipe_vif[0].clk);
    end
    error($sformatf("link read bursts not answered within %0d cycles", max_cycles));
  endtask

  function int unsigned link_mrd_owed(int link);
    longint unsigned expected = 0;
    foreach (link_bursts[link][i])
    if (link_bursts[link][i].transfer.issued != 0) expected += link_bursts[link][i].expected.size();
    return int'(expected - (link_tags[link].mrd_count[0] - link_mrd_base[link]));
  endfunction

  // The x8 core keeps its 256 tags while bifurcated, and a link's 16 host reads make at most 144
  // MRd, so only link B can run out of tags. The state sampled is 128 tags in use on each link,
  // and on link B also an MRd waiting for a tag.
  static function int unsigned tag_capacity(int link);
    return link == LinkA ? TagCount : LinkTags;
  endfunction

  task link_stall_monitor();
    forever begin
      @(posedge env.pipe_vif[0].clk);
      if (tags_measuring) tags_window++;
      for (int link = 0; link < LinkCount; link++) begin
        int unsigned in_use;
        bit waiting;
        link_tags[link].settle(0);
        in_use = link_tags[link].held_tag[0].size();
        if (in_use > tag_capacity(link))
          error($sformatf("link %0d holds %0d requests past their completions", link, in_use));
        if (in_use > link_peak[link]) link_peak[link] = in_use;
        waiting = in_use == tag_capacity(link) && link_mrd_owed(link) != 0;
        if (tags_measuring && waiting) link_waiting[link]++;
        link_stalled[link] = in_use >= LinkTags && (link == LinkA || waiting);
        if (!link_stalled[link]) link_stall_broken[link] = 1;
      end
    end
  endtask

  function void check_link_stall(string label, int link);
    real waiting = 100.0 * real'(link_waiting[link]) / real'(tags_window);
    $display("MEASURE tags_in_use_%s %0d tags %0d", label, link_peak[link], LinkTags);
    $display("link %0d: reads waited for a tag with all %0d in use in %.1f%% of the window", link,
             tag_capacity(link), waiting);
    if (link_peak[link] < LinkTags)
      error($sformatf(
            "link %0d had at most %0d tags in use, expected %0d", link, link_peak[link], LinkTags));
    if (link == LinkB && link_waiting[link] == 0)
      error($sformatf("link %0d had no cycle with every tag in use and a read waiting", link));
  endfunction

  // ---------------------------------------------------------------------------
  // Write monitor of port 0's links at x4
  // ---------------------------------------------------------------------------
  // Flits rebuilt from each link's own four lanes. Flit byte i travels on the link's lane i mod 4.
  task link_write_monitor();
    ikr_flit_t flit[2][LinkCount];
    int beat[2][LinkCount];
    longint unsigned first_beat[2][LinkCount];
    ikr_bytes_t stream[2][LinkCount];
    int unsigned need[2][LinkCount];
    longint unsigned tlp_first[2][LinkCount];
    bit [SeqWidth-1:0] next_sequence[2][LinkCount];
    bit sequence_known[2][LinkCount];
    for (int d = 0; d < 2; d++)
      for (int link = 0; link < LinkCount; link++) begin
        beat[d][link] = -1;
        need[d][link] = 0;
        sequence_known[d][link] = 0;
      end
    forever begin
      @(posedge env.pipe_vif[0].clk);
      flit_stamp++;
      if (env.host.vif.req.aw_valid && env.host.vif.resp.aw_ready) begin
        bit [AddrWidth-1:0] key = env.host.vif.req.aw.addr & ~AddrWidth'(63);
        if (!host_accept.exists(key)) host_accept[key] = flit_stamp;
      end
      for (int link = 0; link < LinkCount; link++) begin
        ikr_link_pipe_tx_t tx = env.pipe_vif[0].link_tx[link];
        ikr_link_pipe_rx_t rx = env.pipe_vif[0].link_rx[link];
        bit valid[2];
        bit start[2];
        bit [BeatWidth-1:0] data[2];
        valid[0] = tx.data_valid === 1'b1 && tx.elec_idle !== 1'b1;
        start[0] = tx.start_flit === 1'b1;
        data[0]  = tx.data;
        valid[1] = rx.data_valid === 1'b1;
        start[1] = rx.start_flit === 1'b1;
        data[1]  = rx.data;
        for (int d = 0; d < 2; d++) begin
          if (!valid[d]) continue;
          if (start[d]) begin
            beat[d][link] = 0;
            first_beat[d][link] = flit_stamp;
          end
          if (beat[d][link] < 0) continue;
          for (int lane = 0; lane < GroupLanes; lane++)
          for (int j = 0; j < LaneBytes; j++)
          flit[d][link][GroupLanes*(LaneBytes*beat[d][link]+j)+lane] =
              data[d][LaneWidth*lane+8*j+:8];
          beat[d][link]++;
          if (beat[d][link] == LinkFlitBeats) begin
            ikr_link_control_t control = ikr_flit_codec::get_control(flit[d][link]);
            beat[d][link] = -1;
            if (control.flit_type != FlitPayload) continue;
            if (sequence_known[d][link] && control.sequence_number != next_sequence[d][link])
              continue;
            next_sequence[d][link]  = control.sequence_number + 1'b1;
            sequence_known[d][link] = 1;

            // Both links of port 0 share the address maps, whose link windows never overlap
            delineate(d, 0, flit[d][link], first_beat[d][link], flit_stamp, stream[d][link],
                      need[d][link], tlp_first[d][link]);
          end
        end
      end
      if (env.memory[0].vif.req.aw_valid) begin
        bit [AddrWidth-1:0] key = env.memory[0].vif.req.aw.addr & ~AddrWidth'(63);
        if (!dma_issue[0].exists(key)) dma_issue[0][key] = flit_stamp;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Use case 3 on both links of port 0
  // ---------------------------------------------------------------------------
  // Round trip in x8 flit times of four cycles, split between the directions of each link
  function void set_link_round_trip(int unsigned round_trip);
    for (int link = 0; link < LinkCount; link++) begin
      ikr_channel down = env.link_downstream(link);
      ikr_channel up = env.link_upstream(link);
      down.latency_flits = round_trip / 2;
      up.latency_flits   = round_trip - round_trip / 2;
    end
  endfunction

  function void check_link_share(string figure, longint unsigned bytes, int unsigned target);
    real share = 100.0 * real'(bytes) / real'(LinkRawBytes * StallMeasureCycles);
    $display("MEASURE %s %.1f percent %0d", figure, share, target);
    if (share < real'(target))
      error($sformatf("%s is %.1f%% of the x4 rate, target %0d%%", figure, share, target));
  endfunction

  function void link_writes_only();
    posted_writes_only();
    for (int t = 0; t < LinkTargetCount; t++) begin
      load[t] = LoadOff;
      win_write[t] = 0;
      win_read[t] = 0;
      win_dma_write[t] = 0;
      win_dma_read[t] = 0;
    end
  endfunction

  // 512-byte posted writes both ways on both links of port 0 at once. The window opens with 128
  // tags in use on each link. The MRd leave at about one per MWr while host writes run, too slowly
  // to fill the tags within the partner's latency, so host writes pause for the fill.
  task bif_uc3_stalled_reads(int unsigned round_trip);
    bit ok;
    string name = $sformatf("bif_uc3_stalled_reads_rt%0d", round_trip);
    longint unsigned tx_start[LinkCount];
    longint unsigned rx_start[LinkCount];
    int unsigned waited;

    // 32 NP headers a 400-cycle round trip hold back the MRd, so the partners advertise the most
    // the field holds
    set_link_round_trip(round_trip);
    if (round_trip > 8)
      for (int link = 0; link < LinkCount; link++) begin
        ikr_partner_knobs knobs = env.link_knobs(link);
        ikr_link_partner  partner = env.link_partner(link);
        knobs.own_credit[ClassNonPosted].header  = 8'd255;
        partner.own_header_limit[ClassNonPosted] = 8'd255;
      end
    bif_start(ok, ModeBifurcated, ModeX8, BoardTwoX4, BoardX8, ControlSmallReads);
    if (!ok) return;
    backpressure(1000, 1000, 8);
    link_writes_only();
    for (int link = 0; link < LinkCount; link++) begin
      load[link] = LoadSteady;
      win_write[link] = LinkHostWriteWindow;
      win_dma_write[link] = LinkDmaWriteWindow;
      set_latency(link, 0, PartnerLatencyMax);
    end
    watch_link_tags();
    start_links();
    env.wait_cycles(StallWarmupCycles);

    // Tag fill with host writes paused
    for (int link = 0; link < LinkCount; link++) win_write[link] = 0;
    waited = 0;
    while (link_host_pending(
        0, 1
    ) + link_host_pending(
        1, 1
    ) != 0 && waited < FillCycles) begin
      @(posedge env.pipe_vif[0].clk);
      waited++;
    end
    for (int link = 0; link < LinkCount; link++) link_peak[link] = 0;
    issue_link_bursts();
    waited = 0;
    while (!(link_stalled[0] && link_stalled[1]) && waited < FillCycles) begin
      @(posedge env.pipe_vif[0].clk);
      waited++;
    end
    for (int link = 0; link < LinkCount; link++) win_write[link] = LinkHostWriteWindow;

    // Window
    for (int link = 0; link < LinkCount; link++) begin
      ikr_scoreboard link_board = link_sb(link);
      tx_start[link] = link_board.tx_payload_bytes[0];
      rx_start[link] = link_board.rx_payload_bytes[0];
      link_waiting[link] = 0;
    end
    tags_window = 0;
    tags_measuring = 1;
    env.wait_cycles(StallMeasureCycles);
    tags_measuring = 0;

    for (int link = 0; link < LinkCount; link++) begin
      ikr_scoreboard link_board = link_sb(link);
      check_link_share($sformatf("tx_payload_share_%s_link%0d", name, link),
                       link_board.tx_payload_bytes[0] - tx_start[link], 85);
      check_link_share($sformatf("rx_payload_share_%s_link%0d", name, link),
                       link_board.rx_payload_bytes[0] - rx_start[link], 85);
      check_link_stall($sformatf("%s_link%0d", name, link), link);
      if (!link_burst_done(link))
        error($sformatf("link %0d read burst not answered in the window", link));
    end
    finish_links(trained_links());
  endtask

  // One 64-byte host write and one 4-byte partner write on each link of port 0. A sample of the
  // loaded kind counts only when its link held the loaded state for the whole sample.
  task sample_links(int kind);
    bit [AddrWidth-1:0] host_address[LinkCount];
    bit [AddrWidth-1:0] dma_address [LinkCount];
    for (int link = 0; link < LinkCount; link++) begin
      host_address[link] = mmio_region(link, WriteRegion) + AddrWidth'(64 * sample_index);
      dma_address[link] = dma_region(link, WriteRegion) + AddrWidth'(64 * sample_index);
      link_stall_broken[link] = !link_stalled[link];
      void'(link_sb(link).host_write(0, host_address[link], random_bytes(64), link_id(link)));
      void'(link_sb(link).dma_write(0, dma_address[link], 4, 0));
    end
    sample_index++;

    // One cycle over the sample time, so that successive samples meet every phase of the slot
    env.wait_cycles(SampleCycles + 1);

    for (int link = 0; link < LinkCount; link++) begin
      longint unsigned accept = 0;
      longint unsigned first = 0;
      longint unsigned last = 0;
      longint unsigned issue = 0;
      if (kind == Loaded && link_stall_broken[link]) continue;
      if (host_accept.exists(host_address[link])) accept = host_accept[host_address[link]];
      if (tx_write_start[0].exists(host_address[link]))
        first = tx_write_start[0][host_address[link]];
      if (rx_write_end[0].exists(dma_address[link])) last = rx_write_end[0][dma_address[link]];
      if (dma_issue[0].exists(dma_address[link])) issue = dma_issue[0][dma_address[link]];
      if (accept == 0 || first == 0 || last == 0 || issue == 0) begin
        error($sformatf(
              "link %0d sample %0d: a write took more than %0d cycles (accept %0d, first beat %0d, last beat %0d, AW %0d)",
              link,
              sample_index,
              SampleCycles,
              accept,
              first,
              last,
              issue
              ));
        continue;
      end
      $display("link %0d %s sample: TX latency %0d cycles, RX latency %0d cycles", link,
               kind == Loaded ? "loaded" : "idle", first - accept, issue - last);
      if (int'(first - accept) > worst_tx[kind][link]) worst_tx[kind][link] = int'(first - accept);
      if (int'(issue - last) > worst_rx[kind][link]) worst_rx[kind][link] = int'(issue - last);
      samples[kind][link]++;
    end
  endtask

  function void check_link_latency(int kind, int link);
    string label = kind == Loaded ? "bif_uc3" : "bif_uc3_idle";
    int unsigned tx_bound = transmit_bound(GroupLanes);
    $display("MEASURE %s_tx_write_latency_link%0d %0d cycles %0d", label, link,
             worst_tx[kind][link], tx_bound);
    $display("MEASURE %s_rx_write_latency_link%0d %0d cycles %0d", label, link,
             worst_rx[kind][link], RxLatencyTarget);
    if (samples[kind][link] < StallSamples)
      error($sformatf(
            "%s: link %0d took %0d samples, expected %0d",
            label,
            link,
            samples[kind][link],
            StallSamples
            ));
    if (worst_tx[kind][link] > tx_bound)
      error($sformatf(
            "%s: link %0d host write took %0d cycles from AXI accept to its first PIPE beat, bound %0d",
            label,
            link,
            worst_tx[kind][link],
            tx_bound
            ));
    if (worst_rx[kind][link] > RxLatencyTarget)
      error($sformatf(
            "%s: link %0d partner write took %0d cycles from its last PIPE beat to AW, bound %0d",
            label,
            link,
            worst_rx[kind][link],
            RxLatencyTarget
            ));
  endfunction

  // Posted write latency on both links of port 0, first with the links idle, then while each
  // holds 128 tags and link B has MRd waiting for a tag
  task bif_uc3_latency();
    bit ok;
    bif_start(ok, ModeBifurcated, ModeX8, BoardTwoX4, BoardX8, ControlSmallReads);
    if (!ok) return;
    backpressure(1000, 1000, 2);
    link_writes_only();

    // A floor on the partner's latency keeps the loaded state long enough to sample
    for (int link = 0; link < LinkCount; link++) set_latency(link, LatencyFloor, PartnerLatencyMax);
    watch_link_tags();
    env.wait_cycles(1000);
    for (int i = 0; i < StallSamples; i++) sample_links(Idle);
    tags_window = 0;
    tags_measuring = 1;

    for (
        int burst = 0;
        burst < BurstLimit && (samples[Loaded][0] < StallSamples || samples[Loaded][1] < StallSamples);
        burst++
    ) begin
      int unsigned waited = 0;
      issue_link_bursts();
      while (!(link_stalled[0] && link_stalled[1]) && waited < FillCycles) begin
        @(posedge env.pipe_vif[0].clk);
        waited++;
      end
      if (!(link_stalled[0] && link_stalled[1])) begin
        error($sformatf("burst %0d: links never had %0d tags in use each", burst, LinkTags));
        break;
      end
      while ((link_stalled[0] || link_stalled[1]) &&
             (samples[Loaded][0] < StallSamples || samples[Loaded][1] < StallSamples))
      sample_links(Loaded);
      wait_link_bursts(20000);
      env.wait_cycles(200);
    end
    tags_measuring = 0;

    for (int link = 0; link < LinkCount; link++) begin
      check_link_stall($sformatf("bif_uc3_latency_link%0d", link), link);
      check_link_latency(Idle, link);
      check_link_latency(Loaded, link);
    end
    finish_links(trained_links());
  endtask

  // ---------------------------------------------------------------------------
  // Sibling bounds
  // ---------------------------------------------------------------------------
  // Soft reset of one link of bifurcated port 0 under the load of the bif_err tests. The sibling
  // and port 1 are measured in each direction over a window from the reset that covers the
  // release and the retraining, and every request open at the reset is answered within the bound.
  task bif_sibling_soft_reset(int faulty);
    bit ok;
    int p = port_of(faulty);
    int sibling = sibling_of(faulty);
    real rate_before[3];
    real rate_after[3];
    longint unsigned start;
    longint unsigned reset_at;
    ikr_axi_transfer open[$];
    bit measured;
    string figure = $sformatf("bif_sibling_soft_reset_link%0d", faulty);

    bif_start(ok);
    if (!ok) return;
    backpressure();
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

    // Reset and responses
    open_link_requests(faulty, open);
    pace_dma[faulty] = 0;
    write_link(faulty, ikr_env::PortControl, ikr_env::ControlEnable | ControlSoftReset);
    reset_at = env.host.cycle;
    mark_link_reset(faulty);
    measured = 0;
    fork
      begin
        wait_until(reset_at + WindowCycles);
        rate_after[0] = link_rate(sibling, 1, reset_at, reset_at + WindowCycles);
        rate_after[1] = link_rate(sibling, 0, reset_at, reset_at + WindowCycles);
        rate_after[2] = both_ways(OtherTarget, reset_at, reset_at + WindowCycles);
        measured = 1;
      end
    join_none
    check_link_responses(figure, open, reset_at);

    // Release under the paced host load while the window still runs
    wait_until(reset_at + ResetHoldCycles);
    drop_link_requests(faulty);
    write_link(faulty, ikr_env::PortControl, ikr_env::ControlEnable);
    wait_link_l0(faulty, UpPolls, ok);
    wait (measured);
    check_kept({figure, "_sibling_to_host"}, rate_before[0], rate_after[0]);
    check_kept({figure, "_sibling_to_link"}, rate_before[1], rate_after[1]);
    check_kept({figure, "_other_port"}, rate_before[2], rate_after[2]);
    if (!ok) begin
      links_on = 0;
      hist_on  = 0;
      return;
    end

    // The reset link's epoch with drops allowed, then mixed traffic everywhere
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

  // Degrade to x2 and repair, or a recovery, of one link with the sibling measured. Link to host
  // keeps 95%. Host to link is the listed limit and is printed.
  task bif_sibling_lanes(int faulty, bit degrade);
    bit ok;
    real rate_before[2];
    longint unsigned start;
    longint unsigned event_at;
    int sibling = sibling_of(faulty);
    string figure = $sformatf("bif_sibling_%s_link%0d", degrade ? "degrade" : "recovery", faulty);
    ikr_partner_knobs knobs = env.link_knobs(faulty);

    bif_start(ok);
    if (!ok) return;
    backpressure();
    knobs.repair_time_cycles = RepairCycles;
    write_link(faulty, PortRepairTime, RepairUs);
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
      rate_before[d] = link_rate(sibling, 1'(1 - d), start, start + WindowCycles);

    // Lane lost or retrain
    event_at = env.host.cycle;
    if (degrade) fail_link_lane(faulty, ToPort, 2);
    else write_link(faulty, PortLaneCommand, 32'h1);
    wait_until(event_at + WindowCycles);
    check_kept({figure, "_to_host"}, rate_before[0], link_rate(
               sibling, 1, event_at, event_at + WindowCycles));
    check_kept({figure, "_to_link"}, rate_before[1], link_rate(
               sibling, 0, event_at, event_at + WindowCycles), 1);
    wait_link_width(faulty, DegradeCycles, ok);
    check_link_lanes($sformatf("link %0d %s", faulty, degrade ? "lane 2 lost" : "retrained"),
                     faulty);

    // Repair
    if (degrade) begin
      event_at = env.host.cycle;
      heal_link_lane(faulty, ToPort, 2);
      wait_until(event_at + RepairCycles + WindowCycles);
      check_kept({figure, "_repair_to_host"}, rate_before[0], link_rate(
                 sibling, 1, event_at, event_at + RepairCycles + WindowCycles));
      check_kept({figure, "_repair_to_link"}, rate_before[1], link_rate(
                 sibling, 0, event_at, event_at + RepairCycles + WindowCycles), 1);
      wait_link_width(faulty, 4 * RepairCycles + DegradeCycles, ok);
      check_link_lanes($sformatf("link %0d repaired", faulty), faulty);
    end
    hist_on = 0;
    finish_links(trained_links());
  endtask

  // ---------------------------------------------------------------------------
  // Long use case 1 run with a mode change
  // ---------------------------------------------------------------------------
  function int unsigned fewest_trained_flits();
    int unsigned fewest = 32'hFFFF_FFFF;
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_link_partner partner = env.link_partner(t);
      if (!trained(t)) continue;
      if (partner.payload_flits_received < fewest) fewest = partner.payload_flits_received;
      if (partner.payload_flits_sent < fewest) fewest = partner.payload_flits_sent;
    end
    return fewest;
  endfunction

  // Port 0 bifurcated and port 1 at x8 on noisy channels, in epochs as uc1_long runs them. Once
  // every trained link has carried half the goal both ways, port 1 is drained, disabled and
  // bifurcated a quarter of the way into an epoch while port 0 keeps its traffic. The run ends
  // when all four links have carried the goal both ways.
  task bif_uc1_long(string figure, int unsigned goal, int unsigned epoch_cycles);
    bit ok;
    bit changed;
    int unsigned epoch;
    longint unsigned started;
    void'($value$plusargs("flits=%d", goal));
    quiet_partner_timers();
    bif_start(ok, ModeBifurcated, ModeX8, BoardTwoX4, BoardX8);
    if (!ok) return;
    uc1_links_setup();
    started = env.host.cycle;

    while (!changed || fewest_trained_flits() < goal) begin
      if (epoch == EpochLimit) begin
        error($sformatf(
              "%0d payload flits after %0d epochs, goal %0d", fewest_trained_flits(), epoch, goal));
        break;
      end
      start_links();
      if (!changed && fewest_trained_flits() >= goal / 2) begin
        env.wait_cycles(epoch_cycles / 4);
        change_mode(1, ModeBifurcated, BoardTwoX4, ok);
        if (!ok) begin
          links_on = 0;
          break;
        end
        for (int link = 0; link < LinkCount; link++) load[target_of(1, link)] = LoadRandom;
        changed = 1;
        $display("port 1 bifurcated in epoch %0d at cycle %0d", epoch + 1,
                 env.host.cycle - started);
        env.wait_cycles(epoch_cycles - epoch_cycles / 4);
      end else env.wait_cycles(epoch_cycles);
      finish_links(trained_links());
      epoch++;
      $display("EPOCH %0d cycle %0d links %04b fewest flits %0d errors %0d", epoch,
               env.host.cycle - started, trained_links(), fewest_trained_flits(), env.errors);
      if (env.errors != 0) break;
      for (int t = 0; t < LinkTargetCount; t++) begin
        forget_link(t);
        restart_link(t);
      end
      for (int p = 0; p < PortCount; p++) forget_memory(p);
    end
    if (!changed) error("port 1 was never bifurcated");
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_link_partner partner = env.link_partner(t);
      $display(
          "MEASURE %s_link%0d payload_flits to_partner %0d from_partner %0d uncorrectable %0d %0d flits %0d",
          figure, t, partner.payload_flits_received, partner.payload_flits_sent,
          env.link_downstream(t).uncorrectable_flits, env.link_upstream(t).uncorrectable_flits,
          goal);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  // Only this class's tests, because the caller has already offered the name to the others
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "bif_uc3_stalled_reads_rt8": bif_uc3_stalled_reads(8);
      "bif_uc3_stalled_reads_rt100": bif_uc3_stalled_reads(100);
      "bif_uc3_latency": bif_uc3_latency();
      "bif_sibling_soft_reset_link0": bif_sibling_soft_reset(0);
      "bif_sibling_soft_reset_link1": bif_sibling_soft_reset(1);
      "bif_sibling_link_down_link0": bif_error("link_down", 0, ErrSurpriseLinkDown, 4000);
      "bif_sibling_degrade_link0": bif_sibling_lanes(0, 1);
      "bif_sibling_recovery_link0": bif_sibling_lanes(0, 0);
      "bif_uc1_long": bif_uc1_long("bif_uc1_long", LongFlitGoal, EpochCycles);
      "bif_uc1_long_short": bif_uc1_long("bif_uc1_long_short", ShortFlitGoal, ShortEpochCycles);
      default: found = 0;
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
