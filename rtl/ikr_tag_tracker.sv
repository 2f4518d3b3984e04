// Tag and completion tracker of one port. Tags come from a free list that logic fills after
// reset; grants, completions and timeout checks share one state pipeline, completion payload is
// written into a two-bank chunk buffer, and finished requests return to the host bridge in
// grant order. Failed tags sit in quarantine for one more timeout period before reuse.
module ikr_tag_tracker
  import ikr_pkg::*;
  import ikr_tag_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic tick_us,
    input logic contained,
    input logic tag_request_valid,
    output logic tag_request_ready,
    input ikr_tag_request_t tag_request,
    output logic [TagWidth-1:0] tag_grant,
    input logic cpl_hdr_valid,
    output logic cpl_hdr_ready,
    input ikr_tlp_hdr_t cpl_hdr,
    input ikr_stamp_t cpl_stamp,
    input logic cpl_beat_valid,
    output logic cpl_beat_ready,
    input ikr_wide_beat_t cpl_beat,
    input logic [StampWidth-1:0] b_count_total,
    input logic [BucketCount-1:0][StampWidth-1:0] b_count_bucket,
    output logic host_return_valid,
    input logic host_return_ready,
    output ikr_host_return_t host_return,
    output logic idle,
    output ikr_error_report_t report
);

  localparam int unsigned TagCount = Cfg.tag_count;
  localparam int unsigned ChunkCount = Cfg.cpl_buffer_bytes / ChunkBytes;
  localparam int unsigned BankDepth = ChunkCount / 2;
  localparam int unsigned CountWidth = $clog2(TagCount + 1);
  localparam int unsigned TagIndexWidth = $clog2(TagCount);
  localparam int unsigned BankAddressWidth = $clog2(BankDepth);
  localparam int unsigned DescriptorDepth = 8;
  localparam logic [TimeWidth-1:0] TimeoutMin = TimeWidth'(50);
  localparam logic [TimeWidth-1:0] TimeoutMax = TimeWidth'(50000);

  typedef enum logic [1:0] {
    SourceCompletion = 2'd0,
    SourceGrant      = 2'd1,
    SourceTimeout    = 2'd2
  } source_e;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  logic [TimeWidth-1:0] now;
  logic [TimeWidth-1:0] timeout_period;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      timeout_period <= TimeoutMin;
    end else begin
      if (tick_us) begin
        now <= now + 1'b1;
      end
      if (control.cpl_timeout_us < TimeoutMin) begin
        timeout_period <= TimeoutMin;
      end else if (control.cpl_timeout_us > TimeoutMax) begin
        timeout_period <= TimeoutMax;
      end else begin
        timeout_period <= control.cpl_timeout_us;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flush on containment or link loss
  // ---------------------------------------------------------------------------
  // The flush is held until every request granted before it has been fetched, because a
  // request whose waiting flag the flush cleared would otherwise never be fetched.
  logic               flush_hold;
  logic               flushing;
  logic [SlotWidth:0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_hold <= 1'b0;
    end else begin
      flush_hold <= contained || (flush_hold && pending != '0);
    end
  end

  assign flushing = contained || flush_hold;

  // ---------------------------------------------------------------------------
  // Free list, filled by logic after reset
  // ---------------------------------------------------------------------------
  logic [CountWidth-1:0] fill_count;
  logic                  filled;
  logic                  free_push;
  logic [  TagWidth-1:0] free_push_tag;
  logic                  free_push_ready;
  logic                  free_valid;
  logic [  TagWidth-1:0] free_head;
  logic [CountWidth-1:0] free_count;
  logic                  grant;

  logic                  release_valid;
  logic [  TagWidth-1:0] release_tag;
  logic                  release_quarantine;
  logic                  quarantine_exit;
  logic [  TagWidth-1:0] quarantine_head;

  assign filled = (fill_count == CountWidth'(TagCount));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count <= '0;
    end else if (!filled) begin
      fill_count <= fill_count + 1'b1;
    end
  end

  always_comb begin
    free_push = 1'b0;
    free_push_tag = quarantine_head;
    if (!filled) begin
      free_push = 1'b1;
      free_push_tag = TagWidth'(fill_count);
    end else if (release_valid && !release_quarantine) begin
      free_push = 1'b1;
      free_push_tag = release_tag;
    end else if (quarantine_exit) begin
      free_push = 1'b1;
    end
  end

  ikr_fifo #(
      .item_t(logic [TagWidth-1:0]),
      .Depth (TagCount)
  ) u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(free_push),
      .push_ready(free_push_ready),
      .push_item (free_push_tag),
      .pop_valid (free_valid),
      .pop_ready (grant),
      .pop_item  (free_head),
      .count     (free_count)
  );

  // ---------------------------------------------------------------------------
  // Quarantine
  // ---------------------------------------------------------------------------
  logic                  quarantine_push;
  logic                  quarantine_push_ready;
  logic                  quarantine_valid;
  logic [CountWidth-1:0] quarantine_count;
  logic [ TimeWidth-1:0] quarantine_start;
  logic [  TagWidth-1:0] quarantine_read_tag;
  logic                  quarantine_read_valid;
  logic [ TimeWidth-1:0] quarantine_age;

  assign quarantine_push = release_valid && release_quarantine;

  ikr_fifo #(
      .item_t(logic [TagWidth-1:0]),
      .Depth (TagCount)
  ) u_quarantine (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(quarantine_push),
      .push_ready(quarantine_push_ready),
      .push_item (release_tag),
      .pop_valid (quarantine_valid),
      .pop_ready (quarantine_exit),
      .pop_item  (quarantine_head),
      .count     (quarantine_count)
  );

  ikr_ram_1r1w #(
      .Width(TimeWidth),
      .Depth(TagCount)
  ) u_quarantine_start (
      .clk          (clk),
      .write_enable (quarantine_push),
      .write_address(release_tag[TagIndexWidth-1:0]),
      .write_data   (now),
      .read_enable  (quarantine_valid),
      .read_address (quarantine_head[TagIndexWidth-1:0]),
      .read_data    (quarantine_start)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarantine_read_valid <= 1'b0;
      quarantine_read_tag   <= '0;
    end else begin
      quarantine_read_valid <= quarantine_valid && !quarantine_exit;
      quarantine_read_tag   <= quarantine_head;
    end
  end

  // A release takes the free list's push port first, so an exit waits a cycle
  assign quarantine_age = now - quarantine_start;
  assign quarantine_exit = filled && quarantine_valid && quarantine_read_valid
      && (quarantine_read_tag == quarantine_head) && (quarantine_age > timeout_period)
      && !(release_valid && !release_quarantine);

  // ---------------------------------------------------------------------------
  // Completion buffer space, allocated and freed in grant order
  // ---------------------------------------------------------------------------
  logic [     ChunkWidth-1:0] chunk_tail;
  logic [       ChunkWidth:0] chunks_available;
  logic [ChunkCountWidth-1:0] request_chunks;
  logic                       chunks_free_valid;
  logic [ChunkCountWidth-1:0] chunks_free;

  assign request_chunks = (tag_request.kind == WaitCfgWrite) ? '0 : chunks_needed(
      tag_request.lower_address[5:2], tag_request.length
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_tail <= '0;
      chunks_available <= (ChunkWidth + 1)'(ChunkCount);
    end else begin
      if (grant) begin
        chunk_tail <= chunk_tail + ChunkWidth'(request_chunks);
      end
      chunks_available <= chunks_available
          - (grant ? (ChunkWidth + 1)'(request_chunks) : '0)
          + (chunks_free_valid ? (ChunkWidth + 1)'(chunks_free) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Grant order slots and timeout walker
  // ---------------------------------------------------------------------------
  logic           [SlotWidth-1:0] grant_slot;
  logic                           fetch;
  logic           [SlotWidth-1:0] fetch_slot;
  logic           [  SlotWidth:0] probe_ahead;
  logic           [SlotWidth-1:0] probe_slot;
  logic                           probe_room;
  logic                           probe_advance;
  logic                           probe_moved;
  logic                           probe_read_valid;
  timeout_entry_t                 probe_entry;
  logic                           probe_due;
  logic                           probe_taken;
  logic           [TimeWidth-1:0] probe_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_slot <= '0;
    end else if (grant) begin
      grant_slot <= grant_slot + 1'b1;
    end
  end

  timeout_entry_t timeout_write;

  assign timeout_write = '{tag: free_head, grant_time: now};
  assign probe_room = (probe_ahead < pending);

  ikr_ram_1r1w #(
      .Width($bits(timeout_entry_t)),
      .Depth(TagCount)
  ) u_timeout_ring (
      .clk          (clk),
      .write_enable (grant),
      .write_address(grant_slot[TagIndexWidth-1:0]),
      .write_data   (timeout_write),
      .read_enable  (probe_room),
      .read_address (probe_slot[TagIndexWidth-1:0]),
      .read_data    (probe_entry)
  );

  // The probe slot is kept in its own register as the fetch slot plus probe_ahead. The sum
  // drives the timeout ring's address pins, so formed from logic it reached the state table's
  // address through the probe decision with a slow edge.
  assign probe_advance = probe_taken || (fetch && (probe_ahead == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_read_valid <= 1'b0;
      probe_moved <= 1'b0;
      probe_slot <= '0;
      probe_ahead <= '0;
    end else begin
      probe_read_valid <= probe_room && !probe_taken;
      probe_moved <= probe_advance;
      if (probe_advance) begin
        probe_slot <= probe_slot + 1'b1;
      end
      if (probe_taken && !fetch) begin
        probe_ahead <= probe_ahead + 1'b1;
      end else if (fetch && !probe_taken && probe_ahead != '0) begin
        probe_ahead <= probe_ahead - 1'b1;
      end
    end
  end

  // Checked only while the slot read last cycle is still the slot to check
  assign probe_age = now - probe_entry.grant_time;
  assign probe_due = probe_read_valid && probe_room && !probe_moved
      && !(fetch && probe_ahead == '0) && (probe_age > timeout_period);

  // ---------------------------------------------------------------------------
  // State pipeline
  // ---------------------------------------------------------------------------
  logic                                            descriptor_push;
  cpl_descriptor_t                                 descriptor_in;
  logic                                            descriptor_push_ready;
  logic                                            descriptor_valid;
  logic                                            descriptor_ready;
  cpl_descriptor_t                                 descriptor;
  logic            [$clog2(DescriptorDepth+1)-1:0] descriptor_count;
  logic            [                          1:0] pipeline_busy;
  logic                                            descriptor_room;
  logic                                            grant_possible;
  logic            [                          2:0] requests;
  source_e                                         first_source;
  source_e                                         winner;
  logic                                            first_requested;
  logic                                            op_valid;
  tag_op_t                                         op;
  logic                                            event_unexpected;
  logic                                            event_status;
  logic                                            event_length;
  logic                                            event_timeout;
  logic            [              HeaderWidth-1:0] event_header;

  assign descriptor_room = (32'(descriptor_count) + 32'(pipeline_busy) < DescriptorDepth);
  assign grant_possible = filled && !flushing && free_valid
      && (chunks_available >= (ChunkWidth + 1)'(request_chunks));

  assign requests[SourceCompletion] = cpl_hdr_valid && descriptor_room;
  assign requests[SourceGrant] = tag_request_valid && grant_possible;
  assign requests[SourceTimeout] = probe_due && descriptor_room;

  // Rotating priority, the last winner goes to the back
  always_comb begin
    unique case (first_source)
      SourceCompletion: first_requested = requests[SourceCompletion];
      SourceGrant: first_requested = requests[SourceGrant];
      default: first_requested = requests[SourceTimeout];
    endcase
    winner = first_source;
    if (!first_requested) begin
      unique case (first_source)
        SourceCompletion: winner = requests[SourceGrant] ? SourceGrant : SourceTimeout;
        SourceGrant: winner = requests[SourceTimeout] ? SourceTimeout : SourceCompletion;
        default: winner = requests[SourceCompletion] ? SourceCompletion : SourceGrant;
      endcase
    end
  end

  assign op_valid = (requests != '0);
  assign grant = op_valid && (winner == SourceGrant);
  assign cpl_hdr_ready = op_valid && (winner == SourceCompletion);
  assign probe_taken = op_valid && (winner == SourceTimeout);
  assign tag_request_ready = grant;
  assign tag_grant = free_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_source <= SourceCompletion;
    end else if (op_valid) begin
      unique case (winner)
        SourceCompletion: first_source <= SourceGrant;
        SourceGrant: first_source <= SourceTimeout;
        default: first_source <= SourceCompletion;
      endcase
    end
  end

  always_comb begin
    op = '0;
    op.request = tag_request;
    op.header = cpl_hdr;
    op.stamp = cpl_stamp;
    op.chunk_base = chunk_tail;
    op.requester_id = control.requester_id;
    unique case (winner)
      SourceGrant: begin
        op.op   = OpGrant;
        op.tag  = free_head;
        op.slot = grant_slot;
      end
      SourceTimeout: begin
        op.op   = OpTimeout;
        op.tag  = probe_entry.tag;
        op.slot = probe_slot;
      end
      default: begin
        op.op  = OpCompletion;
        op.tag = cpl_hdr.tag;
      end
    endcase
  end

  ikr_tag_state_pipeline #(
      .Cfg(Cfg)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flushing),
      .op_valid        (op_valid),
      .op              (op),
      .descriptor_valid(descriptor_push),
      .descriptor      (descriptor_in),
      .unexpected      (event_unexpected),
      .status_error    (event_status),
      .length_error    (event_length),
      .timeout         (event_timeout),
      .error_header    (event_header),
      .busy_count      (pipeline_busy)
  );

  ikr_fifo #(
      .item_t(cpl_descriptor_t),
      .Depth (DescriptorDepth)
  ) u_descriptors (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(descriptor_push),
      .push_ready(descriptor_push_ready),
      .push_item (descriptor_in),
      .pop_valid (descriptor_valid),
      .pop_ready (descriptor_ready),
      .pop_item  (descriptor),
      .count     (descriptor_count)
  );

  // ---------------------------------------------------------------------------
  // Completion buffer
  // ---------------------------------------------------------------------------
  logic          [          1:0]                 bank_write_enable;
  logic          [          1:0][ChunkWidth-2:0] bank_write_address;
  logic          [          1:0][ BeatWidth-1:0] bank_write_data;
  logic          [          1:0]                 bank_read_enable;
  logic          [          1:0][ChunkWidth-2:0] bank_read_address;
  logic          [          1:0][ BeatWidth-1:0] bank_read_data;
  logic                                          finish_valid;
  logic          [SlotWidth-1:0]                 finish_slot;
  done_record_t                                  finish_record;
  logic                                          writer_busy;
  logic                                          return_idle;
  return_entry_t                                 grant_entry;

  assign grant_entry = '{
          tag: free_head,
          kind: tag_request.kind,
          length: (tag_request.kind == WaitCfgWrite) ? '0 : tag_request.length,
          offset: tag_request.lower_address[5:2],
          chunk_base: chunk_tail,
          chunks: request_chunks
      };

  ikr_cpl_writer u_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .descriptor_valid  (descriptor_valid),
      .descriptor_ready  (descriptor_ready),
      .descriptor        (descriptor),
      .cpl_beat_valid    (cpl_beat_valid),
      .cpl_beat_ready    (cpl_beat_ready),
      .cpl_beat          (cpl_beat),
      .bank_write_enable (bank_write_enable),
      .bank_write_address(bank_write_address),
      .bank_write_data   (bank_write_data),
      .finish_valid      (finish_valid),
      .finish_slot       (finish_slot),
      .finish_record     (finish_record),
      .busy              (writer_busy)
  );

  // Chunk numbers run over the largest buffer, and a smaller one takes their low bits as a ring
  if (BankAddressWidth < ChunkWidth - 1) begin : g_short_banks
    logic unused_bank_bits;
    assign unused_bank_bits = ^{bank_write_address[0][ChunkWidth-2:BankAddressWidth],
        bank_write_address[1][ChunkWidth-2:BankAddressWidth],
        bank_read_address[0][ChunkWidth-2:BankAddressWidth],
        bank_read_address[1][ChunkWidth-2:BankAddressWidth]};
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    ikr_ram_1r1w #(
        .Width(BeatWidth),
        .Depth(BankDepth)
    ) u_chunks (
        .clk          (clk),
        .write_enable (bank_write_enable[bank]),
        .write_address(bank_write_address[bank][BankAddressWidth-1:0]),
        .write_data   (bank_write_data[bank]),
        .read_enable  (bank_read_enable[bank]),
        .read_address (bank_read_address[bank][BankAddressWidth-1:0]),
        .read_data    (bank_read_data[bank])
    );
  end

  ikr_cpl_return #(
      .Cfg(Cfg)
  ) u_return (
      .clk               (clk),
      .rst_n             (rst_n),
      .contained         (flushing),
      .grant_valid       (grant),
      .grant_slot        (grant_slot),
      .grant_entry       (grant_entry),
      .finish_valid      (finish_valid),
      .finish_slot       (finish_slot),
      .finish_record     (finish_record),
      .fetch             (fetch),
      .fetch_slot        (fetch_slot),
      .pending           (pending),
      .b_count_total     (b_count_total),
      .b_count_bucket    (b_count_bucket),
      .bank_read_enable  (bank_read_enable),
      .bank_read_address (bank_read_address),
      .bank_read_data    (bank_read_data),
      .chunks_free_valid (chunks_free_valid),
      .chunks_free       (chunks_free),
      .host_return_valid (host_return_valid),
      .host_return_ready (host_return_ready),
      .host_return       (host_return),
      .release_valid     (release_valid),
      .release_tag       (release_tag),
      .release_quarantine(release_quarantine),
      .idle              (return_idle)
  );

  // ---------------------------------------------------------------------------
  // Outstanding count
  // ---------------------------------------------------------------------------
  logic [CountWidth-1:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CountWidth'(grant) - CountWidth'(release_valid);
    end
  end

  // A completion cut by the link loss that contained the port leaves the writer waiting for
  // payload that never comes; the port reset after release clears it, so quiesce waits only for
  // the host side while contained
  assign idle = (outstanding == '0) && return_idle
      && (contained || ((pipeline_busy == '0) && !writer_busy));

  // ---------------------------------------------------------------------------
  // Completion flood
  // ---------------------------------------------------------------------------
  logic [15:0] flood_count;
  logic        flood_seen;
  logic        flood;

  assign flood = event_unexpected && !flood_seen && (control.flood_limit != '0)
      && (flood_count >= control.flood_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flood_count <= '0;
      flood_seen  <= 1'b0;
    end else if (tick_us) begin
      flood_count <= '0;
      flood_seen  <= 1'b0;
    end else if (event_unexpected) begin
      if (flood_count != '1) begin
        flood_count <= flood_count + 1'b1;
      end
      flood_seen <= flood_seen || flood;
    end
  end

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------
  always_comb begin
    report = '0;
    report.events[ErrUnexpectedCpl] = event_unexpected;
    report.events[ErrCplStatus] = event_status;
    report.events[ErrCplLength] = event_length;
    report.events[ErrCplTimeout] = event_timeout;
    report.events[ErrCplFlood] = flood;
    report.header_valid = event_unexpected || event_status || event_length;
    report.header = report.header_valid ? event_header : '0;
  end

`ifndef SYNTHESIS
  tags_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled |-> 32'(free_count) + 32'(outstanding) + 32'(quarantine_count) == TagCount);
  free_list_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_push_ready);
  quarantine_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) quarantine_push |-> quarantine_push_ready);
  descriptors_never_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) descriptor_push |-> descriptor_push_ready);
  chunks_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunks_available <= (ChunkWidth + 1)'(ChunkCount));
  probe_slot_tracks_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_slot == fetch_slot + SlotWidth'(probe_ahead));
  slots_within_tags :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pending) <= 32'(outstanding));
  // The return side clears a slot's done flag only at its grant, so a grant never takes a slot
  // that is still pending
  grant_follows_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> 32'(pending) < TagCount && grant_slot == fetch_slot + SlotWidth'(pending));
  grant_held_request :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> tag_request_valid);
  no_grant_when_contained :
  assert property (@(posedge clk) disable iff (!rst_n) contained |-> !tag_request_ready);
  no_grant_while_flushing :
  assert property (@(posedge clk) disable iff (!rst_n) flushing |-> !grant);
  flush_ends_when_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_hold && !contained && pending == '0 |=> !flush_hold);
  config_fits :
  assert property (@(posedge clk) TagCount <= (1 << TagWidth)
      && ChunkCount <= (1 << ChunkWidth) && ChunkCount % 2 == 0);
`endif

endmodule
