// Receive path testbench: receive queues and the DMA AXI4 master against an AXI memory
`timescale 1ns / 100ps
module ikr_rx_path_tb;
  import ikr_pkg::*;

  localparam ikr_cfg_t Cfg = IkrDefaultCfg;
  localparam longint unsigned WriteRegion = 64'h0000_0001_0000_0000;
  localparam longint unsigned ReadRegion = 64'h0000_0002_0000_0000;
  localparam longint unsigned MsiBase = WriteRegion + 64'h8_0000;
  localparam longint unsigned MsiLimit = MsiBase + 64'hFF;
  localparam logic [IdWidth-1:0] OwnId = 16'h00A5;

  class write_c;
    ikr_tlp_hdr_t hdr;
    logic [7:0] payload[$];
    bit fenced;
    longint unsigned stored_cycle;
  endclass

  class read_c;
    ikr_tlp_hdr_t hdr;
    ikr_stamp_t stamp;
    bit error;
  endclass

  class completion_c;
    ikr_tlp_hdr_t hdr;
    logic [7:0] payload[$];
  endclass

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  ikr_port_control_t control;
  logic contained = 1'b0;
  ikr_axi_req_t axi_req;
  ikr_axi_resp_t axi_resp;
  logic [31:0] posted_dropped;
  logic rx_p_hdr_valid = 1'b0;
  logic rx_p_hdr_ready;
  ikr_tlp_hdr_t rx_p_hdr = '0;
  logic rx_p_beat_valid = 1'b0;
  logic rx_p_beat_ready;
  ikr_wide_beat_t rx_p_beat = '0;
  logic rx_np_valid = 1'b0;
  logic rx_np_ready;
  ikr_tlp_hdr_t rx_np_hdr = '0;
  ikr_stamp_t rx_np_stamp = '0;
  logic dma_p_hdr_valid;
  logic dma_p_hdr_ready;
  ikr_tlp_hdr_t dma_p_hdr;
  logic dma_p_beat_valid;
  logic dma_p_beat_ready;
  ikr_beat_t dma_p_beat;
  logic dma_np_valid;
  logic dma_np_ready;
  ikr_tlp_hdr_t dma_np_hdr;
  ikr_stamp_t dma_np_stamp;
  logic cpl_reserve_valid;
  logic cpl_reserve_ready;
  logic [$clog2(MaxPayloadBytes/BeatBytes):0] cpl_reserve_beats;
  logic cpl_hdr_valid;
  logic cpl_hdr_ready;
  ikr_tlp_hdr_t cpl_hdr;
  logic cpl_beat_valid;
  logic cpl_beat_ready;
  ikr_beat_t cpl_beat;
  logic [StampWidth-1:0] b_count_total;
  logic [BucketCount-1:0][StampWidth-1:0] b_count_bucket;
  logic idle;
  logic tx_tlp_hdr_valid;
  logic tx_tlp_hdr_ready = 1'b0;
  ikr_tlp_hdr_t tx_tlp_hdr;
  logic tx_tlp_beat_valid;
  logic tx_tlp_beat_ready = 1'b0;
  ikr_beat_t tx_tlp_beat;
  logic tx_consume_valid;
  ikr_class_e tx_consume_class;
  logic [DataCreditWidth-1:0] tx_consume_data;
  logic [2:0] tx_class_waiting;
  logic host_p_hdr_ready;
  logic host_p_beat_ready;
  logic host_np_ready;
  logic ur_ready;
  logic rx_release_valid;
  ikr_class_e rx_release_class;
  logic [DataCreditWidth-1:0] rx_release_data;

  ikr_order_queues #(
      .Cfg(Cfg)
  ) u_queues (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_up           (1'b1),
      .tlp_enable        (1'b1),
      .contained         (contained),
      .posted_dropped    (posted_dropped),
      .host_p_hdr_valid  (1'b0),
      .host_p_hdr_ready  (host_p_hdr_ready),
      .host_p_hdr        ('0),
      .host_p_beat_valid (1'b0),
      .host_p_beat_ready (host_p_beat_ready),
      .host_p_beat       ('0),
      .host_np_valid     (1'b0),
      .host_np_ready     (host_np_ready),
      .host_np_hdr       ('0),
      .host_np_data      ('0),
      .cpl_reserve_valid (cpl_reserve_valid),
      .cpl_reserve_ready (cpl_reserve_ready),
      .cpl_reserve_beats (cpl_reserve_beats),
      .cpl_hdr_valid     (cpl_hdr_valid),
      .cpl_hdr_ready     (cpl_hdr_ready),
      .cpl_hdr           (cpl_hdr),
      .cpl_beat_valid    (cpl_beat_valid),
      .cpl_beat_ready    (cpl_beat_ready),
      .cpl_beat          (cpl_beat),
      .ur_valid          (1'b0),
      .ur_ready          (ur_ready),
      .ur_hdr            ('0),
      .tx_tlp_hdr_valid  (tx_tlp_hdr_valid),
      .tx_tlp_hdr_ready  (tx_tlp_hdr_ready),
      .tx_tlp_hdr        (tx_tlp_hdr),
      .tx_tlp_beat_valid (tx_tlp_beat_valid),
      .tx_tlp_beat_ready (tx_tlp_beat_ready),
      .tx_tlp_beat       (tx_tlp_beat),
      .tx_credit_room    ('0),
      .tx_header_infinite(3'b111),
      .tx_data_infinite  (3'b111),
      .tx_consume_valid  (tx_consume_valid),
      .tx_consume_class  (tx_consume_class),
      .tx_consume_data   (tx_consume_data),
      .tx_class_waiting  (tx_class_waiting),
      .rx_p_hdr_valid    (rx_p_hdr_valid),
      .rx_p_hdr_ready    (rx_p_hdr_ready),
      .rx_p_hdr          (rx_p_hdr),
      .rx_p_beat_valid   (rx_p_beat_valid),
      .rx_p_beat_ready   (rx_p_beat_ready),
      .rx_p_beat         (rx_p_beat),
      .rx_np_valid       (rx_np_valid),
      .rx_np_ready       (rx_np_ready),
      .rx_np_hdr         (rx_np_hdr),
      .rx_np_stamp       (rx_np_stamp),
      .dma_p_hdr_valid   (dma_p_hdr_valid),
      .dma_p_hdr_ready   (dma_p_hdr_ready),
      .dma_p_hdr         (dma_p_hdr),
      .dma_p_beat_valid  (dma_p_beat_valid),
      .dma_p_beat_ready  (dma_p_beat_ready),
      .dma_p_beat        (dma_p_beat),
      .dma_np_valid      (dma_np_valid),
      .dma_np_ready      (dma_np_ready),
      .dma_np_hdr        (dma_np_hdr),
      .dma_np_stamp      (dma_np_stamp),
      .rx_release_valid  (rx_release_valid),
      .rx_release_class  (rx_release_class),
      .rx_release_data   (rx_release_data)
  );

  ikr_axi_master_bridge #(
      .Cfg(Cfg)
  ) u_bridge (
      .clk              (clk),
      .rst_n            (rst_n),
      .control          (control),
      .contained        (contained),
      .axi_req          (axi_req),
      .axi_resp         (axi_resp),
      .dma_p_hdr_valid  (dma_p_hdr_valid),
      .dma_p_hdr_ready  (dma_p_hdr_ready),
      .dma_p_hdr        (dma_p_hdr),
      .dma_p_beat_valid (dma_p_beat_valid),
      .dma_p_beat_ready (dma_p_beat_ready),
      .dma_p_beat       (dma_p_beat),
      .dma_np_valid     (dma_np_valid),
      .dma_np_ready     (dma_np_ready),
      .dma_np_hdr       (dma_np_hdr),
      .dma_np_stamp     (dma_np_stamp),
      .cpl_reserve_valid(cpl_reserve_valid),
      .cpl_reserve_ready(cpl_reserve_ready),
      .cpl_reserve_beats(cpl_reserve_beats),
      .cpl_hdr_valid    (cpl_hdr_valid),
      .cpl_hdr_ready    (cpl_hdr_ready),
      .cpl_hdr          (cpl_hdr),
      .cpl_beat_valid   (cpl_beat_valid),
      .cpl_beat_ready   (cpl_beat_ready),
      .cpl_beat         (cpl_beat),
      .b_count_total    (b_count_total),
      .b_count_bucket   (b_count_bucket),
      .idle             (idle)
  );

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  int unsigned errors;
  logic [7:0] expected_memory[longint unsigned];
  write_c writes_sent[$];  // accepted by the receive queue, in order
  write_c write_beat_queue[$];
  read_c reads_sent[$];
  int unsigned aw_count;
  int unsigned b_count;
  int unsigned bucket_b[BucketCount];
  int unsigned writes_bucket[BucketCount];
  int unsigned ar_count;
  int unsigned reads_checked;
  int unsigned write_target;
  int unsigned read_target;
  int unsigned error_percent;
  int unsigned ready_percent;
  int unsigned released_posted;
  int unsigned released_posted_data;
  int unsigned released_non_posted;
  int unsigned expected_posted_data;
  longint unsigned first_aw_cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog, about twenty times a passing run, so that a design that never answers
  // ends the run instead of the wall clock
  localparam longint unsigned WatchdogCycles = 200_000;

  initial begin
    wait (cycle >= WatchdogCycles);
    $display("FAIL watchdog: %0d cycles passed", WatchdogCycles);
    $fatal(1, "receive path testbench watchdog");
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic int unsigned low_bit(logic [3:0] enables);
    for (int index = 0; index < 4; index++) begin
      if (enables[index]) return index;
    end
    return 0;
  endfunction

  function automatic int unsigned high_bit(logic [3:0] enables);
    for (int index = 3; index >= 0; index--) begin
      if (enables[index]) return index;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Receive checker stand-in
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(negedge clk);
      if (!rx_p_hdr_valid && rst_n && (writes_sent.size() < write_target) && ($urandom_range(
              0, 99
          ) < 30)) begin
        automatic write_c write = new();
        automatic int unsigned length = $urandom_range(1, 128);
        automatic longint unsigned address;
        automatic int unsigned choice = $urandom_range(0, 9);
        if (choice == 0) begin
          address = MsiBase + 4 * $urandom_range(0, 60);
          length  = $urandom_range(1, 4);
        end else begin
          address = WriteRegion + 4096 * $urandom_range(0, 15) + 4 * $urandom_range(0, 1023);
          if ((address % 4096) + 4 * length > 4096) begin
            length = (4096 - (address % 4096)) / 4;
          end
        end
        write.hdr = '0;
        write.hdr.kind = KindMemWrite;
        write.hdr.length = LengthWidth'(length);
        write.hdr.address = address;
        write.hdr.ro = $urandom_range(0, 1);
        write.hdr.requester_id = 16'($urandom_range(0, 15));
        write.hdr.first_be = 4'($urandom_range(1, 15));
        write.hdr.last_be = (length > 1) ? 4'($urandom_range(1, 15)) : 4'h0;
        write.fenced = (address >= MsiBase && address <= MsiLimit)
            || (control.write_fence && !write.hdr.ro);
        for (int index = 0; index < 4 * length; index++) begin
          write.payload.push_back(8'($urandom));
        end
        rx_p_hdr <= write.hdr;
        rx_p_hdr_valid <= 1'b1;
        #0.5;
        while (!rx_p_hdr_ready) begin
          @(negedge clk);
          #0.5;
        end
        writes_sent.push_back(write);
        writes_bucket[write.hdr.requester_id[2:0]]++;
        write_beat_queue.push_back(write);
        expected_posted_data += (length + 3) / 4;
        for (int index = 0; index < 4 * length; index++) begin
          automatic int unsigned dword = index / 4;
          automatic
          logic [3:0]
          enables = (dword == 0) ? write.hdr.first_be :
              (dword == length - 1) ? write.hdr.last_be : 4'hF;
          if (enables[index%4]) begin
            expected_memory[address+index] = write.payload[index];
          end
        end
        @(negedge clk);
        rx_p_hdr_valid <= 1'b0;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      rx_p_beat_valid <= 1'b0;
      if (write_beat_queue.size() != 0) begin
        automatic write_c write = write_beat_queue.pop_front();
        automatic int unsigned total = write.payload.size();
        automatic int unsigned beats = (total + 127) / 128;
        automatic logic [WideWidth-1:0] wide_data;
        for (int beat = 0; beat < beats; beat++) begin
          while ($urandom_range(
              0, 99
          ) >= 85) begin
            rx_p_beat_valid <= 1'b0;
            @(negedge clk);
          end
          for (int lane = 0; lane < 128; lane++) begin
            wide_data[8*lane+:8] = (128 * beat + lane < total) ? write.payload[128*beat+lane] :
                8'hEE;
          end
          rx_p_beat.data  <= wide_data;
          rx_p_beat.bytes <= 8'((total - 128 * beat > 128) ? 128 : total - 128 * beat);
          rx_p_beat.first <= (beat == 0);
          rx_p_beat.last  <= (beat == beats - 1);
          rx_p_beat_valid <= 1'b1;
          #0.5;
          while (!rx_p_beat_ready) begin
            @(negedge clk);
            #0.5;
          end
          if (beat == beats - 1) begin
            write.stored_cycle = cycle;
          end
          @(negedge clk);
        end
        rx_p_beat_valid <= 1'b0;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      rx_np_valid <= 1'b0;
      if (rst_n && (reads_sent.size() < read_target) && ($urandom_range(0, 99) < 15)) begin
        automatic read_c read = new();
        automatic int unsigned length = $urandom_range(1, 128);
        automatic
        longint unsigned
        address = ReadRegion + 4096 * $urandom_range(
            0, 15
        ) + 4 * $urandom_range(
            0, 1023
        );
        if ((address % 4096) + 4 * length > 4096) begin
          length = (4096 - (address % 4096)) / 4;
        end
        read.hdr = '0;
        read.hdr.kind = KindMemRead;
        read.hdr.length = LengthWidth'(length);
        read.hdr.address = address;
        read.hdr.ro = $urandom_range(0, 1);
        read.hdr.ido = $urandom_range(0, 1);
        read.hdr.ns = $urandom_range(0, 1);
        read.hdr.requester_id = 16'($urandom_range(0, 15));
        read.hdr.tag = 8'(reads_sent.size());
        read.hdr.first_be = 4'($urandom_range(0, 15));
        read.hdr.last_be = (length > 1) ? 4'($urandom_range(1, 15)) : 4'h0;
        if (length > 1 && read.hdr.first_be == 0) begin
          read.hdr.first_be = 4'hF;
        end
        rx_np_hdr <= read.hdr;
        read.stamp.total = StampWidth'(writes_sent.size());
        read.stamp.bucket = read.hdr.requester_id[2:0];
        read.stamp.bucket_count = StampWidth'(writes_bucket[read.hdr.requester_id[2:0]]);
        rx_np_stamp <= read.stamp;
        rx_np_valid <= 1'b1;
        #0.5;
        while (!rx_np_ready) begin
          @(negedge clk);
          #0.5;
        end
        reads_sent.push_back(read);
      end
    end
  end

  // Credits released
  always @(negedge clk) begin
    #0.5;
    if (rx_release_valid) begin
      if (rx_release_class == ClassPosted) begin
        released_posted++;
        released_posted_data += rx_release_data;
      end else if (rx_release_class == ClassNonPosted) begin
        released_non_posted++;
      end else begin
        fail("release of an unknown class");
      end
    end
  end

  `include "ikr_unit_axi_memory.svh"

  // ---------------------------------------------------------------------------
  // Flit packer stand-in and reference completions
  // ---------------------------------------------------------------------------
  completion_c expected_completions[$];
  completion_c current;
  int unsigned current_beat;

  // Split at the maximum payload and the 64-byte boundaries, as the chapter states
  function automatic void expect_read(read_c read);
    longint unsigned start = read.hdr.address;
    longint unsigned stop = read.hdr.address + 4 * read.hdr.length;
    int unsigned max_payload = 128 << ((control.max_payload > 2) ? 2 : control.max_payload);
    int unsigned length = read.hdr.length;
    longint unsigned first_byte = start + low_bit(read.hdr.first_be);
    longint unsigned last_byte = (length == 1) ? start + high_bit(
        read.hdr.first_be
    ) : stop - 4 + high_bit(
        read.hdr.last_be
    );
    int unsigned byte_count = (length == 1 && read.hdr.first_be == 0) ? 1 :
        int'(last_byte - first_byte + 1);
    int unsigned total_beats = 0;
    longint unsigned piece = start;
    completion_c first = null;
    while (piece < stop) begin
      automatic completion_c completion = new();
      automatic longint unsigned piece_end;
      if (piece == start) begin
        piece_end = ((start + max_payload) / 64) * 64;
      end else begin
        piece_end = piece + max_payload;
      end
      if (piece_end > stop) begin
        piece_end = stop;
      end
      completion.hdr = '0;
      completion.hdr.kind = KindCplData;
      completion.hdr.ro = read.hdr.ro;
      completion.hdr.ido = read.hdr.ido;
      completion.hdr.ns = read.hdr.ns;
      completion.hdr.length = LengthWidth'((piece_end - piece) / 4);
      completion.hdr.requester_id = read.hdr.requester_id;
      completion.hdr.completer_id = OwnId;
      completion.hdr.tag = read.hdr.tag;
      completion.hdr.status = CplSuccess;
      if (piece == start) begin
        completion.hdr.byte_count = ByteCountWidth'(byte_count);
        completion.hdr.lower_address = (length == 1 && read.hdr.first_be == 0) ? start[6:0] :
            first_byte[6:0];
      end else begin
        completion.hdr.byte_count = ByteCountWidth'(last_byte + 1 - piece);
        completion.hdr.lower_address = piece[6:0];
      end
      for (longint unsigned address = piece; address < piece_end; address++) begin
        completion.payload.push_back(memory_byte(address));
      end
      total_beats += (piece_end - piece + 63) / 64;
      if (first == null) begin
        first = completion;
      end
      if (!read.error) begin
        expected_completions.push_back(completion);
      end
      piece = piece_end;
    end
    if (read.error) begin
      first.hdr.status = CplAbort;
      first.hdr.length = LengthWidth'(16 * total_beats);
      first.payload.delete();
      expected_completions.push_back(first);
    end
  endfunction

  // Packer model: a header is taken on its own or together with the final beat of the TLP before,
  // as the flit packer does
  function automatic int unsigned beats_owed();
    return (current == null) ? 0 : (current.payload.size() + 63) / 64 - current_beat;
  endfunction

  initial begin
    bit header_draw;
    forever begin
      @(negedge clk);
      header_draw = ($urandom_range(0, 99) < ready_percent);
      tx_tlp_beat_ready <= ($urandom_range(0, 99) < ready_percent);
      #0.5;
      tx_tlp_hdr_ready = header_draw && ((beats_owed() == 0) || ((beats_owed() == 1)
          && tx_tlp_beat_valid && tx_tlp_beat_ready));
      #0.1;
      // The final beat of one completion is checked before the header that goes with it
      if (tx_tlp_beat_valid && tx_tlp_beat_ready) begin
        if (current == null) begin
          fail("beat without a header");
        end else begin
          for (int lane = 0; lane < 64; lane++) begin
            automatic int unsigned offset = 64 * current_beat + lane;
            if (offset < current.payload.size()
                && tx_tlp_beat.data[8*lane+:8] != current.payload[offset]) begin
              fail($sformatf("completion tag %0d byte %0d", current.hdr.tag, offset));
              break;
            end
          end
          current_beat++;
          if (64 * current_beat >= current.payload.size()) begin
            current = null;
          end
        end
      end
      if (tx_tlp_hdr_valid && tx_tlp_hdr_ready) begin
        if (current != null) begin
          fail("completion header taken before the previous payload ended");
        end
        while (reads_checked < ar_count && expected_completions.size() == 0) begin
          expect_read(reads_sent[reads_checked]);
          reads_checked++;
        end
        if (expected_completions.size() == 0) begin
          fail("completion without a read");
        end else begin
          automatic completion_c  completion = expected_completions.pop_front();
          automatic ikr_tlp_hdr_t expected = completion.hdr;
          if (expected.status != CplSuccess) begin
            expected.kind   = KindCpl;
            expected.length = '0;
          end
          if (tx_tlp_hdr != expected) begin
            fail($sformatf("completion header %p, expected %p", tx_tlp_hdr, expected));
          end
          if (expected.kind == KindCplData) begin
            current = completion;
            current_beat = 0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;

  task automatic start_test(bit fence, int unsigned payload_code, int unsigned writes,
                            int unsigned reads, int unsigned error_rate, int unsigned ready_rate);
    rst_n <= 1'b0;
    contained <= 1'b0;
    control = '0;
    control.requester_id = OwnId;
    control.msi_base = MsiBase;
    control.msi_limit = MsiLimit;
    control.write_fence = fence;
    control.max_payload = 3'(payload_code);
    writes_sent.delete();
    reads_sent.delete();
    expected_completions.delete();
    memory_clear();
    expected_memory.delete();
    current = null;
    aw_count = 0;
    b_count = 0;
    ar_count = 0;
    reads_checked = 0;
    released_posted = 0;
    released_posted_data = 0;
    released_non_posted = 0;
    expected_posted_data = 0;
    for (int bucket = 0; bucket < BucketCount; bucket++) begin
      bucket_b[bucket] = 0;
      writes_bucket[bucket] = 0;
    end
    error_percent = error_rate;
    ready_percent = ready_rate;
    write_target  = writes;
    read_target   = reads;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic finish_test(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  task automatic run_traffic(string name, bit fence, int unsigned payload_code, int unsigned writes,
                             int unsigned reads, int unsigned error_rate, int unsigned ready_rate);
    int unsigned errors_before = errors;
    int unsigned waited = 0;
    start_test(fence, payload_code, writes, reads, error_rate, ready_rate);
    while (!(writes_sent.size() == writes && reads_sent.size() == reads && b_count == writes
             && reads_checked == reads && expected_completions.size() == 0 && current == null
             && idle && !tx_tlp_hdr_valid) && waited < 400000) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
    if (waited >= 400000) begin
      fail($sformatf(
           "%s: timeout, %0d/%0d B, %0d/%0d reads checked",
           name,
           b_count,
           writes,
           reads_checked,
           reads
           ));
    end
    foreach (expected_memory[address]) begin
      if (!memory.exists(address) || memory[address] != expected_memory[address]) begin
        fail($sformatf("memory at %h", address));
        break;
      end
    end
    if (released_posted != writes || released_posted_data != expected_posted_data) begin
      fail($sformatf(
           "posted credits released %0d/%0d data %0d/%0d",
           released_posted,
           writes,
           released_posted_data,
           expected_posted_data
           ));
    end
    if (released_non_posted != reads) begin
      fail($sformatf("non-posted credits released %0d of %0d", released_non_posted, reads));
    end
    if (posted_dropped != 0) begin
      fail("posted writes dropped without containment");
    end
    finish_test(name, errors_before);
  endtask

  // Idle-port latency from the last stored beat of one write to its AW
  task automatic test_idle_latency();
    int unsigned errors_before = errors;
    longint unsigned aw_cycle;
    start_test(1'b0, 2, 1, 0, 0, 100);
    while (!axi_req.aw_valid) begin
      @(negedge clk);
    end
    #0.5;
    aw_cycle = cycle;
    while (writes_sent.size() == 0 || write_beat_queue.size() != 0
           || writes_sent[0].stored_cycle == 0) begin
      @(negedge clk);
    end
    $display("idle latency: last wide beat stored to AW valid %0d cycles",
             aw_cycle - writes_sent[0].stored_cycle);
    if (aw_cycle - writes_sent[0].stored_cycle > 6) begin
      fail("receive posted latency above 6 cycles");
    end
    repeat (100) @(negedge clk);
    finish_test("idle_latency", errors_before);
  endtask

  // Containment: queued writes are dropped and counted, issued ones complete
  task automatic test_containment();
    int unsigned errors_before = errors;
    int unsigned waited = 0;
    start_test(1'b0, 2, 200, 60, 0, 30);
    repeat ($urandom_range(300, 1500)) @(negedge clk);
    contained <= 1'b1;
    write_target = writes_sent.size();
    read_target  = reads_sent.size();
    while (!(idle && write_beat_queue.size() == 0 && !rx_p_hdr_valid && !rx_np_valid
             && current == null) && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    repeat (50) @(negedge clk);
    if (waited >= 100000) begin
      fail("master not idle after containment");
    end
    if (aw_count + posted_dropped != writes_sent.size()) begin
      fail($sformatf(
           "%0d writes issued and %0d dropped of %0d", aw_count, posted_dropped, writes_sent.size()
           ));
    end
    if (b_count != aw_count) begin
      fail("issued write without B");
    end
    if (tx_tlp_hdr_valid) begin
      fail("completion offered while contained");
    end
    finish_test("containment", errors_before);
  endtask

  initial begin
    int unsigned seed;
    #0.2 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    test_idle_latency();
    run_traffic("receive_path_128", 1'b0, 0, 300, 150, 0, 100);
    run_traffic("receive_path_512_backpressure", 1'b0, 2, 300, 150, 0, 50);
    run_traffic("receive_path_fence_errors", 1'b1, 1, 200, 150, 15, 70);
    test_containment();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "receive path tests failed");
    end
    $finish;
  end

endmodule
