// AXI memory of the DMA master unit testbenches, included in the testbench module
//
// The including module declares clk, cycle, axi_req, axi_resp, writes_sent, reads_sent,
// aw_count, b_count, ar_count, bucket_b, ready_percent, error_percent and fail() ahead of the
// include.

  logic [7:0] memory[longint unsigned];
  int unsigned plain_overlaps;

  // Bytes never written read as a pattern of their address
  function automatic logic [7:0] memory_byte(longint unsigned address);
    if (memory.exists(address)) begin
      return memory[address];
    end
    return address[7:0] ^ address[15:8] ^ 8'h5A;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI memory: writes, in order, B after a random delay
  // ---------------------------------------------------------------------------
  ikr_axi_ax_t aw_queue[$];
  int unsigned b_due[$];

  initial begin
    axi_resp = '0;
    forever begin
      @(negedge clk);
      axi_resp.aw_ready <= ($urandom_range(0, 99) < ready_percent);
      axi_resp.w_ready  <= ($urandom_range(0, 99) < ready_percent);
      axi_resp.ar_ready <= ($urandom_range(0, 99) < ready_percent);
      axi_resp.b_valid  <= 1'b0;
      if (b_due.size() != 0 && b_due[0] <= cycle) begin
        axi_resp.b_valid <= 1'b1;
        axi_resp.b.id <= '0;
        axi_resp.b.resp <= ($urandom_range(0, 99) < error_percent) ? AxiRespSlverr : AxiRespOkay;
      end
      #0.5;
      if (axi_req.aw_valid && axi_resp.aw_ready && aw_count >= writes_sent.size()) begin
        fail($sformatf("AW %0d with only %0d writes sent", aw_count, writes_sent.size()));
      end else if (axi_req.aw_valid && axi_resp.aw_ready) begin
        automatic write_c write = writes_sent[aw_count];
        if (axi_req.aw.addr != write.hdr.address) begin
          fail($sformatf("AW address %h, expected %h", axi_req.aw.addr, write.hdr.address));
        end
        if (axi_req.aw.len != 8'(((write.hdr.address % 64) + 4 * write.hdr.length - 1) / 64)
            || axi_req.aw.size != 3'd6 || axi_req.aw.burst != AxiBurstIncr) begin
          fail("AW burst fields");
        end
        if (write.fenced && (b_count != aw_count)) begin
          fail($sformatf(
               "fenced write %0d issued with %0d B outstanding", aw_count, aw_count - b_count));
        end
        if (!write.fenced && !write.hdr.ro && (b_count != aw_count)) begin
          plain_overlaps++;
        end
        aw_queue.push_back(axi_req.aw);
        aw_count++;
      end
      if (axi_req.w_valid && axi_resp.w_ready) begin
        static int unsigned w_beat = 0;
        if (aw_queue.size() == 0) begin
          fail("W before AW");
        end else begin
          automatic ikr_axi_ax_t aw = aw_queue[0];
          automatic longint unsigned base = {aw.addr[63:6], 6'b0} + 64 * w_beat;
          for (int lane = 0; lane < 64; lane++) begin
            if (axi_req.w.strb[lane]) begin
              memory[base+lane] = axi_req.w.data[8*lane+:8];
            end
          end
          if (axi_req.w.last != (w_beat == aw.len)) begin
            fail("W last flag");
          end
          if (w_beat == aw.len) begin
            void'(aw_queue.pop_front());
            b_due.push_back(cycle + $urandom_range(1, 30));
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      if (axi_resp.b_valid && axi_req.b_ready) begin
        automatic write_c write = writes_sent[b_count];
        void'(b_due.pop_front());
        b_count++;
        bucket_b[write.hdr.requester_id[2:0]]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI memory: reads, in order, R after a random latency
  // ---------------------------------------------------------------------------
  ikr_axi_ax_t ar_queue[$];
  longint unsigned ar_due[$];
  int unsigned beat;
  int unsigned read_index;

  always @(negedge clk) begin
    #0.5;
    if (axi_req.ar_valid && axi_resp.ar_ready && ar_count >= reads_sent.size()) begin
      fail($sformatf("AR %0d with only %0d reads sent", ar_count, reads_sent.size()));
    end else if (axi_req.ar_valid && axi_resp.ar_ready) begin
      automatic read_c read = reads_sent[ar_count];
      automatic
      bit
      covered = read.hdr.ido ?
          (bucket_b[read.stamp.bucket] >= read.stamp.bucket_count) : (b_count >= read.stamp.total);
      if (!covered) begin
        fail($sformatf("read %0d issued before the writes ahead of it", ar_count));
      end
      if (axi_req.ar.addr != read.hdr.address || axi_req.ar.prot != 3'b010) begin
        fail("AR fields");
      end
      ar_queue.push_back(axi_req.ar);
      ar_due.push_back(cycle + $urandom_range(2, 60));
      read.error = ($urandom_range(0, 99) < error_percent);
      ar_count++;
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      axi_resp.r_valid <= 1'b0;
      if (ar_queue.size() != 0 && ar_due[0] <= cycle && ($urandom_range(
              0, 99
          ) < ready_percent)) begin
        automatic ikr_axi_ax_t ar = ar_queue[0];
        automatic longint unsigned base = {ar.addr[63:6], 6'b0} + 64 * beat;
        automatic read_c read = reads_sent[read_index];
        for (int lane = 0; lane < 64; lane++) begin
          axi_resp.r.data[8*lane+:8] <= memory_byte(base + lane);
        end
        axi_resp.r.id <= '0;
        axi_resp.r.last <= (beat == ar.len);
        axi_resp.r.resp <= (read.error && beat == ar.len / 2) ? AxiRespSlverr : AxiRespOkay;
        axi_resp.r_valid <= 1'b1;
        #0.5;
        while (!axi_req.r_ready) begin
          @(negedge clk);
          #0.5;
        end
        if (beat == ar.len) begin
          void'(ar_queue.pop_front());
          void'(ar_due.pop_front());
          beat = 0;
          read_index++;
        end else begin
          beat++;
        end
      end
    end
  end

  // Memory contents and every queued response cleared between cases
  function automatic void memory_clear();
    memory.delete();
    aw_queue.delete();
    b_due.delete();
    ar_queue.delete();
    ar_due.delete();
    plain_overlaps = 0;
    beat = 0;
    read_index = 0;
  endfunction
