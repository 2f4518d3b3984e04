// Unit testbench of the tag and completion tracker
module ikr_tag_tracker_tb;
  import ikr_pkg::*;

  localparam ikr_cfg_t Cfg = IkrDefaultCfg;
  localparam int unsigned TickCycles = 10;
  localparam logic [IdWidth-1:0] OwnId = 16'h0100;
  localparam logic [IdWidth-1:0] PartnerId = 16'h0203;
  localparam int unsigned TimeoutUs = 50;
  localparam int unsigned LongTimeoutUs = 1000;

  typedef enum int {
    ExpectData,
    ExpectError,
    ExpectEither
  } expect_e;

  typedef struct {
    int unsigned    tag;
    ikr_wait_kind_e kind;
    int unsigned    length;
    int unsigned    address;
    int unsigned    byte_count;
    logic [7:0]     data[];
    expect_e        outcome;
    bit             ro;
    bit             ido;
    bit             returned;
    bit             returned_error;
  } request_t;

  typedef struct {
    ikr_tlp_hdr_t header;
    ikr_stamp_t   stamp;
    logic [7:0]   payload[];
  } completion_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  ikr_port_control_t control;
  logic tick_us = 1'b0;
  logic contained = 1'b0;
  logic tag_request_valid = 1'b0;
  logic tag_request_ready;
  ikr_tag_request_t tag_request;
  logic [TagWidth-1:0] tag_grant;
  logic cpl_hdr_valid = 1'b0;
  logic cpl_hdr_ready;
  ikr_tlp_hdr_t cpl_hdr;
  ikr_stamp_t cpl_stamp;
  logic cpl_beat_valid = 1'b0;
  logic cpl_beat_ready;
  ikr_wide_beat_t cpl_beat;
  logic [StampWidth-1:0] b_count_total = '0;
  logic [BucketCount-1:0][StampWidth-1:0] b_count_bucket = '0;
  logic host_return_valid;
  logic host_return_ready = 1'b0;
  ikr_host_return_t host_return;
  logic idle;
  ikr_error_report_t report;

  ikr_tag_tracker #(
      .Cfg(Cfg)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .control          (control),
      .tick_us          (tick_us),
      .contained        (contained),
      .tag_request_valid(tag_request_valid),
      .tag_request_ready(tag_request_ready),
      .tag_request      (tag_request),
      .tag_grant        (tag_grant),
      .cpl_hdr_valid    (cpl_hdr_valid),
      .cpl_hdr_ready    (cpl_hdr_ready),
      .cpl_hdr          (cpl_hdr),
      .cpl_stamp        (cpl_stamp),
      .cpl_beat_valid   (cpl_beat_valid),
      .cpl_beat_ready   (cpl_beat_ready),
      .cpl_beat         (cpl_beat),
      .b_count_total    (b_count_total),
      .b_count_bucket   (b_count_bucket),
      .host_return_valid(host_return_valid),
      .host_return_ready(host_return_ready),
      .host_return      (host_return),
      .idle             (idle),
      .report           (report)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;
  request_t requests[$];
  int unsigned grant_order[$];
  completion_t header_queue[$];
  completion_t beat_queue[$];
  int unsigned count_unexpected = 0;
  int unsigned count_length = 0;
  int unsigned count_status = 0;
  int unsigned count_timeout = 0;
  int unsigned count_flood = 0;
  longint unsigned last_timeout_cycle = 0;
  longint unsigned header_accept_cycle = 0;
  int unsigned ready_percent = 100;
  int unsigned beat_valid_percent = 100;
  bit watch_tag = 1'b0;
  int unsigned watched_tag = 0;
  int unsigned watched_grants = 0;
  bit watch_beats = 1'b0;
  longint unsigned first_beat_cycle = 0;
  longint unsigned last_beat_cycle = 0;
  int unsigned beats_seen = 0;
  logic [HeaderWidth-1:0] logged_headers[$];
  int unsigned headerless_reports = 0;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    tick_us <= ((cycle + 1) % TickCycles == 0);
    if (report.events[ErrUnexpectedCpl]) count_unexpected++;
    if (report.events[ErrCplLength]) count_length++;
    if (report.events[ErrCplStatus]) count_status++;
    if (report.events[ErrCplTimeout]) begin
      count_timeout++;
      last_timeout_cycle = cycle;
    end
    if (report.events[ErrCplFlood]) count_flood++;

    // Header with every completion event, none with a timeout
    if (report.events[ErrUnexpectedCpl] || report.events[ErrCplLength]
        || report.events[ErrCplStatus]) begin
      if (report.header_valid) logged_headers.push_back(report.header);
      else headerless_reports++;
    end else if (report.events[ErrCplTimeout]) begin
      check(!report.header_valid && report.header == '0, "timeout report without a header");
    end
    if (watch_tag && tag_request_valid && tag_request_ready && tag_grant == watched_tag) begin
      watched_grants++;
    end
  end

  // Wire header of a completion as the error log holds it, from the reference TLP model
  function automatic logic [HeaderWidth-1:0] expected_log(ikr_tlp_hdr_t header);
    ikr_model_pkg::ikr_tlp tlp = new();
    tlp.kind = header.kind;
    tlp.ro = header.ro;
    tlp.ido = header.ido;
    tlp.ns = header.ns;
    tlp.length = header.length;
    tlp.requester_id = header.requester_id;
    tlp.completer_id = header.completer_id;
    tlp.tag = header.tag;
    tlp.status = header.status;
    tlp.byte_count = header.byte_count;
    tlp.lower_address = header.lower_address;
    return tlp.header_log();
  endfunction

  // Headers reported since the last call, against the completions that should have raised them
  task automatic check_logged(input ikr_tlp_hdr_t expected[$], input string what);
    check(headerless_reports == 0, $sformatf(
          "%s: %0d reports without a header", what, headerless_reports));
    check(logged_headers.size() == expected.size(), $sformatf(
          "%s: %0d headers reported, expected %0d", what, logged_headers.size(), expected.size()));
    foreach (expected[i]) begin
      if (i < logged_headers.size()) begin
        check(logged_headers[i] == expected_log(expected[i]), $sformatf(
              "%s: header %0d is %h, expected %h",
              what,
              i,
              logged_headers[i],
              expected_log(
                  expected[i]
              )
              ));
      end
    end
    logged_headers.delete();
    headerless_reports = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // A byte count of 0 asks for whole DWs
  task automatic issue(input ikr_wait_kind_e kind, input int unsigned length,
                       input int unsigned address, input expect_e outcome, output int index,
                       input bit ro = 1'b0, input bit ido = 1'b0,
                       input int unsigned byte_count = 0);
    request_t request;
    request.kind = kind;
    request.length = (kind == WaitCfgWrite) ? 0 : length;
    request.address = address;
    request.byte_count = (kind == WaitCfgWrite) ? 4 : (byte_count != 0) ? byte_count
        : 4 * request.length;
    request.outcome = outcome;
    request.ro = ro;
    request.ido = ido;
    request.returned = 1'b0;
    request.data = new[4 * request.length];
    foreach (request.data[i]) request.data[i] = 8'($urandom);
    @(negedge clk);
    tag_request_valid = 1'b1;
    tag_request.kind = kind;
    tag_request.length = LengthWidth'(request.length);
    tag_request.byte_count = ByteCountWidth'(request.byte_count);
    tag_request.lower_address = 7'(address);
    tag_request.ro = ro;
    tag_request.ido = ido;
    do @(posedge clk); while (!tag_request_ready);
    request.tag = tag_grant;
    @(negedge clk);
    tag_request_valid = 1'b0;
    index = requests.size();
    requests.push_back(request);
    grant_order.push_back(index);
  endtask

  // Pieces of a read, each ending on a 64-byte boundary except the last. Offsets count from the
  // DW that holds the first byte, and only the first piece carries the byte address.
  function automatic void split(input int index, output completion_t parts[$],
                                input int unsigned max_parts = 4);
    request_t request = requests[index];
    int unsigned base = request.address & ~32'd3;
    int unsigned lead = request.address & 32'd3;
    int unsigned start = 0;
    int unsigned total = 4 * request.length;
    parts = {};
    if (request.kind == WaitCfgWrite) begin
      completion_t part;
      part.header = '0;
      part.header.kind = KindCpl;
      part.header.requester_id = OwnId;
      part.header.completer_id = PartnerId;
      part.header.tag = TagWidth'(request.tag);
      part.header.byte_count = 12'd4;
      part.stamp = '0;
      parts.push_back(part);
      return;
    end
    while (start < total) begin
      completion_t part;
      int unsigned address = base + start;
      int unsigned boundary = ((address / 64) + 1) * 64;
      int unsigned finish = total;
      int unsigned boundaries = (base + total - 1) / 64 - address / 64;
      if (boundaries > 0 && parts.size() + 1 < max_parts && $urandom_range(0, 2) != 0) begin
        finish = boundary + 64 * $urandom_range(0, boundaries - 1) - base;
      end
      part.header = '0;
      part.header.kind = KindCplData;
      part.header.requester_id = OwnId;
      part.header.completer_id = PartnerId;
      part.header.tag = TagWidth'(request.tag);
      part.header.length = LengthWidth'((finish - start) / 4);
      part.header.byte_count = ByteCountWidth'((start == 0) ? request.byte_count
          : request.byte_count + lead - start);
      part.header.lower_address = 7'((start == 0) ? request.address : address);
      part.header.ro = request.ro;
      part.header.ido = request.ido;
      part.stamp = '0;
      part.payload = new[finish - start];
      foreach (part.payload[i]) part.payload[i] = request.data[start+i];
      parts.push_back(part);
      start = finish;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Completion drivers
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(negedge clk);
      if (!cpl_hdr_valid && header_queue.size() != 0) begin
        cpl_hdr_valid = 1'b1;
        cpl_hdr = header_queue[0].header;
        cpl_stamp = header_queue[0].stamp;
      end
      @(posedge clk);
      if (cpl_hdr_valid && cpl_hdr_ready) begin
        header_accept_cycle = cycle;
        if (header_queue[0].payload.size() != 0) beat_queue.push_back(header_queue[0]);
        void'(header_queue.pop_front());
        #1 cpl_hdr_valid = 1'b0;
      end
    end
  end

  initial begin
    static int unsigned offset = 0;
    forever begin
      @(negedge clk);
      if (!cpl_beat_valid && beat_queue.size() != 0 && $urandom_range(
              1, 100
          ) <= beat_valid_percent) begin
        automatic int unsigned size = beat_queue[0].payload.size();
        cpl_beat = '0;
        for (int i = 0; i < WideBytes && offset + i < size; i++) begin
          cpl_beat.data[8*i+:8] = beat_queue[0].payload[offset+i];
        end
        cpl_beat.bytes = 8'((size - offset > WideBytes) ? WideBytes : size - offset);
        cpl_beat.first = (offset == 0);
        cpl_beat.last  = (offset + WideBytes >= size);
        cpl_beat_valid = 1'b1;
      end
      @(posedge clk);
      if (cpl_beat_valid && cpl_beat_ready) begin
        offset += WideBytes;
        if (cpl_beat.last) begin
          offset = 0;
          void'(beat_queue.pop_front());
        end
        #1 cpl_beat_valid = 1'b0;
      end
    end
  end

  task automatic send(input completion_t part);
    header_queue.push_back(part);
  endtask

  task automatic send_all(input completion_t parts[$]);
    foreach (parts[i]) header_queue.push_back(parts[i]);
  endtask

  task automatic drain_completions();
    while (header_queue.size() != 0 || beat_queue.size() != 0 || cpl_hdr_valid || cpl_beat_valid)
      @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Return monitor, against the requests in grant order
  // ---------------------------------------------------------------------------
  initial begin
    static int unsigned beat_number = 0;
    forever begin
      @(negedge clk);
      host_return_ready = ($urandom_range(1, 100) <= ready_percent);
      @(posedge clk);
      if (host_return_valid && host_return_ready) begin
        if (watch_beats) begin
          if (beats_seen == 0) first_beat_cycle = cycle;
          last_beat_cycle = cycle;
          beats_seen++;
        end
        if (grant_order.size() == 0) begin
          check(1'b0, "return with no request outstanding");
        end else begin
          automatic request_t request = requests[grant_order[0]];
          automatic int unsigned total = 4 * request.length;
          automatic int unsigned beats = (request.length == 0) ? 1 : (request.length + 15) / 16;
          automatic int unsigned expected_bytes;
          automatic bit data_ok = 1'b1;
          expected_bytes = (total - 64 * beat_number > 64) ? 64 : total - 64 * beat_number;
          check(host_return.tag == TagWidth'(request.tag), $sformatf(
                "return tag %0d, expected %0d", host_return.tag, request.tag));
          check(host_return.beat.first == (beat_number == 0), "first flag");
          check(host_return.beat.last == (beat_number == beats - 1), "last flag");
          check(32'(host_return.beat.bytes) == expected_bytes, $sformatf(
                "beat bytes %0d, expected %0d", host_return.beat.bytes, expected_bytes));
          if (request.outcome == ExpectData) begin
            check(!host_return.error, $sformatf("unexpected error on tag %0d", request.tag));
          end else if (request.outcome == ExpectError) begin
            check(host_return.error, $sformatf("missing error on tag %0d", request.tag));
          end
          if (beat_number == 0) begin
            requests[grant_order[0]].returned_error = host_return.error;
          end else begin
            check(host_return.error == requests[grant_order[0]].returned_error,
                  "error flag changed within a request");
          end
          if (!host_return.error) begin
            for (int i = 0; i < int'(expected_bytes); i++) begin
              if (host_return.beat.data[8*i+:8] !== request.data[64*beat_number+i]) data_ok = 1'b0;
            end
            check(data_ok, $sformatf("data of tag %0d beat %0d", request.tag, beat_number));
          end
          beat_number++;
          if (beat_number == beats) begin
            requests[grant_order[0]].returned = 1'b1;
            beat_number = 0;
            void'(grant_order.pop_front());
          end
        end
      end
    end
  end

  task automatic wait_returned(input int unsigned limit = 200000);
    int unsigned waited = 0;
    while (grant_order.size() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(grant_order.size() == 0, $sformatf("%0d requests never returned", grant_order.size()));
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_single_reads();
    int index;
    completion_t parts[$];
    for (int n = 0; n < 40; n++) begin
      issue(WaitMemRead, $urandom_range(1, 128), 4 * $urandom_range(0, 1023), ExpectData, index);
      split(index, parts, 1);
      send_all(parts);
    end
    issue(WaitCfgWrite, 0, 0, ExpectData, index);
    split(index, parts);
    send_all(parts);
    issue(WaitCfgRead, 1, 0, ExpectData, index);
    split(index, parts);
    send_all(parts);
    wait_returned();
  endtask

  task automatic test_all_tags();
    int index;
    int indices[$];
    completion_t parts[$];
    completion_t pool[$][$];
    bit seen[256];
    foreach (seen[i]) seen[i] = 1'b0;
    for (int n = 0; n < 256; n++) begin
      issue(WaitMemRead, $urandom_range(1, 16), 4 * $urandom_range(0, 15), ExpectData, index);
      indices.push_back(index);
      check(!seen[requests[index].tag], "tag granted twice");
      seen[requests[index].tag] = 1'b1;
    end

    // A 257th request finds no tag
    @(negedge clk);
    tag_request_valid = 1'b1;
    tag_request.kind = WaitMemRead;
    tag_request.length = 1;
    tag_request.byte_count = 4;
    tag_request.lower_address = 0;
    tag_request.ro = 0;
    tag_request.ido = 0;
    begin
      bit granted = 1'b0;
      repeat (50) begin
        @(posedge clk);
        if (tag_request_ready) granted = 1'b1;
      end
      check(!granted, "grant with every tag outstanding");
    end
    @(negedge clk);
    tag_request_valid = 1'b0;

    // Completions interleaved across tags in random order
    foreach (indices[i]) begin
      split(indices[i], parts);
      pool.push_back(parts);
    end
    while (pool.size() != 0) begin
      int pick = $urandom_range(0, pool.size() - 1);
      send(pool[pick][0]);
      void'(pool[pick].pop_front());
      if (pool[pick].size() == 0) pool.delete(pick);
    end
    wait_returned();
  endtask

  task automatic test_multi_completion_random(input int unsigned rounds);
    int index;
    completion_t parts[$];
    completion_t pool[$][$];
    for (int round = 0; round < int'(rounds); round++) begin
      for (int n = 0; n < 40; n++) begin
        issue(WaitMemRead, $urandom_range(1, 128), 4 * $urandom_range(0, 4095), ExpectData, index);
        split(index, parts, 6);
        pool.push_back(parts);
      end
      while (pool.size() != 0) begin
        int pick = $urandom_range(0, pool.size() - 1);
        send(pool[pick][0]);
        void'(pool[pick].pop_front());
        if (pool[pick].size() == 0) pool.delete(pick);
      end
      wait_returned();
    end
  endtask

  // Reads that start or end inside a DW. The last completion carries the whole final DW, up to
  // three bytes past the byte count, which is legal (TLP headers, rule M9).
  task automatic test_partial_dword_reads();
    int index;
    completion_t parts[$];
    int unsigned before_unexpected = count_unexpected;
    int unsigned before_length = count_length;
    int unsigned fixed_offsets[$] = '{0, 0, 3, 0, 1, 2, 3, 0, 1, 2};
    int unsigned fixed_sizes[$] = '{1, 2, 2, 5, 3, 2, 1, 4, 1, 7};
    foreach (fixed_offsets[i]) begin
      int unsigned address = 32'h60000 + fixed_offsets[i];
      issue(WaitMemRead, (fixed_offsets[i] + fixed_sizes[i] + 3) / 4, address, ExpectData, index,
            1'b0, 1'b0, fixed_sizes[i]);
      split(index, parts, 1);
      send_all(parts);
    end
    wait_returned();
    for (int n = 0; n < 120; n++) begin
      int unsigned address = $urandom_range(0, 4095);
      int unsigned size = $urandom_range(1, 509);
      issue(WaitMemRead, ((address % 4) + size + 3) / 4, address, ExpectData, index, 1'b0, 1'b0,
            size);
      split(index, parts, 6);
      send_all(parts);
      if (n % 20 == 19) wait_returned();
    end
    wait_returned();
    wait_cycles(10);
    check(count_unexpected == before_unexpected && count_length == before_length, $sformatf(
          "partial DW reads raised %0d unexpected and %0d length errors",
          count_unexpected - before_unexpected,
          count_length - before_length
          ));
  endtask

  task automatic test_unexpected_and_duplicate();
    int index;
    int unsigned before_count;
    completion_t parts[$];
    completion_t stray;
    ikr_tlp_hdr_t reported[$];

    // A tag with no request
    before_count = count_unexpected;
    logged_headers.delete();
    headerless_reports = 0;
    stray.header = '0;
    stray.stamp = '0;
    stray.payload = new[32];
    stray.header.kind = KindCplData;
    stray.header.requester_id = OwnId;
    stray.header.tag = 8'd77;
    stray.header.length = 8;
    stray.header.byte_count = 32;
    send(stray);
    reported.push_back(stray.header);
    drain_completions();
    wait_cycles(10);
    check(count_unexpected == before_count + 1, "completion for a free tag not flagged");

    // Another requester's completion, then a duplicate of a first part
    issue(WaitMemRead, 64, 32'h40, ExpectData, index);
    split(index, parts, 1);
    stray = parts[0];
    stray.header.requester_id = 16'h0999;
    stray.header.length = 16;
    stray.payload = new[64];
    send(stray);
    reported.push_back(stray.header);
    issue(WaitMemRead, 48, 32'h1000, ExpectData, index);
    begin
      completion_t pieces[$];
      request_t request = requests[index];
      completion_t first;
      completion_t second;
      first.header = '0;
      first.header.kind = KindCplData;
      first.header.requester_id = OwnId;
      first.header.completer_id = PartnerId;
      first.header.tag = TagWidth'(request.tag);
      first.header.length = 16;
      first.header.byte_count = 192;
      first.header.lower_address = 7'h00;
      first.stamp = '0;
      first.payload = new[64];
      foreach (first.payload[i]) first.payload[i] = request.data[i];
      second = first;
      second.header.length = 32;
      second.header.byte_count = 128;
      second.header.lower_address = 7'h40;
      second.payload = new[128];
      foreach (second.payload[i]) second.payload[i] = request.data[64+i];
      send(first);
      send(first);
      reported.push_back(first.header);
      send(second);
    end
    send_all(parts);
    drain_completions();
    wait_returned();
    check(count_unexpected == before_count + 3, $sformatf(
          "foreign and duplicate completions, %0d events", count_unexpected - before_count));
    check_logged(reported, "unexpected and duplicate");
  endtask

  task automatic test_wrong_length_and_reuse();
    int index;
    int other;
    completion_t parts[$];
    completion_t bad;
    int unsigned before_unexpected;
    int unsigned before_length;
    int unsigned bad_tag;

    // A read in three parts; the first part claims a byte count that is too small
    issue(WaitMemRead, 48, 32'h2000, ExpectError, index);
    bad_tag = requests[index].tag;
    split(index, parts, 1);
    parts = {};
    begin
      request_t request = requests[index];
      for (int part = 0; part < 3; part++) begin
        completion_t piece;
        piece.header = '0;
        piece.header.kind = KindCplData;
        piece.header.requester_id = OwnId;
        piece.header.completer_id = PartnerId;
        piece.header.tag = TagWidth'(bad_tag);
        piece.header.length = 16;
        piece.header.byte_count = ByteCountWidth'(192 - 64 * part);
        piece.header.lower_address = 7'(64 * part);
        piece.stamp = '0;
        piece.payload = new[64];
        foreach (piece.payload[i]) piece.payload[i] = request.data[64*part+i];
        parts.push_back(piece);
      end
    end
    bad = parts[0];
    bad.header.byte_count = 150;
    before_length = count_length;
    send(bad);
    drain_completions();
    wait_returned();
    check(count_length == before_length + 1, "wrong byte count not flagged");

    // Heavy reuse while the tag is quarantined
    watch_tag = 1'b1;
    watched_tag = bad_tag;
    watched_grants = 0;
    for (int n = 0; n < 600; n++) begin
      completion_t pieces[$];
      issue(WaitMemRead, $urandom_range(1, 32), 4 * $urandom_range(0, 255), ExpectData, other);
      split(other, pieces);
      send_all(pieces);
      if (n % 40 == 39) wait_returned();
    end
    wait_returned();
    check(watched_grants == 0, "quarantined tag granted again");

    // The partner's late parts of the old read are dropped
    before_unexpected = count_unexpected;
    send(parts[1]);
    send(parts[2]);
    drain_completions();
    wait_cycles(20);
    check(count_unexpected == before_unexpected + 2, "late parts of a failed read not dropped");
    check(grant_order.size() == 0, "late parts produced a return");

    // After the quarantine period the tag comes back
    wait_cycles(3 * LongTimeoutUs * TickCycles);
    for (int n = 0; n < 300 && watched_grants == 0; n++) begin
      completion_t pieces[$];
      issue(WaitMemRead, 1, 0, ExpectData, other);
      split(other, pieces);
      send_all(pieces);
      wait_returned();
    end
    check(watched_grants != 0, "quarantined tag never freed");
    watch_tag = 1'b0;
  endtask

  // The completion arrives one cycle after the timeout has fired
  task automatic test_completion_after_timeout();
    int index;
    completion_t parts[$];
    int unsigned before_timeout = count_timeout;
    int unsigned before_unexpected = count_unexpected;
    issue(WaitMemRead, 16, 32'h300, ExpectError, index);
    split(index, parts, 1);
    while (count_timeout == before_timeout) @(posedge clk);
    send(parts[0]);
    drain_completions();
    check(header_accept_cycle - last_timeout_cycle <= 2, $sformatf(
          "completion taken %0d cycles after the timeout", header_accept_cycle - last_timeout_cycle
          ));
    wait_returned();
    wait_cycles(10);
    check(count_unexpected == before_unexpected + 1, "late completion not dropped");
    check(count_timeout == before_timeout + 1, "timeout not raised once");
  endtask

  // Completions around the timeout resolve to exactly one outcome
  task automatic test_timeout_race();
    int index;
    completion_t parts[$];
    longint unsigned grant_cycle;
    longint unsigned timeout_delay;
    int unsigned before_timeout;
    int unsigned before_unexpected;
    int unsigned completions_won;
    int unsigned timeouts_won;

    // Calibrate the timeout delay at a fixed tick phase
    while (cycle % TickCycles != 3) @(posedge clk);
    before_timeout = count_timeout;
    issue(WaitMemRead, 4, 32'h80, ExpectError, index);
    grant_cycle = cycle;
    while (count_timeout == before_timeout) @(posedge clk);
    timeout_delay = last_timeout_cycle - grant_cycle;
    wait_returned();
    check(timeout_delay >= TimeoutUs * TickCycles && timeout_delay <= (TimeoutUs + 2) * TickCycles,
          $sformatf("timeout after %0d cycles", timeout_delay));

    completions_won = 0;
    timeouts_won = 0;
    for (int shift = -6; shift <= 4; shift++) begin
      bit timed_out;
      bit dropped;
      while (cycle % TickCycles != 3) @(posedge clk);
      before_timeout = count_timeout;
      before_unexpected = count_unexpected;
      issue(WaitMemRead, 4, 32'h80, ExpectEither, index);
      grant_cycle = cycle;
      split(index, parts, 1);
      while (longint'(cycle) + 4 < longint'(grant_cycle + timeout_delay) + longint'(shift)) begin
        @(posedge clk);
      end
      send(parts[0]);
      wait_returned();
      wait_cycles(10);
      timed_out = (count_timeout != before_timeout);
      dropped   = (count_unexpected != before_unexpected);
      check(timed_out == dropped, $sformatf(
            "shift %0d: timeout %0d, dropped %0d", shift, timed_out, dropped));
      check(requests[index].returned_error == timed_out, $sformatf(
            "shift %0d: return error %0d, timeout %0d",
            shift,
            requests[index].returned_error,
            timed_out
            ));
      if (timed_out) timeouts_won++;
      else completions_won++;
    end
    check(completions_won != 0 && timeouts_won != 0, $sformatf(
          "race sweep saw %0d completions and %0d timeouts", completions_won, timeouts_won));
  endtask

  task automatic test_status_and_kind();
    int index;
    completion_t parts[$];
    completion_t failure;
    int unsigned before_status = count_status;
    int unsigned before_length = count_length;
    ikr_tlp_hdr_t reported[$];
    logged_headers.delete();
    headerless_reports = 0;
    issue(WaitMemRead, 8, 32'h10, ExpectError, index);
    split(index, parts, 1);
    failure = parts[0];
    failure.header.kind = KindCpl;
    failure.header.length = 0;
    failure.header.status = CplUnsupported;
    failure.payload = new[0];
    send(failure);
    reported.push_back(failure.header);
    issue(WaitMemRead, 8, 32'h10, ExpectError, index);
    split(index, parts, 1);
    failure = parts[0];
    failure.header.kind = KindCpl;
    failure.header.length = 0;
    failure.payload = new[0];
    send(failure);
    reported.push_back(failure.header);
    drain_completions();
    wait_returned();
    wait_cycles(10);
    check(count_status == before_status + 1, "status error not flagged");
    check(count_length == before_length + 1, "Cpl without data for a read not flagged");
    check_logged(reported, "status and kind");
  endtask

  task automatic test_release_order();
    int index;
    completion_t parts[$];
    b_count_total = 16'd100;
    issue(WaitMemRead, 4, 32'h0, ExpectData, index);
    split(index, parts, 1);
    parts[0].stamp.total = 16'd105;
    send_all(parts);
    drain_completions();
    wait_cycles(40);
    check(grant_order.size() == 1, "read released before its writes completed");
    @(negedge clk);
    b_count_total = 16'd105;
    wait_returned(100);

    // Relaxed ordering passes; ID-based ordering waits on its own bucket only
    issue(WaitMemRead, 4, 32'h0, ExpectData, index, 1'b1, 1'b0);
    split(index, parts, 1);
    parts[0].stamp.total = 16'd200;
    send_all(parts);
    wait_returned(200);
    issue(WaitMemRead, 4, 32'h0, ExpectData, index, 1'b0, 1'b1);
    split(index, parts, 1);
    parts[0].stamp.total = 16'd200;
    parts[0].stamp.bucket = 3'd3;
    parts[0].stamp.bucket_count = 16'd7;
    send_all(parts);
    drain_completions();
    wait_cycles(40);
    check(grant_order.size() == 1, "ID-ordered read passed its bucket");
    @(negedge clk);
    b_count_bucket[3] = 16'd7;
    wait_returned(100);

    // RO on only one of request and completion waits for every earlier write
    for (int which = 0; which < 2; which++) begin
      issue(WaitMemRead, 4, 32'h0, ExpectData, index, which == 0, 1'b0);
      split(index, parts, 1);
      parts[0].header.ro   = (which == 1);
      parts[0].stamp.total = 16'(300 + 100 * which);
      send_all(parts);
      drain_completions();
      wait_cycles(40);
      check(
          grant_order.size() == 1, $sformatf(
          "read with RO on the %s only passed earlier writes", which == 0 ? "request" : "completion"
          ));
      @(negedge clk);
      b_count_total = 16'(300 + 100 * which);
      wait_returned(100);
    end

    // RO and IDO on the request, IDO alone on the completion, waits on its bucket
    issue(WaitMemRead, 4, 32'h0, ExpectData, index, 1'b1, 1'b1);
    split(index, parts, 1);
    parts[0].header.ro = 1'b0;
    parts[0].stamp.total = 16'd500;
    parts[0].stamp.bucket = 3'd5;
    parts[0].stamp.bucket_count = 16'd9;
    send_all(parts);
    drain_completions();
    wait_cycles(40);
    check(grant_order.size() == 1, "read with IDO and RO on the request only passed its bucket");
    @(negedge clk);
    b_count_bucket[5] = 16'd9;
    wait_returned(100);
  endtask

  // A one-cycle containment right after a grant, with the tag's completion arriving a few cycles
  // later: the flush ends the request, and the completion finds the tag no longer waiting
  task automatic test_short_flush();
    int index;
    int unsigned before_count;
    completion_t parts[$];
    for (int unsigned delay = 0; delay < 6; delay++) begin
      before_count = count_unexpected;
      issue(WaitMemRead, 4, 0, ExpectError, index);
      split(index, parts, 1);
      contained = 1'b1;
      fork
        begin
          @(negedge clk);
          contained = 1'b0;
        end
        begin
          repeat (delay) @(negedge clk);
          send_all(parts);
        end
      join
      drain_completions();
      wait_returned(1000);
      wait_cycles(10);
      check(count_unexpected == before_count + 1, $sformatf(
            "completion %0d cycles after a one-cycle flush counted %0d unexpected",
            delay,
            count_unexpected - before_count
            ));
    end
    logged_headers.delete();
    headerless_reports = 0;
    check(idle, "not idle after the short flushes");
  endtask

  task automatic test_containment_flush();
    int index;
    completion_t parts[$];
    for (int n = 0; n < 30; n++) begin
      issue(WaitMemRead, $urandom_range(1, 128), 4 * $urandom_range(0, 63), ExpectError, index);
    end
    split(index, parts, 1);
    ready_percent = 100;
    watch_beats = 1'b1;
    beats_seen = 0;
    @(negedge clk);
    contained = 1'b1;
    wait_returned(3000);
    check(beats_seen != 0 && last_beat_cycle - first_beat_cycle + 1 == beats_seen, $sformatf(
          "flush took %0d cycles for %0d beats", last_beat_cycle - first_beat_cycle + 1, beats_seen
          ));
    check(!tag_request_ready, "grant while contained");
    wait_cycles(10);
    check(idle, "not idle after the flush");
    watch_beats = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    control = '0;
    control.requester_id = OwnId;
    control.cpl_timeout_us = 16'(LongTimeoutUs);
    control.flood_limit = 16'd0;
    tag_request = '0;
    cpl_hdr = '0;
    cpl_stamp = '0;
    cpl_beat = '0;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (300) @(posedge clk);

    $display("test_single_reads");
    test_single_reads();
    $display("test_all_tags");
    test_all_tags();
    ready_percent = 70;
    beat_valid_percent = 80;
    $display("test_multi_completion_random");
    test_multi_completion_random(6);
    ready_percent = 100;
    beat_valid_percent = 100;
    $display("test_partial_dword_reads");
    test_partial_dword_reads();
    $display("test_unexpected_and_duplicate");
    test_unexpected_and_duplicate();
    $display("test_status_and_kind");
    test_status_and_kind();
    $display("test_release_order");
    test_release_order();
    $display("test_wrong_length_and_reuse");
    test_wrong_length_and_reuse();
    control.cpl_timeout_us = 16'(TimeoutUs);
    wait_cycles(10);
    $display("test_completion_after_timeout");
    test_completion_after_timeout();
    $display("test_timeout_race");
    test_timeout_race();
    check(idle, "not idle with nothing outstanding");
    $display("test_short_flush");
    test_short_flush();
    $display("test_containment_flush");
    test_containment_flush();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  initial begin
    #200000000;
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
