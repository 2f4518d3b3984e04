// Lanes of the link partner: lane test, width, gearboxes, lane monitors, lane errors and repair

class ikr_partner_lanes;
  localparam int unsigned LongFreezeBlocks = 1024;
  localparam int unsigned Lt2Run = 8;
  localparam int unsigned Lt2Sent = 16;
  localparam int unsigned SwitchGap = 2;
  localparam int unsigned MaxHoldOffSteps = 16;

  ikr_link_partner partner;
  ikr_partner_knobs knobs;
  ikr_channel tx_channel;  // own flits wait here before the transmit gearbox
  ikr_channel rx_channel;  // received flits go here
  bit rx_from_wire = 1;  // else the channel's tap holds the flits and the lanes only damage them

  ikr_lane_choice_t choice;

  // Lane test
  bit in_test;
  bit test_from_detect;
  bit long_test;
  bit frozen;
  bit ending;  // decided, the last LT2 block still going out
  longint unsigned test_started;
  int unsigned good_count[LaneCount];
  bit dropped[LaneCount];
  ikr_lane_mask_t receive_mask;
  ikr_lane_mask_t frozen_mask;
  ikr_width_e frozen_cap;
  int unsigned unchanged_blocks;
  bit kept_valid;
  ikr_lane_mask_t kept_mask;
  ikr_width_e kept_cap;
  bit kept_long;
  int unsigned lt2_count[LaneCount];
  int unsigned lt2_sent;
  bit lt2_counting;
  bit run_reached;  // every frozen lane had its run of LT2, which then stays reached
  bit refreezing;  // back from LT2, so only the stable count freezes again
  ikr_lane_choice_t decided;

  // Readable by tests
  int unsigned lane_tests;
  int unsigned long_tests;
  int unsigned failed_tests;
  int unsigned width_changes;
  int unsigned repairs_started;
  ikr_width_e l0_width;  // width of the last L0
  ikr_lane_mask_t partner_frozen_mask;

  // Transmit gearbox
  bit tx_blocks;
  int unsigned tx_gap;
  int unsigned tx_block_cycle;
  ikr_lane_block_t tx_block;
  bit [LaneBlockBytes*8-1:0] tx_block_bytes[LaneCount];
  int unsigned slot_cycle;
  int tx_flit_cycle = -1;
  ikr_flit_t tx_flit;
  int unsigned lt0_cycle;
  bit [LaneBlockBytes*8-1:0] lt0_bytes[LaneCount];

  // Receive side
  int unsigned lost_cycles[LaneCount];
  int rx_slot_cycle = -1;
  bit [LaneBlockBytes*8-1:0] rx_block[LaneCount];
  bit [LaneCount-1:0] rx_slot_ok;
  bit [LaneCount-1:0] slot_good;  // of the slot that ended in this cycle
  int rx_flit_cycle = -1;
  bit rx_flit_block;  // the flit in progress began as a good lane test block
  bit rx_aligned;  // a start_flit seen since the receiver last switched
  int unsigned rx_serial;
  ikr_flit_t rx_flit;
  ikr_width_e rx_width;
  int unsigned misaligned_cycles;
  int unsigned transmit_gaps;

  // Lane errors and repair
  bit [LaneCount-1:0] bad_lanes;
  int unsigned marks[LaneCount];
  longint unsigned good_since[LaneCount];
  int unsigned window_count[LaneCount];
  longint unsigned error_window;
  int unsigned lane_corrected[LaneCount];
  bit view_valid;
  ikr_lane_mask_t partner_view;
  ikr_width_e partner_view_cap;
  bit repair_holding;
  longint unsigned repair_since;
  int unsigned run_recoveries;
  longint unsigned run_window;

  bit trace;

  function new(ikr_link_partner partner, ikr_partner_knobs knobs);
    trace = $test$plusargs("lane_trace");
    this.partner = partner;
    this.knobs = knobs;
    choice = '{width: WidthNone, group: '0};
    rx_width = WidthNone;
    l0_width = WidthNone;
    check_crc();
  endfunction

  function void error(string what);
    partner.error(what);
  endfunction

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------
  // The check value of CRC-32/MPEG-2 and the two blocks of the link chapter
  function void check_crc();
    bit [7:0] bytes[];
    bytes = new[9];
    foreach (bytes[i]) bytes[i] = 8'h31 + 8'(i);
    if (ikr_lane_blocks::crc32(bytes, 9) != 32'h0376_E6E7)
      error($sformatf("lane CRC of \"123456789\" is %08h", ikr_lane_blocks::crc32(bytes, 9)));
    if (ikr_lane_blocks::block_crc(
            '{
                kind: LaneBlockLt1,
                lane: 3,
                link_number: 0,
                mask: 8'hFF,
                width_cap: 8,
                reserved: 0,
                long_test: 0
            }
        ) != 32'hA894_2C1F)
      error("lane CRC of the LT1 example differs");
    if (ikr_lane_blocks::block_crc(
            '{
                kind: LaneBlockLt0,
                lane: 5,
                link_number: 0,
                mask: 8'h0F,
                width_cap: 8,
                reserved: 0,
                long_test: 0
            }
        ) != 32'hACAC_DB7B)
      error("lane CRC of the LT0 example differs");
  endfunction

  static function int unsigned lanes_of(ikr_width_e width);
    return ikr_width_lanes(width);
  endfunction

  function ikr_width_e own_cap();
    ikr_width_e cap = ikr_lanes_width(8'(knobs.max_width));
    return cap == WidthNone ? WidthX8 : cap;
  endfunction

  function ikr_lane_mask_t active_mask();
    return ikr_group_mask(choice);
  endfunction

  // Active lanes and unused lanes good on LT0, none marked bad
  function ikr_lane_mask_t repair_view();
    ikr_lane_mask_t view = active_mask();
    for (int lane = 0; lane < LaneCount; lane++)
    if (good_count[lane] >= LaneGoodBlocks && !bad_lanes[lane]) view[lane] = 1;
    return view;
  endfunction

  // ---------------------------------------------------------------------------
  // Lane test control
  // ---------------------------------------------------------------------------
  function void start_test(bit from_detect, bit long_request, longint unsigned now);
    in_test = 1;
    test_from_detect = from_detect;
    long_test = long_request;
    frozen = 0;
    ending = 0;
    test_started = now;
    receive_mask = '0;
    unchanged_blocks = 0;
    refreezing = 0;
    foreach (good_count[lane]) begin
      good_count[lane] = 0;
      dropped[lane] = 0;
    end
    clear_lt2();
    lane_tests++;
    if (long_test) long_tests++;
    repair_holding = 0;
    rx_flit_cycle  = -1;
    tx_channel.drop_waiting();
  endfunction

  function void stop_test();
    in_test = 0;
    ending  = 0;
  endfunction

  function void clear_lt2();
    kept_valid = 0;
    lt2_sent = 0;
    lt2_counting = 0;
    run_reached = 0;
    foreach (lt2_count[lane]) lt2_count[lane] = 0;
  endfunction

  function void update_mask();
    ikr_lane_mask_t mask = '0;
    for (int lane = 0; lane < LaneCount; lane++)
    mask[lane] = good_count[lane] >= LaneGoodBlocks && !bad_lanes[lane] && !dropped[lane];
    if (mask != receive_mask) unchanged_blocks = 0;
    receive_mask = mask;
  endfunction

  function void freeze();
    frozen = 1;
    frozen_mask = receive_mask;
    frozen_cap = own_cap();
    clear_lt2();
  endfunction

  // One block slot of the receiver ended; fields are those of good blocks
  function void test_block(bit [LaneCount-1:0] good, ikr_lane_block_t fields[LaneCount]);
    bit lt2_seen = 0;

    // In a long lane test a lane that was good and has an event is out until the end
    // The partner's LT0 tail counts for nothing inside the lane test
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (good[lane]) begin
        if (!(in_test && fields[lane].kind == LaneBlockLt0)) good_count[lane]++;
      end else begin
        if (in_test && long_test && good_count[lane] >= LaneGoodBlocks) dropped[lane] = 1;
        good_count[lane] = 0;
      end
    end
    if (!in_test || ending) return;

    // A long LT1 makes the test long; LT2 freezes an unfrozen side
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (!good[lane]) continue;
      if (!frozen && fields[lane].kind == LaneBlockLt1 && fields[lane].long_test && !long_test) begin
        long_test = 1;
        long_tests++;
      end
      if (fields[lane].kind == LaneBlockLt2) lt2_seen = 1;
    end
    update_mask();
    if (!frozen && lt2_seen && !long_test && !refreezing && receive_mask != 0) freeze();
    if (!frozen) return;
    if (run_reached) begin
      check_end();
      return;
    end

    // A lane event on a frozen lane goes back to LT1
    for (int lane = 0; lane < LaneCount; lane++)
    if (frozen_mask[lane] && !good[lane]) begin
      frozen = 0;
      refreezing = 1;
      clear_lt2();
      unchanged_blocks = 0;
      return;
    end

    for (int lane = 0; lane < LaneCount; lane++) begin
      if (!frozen_mask[lane]) continue;
      if (fields[lane].kind != LaneBlockLt2) begin
        lt2_count[lane] = 0;
        continue;
      end
      lt2_counting = 1;
      if (!kept_valid || fields[lane].mask != kept_mask || ikr_lanes_width(
              fields[lane].width_cap
          ) != kept_cap || fields[lane].long_test != kept_long) begin
        foreach (lt2_count[other]) lt2_count[other] = 0;
        kept_valid = 1;
        kept_mask  = fields[lane].mask;
        kept_cap   = ikr_lanes_width(fields[lane].width_cap);
        kept_long  = fields[lane].long_test;
      end
      lt2_count[lane]++;
    end
    check_end();
  endfunction

  // A block of the own transmitter went out
  function void block_sent(ikr_lane_block_kind_e kind);
    if (!in_test || ending) return;
    if (kind == LaneBlockLt2 && lt2_counting) lt2_sent++;
    if (!frozen) begin
      unchanged_blocks++;
      if (receive_mask != 0 && unchanged_blocks >= (long_test ? LongFreezeBlocks : stable_blocks()))
        freeze();
    end
    check_end();
  endfunction

  function int unsigned stable_blocks();
    return knobs.stable_blocks == 0 ? 1 : knobs.stable_blocks;
  endfunction

  function void check_end();
    if (!frozen || !kept_valid) return;
    if (!run_reached) begin
      bit counted = 1;
      for (int lane = 0; lane < LaneCount; lane++)
      if (frozen_mask[lane] && lt2_count[lane] < Lt2Run) counted = 0;
      run_reached = counted;
    end
    if (!run_reached || lt2_sent < Lt2Sent) return;
    decided = ikr_width_decision(frozen_mask, frozen_cap, kept_mask, kept_cap);
    partner_frozen_mask = kept_mask;
    ending = 1;
    rx_width = decided.width;
    choice = decided;
    rx_flit_cycle = -1;
    rx_aligned = 0;
    if (decided.width == WidthNone) begin
      in_test = 0;
      ending  = 0;
      failed_tests++;
      partner.lane_test_failed(test_from_detect);
    end
  endfunction

  // The last LT2 block is out: flits from here on
  function void finish_test(longint unsigned now);
    in_test = 0;
    ending = 0;
    tx_blocks = 0;
    tx_gap = SwitchGap;
    slot_cycle = 0;
    tx_flit_cycle = -1;
    lt0_cycle = 0;
    if (long_test) run_recoveries = 0;
    if (trace)
      $display(
          "%0t %s: lane test ended at x%0d group %0d, masks %02h and %02h",
          $time,
          partner.name,
          lanes_of(
              choice.width
          ),
          choice.group,
          frozen_mask,
          kept_mask
      );
    partner.lane_test_done(now);
  endfunction

  // The link entered L0
  function void entered_l0(longint unsigned now);
    if (l0_width != WidthNone && choice.width != l0_width) begin
      width_changes++;
      run_recoveries = 0;
    end
    l0_width = choice.width;
    view_valid = 0;
    repair_holding = 0;
  endfunction

  // A recovery of the RECOVERY_RUN trigger; returns whether its lane test is long
  function bit run_recovery(longint unsigned now);
    longint unsigned window = knobs.run_recovery_window_cycles == 0 ? 1 :
        knobs.run_recovery_window_cycles;
    if (now / window != run_window) begin
      run_window = now / window;
      run_recoveries = 0;
    end
    if (knobs.run_recovery_limit == 0) return 0;
    run_recoveries++;
    if (run_recoveries < knobs.run_recovery_limit) return 0;
    run_recoveries = 0;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit, one cycle
  // ---------------------------------------------------------------------------
  function ikr_lane_cycle_t transmit(longint unsigned now, bit gap);
    ikr_lane_cycle_t out;
    out = ikr_lane_idle();
    if (gap) return out;
    if (tx_gap != 0) begin
      tx_gap--;
      return out;
    end

    // Flits drain before the first block
    if (!tx_blocks && in_test && tx_flit_cycle < 0) begin
      tx_blocks = 1;
      tx_block_cycle = 0;
      tx_gap = SwitchGap;
      return out;
    end
    if (tx_blocks) return transmit_block(now);
    return transmit_flit(now);
  endfunction

  function ikr_lane_cycle_t transmit_block(longint unsigned now);
    ikr_lane_cycle_t out = ikr_lane_idle();
    out.data_valid = 1;
    out.start_flit = tx_block_cycle == 0;
    if (tx_block_cycle == 0) begin
      tx_block = '0;
      tx_block.kind = frozen ? LaneBlockLt2 : LaneBlockLt1;
      tx_block.link_number = partner.link_number;
      tx_block.mask = frozen ? frozen_mask : receive_mask;
      tx_block.width_cap = 8'(lanes_of(frozen ? frozen_cap : own_cap()));
      tx_block.long_test = long_test;
      for (int lane = 0; lane < LaneCount; lane++) begin
        ikr_lane_block_t fields = tx_block;
        fields.lane = 8'(lane);
        tx_block_bytes[lane] = ikr_lane_blocks::block_bytes(fields);
      end
    end
    for (int lane = 0; lane < LaneCount; lane++)
    out.data[LaneWidth*lane+:LaneWidth] = tx_block_bytes[lane][LaneWidth*tx_block_cycle+:LaneWidth];
    tx_block_cycle = (tx_block_cycle + 1) % LaneBlockCycles;
    if (tx_block_cycle == 0) begin
      block_sent(tx_block.kind);
      if (ending) finish_test(now);
    end
    return out;
  endfunction

  function ikr_lane_cycle_t transmit_flit(longint unsigned now);
    ikr_lane_cycle_t out;
    int unsigned width_lanes = lanes_of(choice.width);
    int unsigned cycles = ikr_flit_cycles(choice.width);
    int unsigned first = width_lanes * choice.group;
    ikr_flit_t built;
    out = ikr_lane_idle();
    if (choice.width == WidthNone) return out;

    // One flit a slot; a lane test that began stops the building
    if (slot_cycle == 0 && !in_test) begin
      built = partner.build_flit(now);
      if (!in_test) tx_channel.push(built, now, int'(partner.built_cause));
    end
    if (!in_test) slot_cycle = (slot_cycle + 1) % cycles;

    if (tx_flit_cycle < 0 && !in_test && tx_channel.pop(now, tx_flit)) tx_flit_cycle = 0;
    if (tx_flit_cycle < 0) return out;

    out.data_valid = 1;
    out.start_flit = tx_flit_cycle == 0;
    for (int k = 0; k < width_lanes; k++)
    for (int j = 0; j < LaneBytes; j++)
    out.data[LaneWidth*(first+k)+8*j+:8] = tx_flit[8*width_lanes*tx_flit_cycle+j*width_lanes+k];

    // LT0 on the other lanes, a block at every flit start and every four cycles after it
    if (tx_flit_cycle == 0) lt0_cycle = 0;
    if (lt0_cycle == 0) build_lt0();
    for (int lane = 0; lane < LaneCount; lane++)
    if (!active_mask() [lane])
      out.data[LaneWidth*lane+:LaneWidth] = lt0_bytes[lane][LaneWidth*lt0_cycle+:LaneWidth];
    lt0_cycle = (lt0_cycle + 1) % LaneBlockCycles;

    tx_flit_cycle++;
    if (tx_flit_cycle == cycles) tx_flit_cycle = -1;
    return out;
  endfunction

  function void build_lt0();
    ikr_lane_block_t fields = '0;
    fields.kind = LaneBlockLt0;
    fields.link_number = partner.link_number;
    fields.mask = repair_view();
    fields.width_cap = 8'(lanes_of(own_cap()));
    for (int lane = 0; lane < LaneCount; lane++) begin
      fields.lane = 8'(lane);
      lt0_bytes[lane] = ikr_lane_blocks::block_bytes(fields);
    end
  endfunction

  // The transmitter went to electrical idle: the flit in progress is cut
  function void transmit_stopped();
    tx_flit_cycle = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Receive, one cycle
  // ---------------------------------------------------------------------------
  function void receive(const ref ikr_lane_view_t view, input longint unsigned now);
    ikr_lane_block_t fields[LaneCount];
    bit [LaneCount-1:0] lost;
    bit slot_done;
    bit [LaneCount-1:0] good;

    // Lock and electrical idle, four cycles in a row
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (!view.valid[lane] || view.elec_idle[lane]) lost_cycles[lane]++;
      else lost_cycles[lane] = 0;
      lost[lane] = lost_cycles[lane] >= LaneLossCycles;
    end

    // Block slots at each start_flit and every four valid cycles after it
    slot_done = 0;
    slot_good = '0;
    if (view.data_valid) begin
      if (view.start_flit && rx_slot_cycle > 0 && rx_slot_cycle < LaneBlockCycles) begin
        slot_done = 1;
        good = '0;
        foreach (fields[lane]) fields[lane] = '0;
      end
      if (view.start_flit || rx_slot_cycle == LaneBlockCycles) rx_slot_cycle = 0;
      if (rx_slot_cycle >= 0 && rx_slot_cycle < LaneBlockCycles) begin
        if (rx_slot_cycle == 0) rx_slot_ok = '1;
        for (int lane = 0; lane < LaneCount; lane++) begin
          rx_block[lane][LaneWidth*rx_slot_cycle+:LaneWidth] = view.data[LaneWidth*lane+:LaneWidth];
          if (!view.valid[lane] || view.elec_idle[lane]) rx_slot_ok[lane] = 0;
        end
        rx_slot_cycle++;
        if (rx_slot_cycle == LaneBlockCycles) begin
          slot_done = 1;
          for (int lane = 0; lane < LaneCount; lane++) begin
            good[lane] = rx_slot_ok[lane] &&
                ikr_lane_blocks::valid(rx_block[lane], lane, fields[lane]);
            if (good[lane] && !ikr_lane_blocks::reserved_clear(rx_block[lane]))
              error($sformatf(
                    "lane %0d block %02h with reserved bits set", lane, rx_block[lane][7:0]));
          end
          slot_good = good;
        end
      end
    end
    if (slot_done) begin
      if (trace)
        $display(
            "%0t %s: blocks good %02h, lane test %0d, frozen %0d, mask %02h, LT2 sent %0d",
            $time,
            partner.name,
            good,
            in_test,
            frozen,
            receive_mask,
            lt2_sent
        );
      take_blocks(good, fields, now);
    end

    if (!in_test) receive_flit_cycle(view, now);
    lane_triggers(lost, now);
  endfunction

  function void take_blocks(bit [LaneCount-1:0] good, ikr_lane_block_t fields[LaneCount],
                            longint unsigned now);
    ikr_lane_mask_t active = active_mask();
    test_block(good, fields);
    if (in_test) return;

    // Outside the lane test: LT1 on an active lane, LT0 views, marks that end
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (!good[lane]) begin
        good_since[lane] = now;
        continue;
      end
      if (good_count[lane] < LaneGoodBlocks) good_since[lane] = now;
      if (active[lane] && fields[lane].kind == LaneBlockLt1) begin
        partner.lane_test_seen(now);
        return;
      end
      if (!active[lane] && fields[lane].kind == LaneBlockLt0 && partner.state == PartnerL0) begin
        view_valid = 1;
        partner_view = fields[lane].mask;
        partner_view_cap = ikr_lanes_width(fields[lane].width_cap);
      end
    end
  endfunction

  // Flits of the width in use, from the active lanes of valid cycles
  function void receive_flit_cycle(const ref ikr_lane_view_t view, input longint unsigned now);
    int unsigned width_lanes = lanes_of(rx_width);
    int unsigned cycles = ikr_flit_cycles(rx_width);
    int unsigned first = width_lanes * choice.group;
    if (rx_width == WidthNone) return;
    if (!view.data_valid) begin
      if (view.active && rx_flit_cycle > 0 && !rx_flit_block) begin
        transmit_gaps++;
        if (transmit_gaps <= 4)
          error($sformatf("transmit data valid low inside a flit, cycle %0d", rx_flit_cycle));
      end
      return;
    end
    // The receiver switches in the middle of the design's block, whose rest is no fault
    if (view.start_flit) begin
      rx_flit_cycle = 0;
      rx_flit_block = 0;
      rx_aligned = 1;
      rx_serial = view.serial;
    end else if (rx_flit_cycle < 0) begin
      if (rx_aligned) misaligned_cycles++;
      return;
    end
    for (int k = 0; k < width_lanes; k++)
    for (int j = 0; j < LaneBytes; j++)
    rx_flit[8*width_lanes*rx_flit_cycle+j*width_lanes+k] = view.data[LaneWidth*(first+k)+8*j+:8];

    // A flit whose first four cycles are a good lane test block is a block
    rx_flit_cycle++;
    if (rx_flit_cycle == LaneBlockCycles && (slot_good & active_mask()) != 0) rx_flit_block = 1;
    if (rx_flit_cycle < cycles) return;
    rx_flit_cycle = -1;
    if (!rx_from_wire) rx_channel.damage_flit(rx_serial, rx_flit);
    else if (!rx_flit_block) rx_channel.push(rx_flit, now);
  endfunction

  // Lost lanes start a recovery or go back to the lane test; every one lost is a link down
  function void lane_triggers(bit [LaneCount-1:0] lost, longint unsigned now);
    ikr_lane_mask_t active = active_mask();
    bit some;
    bit every;
    if (in_test || active == 0) return;
    some  = (lost & active) != 0;
    every = (lost & active) == active;
    if (!some) return;
    case (partner.state)
      PartnerL0, PartnerRecoveryLock, PartnerRecoveryConfig:
      if (every) partner.lanes_all_lost(now);
      else partner.lanes_some_lost(now);
      PartnerPolling, PartnerConfig: partner.lanes_some_lost(now);
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Lane errors and repair, every cycle of L0
  // ---------------------------------------------------------------------------
  // Byte positions the FEC corrected in a flit that passed its CRC
  function void corrected(int unsigned positions[$], longint unsigned now);
    int unsigned width_lanes = lanes_of(choice.width);
    longint unsigned window = knobs.lane_error_window_cycles == 0 ? 1 :
        knobs.lane_error_window_cycles;
    if (width_lanes == 0) return;
    if (now / window != error_window) begin
      error_window = now / window;
      foreach (window_count[lane]) window_count[lane] = 0;
    end
    foreach (positions[i]) begin
      int unsigned lane = width_lanes * choice.group + positions[i] % width_lanes;
      if (lane_corrected[lane] != 16'hFFFF) lane_corrected[lane]++;
      window_count[lane]++;
      if (knobs.lane_error_limit != 0 && window_count[lane] > knobs.lane_error_limit &&
          partner.state == PartnerL0 && !bad_lanes[lane]) begin
        bad_lanes[lane] = 1;
        marks[lane]++;
        good_since[lane]   = now;
        window_count[lane] = 0;
        partner.lane_marked(now);
      end
    end
  endfunction

  function longint unsigned hold_off(int unsigned lane);
    int unsigned steps = 1;
    for (int unsigned m = 1; m < marks[lane] && steps < MaxHoldOffSteps; m++) steps *= 2;
    return longint'(knobs.repair_time_cycles) * steps;
  endfunction

  // Wider groups good in both views for the repair time make a recovery
  function void repair_step(longint unsigned now);
    ikr_width_e cap;
    bit wider;
    ikr_lane_mask_t both;
    for (int lane = 0; lane < LaneCount; lane++)
    if (bad_lanes[lane] && !in_test && good_count[lane] >= LaneGoodBlocks &&
        now - good_since[lane] >= hold_off(
            lane
        ))
      bad_lanes[lane] = 0;

    if (partner.state != PartnerL0 || in_test || choice.width == WidthX8 || !view_valid ||
        !knobs.repair_enable) begin
      repair_holding = 0;
      return;
    end
    cap   = own_cap() < partner_view_cap ? own_cap() : partner_view_cap;
    both  = repair_view() & partner_view;
    wider = 0;
    for (int width = int'(choice.width) + 1; width <= int'(cap); width++) begin
      int unsigned count = 1 << width;
      for (int group = 0; group < LaneCount / count; group++)
      if (((both >> (count * group)) & ((1 << count) - 1)) == (1 << count) - 1) wider = 1;
    end
    if (!wider) begin
      repair_holding = 0;
      return;
    end
    if (!repair_holding) begin
      repair_holding = 1;
      repair_since   = now;
    end
    if (now - repair_since >= knobs.repair_time_cycles) begin
      if (trace)
        $display(
            "%0t %s: repair due, views %02h and %02h",
            $time,
            partner.name,
            repair_view(),
            partner_view
        );
      repair_holding = 0;
      repairs_started++;
      partner.repair_due(now);
    end
  endfunction

  function void clear_counts();
    foreach (lane_corrected[lane]) lane_corrected[lane] = 0;
  endfunction
endclass
