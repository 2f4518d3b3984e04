// Unit testbench of the DMA AXI4 master
`timescale 1ns / 100ps
module ikr_master_bridge_tb;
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
  logic dma_p_hdr_valid = 1'b0;
  logic dma_p_hdr_ready;
  ikr_tlp_hdr_t dma_p_hdr = '0;
  logic dma_p_beat_valid = 1'b0;
  logic dma_p_beat_ready;
  ikr_beat_t dma_p_beat = '0;
  logic dma_np_valid = 1'b0;
  logic dma_np_ready;
  ikr_tlp_hdr_t dma_np_hdr = '0;
  ikr_stamp_t dma_np_stamp = '0;
  logic cpl_reserve_valid;
  logic cpl_reserve_ready = 1'b0;
  logic [$clog2(MaxPayloadBytes/BeatBytes):0] cpl_reserve_beats;
  logic cpl_hdr_valid;
  logic cpl_hdr_ready = 1'b0;
  ikr_tlp_hdr_t cpl_hdr;
  logic cpl_beat_valid;
  logic cpl_beat_ready = 1'b0;
  ikr_beat_t cpl_beat;
  logic [StampWidth-1:0] b_count_total;
  logic [BucketCount-1:0][StampWidth-1:0] b_count_bucket;
  logic idle;

  ikr_axi_master_bridge #(
      .Cfg(Cfg)
  ) dut (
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
  write_c writes_sent[$];  // handed to the bridge, in order
  write_c write_beat_queue[$];
  read_c reads_sent[$];
  int unsigned aw_count;
  int unsigned b_count;
  int unsigned bucket_b[BucketCount];
  int unsigned writes_bucket[BucketCount];
  int unsigned ar_count;
  int unsigned reserved_beats;
  int unsigned written_beats;
  int unsigned completions_checked;
  int unsigned reads_checked;
  int unsigned write_target;
  int unsigned read_target;
  int unsigned error_percent;
  int unsigned ready_percent;
  int unsigned header_percent;
  logic [7:0] cpl_stream[$];
  int unsigned cpl_stream_beats[$];  // valid bytes of each stored beat

  always @(posedge clk) cycle <= cycle + 1;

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
  // Receive queue stand-ins
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(negedge clk);
      if (!dma_p_hdr_valid && rst_n && (writes_sent.size() < write_target) && ($urandom_range(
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
        dma_p_hdr <= write.hdr;
        dma_p_hdr_valid <= 1'b1;
        #0.5;
        while (!dma_p_hdr_ready) begin
          @(negedge clk);
          #0.5;
        end
        writes_sent.push_back(write);
        writes_bucket[write.hdr.requester_id[2:0]]++;
        write_beat_queue.push_back(write);

        // Reference memory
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
        dma_p_hdr_valid <= 1'b0;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      dma_p_beat_valid <= 1'b0;
      if (write_beat_queue.size() != 0) begin
        automatic write_c write = write_beat_queue.pop_front();
        automatic int unsigned total = write.payload.size();
        automatic int unsigned beats = (total + 63) / 64;
        // Like the receive queue, a gap only ahead of a payload's first beat
        while ($urandom_range(
            0, 99
        ) >= 80) begin
          dma_p_beat_valid <= 1'b0;
          @(negedge clk);
        end
        for (int beat = 0; beat < beats; beat++) begin
          for (int lane = 0; lane < 64; lane++) begin
            dma_p_beat.data[8*lane+:8] <= (64 * beat + lane < total) ?
                write.payload[64*beat+lane] : 8'hEE;
          end
          dma_p_beat.bytes <= 7'((total - 64 * beat > 64) ? 64 : total - 64 * beat);
          dma_p_beat.first <= (beat == 0);
          dma_p_beat.last  <= (beat == beats - 1);
          dma_p_beat_valid <= 1'b1;
          #0.5;
          while (!dma_p_beat_ready) begin
            @(negedge clk);
            #0.5;
          end
          @(negedge clk);
        end
        dma_p_beat_valid <= 1'b0;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      dma_np_valid <= 1'b0;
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
        dma_np_hdr <= read.hdr;
        read.stamp.total = StampWidth'(writes_sent.size());
        read.stamp.bucket = read.hdr.requester_id[2:0];
        read.stamp.bucket_count = StampWidth'(writes_bucket[read.hdr.requester_id[2:0]]);
        dma_np_stamp <= read.stamp;
        dma_np_valid <= 1'b1;
        #0.5;
        while (!dma_np_ready) begin
          @(negedge clk);
          #0.5;
        end
        reads_sent.push_back(read);
      end
    end
  end

  `include "ikr_unit_axi_memory.svh"

  // ---------------------------------------------------------------------------
  // Completion queue stand-in and reference completions
  // ---------------------------------------------------------------------------
  completion_c expected_completions[$];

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

  initial begin
    forever begin
      @(negedge clk);
      cpl_reserve_ready <= ($urandom_range(0, 99) < ready_percent);
      // The transmit queue takes every payload beat, whose slot was reserved
      cpl_beat_ready <= rst_n;
      cpl_hdr_ready <= ($urandom_range(0, 99) < header_percent);
      #0.5;
      if (cpl_reserve_valid && cpl_reserve_ready) begin
        reserved_beats += cpl_reserve_beats;
      end
      if (cpl_beat_valid && cpl_beat_ready) begin
        written_beats++;
        cpl_stream_beats.push_back(cpl_beat.bytes);
        for (int lane = 0; lane < 64; lane++) begin
          cpl_stream.push_back(cpl_beat.data[8*lane+:8]);
        end
      end
      if (cpl_hdr_valid && cpl_hdr_ready) begin
        automatic int unsigned beats = (cpl_hdr.length + 15) / 16;
        if (expected_completions.size() == 0) begin
          while (reads_checked < ar_count && expected_completions.size() == 0) begin
            expect_read(reads_sent[reads_checked]);
            reads_checked++;
          end
        end
        if (expected_completions.size() == 0) begin
          fail("completion without a read");
        end else if (cpl_stream_beats.size() < beats) begin
          fail("completion header before its payload");
        end else begin
          automatic completion_c completion = expected_completions.pop_front();
          if (cpl_hdr != completion.hdr) begin
            fail($sformatf("completion header %p, expected %p", cpl_hdr, completion.hdr));
          end
          for (int beat = 0; beat < beats; beat++) begin
            automatic int unsigned bytes = cpl_stream_beats.pop_front();
            for (int lane = 0; lane < 64; lane++) begin
              automatic logic [7:0] value = cpl_stream.pop_front();
              automatic int unsigned offset = 64 * beat + lane;
              if (lane < bytes && completion.payload.size() != 0
                  && value != completion.payload[offset]) begin
                fail($sformatf("completion tag %0d byte %0d", cpl_hdr.tag, offset));
                break;
              end
            end
          end
          completions_checked++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // R and B always taken, W never waiting on the bridge once its AW is out
  // ---------------------------------------------------------------------------
  int unsigned cycles_out_of_reset;
  int unsigned bursts_announced;
  int unsigned bursts_written;
  int unsigned w_wait_checks;

  initial begin
    forever begin
      @(negedge clk);
      #0.5;
      if (!rst_n) begin
        cycles_out_of_reset = 0;
        bursts_announced = 0;
        bursts_written = 0;
      end else begin
        cycles_out_of_reset++;
        if (cycles_out_of_reset > 1 && !(axi_req.r_ready && axi_req.b_ready)) begin
          fail("r_ready or b_ready low out of reset");
        end
        if (bursts_announced > bursts_written) begin
          w_wait_checks++;
          if (!axi_req.w_valid) begin
            fail("W gap after its AW");
          end
        end
        if (axi_req.w_valid && axi_resp.w_ready && axi_req.w.last) begin
          bursts_written++;
        end
        if (axi_req.aw_valid && axi_resp.aw_ready) begin
          bursts_announced++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;

  task automatic run_test(string name, bit fence, int unsigned payload_code, int unsigned writes,
                          int unsigned reads, int unsigned error_rate, int unsigned ready_rate,
                          int unsigned header_rate);
    int unsigned errors_before = errors;
    int unsigned waited = 0;
    rst_n <= 1'b0;
    control = '0;
    control.requester_id = OwnId;
    control.msi_base = MsiBase;
    control.msi_limit = MsiLimit;
    control.write_fence = fence;
    control.max_payload = 3'(payload_code);
    writes_sent.delete();
    reads_sent.delete();
    expected_completions.delete();
    cpl_stream.delete();
    cpl_stream_beats.delete();
    memory_clear();
    expected_memory.delete();
    aw_count = 0;
    b_count = 0;
    ar_count = 0;
    reads_checked = 0;
    reserved_beats = 0;
    written_beats = 0;
    completions_checked = 0;
    for (int bucket = 0; bucket < BucketCount; bucket++) begin
      bucket_b[bucket] = 0;
      writes_bucket[bucket] = 0;
    end
    error_percent = error_rate;
    ready_percent = ready_rate;
    header_percent = header_rate;
    write_target = writes;
    read_target = reads;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    while (!(writes_sent.size() == writes && reads_sent.size() == reads && b_count == writes
             && reads_checked == reads && expected_completions.size() == 0 && idle)
           && waited < 400000) begin
      @(negedge clk);
      waited++;
    end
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
    // Without the fence a write without RO waits for no earlier B
    if (!fence && writes != 0 && plain_overlaps == 0) begin
      fail("no write without RO issued while an earlier B was outstanding");
    end
    if (reserved_beats != written_beats) begin
      fail($sformatf("reserved %0d beats, wrote %0d", reserved_beats, written_beats));
    end
    if (int'(b_count_total) != b_count) begin
      fail("b_count_total");
    end
    for (int bucket = 0; bucket < BucketCount; bucket++) begin
      if (int'(b_count_bucket[bucket]) != bucket_b[bucket]) begin
        fail($sformatf("b_count_bucket[%0d]", bucket));
      end
    end
    foreach (expected_memory[address]) begin
      if (!memory.exists(address) || memory[address] != expected_memory[address]) begin
        fail($sformatf("memory at %h", address));
        break;
      end
    end
    foreach (memory[address]) begin
      if (!expected_memory.exists(address)) begin
        fail($sformatf("byte written outside the byte enables at %h", address));
        break;
      end
    end
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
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
    run_test("writes_and_reads_128", 1'b0, 0, 300, 150, 0, 100, 100);
    run_test("writes_and_reads_256_backpressure", 1'b0, 1, 300, 150, 0, 50, 50);
    run_test("writes_and_reads_512", 1'b0, 2, 300, 150, 0, 80, 80);
    run_test("write_fence", 1'b1, 2, 200, 100, 0, 70, 70);
    run_test("read_errors", 1'b0, 0, 100, 200, 20, 70, 70);
    // Completion headers leave about two in a hundred cycles, as behind a partner short of credits
    run_test("completion_headers_starved", 1'b0, 0, 100, 300, 0, 100, 2);
    $display("%0d cycles checked for a W gap after AW", w_wait_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "master bridge tests failed");
    end
    $finish;
  end

endmodule
