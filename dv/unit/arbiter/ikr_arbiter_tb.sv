// Unit testbench of the transmit ordering queues and arbiter
`timescale 1ns / 100ps
module ikr_arbiter_tb;
  import ikr_pkg::*;

  localparam ikr_cfg_t Cfg = IkrDefaultCfg;
  localparam int unsigned ClassCount = 3;
  localparam int unsigned BackToBackWrites = 12;  // fits the 8 KB posted buffer
  localparam int unsigned ShortWrites = 24;  // 128 bytes each, fits the 32 posted headers
  localparam logic [IdWidth-1:0] IdChoices[4] = '{16'h0100, 16'h0101, 16'h0208, 16'h0305};

  // One TLP as the testbench sent it
  class tlp_c;
    int unsigned id;
    ikr_class_e tlp_class;
    ikr_tlp_hdr_t hdr;
    logic [31:0] np_data;
    logic [BeatWidth-1:0] beats[$];
    longint unsigned accept_cycle;
    longint unsigned stored_cycle;
    bit emitted;
  endclass

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  logic link_up = 1'b0;
  logic partner_seen = 1'b1;
  logic tlp_enable;
  logic contained = 1'b0;
  logic [31:0] posted_dropped;
  logic host_p_hdr_valid = 1'b0;
  logic host_p_hdr_ready;
  ikr_tlp_hdr_t host_p_hdr = '0;
  logic host_p_beat_valid = 1'b0;
  logic host_p_beat_ready;
  ikr_beat_t host_p_beat = '0;
  logic host_np_valid = 1'b0;
  logic host_np_ready;
  ikr_tlp_hdr_t host_np_hdr = '0;
  logic [31:0] host_np_data = '0;
  logic cpl_reserve_valid = 1'b0;
  logic cpl_reserve_ready;
  logic [$clog2(MaxPayloadBytes/BeatBytes):0] cpl_reserve_beats = '0;
  logic cpl_hdr_valid = 1'b0;
  logic cpl_hdr_ready;
  ikr_tlp_hdr_t cpl_hdr = '0;
  logic cpl_beat_valid = 1'b0;
  logic cpl_beat_ready;
  ikr_beat_t cpl_beat = '0;
  logic ur_valid = 1'b0;
  logic ur_ready;
  ikr_tlp_hdr_t ur_hdr = '0;
  logic tx_tlp_hdr_valid;
  logic tx_tlp_hdr_ready = 1'b0;
  ikr_tlp_hdr_t tx_tlp_hdr;
  logic tx_tlp_beat_valid;
  logic tx_tlp_beat_ready = 1'b0;
  ikr_beat_t tx_tlp_beat;
  ikr_credit_t [2:0] tx_credit_room = '0;
  logic [2:0] tx_header_infinite = '0;
  logic [2:0] tx_data_infinite = '0;
  logic tx_consume_valid;
  ikr_class_e tx_consume_class;
  logic [DataCreditWidth-1:0] tx_consume_data;
  logic [2:0] tx_class_waiting;
  logic rx_p_hdr_ready;
  logic rx_p_beat_ready;
  logic rx_np_ready;
  logic dma_p_hdr_valid;
  ikr_tlp_hdr_t dma_p_hdr;
  logic dma_p_beat_valid;
  ikr_beat_t dma_p_beat;
  logic dma_np_valid;
  ikr_tlp_hdr_t dma_np_hdr;
  ikr_stamp_t dma_np_stamp;
  logic rx_release_valid;
  ikr_class_e rx_release_class;
  logic [DataCreditWidth-1:0] rx_release_data;

  ikr_order_queues #(
      .Cfg(Cfg)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_up           (link_up),
      .tlp_enable        (tlp_enable),
      .contained         (contained),
      .posted_dropped    (posted_dropped),
      .host_p_hdr_valid  (host_p_hdr_valid),
      .host_p_hdr_ready  (host_p_hdr_ready),
      .host_p_hdr        (host_p_hdr),
      .host_p_beat_valid (host_p_beat_valid),
      .host_p_beat_ready (host_p_beat_ready),
      .host_p_beat       (host_p_beat),
      .host_np_valid     (host_np_valid),
      .host_np_ready     (host_np_ready),
      .host_np_hdr       (host_np_hdr),
      .host_np_data      (host_np_data),
      .cpl_reserve_valid (cpl_reserve_valid),
      .cpl_reserve_ready (cpl_reserve_ready),
      .cpl_reserve_beats (cpl_reserve_beats),
      .cpl_hdr_valid     (cpl_hdr_valid),
      .cpl_hdr_ready     (cpl_hdr_ready),
      .cpl_hdr           (cpl_hdr),
      .cpl_beat_valid    (cpl_beat_valid),
      .cpl_beat_ready    (cpl_beat_ready),
      .cpl_beat          (cpl_beat),
      .ur_valid          (ur_valid),
      .ur_ready          (ur_ready),
      .ur_hdr            (ur_hdr),
      .tx_tlp_hdr_valid  (tx_tlp_hdr_valid),
      .tx_tlp_hdr_ready  (tx_tlp_hdr_ready),
      .tx_tlp_hdr        (tx_tlp_hdr),
      .tx_tlp_beat_valid (tx_tlp_beat_valid),
      .tx_tlp_beat_ready (tx_tlp_beat_ready),
      .tx_tlp_beat       (tx_tlp_beat),
      .tx_credit_room    (tx_credit_room),
      .tx_header_infinite(tx_header_infinite),
      .tx_data_infinite  (tx_data_infinite),
      .tx_consume_valid  (tx_consume_valid),
      .tx_consume_class  (tx_consume_class),
      .tx_consume_data   (tx_consume_data),
      .tx_class_waiting  (tx_class_waiting),
      .rx_p_hdr_valid    (1'b0),
      .rx_p_hdr_ready    (rx_p_hdr_ready),
      .rx_p_hdr          ('0),
      .rx_p_beat_valid   (1'b0),
      .rx_p_beat_ready   (rx_p_beat_ready),
      .rx_p_beat         ('0),
      .rx_np_valid       (1'b0),
      .rx_np_ready       (rx_np_ready),
      .rx_np_hdr         ('0),
      .rx_np_stamp       ('0),
      .dma_p_hdr_valid   (dma_p_hdr_valid),
      .dma_p_hdr_ready   (1'b0),
      .dma_p_hdr         (dma_p_hdr),
      .dma_p_beat_valid  (dma_p_beat_valid),
      .dma_p_beat_ready  (1'b0),
      .dma_p_beat        (dma_p_beat),
      .dma_np_valid      (dma_np_valid),
      .dma_np_ready      (1'b0),
      .dma_np_hdr        (dma_np_hdr),
      .dma_np_stamp      (dma_np_stamp),
      .rx_release_valid  (rx_release_valid),
      .rx_release_class  (rx_release_class),
      .rx_release_data   (rx_release_data)
  );

  always #1 clk = !clk;

  // TLPs go in L0 once the partner has been seen there
  assign tlp_enable = link_up && partner_seen;

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  int unsigned next_id;
  tlp_c sent[int unsigned];
  tlp_c posted_sent[$];  // in header acceptance order
  tlp_c posted_beat_queue[$];  // headers whose beats are still to be sent
  int unsigned posted_emitted;
  int unsigned emitted_count;
  int unsigned errors;
  int unsigned request_serial[int unsigned];  // next completion index per request
  int unsigned request_tag;
  bit stop_traffic;
  bit drop_phase;

  // Stimulus knobs of the running test
  int unsigned posted_target;
  int unsigned non_posted_target;
  int unsigned cpl_target;
  int unsigned ur_target;
  int unsigned posted_count;
  int unsigned non_posted_count;
  int unsigned cpl_count;
  int unsigned ur_count;
  int unsigned ready_percent;
  int unsigned credit_percent;
  int unsigned link_flap_percent;
  int unsigned cpl_ro_percent = 50;
  int unsigned posted_length = 0;  // DW of every posted write, 0 for random
  bit [2:0] credit_blocked;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [BeatWidth-1:0] random_beat();
    logic [BeatWidth-1:0] value;
    for (int word = 0; word < BeatWidth / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic tlp_c new_tlp(ikr_class_e tlp_class, ikr_tlp_kind_e kind, int unsigned length);
    tlp_c tlp = new();
    tlp.id = next_id++;
    tlp.tlp_class = tlp_class;
    tlp.hdr = '0;
    tlp.hdr.kind = kind;
    tlp.hdr.length = LengthWidth'(length);
    tlp.hdr.ro = ($urandom_range(0, 3) == 0);
    tlp.hdr.ido = ($urandom_range(0, 3) == 0);
    tlp.hdr.requester_id = IdChoices[$urandom_range(0, 3)];
    tlp.hdr.completer_id = IdChoices[$urandom_range(0, 3)];
    tlp.hdr.address = {32'(tlp.id), 32'h0000_1000};
    tlp.hdr.first_be = 4'hF;
    tlp.hdr.last_be = (length > 1) ? 4'hF : 4'h0;
    tlp.np_data = $urandom;
    sent[tlp.id] = tlp;
    return tlp;
  endfunction

  // ---------------------------------------------------------------------------
  // Host posted writes: headers and beats on their own schedules
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(negedge clk);
      if (!host_p_hdr_valid && !stop_traffic && (posted_count < posted_target) && ($urandom_range(
              0, 99
          ) < 40)) begin
        automatic
        tlp_c
        tlp = new_tlp(
            ClassPosted, KindMemWrite, (posted_length != 0) ? posted_length : $urandom_range(1, 128)
        );
        automatic int unsigned beat_count = (tlp.hdr.length + 15) / 16;
        for (int beat = 0; beat < beat_count; beat++) begin
          tlp.beats.push_back(random_beat());
        end
        posted_count++;
        host_p_hdr <= tlp.hdr;
        host_p_hdr_valid <= 1'b1;
        posted_beat_queue.push_back(tlp);
      end
      #0.5;
      if (host_p_hdr_valid && host_p_hdr_ready) begin
        automatic tlp_c tlp = sent[int'(host_p_hdr.address[63:32])];
        tlp.accept_cycle = cycle;
        posted_sent.push_back(tlp);
        @(negedge clk);
        host_p_hdr_valid <= 1'b0;
        #0.5;
      end
    end
  end

  initial begin
    static int unsigned beat = 0;
    forever begin
      @(negedge clk);
      host_p_beat_valid <= 1'b0;
      if ((posted_beat_queue.size() != 0) && ($urandom_range(0, 99) < 80)) begin
        automatic tlp_c tlp = posted_beat_queue[0];
        automatic int unsigned total = tlp.hdr.length * 4;
        host_p_beat.data  <= tlp.beats[beat];
        host_p_beat.bytes <= 7'((total - beat * 64 > 64) ? 64 : total - beat * 64);
        host_p_beat.first <= (beat == 0);
        host_p_beat.last  <= (beat == tlp.beats.size() - 1);
        host_p_beat_valid <= 1'b1;
        #0.5;
        while (!host_p_beat_ready) begin
          @(negedge clk);
          #0.5;
        end
        if (beat == tlp.beats.size() - 1) begin
          tlp.stored_cycle = cycle;
          void'(posted_beat_queue.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host non-posted requests
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(negedge clk);
      host_np_valid <= 1'b0;
      if (!stop_traffic && (non_posted_count < non_posted_target) && ($urandom_range(
              0, 99
          ) < 25)) begin
        automatic int unsigned pick = $urandom_range(0, 2);
        automatic
        tlp_c
        tlp = (pick == 0) ? new_tlp(
            ClassNonPosted, KindMemRead, $urandom_range(1, 128)
        ) : (pick == 1) ? new_tlp(
            ClassNonPosted, KindCfgRead, 1
        ) : new_tlp(
            ClassNonPosted, KindCfgWrite, 1
        );
        non_posted_count++;
        host_np_hdr   <= tlp.hdr;
        host_np_data  <= tlp.np_data;
        host_np_valid <= 1'b1;
        #0.5;
        while (!host_np_ready) begin
          @(negedge clk);
          #0.5;
        end
        tlp.accept_cycle = cycle;
        tlp.stored_cycle = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Master bridge stand-in: reserve, beats, then the header
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(negedge clk);
      if (!stop_traffic && (cpl_count < cpl_target) && ($urandom_range(0, 99) < 30)) begin
        automatic int unsigned parts = $urandom_range(1, 3);
        automatic logic [TagWidth-1:0] tag = TagWidth'(request_tag++);
        automatic logic [IdWidth-1:0] requester = IdChoices[$urandom_range(0, 3)];
        automatic bit abort_last = ($urandom_range(0, 9) == 0);
        automatic bit ro = ($urandom_range(0, 99) < cpl_ro_percent);
        automatic bit ido = $urandom_range(0, 1);
        for (int part = 0; part < parts; part++) begin
          automatic int unsigned length = $urandom_range(1, 32);
          automatic bit aborted = abort_last && (part == parts - 1);
          automatic tlp_c tlp = new_tlp(ClassCpl, KindCplData, length);
          automatic int unsigned beat_count = (length + 15) / 16;
          tlp.hdr.requester_id = requester;
          tlp.hdr.tag = tag;
          tlp.hdr.ro = ro;
          tlp.hdr.ido = ido;
          tlp.hdr.byte_count = ByteCountWidth'(part);
          if (aborted) begin
            tlp.hdr.status = CplAbort;
            tlp.hdr.length = LengthWidth'(16 * beat_count);
          end
          for (int beat = 0; beat < beat_count; beat++) begin
            tlp.beats.push_back(random_beat());
          end
          cpl_count++;

          // reserve
          cpl_reserve_beats <= 4'(beat_count);
          cpl_reserve_valid <= 1'b1;
          #0.5;
          while (!cpl_reserve_ready) begin
            @(negedge clk);
            #0.5;
          end
          @(negedge clk);
          cpl_reserve_valid <= 1'b0;

          // beats
          for (int beat = 0; beat < beat_count; beat++) begin
            cpl_beat.data  <= tlp.beats[beat];
            cpl_beat.bytes <= 7'((beat == beat_count - 1) ? 4 * tlp.hdr.length - 64 * beat : 64);
            cpl_beat.first <= (beat == 0);
            cpl_beat.last  <= (beat == beat_count - 1);
            cpl_beat_valid <= 1'b1;
            #0.5;
            while (!cpl_beat_ready) begin
              @(negedge clk);
              #0.5;
            end
            @(negedge clk);
          end
          cpl_beat_valid <= 1'b0;

          // header
          cpl_hdr <= tlp.hdr;
          cpl_hdr_valid <= 1'b1;
          #0.5;
          while (!cpl_hdr_ready) begin
            @(negedge clk);
            #0.5;
          end
          tlp.accept_cycle = cycle;
          tlp.stored_cycle = cycle;
          @(negedge clk);
          cpl_hdr_valid <= 1'b0;
          if (aborted) begin
            break;
          end
        end
      end
    end
  end

  // Unsupported-request completions
  initial begin
    forever begin
      @(negedge clk);
      ur_valid <= 1'b0;
      if (!stop_traffic && (ur_count < ur_target) && ($urandom_range(0, 99) < 10)) begin
        automatic tlp_c tlp = new_tlp(ClassCpl, KindCpl, 0);
        tlp.hdr.status = CplUnsupported;
        tlp.hdr.tag = TagWidth'($urandom);
        tlp.hdr.byte_count = 12'hFFF;
        ur_count++;
        ur_hdr   <= tlp.hdr;
        ur_valid <= 1'b1;
        #0.5;
        while (!ur_ready) begin
          @(negedge clk);
          #0.5;
        end
        tlp.accept_cycle = cycle;
        tlp.stored_cycle = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Partner credits, updated the cycle after each consumption
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    for (int index = 0; index < ClassCount; index++) begin
      automatic ikr_credit_t room = tx_credit_room[index];
      if (tx_consume_valid && (tx_consume_class == ikr_class_e'(index))) begin
        room.header = room.header - 1'b1;
        room.data   = room.data - tx_consume_data;
      end
      if (!credit_blocked[index] && ($urandom_range(0, 99) < credit_percent)) begin
        if (room.header < 8'd4) begin
          room.header = room.header + 1'b1;
        end
        if (room.data < 12'd300) begin
          room.data = room.data + 12'(8 * $urandom_range(1, 4));
        end
      end
      tx_credit_room[index] <= room;
    end
  end

  // Link drops now and then while the test asks for them. Half of the drops return through detect,
  // and TLPs then wait in L0 until the partner is seen again.
  always @(negedge clk) begin
    if (rst_n && !contained && ($urandom_range(0, 999) < link_flap_percent)) begin
      link_up <= !link_up;
      if (link_up && ($urandom_range(0, 1) == 0)) begin
        partner_seen <= 1'b0;
      end
    end else if (rst_n && !contained && (link_flap_percent != 0)) begin
      if (!link_up && ($urandom_range(0, 9) < 3)) begin
        link_up <= 1'b1;
      end else if (link_up && !partner_seen && ($urandom_range(0, 99) < 5)) begin
        partner_seen <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flit packer stand-in and reference checker
  // ---------------------------------------------------------------------------
  tlp_c current;
  int unsigned current_beat;
  longint unsigned current_cycle;

  // A later TLP may pass an earlier posted one only as the ordering table allows
  function automatic void check_order(tlp_c tlp);
    logic [IdWidth-1:0] own_id;
    if (tlp.tlp_class == ClassPosted) begin
      if (posted_emitted >= posted_sent.size() || posted_sent[posted_emitted] != tlp) begin
        fail($sformatf("posted TLP %0d out of order", tlp.id));
      end
      posted_emitted++;
      return;
    end
    own_id = (tlp.tlp_class == ClassCpl) ? tlp.hdr.completer_id : tlp.hdr.requester_id;
    for (int unsigned index = posted_emitted; index < posted_sent.size(); index++) begin
      automatic tlp_c earlier = posted_sent[index];
      bit may_pass;
      if (earlier.accept_cycle > tlp.accept_cycle) begin
        break;
      end
      may_pass = (tlp.hdr.ido && (earlier.hdr.requester_id != own_id))
          || ((tlp.tlp_class == ClassCpl) && tlp.hdr.ro);
      if (!may_pass) begin
        fail($sformatf(
             "TLP %0d (class %0d) passed posted TLP %0d", tlp.id, tlp.tlp_class, earlier.id));
      end
    end

    // Completions of one request in order
    if (tlp.hdr.kind == KindCplData) begin
      automatic int unsigned key = {tlp.hdr.requester_id, tlp.hdr.tag};
      automatic int unsigned expected = request_serial.exists(key) ? request_serial[key] : 0;
      if ((tlp.hdr.byte_count != ByteCountWidth'(expected)) && (tlp.hdr.byte_count != 0)) begin
        fail($sformatf("completion %0d of one request out of order", tlp.id));
      end
      request_serial[key] = tlp.hdr.byte_count + 1;
    end
  endfunction

  function automatic int unsigned packer_beats(tlp_c tlp);
    if (tlp.hdr.kind == KindCplData && tlp.hdr.status != CplSuccess) begin
      return 0;
    end
    if (tlp.hdr.kind == KindCfgWrite) begin
      return 1;
    end
    return ikr_kind_has_data(tlp.hdr.kind) ? (tlp.hdr.length + 15) / 16 : 0;
  endfunction

  function automatic int unsigned credit_units(tlp_c tlp);
    if (packer_beats(tlp) == 0) begin
      return 0;
    end
    return (tlp.hdr.length + 3) / 4;
  endfunction

  // Packer model: a header is taken on its own or together with the final beat of the TLP before,
  // as the flit packer does
  function automatic int unsigned beats_owed();
    return (current == null) ? 0 : packer_beats(current) - current_beat;
  endfunction

  // Waiting flags are held low while the link is down or the port is contained, one register on
  logic waiting_held_low = 1'b0;
  always @(posedge clk) begin
    if (rst_n && waiting_held_low && tx_class_waiting != '0) begin
      fail($sformatf("tx_class_waiting %b with the link down or the port contained",
                     tx_class_waiting));
    end
    waiting_held_low <= !link_up || contained;
  end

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
      if (!tlp_enable && tx_tlp_hdr_valid) begin
        fail("header offered while TLPs are not enabled");
      end
      if (contained && tx_tlp_hdr_valid) begin
        fail("header offered while contained");
      end
      // The final beat of one TLP is checked before the header that goes with it
      if (tx_tlp_beat_valid && tx_tlp_beat_ready) begin
        if (current == null) begin
          fail("beat without a header");
        end else begin
          automatic int unsigned total_beats = packer_beats(current);
          automatic
          int unsigned
          total_bytes = (current.hdr.kind == KindCfgWrite) ? 4 : 4 * current.hdr.length;
          automatic
          int unsigned
          bytes = (current_beat == total_beats - 1) ? total_bytes - 64 * current_beat : 64;
          automatic
          logic [BeatWidth-1:0]
          expected = (current.hdr.kind == KindCfgWrite) ?
              BeatWidth'(current.np_data) : current.beats[current_beat];
          automatic
          logic [BeatWidth-1:0]
          mask = (bytes == 64) ? '1 : ((BeatWidth'(1) << (8 * bytes)) - 1);
          if (((tx_tlp_beat.data ^ expected) & mask) != '0) begin
            fail($sformatf("TLP %0d beat %0d data", current.id, current_beat));
          end
          if (tx_tlp_beat.bytes != 7'(bytes) || tx_tlp_beat.first != (current_beat == 0)
              || tx_tlp_beat.last != (current_beat == total_beats - 1)) begin
            fail($sformatf("TLP %0d beat %0d flags", current.id, current_beat));
          end
          current_beat++;
          if (current_beat == total_beats) begin
            current = null;
          end
        end
      end
      if (tx_tlp_hdr_valid && tx_tlp_hdr_ready) begin
        automatic int unsigned id = int'(tx_tlp_hdr.address[63:32]);
        if (current != null) begin
          fail("header taken before the previous payload ended");
        end
        if (!sent.exists(id)) begin
          fail($sformatf("unknown TLP %0d", id));
        end else begin
          automatic tlp_c tlp = sent[id];
          automatic int unsigned class_index = int'(tlp.tlp_class);
          if (tlp.emitted) begin
            fail($sformatf("TLP %0d sent twice", id));
          end
          tlp.emitted = 1'b1;
          emitted_count++;
          if (tlp.stored_cycle >= cycle) begin
            fail($sformatf("TLP %0d offered before it was stored", id));
          end
          if (tlp.hdr.kind == KindCplData && tlp.hdr.status != CplSuccess) begin
            if (tx_tlp_hdr.kind != KindCpl) begin
              fail("aborted completion sent with data");
            end
          end else if (tx_tlp_hdr != tlp.hdr) begin
            fail($sformatf("TLP %0d header changed", id));
          end
          if (!tx_header_infinite[class_index] && tx_credit_room[class_index].header == 0) begin
            fail($sformatf("TLP %0d sent without header credit", id));
          end
          if (!tx_data_infinite[class_index] && tx_credit_room[class_index].data < 12'(credit_units(
                  tlp
              ))) begin
            fail($sformatf("TLP %0d sent without data credit", id));
          end
          if (!tx_consume_valid || tx_consume_class != tlp.tlp_class
              || tx_consume_data != 12'(credit_units(
                  tlp
              ))) begin
            fail($sformatf("TLP %0d consumed wrong credits", id));
          end
          check_order(tlp);
          if (packer_beats(tlp) != 0) begin
            current = tlp;
            current_beat = 0;
            current_cycle = cycle;
          end
        end
      end else if (tx_consume_valid) begin
        fail("credits consumed without a header");
      end
    end
  end

  // Payload beats come without a gap once the header is taken
  always @(negedge clk) begin
    #0.8;
    if (current != null && (cycle > current_cycle) && !tx_tlp_beat_valid && rst_n) begin
      fail($sformatf("gap in the payload of TLP %0d", current.id));
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;

  task automatic reset_all();
    stop_traffic = 1'b1;
    repeat (4) @(negedge clk);
    while (!(!host_p_hdr_valid && !host_np_valid && !cpl_reserve_valid && !cpl_hdr_valid
          && !cpl_beat_valid && !ur_valid && !host_p_beat_valid
          && posted_beat_queue.size() == 0)) begin
      @(negedge clk);
    end
    rst_n <= 1'b0;
    contained <= 1'b0;
    link_up <= 1'b0;
    partner_seen <= 1'b1;
    repeat (2) @(negedge clk);
    sent.delete();
    posted_sent.delete();
    posted_beat_queue.delete();
    request_serial.delete();
    current = null;
    posted_emitted = 0;
    emitted_count = 0;
    posted_count = 0;
    non_posted_count = 0;
    cpl_count = 0;
    ur_count = 0;
    credit_blocked = '0;
    set_traffic(0, 0, 0, 0);
    tx_credit_room <= '0;
    repeat (2) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    link_up <= 1'b1;
    stop_traffic = 1'b0;
  endtask

  task automatic set_traffic(int unsigned posted, int unsigned non_posted, int unsigned cpl,
                             int unsigned ur);
    posted_target = posted;
    non_posted_target = non_posted;
    cpl_target = cpl;
    ur_target = ur;
  endtask

  function automatic bit all_sent();
    return posted_count == posted_target && non_posted_count == non_posted_target
        && cpl_count >= cpl_target && ur_count == ur_target && !host_p_hdr_valid
        && !host_np_valid && !cpl_hdr_valid && !ur_valid && posted_beat_queue.size() == 0;
  endfunction

  task automatic drain(string name, int unsigned limit);
    int unsigned waited = 0;
    while ((!all_sent() || emitted_count != sent.size() || current != null) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "%s: %0d of %0d TLPs sent after %0d cycles", name, emitted_count, sent.size(), limit));
    end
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

  // Mixed random traffic, random credits, link drops and packer stalls
  task automatic test_mixed_random(int unsigned round);
    int unsigned errors_before = errors;
    reset_all();
    tx_header_infinite <= 3'($urandom);
    tx_data_infinite   <= 3'($urandom);
    ready_percent = $urandom_range(40, 100);
    credit_percent = $urandom_range(5, 60);
    link_flap_percent = 2;
    set_traffic(300, 200, 200, 40);
    drain("mixed", 200000);
    link_flap_percent = 0;
    finish_test($sformatf("mixed_random_%0d", round), errors_before);
  endtask

  // Non-posted and completion classes without credit never hold posted writes back
  task automatic test_posted_passes_blocked();
    int unsigned errors_before = errors;
    int unsigned posted_before;
    reset_all();
    tx_header_infinite <= 3'b001;
    tx_data_infinite   <= 3'b001;
    ready_percent = 100;
    credit_percent = 50;
    link_flap_percent = 0;
    credit_blocked = 3'b110;
    set_traffic(0, 20, 20, 5);
    repeat (600) @(negedge clk);
    if (tx_class_waiting[2:1] != 2'b11) begin
      fail("blocked classes not reported as waiting");
    end

    // The flags fall while the link is down, which the waiting monitor checks
    link_up <= 1'b0;
    repeat (20) @(negedge clk);
    link_up <= 1'b1;
    repeat (20) @(negedge clk);
    posted_before = emitted_count;
    set_traffic(60, 20, 20, 5);
    repeat (3000) @(negedge clk);
    if (posted_emitted != 60) begin
      fail($sformatf("only %0d of 60 posted writes passed blocked classes", posted_emitted));
    end
    if (emitted_count != posted_before + 60) begin
      fail("a blocked class sent without credit");
    end
    credit_blocked = 3'b000;
    tx_header_infinite <= 3'b111;
    tx_data_infinite   <= 3'b111;
    drain("posted_passes_blocked", 20000);
    finish_test("posted_passes_blocked", errors_before);
  endtask

  // Relaxed-order completions pass posted writes starved of credit, others wait
  task automatic test_relaxed_passing();
    int unsigned errors_before = errors;
    int unsigned relaxed = 0;
    reset_all();
    tx_header_infinite <= 3'b110;
    tx_data_infinite   <= 3'b110;
    ready_percent = 100;
    credit_percent = 0;
    link_flap_percent = 0;
    credit_blocked = 3'b001;
    cpl_ro_percent = 100;
    set_traffic(10, 0, 0, 0);
    repeat (400) @(negedge clk);
    set_traffic(10, 20, 40, 0);
    repeat (4000) @(negedge clk);
    foreach (sent[id]) begin
      if (sent[id].emitted && sent[id].tlp_class == ClassCpl && sent[id].hdr.ro) begin
        relaxed++;
      end
    end
    if (relaxed == 0) begin
      fail("no relaxed-order completion passed");
    end
    if (tx_class_waiting[0] != 1'b1) begin
      fail("starved posted class not reported as waiting");
    end
    credit_blocked = 3'b000;
    credit_percent = 50;
    cpl_ro_percent = 50;
    drain("relaxed_passing", 40000);
    finish_test("relaxed_passing", errors_before);
  endtask

  // Containment drops and counts every posted write not yet sent
  task automatic test_containment();
    int unsigned errors_before = errors;
    reset_all();
    tx_header_infinite <= 3'b000;
    tx_data_infinite   <= 3'b000;
    ready_percent = 70;
    credit_percent = 10;
    link_flap_percent = 0;
    set_traffic(200, 100, 100, 20);
    repeat ($urandom_range(200, 2000)) @(negedge clk);
    contained <= 1'b1;
    repeat (20) @(negedge clk);
    stop_traffic = 1'b1;
    repeat (3000) @(negedge clk);
    if (current != null) begin
      fail("payload of a TLP in transfer not finished after containment");
    end
    if (posted_dropped != posted_sent.size() - posted_emitted) begin
      fail($sformatf(
           "posted_dropped %0d, expected %0d", posted_dropped, posted_sent.size() - posted_emitted
           ));
    end
    if (!host_p_beat_ready || !cpl_reserve_ready) begin
      fail("payload space not freed by containment");
    end
    finish_test("containment", errors_before);
  endtask

  // The packer stops taking beats in the middle of a long TLP as containment starts (full replay
  // window, link going to disabled). That TLP stays on offer, and the queues behind it still drain.
  task automatic test_containment_stalled_packer();
    int unsigned errors_before = errors;
    int unsigned waited = 0;
    reset_all();
    tx_header_infinite <= 3'b111;
    tx_data_infinite   <= 3'b111;
    ready_percent = 70;
    credit_percent = 0;
    link_flap_percent = 0;
    set_traffic(400, 100, 100, 20);
    repeat ($urandom_range(200, 1000)) @(negedge clk);
    while (!(current != null && packer_beats(
        current
    ) - current_beat > 4) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (current == null) begin
      fail("no long TLP in transfer to stall");
    end
    ready_percent = 0;
    contained <= 1'b1;
    repeat (3000) @(negedge clk);
    stop_traffic = 1'b1;
    repeat (3000) @(negedge clk);
    if (current == null || !tx_tlp_beat_valid) begin
      fail("TLP in transfer no longer offered to the stalled packer");
    end
    if (posted_dropped != posted_sent.size() - posted_emitted) begin
      fail($sformatf(
           "posted_dropped %0d, expected %0d", posted_dropped, posted_sent.size() - posted_emitted
           ));
    end
    if (!host_p_beat_ready || !host_p_hdr_ready || !host_np_ready || !cpl_reserve_ready) begin
      fail("queues held by the stalled packer");
    end
    ready_percent = 100;
    repeat (20) @(negedge clk);
    if (current != null) begin
      fail("payload of the stalled TLP not finished once the packer took beats again");
    end
    finish_test("containment_stalled_packer", errors_before);
  endtask

  // Writes queued behind a stalled packer leave with one beat every cycle once it takes them, each
  // header going with the final beat of the write before it. Writes of two beats need the output
  // queue's second entry, so that the next write is read while the short one waits.
  task automatic test_back_to_back(string name, int unsigned length, int unsigned writes);
    int unsigned errors_before = errors;
    int unsigned waited = 0;
    int unsigned beats = 0;
    int unsigned write_beats = (4 * length + 63) / 64;
    longint unsigned first_beat = 0;
    longint unsigned final_beat = 0;
    reset_all();
    tx_header_infinite <= 3'b111;
    tx_data_infinite   <= 3'b111;
    ready_percent = 0;
    credit_percent = 0;
    link_flap_percent = 0;
    posted_length = length;
    set_traffic(writes, 0, 0, 0);
    while (!all_sent() && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    repeat (10) @(negedge clk);
    ready_percent = 100;
    waited = 0;
    while (beats < write_beats * writes && waited < 2000) begin
      @(negedge clk);
      #0.7;
      if (tx_tlp_beat_valid && tx_tlp_beat_ready) begin
        if (beats == 0) begin
          first_beat = cycle;
        end
        final_beat = cycle;
        beats++;
      end
      waited++;
    end
    $display("%s: %0d beats of %0d writes in %0d cycles", name, beats, writes,
             final_beat - first_beat + 1);
    if (beats != write_beats * writes || final_beat - first_beat + 1 != write_beats * writes) begin
      fail($sformatf("%0d-byte posted writes not sent back to back", 4 * length));
    end
    drain(name, 1000);
    posted_length = 0;
    finish_test(name, errors_before);
  endtask

  // Idle-port latency of one 512-byte posted write through the queues
  task automatic test_idle_latency();
    int unsigned errors_before = errors;
    longint unsigned stored;
    longint unsigned offered;
    reset_all();
    tx_header_infinite <= 3'b111;
    tx_data_infinite   <= 3'b111;
    ready_percent = 100;
    credit_percent = 0;
    link_flap_percent = 0;
    repeat (10) @(negedge clk);
    set_traffic(1, 0, 0, 0);
    while (posted_sent.size() != 1 || posted_beat_queue.size() != 0) begin
      @(negedge clk);
    end
    stored = posted_sent[0].stored_cycle;
    while (!tx_tlp_hdr_valid) begin
      @(negedge clk);
    end
    offered = cycle;
    $display("idle latency: last beat stored to header offered %0d cycles", offered - stored);
    if (offered - stored > 8) begin
      fail("idle posted latency above 8 cycles");
    end
    drain("idle_latency", 1000);
    finish_test("idle_latency", errors_before);
  endtask

  // Non-posted requests and completions enter ahead of the posted writes, so that every head is
  // ready: a later one would wait behind the held writes for its stamp instead.
  task automatic queue_requests_then_writes(int unsigned posted, int unsigned non_posted,
                                            int unsigned cpl);
    int unsigned waited = 0;
    set_traffic(posted_count, non_posted, cpl, 0);
    while (!all_sent() && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    set_traffic(posted, non_posted, cpl, 0);
    while (!all_sent() && waited < 10000) begin
      @(negedge clk);
      waited++;
    end
    repeat (10) @(negedge clk);
  endtask

  // A ready head held in L0 until the partner is seen counts as waiting, whatever its credits, so
  // that its starvation timer runs. Out of L0 or contained it does not.
  task automatic test_held_for_partner();
    int unsigned errors_before = errors;
    int unsigned sent_before;
    reset_all();
    tx_header_infinite <= 3'b111;
    tx_data_infinite   <= 3'b111;
    ready_percent = 100;
    credit_percent = 0;
    link_flap_percent = 0;
    partner_seen <= 1'b0;
    queue_requests_then_writes(4, 4, 4);
    if (emitted_count != 0) begin
      fail($sformatf("%0d TLPs sent before the partner was seen", emitted_count));
    end
    if (tx_class_waiting != 3'b111) begin
      fail($sformatf("tx_class_waiting %b with every head held for the partner", tx_class_waiting));
    end

    link_up <= 1'b0;
    repeat (3) @(negedge clk);
    if (tx_class_waiting != '0) begin
      fail($sformatf("tx_class_waiting %b with the link down", tx_class_waiting));
    end
    link_up <= 1'b1;
    repeat (3) @(negedge clk);
    if (tx_class_waiting != 3'b111) begin
      fail($sformatf("tx_class_waiting %b back in L0 with the partner unseen", tx_class_waiting));
    end

    // Seen at last: every head leaves and the flags fall
    partner_seen <= 1'b1;
    drain("held_for_partner", 2000);
    repeat (3) @(negedge clk);
    if (tx_class_waiting != '0) begin
      fail($sformatf("tx_class_waiting %b after the held TLPs left", tx_class_waiting));
    end

    // Held again, then contained while the heads are still queued
    sent_before = emitted_count;
    partner_seen <= 1'b0;
    queue_requests_then_writes(8, 8, 8);
    if (tx_class_waiting != 3'b111) begin
      fail($sformatf("tx_class_waiting %b with the heads held a second time", tx_class_waiting));
    end
    contained <= 1'b1;
    repeat (2) @(negedge clk);
    if (tx_class_waiting != '0 || posted_dropped >= 4) begin
      fail($sformatf("waiting %b contained, %0d dropped", tx_class_waiting, posted_dropped));
    end
    repeat (40) @(negedge clk);
    if (posted_dropped != 4 || emitted_count != sent_before) begin
      fail($sformatf("%0d dropped, %0d sent", posted_dropped, emitted_count - sent_before));
    end
    finish_test("held_for_partner", errors_before);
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
    for (int round = 0; round < 3; round++) begin
      test_mixed_random(round);
    end
    test_posted_passes_blocked();
    test_relaxed_passing();
    test_containment();
    test_containment_stalled_packer();
    test_idle_latency();
    test_back_to_back("back_to_back", 128, BackToBackWrites);
    test_back_to_back("short_back_to_back", 32, ShortWrites);
    test_held_for_partner();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "arbiter tests failed");
    end
    $finish;
  end

endmodule
